// Reference queue of one context's unit tags, checked against the tag queue's lookups
module asw_axi_tag_queue_check #(
    parameter  int CONTEXTS = 8,
    parameter  int DEPTH    = 32,
    localparam int CTX_W    = $clog2(CONTEXTS),
    localparam int PTR_W    = $clog2(DEPTH),
    localparam int COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic [   CTX_W-1:0]              i_watch_ctx,
    input logic                             i_push_valid,
    input logic [   CTX_W-1:0]              i_push_ctx,
    input logic                             i_push_tag,
    input logic [   CTX_W-1:0]              i_lookup_ctx,
    input logic                             i_lookup_tag,
    input logic                             i_pop_valid,
    input logic [   CTX_W-1:0]              i_pop_ctx,
    input logic [CONTEXTS-1:0][COUNT_W-1:0] i_count
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Open reads of the watched context, oldest at read_r
  logic   [DEPTH-1:0] queue_r;
  ptr_t               read_r;
  ptr_t               write_r;
  count_t             count_r;

  logic               push;
  logic               pop;
  logic               head_after_pop;
  count_t             count_after_pop;

  assign push = i_push_valid && i_push_ctx == i_watch_ctx;
  assign pop = i_pop_valid && i_pop_ctx == i_watch_ctx;
  assign head_after_pop = pop ? queue_r[read_r+1'b1] : queue_r[read_r];
  assign count_after_pop = count_r - count_t'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= '0;
      write_r <= '0;
      count_r <= '0;
    end else begin
      if (push) write_r <= write_r + 1'b1;
      if (pop) read_r <= read_r + 1'b1;
      count_r <= count_r + count_t'(push) - count_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) queue_r[write_r] <= i_push_tag;
  end

  // A lookup of the watched context must answer with the tag of its oldest read still open
  // after this cycle's pop
  logic expect_valid_r;
  logic expect_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= 1'b0;
      expect_tag_r   <= 1'b0;
    end else begin
      expect_valid_r <= i_lookup_ctx == i_watch_ctx && count_after_pop != '0;
      expect_tag_r   <= head_after_pop;
    end
  end

  logic route_ok;
  logic count_ok;
  logic pop_ok;
  logic push_ok;

  assign route_ok = !expect_valid_r || i_lookup_tag == expect_tag_r;
  assign count_ok = i_count[i_watch_ctx] == count_r;
  assign pop_ok   = !pop || count_r != '0;
  assign push_ok  = !push || count_after_pop != count_t'(DEPTH);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_tag_route : assert (route_ok);
      a_tag_count : assert (count_ok);
      a_tag_pop_open : assert (pop_ok);
      a_tag_push_room : assert (push_ok);
    end
  end
`else
  a_tag_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expect_valid_r |-> i_lookup_tag == expect_tag_r);

  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count[i_watch_ctx] == count_r);

  a_tag_pop_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_tag_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> count_after_pop != count_t'(DEPTH));
`endif

endmodule
