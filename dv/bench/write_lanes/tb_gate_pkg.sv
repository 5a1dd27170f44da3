// Edge counts at the clock gates and the bench-side occupancy model of an encrypt pipe.
package tb_gate_pkg;

  // GATE REGISTRY
  string gate_names[$];
  longint gate_edges[$];

  function automatic int enrol(input string path);
    gate_names.push_back(path);
    gate_edges.push_back(0);
    return gate_names.size() - 1;
  endfunction

  function automatic longint edges_of(input string path);
    foreach (gate_names[i]) if (gate_names[i] == path) return gate_edges[i];
    return -1;
  endfunction

  function automatic bit starts_with(input string text, input string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // ENCRYPT PIPE OCCUPANCY
  // Rounds 1 to ROUNDS hold at most one line each. Register r sits behind round r and loads the
  // line of round r unless it leaves there, at the last round or, for a short line, at the tap
  // when no line leaves from the last round in the same cycle.
  class enc_pipe_model;
    int rounds;
    int tap;
    bit in_round[];
    bit long_line[];
    bit loads[];

    function new(input int rounds, input int tap);
      this.rounds = rounds;
      this.tap = tap;
      in_round = new[rounds + 1];
      long_line = new[rounds + 1];
      loads = new[rounds + 1];
      flush();
    endfunction

    function void flush();
      foreach (in_round[r]) begin
        in_round[r]  = 1'b0;
        long_line[r] = 1'b0;
        loads[r]     = 1'b0;
      end
    endfunction

    // Moves to the next cycle, with a line entering round 1 if enter is set
    function void step(input bit enter, input bit is_long);
      bit leaves;
      for (int r = rounds; r > 1; r--) begin
        in_round[r]  = loads[r-1];
        long_line[r] = long_line[r-1];
      end
      in_round[1]  = enter;
      long_line[1] = is_long;
      for (int r = 1; r < rounds; r++) begin
        leaves   = tap > 0 && r == tap && !long_line[r] && !in_round[rounds];
        loads[r] = in_round[r] && !leaves;
      end
      loads[rounds] = 1'b0;
    endfunction

    function int occupancy();
      int count;
      count = 0;
      foreach (in_round[r]) count += int'(in_round[r]);
      return count;
    endfunction
  endclass

endpackage

// Bound into every clock gate, counts the rising edges of its gated clock.
module tb_gate_counter (
    input logic i_gclk
);
  int index;
  int dot;
  string path;

  // Enrols under the path of the gate, its own instance name cut off
  initial begin
    path = $sformatf("%m");
    dot  = path.len() - 1;
    while (dot > 0 && path.substr(dot, dot) != ".") dot--;
    index = tb_gate_pkg::enrol(path.substr(0, dot - 1));
  end

  always @(posedge i_gclk) tb_gate_pkg::gate_edges[index]++;

endmodule
