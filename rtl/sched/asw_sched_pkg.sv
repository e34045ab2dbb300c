// Scheduler internal types and timing
package asw_sched_pkg;

  import asw_pkg::*;

  // Deficits stay inside +/-2^33, because a context is charged at most one
  // 32-bit byte difference after its deficit was positive and gains one quantum
  // at a time.
  localparam int DEFICIT_W = 34;
  localparam int QUANTUM_W = 32;
  localparam int OUTSTANDING_W = 5;
  localparam int MISS_COUNT_W = 8;

  // Cycles a unit stays free after a release before it chooses. The deadline
  // comparators must first see the state left by the release.
  localparam int SETTLE_CYCLES = 9;
  localparam int FREE_COUNT_W = 4;

  // Bounds checked by the assertions
  localparam int DEADLINE_START_BOUND = 24;
  localparam int BOOST_BOUND = 4;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic [QUANTUM_W-1:0] quantum_t;

  // 32-bit add with carry in and out, its upper half formed for both carries. A full-width
  // ripple chain does not fit the cycle at the slow corner.
  localparam int WORD_W = 32;
  localparam int WORD_HALF_W = WORD_W / 2;

  function automatic logic [WORD_W:0] add_split(logic [WORD_W-1:0] a, logic [WORD_W-1:0] b,
                                                logic carry_in);
    logic [WORD_HALF_W:0] low;
    logic [WORD_HALF_W:0] high_carry0;
    logic [WORD_HALF_W:0] high_carry1;
    low = {1'b0, a[WORD_HALF_W-1:0]} + {1'b0, b[WORD_HALF_W-1:0]} + (WORD_HALF_W + 1)'(carry_in);
    high_carry0 = {1'b0, a[WORD_W-1:WORD_HALF_W]} + {1'b0, b[WORD_W-1:WORD_HALF_W]};
    high_carry1 = {1'b0, a[WORD_W-1:WORD_HALF_W]} + {1'b0, b[WORD_W-1:WORD_HALF_W]} + 1'b1;
    return {low[WORD_HALF_W] ? high_carry1 : high_carry0, low[WORD_HALF_W-1:0]};
  endfunction

endpackage
