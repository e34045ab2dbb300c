// Scheduler internal types and timing
package asw_sched_pkg;

  import asw_pkg::*;

  // A deficit stays within 16 quanta of zero, and a quantum is below 2^32, so
  // the bounds are below 2^36. The clamp tests add a bound to a sum that can
  // be a quantum or a charge past them, which needs 39 bits.
  localparam int DEFICIT_W = 40;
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

  // Shared deficit
  localparam int BOUND_SHIFT = 4;
  localparam int QUANTUM_FLOOR = 256;
  localparam int ROUND_SPACING = 4;

  // Bounds at the reset values of DRR_QUANTUM (4 KiB) and WEIGHT (1)
  localparam logic [DEFICIT_W-1:0] RESET_BOUND = DEFICIT_W'(4096) << BOUND_SHIFT;

  // Give-up of a stalled best-effort segment
  localparam int GIVE_UP_CYCLES = 1024;
  localparam int STALL_COUNT_W = 11;

  // Deficit sums are formed in two halves, the upper one for both carries
  localparam int DEFICIT_LOW_W = DEFICIT_W / 2;
  localparam int DEFICIT_HIGH_W = DEFICIT_W - DEFICIT_LOW_W;

endpackage
