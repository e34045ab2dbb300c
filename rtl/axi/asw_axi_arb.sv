// Request arbiter for one direction of the AXI engine.
//
// Each cycle it grants at most one port head: requests of stopped contexts and of contexts
// given up on the port's unit first, then deadline-class requests of the warp path's ports,
// then the other deadline-class requests, each tier by rotation over its ports, then
// best-effort requests by deficit round robin over contexts. Deficit updates are applied one cycle after the decision, so
// the adders stay out of the grant path. The command processor's port serves every context,
// so a head there that its own context's limits hold for BOUNCE_WAIT cycles is drained too,
// once another request waits behind it.
module asw_axi_arb
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
#(
    parameter int                   NUM_PORTS  = 8,
    parameter logic [NUM_PORTS-1:0] WARP_PORTS = '0
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic     [NUM_PORTS-1:0]               i_head_valid,
    input  mem_req_t [NUM_PORTS-1:0]               i_head,
    input  logic     [NUM_PORTS-1:0]               i_head_boost,
    input  logic                                   i_cmd_behind,
    input  logic     [  NUM_CTX-1:0]               i_ctx_stopped,
    input  logic     [NUM_PORTS-1:0][ NUM_CTX-1:0] i_port_give_up,
    input  logic     [  NUM_CTX-1:0]               i_ctx_deadline,
    input  logic     [  NUM_CTX-1:0]               i_ctx_ok,
    input  logic                                   i_boost_ok,
    input  logic     [  NUM_CTX-1:0][CREDIT_W-1:0] i_credit,
    input  logic                                   i_enable,
    output logic                                   o_grant_valid,
    output logic     [NUM_PORTS-1:0]               o_grant_pop,
    output grant_t                                 o_grant
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  localparam int CMD_PORT = 0;
  localparam int BOUNCE_WAIT = 16;
  localparam int BOUNCE_WAIT_W = $clog2(BOUNCE_WAIT + 1);

  // Heads padded to the port number range, so that a port index never reads past the array
  mem_req_t [MAX_PORTS-1:0] head_padded;
  logic     [MAX_PORTS-1:0] boost_padded;
  logic     [MAX_PORTS-1:0] warp_padded;

  always_comb begin
    head_padded  = '0;
    boost_padded = '0;
    warp_padded  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      head_padded[p]  = i_head[p];
      boost_padded[p] = i_head_boost[p];
      warp_padded[p]  = WARP_PORTS[p];
    end
  end

  // Contexts drained per port. The give-up masks are merged with the stop flags before the
  // context select, so the head's context still passes through one multiplexer.
  logic [NUM_PORTS-1:0][NUM_CTX-1:0] port_drain;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) port_drain[p] = i_ctx_stopped | i_port_give_up[p];
  end

  // Command processor bounce. The wait counts every cycle the head is not granted, but the
  // bounce needs the context's own quota, cap or bucket to fail while the global limit passes,
  // because a wait for the global limit holds every context alike. A head with nothing behind
  // it keeps its place, so that a context's own streams cannot starve its lone fetch.
  logic [BOUNCE_WAIT_W-1:0] bounce_wait_r;
  logic                     bounce_request;

  assign bounce_request = i_head_valid[CMD_PORT] && i_cmd_behind &&
      bounce_wait_r == BOUNCE_WAIT_W'(BOUNCE_WAIT) && i_boost_ok && !i_ctx_ok[i_head[CMD_PORT].ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bounce_wait_r <= '0;
    end else if (!i_head_valid[CMD_PORT] || o_grant_pop[CMD_PORT]) begin
      bounce_wait_r <= '0;
    end else if (bounce_wait_r != BOUNCE_WAIT_W'(BOUNCE_WAIT)) begin
      bounce_wait_r <= bounce_wait_r + 1'b1;
    end
  end

  // Requests by class. A boosted head is served as deadline class with the boosted limits,
  // while other heads of the same context keep its own class and limits.
  logic [MAX_PORTS-1:0] drain_request;
  logic [MAX_PORTS-1:0] deadline_request;
  logic [MAX_PORTS-1:0] best_effort_port;
  logic [          7:0] best_effort_ready;
  logic [MAX_PORTS-1:0] pointer_port;

  always_comb begin
    drain_request     = '0;
    deadline_request  = '0;
    best_effort_port  = '0;
    best_effort_ready = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_head_valid[p]) begin
        drain_request[p] = port_drain[p][i_head[p].ctx] || (p == CMD_PORT && bounce_request);
        deadline_request[p] = !drain_request[p] &&
            (i_head_boost[p] ? i_boost_ok :
             i_ctx_deadline[i_head[p].ctx] && i_ctx_ok[i_head[p].ctx]);
        best_effort_port[p] = !drain_request[p] && !i_head_boost[p] &&
            !i_ctx_deadline[i_head[p].ctx] && i_ctx_ok[i_head[p].ctx];
      end
      if (best_effort_port[p]) best_effort_ready[i_head[p].ctx] = 1'b1;
    end
  end

  // Rotation pointers
  port_t                  drain_start_r;
  port_t                  warp_start_r;
  port_t                  deadline_start_r;
  port_t                  port_start_r;

  // Deficit round robin state
  ctx_t                   pointer_r;
  deficit_t [NUM_CTX-1:0] deficit_r;
  logic                   settle_r;
  logic                   update_valid_r;
  ctx_t                   update_ctx_r;
  logic                   update_credit_r;
  bytes_t                 update_charge_r;

  logic                   pointer_positive;
  logic                   stay;
  logic                   move;
  logic     [        3:0] next_pick;
  ctx_t                   next_ctx;

  // Sign flags first, so that only one bit is selected by the pointer and the next context
  logic     [NUM_CTX-1:0] positive;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++)
    positive[c] = !deficit_r[c][DEFICIT_W-1] && deficit_r[c] != '0;
  end

  assign pointer_positive = positive[pointer_r];
  assign stay = !settle_r && best_effort_ready[pointer_r] && pointer_positive;
  assign next_pick = rotate_pick(best_effort_ready, pointer_r + 1'b1);
  assign move = !settle_r && next_pick[3] && !stay;
  assign next_ctx = next_pick[2:0];

  always_comb begin
    pointer_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pointer_port[p] = best_effort_port[p] && i_head[p].ctx == pointer_r;
    end
  end

  // Grant choice. The warp path's deadline requests form their own tier, because its strip
  // deadlines are the tightest and the bulk readers would otherwise take its bandwidth.
  logic        [PORT_W:0] drain_pick;
  logic        [PORT_W:0] warp_pick;
  logic        [PORT_W:0] deadline_pick;
  logic        [PORT_W:0] best_effort_pick;
  logic                   grant_any;
  logic                   grant_warp;
  port_t                  grant_port;
  grant_kind_e            grant_kind;

  assign drain_pick = port_pick(drain_request, drain_start_r);
  assign warp_pick = port_pick(deadline_request & warp_padded, warp_start_r);
  assign deadline_pick = port_pick(deadline_request & ~warp_padded, deadline_start_r);
  assign best_effort_pick = port_pick(pointer_port, port_start_r);

  always_comb begin
    grant_any  = 1'b1;
    grant_warp = 1'b0;
    grant_port = '0;
    grant_kind = GRANT_DRAIN;
    if (drain_pick[PORT_W]) begin
      grant_port = drain_pick[PORT_W-1:0];
    end else if (warp_pick[PORT_W]) begin
      grant_port = warp_pick[PORT_W-1:0];
      grant_kind = GRANT_DEADLINE;
      grant_warp = 1'b1;
    end else if (deadline_pick[PORT_W]) begin
      grant_port = deadline_pick[PORT_W-1:0];
      grant_kind = GRANT_DEADLINE;
    end else if (stay && best_effort_pick[PORT_W]) begin
      grant_port = best_effort_pick[PORT_W-1:0];
      grant_kind = GRANT_BEST_EFFORT;
    end else begin
      grant_any = 1'b0;
    end
  end

  assign o_grant_valid = i_enable && grant_any;
  assign o_grant.port = grant_port;
  assign o_grant.req = head_padded[grant_port];
  assign o_grant.kind = grant_kind;
  assign o_grant.boosted = grant_kind == GRANT_DEADLINE && boost_padded[grant_port];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) o_grant_pop[p] = o_grant_valid && grant_port == port_t'(p);
  end

  // Pointer updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_start_r    <= '0;
      warp_start_r     <= '0;
      deadline_start_r <= '0;
      port_start_r     <= '0;
    end else if (o_grant_valid) begin
      case (grant_kind)
        GRANT_DRAIN: drain_start_r <= grant_port + 1'b1;
        GRANT_DEADLINE: begin
          if (grant_warp) warp_start_r <= grant_port + 1'b1;
          else deadline_start_r <= grant_port + 1'b1;
        end
        default: port_start_r <= grant_port + 1'b1;
      endcase
    end
  end

  // Deficit decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r       <= '0;
      settle_r        <= 1'b0;
      update_valid_r  <= 1'b0;
      update_ctx_r    <= '0;
      update_credit_r <= 1'b0;
      update_charge_r <= '0;
    end else begin
      settle_r <= move;
      if (o_grant_valid && grant_kind == GRANT_BEST_EFFORT) begin
        update_valid_r  <= 1'b1;
        update_ctx_r    <= pointer_r;
        update_credit_r <= 1'b0;
        update_charge_r <= burst_bytes(head_padded[grant_port].len);
      end else if (move) begin
        pointer_r       <= next_ctx;
        update_valid_r  <= !positive[next_ctx];
        update_ctx_r    <= next_ctx;
        update_credit_r <= 1'b1;
        update_charge_r <= '0;
      end else begin
        update_valid_r <= 1'b0;
      end
    end
  end

  // Deficit update, one adder per context so that no deficit is selected before the add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (update_valid_r && update_ctx_r == ctx_t'(c)) begin
          deficit_r[c] <= split_add(
              deficit_r[c],
              update_credit_r ? deficit_t'({2'b00, i_credit[c]}) : -deficit_t'(update_charge_r)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant_pop));

  a_grant_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid |-> (o_grant_pop & i_head_valid) != '0);

  a_drain_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && |drain_request |-> o_grant.kind == GRANT_DRAIN);

  a_warp_tier_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && !(|drain_request) && |(deadline_request & warp_padded) |->
      o_grant.kind == GRANT_DEADLINE && warp_padded[o_grant.port]);

  a_deadline_before_best_effort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && !(|drain_request) && |deadline_request |-> o_grant.kind == GRANT_DEADLINE);

  // A drained head that is neither stopped nor given up is a command processor bounce
  a_bounce_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && o_grant.kind == GRANT_DRAIN && !port_drain[o_grant.port][o_grant.req.ctx]
      |-> o_grant.port == port_t'(CMD_PORT) && i_cmd_behind &&
      bounce_wait_r == BOUNCE_WAIT_W'(BOUNCE_WAIT) && i_boost_ok && !i_ctx_ok[o_grant.req.ctx]);

  // A bounce waits only for other drains and the issue step
  a_bounce_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bounce_request && i_enable |-> o_grant_valid && o_grant.kind == GRANT_DRAIN);

  a_bounce_wait_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid[CMD_PORT] && !o_grant_pop[CMD_PORT] |=> i_head_valid[CMD_PORT] && $stable(
      i_head[CMD_PORT]
  ));

  a_best_effort_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && o_grant.kind == GRANT_BEST_EFFORT |->
      i_ctx_ok[o_grant.req.ctx] && !i_ctx_deadline[o_grant.req.ctx] &&
      !i_ctx_stopped[o_grant.req.ctx]);

  a_deadline_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && o_grant.kind == GRANT_DEADLINE && !o_grant.boosted |->
      i_ctx_ok[o_grant.req.ctx] && i_ctx_deadline[o_grant.req.ctx]);

  a_boosted_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant_valid && o_grant.boosted |-> i_boost_ok);

  a_deficit_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_r[pointer_r] > -deficit_t'(512));
`endif

endmodule
