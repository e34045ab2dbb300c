// Command front of the gradient unit. Row commands set up the row state, ask
// the I loader for the two tile rows that the block row needs, and mark a new
// J surface in order with the blocks. Block commands become a block record
// with every clamped coordinate resolved to a RAM word and a pixel pick.
module asw_grad_front
  import asw_pkg::*;
  import asw_flow_pkg::*;
  import asw_grad_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_cmd_valid,
    output logic                        o_cmd_pop,
    input  grad_cmd_t                   i_cmd,
    input  logic      [    NUM_CTX-1:0] i_stop,
    output logic                        o_flush,
    output logic                        o_load_valid,
    input  logic                        i_load_ready,
    output tile_row_t                   o_load_tile_row,
    output ctx_t                        o_load_ctx,
    output addr_t                       o_load_base,
    output logic      [            7:0] o_load_pitch_high,
    output logic      [LEVEL_DIM_W-1:0] o_load_width,
    output logic                        o_use_valid,
    output slot_t                       o_use_slot_low,
    output slot_t                       o_use_slot_high,
    output logic                        o_entry_valid,
    input  logic                        i_entry_ready,
    output j_entry_t                    o_entry,
    output logic                        o_busy
);

  typedef logic signed [COORD_S_W-1:0] coord_s_t;
  typedef logic [8:0] half_t;

  // A block between the two geometry stages, or a surface mark
  typedef struct packed {
    logic                           surface;
    logic                           invalidate;
    ctx_t                           surface_ctx;
    addr_t                          j_base;
    logic [7:0]                     pitch_high;
    ctx_t                           ctx;
    logic [GRAD_USER_W-1:0]         user;
    logic [FRAC_W-1:0]              fx;
    logic [FRAC_W-1:0]              fy;
    slot_t                          slot_low;
    slot_t                          slot_high;
    pick_t [I_SPAN-1:0]             i_rows;
    logic [READS-1:0]               i_read_enable;
    logic [READS-1:0]               i_read_half;
    logic [READS-1:0][I_WORD_W-1:0] i_read_base;
    level_dim_t [I_SPAN-1:0]        i_cols;
    level_dim_t [J_SPAN-1:0]        j_cols;
    level_dim_t [J_SPAN-1:0]        j_rows;
  } coords_t;

  typedef enum logic [2:0] {
    ROW_IDLE,
    ROW_GEOMETRY,
    ROW_LOAD_LOW,
    ROW_LOAD_HIGH,
    ROW_MARK
  } row_state_e;

  function automatic level_dim_t clamp_coord(coord_s_t value, level_dim_t size);
    coord_s_t last;
    last = coord_s_t'(size) - coord_s_t'(1);
    if (value < 0) return '0;
    if (value > last) return level_dim_t'(last);
    return level_dim_t'(value);
  endfunction

  // Clamp of base + offset. The limit holds last - offset, so the compares run
  // beside the add rather than after it.
  function automatic level_dim_t clamp_offset(coord_s_t base, coord_s_t offset, coord_s_t limit,
                                              level_dim_t last);
    if (base < -offset) return '0;
    if (base > limit) return last;
    return level_dim_t'(base + offset);
  endfunction

  row_state_e                                     state_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The block fields of a latched row command are not used
  grad_cmd_t                                      row_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           row_drop_r;

  // Row state
  ctx_t                                           row_ctx_r;
  level_dim_t                                     row_width_r;
  coord_s_t     [       I_SPAN-1:0]               width_limit_r;
  coord_s_t     [       J_SPAN-1:0]               height_limit_r;
  block_index_t                                   row_index_r;
  tile_row_t                                      tile_low_r;
  tile_row_t                                      tile_high_r;
  slot_t                                          slot_low_r;
  slot_t                                          slot_high_r;
  pick_t        [       I_SPAN-1:0]               i_rows_r;
  logic         [        READS-1:0]               i_read_enable_r;
  logic         [        READS-1:0]               i_read_half_r;
  logic         [        READS-1:0][I_WORD_W-1:0] i_read_base_r;
  logic                                           j_mark_r;

  // Surfaces held by the line buffer and the J cache
  logic                                           i_surface_valid_r;
  ctx_t                                           i_surface_ctx_r;
  addr_t                                          i_surface_base_r;
  logic         [LEVEL_PITCH_W-1:0]               i_surface_pitch_r;
  level_dim_t                                     i_surface_width_r;
  logic                                           j_surface_valid_r;
  ctx_t                                           j_surface_ctx_r;
  addr_t                                          j_surface_base_r;
  logic         [LEVEL_PITCH_W-1:0]               j_surface_pitch_r;

  // Coordinate and output registers
  logic                                           entry_valid_r;
  coords_t                                        entry_r;
  logic                                           out_valid_r;
  j_entry_t                                       out_entry_r;
  logic                                           out_free;

  logic                                           head_is_row;
  logic                                           head_drop;
  logic                                           entry_free;
  logic                                           take_block;
  logic                                           take_row;
  logic                                           mark_push;

  assign head_is_row = i_cmd.row;
  assign head_drop = row_drop_r || i_stop[row_ctx_r];
  assign out_free = !out_valid_r || i_entry_ready;
  assign entry_free = !entry_valid_r || out_free;
  assign take_row = state_r == ROW_IDLE && i_cmd_valid && head_is_row;
  assign take_block  = state_r == ROW_IDLE && i_cmd_valid && !head_is_row && (head_drop || entry_free);
  assign mark_push = state_r == ROW_MARK && entry_free;
  assign o_cmd_pop = take_row || take_block;

  // Row geometry from the latched row command
  level_dim_t geo_rows      [I_SPAN];
  half_t      geo_half_low;
  half_t      geo_half_high;
  tile_row_t  geo_tile_low;
  tile_row_t  geo_tile_high;
  logic       geo_i_same;
  logic       geo_j_same;

  always_comb begin
    coord_s_t top;
    top = coord_s_t'({row_cmd_r.block_row, 2'b00}) - coord_s_t'(1);
    for (int a = 0; a < I_SPAN; a++) begin
      geo_rows[a] = clamp_coord(top + coord_s_t'(a), row_cmd_r.height);
    end
    geo_half_low = half_t'(geo_rows[0] >> 2);
    geo_half_high = half_t'(geo_rows[I_SPAN-1] >> 2);
    geo_tile_low = tile_row_t'(geo_rows[0] >> 3);
    geo_tile_high = tile_row_t'(geo_rows[I_SPAN-1] >> 3);
    geo_i_same = i_surface_valid_r && !row_cmd_r.invalidate && i_surface_ctx_r == row_cmd_r.ctx &&
        i_surface_base_r == row_cmd_r.i_base && i_surface_pitch_r == row_cmd_r.pitch &&
        i_surface_width_r == row_cmd_r.width;
    geo_j_same = j_surface_valid_r && !row_cmd_r.invalidate && j_surface_ctx_r == row_cmd_r.ctx &&
        j_surface_base_r == row_cmd_r.j_base && j_surface_pitch_r == row_cmd_r.pitch;
  end

  // Row state machine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ROW_IDLE;
      row_drop_r        <= 1'b1;
      i_surface_valid_r <= 1'b0;
      j_surface_valid_r <= 1'b0;
      j_mark_r          <= 1'b0;
    end else begin
      // A stop drops the rest of the open row, also once the stop has fallen
      if (i_stop[row_ctx_r]) row_drop_r <= 1'b1;

      case (state_r)
        ROW_IDLE: begin
          if (take_row) begin
            row_drop_r <= i_stop[i_cmd.ctx];
            state_r    <= i_stop[i_cmd.ctx] ? ROW_IDLE : ROW_GEOMETRY;
          end
        end
        ROW_GEOMETRY: begin
          i_surface_valid_r <= 1'b1;
          j_surface_valid_r <= 1'b1;
          j_mark_r          <= !geo_j_same;
          state_r           <= ROW_LOAD_LOW;
        end
        ROW_LOAD_LOW: begin
          if (i_load_ready || row_drop_r) begin
            state_r <= tile_high_r != tile_low_r ? ROW_LOAD_HIGH : ROW_MARK;
          end
        end
        ROW_LOAD_HIGH: begin
          if (i_load_ready || row_drop_r) state_r <= ROW_MARK;
        end
        ROW_MARK: begin
          if (!j_mark_r || entry_free) begin
            j_mark_r <= 1'b0;
            state_r  <= ROW_IDLE;
          end
        end
        default: state_r <= ROW_IDLE;
      endcase

    end
  end

  always_ff @(posedge i_clk) begin
    if (take_row) begin
      row_cmd_r <= i_cmd;
      row_ctx_r <= i_cmd.ctx;
    end

    if (state_r == ROW_GEOMETRY) begin
      row_width_r <= row_cmd_r.width;
      for (int b = 0; b < I_SPAN; b++) begin
        width_limit_r[b] <= coord_s_t'(row_cmd_r.width) - coord_s_t'(b + 1);
      end
      for (int b = 0; b < J_SPAN; b++) begin
        height_limit_r[b] <= coord_s_t'(row_cmd_r.height) - coord_s_t'(b + 1);
      end
      row_index_r <= row_cmd_r.block_row;
      tile_low_r  <= geo_tile_low;
      tile_high_r <= geo_tile_high;
      slot_low_r  <= slot_of(geo_tile_low);
      slot_high_r <= slot_of(geo_tile_high);
      for (int a = 0; a < I_SPAN; a++) begin
        i_rows_r[a] <= {2'((geo_rows[a] >> 2) - geo_half_low), geo_rows[a][1:0]};
      end
      for (int k = 0; k < READS; k++) begin
        half_t half;
        half = geo_half_low + half_t'(k);
        i_read_enable_r[k] <= half <= geo_half_high;
        i_read_half_r[k] <= half[0];
        i_read_base_r[k] <= slot_base(
            tile_row_t'(half >> 1) == geo_tile_low ? slot_of(geo_tile_low) : slot_of(geo_tile_high)
        );
      end
      i_surface_ctx_r   <= row_cmd_r.ctx;
      i_surface_base_r  <= row_cmd_r.i_base;
      i_surface_pitch_r <= row_cmd_r.pitch;
      i_surface_width_r <= row_cmd_r.width;
      j_surface_ctx_r   <= row_cmd_r.ctx;
      j_surface_base_r  <= row_cmd_r.j_base;
      j_surface_pitch_r <= row_cmd_r.pitch;
    end
  end

  // Line buffer requests
  assign o_flush = state_r == ROW_GEOMETRY && !geo_i_same;
  assign o_load_valid = (state_r == ROW_LOAD_LOW || state_r == ROW_LOAD_HIGH) && !row_drop_r;
  assign o_load_tile_row = state_r == ROW_LOAD_HIGH ? tile_high_r : tile_low_r;
  assign o_load_ctx = row_ctx_r;
  assign o_load_base = i_surface_base_r;
  assign o_load_pitch_high = i_surface_pitch_r[LEVEL_PITCH_W-1:8];
  assign o_load_width = row_width_r;

  // Block geometry, first stage: the clamped coordinates and the row state the block needs
  coords_t    block_coords;
  level_dim_t width_last;
  level_dim_t height_last;

  assign width_last  = level_dim_t'(width_limit_r[0]);
  assign height_last = level_dim_t'(height_limit_r[0]);

  always_comb begin
    coord_s_t i_left;
    coord_s_t j_left;
    coord_s_t j_top;

    i_left = coord_s_t'({i_cmd.block_col, 2'b00}) - coord_s_t'(1);
    j_left = coord_s_t'({i_cmd.block_col, 2'b00}) + (coord_s_t'(i_cmd.vx) >>> FRAC_W);
    j_top = coord_s_t'({row_index_r, 2'b00}) + (coord_s_t'(i_cmd.vy) >>> FRAC_W);

    block_coords = '0;
    block_coords.ctx = row_ctx_r;
    block_coords.user = i_cmd.user;
    block_coords.fx = i_cmd.vx[FRAC_W-1:0];
    block_coords.fy = i_cmd.vy[FRAC_W-1:0];
    block_coords.slot_low = slot_low_r;
    block_coords.slot_high = slot_high_r;
    block_coords.i_rows = i_rows_r;
    block_coords.i_read_enable = i_read_enable_r;
    block_coords.i_read_half = i_read_half_r;
    block_coords.i_read_base = i_read_base_r;
    for (int b = 0; b < I_SPAN; b++) begin
      block_coords.i_cols[b] = clamp_offset(i_left, coord_s_t'(b), width_limit_r[b], width_last);
    end
    for (int b = 0; b < J_SPAN; b++) begin
      block_coords.j_cols[b] = clamp_offset(j_left, coord_s_t'(b), width_limit_r[b], width_last);
      block_coords.j_rows[b] = clamp_offset(j_top, coord_s_t'(b), height_limit_r[b], height_last);
    end
  end

  // Block geometry, second stage: RAM words and pixel picks
  function automatic j_entry_t entry_of(coords_t coords);
    j_entry_t                    entry;
    logic      [LEVEL_DIM_W-4:0] i_tile_low;
    logic      [LEVEL_DIM_W-4:0] j_tile_low;
    logic      [LEVEL_DIM_W-4:0] j_tile_high;
    tile_row_t                   j_row_low;
    tile_row_t                   j_row_high;
    half_t                       j_half_low;
    half_t                       j_half_high;

    i_tile_low            = coords.i_cols[0][LEVEL_DIM_W-1:3];
    j_tile_low            = coords.j_cols[0][LEVEL_DIM_W-1:3];
    j_tile_high           = coords.j_cols[J_SPAN-1][LEVEL_DIM_W-1:3];
    j_row_low             = tile_row_t'(coords.j_rows[0] >> 3);
    j_row_high            = tile_row_t'(coords.j_rows[J_SPAN-1] >> 3);
    j_half_low            = half_t'(coords.j_rows[0] >> 2);
    j_half_high           = half_t'(coords.j_rows[J_SPAN-1] >> 2);

    entry                 = '0;
    entry.surface         = coords.surface;
    entry.invalidate      = coords.invalidate;
    entry.surface_ctx     = coords.surface_ctx;
    entry.j_base          = coords.j_base;
    entry.pitch_high      = coords.pitch_high;
    entry.pair_low        = pair_t'(j_tile_low >> 1);
    entry.tile_row_low    = j_row_low;
    entry.block.ctx       = coords.ctx;
    entry.block.user      = coords.user;
    entry.block.fx        = coords.fx;
    entry.block.fy        = coords.fy;
    entry.block.slot_low  = coords.slot_low;
    entry.block.slot_high = coords.slot_high;
    entry.block.i_rows    = coords.i_rows;

    // I words: bank b holds the tile of x parity b, tile i_tile_low or the one after it
    for (int b = 0; b < BANKS; b++) begin
      pair_t pair;
      pair = pair_t'((i_tile_low + 8'(i_tile_low[0] != b[0])) >> 1);
      for (int k = 0; k < READS; k++) begin
        entry.block.i_reads[k][b].enable = coords.i_read_enable[k];
        entry.block.i_reads[k][b].word =
            coords.i_read_base[k] + I_WORD_W'({pair, coords.i_read_half[k]});
      end
    end
    for (int b = 0; b < I_SPAN; b++) entry.block.i_cols[b] = coords.i_cols[b][3:0];

    // J reads: up to three half-tile rows of up to two tiles
    for (int b = 0; b < BANKS; b++) begin
      logic [LEVEL_DIM_W-4:0] tile;
      tile = j_tile_low + 8'(j_tile_low[0] != b[0]);
      entry.block.j_bank_enable[b] = tile <= j_tile_high;
      entry.block.j_bank_x_high[b] = tile[LEVEL_DIM_W-4:1] != j_tile_low[LEVEL_DIM_W-4:1];
    end
    for (int k = 0; k < READS; k++) begin
      half_t half;
      half = j_half_low + half_t'(k);
      entry.block.j_reads[k].enable = half <= j_half_high;
      entry.block.j_reads[k].y_high = tile_row_t'(half >> 1) != j_row_low;
      entry.block.j_reads[k].half = half[0];
    end
    for (int b = 0; b < J_SPAN; b++) begin
      entry.block.j_cols[b] = coords.j_cols[b][3:0];
      entry.block.j_rows[b] = {2'((coords.j_rows[b] >> 2) - j_half_low), coords.j_rows[b][1:0]};
    end
    entry.block.j_need[0][0] = 1'b1;
    entry.block.j_need[0][1] = j_tile_high[LEVEL_DIM_W-4:1] != j_tile_low[LEVEL_DIM_W-4:1];
    entry.block.j_need[1][0] = j_row_high != j_row_low;
    entry.block.j_need[1][1] = entry.block.j_need[0][1] && entry.block.j_need[1][0];
    return entry;
  endfunction

  // Entry register: blocks and surface marks in command order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
    end else if (entry_free) begin
      entry_valid_r <= (take_block && !head_drop) || (mark_push && j_mark_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_block && !head_drop) begin
      entry_r <= block_coords;
    end else if (mark_push && j_mark_r) begin
      entry_r             <= '0;
      entry_r.surface     <= 1'b1;
      entry_r.invalidate  <= row_cmd_r.invalidate;
      entry_r.surface_ctx <= row_ctx_r;
      entry_r.j_base      <= j_surface_base_r;
      entry_r.pitch_high  <= j_surface_pitch_r[LEVEL_PITCH_W-1:8];
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= entry_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && entry_valid_r) out_entry_r <= entry_of(entry_r);
  end

  assign o_entry_valid   = out_valid_r;
  assign o_entry         = out_entry_r;
  assign o_use_valid     = take_block && !head_drop;
  assign o_use_slot_low  = slot_low_r;
  assign o_use_slot_high = slot_high_r;
  assign o_busy          = state_r != ROW_IDLE || entry_valid_r || out_valid_r;

`ifndef SYNTHESIS
  // Checks
  a_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_valid && !i_entry_ready |=> o_entry_valid && $stable(
      o_entry
  ));

  a_load_only_in_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid |-> state_r inside {ROW_LOAD_LOW, ROW_LOAD_HIGH});

  a_neighbour_slots_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ROW_LOAD_LOW && tile_high_r != tile_low_r |-> slot_high_r != slot_low_r);

  // The J tags hold no base, so a context that opens another J surface must
  // invalidate, or its old lines of the same pair and tile row would hit.
  logic  [NUM_CTX-1:0]                    opened_r;
  addr_t [NUM_CTX-1:0]                    opened_base_r;
  logic  [NUM_CTX-1:0][LEVEL_PITCH_W-1:0] opened_pitch_r;
  logic                                   surface_moved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= '0;
    end else if (state_r == ROW_GEOMETRY) begin
      opened_r[row_ctx_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ROW_GEOMETRY) begin
      opened_base_r[row_ctx_r]  <= row_cmd_r.j_base;
      opened_pitch_r[row_ctx_r] <= row_cmd_r.pitch;
    end
  end

  assign surface_moved = opened_r[row_ctx_r] && (opened_base_r[row_ctx_r] != row_cmd_r.j_base ||
      opened_pitch_r[row_ctx_r] != row_cmd_r.pitch);

  a_new_surface_invalidates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ROW_GEOMETRY && surface_moved |-> row_cmd_r.invalidate);
`endif

endmodule
