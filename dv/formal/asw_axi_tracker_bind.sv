// Reference lists of every AXI ID on each tracker
module asw_axi_tracker_checks
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
#(
    parameter int SLOTS = 32
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_alloc_valid,
    input axi_id_t   i_alloc_id,
    input txn_info_t i_alloc_info,
    input axi_id_t   i_lookup_id,
    input logic      i_lookup_valid,
    input tag_t      i_lookup_tag,
    input logic      i_lookup_best_effort,
    input line_t     i_lookup_line,
    input logic      i_lookup_last,
    input logic      i_advance
);

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    asw_axi_tracker_check #(
        .SLOTS(SLOTS)
    ) u_check (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_watch_id          (axi_id_t'(id)),
        .i_alloc_valid       (i_alloc_valid),
        .i_alloc_id          (i_alloc_id),
        .i_alloc_info        (i_alloc_info),
        .i_lookup_id         (i_lookup_id),
        .i_lookup_valid      (i_lookup_valid),
        .i_lookup_tag        (i_lookup_tag),
        .i_lookup_best_effort(i_lookup_best_effort),
        .i_lookup_line       (i_lookup_line),
        .i_lookup_last       (i_lookup_last),
        .i_advance           (i_advance)
    );
  end

endmodule

bind asw_axi_tracker asw_axi_tracker_checks #(
    .SLOTS(SLOTS)
) u_tracker_checks (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_alloc_valid       (i_alloc_valid),
    .i_alloc_id          (i_alloc_id),
    .i_alloc_info        (i_alloc_info),
    .i_lookup_id         (i_lookup_id),
    .i_lookup_valid      (o_lookup_valid),
    .i_lookup_tag        (o_lookup_tag),
    .i_lookup_best_effort(o_lookup_best_effort),
    .i_lookup_line       (o_lookup_line),
    .i_lookup_last       (o_lookup_last),
    .i_advance           (i_advance)
);
