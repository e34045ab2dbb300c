// Shadow and active copies of the per-context configuration.
// Software reads and writes the shadow copy, and a COMMIT marks it pending. The active copy takes
// the shadow on the context's next cfg_load while a commit is pending, or COMMIT_WAIT cycles after
// the COMMIT when no cfg_load has come by then, and at once on a context reset.
module asw_regs_cfg
  import asw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Shadow access, one context at a time
    input  ctx_t               i_ctx,
    input  logic [        7:0] i_offset,
    output logic [       31:0] o_read_value,
    input  logic [NUM_CTX-1:0] i_write,
    input  logic [       31:0] i_write_value,

    // Commit and load
    input  logic     [NUM_CTX-1:0] i_commit,
    input  logic     [NUM_CTX-1:0] i_ctx_reset,
    input  logic     [NUM_CTX-1:0] i_cfg_load,
    output logic     [NUM_CTX-1:0] o_commit_pending,
    output ctx_cfg_t [NUM_CTX-1:0] o_ctx_cfg
);

  localparam logic [31:0] H_ONE = 32'h1000_0000;

  // A context that cannot reach a segment start still loads its commit after this many cycles
  localparam int COMMIT_WAIT = 1024;
  localparam int COMMIT_WAIT_W = $clog2(COMMIT_WAIT);
  typedef logic [COMMIT_WAIT_W-1:0] wait_count_t;

  // The window stride is a power of two, so the decode takes address fields
  localparam int WINDOW_SHIFT = $clog2(CTX_WINDOW_STRIDE);

  // Reset value of one context's shadowed block
  function automatic ctx_cfg_t cfg_reset_value();
    ctx_cfg_t cfg;
    cfg = '0;
    cfg.weight = 8'd1;
    cfg.read_quota = 6'd16;
    cfg.write_quota = 5'd8;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      cfg.windows[w].limit[7:0] = 8'hFF;
    end
    cfg.homography[0] = H_ONE;
    cfg.homography[4] = H_ONE;
    cfg.homography[8] = H_ONE;
    return cfg;
  endfunction

  // Shadowed registers, offsets CTX_CLASS and up
  function automatic logic [31:0] shadow_read(ctx_cfg_t cfg, logic [7:0] offset);
    logic [31:0] value;
    logic [ 1:0] window;
    logic [ 3:0] coeff;
    value  = '0;
    window = 2'((offset - CTX_WINDOW) >> WINDOW_SHIFT);
    coeff  = 4'((offset - CTX_HOMOGRAPHY) >> 2);
    if (offset >= CTX_HOMOGRAPHY) begin
      for (int i = 0; i < H_COEFFS; i++) begin
        if (coeff == 4'(i)) value = cfg.homography[i];
      end
    end else if (offset >= CTX_WINDOW) begin
      case (offset[3:2])
        2'd0: value = {cfg.windows[window].base[31:8], 8'h00};
        2'd1:
        value = {
          14'd0,
          cfg.windows[window].write_enable,
          cfg.windows[window].read_enable,
          8'd0,
          cfg.windows[window].base[39:32]
        };
        2'd2: value = {cfg.windows[window].limit[31:8], 8'hFF};
        default: value = {24'd0, cfg.windows[window].limit[39:32]};
      endcase
    end else begin
      case (offset)
        CTX_CLASS: value = {30'd0, cfg.bucket_enable, cfg.deadline_class};
        CTX_WEIGHT: value = {24'd0, cfg.weight};
        CTX_QUOTA: value = {11'd0, cfg.write_quota, 10'd0, cfg.read_quota};
        CTX_BUCKET_RATE: value = {16'd0, cfg.bucket_rate};
        CTX_BUCKET_DEPTH: value = {8'd0, cfg.bucket_depth};
        CTX_SAVE_BASE_LO: value = {cfg.save_base[31:8], 8'h00};
        CTX_SAVE_BASE_HI: value = {24'd0, cfg.save_base[39:32]};
        CTX_FLOW_THRESHOLD: value = {16'd0, cfg.flow_threshold};
        default: value = '0;
      endcase
    end
    return value;
  endfunction

  // The value arrives already merged with the old contents under the byte strobes
  function automatic ctx_cfg_t shadow_write(ctx_cfg_t cfg, logic [7:0] offset, logic [31:0] value);
    ctx_cfg_t next;
    logic [1:0] window;
    logic [3:0] coeff;
    next   = cfg;
    window = 2'((offset - CTX_WINDOW) >> WINDOW_SHIFT);
    coeff  = 4'((offset - CTX_HOMOGRAPHY) >> 2);
    if (offset >= CTX_HOMOGRAPHY) begin
      for (int i = 0; i < H_COEFFS; i++) begin
        if (coeff == 4'(i)) next.homography[i] = value;
      end
    end else if (offset >= CTX_WINDOW) begin
      case (offset[3:2])
        2'd0: next.windows[window].base[31:8] = value[31:8];
        2'd1: begin
          next.windows[window].base[39:32]  = value[7:0];
          next.windows[window].read_enable  = value[16];
          next.windows[window].write_enable = value[17];
        end
        2'd2: next.windows[window].limit[31:8] = value[31:8];
        default: next.windows[window].limit[39:32] = value[7:0];
      endcase
    end else begin
      case (offset)
        CTX_CLASS: begin
          next.deadline_class = value[0];
          next.bucket_enable  = value[1];
        end
        CTX_WEIGHT: next.weight = value[7:0];
        CTX_QUOTA: begin
          next.read_quota  = value[5:0];
          next.write_quota = value[20:16];
        end
        CTX_BUCKET_RATE: next.bucket_rate = value[15:0];
        CTX_BUCKET_DEPTH: next.bucket_depth = value[23:0];
        CTX_SAVE_BASE_LO: next.save_base[31:8] = value[31:8];
        CTX_SAVE_BASE_HI: next.save_base[39:32] = value[7:0];
        CTX_FLOW_THRESHOLD: next.flow_threshold = value[15:0];
        default: ;
      endcase
    end
    return next;
  endfunction

  logic        [NUM_CTX-1:0] commit_r;
  wait_count_t [NUM_CTX-1:0] commit_wait_r;
  ctx_cfg_t    [NUM_CTX-1:0] shadow_r;
  ctx_cfg_t    [NUM_CTX-1:0] active_r;
  logic        [NUM_CTX-1:0] commit_expired;
  logic        [NUM_CTX-1:0] load_active;

  assign o_read_value = shadow_read(shadow_r[i_ctx], i_offset);

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      commit_expired[c] = commit_r[c] && commit_wait_r[c] == wait_count_t'(COMMIT_WAIT - 1);
      load_active[c] = i_ctx_reset[c] || (commit_r[c] && (i_cfg_load[c] || commit_expired[c]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= '0;
      commit_wait_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        shadow_r[c] <= cfg_reset_value();
        active_r[c] <= cfg_reset_value();
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_write[c]) shadow_r[c] <= shadow_write(shadow_r[c], i_offset, i_write_value);

        // The load takes the flag as it was before this cycle's COMMIT, and a COMMIT in the cycle
        // of a load starts a new wait. A further COMMIT while one is pending does not restart it.
        commit_r[c] <= (commit_r[c] && !load_active[c]) || i_commit[c];
        commit_wait_r[c] <= (commit_r[c] && !load_active[c]) ? commit_wait_r[c] + 1'b1 : '0;
        if (load_active[c]) active_r[c] <= shadow_r[c];
        if (i_ctx_reset[c]) commit_r[c] <= 1'b0;
      end
    end
  end

  assign o_commit_pending = commit_r;
  assign o_ctx_cfg = active_r;

`ifndef SYNTHESIS
  // The pending commit is consumed by a load
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_commit_checks
    a_commit_consumed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cfg_load[c] && commit_r[c] && !i_commit[c] |=> !commit_r[c]);

    a_commit_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        commit_r[c] && commit_wait_r[c] == wait_count_t'(COMMIT_WAIT - 1) && !i_commit[c]
        |=> !commit_r[c]);

    a_commit_wait_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !commit_r[c] |-> commit_wait_r[c] == '0);

    a_active_follows_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_active[c] |=> active_r[c] == $past(
        shadow_r[c]
    ));
  end
`endif

endmodule
