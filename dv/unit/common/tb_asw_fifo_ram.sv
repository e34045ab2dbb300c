// Unit test of asw_fifo_ram, through the shared FIFO testbench
module tb_asw_fifo_ram;

  tb_asw_fifo #(
      .USE_RAM(1'b1),
      .WIDTH  (80),
      .DEPTH  (68),
      .SEED   (12),
      .NAME   ("asw_fifo_ram")
  ) u_test ();

endmodule
