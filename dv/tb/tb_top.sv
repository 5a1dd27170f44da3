`ifdef IME_TWIN_TOP
module tb_twin;
`else
module tb_top;
`endif
  import ime_pkg::*;
  import ime_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  ime_ctrl_if ctrl (.clk(clk));
  ime_up_if up0 (
    .clk  (clk),
    .rst_n(ctrl.rst_n)
  );
  ime_up_if up1 (
    .clk  (clk),
    .rst_n(ctrl.rst_n)
  );
  ime_ds_if ds (
    .clk  (clk),
    .rst_n(ctrl.rst_n)
  );
  ime_apb_if apb (
    .clk  (clk),
    .rst_n(ctrl.rst_n)
  );
  ime_ent_if ent (
    .clk  (clk),
    .rst_n(ctrl.rst_n)
  );
  ime_job_if job (
    .clk  (clk),
    .rst_n(ctrl.rst_n)
  );

  ime_top dut (
    .i_clk       (clk),
    .i_rst_n     (ctrl.rst_n),
    .i_test_en   (ctrl.test_en),
    .i_s0_awid   (up0.awid),
    .i_s0_awaddr (up0.awaddr),
    .i_s0_awlen  (up0.awlen),
    .i_s0_awsize (up0.awsize),
    .i_s0_awburst(up0.awburst),
    .i_s0_awuser (up0.awuser),
    .i_s0_awvalid(up0.awvalid),
    .o_s0_awready(up0.awready),
    .i_s0_wdata  (up0.wdata),
    .i_s0_wstrb  (up0.wstrb),
    .i_s0_wlast  (up0.wlast),
    .i_s0_wvalid (up0.wvalid),
    .o_s0_wready (up0.wready),
    .o_s0_bid    (up0.bid),
    .o_s0_bresp  (up0.bresp),
    .o_s0_bvalid (up0.bvalid),
    .i_s0_bready (up0.bready),
    .i_s0_arid   (up0.arid),
    .i_s0_araddr (up0.araddr),
    .i_s0_arlen  (up0.arlen),
    .i_s0_arsize (up0.arsize),
    .i_s0_arburst(up0.arburst),
    .i_s0_aruser (up0.aruser),
    .i_s0_arvalid(up0.arvalid),
    .o_s0_arready(up0.arready),
    .o_s0_rid    (up0.rid),
    .o_s0_rdata  (up0.rdata),
    .o_s0_rresp  (up0.rresp),
    .o_s0_rlast  (up0.rlast),
    .o_s0_rvalid (up0.rvalid),
    .i_s0_rready (up0.rready),
    .i_s1_awid   (up1.awid),
    .i_s1_awaddr (up1.awaddr),
    .i_s1_awlen  (up1.awlen),
    .i_s1_awsize (up1.awsize),
    .i_s1_awburst(up1.awburst),
    .i_s1_awuser (up1.awuser),
    .i_s1_awvalid(up1.awvalid),
    .o_s1_awready(up1.awready),
    .i_s1_wdata  (up1.wdata),
    .i_s1_wstrb  (up1.wstrb),
    .i_s1_wlast  (up1.wlast),
    .i_s1_wvalid (up1.wvalid),
    .o_s1_wready (up1.wready),
    .o_s1_bid    (up1.bid),
    .o_s1_bresp  (up1.bresp),
    .o_s1_bvalid (up1.bvalid),
    .i_s1_bready (up1.bready),
    .i_s1_arid   (up1.arid),
    .i_s1_araddr (up1.araddr),
    .i_s1_arlen  (up1.arlen),
    .i_s1_arsize (up1.arsize),
    .i_s1_arburst(up1.arburst),
    .i_s1_aruser (up1.aruser),
    .i_s1_arvalid(up1.arvalid),
    .o_s1_arready(up1.arready),
    .o_s1_rid    (up1.rid),
    .o_s1_rdata  (up1.rdata),
    .o_s1_rresp  (up1.rresp),
    .o_s1_rlast  (up1.rlast),
    .o_s1_rvalid (up1.rvalid),
    .i_s1_rready (up1.rready),
    .o_m_awid    (ds.awid),
    .o_m_awaddr  (ds.awaddr),
    .o_m_awlen   (ds.awlen),
    .o_m_awsize  (ds.awsize),
    .o_m_awburst (ds.awburst),
    .o_m_awvalid (ds.awvalid),
    .i_m_awready (ds.awready),
    .o_m_wdata   (ds.wdata),
    .o_m_wstrb   (ds.wstrb),
    .o_m_wlast   (ds.wlast),
    .o_m_wuser   (ds.wuser),
    .o_m_wvalid  (ds.wvalid),
    .i_m_wready  (ds.wready),
    .i_m_bid     (ds.bid),
    .i_m_bresp   (ds.bresp),
    .i_m_bvalid  (ds.bvalid),
    .o_m_bready  (ds.bready),
    .o_m_arid    (ds.arid),
    .o_m_araddr  (ds.araddr),
    .o_m_arlen   (ds.arlen),
    .o_m_arsize  (ds.arsize),
    .o_m_arburst (ds.arburst),
    .o_m_arvalid (ds.arvalid),
    .i_m_arready (ds.arready),
    .i_m_rid     (ds.rid),
    .i_m_rdata   (ds.rdata),
    .i_m_rresp   (ds.rresp),
    .i_m_rlast   (ds.rlast),
    .i_m_ruser   (ds.ruser),
    .i_m_rvalid  (ds.rvalid),
    .o_m_rready  (ds.rready),
    .i_psel      (apb.psel),
    .i_penable   (apb.penable),
    .i_pwrite    (apb.pwrite),
    .i_paddr     (apb.paddr),
    .i_pwdata    (apb.pwdata),
    .i_pstrb     (apb.pstrb),
    .o_prdata    (apb.prdata),
    .o_pready    (apb.pready),
    .o_pslverr   (apb.pslverr),
    .i_ent_valid (ent.valid),
    .i_ent_data  (ent.data),
    .o_ent_ready (ent.ready),
    .o_irq       (apb.irq)
  );

`ifdef IME_TWIN_TOP
`include "ime_tb_twin.svh"
`endif

  // Key store bit flips reach every top of the bench
  task automatic key_flip(int bank, kid_t kid, logic [8:0] bit_index);
    dut.u_key_store.inject_flip(bank, kid, bit_index);
`ifdef IME_TWIN_TOP
    dut_open.u_key_store.inject_flip(bank, kid, bit_index);
`endif
  endtask

  // RE-KEY JOB PROBES
  // The line is read from the top's net, because the gate-level run puts the unit's netlist
  // here, whose ports are plain vectors.
  assign job.grant = dut.u_rekey.i_grant;
  assign job.grant_tag = dut.u_rekey.i_grant_tag;
  assign job.line = dut.job_line.line;
  assign job.done_valid = dut.u_rekey.i_done_valid;
  assign job.done_tag = dut.u_rekey.i_done_tag;
  assign job.fail_valid = dut.u_rekey.i_fail_valid;
  assign job.fail_tag = dut.u_rekey.i_fail_tag;

  // +RTL_ASSERT_OFF shows the port behaviour past a failed design assertion while debugging
  initial if ($test$plusargs("RTL_ASSERT_OFF")) $assertoff(0, dut);

  // TEST START
  initial begin
    ime_tb_env env;
    ime_tb_tests tests;
    string name;
    string body;
    int unsigned seed;
    longint limit;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke_coherent";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    test_name = name;
    test_seed = seed;
    void'($urandom(seed));
    env = new(ctrl, up0, up1, ds, apb, ent, job);
    if ($value$plusargs("MAX_CYCLES=%d", limit)) env.max_cycles = limit;
    tests = new(env);

    // A list runs a test again with forwarding off under the name <test>_fwd_off and +FWD_OFF, because
    // the run name also names its log.
    body = name;
`ifdef IME_TWIN_TOP
    // Runs on this bench carry a twin_ prefix, since run names are unique across the lists
    if (name.len() > 5 && name.substr(0, 4) == "twin_") body = name.substr(5, name.len() - 1);
`endif
    tests.fwd_off = $test$plusargs("FWD_OFF");
    if (tests.fwd_off && body.len() > 8 && body.substr(body.len() - 8, body.len() - 1) == "_fwd_off")
      body = body.substr(0, body.len() - 9);
    $display("test %s seed %0d%s", body, seed, tests.fwd_off ? ", forwarding off" : "");
    fork
      env.run();
    join_none
    tests.run(body);
  end

  // RESET BEHAVIOUR
  int reset_edges = 0;  // edges seen with the reset asserted
  int run_edges = 0;  // edges seen since the reset was released
  always @(posedge clk) begin
    reset_edges <= ctrl.rst_n ? 0 : reset_edges + 1;
    run_edges <= ctrl.rst_n ? run_edges + 1 : 0;
  end

  always @(posedge clk) begin
    if (!ctrl.rst_n && reset_edges >= 1) begin
      if (up0.awready || up0.wready || up0.arready) tb_fail("port 0 AWREADY, WREADY or ARREADY high during reset");
      if (up1.awready || up1.wready || up1.arready) tb_fail("port 1 AWREADY, WREADY or ARREADY high during reset");
      if (up0.bvalid || up0.rvalid || up1.bvalid || up1.rvalid) tb_fail("upstream BVALID or RVALID high during reset");
      if (ds.awvalid || ds.wvalid || ds.arvalid) tb_fail("downstream AWVALID, WVALID or ARVALID high during reset");
      if (ds.bready || ds.rready)
        tb_fail($sformatf("downstream BREADY %0d RREADY %0d during reset, expected 0", ds.bready, ds.rready));
      if (ent.ready) tb_fail("entropy ready high during reset");
    end
  end

  // DUT HANDSHAKE RULES
  a_s0_b_hold :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) up0.bvalid && !up0.bready |=> up0.bvalid && $stable(
      {up0.bid, up0.bresp}))
  else tb_fail("port 0 B changed before BREADY");
  a_s0_r_hold :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) up0.rvalid && !up0.rready |=> up0.rvalid && $stable(
      {up0.rid, up0.rdata, up0.rresp, up0.rlast}))
  else tb_fail("port 0 R changed before RREADY");
  a_s1_b_hold :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) up1.bvalid && !up1.bready |=> up1.bvalid && $stable(
      {up1.bid, up1.bresp}))
  else tb_fail("port 1 B changed before BREADY");
  a_s1_r_hold :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) up1.rvalid && !up1.rready |=> up1.rvalid && $stable(
      {up1.rid, up1.rdata, up1.rresp, up1.rlast}))
  else tb_fail("port 1 R changed before RREADY");
  a_m_aw_hold :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) ds.awvalid && !ds.awready |=> ds.awvalid && $stable(
      {ds.awid, ds.awaddr, ds.awlen, ds.awsize, ds.awburst}))
  else tb_fail("downstream AW changed before AWREADY");
  a_m_w_hold :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) ds.wvalid && !ds.wready |=> ds.wvalid && $stable(
      {ds.wdata, ds.wstrb, ds.wlast, ds.wuser}))
  else tb_fail("downstream W changed before WREADY");
  a_m_ar_hold :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) ds.arvalid && !ds.arready |=> ds.arvalid && $stable(
      {ds.arid, ds.araddr, ds.arlen, ds.arsize, ds.arburst}))
  else tb_fail("downstream AR changed before ARREADY");
  a_m_bready :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n || run_edges < 2) ds.bready)
  else tb_fail("downstream BREADY low outside reset");
  a_apb_ready :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) apb.psel && apb.penable |-> apb.pready)
  else tb_fail("PREADY low in an access phase");
endmodule
