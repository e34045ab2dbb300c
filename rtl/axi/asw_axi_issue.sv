// Window check and issue step for one direction of the AXI engine.
//
// A granted request spends one cycle fetching its context's windows and one in the compare,
// and is then either issued or dropped. Drain grants (a stopped context, or a context given up
// on the port's unit), requests of contexts stopped since their grant and requests that miss
// every window are dropped with a completion status, and a miss also reports a fault. The
// step stalls while its consumer is not ready, and the arbiter grants only when the first
// stage can move.
module asw_axi_issue
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
#(
    parameter bit WRITE = 1'b0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_grant_valid,
    input  grant_t                 i_grant,
    output logic                   o_enable,
    input  ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,
    input  logic     [NUM_CTX-1:0] i_ctx_stopped,
    // Issued or dropped request
    output logic                   o_issue_valid,
    input  logic                   i_issue_ready,
    output logic                   o_drop_valid,
    input  logic                   i_drop_ready,
    output issue_t                 o_request,
    // Dropped after its grant was counted
    output logic                   o_refund_valid,
    // Window miss
    output logic                   o_fault_valid,
    output addr_t                  o_fault_addr
);

  // Window of the request's context, with the permission this direction needs
  typedef struct packed {
    logic [ADDR_W-1:BLOCK_LSB] base;
    logic [ADDR_W-1:BLOCK_LSB] limit;
    logic                      enable;
  } bounds_t;

  // Select stage: fetch the context's windows
  logic                      select_valid_r;
  grant_t                    select_r;

  // Compare stage
  logic                      compare_valid_r;
  grant_t                    compare_r;
  bounds_t [NUM_WINDOWS-1:0] compare_bounds_r;
  logic                      compare_hit;

  // Decision stage
  logic                      decide_valid_r;
  grant_t                    decide_r;
  logic                      decide_hit_r;
  logic                      decide_discard;
  logic                      decide_drop;
  logic                      decide_go;
  logic                      decide_move;
  logic                      compare_move;

  always_comb begin
    logic legal;
    legal = (compare_r.req.addr[4:0] == '0) &&
        ({1'b0, compare_r.req.addr[7:5]} + {1'b0, compare_r.req.len} <= 4'd7);
    compare_hit = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (compare_bounds_r[w].enable &&
          compare_bounds_r[w].base <= compare_r.req.addr[ADDR_W-1:BLOCK_LSB] &&
          compare_r.req.addr[ADDR_W-1:BLOCK_LSB] <= compare_bounds_r[w].limit) begin
        compare_hit = legal;
      end
    end
  end

  assign decide_discard = decide_r.kind == GRANT_DRAIN || i_ctx_stopped[decide_r.req.ctx];
  assign decide_drop = decide_discard || !decide_hit_r;
  assign decide_go = decide_valid_r && (decide_drop ? i_drop_ready : i_issue_ready);
  assign decide_move = !decide_valid_r || decide_go;
  assign compare_move = !compare_valid_r || decide_move;
  assign o_enable = !select_valid_r || compare_move;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r  <= 1'b0;
      compare_valid_r <= 1'b0;
      decide_valid_r  <= 1'b0;
    end else begin
      if (o_enable) select_valid_r <= i_grant_valid;
      if (compare_move) compare_valid_r <= select_valid_r;
      if (decide_move) decide_valid_r <= compare_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_enable && i_grant_valid) select_r <= i_grant;
    if (compare_move && select_valid_r) begin
      compare_r <= select_r;
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        compare_bounds_r[w].base <= i_ctx_cfg[select_r.req.ctx].windows[w].base[ADDR_W-1:BLOCK_LSB];
        compare_bounds_r[w].limit <=
            i_ctx_cfg[select_r.req.ctx].windows[w].limit[ADDR_W-1:BLOCK_LSB];
        compare_bounds_r[w].enable <= WRITE ? i_ctx_cfg[select_r.req.ctx].windows[w].write_enable :
            i_ctx_cfg[select_r.req.ctx].windows[w].read_enable;
      end
    end
    if (decide_move && compare_valid_r) begin
      decide_r     <= compare_r;
      decide_hit_r <= compare_hit;
    end
  end

  // Outputs
  assign o_issue_valid = decide_valid_r && !decide_drop;
  assign o_drop_valid = decide_valid_r && decide_drop;
  assign o_request.port = decide_r.port;
  assign o_request.ctx = decide_r.req.ctx;
  assign o_request.line = decide_r.req.addr[ADDR_W-1:5];
  assign o_request.len = decide_r.req.len;
  assign o_request.tag = decide_r.req.tag;
  assign o_request.best_effort = decide_r.kind == GRANT_BEST_EFFORT;
  assign o_request.status = decide_discard ? CPL_DISCARD : CPL_ERROR;
  assign o_refund_valid = decide_go && decide_drop && decide_r.kind != GRANT_DRAIN;
  assign o_fault_valid = decide_go && !decide_discard && !decide_hit_r;
  assign o_fault_addr = decide_r.req.addr;

`ifndef SYNTHESIS
  // Window copy taken with the select, for the issue check below
  window_t [NUM_WINDOWS-1:0] compare_windows_r;
  window_t [NUM_WINDOWS-1:0] checked_windows_r;

  always_ff @(posedge i_clk) begin
    if (compare_move && select_valid_r) compare_windows_r <= i_ctx_cfg[select_r.req.ctx].windows;
    if (decide_move && compare_valid_r) checked_windows_r <= compare_windows_r;
  end

  a_issue_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> window_hit(
      checked_windows_r, decide_r.req.addr, decide_r.req.len, WRITE
  ));

  a_no_issue_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue_valid |-> !i_ctx_stopped[decide_r.req.ctx] && decide_r.kind != GRANT_DRAIN);

  a_decision_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_valid_r && !decide_go |=> decide_valid_r && $stable(
      decide_r
  ));

  a_grant_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> o_enable);
`endif

endmodule
