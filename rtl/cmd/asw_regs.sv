// APB4 register block with shadowed context configuration.
// An access is decoded in its setup phase, so the read data and PSLVERR are registered and the
// access phase completes with no wait states. The shadow and active copies of the per-context
// configuration, and the COMMIT that moves one to the other, sit in asw_regs_cfg.
module asw_regs
  import asw_pkg::*;
  import asw_cmd_pkg::*;
#(
    parameter int VARIANT = VARIANT_FLOW
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Global settings
    output logic        o_global_enable,
    output logic [ 5:0] o_be_read_cap,
    output logic [ 4:0] o_be_write_cap,
    output logic [23:0] o_drr_quantum,
    output logic [31:0] o_stream_watchdog,
    output logic [23:0] o_flow_quantum,
    input  logic        i_stream_watchdog_event,
    input  logic        i_protocol_error,
    input  logic        i_block_idle,

    // Ring and control, per context
    output addr_t       [NUM_CTX-1:0]      o_ring_base,
    output logic        [NUM_CTX-1:0][3:0] o_ring_size,
    output ring_index_t [NUM_CTX-1:0]      o_ring_tail,
    output logic        [NUM_CTX-1:0]      o_doorbell,
    output ring_index_t [NUM_CTX-1:0]      o_doorbell_tail,
    output logic        [NUM_CTX-1:0]      o_ctx_enable,
    output addr_t       [NUM_CTX-1:0]      o_fence_addr,
    output logic        [NUM_CTX-1:0]      o_abort,
    output logic        [NUM_CTX-1:0]      o_ctx_reset,

    // Status from the command processor
    input ring_index_t  [NUM_CTX-1:0]              i_ring_head,
    input ctx_state_e   [NUM_CTX-1:0]              i_ctx_state,
    input logic         [NUM_CTX-1:0]              i_ctx_busy,
    input logic         [NUM_CTX-1:0][       31:0] i_fence,
    input fault_cause_e [NUM_CTX-1:0]              i_fault_cause,
    input addr_t        [NUM_CTX-1:0]              i_fault_addr,
    input logic         [NUM_CTX-1:0][       31:0] i_miss_count,
    input logic         [NUM_CTX-1:0][       31:0] i_parallax_saturated,
    input logic         [NUM_CTX-1:0][       31:0] i_parallax_near,
    input logic         [NUM_CTX-1:0][EVENT_W-1:0] i_event_set,

    // Shadow and active copies
    input  logic     [NUM_CTX-1:0] i_cfg_load,
    output ctx_cfg_t [NUM_CTX-1:0] o_ctx_cfg
);

  localparam logic [7:0] GLOBAL_LAST = REG_FLOW_QUANTUM[7:0];
  localparam logic [7:0] CTX_SHADOW_LAST = CTX_HOMOGRAPHY + 8'(4 * (H_COEFFS - 1));
  localparam logic [7:0] CTX_LAST = CTX_PARALLAX_NEAR;
  localparam logic [3:0] RING_SIZE_RESET = 4'(RING_LOG2_MIN);

  function automatic logic [31:0] byte_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    return (old & ~byte_mask(strobe)) | (data & byte_mask(strobe));
  endfunction

  function automatic logic [11:0] ring_mask(logic [3:0] size);
    logic [12:0] span;
    span = 13'd1 << size;
    return 12'(span - 13'd1);
  endfunction

  // The block stride is a power of two, so the decode takes address fields
  localparam int BLOCK_SHIFT = $clog2(CTX_BLOCK);

  function automatic logic [3:0] clamp_ring_size(logic [3:0] value);
    logic [3:0] size;
    if (value < 4'(RING_LOG2_MIN)) size = 4'(RING_LOG2_MIN);
    else if (value > 4'(RING_LOG2_MAX)) size = 4'(RING_LOG2_MAX);
    else size = value;
    return size;
  endfunction

  // Global registers
  logic                                   global_enable_r;
  logic        [        1:0]              irq_flags_r;
  logic        [  IRQ_W-1:0]              irq_enable_r;
  logic        [        5:0]              be_read_cap_r;
  logic        [        4:0]              be_write_cap_r;
  logic        [       23:0]              drr_quantum_r;
  logic        [       31:0]              stream_watchdog_r;
  logic        [       23:0]              flow_quantum_r;

  // Context registers
  logic        [NUM_CTX-1:0][       31:8] ring_base_lo_r;
  logic        [NUM_CTX-1:0][        7:0] ring_base_hi_r;
  logic        [NUM_CTX-1:0][        3:0] ring_size_r;
  ring_index_t [NUM_CTX-1:0]              ring_tail_r;
  logic        [NUM_CTX-1:0]              doorbell;
  ring_index_t [NUM_CTX-1:0]              doorbell_tail;
  logic        [NUM_CTX-1:0]              enable_r;
  logic        [NUM_CTX-1:0][EVENT_W-1:0] event_r;
  logic        [NUM_CTX-1:0][EVENT_W-1:0] event_enable_r;
  logic        [NUM_CTX-1:0][       31:2] fence_addr_lo_r;
  logic        [NUM_CTX-1:0][        7:0] fence_addr_hi_r;
  logic        [NUM_CTX-1:0]              commit_pending;
  logic        [       31:0]              shadow_value;
  logic        [       31:0]              shadow_write_value;

  // APB phases
  logic                                   pready_r;
  logic        [       31:0]              read_data_r;
  logic                                   error_r;
  logic                                   access;
  logic                                   capture;
  logic                                   write;

  // Address decode
  logic        [        7:0]              block;
  logic        [        7:0]              offset;
  logic                                   is_global;
  logic                                   is_ctx;
  ctx_t                                   ctx;
  logic        [NUM_CTX-1:0]              ctx_select;
  logic        [       31:0]              read_value;
  logic                                   address_ok;
  logic                                   read_only;
  logic                                   ring_locked;
  logic                                   reset_refused;
  logic                                   access_error;

  // Per-register write strobes in the access phase
  logic                                   write_global;
  logic                                   write_ctx;
  logic                                   write_shadow;
  logic        [NUM_CTX-1:0]              control_write;
  logic        [NUM_CTX-1:0]              commit_write;
  logic        [NUM_CTX-1:0]              shadow_write;
  logic        [  IRQ_W-1:0]              irq_status;
  logic        [NUM_CTX-1:0]              ctx_summary;
  logic                                   irq_r;

  assign block = i_paddr[BLOCK_SHIFT+:8];
  assign offset = {i_paddr[7:2], 2'b00};
  assign is_global = block == 8'd0;
  assign is_ctx = block >= 8'd1 && block <= 8'(NUM_CTX);
  assign ctx = CTX_W'(block - 8'd1);

  always_comb begin
    ctx_select = '0;
    if (is_ctx) ctx_select[ctx] = 1'b1;
  end

  // Interrupt summary
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_summary[c] = |(event_r[c] & event_enable_r[c]);
    end
    irq_status = {irq_flags_r, ctx_summary};
  end

  // Read value and access checks
  always_comb begin
    read_value = '0;
    address_ok = 1'b0;
    read_only = 1'b0;
    ring_locked = 1'b0;
    reset_refused = 1'b0;
    if (is_global && offset <= GLOBAL_LAST) begin
      address_ok = 1'b1;
      case ({
        8'd0, offset
      })
        REG_ID: begin
          read_value = ID_VALUE;
          read_only  = 1'b1;
        end
        REG_CONFIG: begin
          read_value = {20'd0, 4'(NUM_CTX), 7'd0, 1'(VARIANT)};
          read_only  = 1'b1;
        end
        REG_CONTROL: read_value = {31'd0, global_enable_r};
        REG_STATUS: begin
          read_value = {31'd0, i_block_idle};
          read_only  = 1'b1;
        end
        REG_IRQ_STATUS: read_value = 32'(irq_status);
        REG_IRQ_ENABLE: read_value = 32'(irq_enable_r);
        REG_BE_CAP: read_value = {11'd0, be_write_cap_r, 10'd0, be_read_cap_r};
        REG_DRR_QUANTUM: read_value = {8'd0, drr_quantum_r};
        REG_STREAM_WATCHDOG: read_value = stream_watchdog_r;
        default: read_value = {8'd0, flow_quantum_r};
      endcase
    end else if (is_ctx && offset <= CTX_LAST) begin
      address_ok = 1'b1;
      if (offset >= CTX_CLASS && offset <= CTX_SHADOW_LAST) begin
        read_value = shadow_value;
      end else begin
        case (offset)
          CTX_RING_BASE_LO: begin
            read_value  = {ring_base_lo_r[ctx], 8'h00};
            ring_locked = 1'b1;
          end
          CTX_RING_BASE_HI: begin
            read_value  = {24'd0, ring_base_hi_r[ctx]};
            ring_locked = 1'b1;
          end
          CTX_RING_SIZE: begin
            read_value  = {28'd0, ring_size_r[ctx]};
            ring_locked = 1'b1;
          end
          CTX_RING_HEAD: begin
            read_value = {20'd0, i_ring_head[ctx] & ring_mask(ring_size_r[ctx])};
            read_only  = 1'b1;
          end
          CTX_RING_TAIL: read_value = {20'd0, ring_tail_r[ctx] & ring_mask(ring_size_r[ctx])};
          CTX_CONTROL: begin
            read_value = {31'd0, enable_r[ctx]};
            reset_refused = i_ctx_state[ctx] == CTX_RUN || i_ctx_state[ctx] == CTX_STOPPING;
          end
          CTX_STATUS: begin
            read_value = {
              23'd0, i_ctx_busy[ctx], 3'd0, commit_pending[ctx], 2'd0, i_ctx_state[ctx]
            };
            read_only = 1'b1;
          end
          CTX_EVENT: read_value = 32'(event_r[ctx]);
          CTX_EVENT_ENABLE: read_value = 32'(event_enable_r[ctx]);
          CTX_FENCE: begin
            read_value = i_fence[ctx];
            read_only  = 1'b1;
          end
          CTX_FENCE_ADDR_LO: read_value = {fence_addr_lo_r[ctx], 2'b00};
          CTX_FENCE_ADDR_HI: read_value = {24'd0, fence_addr_hi_r[ctx]};
          CTX_FAULT_CAUSE: begin
            read_value = {28'd0, i_fault_cause[ctx]};
            read_only  = 1'b1;
          end
          CTX_FAULT_ADDR_LO: begin
            read_value = i_fault_addr[ctx][31:0];
            read_only  = 1'b1;
          end
          CTX_FAULT_ADDR_HI: begin
            read_value = {24'd0, i_fault_addr[ctx][39:32]};
            read_only  = 1'b1;
          end
          CTX_MISS_COUNT: begin
            read_value = i_miss_count[ctx];
            read_only  = 1'b1;
          end
          CTX_PARALLAX_SATURATED: begin
            read_value = i_parallax_saturated[ctx];
            read_only  = 1'b1;
          end
          CTX_PARALLAX_NEAR: begin
            read_value = i_parallax_near[ctx];
            read_only  = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  assign access_error = !address_ok
      || (i_pwrite && read_only)
      || (i_pwrite && ring_locked && enable_r[ctx])
      || (i_pwrite && reset_refused && i_pstrb[0] && i_pwdata[CONTROL_RESET]);

  // APB handshake: decode in the setup phase and in any cycle the access does not complete
  assign access = i_psel && i_penable && pready_r;
  assign capture = i_psel && !access;
  assign write = access && i_pwrite && !error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      read_data_r <= '0;
      error_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
      error_r  <= capture && access_error;
      if (capture) begin
        read_data_r <= i_pwrite ? '0 : read_value;
      end
    end
  end

  // PSLVERR is taken from error_r alone to keep i_psel off the output path. The register is set only
  // in the cycle after a capture, which is the access phase of a refused access.
  assign o_pready = pready_r && i_rst_n;
  assign o_prdata = read_data_r;
  assign o_pslverr = error_r;

  // Write strobes
  assign write_global = write && is_global;
  assign write_ctx = write && is_ctx;
  assign write_shadow = write_ctx && offset >= CTX_CLASS && offset <= CTX_SHADOW_LAST;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      control_write[c] = write_ctx && ctx_select[c] && offset == CTX_CONTROL && i_pstrb[0];
      o_ctx_reset[c] = control_write[c] && i_pwdata[CONTROL_RESET];
      o_abort[c] = control_write[c] && i_pwdata[CONTROL_ABORT] && !i_pwdata[CONTROL_RESET];
      commit_write[c] = control_write[c] && i_pwdata[CONTROL_COMMIT] && !i_pwdata[CONTROL_RESET];
      shadow_write[c] = write_shadow && ctx_select[c];
    end
  end

  // Shadow and active copies
  assign shadow_write_value = merge(shadow_value, i_pwdata, i_pstrb);

  asw_regs_cfg u_cfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (ctx),
      .i_offset        (offset),
      .o_read_value    (shadow_value),
      .i_write         (shadow_write),
      .i_write_value   (shadow_write_value),
      .i_commit        (commit_write),
      .i_cfg_load      (i_cfg_load),
      .i_ctx_reset     (o_ctx_reset),
      .o_commit_pending(commit_pending),
      .o_ctx_cfg       (o_ctx_cfg)
  );

  // Global register updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_enable_r <= 1'b0;
      irq_flags_r <= '0;
      irq_enable_r <= '0;
      be_read_cap_r <= 6'd24;
      be_write_cap_r <= 5'd12;
      drr_quantum_r <= 24'h00_1000;
      stream_watchdog_r <= '0;
      flow_quantum_r <= 24'h00_2000;
    end else begin
      if (write_global && offset == REG_CONTROL[7:0] && i_pstrb[0]) begin
        global_enable_r <= i_pwdata[0];
      end
      if (write_global && offset == REG_IRQ_ENABLE[7:0]) begin
        irq_enable_r <= IRQ_W'(merge(32'(irq_enable_r), i_pwdata, i_pstrb));
      end
      if (write_global && offset == REG_BE_CAP[7:0]) begin
        be_read_cap_r  <= 6'(merge({26'd0, be_read_cap_r}, i_pwdata, i_pstrb));
        be_write_cap_r <= 5'(merge({11'd0, be_write_cap_r, 16'd0}, i_pwdata, i_pstrb) >> 16);
      end
      if (write_global && offset == REG_DRR_QUANTUM[7:0]) begin
        drr_quantum_r <= 24'(merge({8'd0, drr_quantum_r}, i_pwdata, i_pstrb));
      end
      if (write_global && offset == REG_STREAM_WATCHDOG[7:0]) begin
        stream_watchdog_r <= merge(stream_watchdog_r, i_pwdata, i_pstrb);
      end
      if (write_global && offset == REG_FLOW_QUANTUM[7:0]) begin
        flow_quantum_r <= 24'(merge({8'd0, flow_quantum_r}, i_pwdata, i_pstrb));
      end

      // W1C flags; a new event in the same cycle wins
      if (write_global && offset == REG_IRQ_STATUS[7:0]) begin
        irq_flags_r <= irq_flags_r
            & ~(i_pwdata[IRQ_AXI_PROTOCOL:IRQ_STREAM_WATCHDOG] & {2{i_pstrb[1]}});
      end
      if (i_stream_watchdog_event) irq_flags_r[0] <= 1'b1;
      if (i_protocol_error) irq_flags_r[1] <= 1'b1;
    end
  end

  // Doorbells
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      doorbell[c] = write_ctx && ctx_select[c] && offset == CTX_RING_TAIL;
      doorbell_tail[c] = 12'(merge({20'd0, ring_tail_r[c]}, i_pwdata, i_pstrb));
    end
  end

  // Context register updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
      ring_tail_r <= '0;
      enable_r <= '0;
      event_r <= '0;
      event_enable_r <= '0;
      fence_addr_lo_r <= '0;
      fence_addr_hi_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        ring_size_r[c] <= RING_SIZE_RESET;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (write_ctx && ctx_select[c]) begin
          case (offset)
            CTX_RING_BASE_LO: begin
              ring_base_lo_r[c] <= 24'(merge({ring_base_lo_r[c], 8'h00}, i_pwdata, i_pstrb) >> 8);
            end
            CTX_RING_BASE_HI: begin
              ring_base_hi_r[c] <= 8'(merge({24'd0, ring_base_hi_r[c]}, i_pwdata, i_pstrb));
            end
            CTX_RING_SIZE: begin
              if (i_pstrb[0]) ring_size_r[c] <= clamp_ring_size(i_pwdata[3:0]);
            end
            CTX_RING_TAIL: begin
              ring_tail_r[c] <= doorbell_tail[c];
            end
            CTX_CONTROL: begin
              if (i_pstrb[0]) enable_r[c] <= i_pwdata[CONTROL_ENABLE];
            end
            CTX_EVENT_ENABLE: begin
              event_enable_r[c] <= EVENT_W'(merge(32'(event_enable_r[c]), i_pwdata, i_pstrb));
            end
            CTX_FENCE_ADDR_LO: begin
              fence_addr_lo_r[c] <= 30'(merge({fence_addr_lo_r[c], 2'b00}, i_pwdata, i_pstrb) >> 2);
            end
            CTX_FENCE_ADDR_HI: begin
              fence_addr_hi_r[c] <= 8'(merge({24'd0, fence_addr_hi_r[c]}, i_pwdata, i_pstrb));
            end
            default: ;
          endcase
        end

        // W1C events; a new event in the same cycle wins
        if (write_ctx && ctx_select[c] && offset == CTX_EVENT) begin
          event_r[c] <= (event_r[c] & ~(i_pwdata[EVENT_W-1:0] & {EVENT_W{i_pstrb[0]}}))
              | i_event_set[c];
        end else begin
          event_r[c] <= event_r[c] | i_event_set[c];
        end

        if (o_ctx_reset[c]) begin
          ring_tail_r[c] <= '0;
          enable_r[c] <= 1'b0;
          event_r[c] <= '0;
        end
      end
    end
  end

  // Interrupt, one cycle behind its status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_status & irq_enable_r);
    end
  end

  assign o_irq = irq_r && i_rst_n;

  // Outputs
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ring_base[c] = {ring_base_hi_r[c], ring_base_lo_r[c], 8'h00};
      o_ring_size[c] = ring_size_r[c];
      o_ring_tail[c] = ring_tail_r[c] & ring_mask(ring_size_r[c]);
      o_doorbell_tail[c] = doorbell_tail[c] & ring_mask(ring_size_r[c]);
      o_fence_addr[c] = {fence_addr_hi_r[c], fence_addr_lo_r[c], 2'b00};
    end
  end

  assign o_doorbell = doorbell;
  assign o_ctx_enable = enable_r;
  assign o_global_enable = global_enable_r;
  assign o_be_read_cap = be_read_cap_r;
  assign o_be_write_cap = be_write_cap_r;
  assign o_drr_quantum = drr_quantum_r;
  assign o_stream_watchdog = stream_watchdog_r;
  assign o_flow_quantum = flow_quantum_r;

  logic unused_inputs;
  assign unused_inputs = ^i_pprot;

`ifndef SYNTHESIS
  // APB completer rules
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq);

  a_error_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr |-> i_psel && i_penable && o_pready);

  a_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> !i_psel || (i_paddr == $past(
      i_paddr
  ) && i_pwrite == $past(
      i_pwrite
  )));

  // A refused write changes nothing that software can see
  a_reset_only_when_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_reset != '0 |-> (o_ctx_reset & ~ctx_select) == '0
      && i_ctx_state[ctx] inside {CTX_IDLE, CTX_STOPPED});

  a_ring_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_ctx && offset inside {CTX_RING_BASE_LO, CTX_RING_BASE_HI, CTX_RING_SIZE}
      |-> !enable_r[ctx]);

  a_ring_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ring_size[ctx] >= 4'(RING_LOG2_MIN) && o_ring_size[ctx] <= 4'(RING_LOG2_MAX));
`endif

endmodule
