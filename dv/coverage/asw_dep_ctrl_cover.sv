// Cover points of the depth unit's segment control
module asw_dep_ctrl_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_d16_odd_row,
    input logic i_d32f_row,
    input logic i_ahead_start,
    input logic i_ahead_joined,
    input logic i_ahead_dropped,
    input logic i_ahead_redone,
    input logic i_ahead_preempt,
    input logic i_running,
    input logic i_suspending,
    input logic i_stopping,
    input logic i_give_up_release,
    input logic i_give_up_setup,
    input logic i_stop_setup,
    input logic i_stop_given_up,
    input logic i_start_stopped,
    input logic i_read_error,
    input logic i_write_error
);

  // Row formats
  dep_d16_odd_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_d16_odd_row);

  dep_d32f_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_d32f_row);

  // Reads made ahead for the next row
  dep_ahead_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_start);

  dep_ahead_joined :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_joined);

  dep_ahead_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_dropped);

  dep_ahead_redone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_redone);

  dep_ahead_preempt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_preempt);

  // Give-up and stop
  dep_give_up_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_running ##1 i_suspending);

  dep_give_up_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_give_up_setup);

  dep_give_up_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_give_up_release);

  dep_stop_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_running ##1 i_stopping);

  dep_stop_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_setup);

  dep_stop_given_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_given_up);

  dep_start_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start_stopped);

  // Errors
  dep_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_read_error);

  dep_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write_error);

endmodule
