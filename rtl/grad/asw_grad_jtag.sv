// Tag stage of the J cache, running ahead of the data stage. A block looks up
// its up to four tile pairs at once, one in each class, takes a free way for
// every miss (one every two cycles) and requests the 128-byte pair, then moves on to the
// block FIFO without waiting for the data. Lines count the queued blocks that
// will read them and are never replaced while a block or a fill is pending.
// Lines carry their context, so a context that gets the unit back still finds
// its lines, and an invalidating surface change clears only that context's.
module asw_grad_jtag
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_grad_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_entry_valid,
    output logic                         o_entry_ready,
    input  j_entry_t                     i_entry,
    output logic                         o_block_valid,
    input  logic                         i_block_ready,
    output block_t                       o_block,
    input  logic                         i_release_valid,
    input  logic     [         1:0][1:0] i_release_need,
    input  line_t    [         1:0][1:0] i_release_lines,
    output logic     [ J_LINES-1:0]      o_line_busy,
    output logic                         o_fill_valid,
    output logic                         o_fill_bank,
    output logic     [J_WORD_W-1:0]      o_fill_word,
    output beat_t                        o_fill_data,
    output logic                         o_rd_req_valid,
    input  logic                         i_rd_req_ready,
    output mem_req_t                     o_rd_req,
    input  logic                         i_rd_cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tag alone names the line, so the completion context is not needed
    input  rd_cpl_t                      i_rd_cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_busy
);

  localparam int ENTRY_FIFO_DEPTH = 2;
  localparam int REQ_FIFO_DEPTH = 4;
  localparam int REQ_COUNT_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int TAG_KEY_W = PAIR_W + TILE_ROW_W;
  localparam int OFFSET_W = 25;

  typedef logic [TAG_KEY_W-1:0] tag_key_t;
  typedef logic [J_WAY_W-1:0] way_t;
  typedef logic [J_SET_W-1:0] set_t;

  typedef struct packed {
    ctx_t       ctx;
    addr_t      base;
    logic [7:0] pitch_high;
    pair_t      pair;
    tile_row_t  tile_row;
    line_t      line;
  } fill_req_t;

  // Entry FIFO in front of the lookup
  logic                                      head_valid;
  logic                                      head_pop;
  j_entry_t                                  head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the FIFO's own ready is used
  logic     [$clog2(ENTRY_FIFO_DEPTH+1)-1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  asw_fifo #(
      .WIDTH($bits(j_entry_t)),
      .DEPTH(ENTRY_FIFO_DEPTH)
  ) u_entry_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_entry_valid),
      .o_in_ready (o_entry_ready),
      .i_in_data  (i_entry),
      .o_out_valid(head_valid),
      .i_out_ready(head_pop),
      .o_out_data (head),
      .o_count    (head_count)
  );

  // Line state
  tag_key_t [  J_LINES-1:0]                  tag_r;
  ctx_t     [  J_LINES-1:0]                  line_ctx_r;
  logic     [  J_LINES-1:0]                  valid_r;
  logic     [  J_LINES-1:0]                  busy_r;
  logic     [  J_LINES-1:0][J_PENDING_W-1:0] pending_r;
  logic     [  J_LINES-1:0]                  counted_r;
  logic     [  J_LINES-1:0][            1:0] beat_r;
  way_t     [J_CLASSES-1:0]                  pointer_r;

  // Surface of the lines
  ctx_t                                      surface_ctx_r;
  addr_t                                     surface_base_r;
  logic     [          7:0]                  surface_pitch_high_r;

  // Current pass
  logic                                      pass_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Pair and tile row are used through the keys
  j_entry_t                                  pass_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      pass_block;
  logic                                      pass_done;

  assign pass_block = pass_valid_r && !pass_r.surface;

  // Keys of the four lookups, formed as the entry enters the pass register
  typedef struct packed {
    logic [J_CLASSES-1:0]     need;
    logic [J_CLASSES-1:0]     y_select;
    logic [J_CLASSES-1:0]     x_select;
    tag_key_t [J_CLASSES-1:0] key;
    set_t [J_CLASSES-1:0]     set;
  } lookup_t;

  function automatic lookup_t lookup_of(pair_t pair_low, tile_row_t tile_row_low,
                                        logic [1:0][1:0] j_need);
    lookup_t lookup;
    for (int c = 0; c < J_CLASSES; c++) begin
      pair_t     pair;
      tile_row_t tile_row;
      lookup.y_select[c] = c[1] ^ tile_row_low[0];
      lookup.x_select[c] = c[0] ^ pair_low[0];
      pair               = pair_low + pair_t'(lookup.x_select[c]);
      tile_row           = tile_row_low + tile_row_t'(lookup.y_select[c]);
      lookup.key[c]      = {pair, tile_row};
      lookup.set[c]      = pair[J_SET_W:1];
      lookup.need[c]     = j_need[lookup.y_select[c]][lookup.x_select[c]];
    end
    return lookup;
  endfunction

  lookup_t                              lookup_r;

  // Lookup, one tile pair in each class
  logic     [J_CLASSES-1:0]             need;
  logic     [J_CLASSES-1:0]             y_select;
  logic     [J_CLASSES-1:0]             x_select;
  tag_key_t [J_CLASSES-1:0]             key;
  set_t     [J_CLASSES-1:0]             set;
  logic     [J_CLASSES-1:0][J_WAYS-1:0] match;
  logic     [J_CLASSES-1:0]             hit;
  way_t     [J_CLASSES-1:0]             hit_way;
  logic     [J_CLASSES-1:0]             miss;
  logic     [J_CLASSES-1:0][J_WAYS-1:0] free;
  logic     [J_CLASSES-1:0]             victim_found;
  way_t     [J_CLASSES-1:0]             victim;

  function automatic line_t line_of(logic [1:0] class_index, set_t set_index, way_t way);
    return {class_index, set_index, way};
  endfunction

  always_comb begin
    y_select = lookup_r.y_select;
    x_select = lookup_r.x_select;
    key      = lookup_r.key;
    set      = lookup_r.set;
    need     = pass_block ? lookup_r.need : '0;
    for (int c = 0; c < J_CLASSES; c++) begin
      logic [J_WAYS-1:0] unused;
      logic [J_WAYS-1:0] after_pointer;
      hit_way[c] = '0;
      for (int w = 0; w < J_WAYS; w++) begin
        line_t line;
        line        = line_of(2'(c), set[c], way_t'(w));
        match[c][w] = valid_r[line] && tag_r[line] == key[c] && line_ctx_r[line] == surface_ctx_r;
        free[c][w]  = !busy_r[line] && pending_r[line] == '0 && !counted_r[line] && !match[c][w];
        if (match[c][w]) hit_way[c] = way_t'(w);
        unused[w] = free[c][w] && !valid_r[line];
      end
      hit[c]          = |match[c];
      miss[c]         = need[c] && !hit[c];

      // Victim: an unused way, else the next free way from the pointer
      after_pointer   = free[c] & ({J_WAYS{1'b1}} << pointer_r[c]);
      victim_found[c] = |free[c];
      victim[c]       = '0;
      for (int w = J_WAYS - 1; w >= 0; w--) if (free[c][w]) victim[c] = way_t'(w);
      for (int w = J_WAYS - 1; w >= 0; w--) if (after_pointer[w]) victim[c] = way_t'(w);
      for (int w = J_WAYS - 1; w >= 0; w--) if (unused[w]) victim[c] = way_t'(w);
    end
  end

  // Allocation, lowest class first. The choice is registered and takes effect a cycle later,
  // and no new choice is made in that cycle. The pass cannot push meanwhile because it still
  // misses, so the chosen way stays free.
  logic                       any_miss;
  logic     [            1:0] choice_class;
  logic                       choose;
  logic     [REQ_COUNT_W-1:0] credits_r;
  logic                       alloc;
  logic     [            1:0] alloc_class;
  line_t                      alloc_line;
  way_t                       alloc_way;
  tag_key_t                   alloc_key;
  logic                       push;

  always_comb begin
    any_miss     = |miss;
    choice_class = '0;
    for (int c = J_CLASSES - 1; c >= 0; c--) if (miss[c]) choice_class = 2'(c);
  end

  assign choose = any_miss && victim_found[choice_class] && credits_r != '0 && !alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alloc <= 1'b0;
    else alloc <= choose;
  end

  always_ff @(posedge i_clk) begin
    if (choose) begin
      alloc_class <= choice_class;
      alloc_way   <= victim[choice_class];
      alloc_line  <= line_of(choice_class, set[choice_class], victim[choice_class]);
      alloc_key   <= key[choice_class];
    end
  end

  assign o_block_valid = pass_block && !any_miss;
  assign push          = o_block_valid && i_block_ready;
  assign pass_done     = push || (pass_valid_r && pass_r.surface);
  assign head_pop      = head_valid && (!pass_valid_r || pass_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
    end else if (!pass_valid_r || pass_done) begin
      pass_valid_r <= head_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      pass_r   <= head;
      lookup_r <= lookup_of(head.pair_low, head.tile_row_low, head.block.j_need);
    end
    if (pass_valid_r && pass_r.surface) begin
      surface_ctx_r        <= pass_r.surface_ctx;
      surface_base_r       <= pass_r.j_base;
      surface_pitch_high_r <= pass_r.pitch_high;
    end
  end

  always_comb begin
    o_block = pass_r.block;
    for (int c = 0; c < J_CLASSES; c++) begin
      o_block.j_lines[y_select[c]][x_select[c]] = line_of(2'(c), set[c], hit_way[c]);
    end
  end

  // Completions: the tag is the line, and the beats of one line arrive in order
  line_t cpl_line;
  logic  cpl_ok;

  assign cpl_line     = i_rd_cpl.tag;
  assign cpl_ok       = i_rd_cpl.status == CPL_OK;
  assign o_fill_valid = i_rd_cpl_valid && cpl_ok;
  assign o_fill_bank  = beat_r[cpl_line][1];
  assign o_fill_word  = {cpl_line, beat_r[cpl_line][0]};
  assign o_fill_data  = i_rd_cpl.data;

  // Line state update. A push is counted on its lines a cycle later, to keep
  // the counters' adders off the tag compare, and counted_r keeps those lines
  // from being taken as victims in between.
  logic [J_LINES-1:0] count_line;

  always_comb begin
    count_line = '0;
    for (int c = 0; c < J_CLASSES; c++) begin
      for (int w = 0; w < J_WAYS; w++) begin
        if (push && need[c] && match[c][w]) count_line[line_of(2'(c), set[c], way_t'(w))] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      busy_r    <= '0;
      pending_r <= '0;
      counted_r <= '0;
      beat_r    <= '0;
      pointer_r <= '0;
    end else begin
      counted_r <= count_line;
      for (int n = 0; n < J_LINES; n++) begin
        logic [2:0] decrement;
        decrement = '0;
        for (int y = 0; y < 2; y++) begin
          for (int x = 0; x < 2; x++) begin
            if (i_release_valid && i_release_need[y][x] && i_release_lines[y][x] == line_t'(n)) begin
              decrement = decrement + 1'b1;
            end
          end
        end
        pending_r[n] <= pending_r[n] + J_PENDING_W'(counted_r[n]) - J_PENDING_W'(decrement);
      end

      // Surface change: drop the context's own lines for a new level or job
      if (pass_valid_r && pass_r.surface && pass_r.invalidate) begin
        for (int n = 0; n < J_LINES; n++) begin
          if (line_ctx_r[n] == pass_r.surface_ctx) valid_r[n] <= 1'b0;
        end
      end

      if (i_rd_cpl_valid) begin
        beat_r[cpl_line] <= beat_r[cpl_line] + 1'b1;
        if (i_rd_cpl.last) begin
          beat_r[cpl_line] <= '0;
          busy_r[cpl_line] <= 1'b0;
        end
        if (!cpl_ok) valid_r[cpl_line] <= 1'b0;
      end

      if (alloc) begin
        valid_r[alloc_line]    <= 1'b1;
        busy_r[alloc_line]     <= 1'b1;
        beat_r[alloc_line]     <= '0;
        pointer_r[alloc_class] <= alloc_way + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      tag_r[alloc_line]      <= alloc_key;
      line_ctx_r[alloc_line] <= surface_ctx_r;
    end
  end

  assign o_line_busy = busy_r;

  // Pair address base + tile row * pitch + pair * 128, the product in its own stage
  logic                     req_m0_valid_r;
  fill_req_t                req_m0_r;
  logic                     req_m1_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Pitch, pair and tile row have been used by the offset stage
  fill_req_t                req_m1_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [OFFSET_W-1:0] offset_m1_r;
  logic                     req_m2_valid_r;
  mem_req_t                 req_m2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_m0_valid_r <= 1'b0;
      req_m1_valid_r <= 1'b0;
      req_m2_valid_r <= 1'b0;
    end else begin
      req_m0_valid_r <= alloc;
      req_m1_valid_r <= req_m0_valid_r;
      req_m2_valid_r <= req_m1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    req_m0_r.ctx <= surface_ctx_r;
    req_m0_r.base <= surface_base_r;
    req_m0_r.pitch_high <= surface_pitch_high_r;
    req_m0_r.pair <= alloc_key[TAG_KEY_W-1:TILE_ROW_W];
    req_m0_r.tile_row <= alloc_key[TILE_ROW_W-1:0];
    req_m0_r.line <= alloc_line;
    req_m1_r <= req_m0_r;
    offset_m1_r         <= OFFSET_W'({16'(req_m0_r.tile_row) * 16'(req_m0_r.pitch_high), 8'h00}) +
        OFFSET_W'({req_m0_r.pair, 7'h00});
    req_m2_r.ctx <= req_m1_r.ctx;
    req_m2_r.addr <= req_m1_r.base + addr_t'(offset_m1_r);
    req_m2_r.len <= LEN_W'(J_FILL_BEATS - 1);
    req_m2_r.tag <= req_m1_r.line;
  end

  // Request FIFO, room reserved at allocation
  logic                   req_fifo_ready;
  logic [REQ_COUNT_W-1:0] req_count;
  logic                   req_taken;

  asw_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_req_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (req_m2_valid_r),
      .o_in_ready (req_fifo_ready),
      .i_in_data  (req_m2_r),
      .o_out_valid(o_rd_req_valid),
      .i_out_ready(i_rd_req_ready),
      .o_out_data (o_rd_req),
      .o_count    (req_count)
  );

  assign req_taken = o_rd_req_valid && i_rd_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= REQ_COUNT_W'(REQ_FIFO_DEPTH);
    end else begin
      credits_r <= credits_r - REQ_COUNT_W'(choose) + REQ_COUNT_W'(req_taken);
    end
  end

  assign o_busy = head_valid || pass_valid_r || |busy_r || req_m0_valid_r || req_m1_valid_r ||
      req_m2_valid_r || req_count != '0;

`ifndef SYNTHESIS
  // Checks
  logic [J_LINES-1:0] pending_full;

  always_comb begin
    for (int n = 0; n < J_LINES; n++) pending_full[n] = pending_r[n] == '1;
  end

  a_request_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_m2_valid_r |-> req_fifo_ready);

  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_cpl_valid |-> busy_r[cpl_line]);

  a_pending_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counted_r != '0 |-> (counted_r & pending_full) == '0);

  a_credits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits_r) + 32'(req_count) <= REQ_FIFO_DEPTH);
`endif

endmodule
