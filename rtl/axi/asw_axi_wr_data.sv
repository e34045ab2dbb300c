// Write data path of the AXI engine.
//
// A queue holds every write that left the issue step, issued or dropped, in grant order. The
// head entry takes its beats from its port: an issued write sends them to W, a dropped one
// discards them and completes when its last beat has been taken. That last beat waits for a
// cycle in which the port gets no write response, so the two completions never meet.
module asw_axi_wr_data
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // From the issue step
    input  logic                           i_push_valid,
    output logic                           o_push_ready,
    input  wq_entry_t                      i_push,
    // Write data ports
    input  logic      [NUM_WR_STREAMS-1:0] i_beat_valid,
    output logic      [NUM_WR_STREAMS-1:0] o_beat_ready,
    input  wr_beat_t  [NUM_WR_STREAMS-1:0] i_beat,
    // Ports that get a write response this cycle
    input  logic      [NUM_WR_STREAMS-1:0] i_port_busy,
    // Completion of a dropped write
    output logic                           o_drop_valid,
    output drop_cpl_t                      o_drop,
    // AXI W
    output logic                           o_wvalid,
    input  logic                           i_wready,
    output beat_t                          o_wdata,
    output strobe_t                        o_wstrb,
    output logic                           o_wlast
);

  // Write queue
  logic      head_valid;
  wq_entry_t head;
  logic      head_pop;

  // Queue occupancy is not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  asw_fifo #(
      .WIDTH($bits(wq_entry_t)),
      .DEPTH(WQ_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_push_valid),
      .o_in_ready (o_push_ready),
      .i_in_data  (i_push),
      .o_out_valid(head_valid),
      .i_out_ready(head_pop),
      .o_out_data (head),
      .o_count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beat selection
  logic     [    LEN_W-1:0] beat_r;
  logic                     head_last;
  logic                     w_ready;
  logic                     beat_take;
  wr_beat_t                 beat;

  // Port signals padded to the port number range, so that a port index never reads past the
  // arrays
  wr_beat_t [MAX_PORTS-1:0] beat_padded;
  logic     [MAX_PORTS-1:0] beat_valid_padded;
  logic     [MAX_PORTS-1:0] port_busy_padded;
  logic                     head_ready;

  always_comb begin
    beat_padded = '0;
    beat_valid_padded = '0;
    port_busy_padded = '0;
    for (int p = 0; p < NUM_WR_STREAMS; p++) begin
      beat_padded[p] = i_beat[p];
      beat_valid_padded[p] = i_beat_valid[p];
      port_busy_padded[p] = i_port_busy[p];
    end
  end

  assign head_last = beat_r == head.len;
  assign beat = beat_padded[head.port];
  assign head_ready = head_valid &&
      (head.send ? w_ready : (!head_last || !port_busy_padded[head.port]));

  always_comb begin
    for (int p = 0; p < NUM_WR_STREAMS; p++)
    o_beat_ready[p] = head_ready && head.port == port_t'(p);
  end

  assign beat_take = head_ready && beat_valid_padded[head.port];
  assign head_pop  = beat_take && head_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (beat_take) begin
      beat_r <= head_last ? '0 : beat_r + 1'b1;
    end
  end

  // Dropped write completes with its last beat
  assign o_drop_valid = head_pop && !head.send;
  assign o_drop.port = head.port;
  assign o_drop.ctx = head.ctx;
  assign o_drop.tag = head.tag;
  assign o_drop.status = head.status;

  // W output buffer
  w_beat_t w_in;
  w_beat_t w_out;

  assign w_in.data   = beat.data;
  assign w_in.strobe = beat.strobe;
  assign w_in.last   = head_last;

  // The beats leave from the skid buffer's output register, because a read
  // pointer in front of o_wdata was the latest path of the whole top
  asw_skid #(
      .WIDTH($bits(w_beat_t))
  ) u_w_buffer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (beat_take && head.send),
      .o_in_ready (w_ready),
      .i_in_data  (w_in),
      .o_out_valid(o_wvalid),
      .i_out_ready(i_wready),
      .o_out_data (w_out)
  );

  assign o_wdata = w_out.data;
  assign o_wstrb = w_out.strobe;
  assign o_wlast = w_out.last;

`ifndef SYNTHESIS
  // Checks
  a_unit_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> beat.last == head_last);

  a_drop_not_on_busy_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop_valid |-> !port_busy_padded[head.port]);

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ));
`endif

endmodule
