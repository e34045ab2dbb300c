// Bilinear texel filter for RGBA8 and RGB10A2. Every channel is handled as ten
// bits, weighted horizontally and then vertically, and rounded, and the pixel
// keeps the source format. The filtered beats wait for the pixel port in a
// short FIFO, and the section stalls while it is full.
module asw_warp_filter
  import asw_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  slot_info_t  [NUM_SLOTS-1:0] i_slot_info,
    input  logic                        i_tc_rsp_valid,
    output logic                        o_tc_rsp_ready,
    input  tc_texels_t                  i_tc_rsp_texels,
    /* verilator lint_off UNUSEDSIGNAL */
    // The payload is narrower than the tile cache user field
    input  logic        [TC_USER_W-1:0] i_tc_rsp_user,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_pix_valid,
    input  logic                        i_pix_ready,
    output pixel_beat_t                 o_pix,
    output logic                        o_retire,
    output slot_t                       o_retire_slot
);

  localparam int OUT_FIFO_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int WEIGHT_FULL = 256;
  localparam int ROW_SUM_W = CHANNEL_W + FRAC_W;
  localparam int AREA_W = ROW_SUM_W + FRAC_W + 1;
  localparam int WEIGHT_LOW_W = 4;
  localparam int ROUND_BIT = 15;
  localparam int RESULT_SHIFT = 16;
  localparam int RGBA8_W = 8;
  localparam int ALPHA2_W = 2;

  typedef logic [CHANNEL_W-1:0] channel_t;
  typedef logic [ROW_SUM_W-1:0] line_sum_t;
  typedef logic [AREA_W-1:0] area_t;
  typedef logic [FRAC_W:0] weight_t;

  function automatic channel_t channel(texel_t texel, texel_format_e format, int index);
    if (format == FMT_RGBA8) return channel_t'(texel[index*RGBA8_W+:RGBA8_W]);
    if (index == CHANNELS - 1) return channel_t'(texel[31-:ALPHA2_W]);
    return texel[index*CHANNEL_W+:CHANNEL_W];
  endfunction

  function automatic texel_t pack(channel_t [CHANNELS-1:0] value, texel_format_e format);
    if (format == FMT_RGBA8) begin
      return {
        value[3][RGBA8_W-1:0], value[2][RGBA8_W-1:0], value[1][RGBA8_W-1:0], value[0][RGBA8_W-1:0]
      };
    end
    return {value[3][ALPHA2_W-1:0], value[2], value[1], value[0]};
  endfunction

  logic                               advance;

  // Tile cache response
  logic                               valid_d0_r;
  tc_texels_t                         texels_d0_r;
  beat_meta_t                         meta_d0_r;
  logic       [LANES-1:0][FRAC_W-1:0] ay_d0_r;
  weight_t    [LANES-1:0][       1:0] column_weight_d0_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      tc_user_t user;
      user = tc_user_t'(i_tc_rsp_user[$bits(tc_user_t)-1:0]);
      texels_d0_r <= i_tc_rsp_texels;
      meta_d0_r   <= user.meta;
      ay_d0_r     <= user.ay;
      for (int l = 0; l < LANES; l++) begin
        column_weight_d0_r[l][0] <= weight_t'(WEIGHT_FULL) - weight_t'(user.ax[l]);
        column_weight_d0_r[l][1] <= weight_t'(user.ax[l]);
      end
    end
  end

  // Horizontal products, 10x9 each, kept as two partial products by the low
  // four and the high five weight bits like the vertical ones below
  logic                                              valid_f1_r;
  beat_meta_t                                        meta_f1_r;
  texel_format_e                                     format_f1_r;
  weight_t       [LANES-1:0][         1:0]           row_weight_f1_r;
  line_sum_t     [LANES-1:0][CHANNELS-1:0][3:0][1:0] product_f1_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      texel_format_e format;
      format = i_slot_info[meta_d0_r.slot].format;
      meta_f1_r   <= meta_d0_r;
      format_f1_r <= format;
      for (int l = 0; l < LANES; l++) begin
        row_weight_f1_r[l][0] <= weight_t'(WEIGHT_FULL) - weight_t'(ay_d0_r[l]);
        row_weight_f1_r[l][1] <= weight_t'(ay_d0_r[l]);
        for (int c = 0; c < CHANNELS; c++) begin
          for (int t = 0; t < 4; t++) begin
            line_sum_t value;
            weight_t   weight;
            value  = line_sum_t'(channel(texels_d0_r[4*l+t], format, c));
            weight = column_weight_d0_r[l][t%2];
            product_f1_r[l][c][t][0] <= value * line_sum_t'(weight[WEIGHT_LOW_W-1:0]);
            product_f1_r[l][c][t][1] <= value * line_sum_t'(weight[FRAC_W:WEIGHT_LOW_W]);
          end
        end
      end
    end
  end

  // Top and bottom rows
  logic                                         valid_f2_r;
  beat_meta_t                                   meta_f2_r;
  texel_format_e                                format_f2_r;
  weight_t       [LANES-1:0][         1:0]      row_weight_f2_r;
  line_sum_t     [LANES-1:0][CHANNELS-1:0][1:0] row_f2_r;

  function automatic line_sum_t weighted(line_sum_t [1:0] part);
    return part[0] + (part[1] << WEIGHT_LOW_W);
  endfunction

  always_ff @(posedge i_clk) begin
    if (advance) begin
      meta_f2_r <= meta_f1_r;
      format_f2_r <= format_f1_r;
      row_weight_f2_r <= row_weight_f1_r;
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          row_f2_r[l][c][0] <= weighted(product_f1_r[l][c][0]) + weighted(product_f1_r[l][c][1]);
          row_f2_r[l][c][1] <= weighted(product_f1_r[l][c][2]) + weighted(product_f1_r[l][c][3]);
        end
      end
    end
  end

  // Vertical products, 18x9 each. Each is kept as two partial products, by the low four and the
  // high five weight bits, which the rounding stage adds up, to keep the multiply within a stage.
  logic                                              valid_f3_r;
  beat_meta_t                                        meta_f3_r;
  texel_format_e                                     format_f3_r;
  area_t         [LANES-1:0][CHANNELS-1:0][1:0][1:0] product_f3_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      meta_f3_r   <= meta_f2_r;
      format_f3_r <= format_f2_r;
      for (int l = 0; l < LANES; l++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          for (int row = 0; row < 2; row++) begin
            weight_t weight;
            weight = row_weight_f2_r[l][row];
            product_f3_r[l][c][row][0] <= area_t'(row_f2_r[l][c][row])
                * area_t'(weight[WEIGHT_LOW_W-1:0]);
            product_f3_r[l][c][row][1] <= area_t'(row_f2_r[l][c][row])
                * area_t'(weight[FRAC_W:WEIGHT_LOW_W]);
          end
        end
      end
    end
  end

  // Round and pack
  logic      valid_f4_r;
  out_beat_t beat_f4_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      beat_f4_r.meta <= meta_f3_r;
      for (int l = 0; l < LANES; l++) begin
        channel_t [CHANNELS-1:0] value;
        for (int c = 0; c < CHANNELS; c++) begin
          area_t sum;
          sum = product_f3_r[l][c][0][0] + (product_f3_r[l][c][0][1] << WEIGHT_LOW_W)
              + product_f3_r[l][c][1][0] + (product_f3_r[l][c][1][1] << WEIGHT_LOW_W)
              + area_t'(1 << ROUND_BIT);
          value[c] = channel_t'(sum >> RESULT_SHIFT);
        end
        beat_f4_r.pixels[l] <= pack(value, format_f3_r);
      end
    end
  end

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d0_r <= 1'b0;
      valid_f1_r <= 1'b0;
      valid_f2_r <= 1'b0;
      valid_f3_r <= 1'b0;
      valid_f4_r <= 1'b0;
    end else if (advance) begin
      valid_d0_r <= i_tc_rsp_valid;
      valid_f1_r <= valid_d0_r;
      valid_f2_r <= valid_f1_r;
      valid_f3_r <= valid_f2_r;
      valid_f4_r <= valid_f3_r;
    end
  end

  // Pixel FIFO
  out_beat_t                   head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The section stalls on the registered ready, the count is not needed
  logic      [OUT_COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  asw_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (valid_f4_r && advance),
      .o_in_ready (advance),
      .i_in_data  (beat_f4_r),
      .o_out_valid(o_pix_valid),
      .i_out_ready(i_pix_ready),
      .o_out_data (head),
      .o_count    (count)
  );

  assign o_tc_rsp_ready = advance;
  assign o_retire       = o_pix_valid && i_pix_ready;
  assign o_retire_slot  = head.meta.slot;

  always_comb begin
    o_pix.ctx          = i_slot_info[head.meta.slot].ctx;
    o_pix.strip        = i_slot_info[head.meta.slot].strip;
    o_pix.x            = head.meta.x;
    o_pix.y            = head.meta.y;
    o_pix.lane_valid   = head.meta.lane_valid;
    o_pix.pixels       = head.pixels;
    o_pix.segment_last = head.meta.segment_last;
    o_pix.strip_last   = head.meta.strip_last;
  end

`ifndef SYNTHESIS
  // Checks
  a_pixel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pix_valid && !i_pix_ready |=> o_pix_valid && $stable(
      o_pix
  ));

  a_strip_last_ends_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pix_valid && o_pix.strip_last |-> o_pix.segment_last);

  a_lanes_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pix_valid |-> o_pix.lane_valid inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
`endif

endmodule
