// Long fairness run of the AXI engine testbench
module tb_asw_axi_fairness;

  tb_asw_axi_engine #(.TEST("fairness")) u_tb ();

endmodule
