// Formal harness of the AXI transaction tracker at a reduced slot count
module asw_axi_tracker_formal
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
#(
    parameter  int SLOTS   = 2,
    localparam int COUNT_W = $clog2(SLOTS + 1)
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_alloc_valid,
    input axi_id_t   i_alloc_id,
    input txn_info_t i_alloc_info,
    input axi_id_t   i_lookup_id,
    input logic      i_advance
);

  // Traffic is held to two fixed IDs, the watched one and one other, to keep the proof small.
  // The per-ID lists are alike and meet only in the shared slots.
  localparam axi_id_t WATCH_ID = axi_id_t'(5);
  localparam axi_id_t OTHER_ID = axi_id_t'(42);

  logic  lookup_valid;
  tag_t  lookup_tag;
  logic  lookup_best_effort;
  line_t lookup_line;
  logic  lookup_last;

  asw_axi_tracker #(
      .SLOTS(SLOTS)
  ) u_tracker (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (i_alloc_valid),
      .i_alloc_id          (i_alloc_id),
      .i_alloc_info        (i_alloc_info),
      .i_lookup_id         (i_lookup_id),
      .o_lookup_valid      (lookup_valid),
      .o_lookup_tag        (lookup_tag),
      .o_lookup_best_effort(lookup_best_effort),
      .o_lookup_line       (lookup_line),
      .o_lookup_last       (lookup_last),
      .i_advance           (i_advance)
  );

  asw_axi_tracker_check #(
      .SLOTS(SLOTS)
  ) u_check (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_watch_id          (WATCH_ID),
      .i_alloc_valid       (i_alloc_valid),
      .i_alloc_id          (i_alloc_id),
      .i_alloc_info        (i_alloc_info),
      .i_lookup_id         (i_lookup_id),
      .i_lookup_valid      (lookup_valid),
      .i_lookup_tag        (lookup_tag),
      .i_lookup_best_effort(lookup_best_effort),
      .i_lookup_line       (lookup_line),
      .i_lookup_last       (lookup_last),
      .i_advance           (i_advance)
  );

  // Issue takes a slot only when one is free, and a response only follows a found lookup
  logic [COUNT_W-1:0] open_r;
  logic               init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + COUNT_W'(i_alloc_valid) -
          COUNT_W'(i_advance && lookup_valid && lookup_last);
    end
  end

  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && i_alloc_valid) assume (open_r != COUNT_W'(SLOTS));
    if (i_rst_n && i_advance) assume (lookup_valid);
    assume (i_alloc_id == WATCH_ID || i_alloc_id == OTHER_ID);
    assume (i_lookup_id == WATCH_ID || i_lookup_id == OTHER_ID);
  end

endmodule
