// Unit tags of the reads that the pyramid and the depth unit share one stream for.
//
// Each context keeps a queue of one-bit tags (1 for the depth unit) in the order its reads on
// that stream were issued. AXI returns the reads of one ID in order, so the head of the queue
// names the port of every beat until that read's last beat pops it. The tag of a beat is looked
// up a cycle ahead, in the tracker's lookup cycle, and the pop of the beat ahead of it is
// bypassed, so routing reads a register.
module asw_axi_tag_queue #(
    parameter  int CONTEXTS = 8,
    parameter  int DEPTH    = 32,
    localparam int CTX_W    = $clog2(CONTEXTS),
    localparam int PTR_W    = $clog2(DEPTH),
    localparam int COUNT_W  = $clog2(DEPTH + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Issue of a read on the shared stream
    input  logic                             i_push_valid,
    input  logic [   CTX_W-1:0]              i_push_ctx,
    input  logic                             i_push_tag,
    // Beat in the lookup cycle, answered in the next cycle
    input  logic [   CTX_W-1:0]              i_lookup_ctx,
    output logic                             o_lookup_tag,
    // Last beat of a read, in the cycle it is routed
    input  logic                             i_pop_valid,
    input  logic [   CTX_W-1:0]              i_pop_ctx,
    output logic [CONTEXTS-1:0][COUNT_W-1:0] o_count
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic   [CONTEXTS-1:0][DEPTH-1:0] tags_r;
  ptr_t   [CONTEXTS-1:0]            read_r;
  ptr_t   [CONTEXTS-1:0]            write_r;
  count_t [CONTEXTS-1:0]            count_r;

  // Queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= '0;
      write_r <= '0;
      count_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (i_push_valid && i_push_ctx == CTX_W'(c)) write_r[c] <= write_r[c] + 1'b1;
        if (i_pop_valid && i_pop_ctx == CTX_W'(c)) read_r[c] <= read_r[c] + 1'b1;
        count_r[c] <= count_r[c] + count_t'(i_push_valid && i_push_ctx == CTX_W'(c)) -
            count_t'(i_pop_valid && i_pop_ctx == CTX_W'(c));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) tags_r[i_push_ctx][write_r[i_push_ctx]] <= i_push_tag;
  end

  // Head and the entry behind it, for every context from registers alone
  logic [CONTEXTS-1:0] head_tag;
  logic [CONTEXTS-1:0] next_tag;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      head_tag[c] = tags_r[c][read_r[c]];
      next_tag[c] = tags_r[c][read_r[c]+1'b1];
    end
  end

  // Lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lookup_tag <= 1'b0;
    end else begin
      o_lookup_tag <= (i_pop_valid && i_pop_ctx == i_lookup_ctx) ? next_tag[i_lookup_ctx] :
          head_tag[i_lookup_ctx];
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  // Checks
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid && !(i_pop_valid && i_pop_ctx == i_push_ctx) |->
      count_r[i_push_ctx] != count_t'(DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid |-> count_r[i_pop_ctx] != '0);
`endif

endmodule
