// Design state that the testbench sees through bound probes; stays clear on a netlist
package asw_tb_probe_pkg;

  // Scheduler o_boost, [unit][context]
  logic [3:0][7:0] boost;
  bit boost_visible = 1'b0;

endpackage
