  // SECOND TOP WITH EVERY GATE OPEN
  ime_up_if open0 (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ime_up_if open1 (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ime_ds_if open_ds (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ime_apb_if open_apb (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  ime_ent_if open_ent (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  ime_top dut_open (
    .i_clk       (clk),
    .i_rst_n     (ctrl.rst_n),
    .i_test_en   (1'b1),
    .i_s0_awid   (up0.awid),
    .i_s0_awaddr (up0.awaddr),
    .i_s0_awlen  (up0.awlen),
    .i_s0_awsize (up0.awsize),
    .i_s0_awburst(up0.awburst),
    .i_s0_awuser (up0.awuser),
    .i_s0_awvalid(up0.awvalid),
    .o_s0_awready(open0.awready),
    .i_s0_wdata  (up0.wdata),
    .i_s0_wstrb  (up0.wstrb),
    .i_s0_wlast  (up0.wlast),
    .i_s0_wvalid (up0.wvalid),
    .o_s0_wready (open0.wready),
    .o_s0_bid    (open0.bid),
    .o_s0_bresp  (open0.bresp),
    .o_s0_bvalid (open0.bvalid),
    .i_s0_bready (up0.bready),
    .i_s0_arid   (up0.arid),
    .i_s0_araddr (up0.araddr),
    .i_s0_arlen  (up0.arlen),
    .i_s0_arsize (up0.arsize),
    .i_s0_arburst(up0.arburst),
    .i_s0_aruser (up0.aruser),
    .i_s0_arvalid(up0.arvalid),
    .o_s0_arready(open0.arready),
    .o_s0_rid    (open0.rid),
    .o_s0_rdata  (open0.rdata),
    .o_s0_rresp  (open0.rresp),
    .o_s0_rlast  (open0.rlast),
    .o_s0_rvalid (open0.rvalid),
    .i_s0_rready (up0.rready),
    .i_s1_awid   (up1.awid),
    .i_s1_awaddr (up1.awaddr),
    .i_s1_awlen  (up1.awlen),
    .i_s1_awsize (up1.awsize),
    .i_s1_awburst(up1.awburst),
    .i_s1_awuser (up1.awuser),
    .i_s1_awvalid(up1.awvalid),
    .o_s1_awready(open1.awready),
    .i_s1_wdata  (up1.wdata),
    .i_s1_wstrb  (up1.wstrb),
    .i_s1_wlast  (up1.wlast),
    .i_s1_wvalid (up1.wvalid),
    .o_s1_wready (open1.wready),
    .o_s1_bid    (open1.bid),
    .o_s1_bresp  (open1.bresp),
    .o_s1_bvalid (open1.bvalid),
    .i_s1_bready (up1.bready),
    .i_s1_arid   (up1.arid),
    .i_s1_araddr (up1.araddr),
    .i_s1_arlen  (up1.arlen),
    .i_s1_arsize (up1.arsize),
    .i_s1_arburst(up1.arburst),
    .i_s1_aruser (up1.aruser),
    .i_s1_arvalid(up1.arvalid),
    .o_s1_arready(open1.arready),
    .o_s1_rid    (open1.rid),
    .o_s1_rdata  (open1.rdata),
    .o_s1_rresp  (open1.rresp),
    .o_s1_rlast  (open1.rlast),
    .o_s1_rvalid (open1.rvalid),
    .i_s1_rready (up1.rready),
    .o_m_awid    (open_ds.awid),
    .o_m_awaddr  (open_ds.awaddr),
    .o_m_awlen   (open_ds.awlen),
    .o_m_awsize  (open_ds.awsize),
    .o_m_awburst (open_ds.awburst),
    .o_m_awvalid (open_ds.awvalid),
    .i_m_awready (ds.awready),
    .o_m_wdata   (open_ds.wdata),
    .o_m_wstrb   (open_ds.wstrb),
    .o_m_wlast   (open_ds.wlast),
    .o_m_wuser   (open_ds.wuser),
    .o_m_wvalid  (open_ds.wvalid),
    .i_m_wready  (ds.wready),
    .i_m_bid     (ds.bid),
    .i_m_bresp   (ds.bresp),
    .i_m_bvalid  (ds.bvalid),
    .o_m_bready  (open_ds.bready),
    .o_m_arid    (open_ds.arid),
    .o_m_araddr  (open_ds.araddr),
    .o_m_arlen   (open_ds.arlen),
    .o_m_arsize  (open_ds.arsize),
    .o_m_arburst (open_ds.arburst),
    .o_m_arvalid (open_ds.arvalid),
    .i_m_arready (ds.arready),
    .i_m_rid     (ds.rid),
    .i_m_rdata   (ds.rdata),
    .i_m_rresp   (ds.rresp),
    .i_m_rlast   (ds.rlast),
    .i_m_ruser   (ds.ruser),
    .i_m_rvalid  (ds.rvalid),
    .o_m_rready  (open_ds.rready),
    .i_psel      (apb.psel),
    .i_penable   (apb.penable),
    .i_pwrite    (apb.pwrite),
    .i_paddr     (apb.paddr),
    .i_pwdata    (apb.pwdata),
    .i_pstrb     (apb.pstrb),
    .o_prdata    (open_apb.prdata),
    .o_pready    (open_apb.pready),
    .o_pslverr   (open_apb.pslverr),
    .i_ent_valid (ent.valid),
    .i_ent_data  (ent.data),
    .o_ent_ready (open_ent.ready),
    .o_irq       (open_apb.irq)
  );

  // PORT COMPARE
  // Outputs are compared in the middle of the cycle, once every input has settled, from the first
  // clock edge in reset on. Before that edge the two tops hold different random start states.
  // BRESP and RRESP are compared only with their valid, and PRDATA and PSLVERR in access phases.
  // Between transfers they follow storage without reset, which starts from different random values
  // in the two tops.
  bit twin_armed;
  always @(posedge clk) if (!ctrl.rst_n) twin_armed <= 1;

  function automatic void twin_differs(string name, logic [LINE_W-1:0] gated, logic [LINE_W-1:0] open);
    tb_fail($sformatf("twin tops differ on %s: gated top %0h, open top %0h", name, gated, open));
  endfunction

`define IME_TWIN_SAME(name, gated, open) if ((gated) !== (open)) twin_differs(name, (gated), (open));

  always @(negedge clk) begin
    if (twin_armed) begin
      `IME_TWIN_SAME("o_s0_awready", up0.awready, open0.awready)
      `IME_TWIN_SAME("o_s0_wready", up0.wready, open0.wready)
      if (up0.bvalid) `IME_TWIN_SAME("o_s0_bresp", up0.bresp, open0.bresp)
      `IME_TWIN_SAME("o_s0_bvalid", up0.bvalid, open0.bvalid)
      `IME_TWIN_SAME("o_s0_arready", up0.arready, open0.arready)
      if (up0.rvalid) `IME_TWIN_SAME("o_s0_rresp", up0.rresp, open0.rresp)
      `IME_TWIN_SAME("o_s0_rvalid", up0.rvalid, open0.rvalid)
      `IME_TWIN_SAME("o_s1_awready", up1.awready, open1.awready)
      `IME_TWIN_SAME("o_s1_wready", up1.wready, open1.wready)
      if (up1.bvalid) `IME_TWIN_SAME("o_s1_bresp", up1.bresp, open1.bresp)
      `IME_TWIN_SAME("o_s1_bvalid", up1.bvalid, open1.bvalid)
      `IME_TWIN_SAME("o_s1_arready", up1.arready, open1.arready)
      if (up1.rvalid) `IME_TWIN_SAME("o_s1_rresp", up1.rresp, open1.rresp)
      `IME_TWIN_SAME("o_s1_rvalid", up1.rvalid, open1.rvalid)
      `IME_TWIN_SAME("o_m_awvalid", ds.awvalid, open_ds.awvalid)
      `IME_TWIN_SAME("o_m_wvalid", ds.wvalid, open_ds.wvalid)
      `IME_TWIN_SAME("o_m_bready", ds.bready, open_ds.bready)
      `IME_TWIN_SAME("o_m_arvalid", ds.arvalid, open_ds.arvalid)
      `IME_TWIN_SAME("o_m_rready", ds.rready, open_ds.rready)
      if (apb.psel && apb.penable) `IME_TWIN_SAME("o_prdata", apb.prdata, open_apb.prdata)
      `IME_TWIN_SAME("o_pready", apb.pready, open_apb.pready)
      if (apb.psel && apb.penable) `IME_TWIN_SAME("o_pslverr", apb.pslverr, open_apb.pslverr)
      `IME_TWIN_SAME("o_ent_ready", ent.ready, open_ent.ready)
      `IME_TWIN_SAME("o_irq", apb.irq, open_apb.irq)
      if (up0.bvalid) begin
        `IME_TWIN_SAME("o_s0_bid", up0.bid, open0.bid)
      end
      if (up0.rvalid) begin
        `IME_TWIN_SAME("o_s0_rid", up0.rid, open0.rid)
        `IME_TWIN_SAME("o_s0_rdata", up0.rdata, open0.rdata)
        `IME_TWIN_SAME("o_s0_rlast", up0.rlast, open0.rlast)
      end
      if (up1.bvalid) begin
        `IME_TWIN_SAME("o_s1_bid", up1.bid, open1.bid)
      end
      if (up1.rvalid) begin
        `IME_TWIN_SAME("o_s1_rid", up1.rid, open1.rid)
        `IME_TWIN_SAME("o_s1_rdata", up1.rdata, open1.rdata)
        `IME_TWIN_SAME("o_s1_rlast", up1.rlast, open1.rlast)
      end
      if (ds.awvalid) begin
        `IME_TWIN_SAME("o_m_awid", ds.awid, open_ds.awid)
        `IME_TWIN_SAME("o_m_awaddr", ds.awaddr, open_ds.awaddr)
        `IME_TWIN_SAME("o_m_awlen", ds.awlen, open_ds.awlen)
        `IME_TWIN_SAME("o_m_awsize", ds.awsize, open_ds.awsize)
        `IME_TWIN_SAME("o_m_awburst", ds.awburst, open_ds.awburst)
      end
      if (ds.wvalid) begin
        `IME_TWIN_SAME("o_m_wdata", ds.wdata, open_ds.wdata)
        `IME_TWIN_SAME("o_m_wstrb", ds.wstrb, open_ds.wstrb)
        `IME_TWIN_SAME("o_m_wlast", ds.wlast, open_ds.wlast)
        `IME_TWIN_SAME("o_m_wuser", ds.wuser, open_ds.wuser)
      end
      if (ds.arvalid) begin
        `IME_TWIN_SAME("o_m_arid", ds.arid, open_ds.arid)
        `IME_TWIN_SAME("o_m_araddr", ds.araddr, open_ds.araddr)
        `IME_TWIN_SAME("o_m_arlen", ds.arlen, open_ds.arlen)
        `IME_TWIN_SAME("o_m_arsize", ds.arsize, open_ds.arsize)
        `IME_TWIN_SAME("o_m_arburst", ds.arburst, open_ds.arburst)
      end
    end
  end

`undef IME_TWIN_SAME
