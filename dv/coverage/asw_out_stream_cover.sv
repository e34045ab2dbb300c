// Cover points of the stream output
module asw_out_stream_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_hdr_valid,
    input logic       i_hdr_ready,
    input logic [1:0] i_hdr_channel,
    input logic       i_hdr_error,
    input logic       i_watchdog_event
);

  logic header;

  assign header = i_hdr_valid && i_hdr_ready;

  // Strips per channel
  stream_channel_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header && i_hdr_channel == 2'd0);

  stream_channel_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header && i_hdr_channel == 2'd1);

  stream_channel_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header && i_hdr_channel == 2'd2);

  stream_channel_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header && i_hdr_channel == 2'd3);

  // Stopped strip closed, and a stalled sink
  stream_stopped_closed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) header && i_hdr_error);

  stream_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_watchdog_event);

endmodule
