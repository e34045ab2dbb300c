// Formal harness of the tag queue at four contexts and eight entries
module asw_axi_tag_queue_formal #(
    parameter  int CONTEXTS = 4,
    parameter  int DEPTH    = 8,
    localparam int CTX_W    = $clog2(CONTEXTS),
    localparam int COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [CTX_W-1:0] i_push_ctx,
    input logic             i_push_tag,
    input logic [CTX_W-1:0] i_lookup_ctx,
    input logic             i_pop_valid,
    input logic [CTX_W-1:0] i_pop_ctx
);

  // The contexts are alike and meet only in the shared lookup, so context 1 is watched
  localparam logic [CTX_W-1:0] WATCH_CTX = CTX_W'(1);

  logic                             lookup_tag;
  logic [CONTEXTS-1:0][COUNT_W-1:0] count;

  asw_axi_tag_queue #(
      .CONTEXTS(CONTEXTS),
      .DEPTH   (DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .i_push_ctx  (i_push_ctx),
      .i_push_tag  (i_push_tag),
      .i_lookup_ctx(i_lookup_ctx),
      .o_lookup_tag(lookup_tag),
      .i_pop_valid (i_pop_valid),
      .i_pop_ctx   (i_pop_ctx),
      .o_count     (count)
  );

  asw_axi_tag_queue_check #(
      .CONTEXTS(CONTEXTS),
      .DEPTH   (DEPTH)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_watch_ctx (WATCH_CTX),
      .i_push_valid(i_push_valid),
      .i_push_ctx  (i_push_ctx),
      .i_push_tag  (i_push_tag),
      .i_lookup_ctx(i_lookup_ctx),
      .i_lookup_tag(lookup_tag),
      .i_pop_valid (i_pop_valid),
      .i_pop_ctx   (i_pop_ctx),
      .i_count     (count)
  );

  // A read is issued only while its context has room, as its quota guarantees in the engine,
  // and a last beat only retires an open read, as the tracker guarantees
  logic [CONTEXTS-1:0][COUNT_W-1:0] open_r;
  logic                             init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        open_r[c] <= open_r[c] + COUNT_W'(i_push_valid && i_push_ctx == CTX_W'(c)) -
            COUNT_W'(i_pop_valid && i_pop_ctx == CTX_W'(c));
      end
    end
  end

  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && i_pop_valid) assume (open_r[i_pop_ctx] != '0);
    if (i_rst_n && i_push_valid) begin
      assume (open_r[i_push_ctx] - COUNT_W'(i_pop_valid && i_pop_ctx == i_push_ctx) !=
              COUNT_W'(DEPTH));
    end
  end

endmodule
