// Reference list of one AXI ID, checked against the tracker's lookups
module asw_axi_tracker_check
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
#(
    parameter  int SLOTS   = 32,
    localparam int SLOT_W  = $clog2(SLOTS),
    localparam int COUNT_W = $clog2(SLOTS + 1)
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input axi_id_t   i_watch_id,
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

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Open transactions of the watched ID, oldest at read_r
  txn_info_t             queue_r          [SLOTS];
  slot_t                 read_r;
  slot_t                 write_r;
  count_t                count_r;
  logic      [LEN_W-1:0] beat_r;

  logic                  watched_lookup_r;
  logic                  expect_found_r;

  logic                  watched_update;
  logic                  push;
  logic                  pop;
  txn_info_t             head;

  assign watched_update = watched_lookup_r;
  assign push = i_alloc_valid && i_alloc_id == i_watch_id;
  assign pop = i_advance && i_lookup_valid && i_lookup_last && watched_update;
  assign head = queue_r[read_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= '0;
      write_r <= '0;
      count_r <= '0;
      beat_r  <= '0;
    end else begin
      if (push) begin
        write_r <= (write_r == slot_t'(SLOTS - 1)) ? '0 : write_r + 1'b1;
      end
      if (pop) begin
        read_r <= (read_r == slot_t'(SLOTS - 1)) ? '0 : read_r + 1'b1;
      end
      count_r <= count_r + count_t'(push) - count_t'(pop);
      if (i_advance && i_lookup_valid && watched_update) begin
        beat_r <= i_lookup_last ? '0 : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) queue_r[write_r] <= i_alloc_info;
  end

  // A lookup must find the watched ID whenever it had an open transaction after this cycle's pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watched_lookup_r <= 1'b0;
      expect_found_r   <= 1'b0;
    end else begin
      watched_lookup_r <= i_lookup_id == i_watch_id;
      expect_found_r   <= i_lookup_id == i_watch_id && count_r - count_t'(pop) != '0;
    end
  end

  logic found_ok;
  logic order_ok;
  logic last_ok;
  logic pop_ok;

  assign found_ok = !watched_update || (i_lookup_valid == expect_found_r);
  assign order_ok = !(watched_update && i_lookup_valid) ||
      (i_lookup_tag == head.tag && i_lookup_line == head.line &&
       i_lookup_best_effort == head.best_effort);
  assign last_ok = !(watched_update && i_lookup_valid) || (i_lookup_last == (beat_r == head.len));
  assign pop_ok = !pop || count_r != '0;

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_found : assert (found_ok);
      a_order : assert (order_ok);
      a_last : assert (last_ok);
      a_pop_open : assert (pop_ok);
    end
  end
`else
  a_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_update |-> i_lookup_valid == expect_found_r);

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_update && i_lookup_valid |->
      i_lookup_tag == head.tag && i_lookup_line == head.line &&
      i_lookup_best_effort == head.best_effort);

  a_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watched_update && i_lookup_valid |-> i_lookup_last == (beat_r == head.len));

  a_pop_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);
`endif

endmodule
