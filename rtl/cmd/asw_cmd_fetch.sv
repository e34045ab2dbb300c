// Descriptor fetch for all contexts on read stream 0.
// Each context has at most one descriptor between memory and its job slot. Eligible contexts
// share the read port round robin, and the beats of each descriptor are written to a staging RAM,
// where the decoder reads them once all four have arrived.
module asw_cmd_fetch
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_cmd_pkg::*;
#(
    localparam int RAM_WORDS  = NUM_CTX * DESC_BEATS,
    localparam int RAM_ADDR_W = $clog2(RAM_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [NUM_CTX-1:0]      i_active,
    input logic        [NUM_CTX-1:0]      i_stop,
    input logic        [NUM_CTX-1:0]      i_ctx_reset,
    input addr_t       [NUM_CTX-1:0]      i_ring_base,
    input logic        [NUM_CTX-1:0][3:0] i_ring_size,
    input ring_index_t [NUM_CTX-1:0]      i_ring_tail,
    input logic        [NUM_CTX-1:0]      i_doorbell,
    input ring_index_t [NUM_CTX-1:0]      i_doorbell_tail,
    input logic        [NUM_CTX-1:0]      i_rd_eligible,

    // Read port, stream 0
    output logic     o_rd_req_valid,
    input  logic     i_rd_req_ready,
    output mem_req_t o_rd_req,
    input  logic     i_rd_cpl_valid,
    input  rd_cpl_t  i_rd_cpl,

    // Staged descriptors for the decoder
    output logic  [   NUM_CTX-1:0]      o_full,
    output logic  [   NUM_CTX-1:0][3:0] o_type,
    output addr_t [   NUM_CTX-1:0]      o_desc_addr,
    input  logic                        i_ram_read_enable,
    input  logic  [RAM_ADDR_W-1:0]      i_ram_read_address,
    output beat_t                       o_ram_read_data,

    // Decode outcome: commit advances RING_HEAD, a fault holds it
    input logic i_decode_done,
    input ctx_t i_decode_ctx,
    input logic i_decode_commit,

    output ring_index_t [NUM_CTX-1:0] o_ring_head,
    output logic        [NUM_CTX-1:0] o_work,
    output logic        [NUM_CTX-1:0] o_outstanding
);

  fetch_state_e [   NUM_CTX-1:0]                   state_r;
  ring_index_t  [   NUM_CTX-1:0]                   head_r;
  addr_t        [   NUM_CTX-1:0]                   address_r;
  logic         [   NUM_CTX-1:0][BEAT_INDEX_W-1:0] beat_r;
  logic         [   NUM_CTX-1:0]                   error_r;
  logic         [   NUM_CTX-1:0][             3:0] type_r;
  logic         [   NUM_CTX-1:0]                   ring_pending_r;
  ring_index_t  [   NUM_CTX-1:0]                   head_masked;

  logic         [   NUM_CTX-1:0]                   want;
  logic         [   NUM_CTX-1:0]                   request;
  logic         [   NUM_CTX-1:0]                   grant;
  ctx_t                                            grant_index;
  logic                                            accept;
  logic         [   NUM_CTX-1:0]                   beat_hit;
  logic                                            cpl_error;
  logic                                            cpl_discard;
  logic                                            ram_write;
  logic         [RAM_ADDR_W-1:0]                   ram_write_address;

  function automatic logic [11:0] ring_mask(logic [3:0] size);
    logic [12:0] span;
    span = 13'd1 << size;
    return 12'(span - 13'd1);
  endfunction

  // Port request
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      head_masked[c] = head_r[c] & ring_mask(i_ring_size[c]);
      want[c] = state_r[c] == FETCH_IDLE && i_active[c] && !i_stop[c] && ring_pending_r[c];
    end
  end

  assign request = want & i_rd_eligible;

  asw_rr_arb #(
      .N(NUM_CTX)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (request),
      .i_advance    (accept),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  assign o_rd_req_valid = request != '0 && i_rst_n;
  assign accept = o_rd_req_valid && i_rd_req_ready;

  always_comb begin
    o_rd_req = '0;
    o_rd_req.ctx = grant_index;
    // Selected by the one-hot grant, which is ready before the index
    for (int c = 0; c < NUM_CTX; c++) begin
      if (grant[c]) o_rd_req.addr |= address_r[c];
    end
    o_rd_req.len = LEN_W'(DESC_BEATS - 1);
    o_rd_req.tag = TAG_W'(grant_index);
  end

  // Completion beats
  assign cpl_error   = i_rd_cpl.status == CPL_ERROR;
  assign cpl_discard = i_rd_cpl.status == CPL_DISCARD;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      beat_hit[c] = i_rd_cpl_valid && i_rd_cpl.ctx == CTX_W'(c) && state_r[c] == FETCH_READ;
    end
  end

  assign ram_write = (beat_hit != '0) && beat_r[i_rd_cpl.ctx] < BEAT_INDEX_W'(CAPTURED_BEATS);
  assign ram_write_address = {i_rd_cpl.ctx, beat_r[i_rd_cpl.ctx]};

  asw_ram_1r1w #(
      .WORDS(RAM_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_staging (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (i_ram_read_enable),
      .i_read_address (i_ram_read_address),
      .o_read_data    (o_ram_read_data),
      .i_write_enable (ram_write),
      .i_write_address(ram_write_address),
      .i_write_data   (i_rd_cpl.data)
  );

  // Per-context progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_CTX{FETCH_IDLE}};
      head_r <= '0;
      address_r <= '0;
      beat_r <= '0;
      error_r <= '0;
      type_r <= '0;
      ring_pending_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        // Head against the tail of the next cycle, registered to keep the compare off the request
        // path. The doorbell's compare is chosen last, to keep the APB decode out of it. The flag
        // lags a commit's head move by a cycle, which FETCH_SETTLE covers, and a RING_SIZE write,
        // which is taken only while the context is disabled.
        if (i_ctx_reset[c]) ring_pending_r[c] <= 1'b0;
        else if (i_doorbell[c]) ring_pending_r[c] <= head_masked[c] != i_doorbell_tail[c];
        else ring_pending_r[c] <= head_masked[c] != i_ring_tail[c];

        // Registered so that the request mux does not wait for the add
        address_r[c] <= i_ring_base[c] + (ADDR_W'(head_masked[c]) << $clog2(DESC_BYTES));

        case (state_r[c])
          FETCH_IDLE: begin
            if (accept && grant[c]) begin
              state_r[c] <= FETCH_READ;
              beat_r[c]  <= '0;
              error_r[c] <= 1'b0;
            end
          end
          FETCH_READ: begin
            if (beat_hit[c]) begin
              beat_r[c] <= beat_r[c] + 1'b1;
              if (beat_r[c] == '0) type_r[c] <= desc_type(i_rd_cpl.data[31:0]);
              if (cpl_error) error_r[c] <= 1'b1;
              if (i_rd_cpl.last) begin
                if (i_stop[c] || cpl_discard) state_r[c] <= FETCH_IDLE;
                else if (error_r[c] || cpl_error) state_r[c] <= FETCH_HOLD;
                else state_r[c] <= FETCH_FULL;
              end
            end
          end
          FETCH_FULL: begin
            if (i_stop[c]) begin
              state_r[c] <= FETCH_IDLE;
            end else if (i_decode_done && i_decode_ctx == CTX_W'(c)) begin
              state_r[c] <= i_decode_commit ? FETCH_SETTLE : FETCH_HOLD;
              if (i_decode_commit) head_r[c] <= (head_r[c] + 1'b1) & ring_mask(i_ring_size[c]);
            end
          end
          FETCH_SETTLE: state_r[c] <= FETCH_IDLE;
          default: begin
            // A failed descriptor holds the context until its stop arrives
            if (i_stop[c]) state_r[c] <= FETCH_IDLE;
          end
        endcase

        if (i_ctx_reset[c]) begin
          state_r[c] <= FETCH_IDLE;
          head_r[c]  <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_full[c] = state_r[c] == FETCH_FULL && !i_stop[c];
      o_work[c] = state_r[c] != FETCH_IDLE;
      o_outstanding[c] = state_r[c] == FETCH_READ;
    end
  end

  logic unused_tag;
  assign unused_tag = ^i_rd_cpl.tag;

  assign o_type = type_r;
  assign o_desc_addr = address_r;
  assign o_ring_head = head_r;

`ifndef SYNTHESIS
  // Requests only for eligible, idle, running contexts
  a_request_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> i_rd_eligible[o_rd_req.ctx] && want[o_rd_req.ctx]);

  // Every beat belongs to a descriptor read in flight
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_cpl_valid |-> state_r[i_rd_cpl.ctx] == FETCH_READ);

  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_cpl_valid && state_r[i_rd_cpl.ctx] == FETCH_READ && !i_rd_cpl.last
      |-> beat_r[i_rd_cpl.ctx] != BEAT_INDEX_W'(DESC_BEATS - 1));

  // The decoder reads only complete descriptors, never one being written
  a_ram_read_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ram_read_enable |-> state_r[i_ram_read_address[RAM_ADDR_W-1-:CTX_W]] == FETCH_FULL);

  a_decode_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decode_done |-> state_r[i_decode_ctx] == FETCH_FULL);

  // A discard of a running context is the engine's bounce, and the same descriptor is
  // requested again
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_bounce_checks
    a_bounce_refetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_hit[c] && i_rd_cpl.last && cpl_discard && !i_stop[c] && !i_ctx_reset[c]
        |=> state_r[c] == FETCH_IDLE && $stable(
        head_r[c]
    ));
  end

  // The registered flag agrees with the ring whenever the context could request
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_pending_checks
    a_ring_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c] == FETCH_IDLE && i_active[c]
        |-> ring_pending_r[c] == (head_masked[c] != i_ring_tail[c]));
  end

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctx_reset & o_outstanding) == '0);
`endif

endmodule
