// Types shared by the AXI engine's submodules
package asw_axi_engine_pkg;

  import asw_pkg::*;
  import asw_axi_pkg::*;

  localparam int PORT_W = 4;
  localparam int MAX_PORTS = 2 ** PORT_W;
  localparam int NUM_IDS = 2 ** AXI_ID_W;
  localparam int RD_SLOTS = MAX_READS;
  localparam int WR_SLOTS = MAX_WRITES;
  localparam int LINE_W = ADDR_W - 5;
  localparam int BLOCK_LSB = 8;
  localparam int BYTES_W = 9;
  localparam int CREDIT_W = 32;
  localparam int DEFICIT_W = 34;
  localparam int TOKEN_W = 34;
  localparam int OPEN_W = 7;
  localparam int UNIT_OPEN_W = 8;
  localparam int UNIT_WAIT_W = 5;
  localparam int RD_COUNT_W = 6;
  localparam int WR_COUNT_W = 5;

  // Fixed AXI burst attributes
  localparam logic [2:0] AXSIZE_32_BYTES = 3'd5;
  localparam logic [1:0] AXBURST_INCR = 2'b01;
  localparam logic [3:0] AXCACHE_MODIFIABLE = 4'b0011;
  localparam int WQ_DEPTH = 8;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [BYTES_W-1:0] bytes_t;

  typedef enum logic [1:0] {
    GRANT_DRAIN       = 2'd0,
    GRANT_DEADLINE    = 2'd1,
    GRANT_BEST_EFFORT = 2'd2
  } grant_kind_e;

  typedef struct packed {
    port_t       port;
    mem_req_t    req;
    grant_kind_e kind;
    logic        boosted;
  } grant_t;

  // Tracker entry of one issued transaction
  typedef struct packed {
    tag_t             tag;
    logic [LEN_W-1:0] len;
    logic             best_effort;
    line_t            line;
  } txn_info_t;

  // Request that leaves the issue step, issued or dropped
  typedef struct packed {
    port_t            port;
    ctx_t             ctx;
    line_t            line;
    logic [LEN_W-1:0] len;
    tag_t             tag;
    logic             best_effort;
    cpl_status_e      status;
  } issue_t;

  // Write queue entry: one burst of beats to take from a port
  typedef struct packed {
    port_t            port;
    logic             send;
    ctx_t             ctx;
    tag_t             tag;
    logic [LEN_W-1:0] len;
    cpl_status_e      status;
  } wq_entry_t;

  typedef struct packed {
    beat_t   data;
    strobe_t strobe;
    logic    last;
  } w_beat_t;

  // Completion of a request that was never issued
  typedef struct packed {
    port_t       port;
    ctx_t        ctx;
    tag_t        tag;
    cpl_status_e status;
  } drop_cpl_t;

  typedef struct packed {
    axi_id_t          id;
    addr_t            addr;
    logic [LEN_W-1:0] len;
  } address_t;

  // Stream that a read port issues on. The depth unit shares the pyramid's stream, and the
  // tag queue of that stream sends each response back to the port that asked for it.
  function automatic logic [STREAM_W-1:0] read_port_stream(port_t port);
    return (port == port_t'(RP_DEPTH)) ? STREAM_W'(RS_DEPTH) : port[STREAM_W-1:0];
  endfunction

  // Scheduler unit of each port. The command processor's ports belong to no unit, so they
  // are never boosted.
  function automatic logic [NUM_UNITS-1:0] read_port_unit(int port);
    case (port)
      RS_TEXEL, RS_VECTOR: return NUM_UNITS'(1) << UNIT_WARP;
      RS_SCATTER: return NUM_UNITS'(1) << UNIT_SCAT;
      RS_PYRAMID: return NUM_UNITS'(1) << UNIT_PYR;
      RS_FLOW_I, RS_FLOW_J, RS_FLOW_FIELD: return NUM_UNITS'(1) << UNIT_FLOW;
      RP_DEPTH: return NUM_UNITS'(1) << UNIT_DEP;
      default: return '0;
    endcase
  endfunction

  function automatic logic [NUM_UNITS-1:0] write_port_unit(int port);
    case (port)
      WS_OUTPUT: return NUM_UNITS'(1) << UNIT_WARP;
      WS_SCATTER: return NUM_UNITS'(1) << UNIT_SCAT;
      WS_PYRAMID: return NUM_UNITS'(1) << UNIT_PYR;
      WS_FLOW: return NUM_UNITS'(1) << UNIT_FLOW;
      WS_DEPTH: return NUM_UNITS'(1) << UNIT_DEP;
      default: return '0;
    endcase
  endfunction

  // Ports of the warp path, served ahead of the other deadline-class ports
  function automatic logic [NUM_RD_PORTS-1:0] read_warp_ports();
    logic [NUM_RD_PORTS-1:0] result;
    for (int p = 0; p < NUM_RD_PORTS; p++) result[p] = read_port_unit(p) [UNIT_WARP];
    return result;
  endfunction

  function automatic logic [NUM_WR_STREAMS-1:0] write_warp_ports();
    logic [NUM_WR_STREAMS-1:0] result;
    for (int p = 0; p < NUM_WR_STREAMS; p++) result[p] = write_port_unit(p) [UNIT_WARP];
    return result;
  endfunction

  // A given-up unit discards its context's requests on every read port, but on the write
  // side only on the scatter's, the pyramid's, the depth unit's and the strip writer's. The
  // flow unit presents a context's writes only while the engine would let them out, and those
  // writes are not redone. The strip writer does the same, but a bucket or quota committed just
  // after it presented a burst leaves that burst at the head of the port, so its given-up
  // strip's bursts are dropped here and the strip is redone from the first of them.
  function automatic logic [NUM_UNITS-1:0] give_up_write_unit(int port);
    case (port)
      WS_OUTPUT, WS_SCATTER, WS_PYRAMID, WS_DEPTH: return write_port_unit(port);
      default: return '0;
    endcase
  endfunction

  // Contexts given up on any of the port's units
  function automatic logic [NUM_CTX-1:0] port_give_up(logic [NUM_UNITS-1:0] port_units,
                                                      logic [NUM_UNITS-1:0][NUM_CTX-1:0] give_up);
    logic [NUM_CTX-1:0] result;
    result = '0;
    for (int u = 0; u < NUM_UNITS; u++) result |= port_units[u] ? give_up[u] : '0;
    return result;
  endfunction

  // Boost of a request, from the boost bits of its port's unit
  function automatic logic port_boosted(logic [NUM_UNITS-1:0] port_units,
                                        logic [NUM_UNITS-1:0][NUM_CTX-1:0] boost, ctx_t ctx);
    logic result;
    result = 1'b0;
    for (int u = 0; u < NUM_UNITS; u++) result |= port_units[u] && boost[u][ctx];
    return result;
  endfunction

  function automatic bytes_t burst_bytes(logic [LEN_W-1:0] len);
    logic [LEN_W:0] beats;
    beats = {1'b0, len} + 1'b1;
    return {beats, 5'b00000};
  endfunction

  // First requester at or after start, wrapping around
  function automatic logic [3:0] rotate_pick(logic [7:0] request, logic [2:0] start);
    logic [15:0] doubled;
    logic [ 3:0] result;
    doubled = {request, request} >> start;
    result  = '0;
    for (int i = 7; i >= 0; i--) begin
      if (doubled[i]) result = {1'b1, 3'(32'(start) + i)};
    end
    return result;
  endfunction

  // First port at or after start, wrapping around. The ports at or after start are searched
  // beside all of them, so no barrel shift sits in the grant path.
  function automatic logic [PORT_W:0] port_pick(logic [MAX_PORTS-1:0] request, port_t start);
    logic [MAX_PORTS-1:0] upper;
    logic [PORT_W:0] upper_pick;
    logic [PORT_W:0] any_pick;
    upper = request & ({MAX_PORTS{1'b1}} << start);
    upper_pick = '0;
    any_pick = '0;
    for (int p = MAX_PORTS - 1; p >= 0; p--) begin
      if (upper[p]) upper_pick = {1'b1, port_t'(p)};
      if (request[p]) any_pick = {1'b1, port_t'(p)};
    end
    return upper_pick[PORT_W] ? upper_pick : any_pick;
  endfunction

  // Token and deficit arithmetic is split into halves, with the upper half computed for both
  // carries, because a full-width carry chain does not fit the cycle at low synthesis effort
  localparam int HALF = TOKEN_W / 2;

  function automatic logic [TOKEN_W-1:0] split_add(logic [TOKEN_W-1:0] a, logic [TOKEN_W-1:0] b);
    logic [HALF:0] low;
    logic [TOKEN_W-HALF-1:0] high_carry0;
    logic [TOKEN_W-HALF-1:0] high_carry1;
    low = {1'b0, a[HALF-1:0]} + {1'b0, b[HALF-1:0]};
    high_carry0 = a[TOKEN_W-1:HALF] + b[TOKEN_W-1:HALF];
    high_carry1 = a[TOKEN_W-1:HALF] + b[TOKEN_W-1:HALF] + 1'b1;
    return {low[HALF] ? high_carry1 : high_carry0, low[HALF-1:0]};
  endfunction

  // Signed compare of two token counts, in halves
  function automatic logic split_greater(logic [TOKEN_W-1:0] a, logic [TOKEN_W-1:0] b);
    logic signed [TOKEN_W-HALF-1:0] a_high;
    logic signed [TOKEN_W-HALF-1:0] b_high;
    a_high = a[TOKEN_W-1:HALF];
    b_high = b[TOKEN_W-1:HALF];
    return a_high > b_high || (a_high == b_high && a[HALF-1:0] > b[HALF-1:0]);
  endfunction

  // Whole burst inside one window with the needed permission
  function automatic logic window_hit(window_t [NUM_WINDOWS-1:0] windows, addr_t addr,
                                      logic [LEN_W-1:0] len, logic write);
    logic legal;
    logic hit;
    legal = (addr[4:0] == '0) && ({1'b0, addr[7:5]} + {1'b0, len} <= 4'd7);
    hit   = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if ((write ? windows[w].write_enable : windows[w].read_enable) &&
          windows[w].base[ADDR_W-1:BLOCK_LSB] <= addr[ADDR_W-1:BLOCK_LSB] &&
          addr[ADDR_W-1:BLOCK_LSB] <= windows[w].limit[ADDR_W-1:BLOCK_LSB]) begin
        hit = 1'b1;
      end
    end
    return legal && hit;
  endfunction

endpackage
