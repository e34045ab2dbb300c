// Unit test of asw_fifo at depth 3, the output queue of asw_fifo_ram and the strip writer
module tb_asw_fifo_depth3;

  tb_asw_fifo #(
      .USE_RAM(1'b0),
      .WIDTH  (24),
      .DEPTH  (3),
      .SEED   (13),
      .NAME   ("asw_fifo_depth3")
  ) u_test ();

endmodule
