// Known-value check on the regulator grants, run beside the unit bench at gate level.
module gls_regulator;

  integer checks = 0;
  bit reset_seen = 1'b0;

  // Once reset is released, the grants and admission controls must be known
  always @(posedge tb_regulator.clk) begin
    if (reset_seen && tb_regulator.rst_n === 1'b1) begin
      checks = checks + 1;
      if ((^{tb_regulator.rd_grant, tb_regulator.rd_adm_valid, tb_regulator.rd_adm_port,
             tb_regulator.wr_grant, tb_regulator.wr_adm_valid, tb_regulator.wr_adm_port,
             tb_regulator.job_grant, tb_regulator.wr_adm_job}) === 1'bx)
      begin
        $display("TEST FAILED: unknown control output (cycle %0d)", tb_regulator.cycle);
        $fatal(1, "unknown control output");
      end
    end
    if (tb_regulator.rst_n === 1'b0) reset_seen = 1'b1;
  end

  final $display("known-value checks: %0d", checks);

endmodule
