// Burst address of the strip writer. A closed segment's row times its
// context's pitch is split into two 12x16 partial products, so the address
// takes three stages: job fields, partial products, then row offset and base
// plus column. The stages never stall.
module asw_out_strip_address
  import asw_pkg::*;
  import asw_axi_pkg::*;
#(
    parameter int NUM_BUFFERS = 8,
    parameter int NUM_STRIPS  = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Only the output surface of each job is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_job_t [            NUM_CTX-1:0] i_warp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                i_close,
    input  logic      [$clog2(NUM_BUFFERS)-1:0] i_close_buffer,
    input  ctx_t                                i_close_ctx,
    input  logic      [              LEN_W-1:0] i_close_len,
    input  logic      [ $clog2(NUM_STRIPS)-1:0] i_close_record,
    input  coord_t                              i_close_x,
    input  coord_t                              i_close_y,
    output logic                                o_append,
    output logic      [$clog2(NUM_BUFFERS)-1:0] o_append_buffer,
    output ctx_t                                o_append_ctx,
    output addr_t                               o_append_addr,
    output logic      [              LEN_W-1:0] o_append_len,
    output logic      [ $clog2(NUM_STRIPS)-1:0] o_append_record,
    // Read only by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [            NUM_CTX-1:0] i_ctx_pending
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int RECORD_W = $clog2(NUM_STRIPS);
  localparam int PITCH_HALF_W = 16;
  localparam int PRODUCT_W = COORD_W + PITCH_HALF_W;

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [RECORD_W-1:0] record_t;

  // Job fields of the closed segment
  logic                addr1_valid_r;
  buffer_t             addr1_buffer_r;
  ctx_t                addr1_ctx_r;
  logic    [LEN_W-1:0] addr1_len_r;
  record_t             addr1_record_r;
  coord_t              addr1_x_r;
  coord_t              addr1_y_r;
  addr_t               addr1_base_r;
  logic    [     31:0] addr1_pitch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr1_valid_r <= 1'b0;
    end else begin
      addr1_valid_r <= i_close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_close) begin
      addr1_buffer_r <= i_close_buffer;
      addr1_ctx_r    <= i_close_ctx;
      addr1_len_r    <= i_close_len;
      addr1_record_r <= i_close_record;
      addr1_x_r      <= i_close_x;
      addr1_y_r      <= i_close_y;
      addr1_base_r   <= i_warp_job[i_close_ctx].out_base;
      addr1_pitch_r  <= i_warp_job[i_close_ctx].out_pitch;
    end
  end

  // Row times pitch as two 12x16 partial products
  logic                    addr2_valid_r;
  buffer_t                 addr2_buffer_r;
  ctx_t                    addr2_ctx_r;
  logic    [    LEN_W-1:0] addr2_len_r;
  record_t                 addr2_record_r;
  coord_t                  addr2_x_r;
  addr_t                   addr2_base_r;
  logic    [PRODUCT_W-1:0] addr2_low_r;
  logic    [PRODUCT_W-1:0] addr2_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr2_valid_r <= 1'b0;
    end else begin
      addr2_valid_r <= addr1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (addr1_valid_r) begin
      addr2_buffer_r <= addr1_buffer_r;
      addr2_ctx_r    <= addr1_ctx_r;
      addr2_len_r    <= addr1_len_r;
      addr2_record_r <= addr1_record_r;
      addr2_x_r      <= addr1_x_r;
      addr2_base_r   <= addr1_base_r;
      addr2_low_r    <= PRODUCT_W'(addr1_y_r) * PRODUCT_W'(addr1_pitch_r[PITCH_HALF_W-1:0]);
      addr2_high_r   <= PRODUCT_W'(addr1_y_r) * PRODUCT_W'(addr1_pitch_r[31:PITCH_HALF_W]);
    end
  end

  // Row offset, and base plus column
  logic                  addr3_valid_r;
  buffer_t               addr3_buffer_r;
  ctx_t                  addr3_ctx_r;
  logic    [  LEN_W-1:0] addr3_len_r;
  record_t               addr3_record_r;
  addr_t                 addr3_column_r;
  addr_t                 addr3_row_r;
  logic    [PRODUCT_W:0] row_high;

  assign row_high = (PRODUCT_W + 1)'(addr2_high_r)
      + (PRODUCT_W + 1)'(addr2_low_r[PRODUCT_W-1:PITCH_HALF_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr3_valid_r <= 1'b0;
    end else begin
      addr3_valid_r <= addr2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (addr2_valid_r) begin
      addr3_buffer_r <= addr2_buffer_r;
      addr3_ctx_r    <= addr2_ctx_r;
      addr3_len_r    <= addr2_len_r;
      addr3_record_r <= addr2_record_r;
      addr3_column_r <= addr2_base_r + ADDR_W'({addr2_x_r, 2'b00});
      addr3_row_r    <= ADDR_W'({row_high, addr2_low_r[PITCH_HALF_W-1:0]});
    end
  end

  assign o_append        = addr3_valid_r;
  assign o_append_buffer = addr3_buffer_r;
  assign o_append_ctx    = addr3_ctx_r;
  assign o_append_addr   = addr3_column_r + addr3_row_r;
  assign o_append_len    = addr3_len_r;
  assign o_append_record = addr3_record_r;

`ifndef SYNTHESIS
  // Pending contexts against the stages
  logic [NUM_CTX-1:0] stage_ctx;

  always_comb begin
    stage_ctx = '0;
    if (addr1_valid_r) stage_ctx[addr1_ctx_r] = 1'b1;
    if (addr2_valid_r) stage_ctx[addr2_ctx_r] = 1'b1;
    if (addr3_valid_r) stage_ctx[addr3_ctx_r] = 1'b1;
  end

  a_pending_covers_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stage_ctx & ~i_ctx_pending) == '0);
`endif

endmodule
