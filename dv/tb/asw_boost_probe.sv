// Scheduler boost for the testbench's quota checker, and a count of give-ups, bound to asw_sched's ports
module asw_boost_probe (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [4:0][7:0] i_boost,
    input logic [4:0]      i_give_up
);

  localparam int UNITS = 5;

  logic [UNITS-1:0] give_up_r;
  int unsigned give_up_count[UNITS];
  longint unsigned cycle;
  longint unsigned give_up_since[UNITS];
  longint unsigned give_up_longest[UNITS];
  longint unsigned give_up_first_rise[UNITS];
  longint unsigned give_up_first_fall[UNITS];

  initial asw_tb_probe_pkg::boost_visible = 1'b1;

  always_comb asw_tb_probe_pkg::boost = i_boost;

  // Rises of o_give_up per unit and the longest time it stayed high, printed when any was seen
  always_ff @(posedge i_clk) begin
    cycle <= cycle + 1;
    give_up_r <= i_rst_n ? i_give_up : '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (i_rst_n && i_give_up[unit] && !give_up_r[unit]) begin
        give_up_count[unit]++;
        give_up_since[unit] <= cycle;
        if (give_up_count[unit] == 1) give_up_first_rise[unit] <= cycle;
      end
      if (i_rst_n && !i_give_up[unit] && give_up_r[unit] && give_up_count[unit] == 1) begin
        give_up_first_fall[unit] <= cycle;
      end
      if (give_up_r[unit] && cycle - give_up_since[unit] > give_up_longest[unit]) begin
        give_up_longest[unit] <= cycle - give_up_since[unit];
      end
    end
  end

  final begin
    if (give_up_count.sum() != 0) begin
      $display("PERF give_up_rises pyramid=%0d flow=%0d scatter=%0d warp=%0d depth=%0d", give_up_count[0],
               give_up_count[1], give_up_count[2], give_up_count[3], give_up_count[4]);
      $display("PERF give_up_longest_cycles pyramid=%0d flow=%0d scatter=%0d warp=%0d depth=%0d high_at_end=%b",
               give_up_longest[0], give_up_longest[1], give_up_longest[2], give_up_longest[3],
               give_up_longest[4], give_up_r);
      // Cycles of the first rise and fall on each unit, to place events against a give-up
      $display("PERF give_up_first_cycles pyramid=%0d-%0d flow=%0d-%0d scatter=%0d-%0d warp=%0d-%0d depth=%0d-%0d",
               give_up_first_rise[0], give_up_first_fall[0], give_up_first_rise[1], give_up_first_fall[1],
               give_up_first_rise[2], give_up_first_fall[2], give_up_first_rise[3], give_up_first_fall[3],
               give_up_first_rise[4], give_up_first_fall[4]);
    end
  end

endmodule

bind asw_sched asw_boost_probe u_boost_probe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_boost(o_boost),
    .i_give_up(o_give_up)
);
