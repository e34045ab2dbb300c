// Source row fetch and block feed of the vector scatter.
//
// We read the job's source rows in order, vectors and then depth, into two
// row slots, so that the next row is in flight while the current one is
// splatted. A parallax job without motion reads the depth alone. Each burst has its own tag, and a tag is reused only after its
// last beat, so beats of a dropped job can never land in a later job's slot.
// The feed then reads a complete slot back one block a clock.
module asw_scat_fetch
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_scat_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_job_start,
    input  logic                      i_kill,
    // Only the source fields of the job are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scat_job_t                 i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_slot_release,
    input  logic                      i_slot_release_index,
    output logic      [NUM_SLOTS-1:0] o_slot_ready,
    output logic      [NUM_SLOTS-1:0] o_slot_error,
    input  logic                      i_feed_start,
    input  logic                      i_feed_slot,
    output logic                      o_block_valid,
    output block_in_t                 o_block,
    output logic                      o_feed_idle,
    output logic                      o_rd_req_valid,
    input  logic                      i_rd_req_ready,
    output mem_req_t                  o_rd_req,
    input  logic                      i_rd_cpl_valid,
    input  rd_cpl_t                   i_rd_cpl,
    output logic      [  NUM_CTX-1:0] o_ctx_pending,
    output logic                      o_reads_idle
);

  localparam int TAG_BITS = 1 + 1 + BURST_W;
  localparam int NUM_TAGS = 2 ** TAG_BITS;
  localparam int VEC_RAM_WORDS = NUM_SLOTS * (2 ** VEC_BEAT_W);
  localparam int DEPTH_RAM_WORDS = NUM_SLOTS * (2 ** DEPTH_BEAT_W);
  localparam int BURST_COUNT_W = 4;

  typedef logic [TAG_BITS-1:0] local_tag_t;
  typedef logic [BURST_COUNT_W-1:0] burst_count_t;

  // Row geometry of the job
  ctx_t                            ctx_r;
  block_t                          rows_r;
  logic         [     BURST_W-1:0] vec_last_burst_r;
  logic         [       LEN_W-1:0] vec_last_len_r;
  logic         [     BURST_W-1:0] depth_last_burst_r;
  logic         [       LEN_W-1:0] depth_last_len_r;
  burst_count_t                    row_bursts_r;

  logic         [  VEC_BEAT_W-1:0] vec_beats;
  logic         [DEPTH_BEAT_W-1:0] depth_beats;
  logic                            vectors;

  assign vectors     = !(i_job.desc.parallax_enable && i_job.desc.depth_enable) || i_job.desc.motion_enable;
  assign vec_beats = VEC_BEAT_W'((10'(i_job.desc.blocks_wide) + 10'd7) >> 3);
  assign depth_beats = DEPTH_BEAT_W'((10'(i_job.desc.blocks_wide) + 10'd15) >> 4);

  // The sequencer takes the next job's fields two cycles before the start
  // reaches us, so the context and height are kept for the job being read
  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      ctx_r <= i_job.ctx;
      rows_r <= i_job.desc.blocks_high;
      vec_last_burst_r <= BURST_W'((vec_beats - 1'b1) >> 3);
      vec_last_len_r <= LEN_W'(vec_beats - 1'b1);
      depth_last_burst_r <= BURST_W'((depth_beats - 1'b1) >> 3);
      depth_last_len_r <= LEN_W'(depth_beats - 1'b1);
      row_bursts_r       <= (vectors ? BURST_COUNT_W'((vec_beats - 1'b1) >> 3) + 1'b1 : '0) +
          (i_job.desc.depth_enable ? BURST_COUNT_W'((depth_beats - 1'b1) >> 3) + 1'b1 : '0);
    end
  end

  // Request state
  logic                                      live_r;
  logic                                      filling_r;
  logic         [    ROW_W-1:0]              row_r;
  logic                                      kind_r;
  logic         [  BURST_W-1:0]              burst_r;
  addr_t                                     src_addr_r;
  addr_t                                     depth_addr_r;
  addr_t                                     burst_addr_r;
  logic                                      upper_pending_r;
  logic                                      src_carry_r;
  logic                                      depth_carry_r;
  logic                                      req_valid_r;
  logic                                      req_stale_r;
  mem_req_t                                  req_r;

  logic         [NUM_SLOTS-1:0]              slot_owned_r;
  burst_count_t [NUM_SLOTS-1:0]              slot_expect_r;
  burst_count_t [NUM_SLOTS-1:0]              slot_got_r;
  logic         [NUM_SLOTS-1:0]              slot_error_r;

  logic         [ NUM_TAGS-1:0]              tag_busy_r;
  logic         [ NUM_TAGS-1:0]              tag_drop_r;
  logic         [ NUM_TAGS-1:0][BURST_W-1:0] tag_beat_r;

  logic                                      reset_job;
  logic                                      begin_row;
  logic                                      load;
  logic                                      accept;
  logic                                      last_burst;
  local_tag_t                                next_tag;
  local_tag_t                                accept_tag;
  logic                                      row_slot;

  assign reset_job = i_job_start || i_kill;
  assign row_slot = row_r[0];
  assign next_tag = {row_slot, kind_r, burst_r};
  assign last_burst = kind_r ? burst_r == depth_last_burst_r : burst_r == vec_last_burst_r;
  assign begin_row  = live_r && !filling_r && !upper_pending_r &&
      (row_r < ROW_W'(rows_r)) && !slot_owned_r[row_slot];
  assign load = live_r && filling_r && !req_valid_r && !tag_busy_r[next_tag];
  assign accept = req_valid_r && i_rd_req_ready;
  assign accept_tag = local_tag_t'(req_r.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= 1'b0;
      filling_r   <= 1'b0;
      row_r       <= '0;
      kind_r      <= 1'b0;
      burst_r     <= '0;
      req_valid_r <= 1'b0;
      req_stale_r <= 1'b0;
    end else begin
      if (accept) begin
        req_valid_r <= 1'b0;
        req_stale_r <= 1'b0;
      end

      if (reset_job) begin
        live_r    <= i_job_start;
        filling_r <= 1'b0;
        row_r     <= '0;
        kind_r    <= 1'b0;
        burst_r   <= '0;
        if (req_valid_r && !accept) req_stale_r <= 1'b1;
      end else if (begin_row) begin
        filling_r <= 1'b1;
        kind_r    <= !vectors;
        burst_r   <= '0;
      end else if (load) begin
        req_valid_r <= 1'b1;
        if (!last_burst) begin
          burst_r <= burst_r + 1'b1;
        end else if (!kind_r && i_job.desc.depth_enable) begin
          kind_r  <= 1'b1;
          burst_r <= '0;
        end else begin
          filling_r <= 1'b0;
          row_r     <= row_r + 1'b1;
        end
      end
    end
  end

  // Row addresses step by the pitch in two halves on two cycles, to keep a
  // 32-bit add out of one stage. The next row waits for the upper half.
  logic        row_advance;
  logic [16:0] src_low;
  logic [16:0] depth_low;

  assign row_advance = load && last_burst && (kind_r || !i_job.desc.depth_enable);
  assign src_low     = 17'(src_addr_r[23:8]) + 17'(i_job.desc.src_pitch[23:8]);
  assign depth_low   = 17'(depth_addr_r[23:8]) + 17'(i_job.desc.depth_pitch[23:8]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_pending_r <= 1'b0;
    end else begin
      upper_pending_r <= row_advance && !reset_job;
    end

    if (i_job_start) begin
      src_addr_r   <= i_job.desc.src_base;
      depth_addr_r <= i_job.desc.depth_base;
    end else if (row_advance) begin
      src_addr_r[23:8]   <= src_low[15:0];
      depth_addr_r[23:8] <= depth_low[15:0];
      src_carry_r        <= src_low[16];
      depth_carry_r      <= depth_low[16];
    end else if (upper_pending_r) begin
      src_addr_r[ADDR_W-1:24] <= src_addr_r[ADDR_W-1:24] + (ADDR_W - 24)'(i_job.desc.src_pitch[31:24]) +
          (ADDR_W - 24)'(src_carry_r);
      depth_addr_r[ADDR_W-1:24] <= depth_addr_r[ADDR_W-1:24] +
          (ADDR_W - 24)'(i_job.desc.depth_pitch[31:24]) + (ADDR_W - 24)'(depth_carry_r);
    end
  end

  // Request contents
  always_ff @(posedge i_clk) begin
    if (load) begin
      req_r.ctx <= ctx_r;
      req_r.addr <= burst_addr_r;
      req_r.len <= !last_burst ? LEN_W'(MAX_BEATS - 1) : kind_r ? depth_last_len_r : vec_last_len_r;
      req_r.tag <= tag_t'(next_tag);
    end
  end

  // Address of the next burst
  always_ff @(posedge i_clk) begin
    if (begin_row) begin
      burst_addr_r <= vectors ? src_addr_r : depth_addr_r;
    end else if (load && !last_burst) begin
      burst_addr_r <= next_burst(burst_addr_r);
    end else if (load && !kind_r) begin
      burst_addr_r <= depth_addr_r;
    end
  end

  // Completions, registered first to keep the port off the buffer write path
  logic    cpl_valid_r;
  rd_cpl_t cpl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else begin
      cpl_valid_r <= i_rd_cpl_valid;
    end
    cpl_r <= i_rd_cpl;
  end

  local_tag_t                  cpl_tag;
  logic                        cpl_live;
  logic                        cpl_ok;
  logic                        cpl_slot;
  logic                        cpl_kind;
  logic                        vec_write;
  logic                        depth_write;
  logic       [VEC_BEAT_W-1:0] cpl_beat;

  assign cpl_tag     = local_tag_t'(cpl_r.tag);
  assign cpl_live    = cpl_valid_r && tag_busy_r[cpl_tag] && !tag_drop_r[cpl_tag];
  assign cpl_ok      = cpl_r.status == CPL_OK;
  assign cpl_slot    = cpl_tag[TAG_BITS-1];
  assign cpl_kind    = cpl_tag[BURST_W];
  assign cpl_beat    = {cpl_tag[BURST_W-1:0], tag_beat_r[cpl_tag]};
  assign vec_write   = cpl_live && cpl_ok && !cpl_kind;
  assign depth_write = cpl_live && cpl_ok && cpl_kind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_busy_r <= '0;
      tag_drop_r <= '0;
      tag_beat_r <= '0;
      slot_owned_r <= '0;
      slot_got_r <= '0;
      slot_error_r <= '0;
      slot_expect_r <= '0;
    end else begin
      if (cpl_valid_r && tag_busy_r[cpl_tag]) begin
        tag_beat_r[cpl_tag] <= tag_beat_r[cpl_tag] + 1'b1;
        if (cpl_r.last) tag_busy_r[cpl_tag] <= 1'b0;
      end
      if (cpl_live && !cpl_ok) slot_error_r[cpl_slot] <= 1'b1;
      if (cpl_live && cpl_r.last) slot_got_r[cpl_slot] <= slot_got_r[cpl_slot] + 1'b1;

      if (i_slot_release) slot_owned_r[i_slot_release_index] <= 1'b0;

      if (begin_row) begin
        slot_owned_r[row_slot]  <= 1'b1;
        slot_expect_r[row_slot] <= row_bursts_r;
        slot_got_r[row_slot]    <= '0;
        slot_error_r[row_slot]  <= 1'b0;
      end

      // Beats still due to a dropped job are thrown away as they come
      if (reset_job) begin
        tag_drop_r   <= tag_drop_r | tag_busy_r;
        slot_owned_r <= '0;
        slot_got_r   <= '0;
        slot_error_r <= '0;
      end

      if (accept) begin
        tag_busy_r[accept_tag] <= 1'b1;
        tag_drop_r[accept_tag] <= req_stale_r || reset_job;
        tag_beat_r[accept_tag] <= '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_slot_ready[s] = slot_owned_r[s] && slot_got_r[s] == slot_expect_r[s];
      o_slot_error[s] = slot_error_r[s];
    end
  end

  // Row buffers
  logic                                vec_read;
  logic  [  $clog2(VEC_RAM_WORDS)-1:0] vec_read_address;
  beat_t                               vec_data;
  logic                                depth_read;
  logic  [$clog2(DEPTH_RAM_WORDS)-1:0] depth_read_address;
  beat_t                               depth_data;

  asw_ram_1r1w #(
      .WORDS(VEC_RAM_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_vec_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (vec_read),
      .i_read_address (vec_read_address),
      .o_read_data    (vec_data),
      .i_write_enable (vec_write),
      .i_write_address({cpl_slot, cpl_beat}),
      .i_write_data   (cpl_r.data)
  );

  asw_ram_1r1w #(
      .WORDS(DEPTH_RAM_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_depth_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (depth_read),
      .i_read_address (depth_read_address),
      .o_read_data    (depth_data),
      .i_write_enable (depth_write),
      .i_write_address({cpl_slot, DEPTH_BEAT_W'(cpl_beat)}),
      .i_write_data   (cpl_r.data)
  );

  // Feed, one block a clock. The buffers hold their output between reads, so
  // each beat is read once, in the cycle before its first block.
  logic      feeding_r;
  logic      feed_slot_r;
  block_t    bx_r;
  logic      block_valid_r;
  block_in_t block_r;
  logic      feed_last;

  assign feed_last = bx_r == i_job.desc.blocks_wide - 1'b1;

  always_comb begin
    vec_read           = 1'b0;
    depth_read         = 1'b0;
    vec_read_address   = {feed_slot_r, VEC_BEAT_W'(bx_r >> 3) + 1'b1};
    depth_read_address = {feed_slot_r, DEPTH_BEAT_W'(bx_r >> 4) + 1'b1};
    if (i_feed_start) begin
      vec_read           = vectors;
      depth_read         = i_job.desc.depth_enable;
      vec_read_address   = {i_feed_slot, VEC_BEAT_W'(0)};
      depth_read_address = {i_feed_slot, DEPTH_BEAT_W'(0)};
    end else if (feeding_r && !i_kill && !feed_last) begin
      vec_read   = vectors && bx_r[2:0] == 3'd7;
      depth_read = i_job.desc.depth_enable && bx_r[3:0] == 4'd15;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feeding_r     <= 1'b0;
      block_valid_r <= 1'b0;
    end else begin
      block_valid_r <= feeding_r && !i_kill;
      if (i_feed_start) begin
        feeding_r <= 1'b1;
      end else if (i_kill || feed_last) begin
        feeding_r <= 1'b0;
      end
    end
  end

  logic [2*VEC_W-1:0] vec_word;
  logic [15:0] depth_word;

  assign vec_word   = vec_data[32*bx_r[2:0]+:2*VEC_W];
  assign depth_word = depth_data[16*bx_r[3:0]+:16];

  always_ff @(posedge i_clk) begin
    if (i_feed_start) begin
      feed_slot_r <= i_feed_slot;
      bx_r        <= '0;
    end else if (feeding_r) begin
      bx_r <= bx_r + 1'b1;
    end

    if (feeding_r) begin
      block_r.vx    <= vectors ? vec_word[VEC_W-1:0] : '0;
      block_r.vy    <= vectors ? vec_word[2*VEC_W-1:VEC_W] : '0;
      block_r.depth <= i_job.desc.depth_enable ? depth_word : '0;
      block_r.bx    <= bx_r;
    end
  end

  // Pending reads, from the job start until the last burst of its last row
  // has been taken. The bit must not fall between two bursts or two rows,
  // because the scheduler ends a drain boost when it falls.
  always_comb begin
    o_ctx_pending = '0;
    if (live_r && row_r < ROW_W'(rows_r)) o_ctx_pending[ctx_r] = 1'b1;
    if (req_valid_r) o_ctx_pending[req_r.ctx] = 1'b1;
  end

  // Outputs
  assign o_rd_req_valid = i_rst_n && req_valid_r;
  assign o_rd_req       = req_r;
  assign o_block_valid  = block_valid_r;
  assign o_block        = block_r;
  assign o_feed_idle    = !feeding_r && !block_valid_r;
  assign o_reads_idle   = !req_valid_r && tag_busy_r == '0;

  logic unused_fetch;
  assign unused_fetch = ^{cpl_r.ctx, cpl_r.tag[TAG_W-1:TAG_BITS]};

`ifndef SYNTHESIS
  // Checks
  a_feed_needs_ready_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_feed_start |-> o_slot_ready[i_feed_slot] && !feeding_r);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_completion_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_valid_r |-> tag_busy_r[cpl_tag]);

  a_no_refill_while_feeding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      feeding_r && (vec_write || depth_write) |-> cpl_slot != feed_slot_r);
`endif

endmodule
