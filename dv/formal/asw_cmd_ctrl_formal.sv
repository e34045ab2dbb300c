// Formal harness of the context controller, every input free
module asw_cmd_ctrl_formal
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_cmd_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic   [NUM_CTX-1:0] i_ctx_enable,
    input logic                 i_global_enable,
    input logic   [NUM_CTX-1:0] i_abort,
    input logic   [NUM_CTX-1:0] i_ctx_reset,
    input logic                 i_fault_valid,
    input fault_t               i_fault,
    input logic                 i_decode_fault_valid,
    input fault_t               i_decode_fault,
    input logic   [NUM_CTX-1:0] i_ctx_idle,
    input logic   [NUM_CTX-1:0] i_unit_busy,
    input logic   [NUM_CTX-1:0] i_work,
    input logic   [NUM_CTX-1:0] i_outstanding,
    input logic                 i_miss_valid,
    input ctx_t                 i_miss_ctx
);

  ctx_state_e   [NUM_CTX-1:0]              state;
  logic         [NUM_CTX-1:0]              stop;
  logic         [NUM_CTX-1:0]              active;
  fault_cause_e [NUM_CTX-1:0]              fault_cause;
  addr_t        [NUM_CTX-1:0]              fault_addr;
  logic         [NUM_CTX-1:0][       31:0] miss_count;
  logic         [NUM_CTX-1:0][EVENT_W-1:0] event_set;

  asw_cmd_ctrl u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ctx_enable        (i_ctx_enable),
      .i_global_enable     (i_global_enable),
      .i_abort             (i_abort),
      .i_ctx_reset         (i_ctx_reset),
      .i_fault_valid       (i_fault_valid),
      .i_fault             (i_fault),
      .i_decode_fault_valid(i_decode_fault_valid),
      .i_decode_fault      (i_decode_fault),
      .i_ctx_idle          (i_ctx_idle),
      .i_unit_busy         (i_unit_busy),
      .i_work              (i_work),
      .i_outstanding       (i_outstanding),
      .i_miss_valid        (i_miss_valid),
      .i_miss_ctx          (i_miss_ctx),
      .o_state             (state),
      .o_stop              (stop),
      .o_active            (active),
      .o_fault_cause       (fault_cause),
      .o_fault_addr        (fault_addr),
      .o_miss_count        (miss_count),
      .o_event_set         (event_set)
  );

  asw_cmd_miss_check u_miss_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx_reset (i_ctx_reset),
      .i_miss_valid(i_miss_valid),
      .i_miss_ctx  (i_miss_ctx),
      .i_miss_count(miss_count)
  );

endmodule
