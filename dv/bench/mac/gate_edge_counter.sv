package gate_edge_pkg;

  localparam int MAX_GATES = 128;

  // COUNTERS, ONE PER GATE INSTANCE
  string gate_names[$];
  longint gate_edges[$];
  longint gate_base[$];

  // PREDICTION
  // The testbench names the gates it predicts by their path below its top. Optional gates are
  // checked when they exist.
  string model_paths[$];
  bit model_optional[$];
  int model_ids[$];
  longint model_counts[$];
  bit [MAX_GATES-1:0] model_due[longint];
  int open_ids[$];
  longint open_count;

  function automatic int add_gate(input string name);
    gate_names.push_back(name);
    gate_edges.push_back(0);
    return gate_names.size() - 1;
  endfunction

  function automatic string gate_path(input int id, input string top);
    string name;
    string suffix;
    int    start;
    name   = gate_names[id];
    suffix = ".u_edge_counter";
    start  = 0;
    for (int i = 0; i + top.len() < name.len(); i++) begin
      if (name.substr(i, i + top.len()) == {top, "."}) begin
        start = i + top.len() + 1;
        break;
      end
    end
    return name.substr(start, name.len() - suffix.len() - 1);
  endfunction

  function automatic bit has_prefix(input string path, input string prefix);
    return path.len() > prefix.len() && path.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic int add_model(input string path, input bit optional = 1'b0);
    model_paths.push_back(path);
    model_optional.push_back(optional);
    model_ids.push_back(-1);
    model_counts.push_back(0);
    return model_paths.size() - 1;
  endfunction

  // Sorts every counter into a predicted gate or a gate of the open twin, and starts counting
  function automatic string attach(input string top, input string open_prefix,
                                   input string other_open_prefix = "");
    gate_base = gate_edges;
    open_count = 0;
    foreach (gate_names[id]) begin
      string path;
      int    found;
      path  = gate_path(id, top);
      found = -1;
      if (has_prefix(path, open_prefix) ||
          (other_open_prefix != "" && has_prefix(path, other_open_prefix))) begin
        open_ids.push_back(id);
        continue;
      end
      foreach (model_paths[m]) if (model_paths[m] == path) found = m;
      if (found < 0) return $sformatf("gate %s has no prediction", path);
      model_ids[found] = id;
    end
    foreach (model_paths[m]) begin
      if (model_ids[m] < 0 && !model_optional[m]) return $sformatf("gate %s not found", model_paths[m]);
    end
    return "";
  endfunction

  function automatic void schedule(input longint cycle, input int gate);
    model_due[cycle][gate] = 1'b1;
  endfunction

  function automatic void drop_lines();
    model_due.delete();
  endfunction

  // Called in the second half of each cycle: checks the edges so far, then predicts the edge at
  // the end of this cycle
  function automatic string step(input longint cycle, input bit open_all);
    bit [MAX_GATES-1:0] due;
    foreach (model_paths[m]) begin
      if (model_ids[m] >= 0 && gate_edges[model_ids[m]] - gate_base[model_ids[m]] != model_counts[m]) begin
        return $sformatf("gate %s: %0d edges, predicted %0d", model_paths[m],
                         gate_edges[model_ids[m]] - gate_base[model_ids[m]], model_counts[m]);
      end
    end
    foreach (open_ids[i]) begin
      if (gate_edges[open_ids[i]] - gate_base[open_ids[i]] != open_count) begin
        return $sformatf("open gate %s: %0d edges, every edge is %0d", gate_names[open_ids[i]],
                         gate_edges[open_ids[i]] - gate_base[open_ids[i]], open_count);
      end
    end
    due = model_due.exists(cycle) ? model_due[cycle] : '0;
    model_due.delete(cycle);
    foreach (model_paths[m]) if (open_all || due[m]) model_counts[m]++;
    open_count++;
    return "";
  endfunction

  function automatic string summary();
    int     present;
    longint gated;
    present = 0;
    gated   = 0;
    foreach (model_paths[m]) begin
      if (model_ids[m] >= 0) begin
        present++;
        gated += model_counts[m];
      end
    end
    return $sformatf("%0d gates counted, %0d edges against %0d with every gate open", present,
                     gated, longint'(present) * open_count);
  endfunction

endpackage

module gate_edge_counter (
    input logic i_gclk
);

  int id;

  initial id = gate_edge_pkg::add_gate($sformatf("%m"));

  always @(posedge i_gclk) gate_edge_pkg::gate_edges[id]++;

endmodule

bind ime_clock_gate gate_edge_counter u_edge_counter (.i_gclk(o_gclk));
