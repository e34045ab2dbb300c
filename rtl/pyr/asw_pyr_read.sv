// Read side of the pyramid builder. The planner requests one burst for each
// tile of a strip column, holding only the rows that the strip needs, and a
// burst is requested only when the beat FIFO has room for it. Colour beats are
// converted to luma on the way in. The feeder then hands each column to the
// filter as exactly 19 rows, repeating the edge rows at the frame borders,
// and ends the strip with one column of zeros that flushes the filter. The
// planner can work one strip ahead of the feeder, so the two take their
// strips from separate inputs.
module asw_pyr_read
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_pyr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // The write fields of the strips are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input strip_t i_strip,
    input strip_t i_plan_strip,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   i_strip_start,
    input logic   i_strip_active,
    input logic   i_abort,

    // Planner
    input  logic i_plan_start,
    input  logic i_plan_hold,
    output logic o_plan_done,

    // Read port, stream RS_PYRAMID
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output mem_req_t o_rd_req,
    input  logic     i_rd_cpl_valid,
    // One context at a time and in order, so context and tag are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_cpl_t  i_rd_cpl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Feed to the filter
    input  logic                   i_tile_room,
    output logic                   o_feed_valid,
    output luma_row_t              o_feed_row,
    output logic      [FEED_W-1:0] o_feed_index,
    output column_t                o_feed_column,
    output logic                   o_feed_done,

    output logic o_reads_idle,
    output logic o_error
);

  localparam int OUTSTANDING_W = BEAT_COUNT_W + 1;

  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  // Weighted channels of one texel, summed to luma a cycle later
  typedef struct packed {
    logic [16:0] red;
    logic [17:0] green;
    logic [14:0] blue;
  } weighted_t;

  typedef weighted_t [LANES_IN-1:0] weighted_row_t;

  // Weighted channels of one colour beat (one tile row of eight texels)
  function automatic weighted_row_t weigh(beat_t beat, texel_format_e format);
    weighted_row_t row;
    for (int lane = 0; lane < LANES_IN; lane++) begin
      logic [29:0] texel;
      logic [ 9:0] red;
      logic [ 9:0] green;
      logic [ 9:0] blue;
      texel = beat[32*lane+:30];
      if (format == FMT_RGB10A2) begin
        red   = texel[9:0];
        green = texel[19:10];
        blue  = texel[29:20];
      end else begin
        red   = {2'b00, texel[7:0]};
        green = {2'b00, texel[15:8]};
        blue  = {2'b00, texel[23:16]};
      end
      row[lane].red   = 17'd77 * 17'(red);
      row[lane].green = 18'd150 * 18'(green);
      row[lane].blue  = 15'd29 * 15'(blue);
    end
    return row;
  endfunction

  function automatic luma_row_t weighted_to_luma(weighted_row_t weighted, texel_format_e format);
    luma_row_t row;
    for (int lane = 0; lane < LANES_IN; lane++) begin
      logic [19:0] sum;
      logic [ 9:0] luma;
      sum = 20'(weighted[lane].red) + 20'(weighted[lane].green) + 20'(weighted[lane].blue);
      if (format == FMT_RGB10A2) luma = 10'((sum + 20'd512) >> 10);
      else luma = 10'((sum + 20'd128) >> 8);
      // Full-scale RGB10A2 white gives 256, which is held at 255
      row[lane] = (luma > 10'd255) ? 8'hFF : luma[7:0];
    end
    return row;
  endfunction

  // Planner
  column_t             plan_column_r;
  logic         [ 1:0] plan_tile_r;
  logic                plan_done_r;
  logic                req_valid_r;
  mem_req_t            req_r;
  beat_count_t         reserved_r;
  outstanding_t        outstanding_r;
  tag_t                tag_r;

  logic         [ 2:0] first_in_tile;
  logic         [ 2:0] last_in_tile;
  logic         [ 2:0] first_beat;
  logic         [ 2:0] last_beat;
  beat_count_t         burst_beats;
  logic         [17:0] column_offset;
  logic                plan_last_tile;
  logic                plan_last;
  logic                plan;
  logic                req_accept;
  logic                fifo_pop;

  assign first_in_tile = (plan_tile_r == '0) ? i_plan_strip.first_row[2:0] : 3'd0;
  assign last_in_tile = (plan_tile_r == i_plan_strip.tile_rows) ? i_plan_strip.last_row[2:0] : 3'd7;
  assign first_beat = i_plan_strip.colour ? first_in_tile : {2'b00, first_in_tile[2]};
  assign last_beat = i_plan_strip.colour ? last_in_tile : {2'b00, last_in_tile[2]};
  assign burst_beats = beat_count_t'(last_beat) - beat_count_t'(first_beat) + 1'b1;
  assign column_offset = i_plan_strip.colour ? {1'b0, plan_column_r, 8'h00} :
      {3'b000, plan_column_r, 6'h00};
  assign plan_last_tile = plan_tile_r == i_plan_strip.tile_rows;
  assign plan_last = plan_last_tile && plan_column_r == i_plan_strip.in_columns - 1'b1;
  assign req_accept = o_rd_req_valid && i_rd_req_ready;

  // Planning stops once the running strip has nothing left but its release, so that no request
  // is left presented after the release
  assign plan = i_strip_active && !i_plan_start && !i_plan_hold && !i_abort && !plan_done_r &&
      (!req_valid_r || req_accept) &&
      32'(reserved_r) + 32'(burst_beats) <= BEAT_FIFO_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_column_r <= '0;
      plan_tile_r   <= '0;
      plan_done_r   <= 1'b1;
      req_valid_r   <= 1'b0;
      req_r         <= '0;
      reserved_r    <= '0;
      outstanding_r <= '0;
      tag_r         <= '0;
    end else begin
      // Beats of an earlier strip may still be reserved when the planner starts a strip
      if (i_abort) reserved_r <= '0;
      else reserved_r <= reserved_r + (plan ? burst_beats : '0) - beat_count_t'(fifo_pop);

      if (i_plan_start) begin
        plan_column_r <= '0;
        plan_tile_r   <= '0;
        plan_done_r   <= 1'b0;
      end else begin
        if (plan) begin
          plan_tile_r <= plan_last_tile ? '0 : plan_tile_r + 1'b1;
          if (plan_last_tile) plan_column_r <= plan_column_r + 1'b1;
          if (plan_last) plan_done_r <= 1'b1;
        end
        if (i_abort) plan_done_r <= 1'b1;
      end

      // A request once presented stays until it is taken, also after an abort
      if (plan) begin
        req_valid_r <= 1'b1;
        req_r.ctx <= i_plan_strip.ctx;
        req_r.addr  <= i_plan_strip.in_row_addr[plan_tile_r] + ADDR_W'(column_offset) +
            ADDR_W'({first_beat, 5'd0});
        req_r.len <= LEN_W'(last_beat - first_beat);
        req_r.tag <= tag_r;
        tag_r <= tag_r + 1'b1;
      end else if (req_accept) begin
        req_valid_r <= 1'b0;
      end

      outstanding_r <= outstanding_r + outstanding_t'(req_accept) -
          outstanding_t'(i_rd_cpl_valid && i_rd_cpl.last);
    end
  end

  assign o_rd_req_valid = req_valid_r && i_rst_n;
  assign o_rd_req = req_r;
  assign o_reads_idle = !req_valid_r && outstanding_r == '0;
  assign o_plan_done = plan_done_r;

  // Completions, weighed as they arrive and converted to luma a cycle later
  logic          cpl_valid_r;
  beat_t         cpl_data_r;
  weighted_row_t weighted_r;
  logic          push_valid_r;
  beat_t         push_data_r;
  logic          error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r  <= 1'b0;
      cpl_data_r   <= '0;
      weighted_r   <= '0;
      push_valid_r <= 1'b0;
      push_data_r  <= '0;
      error_r      <= 1'b0;
    end else begin
      cpl_valid_r <= i_rd_cpl_valid && i_rd_cpl.status == CPL_OK && !i_abort;
      cpl_data_r  <= i_rd_cpl.data;
      if (i_strip.colour) weighted_r <= weigh(i_rd_cpl.data, i_strip.format);
      push_valid_r <= cpl_valid_r && !i_abort;
      push_data_r <= i_strip.colour ? beat_t'(weighted_to_luma(
          weighted_r, i_strip.format
      )) : cpl_data_r;
      // An error of a read made ahead belongs to the strip planned, so it outlives the strip start.
      // A discard is no error. It comes from a give-up, or from a fault or stop of the context, and
      // the stop that follows a fault ends the strip.
      error_r <= (error_r && !i_plan_start) || (i_rd_cpl_valid && i_rd_cpl.status == CPL_ERROR);
    end
  end

  assign o_error = error_r;

  // Beat FIFO
  logic                     fifo_valid;
  beat_t                    fifo_data;
  // Read only by the checks, because the planner reserves room for every beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     fifo_in_ready;
  logic  [BEAT_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  asw_fifo_ram #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_abort),
      .i_in_valid (push_valid_r),
      .o_in_ready (fifo_in_ready),
      .i_in_data  (push_data_r),
      .o_out_valid(fifo_valid),
      .i_out_ready(fifo_pop),
      .o_out_data (fifo_data),
      .o_count    (fifo_count)
  );

  // Feeder
  column_t                feed_column_r;
  logic      [FEED_W-1:0] feed_index_r;
  logic                   column_active_r;
  logic                   feed_done_r;
  logic      [       4:0] taken_r;
  row_t                   row_r;
  luma_row_t              held_r;
  logic      [       4:0] distinct_rows;
  logic                   virtual_column;
  logic                   take;
  logic                   feed;
  luma_row_t              head_row;
  logic                   column_start;

  assign distinct_rows = 5'(i_strip.last_row - i_strip.first_row) + 1'b1;
  assign virtual_column = feed_column_r == i_strip.in_columns;
  assign take = !virtual_column &&
      (feed_index_r == '0 || (feed_index_r > FEED_W'(i_strip.top_extra) && taken_r != distinct_rows));
  assign feed = column_active_r && !i_abort && (!take || fifo_valid);
  assign fifo_pop = feed && take && (i_strip.colour || row_r[1:0] == 2'd3 || row_r == i_strip.last_row);
  assign head_row = i_strip.colour ? fifo_data[63:0] : fifo_data[64*row_r[1:0]+:64];
  assign column_start = i_strip_active && !i_strip_start && !i_abort && !column_active_r &&
      !feed_done_r && i_tile_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_column_r   <= '0;
      feed_index_r    <= '0;
      column_active_r <= 1'b0;
      feed_done_r     <= 1'b1;
      taken_r         <= '0;
      row_r           <= '0;
      held_r          <= '0;
      o_feed_valid    <= 1'b0;
      o_feed_row      <= '0;
      o_feed_index    <= '0;
      o_feed_column   <= '0;
    end else begin
      o_feed_valid <= feed;
      if (i_strip_start || i_abort) begin
        feed_column_r   <= '0;
        column_active_r <= 1'b0;
        feed_done_r     <= i_abort;
      end else if (column_start) begin
        column_active_r <= 1'b1;
        feed_index_r    <= '0;
        taken_r         <= '0;
        row_r           <= i_strip.first_row;
      end else if (feed) begin
        o_feed_row    <= virtual_column ? '0 : take ? head_row : held_r;
        o_feed_index  <= feed_index_r;
        o_feed_column <= feed_column_r;
        feed_index_r  <= feed_index_r + 1'b1;
        if (take) begin
          held_r  <= head_row;
          taken_r <= taken_r + 1'b1;
          row_r   <= row_r + 1'b1;
        end
        if (feed_index_r == FEED_W'(FEEDS - 1)) begin
          column_active_r <= 1'b0;
          feed_column_r   <= feed_column_r + 1'b1;
          if (virtual_column) feed_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_feed_done = feed_done_r;

`ifndef SYNTHESIS
  // Checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_valid_r |-> fifo_in_ready);

  a_reserved_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reserved_r) <= BEAT_FIFO_DEPTH);

  a_burst_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> 32'(o_rd_req.addr[7:5]) + 32'(o_rd_req.len) < MAX_BEATS);

  a_no_completion_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_cpl_valid && i_rd_cpl.last |-> outstanding_r != '0);
`endif

endmodule
