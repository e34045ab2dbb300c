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

endpackage
