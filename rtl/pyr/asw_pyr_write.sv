// Write side of the pyramid builder: finished luma tiles, one 64-byte burst each
module asw_pyr_write
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_pyr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ctx_t               i_ctx,
    input logic [NUM_CTX-1:0] i_stop,
    input logic               i_slot,
    input logic               i_strip_start,
    input logic               i_abort,

    input  logic      i_tile_valid,
    input  out_tile_t i_tile,
    output logic      o_tile_room,

    // Write port, stream WS_PYRAMID
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output mem_req_t o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_cpl_valid,
    // Responses are told apart by the slot bit of the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_cpl_t  i_wr_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       o_flushed,
    output logic [1:0] o_slot_idle,
    output logic [1:0] o_slot_error
);

  localparam int OUTSTANDING_W = 6;

  typedef enum logic [1:0] {
    WRITE_IDLE    = 2'd0,
    WRITE_REQUEST = 2'd1,
    WRITE_LOW     = 2'd2,
    WRITE_HIGH    = 2'd3
  } write_state_e;

  write_state_e                                       state_r;
  logic         [             1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic         [             1:0]                    error_r;

  logic                                               tile_valid;
  out_tile_t                                          tile;
  logic                                               tile_pop;
  // Read only by the checks, because a column starts only with room for its tile
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               tile_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [TILE_COUNT_W-1:0]                    tile_count;

  logic                                               req_accept;
  logic                                               write_failed;
  logic                                               beat_accept;

  asw_fifo #(
      .WIDTH($bits(out_tile_t)),
      .DEPTH(TILE_FIFO_DEPTH)
  ) u_tiles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_tile_valid),
      .o_in_ready (tile_in_ready),
      .i_in_data  (i_tile),
      .o_out_valid(tile_valid),
      .i_out_ready(tile_pop),
      .o_out_data (tile),
      .o_count    (tile_count)
  );

  assign req_accept = o_wr_req_valid && i_wr_req_ready;
  // A discard of a running context comes from a give-up, whose strip is redone
  assign write_failed = i_wr_cpl.status == CPL_ERROR ||
      (i_wr_cpl.status == CPL_DISCARD && i_stop[i_wr_cpl.ctx]);
  assign beat_accept = o_wr_beat_valid && i_wr_beat_ready;

  // Tiles left after an abort are dropped without a request
  assign tile_pop = (state_r == WRITE_IDLE && tile_valid && i_abort) ||
      (state_r == WRITE_HIGH && beat_accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= WRITE_IDLE;
      outstanding_r <= '0;
      error_r       <= '0;
    end else begin
      case (state_r)
        WRITE_IDLE: begin
          if (tile_valid && !i_abort) state_r <= WRITE_REQUEST;
        end
        // A presented request is kept until taken, even after an abort
        WRITE_REQUEST: begin
          if (req_accept) state_r <= WRITE_LOW;
        end
        WRITE_LOW: begin
          if (beat_accept) state_r <= WRITE_HIGH;
        end
        default: begin
          if (beat_accept) state_r <= WRITE_IDLE;
        end
      endcase

      // The tag's low bit names the strip's slot
      for (int slot = 0; slot < 2; slot++) begin
        outstanding_r[slot] <= outstanding_r[slot] +
            OUTSTANDING_W'(req_accept && i_slot == 1'(slot)) -
            OUTSTANDING_W'(i_wr_cpl_valid && i_wr_cpl.tag[0] == 1'(slot));
        if (i_strip_start && i_slot == 1'(slot)) begin
          error_r[slot] <= 1'b0;
        end else if (i_wr_cpl_valid && i_wr_cpl.tag[0] == 1'(slot) && write_failed) begin
          error_r[slot] <= 1'b1;
        end
      end
    end
  end

  assign o_wr_req_valid = state_r == WRITE_REQUEST && i_rst_n;
  assign o_wr_req.ctx = i_ctx;
  assign o_wr_req.addr = tile.addr;
  assign o_wr_req.len = LEN_W'(1);
  assign o_wr_req.tag = tag_t'(i_slot);

  assign o_wr_beat_valid = (state_r == WRITE_LOW || state_r == WRITE_HIGH) && i_rst_n;
  assign o_wr_beat.data = (state_r == WRITE_HIGH) ? tile.data[511:256] : tile.data[255:0];
  assign o_wr_beat.strobe = (state_r == WRITE_HIGH) ? tile.strobe[63:32] : tile.strobe[31:0];
  assign o_wr_beat.last = state_r == WRITE_HIGH;

  assign o_tile_room = 32'(tile_count) <= TILE_FIFO_DEPTH - 2;
  assign o_flushed = state_r == WRITE_IDLE && !tile_valid;
  assign o_slot_error = error_r;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) o_slot_idle[slot] = outstanding_r[slot] == '0;
  end

`ifndef SYNTHESIS
  // Checks
  a_tile_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_valid |-> tile_in_ready);

  a_no_completion_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_cpl_valid |-> outstanding_r[i_wr_cpl.tag[0]] != '0);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_tile_inside_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> o_wr_req.addr[5:0] == '0);
`endif

endmodule
