// Scheduler, command processor and unit segment handshakes
package asw_seg_pkg;

  import asw_pkg::*;

  typedef logic [SEG_INDEX_W-1:0] seg_index_t;

  typedef enum logic [1:0] {
    SEG_DONE      = 2'd0,
    SEG_SUSPENDED = 2'd1,
    SEG_STOPPED   = 2'd2,
    SEG_ERROR     = 2'd3
  } seg_status_e;

  // Job offered by the command processor for one context and unit
  typedef struct packed {
    logic        valid;
    time_t       deadline;
    logic [31:0] strip_interval;
    seg_index_t  num_segments;
    logic        to_stream;
    logic [1:0]  channel;
  } job_info_t;

  // Segment start from the scheduler to a unit
  typedef struct packed {
    ctx_t       ctx;
    seg_index_t index;
    logic       resume;
    seg_index_t resume_point;
  } seg_start_t;

  // Unit released: it can take another start
  typedef struct packed {
    ctx_t        ctx;
    seg_status_e status;
    seg_index_t  resume_point;
  } seg_release_t;

  // Segment complete: all of its writes have been acknowledged
  typedef struct packed {
    ctx_t        ctx;
    seg_index_t  index;
    seg_status_e status;
  } seg_complete_t;

  // Job finished on a unit, from the scheduler to the command processor
  typedef struct packed {
    ctx_t  ctx;
    unit_e unit;
    logic  error;
  } job_done_t;

endpackage
