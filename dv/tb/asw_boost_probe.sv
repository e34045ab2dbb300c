// Scheduler boost for the testbench's quota checker, bound to asw_sched's output port
module asw_boost_probe (
    input logic [3:0][7:0] i_boost
);

  initial asw_tb_probe_pkg::boost_visible = 1'b1;

  always_comb asw_tb_probe_pkg::boost = i_boost;

endmodule

bind asw_sched asw_boost_probe u_boost_probe (.i_boost(o_boost));
