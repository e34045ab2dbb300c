// Request and completion types between the units and the AXI engine
package asw_axi_pkg;

  import asw_pkg::*;

  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 6;
  localparam int AXI_LEN_W = 8;
  localparam int BEAT_BYTES = 32;
  localparam int BURST_BYTES = 256;
  localparam int MAX_BEATS = BURST_BYTES / BEAT_BYTES;
  localparam int LEN_W = 3;
  localparam int STREAM_W = 3;
  localparam int TAG_W = 8;
  localparam int MAX_READS = 32;
  localparam int MAX_WRITES = 16;

  // Read streams, one per requesting unit
  localparam int NUM_RD_STREAMS = 8;
  localparam int RS_CMD = 0;
  localparam int RS_TEXEL = 1;
  localparam int RS_VECTOR = 2;
  localparam int RS_SCATTER = 3;
  localparam int RS_PYRAMID = 4;
  localparam int RS_FLOW_I = 5;
  localparam int RS_FLOW_J = 6;
  localparam int RS_FLOW_FIELD = 7;
  localparam int RS_DEPTH = RS_PYRAMID;

  // Read ports: one per stream, and the depth unit's port on the pyramid's stream
  localparam int NUM_RD_PORTS = 9;
  localparam int RP_DEPTH = 8;

  // Write streams, one per requesting unit, and the same numbers for the write ports
  localparam int NUM_WR_STREAMS = 6;
  localparam int WS_CMD = 0;
  localparam int WS_OUTPUT = 1;
  localparam int WS_SCATTER = 2;
  localparam int WS_PYRAMID = 3;
  localparam int WS_FLOW = 4;
  localparam int WS_DEPTH = 5;

  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strobe_t;
  typedef logic [TAG_W-1:0] tag_t;

  typedef enum logic [1:0] {
    CPL_OK      = 2'd0,
    CPL_ERROR   = 2'd1,
    CPL_DISCARD = 2'd2
  } cpl_status_e;

  // len is beats minus one; addr is 32-byte aligned and the burst stays inside 256 bytes
  typedef struct packed {
    ctx_t             ctx;
    addr_t            addr;
    logic [LEN_W-1:0] len;
    tag_t             tag;
  } mem_req_t;

  typedef struct packed {
    ctx_t        ctx;
    tag_t        tag;
    beat_t       data;
    logic        last;
    cpl_status_e status;
  } rd_cpl_t;

  typedef struct packed {
    beat_t   data;
    strobe_t strobe;
    logic    last;
  } wr_beat_t;

  typedef struct packed {
    ctx_t        ctx;
    tag_t        tag;
    cpl_status_e status;
  } wr_cpl_t;

  // Fault report from the engine to the command processor
  typedef struct packed {
    ctx_t         ctx;
    fault_cause_e cause;
    addr_t        addr;
  } fault_t;

  function automatic axi_id_t make_id(ctx_t ctx, logic [STREAM_W-1:0] stream);
    return {ctx, stream};
  endfunction

endpackage
