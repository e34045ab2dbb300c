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

  // A best-effort turn ends at the next boundary once it has held the unit for
  // WEIGHT << TURN_SHIFT cycles while another best-effort candidate waited.
  localparam int TURN_SHIFT = 12;
  localparam int TURN_COUNT_W = TURN_SHIFT + 8;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic [QUANTUM_W-1:0] quantum_t;
  typedef logic [7:0] weight_t;

  // Deficit sums are formed in two halves, the upper one for both carries
  localparam int DEFICIT_LOW_W = DEFICIT_W / 2;
  localparam int DEFICIT_HIGH_W = DEFICIT_W - DEFICIT_LOW_W;

  typedef struct packed {
    logic [DEFICIT_LOW_W:0]    low;
    logic [DEFICIT_HIGH_W-1:0] high;
    logic [DEFICIT_HIGH_W-1:0] high_carry;
  } deficit_halves_t;

endpackage
