// Gate-level key unit driven by a recorded key store bench run and checked against it.
`timescale 1ns / 10ps
module gls_ku_replay;

  localparam int IN_W = 184;
  localparam int OUT_W = 1058;
  localparam int DATA_W = 1036;  // o_sw_kid to o_sw_mac, valid only with o_sw_req

  logic clk;
  logic [IN_W-1:0] stimulus;
  logic [OUT_W-1:0] expected;
  wire [OUT_W-1:0] seen;

  logic rst_n;
  logic kd_we;
  logic [3:0] kd_idx;
  logic [31:0] kd_wdata;
  logic cmd_we;
  logic [1:0] cmd_op;
  logic cmd_xts256;
  logic cmd_integrity;
  logic [8:0] cmd_kid;
  logic ent_valid;
  logic [127:0] ent_data;
  logic scrub_done;
  logic sw_ack;
  logic drain_done;

  assign {rst_n, kd_we, kd_idx, kd_wdata, cmd_we, cmd_op, cmd_xts256, cmd_integrity, cmd_kid,
          ent_valid, ent_data, scrub_done, sw_ack, drain_done} = stimulus;

  ime_key_unit u_key_unit (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_kd_we        (kd_we),
      .i_kd_idx       (kd_idx),
      .i_kd_wdata     (kd_wdata),
      .o_kd_allowed   (seen[1057]),
      .i_cmd_we       (cmd_we),
      .i_cmd_op       (cmd_op),
      .i_cmd_xts256   (cmd_xts256),
      .i_cmd_integrity(cmd_integrity),
      .i_cmd_kid      (cmd_kid),
      .o_cmd_allowed  (seen[1056]),
      .o_sts          (seen[1055:1039]),
      .o_done_pulse   (seen[1038]),
      .i_ent_valid    (ent_valid),
      .i_ent_data     (ent_data),
      .o_ent_ready    (seen[1037]),
      .i_scrub_done   (scrub_done),
      .o_sw_req       (seen[1036]),
      .o_sw_kid       (seen[1035:1027]),
      .o_sw_valid     (seen[1026]),
      .o_sw_xts256    (seen[1025]),
      .o_sw_integrity (seen[1024]),
      .o_sw_k1        (seen[1023:768]),
      .o_sw_k2        (seen[767:512]),
      .o_sw_k1d       (seen[511:256]),
      .o_sw_mac       (seen[255:0]),
      .i_sw_ack       (sw_ack),
      .i_drain_done   (drain_done)
  );

  // REPLAY
  // Control outputs must be known and equal to the RTL from the first reset edge on. The switch
  // words are compared while o_sw_req is asserted, and any other known bit must also match.
  initial begin
    string path;
    integer trace;
    integer cycle;
    integer compared;
    integer errors;
    bit reset_seen;
    logic [OUT_W-1:0] known;

    if (!$value$plusargs("TRACE=%s", path)) $fatal(1, "no +TRACE");
    trace = $fopen(path, "r");
    if (trace == 0) $fatal(1, "cannot open %s", path);
    clk = 1'b0;
    cycle = 0;
    compared = 0;
    errors = 0;
    reset_seen = 1'b0;
    while ($fscanf(
        trace, "%h %h\n", stimulus, expected
    ) == 2) begin
      #4;
      if (reset_seen) begin
        for (int b = 0; b < OUT_W; b++) known[b] = (seen[b] === 1'b0 || seen[b] === 1'b1);
        if (!(&known[OUT_W-1:DATA_W]) || (expected[DATA_W] && !(&known[DATA_W-1:0]))
            || ((seen ^ expected) & known) != '0) begin
          errors++;
          if (errors <= 5) begin
            $display("MISMATCH cycle %0d", cycle);
            $display("  expected %h", expected);
            $display("  seen     %h", seen);
          end
        end
        compared++;
      end
      if (!rst_n) reset_seen = 1'b1;
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      cycle++;
    end
    $display("cycles: %0d compared: %0d mismatches: %0d", cycle, compared, errors);
    if (errors != 0 || compared < 100) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
