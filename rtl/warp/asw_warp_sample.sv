// Source sample position and edge clamp. The vector is subtracted from the
// projected position, the result is clamped to the texel centres of the frame,
// and each lane's bilinear quad goes to the tile cache with its fractions and
// the beat's position in the user payload.
module asw_warp_sample
  import asw_pkg::*;
  import asw_warp_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  slot_info_t [NUM_SLOTS-1:0] i_slot_info,
    output logic                       o_advance,
    input  logic                       i_valid,
    input  beat_meta_t                 i_meta,
    input  pos_t       [    LANES-1:0] i_px,
    input  pos_t       [    LANES-1:0] i_py,
    input  shift_t     [    LANES-1:0] i_vx,
    input  shift_t     [    LANES-1:0] i_vy,
    output logic                       o_tc_req_valid,
    input  logic                       i_tc_req_ready,
    output tc_req_t                    o_tc_req,
    output logic       [TC_USER_W-1:0] o_tc_req_user
);

  localparam int REQ_FIFO_DEPTH = 4;
  localparam int REQ_COUNT_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int DIFF_W = POS_W + 2;
  localparam int SAMPLE_W = COORD_W + FRAC_W;
  localparam int HALF_TEXEL = 128;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    tc_req_t              request;
    logic [TC_USER_W-1:0] user;
  } tc_entry_t;

  logic                   advance;

  // Position minus vector, relative to texel centres
  logic                   valid_s1_r;
  beat_meta_t             meta_s1_r;
  diff_t      [LANES-1:0] dx_s1_r;
  diff_t      [LANES-1:0] dy_s1_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      meta_s1_r <= i_meta;
      for (int l = 0; l < LANES; l++) begin
        dx_s1_r[l] <= diff_t'(i_px[l]) - diff_t'(i_vx[l]) - diff_t'(HALF_TEXEL);
        dy_s1_r[l] <= diff_t'(i_py[l]) - diff_t'(i_vy[l]) - diff_t'(HALF_TEXEL);
      end
    end
  end

  // Edge clamp
  logic                   valid_s2_r;
  beat_meta_t             meta_s2_r;
  sample_t    [LANES-1:0] sx_s2_r;
  sample_t    [LANES-1:0] sy_s2_r;

  function automatic sample_t clamp_sample(diff_t value, coord_t size);
    diff_t limit;
    limit = diff_t'({size - 1'b1, FRAC_W'(0)});
    if (value < 0) return '0;
    if (value > limit) return sample_t'(limit);
    return sample_t'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (advance) begin
      meta_s2_r <= meta_s1_r;
      for (int l = 0; l < LANES; l++) begin
        sx_s2_r[l] <= clamp_sample(dx_s1_r[l], i_slot_info[meta_s1_r.slot].width);
        sy_s2_r[l] <= clamp_sample(dy_s1_r[l], i_slot_info[meta_s1_r.slot].height);
      end
    end
  end

  // Quads and payload
  logic      valid_s3_r;
  tc_entry_t entry_s3_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // The field and strip entries of the slot are used elsewhere
      slot_info_t info;
      /* verilator lint_on UNUSEDSIGNAL */
      tc_user_t   user;
      info = i_slot_info[meta_s2_r.slot];
      user.meta = meta_s2_r;
      entry_s3_r.request.ctx       <= info.ctx;
      entry_s3_r.request.src_base  <= info.src_base;
      entry_s3_r.request.src_pitch <= info.src_pitch;
      for (int l = 0; l < LANES; l++) begin
        coord_t x0;
        coord_t y0;
        x0 = sx_s2_r[l][SAMPLE_W-1:FRAC_W];
        y0 = sy_s2_r[l][SAMPLE_W-1:FRAC_W];
        entry_s3_r.request.quads[l].x0 <= x0;
        entry_s3_r.request.quads[l].y0 <= y0;
        entry_s3_r.request.quads[l].x1 <= x0 == info.width - 1'b1 ? x0 : x0 + 1'b1;
        entry_s3_r.request.quads[l].y1 <= y0 == info.height - 1'b1 ? y0 : y0 + 1'b1;
        user.ax[l] = sx_s2_r[l][FRAC_W-1:0];
        user.ay[l] = sy_s2_r[l][FRAC_W-1:0];
      end
      entry_s3_r.user <= TC_USER_W'(user);
    end
  end

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r <= 1'b0;
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
    end else if (advance) begin
      valid_s1_r <= i_valid;
      valid_s2_r <= valid_s1_r;
      valid_s3_r <= valid_s2_r;
    end
  end

  // Request FIFO, the whole section stalls while it is full
  tc_entry_t                   head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The section stalls on the registered ready, the count is not needed
  logic      [REQ_COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  asw_fifo #(
      .WIDTH($bits(tc_entry_t)),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_req_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (valid_s3_r && advance),
      .o_in_ready (advance),
      .i_in_data  (entry_s3_r),
      .o_out_valid(o_tc_req_valid),
      .i_out_ready(i_tc_req_ready),
      .o_out_data (head),
      .o_count    (count)
  );

  assign o_advance     = advance;
  assign o_tc_req      = head.request;
  assign o_tc_req_user = head.user;

`ifndef SYNTHESIS
  // Checks
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tc_req_valid && !i_tc_req_ready |=> o_tc_req_valid && $stable(
      o_tc_req
  ) && $stable(
      o_tc_req_user
  ));

  /* verilator lint_off UNUSEDSIGNAL */
  // The checks need only the slot of the payload
  tc_user_t head_user;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_user = tc_user_t'(head.user[$bits(tc_user_t)-1:0]);

  for (genvar l = 0; l < LANES; l++) begin : g_checks
    a_quad_in_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tc_req_valid |-> o_tc_req.quads[l].x1 < i_slot_info[head_user.meta.slot].width
        && o_tc_req.quads[l].y1 < i_slot_info[head_user.meta.slot].height
        && o_tc_req.quads[l].x1 - o_tc_req.quads[l].x0 <= coord_t'(1)
        && o_tc_req.quads[l].y1 - o_tc_req.quads[l].y0 <= coord_t'(1));
  end
`endif

endmodule
