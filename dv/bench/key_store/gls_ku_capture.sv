// Key store bench with the key unit ports written out every cycle for gate-level replay.
module gls_ku_capture;

  tb_key_store u_tb ();

  integer trace;

  initial begin
    string path;
    if (!$value$plusargs("TRACE=%s", path)) path = "ku_trace.txt";
    trace = $fopen(path, "w");
    if (trace == 0) $fatal(1, "cannot open %s", path);
  end

  // Values before the edge, as the flops take them
  always @(posedge u_tb.clk) begin
    $fwrite(trace, "%h %h\n", {
            u_tb.u_key_unit.i_rst_n, u_tb.u_key_unit.i_kd_we, u_tb.u_key_unit.i_kd_idx,
            u_tb.u_key_unit.i_kd_wdata, u_tb.u_key_unit.i_cmd_we, u_tb.u_key_unit.i_cmd_op,
            u_tb.u_key_unit.i_cmd_xts256, u_tb.u_key_unit.i_cmd_integrity,
            u_tb.u_key_unit.i_cmd_kid, u_tb.u_key_unit.i_ent_valid, u_tb.u_key_unit.i_ent_data,
            u_tb.u_key_unit.i_scrub_done, u_tb.u_key_unit.i_sw_ack, u_tb.u_key_unit.i_drain_done},
            {u_tb.u_key_unit.o_kd_allowed, u_tb.u_key_unit.o_cmd_allowed, u_tb.u_key_unit.o_sts,
             u_tb.u_key_unit.o_done_pulse, u_tb.u_key_unit.o_ent_ready, u_tb.u_key_unit.o_sw_req,
             u_tb.u_key_unit.o_sw_kid, u_tb.u_key_unit.o_sw_valid, u_tb.u_key_unit.o_sw_xts256,
             u_tb.u_key_unit.o_sw_integrity, u_tb.u_key_unit.o_sw_k1, u_tb.u_key_unit.o_sw_k2,
             u_tb.u_key_unit.o_sw_k1d, u_tb.u_key_unit.o_sw_mac});
  end

  final $fclose(trace);

endmodule
