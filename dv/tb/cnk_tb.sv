// Simulation root: every bench in one build, each one idle unless selected
module cnk_tb;

  tb_common u_common ();
  tb_csr u_csr ();
  tb_rdma u_rdma ();
  tb_wdma u_wdma ();
  tb_rect u_rect ();
  tb_dsi u_dsi ();
  tb_sgm u_sgm ();
  tb_sel u_sel ();
  tb_rev u_rev ();
  tb_post u_post ();
  tb_safe u_safe ();
  tb_ram_tiles u_ram_tiles ();
  tb_top u_top ();

  initial begin
    if (!$test$plusargs("bench=")) begin
      $display("TEST FAILED no +bench=<name> given");
      $finish;
    end
  end

endmodule
