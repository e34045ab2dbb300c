// Transaction tracker of one AXI direction.
//
// Every issued transaction takes a slot from a shared pool, and the slots of one ID form a
// linked list in issue order, with head, tail and count kept per ID. A response looks up the
// head of its ID in one cycle and updates the list in the next, so no search is needed. Read
// slots also count the beats delivered.
module asw_axi_tracker
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_axi_engine_pkg::*;
#(
    parameter  int SLOTS   = 32,
    localparam int SLOT_W  = $clog2(SLOTS),
    localparam int COUNT_W = $clog2(SLOTS + 1)
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Allocation at issue
    input  logic      i_alloc_valid,
    input  axi_id_t   i_alloc_id,
    input  txn_info_t i_alloc_info,
    // Lookup of the oldest transaction of an ID, answered in the next cycle
    input  axi_id_t   i_lookup_id,
    output logic      o_lookup_valid,
    output tag_t      o_lookup_tag,
    output logic      o_lookup_best_effort,
    output line_t     o_lookup_line,
    output logic      o_lookup_last,
    input  logic      i_advance
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Slot pool
  logic      [SLOTS-1:0] busy_r;
  txn_info_t             info_r     [  SLOTS];
  logic      [LEN_W-1:0] beat_r     [  SLOTS];
  slot_t                 next_r     [  SLOTS];

  // Per-ID lists
  slot_t                 head_r     [NUM_IDS];
  slot_t                 tail_r     [NUM_IDS];
  count_t                count_r    [NUM_IDS];

  // Free slot
  slot_t                 alloc_slot;

  always_comb begin
    alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) alloc_slot = slot_t'(s);
    end
  end

  // Update stage: the head found in the cycle before
  axi_id_t update_id_r;
  slot_t   update_slot_r;
  logic    update_valid_r;
  logic    pop;

  assign o_lookup_valid = update_valid_r;
  assign o_lookup_tag = info_r[update_slot_r].tag;
  assign o_lookup_best_effort = info_r[update_slot_r].best_effort;
  assign o_lookup_line = info_r[update_slot_r].line;
  assign o_lookup_last = beat_r[update_slot_r] == info_r[update_slot_r].len;
  assign pop = i_advance && update_valid_r && o_lookup_last;

  // Lookup stage, bypassing a pop of the same ID in the update stage
  logic   lookup_after_pop;
  slot_t  lookup_slot;
  count_t lookup_count;

  assign lookup_after_pop = pop && i_lookup_id == update_id_r;
  assign lookup_slot = lookup_after_pop ? next_r[update_slot_r] : head_r[i_lookup_id];
  assign lookup_count = count_r[i_lookup_id] - count_t'(lookup_after_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_id_r    <= '0;
      update_slot_r  <= '0;
      update_valid_r <= 1'b0;
    end else begin
      update_id_r    <= i_lookup_id;
      update_slot_r  <= lookup_slot;
      update_valid_r <= lookup_count != '0;
    end
  end

  // Allocation joins an empty list when its ID is empty or loses its only entry now
  logic same_id;
  logic alloc_to_empty;

  assign same_id = update_id_r == i_alloc_id;
  assign alloc_to_empty = count_r[i_alloc_id] == '0 ||
      (pop && same_id && count_r[i_alloc_id] == count_t'(1));

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      for (int s = 0; s < SLOTS; s++) beat_r[s] <= '0;
    end else begin
      if (i_advance && update_valid_r) begin
        beat_r[update_slot_r] <= o_lookup_last ? '0 : beat_r[update_slot_r] + 1'b1;
      end
      if (pop) busy_r[update_slot_r] <= 1'b0;
      if (i_alloc_valid) begin
        busy_r[alloc_slot] <= 1'b1;
        beat_r[alloc_slot] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      info_r[alloc_slot] <= i_alloc_info;
      if (!alloc_to_empty) next_r[tail_r[i_alloc_id]] <= alloc_slot;
    end
  end

  // List state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        head_r[i]  <= '0;
        tail_r[i]  <= '0;
        count_r[i] <= '0;
      end
    end else begin
      if (pop) head_r[update_id_r] <= next_r[update_slot_r];
      if (i_alloc_valid) begin
        tail_r[i_alloc_id] <= alloc_slot;
        if (alloc_to_empty) head_r[i_alloc_id] <= alloc_slot;
      end
      if (pop && i_alloc_valid && same_id) begin
        count_r[i_alloc_id] <= count_r[i_alloc_id];
      end else begin
        if (pop) count_r[update_id_r] <= count_r[update_id_r] - 1'b1;
        if (i_alloc_valid) count_r[i_alloc_id] <= count_r[i_alloc_id] + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !(&busy_r));

  a_head_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lookup_valid |-> busy_r[update_slot_r]);

  a_advance_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_lookup_valid);
`endif

endmodule
