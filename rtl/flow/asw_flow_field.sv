// Start vectors of a block row. For a level below the top we read the two
// coarse field rows that the row's upsampling needs into a small buffer and
// walk it once, one coarse column every three cycles, emitting the fine
// vectors in order. The top level emits zeros. The save block is read here too.
module asw_flow_field
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_flow_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row fetch and upsampling
    input logic         i_fetch,
    input ctx_t         i_ctx,
    input logic         i_zero,
    input addr_t        i_row_a_addr,
    input addr_t        i_row_b_addr,
    input block_index_t i_coarse_words,
    input block_index_t i_fine_words,
    input logic         i_cancel,

    // Save block read
    input  logic  i_restore,
    input  addr_t i_restore_addr,
    output logic  o_restore_valid,
    output beat_t o_restore_beat,

    // Start vectors in block order
    output logic         o_vec_valid,
    output block_index_t o_vec_index,
    output flow_vec_t    o_vec_x,
    output flow_vec_t    o_vec_y,

    output logic               o_busy,
    output logic               o_error,
    output logic [NUM_CTX-1:0] o_ctx_busy,

    // Read port
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output mem_req_t o_rd_req,
    input  logic     i_rd_cpl_valid,
    input  rd_cpl_t  i_rd_cpl
);

  localparam int BUFFER_WORDS = 64;
  localparam int BUFFER_ADDR_W = $clog2(BUFFER_WORDS);
  localparam int MAX_BURSTS = 4;
  localparam int OUTSTANDING_W = 4;
  localparam int SUM_W = FLOW_VEC_W + 6;
  localparam logic [TAG_W-1:0] RESTORE_TAG = TAG_W'(1 << (TAG_W - 1));

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_ZERO,
    WALK_FIRST_A,
    WALK_FIRST_B,
    WALK_FIRST_C,
    WALK_B,
    WALK_C,
    WALK_D
  } walk_e;

  // Job of the current fetch
  ctx_t         ctx_r;
  addr_t        row_a_r;
  addr_t        row_b_r;
  block_index_t coarse_words_r;
  block_index_t fine_words_r;
  logic         restore_pending_r;
  addr_t        restore_addr_r;

  always_ff @(posedge i_clk) begin
    if (i_fetch) begin
      row_a_r        <= i_row_a_addr;
      row_b_r        <= i_row_b_addr;
      coarse_words_r <= i_coarse_words;
      fine_words_r   <= i_fine_words;
    end
    if (i_restore) begin
      restore_addr_r <= i_restore_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
    end else if (i_fetch || i_restore) begin
      ctx_r <= i_ctx;
    end
  end

  // Read requests: bursts of row A, then of row B
  logic                             requesting_r;
  logic                             request_row_r;
  logic         [              1:0] request_burst_r;
  logic         [              1:0] last_burst;
  block_index_t                     burst_words;
  logic         [OUTSTANDING_W-1:0] outstanding_r;
  logic                             req_accept;
  logic                             last_request;
  logic                             cpl_last;

  assign last_burst = 2'((coarse_words_r - 1'b1) >> 6);
  assign burst_words = (request_burst_r == last_burst)
      ? coarse_words_r - block_index_t'({request_burst_r, 6'b0}) : block_index_t'(64);
  assign last_request = request_row_r && request_burst_r == last_burst;
  assign req_accept = o_rd_req_valid && i_rd_req_ready;
  assign cpl_last = i_rd_cpl_valid && i_rd_cpl.last;

  always_comb begin
    o_rd_req = '0;
    o_rd_req.ctx = ctx_r;
    if (restore_pending_r) begin
      o_rd_req.addr = restore_addr_r;
      o_rd_req.len  = '0;
      o_rd_req.tag  = RESTORE_TAG;
    end else begin
      o_rd_req.addr = (request_row_r ? row_b_r : row_a_r) + ADDR_W'({request_burst_r, 8'h00});
      o_rd_req.len  = LEN_W'((burst_words - 1'b1) >> 3);
      o_rd_req.tag  = TAG_W'({request_row_r, request_burst_r});
    end
  end

  assign o_rd_req_valid = (restore_pending_r || requesting_r) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      requesting_r      <= 1'b0;
      request_row_r     <= 1'b0;
      request_burst_r   <= '0;
      restore_pending_r <= 1'b0;
      outstanding_r     <= '0;
    end else begin
      if (i_fetch) begin
        requesting_r    <= !i_zero;
        request_row_r   <= 1'b0;
        request_burst_r <= '0;
      end else if (req_accept && !restore_pending_r) begin
        // A cancel drops the bursts not yet presented, the one presented stays
        if (last_request || i_cancel) begin
          requesting_r <= 1'b0;
        end else if (request_burst_r == last_burst) begin
          request_row_r   <= 1'b1;
          request_burst_r <= '0;
        end else begin
          request_burst_r <= request_burst_r + 1'b1;
        end
      end
      if (i_restore) begin
        restore_pending_r <= 1'b1;
      end else if (req_accept) begin
        restore_pending_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(req_accept) - OUTSTANDING_W'(cpl_last);
    end
  end

  // Completions: beats by tag into the buffer, the save block to its register
  logic [ 2*MAX_BURSTS-1:0][2:0] beat_count_r;
  logic [              2:0]      tag_slot;
  logic                          restore_beat;
  logic                          buffer_write;
  logic [BUFFER_ADDR_W-1:0]      buffer_write_addr;
  logic                          error_r;

  assign tag_slot = i_rd_cpl.tag[2:0];
  assign restore_beat = i_rd_cpl_valid && i_rd_cpl.tag == RESTORE_TAG;
  assign buffer_write = i_rd_cpl_valid && !restore_beat;
  assign buffer_write_addr = {tag_slot[2], tag_slot[1:0], beat_count_r[tag_slot]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r    <= '0;
      error_r         <= 1'b0;
      o_restore_valid <= 1'b0;
    end else begin
      o_restore_valid <= restore_beat;
      if (i_fetch) begin
        beat_count_r <= '0;
      end else if (buffer_write) begin
        beat_count_r[tag_slot] <= beat_count_r[tag_slot] + 1'b1;
      end
      if (i_fetch || i_restore) begin
        error_r <= 1'b0;
      end else if (i_rd_cpl_valid && i_rd_cpl.status != CPL_OK) begin
        error_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (restore_beat) begin
      o_restore_beat <= i_rd_cpl.data;
    end
  end

  // Coarse row buffer: row in the top address bit, beat index below
  logic                      buffer_read;
  logic  [BUFFER_ADDR_W-1:0] buffer_read_addr;
  beat_t                     buffer_data;

  asw_ram_1r1w #(
      .WORDS(BUFFER_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (buffer_read),
      .i_read_address (buffer_read_addr),
      .o_read_data    (buffer_data),
      .i_write_enable (buffer_write),
      .i_write_address(buffer_write_addr),
      .i_write_data   (i_rd_cpl.data)
  );

  // Walk over the coarse columns
  walk_e                           walk_r;
  walk_e                           walk_nxt;
  block_index_t                    column_r;
  block_index_t                    fine_r;
  block_index_t                    read_column;
  logic         [             2:0] word_select_r;
  logic         [2*FLOW_VEC_W-1:0] read_word;
  logic         [2*FLOW_VEC_W-1:0] left_a_r;
  logic         [2*FLOW_VEC_W-1:0] left_b_r;
  logic         [2*FLOW_VEC_W-1:0] centre_a_r;
  logic         [2*FLOW_VEC_W-1:0] centre_b_r;
  logic         [2*FLOW_VEC_W-1:0] right_a_r;
  logic         [2*FLOW_VEC_W-1:0] right_b_r;
  logic                            fill_done;
  logic                            more_columns;

  assign fill_done = !requesting_r && outstanding_r == '0;
  assign read_column = (column_r + 1'b1 < coarse_words_r) ? column_r + 1'b1 : column_r;
  assign more_columns = fine_r + 1'b1 < fine_words_r;
  assign read_word = 24'(buffer_data[word_select_r*32+:32]);

  always_comb begin
    walk_nxt = walk_r;
    buffer_read = 1'b0;
    buffer_read_addr = '0;
    case (walk_r)
      WALK_IDLE: ;
      WALK_ZERO: begin
        if (fine_r + 1'b1 >= fine_words_r) walk_nxt = WALK_IDLE;
      end
      WALK_FIRST_A: begin
        if (fill_done) begin
          buffer_read = 1'b1;
          buffer_read_addr = {1'b0, 5'(column_r >> 3)};
          walk_nxt = WALK_FIRST_B;
        end
      end
      WALK_FIRST_B: begin
        buffer_read = 1'b1;
        buffer_read_addr = {1'b1, 5'(column_r >> 3)};
        walk_nxt = WALK_FIRST_C;
      end
      WALK_FIRST_C: begin
        buffer_read = 1'b1;
        buffer_read_addr = {1'b0, 5'(read_column >> 3)};
        walk_nxt = WALK_B;
      end
      WALK_B: begin
        buffer_read = 1'b1;
        buffer_read_addr = {1'b1, 5'(read_column >> 3)};
        walk_nxt = WALK_C;
      end
      WALK_C: walk_nxt = WALK_D;
      WALK_D: begin
        if (more_columns) begin
          buffer_read = 1'b1;
          buffer_read_addr = {
            1'b0, 5'((read_column + 1'b1 < coarse_words_r ? read_column + 1'b1 : read_column) >> 3)
          };
          walk_nxt = WALK_B;
        end else begin
          walk_nxt = WALK_IDLE;
        end
      end
      default: walk_nxt = WALK_IDLE;
    endcase
    if (i_fetch) begin
      walk_nxt = i_zero ? WALK_ZERO : WALK_FIRST_A;
    end else if (i_cancel) begin
      walk_nxt = WALK_IDLE;
    end
  end

  // Vector of the upsampled field: (2 (9 Am + 3 An + 3 Bm + Bn) + 8) >>> 4
  function automatic flow_vec_t upsample(flow_vec_t am, flow_vec_t an, flow_vec_t bm,
                                         flow_vec_t bn);
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] rounded;
    sum = 9 * SUM_W'(am) + 3 * SUM_W'(an) + 3 * SUM_W'(bm) + SUM_W'(bn);
    rounded = (2 * sum + 8) >>> 4;
    if (rounded > SUM_W'((1 << (FLOW_VEC_W - 1)) - 1)) begin
      return flow_vec_t'((1 << (FLOW_VEC_W - 1)) - 1);
    end else if (rounded < -SUM_W'(1 << (FLOW_VEC_W - 1))) begin
      return flow_vec_t'(-(1 << (FLOW_VEC_W - 1)));
    end
    return flow_vec_t'(rounded);
  endfunction

  function automatic logic [2*FLOW_VEC_W-1:0] upsample_pair(
      logic [2*FLOW_VEC_W-1:0] am, logic [2*FLOW_VEC_W-1:0] an, logic [2*FLOW_VEC_W-1:0] bm,
      logic [2*FLOW_VEC_W-1:0] bn);
    return {
      upsample(
          am[2*FLOW_VEC_W-1:FLOW_VEC_W],
          an[2*FLOW_VEC_W-1:FLOW_VEC_W],
          bm[2*FLOW_VEC_W-1:FLOW_VEC_W],
          bn[2*FLOW_VEC_W-1:FLOW_VEC_W]
      ),
      upsample(am[FLOW_VEC_W-1:0], an[FLOW_VEC_W-1:0], bm[FLOW_VEC_W-1:0], bn[FLOW_VEC_W-1:0])
    };
  endfunction

  logic [2*FLOW_VEC_W-1:0] vec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r      <= WALK_IDLE;
      o_vec_valid <= 1'b0;
    end else begin
      walk_r <= walk_nxt;
      o_vec_valid <= (walk_r == WALK_ZERO)
          || (walk_r == WALK_C)
          || (walk_r == WALK_D && fine_r < fine_words_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (buffer_read) begin
      word_select_r <= buffer_read_addr[BUFFER_ADDR_W-1] ? word_select_r
          : 3'(walk_r == WALK_FIRST_A ? column_r
          : (walk_r == WALK_D ? (read_column + 1'b1 < coarse_words_r
          ? read_column + 1'b1 : read_column) : read_column));
    end
    if (i_fetch) begin
      column_r <= '0;
      fine_r   <= '0;
    end
    case (walk_r)
      WALK_ZERO: begin
        o_vec_index <= fine_r;
        vec_r <= '0;
        fine_r <= fine_r + 1'b1;
      end
      WALK_FIRST_B: left_a_r <= read_word;
      WALK_FIRST_C: begin
        left_b_r   <= read_word;
        centre_a_r <= left_a_r;
        centre_b_r <= read_word;
      end
      WALK_B: right_a_r <= read_word;
      WALK_C: begin
        right_b_r <= read_word;
        o_vec_index <= fine_r;
        vec_r <= upsample_pair(centre_a_r, left_a_r, centre_b_r, left_b_r);
        fine_r <= fine_r + 1'b1;
      end
      WALK_D: begin
        o_vec_index <= fine_r;
        vec_r <= upsample_pair(centre_a_r, right_a_r, centre_b_r, right_b_r);
        fine_r <= fine_r + 1'b1;
        left_a_r <= centre_a_r;
        left_b_r <= centre_b_r;
        centre_a_r <= right_a_r;
        centre_b_r <= right_b_r;
        column_r <= read_column;
      end
      default: ;
    endcase
  end

  assign o_vec_x = vec_r[FLOW_VEC_W-1:0];
  assign o_vec_y = vec_r[2*FLOW_VEC_W-1:FLOW_VEC_W];
  assign o_busy = walk_r != WALK_IDLE || requesting_r || restore_pending_r
      || outstanding_r != '0 || o_restore_valid || o_vec_valid;
  assign o_error = error_r;
  assign o_ctx_busy = (requesting_r || restore_pending_r || outstanding_r != '0)
      ? NUM_CTX'(1) << ctx_r : '0;

  logic unused;
  assign unused = ^{i_rd_cpl.ctx, buffer_data};

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_fetch || i_restore) |-> !o_busy);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_last |-> outstanding_r != '0);
`endif

endmodule
