// Tile cache front end. We decode the sixteen texels of a request into tiles,
// form each tile's address and compare the tiles pairwise. The address takes
// three stages with one carry chain each: ty x pitch as two 9x12 partial
// products, their sum, then base + offset + tx.
// The pass stage then emits one tag pass a cycle: every class sends its first
// pending tile, so a request takes as many passes as the most tiles that share
// one class.
module asw_tc_front
  import asw_pkg::*;
  import asw_tc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic       [  NUM_CTX-1:0] i_stop,
    input  logic                       i_req_valid,
    output logic                       o_req_ready,
    input  tc_req_t                    i_req,
    input  logic       [TC_USER_W-1:0] i_req_user,
    output logic                       o_lookup_valid,
    input  logic                       i_lookup_ready,
    output tc_lookup_t                 o_lookup
);

  localparam int PITCH_LOW_W = PITCH_TILES_W / 2;
  localparam int PITCH_HIGH_W = PITCH_TILES_W - PITCH_LOW_W;
  localparam int PRODUCT_LOW_W = TILE_COORD_W + PITCH_LOW_W;
  localparam int PRODUCT_HIGH_W = TILE_COORD_W + PITCH_HIGH_W;
  localparam int UPPER_W = TILE_ADDR_W - PITCH_LOW_W;

  typedef logic [NUM_TEXELS-1:0] texel_mask_t;
  typedef logic [PRODUCT_LOW_W-1:0] product_low_t;
  typedef logic [PRODUCT_HIGH_W-1:0] product_high_t;
  typedef logic [UPPER_W-1:0] upper_addr_t;

  // Input skid
  logic                             skid_valid;
  logic                             skid_ready;
  tc_req_t                          skid_req;
  logic          [   TC_USER_W-1:0] skid_user;

  // Decode stage
  tile_coord_t   [  NUM_TEXELS-1:0] tile_x;
  tile_coord_t   [  NUM_TEXELS-1:0] tile_y;
  texel_loc_t    [  NUM_TEXELS-1:0] texel_loc;
  logic          [ PITCH_LOW_W-1:0] pitch_low;
  logic          [PITCH_HIGH_W-1:0] pitch_high;
  product_low_t  [       NUM_Y-1:0] product_low;
  product_high_t [       NUM_Y-1:0] product_high;

  logic                             tile_valid_r;
  logic                             tile_ready;
  ctx_t                             tile_ctx_r;
  tile_addr_t                       tile_base_r;
  product_low_t  [       NUM_Y-1:0] tile_product_low_r;
  product_high_t [       NUM_Y-1:0] tile_product_high_r;
  tile_coord_t   [  NUM_TEXELS-1:0] tile_x_r;
  tile_coord_t   [  NUM_TEXELS-1:0] tile_y_r;
  texel_loc_t    [  NUM_TEXELS-1:0] tile_texels_r;
  logic          [   TC_USER_W-1:0] tile_user_r;

  // Row offset stage
  tile_addr_t    [       NUM_Y-1:0] row_offset;

  logic                             row_valid_r;
  logic                             row_ready;
  ctx_t                             row_ctx_r;
  tile_addr_t                       row_base_r;
  tile_addr_t    [       NUM_Y-1:0] row_offset_r;
  tile_coord_t   [  NUM_TEXELS-1:0] row_x_r;
  tile_coord_t   [  NUM_TEXELS-1:0] row_y_r;
  texel_loc_t    [  NUM_TEXELS-1:0] row_texels_r;
  logic          [   TC_USER_W-1:0] row_user_r;

  // Address and pair stage
  tile_addr_t    [  NUM_TEXELS-1:0] texel_addr;
  texel_mask_t   [  NUM_TEXELS-1:0] same_tile;
  texel_mask_t   [  NUM_TEXELS-1:0] earlier_same_class;

  logic                             pass_valid_r;
  logic                             pass_ready;
  ctx_t                             pass_ctx_r;
  tile_addr_t    [  NUM_TEXELS-1:0] pass_addr_r;
  texel_mask_t   [  NUM_TEXELS-1:0] pass_same_tile_r;
  texel_mask_t   [  NUM_TEXELS-1:0] pass_earlier_same_class_r;
  texel_loc_t    [  NUM_TEXELS-1:0] pass_texels_r;
  logic          [   TC_USER_W-1:0] pass_user_r;
  texel_mask_t                      pending_r;

  // Pass selection
  texel_mask_t                      lead;
  texel_mask_t                      served;
  logic          [ NUM_CLASSES-1:0] used;
  tile_addr_t    [ NUM_CLASSES-1:0] class_addr;
  logic                             stopped;
  logic                             last_pass;
  logic                             pass_fire;

  asw_skid #(
      .WIDTH($bits(tc_req_t) + TC_USER_W)
  ) u_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_req_valid),
      .o_in_ready (o_req_ready),
      .i_in_data  ({i_req, i_req_user}),
      .o_out_valid(skid_valid),
      .i_out_ready(skid_ready),
      .o_out_data ({skid_req, skid_user})
  );

  // Texel decode and row offset partial products
  assign pitch_low  = skid_req.src_pitch[32-PITCH_HIGH_W-1-:PITCH_LOW_W];
  assign pitch_high = skid_req.src_pitch[31-:PITCH_HIGH_W];

  always_comb begin
    for (int i = 0; i < NUM_TEXELS; i++) begin
      texel_quad_t quad;
      coord_t      x;
      coord_t      y;
      quad = skid_req.quads[i/QUAD_TEXELS];
      x = (i % 2 == 1) ? quad.x1 : quad.x0;
      y = (i % QUAD_TEXELS >= 2) ? quad.y1 : quad.y0;
      tile_x[i] = x[COORD_W-1:COLUMN_W];
      tile_y[i] = y[COORD_W-1:COLUMN_W];
      texel_loc[i].tile_class = class_t'(tile_x[i]) + class_t'(tile_y[i]) * class_t'(CLASS_Y_FACTOR);
      texel_loc[i].half = y[COLUMN_W-1];
      texel_loc[i].row = y[ROW_SEL_W-1:0];
      texel_loc[i].column = x[COLUMN_W-1:0];
    end

    for (int j = 0; j < NUM_Y; j++) begin
      tile_coord_t row;
      row = tile_y[(j/2)*QUAD_TEXELS+(j%2)*2];
      product_low[j] = product_low_t'(row) * product_low_t'(pitch_low);
      product_high[j] = product_high_t'(row) * product_high_t'(pitch_high);
    end
  end

  assign tile_ready = !tile_valid_r || row_ready;
  assign skid_ready = tile_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_valid_r <= 1'b0;
    end else if (tile_ready) begin
      tile_valid_r <= skid_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tile_ready && skid_valid) begin
      tile_ctx_r          <= skid_req.ctx;
      tile_base_r         <= skid_req.src_base[ADDR_W-1:ADDR_W-TILE_ADDR_W];
      tile_product_low_r  <= product_low;
      tile_product_high_r <= product_high;
      tile_x_r            <= tile_x;
      tile_y_r            <= tile_y;
      tile_texels_r       <= texel_loc;
      tile_user_r         <= skid_user;
    end
  end

  // Row offsets. The low PITCH_LOW_W bits come from the low product alone.
  always_comb begin
    for (int j = 0; j < NUM_Y; j++) begin
      upper_addr_t upper;
      upper = upper_addr_t'(tile_product_low_r[j][PRODUCT_LOW_W-1:PITCH_LOW_W])
          + upper_addr_t'(tile_product_high_r[j]);
      row_offset[j] = {upper, tile_product_low_r[j][PITCH_LOW_W-1:0]};
    end
  end

  assign row_ready = !row_valid_r || pass_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else if (row_ready) begin
      row_valid_r <= tile_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_ready && tile_valid_r) begin
      row_ctx_r    <= tile_ctx_r;
      row_base_r   <= tile_base_r;
      row_offset_r <= row_offset;
      row_x_r      <= tile_x_r;
      row_y_r      <= tile_y_r;
      row_texels_r <= tile_texels_r;
      row_user_r   <= tile_user_r;
    end
  end

  // Tile addresses
  always_comb begin
    for (int i = 0; i < NUM_TEXELS; i++) begin
      texel_addr[i] = row_base_r + row_offset_r[(i/QUAD_TEXELS)*2+(i%QUAD_TEXELS)/2]
          + tile_addr_t'(row_x_r[i]);
    end
  end

  // Pairwise compares
  always_comb begin
    for (int i = 0; i < NUM_TEXELS; i++) begin
      for (int j = 0; j < NUM_TEXELS; j++) begin
        same_tile[i][j] = row_x_r[i] == row_x_r[j] && row_y_r[i] == row_y_r[j];
        earlier_same_class[i][j] = j < i
            && row_texels_r[i].tile_class == row_texels_r[j].tile_class;
      end
    end
  end

  assign pass_ready = !pass_valid_r || (pass_fire && last_pass);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
      pending_r    <= '0;
    end else if (pass_ready) begin
      pass_valid_r <= row_valid_r;
      pending_r    <= '1;
    end else if (pass_fire) begin
      pending_r <= pending_r & ~served;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_ready && row_valid_r) begin
      pass_ctx_r                <= row_ctx_r;
      pass_addr_r               <= texel_addr;
      pass_same_tile_r          <= same_tile;
      pass_earlier_same_class_r <= earlier_same_class;
      pass_texels_r             <= row_texels_r;
      pass_user_r               <= row_user_r;
    end
  end

  // Pass selection: the first pending texel of each class leads, and every pending
  // texel in a leader's tile is served with it
  assign stopped = i_stop[pass_ctx_r];

  always_comb begin
    for (int i = 0; i < NUM_TEXELS; i++) begin
      lead[i] = pending_r[i] && (pending_r & pass_earlier_same_class_r[i]) == '0;
    end

    for (int i = 0; i < NUM_TEXELS; i++) begin
      served[i] = pending_r[i] && (lead & pass_same_tile_r[i]) != '0;
    end

    used = '0;
    class_addr = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < NUM_TEXELS; i++) begin
        if (lead[i] && pass_texels_r[i].tile_class == class_t'(c)) begin
          used[c] = 1'b1;
          class_addr[c] |= pass_addr_r[i];
        end
      end
    end

    // A stopped context gets one pass that touches no line
    if (stopped) begin
      served = pending_r;
      used   = '0;
    end
  end

  assign last_pass = (pending_r & ~served) == '0;
  assign pass_fire = pass_valid_r && i_lookup_ready;

  assign o_lookup_valid = pass_valid_r;
  assign o_lookup.ctx = pass_ctx_r;
  assign o_lookup.class_addr = class_addr;
  assign o_lookup.user = pass_user_r;
  assign o_lookup.texels = pass_texels_r;
  assign o_lookup.served = served;
  assign o_lookup.used = used;
  assign o_lookup.last = last_pass;

`ifndef SYNTHESIS
  // Checks
  int lead_count;
  int used_count;

  always_comb begin
    lead_count = $countones(lead);
    used_count = $countones(used);
  end

  a_pass_makes_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_valid_r |-> (served & pending_r) != '0);

  a_served_were_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_valid_r |-> (served & ~pending_r) == '0);

  a_one_tile_per_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_valid_r && !stopped |-> lead_count == used_count);

  a_pending_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_valid_r && !pass_fire |=> pass_valid_r && pending_r == $past(
      pending_r
  ));
`endif

endmodule
