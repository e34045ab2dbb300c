// AXI engine unit testbench

module tb_asw_axi_engine #(
    parameter string TEST = "quick"
);
  import asw_pkg::*;
  import asw_axi_pkg::*;

  // The checkers update their model state in order inside the clock process
  /* verilator lint_off BLKSEQ */
  // Helpers take whole records and wide integers and read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int NUM_RD = NUM_RD_PORTS;
  localparam int NUM_WR = NUM_WR_STREAMS;
  localparam int TAGS = 256;
  localparam longint unsigned RD_REGION = 64'h1_0000_0000;
  localparam longint unsigned WR_REGION = 64'h2_0000_0000;
  localparam longint unsigned CTX_STRIDE = 64'h0100_0000;
  localparam longint unsigned REGION_BLOCKS = 256;
  localparam longint BUCKET_SLACK = 4096;
  localparam int DEFAULT_SEED = 7;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b0;
  longint unsigned cycle;

  always #5 clk = ~clk;

  // Engine ports
  logic     [    NUM_RD-1:0]                   rd_req_valid;
  logic     [    NUM_RD-1:0]                   rd_req_ready;
  mem_req_t [    NUM_RD-1:0]                   rd_req;
  logic     [    NUM_RD-1:0]                   rd_cpl_valid;
  rd_cpl_t  [    NUM_RD-1:0]                   rd_cpl;
  logic     [    NUM_WR-1:0]                   wr_req_valid;
  logic     [    NUM_WR-1:0]                   wr_req_ready;
  mem_req_t [    NUM_WR-1:0]                   wr_req;
  logic     [    NUM_WR-1:0]                   wr_beat_valid;
  logic     [    NUM_WR-1:0]                   wr_beat_ready;
  wr_beat_t [    NUM_WR-1:0]                   wr_beat;
  logic     [    NUM_WR-1:0]                   wr_cpl_valid;
  wr_cpl_t  [    NUM_WR-1:0]                   wr_cpl;
  ctx_cfg_t [   NUM_CTX-1:0]                   cfg;
  logic     [           5:0]                   be_read_cap;
  logic     [           4:0]                   be_write_cap;
  logic     [          23:0]                   drr_quantum;
  logic     [   NUM_CTX-1:0]                   boost;
  logic     [ NUM_UNITS-1:0]                   boost_units;
  logic     [ NUM_UNITS-1:0][     NUM_CTX-1:0] unit_boost;
  logic     [   NUM_CTX-1:0]                   stop;
  logic     [ NUM_UNITS-1:0][     NUM_CTX-1:0] give_up;
  logic     [ NUM_UNITS-1:0][     NUM_CTX-1:0] unit_waiting;
  logic     [ NUM_UNITS-1:0][     NUM_CTX-1:0] unit_issued;
  logic     [   NUM_CTX-1:0]                   ctx_blocked;
  logic     [   NUM_CTX-1:0][BYTE_COUNT_W-1:0] flow_bytes;
  logic     [   NUM_CTX-1:0]                   rd_eligible;
  logic     [   NUM_CTX-1:0]                   wr_eligible;
  logic     [   NUM_CTX-1:0]                   output_eligible;
  logic     [   NUM_CTX-1:0]                   ctx_idle;
  logic     [ NUM_UNITS-1:0][     NUM_CTX-1:0] unit_pending;
  logic                                        fault_valid;
  fault_t                                      fault;
  logic                                        protocol_error;
  logic     [   NUM_CTX-1:0][BYTE_COUNT_W-1:0] ctx_bytes;

  // AXI between the engine and the memory model
  logic                                        awvalid;
  logic                                        awready;
  logic     [  AXI_ID_W-1:0]                   awid;
  logic     [    ADDR_W-1:0]                   awaddr;
  logic     [ AXI_LEN_W-1:0]                   awlen;
  logic     [           2:0]                   awsize;
  logic     [           1:0]                   awburst;
  logic     [           3:0]                   awcache;
  logic     [           2:0]                   awprot;
  logic                                        wvalid;
  logic                                        wready;
  logic     [AXI_DATA_W-1:0]                   wdata;
  logic     [AXI_STRB_W-1:0]                   wstrb;
  logic                                        wlast;
  logic                                        bvalid;
  logic                                        bready;
  logic     [  AXI_ID_W-1:0]                   bid;
  logic     [           1:0]                   bresp;
  logic                                        arvalid;
  logic                                        arready;
  logic     [  AXI_ID_W-1:0]                   arid;
  logic     [    ADDR_W-1:0]                   araddr;
  logic     [ AXI_LEN_W-1:0]                   arlen;
  logic     [           2:0]                   arsize;
  logic     [           1:0]                   arburst;
  logic     [           3:0]                   arcache;
  logic     [           2:0]                   arprot;
  logic                                        rvalid;
  logic                                        rready;
  logic     [  AXI_ID_W-1:0]                   rid;
  logic     [AXI_DATA_W-1:0]                   rdata;
  logic     [           1:0]                   rresp;
  logic                                        rlast;

  // Memory model outputs, which the protocol test can override
  logic                                        mem_bvalid;
  logic     [  AXI_ID_W-1:0]                   mem_bid;
  logic     [           1:0]                   mem_bresp;
  logic                                        mem_rvalid;
  logic     [  AXI_ID_W-1:0]                   mem_rid;
  logic     [AXI_DATA_W-1:0]                   mem_rdata;
  logic     [           1:0]                   mem_rresp;
  logic                                        mem_rlast;
  logic                                        inject_r;
  logic     [  AXI_ID_W-1:0]                   inject_rid;
  logic     [AXI_DATA_W-1:0]                   inject_rdata;
  logic                                        inject_rlast;
  logic                                        inject_b;
  logic     [  AXI_ID_W-1:0]                   inject_bid;

  assign rvalid = inject_r ? 1'b1 : mem_rvalid;
  assign rid = inject_r ? inject_rid : mem_rid;
  assign rdata = inject_r ? inject_rdata : mem_rdata;
  assign rresp = inject_r ? 2'b00 : mem_rresp;
  assign rlast = inject_r ? inject_rlast : mem_rlast;
  assign bvalid = inject_b ? 1'b1 : mem_bvalid;
  assign bid = inject_b ? inject_bid : mem_bid;
  assign bresp = inject_b ? 2'b00 : mem_bresp;

  asw_axi_engine u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rd_req_valid   (rd_req_valid),
      .o_rd_req_ready   (rd_req_ready),
      .i_rd_req         (rd_req),
      .o_rd_cpl_valid   (rd_cpl_valid),
      .o_rd_cpl         (rd_cpl),
      .i_wr_req_valid   (wr_req_valid),
      .o_wr_req_ready   (wr_req_ready),
      .i_wr_req         (wr_req),
      .i_wr_beat_valid  (wr_beat_valid),
      .o_wr_beat_ready  (wr_beat_ready),
      .i_wr_beat        (wr_beat),
      .o_wr_cpl_valid   (wr_cpl_valid),
      .o_wr_cpl         (wr_cpl),
      .i_ctx_cfg        (cfg),
      .i_be_read_cap    (be_read_cap),
      .i_be_write_cap   (be_write_cap),
      .i_drr_quantum    (drr_quantum),
      .i_boost          (unit_boost),
      .i_stop           (stop),
      .i_give_up        (give_up),
      .o_rd_eligible    (rd_eligible),
      .o_wr_eligible    (wr_eligible),
      .o_output_eligible(output_eligible),
      .o_ctx_idle       (ctx_idle),
      .o_unit_pending   (unit_pending),
      .o_unit_waiting   (unit_waiting),
      .o_unit_issued    (unit_issued),
      .o_ctx_blocked    (ctx_blocked),
      .o_fault_valid    (fault_valid),
      .o_fault          (fault),
      .o_protocol_error (protocol_error),
      .o_ctx_bytes      (ctx_bytes),
      .o_flow_bytes     (flow_bytes),
      .o_awvalid        (awvalid),
      .i_awready        (awready),
      .o_awid           (awid),
      .o_awaddr         (awaddr),
      .o_awlen          (awlen),
      .o_awsize         (awsize),
      .o_awburst        (awburst),
      .o_awcache        (awcache),
      .o_awprot         (awprot),
      .o_wvalid         (wvalid),
      .i_wready         (wready),
      .o_wdata          (wdata),
      .o_wstrb          (wstrb),
      .o_wlast          (wlast),
      .i_bvalid         (bvalid),
      .o_bready         (bready),
      .i_bid            (bid),
      .i_bresp          (bresp),
      .o_arvalid        (arvalid),
      .i_arready        (arready),
      .o_arid           (arid),
      .o_araddr         (araddr),
      .o_arlen          (arlen),
      .o_arsize         (arsize),
      .o_arburst        (arburst),
      .o_arcache        (arcache),
      .o_arprot         (arprot),
      .i_rvalid         (rvalid),
      .o_rready         (rready),
      .i_rid            (rid),
      .i_rdata          (rdata),
      .i_rresp          (rresp),
      .i_rlast          (rlast)
  );

  asw_axi_mem #(
      .NAME             ("axi_mem"),
      .NUM_WRITE_STREAMS(NUM_WR_STREAMS)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (mem_bvalid),
      .i_bready (bready),
      .o_bid    (mem_bid),
      .o_bresp  (mem_bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .o_rvalid (mem_rvalid),
      .i_rready (rready),
      .o_rid    (mem_rid),
      .o_rdata  (mem_rdata),
      .o_rresp  (mem_rresp),
      .o_rlast  (mem_rlast)
  );

  // ---------------------------------------------------------------------------------------------
  // Model state

  typedef struct packed {
    logic [63:0] uid;
    logic [2:0]  ctx;
    logic [39:0] addr;
    logic [2:0]  len;
  } plan_t;

  typedef struct packed {
    logic        live;
    logic [63:0] uid;
    logic [2:0]  ctx;
    logic [39:0] addr;
    logic [2:0]  len;
    logic        window_ok;
    logic        error_region;
    logic [63:0] order;
    logic [63:0] accept_cycle;
    logic        issued;
    logic [3:0]  beats;
    logic [3:0]  beats_sent;
    logic [63:0] finished;
  } rec_t;

  typedef struct packed {
    logic [2:0] port;
    logic [7:0] tag;
  } ref_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strobe;
    logic         last;
  } w_seen_t;

  // Loop bounds are variables so that the C++ model of this testbench stays small
  int rd_ports = NUM_RD;
  int wr_ports = NUM_WR;
  int contexts = NUM_CTX;
  int tag_count = TAGS;

  int unsigned rng;
  int errors = 0;
  longint unsigned uid_next = 1;
  longint unsigned order_next = 1;

  plan_t rd_plan[NUM_RD][$];
  plan_t wr_plan[NUM_WR][$];
  rec_t rd_rec[NUM_RD][TAGS];
  rec_t wr_rec[NUM_WR][TAGS];
  logic [7:0] rd_tag_next[NUM_RD];
  logic [7:0] wr_tag_next[NUM_WR];
  bit rd_presenting[NUM_RD];
  bit wr_presenting[NUM_WR];
  plan_t rd_present[NUM_RD];
  plan_t wr_present[NUM_WR];
  logic [7:0] wr_beat_tags[NUM_WR][$];
  int wr_beat_index[NUM_WR];
  int beat_gap_percent = 0;
  ref_t aw_order[$];
  w_seen_t w_seen[$];
  int w_beat_count = 0;
  bit id_best_effort_rd[64][$];
  bit id_best_effort_wr[64][$];
  bit primed[longint unsigned];
  int result_status[longint unsigned];
  int result_beats[longint unsigned];
  longint unsigned last_ok_order[NUM_WR > NUM_RD ? NUM_WR : NUM_RD][2][NUM_CTX];

  // Per unit and context: requests accepted and neither issued nor completed, requests
  // presented in the cycle before, give-ups seen in this phase and the cycle the give-up rose
  int unit_unissued[NUM_UNITS][NUM_CTX];
  bit unit_presented_prev[NUM_UNITS][NUM_CTX];
  bit unit_presented_prev_valid;
  bit unit_address_prev[NUM_UNITS][NUM_CTX];
  bit give_up_seen[NUM_UNITS][NUM_CTX];
  longint give_up_rise[NUM_UNITS][NUM_CTX];
  int give_up_discards = 0;
  int bounce_discards = 0;
  int waiting_high_cycles[NUM_UNITS][NUM_CTX];
  int issued_pulses[NUM_UNITS][NUM_CTX];
  longint unsigned flow_bytes_seen[NUM_CTX];
  longint unsigned flow_bytes_seen_prev[NUM_CTX];
  logic [BYTE_COUNT_W-1:0] flow_bytes_last[NUM_CTX];
  logic [BYTE_COUNT_W-1:0] ctx_bytes_last[NUM_CTX];

  // Per context
  int outstanding[NUM_CTX];
  longint stop_since[NUM_CTX];
  longint fault_at[NUM_CTX];
  int faults_in_epoch[NUM_CTX];
  int error_cpls_in_epoch[NUM_CTX];
  int discards_in_epoch[NUM_CTX];
  bit cmd_stop[NUM_CTX];
  bit abort_request[NUM_CTX];
  int stop_delay[NUM_CTX];
  bit quiesce[NUM_CTX];
  int idle_run[NUM_CTX];
  int epochs_done[NUM_CTX];
  longint unsigned bytes_seen[NUM_CTX];
  longint unsigned read_bytes_seen[NUM_CTX];
  longint unsigned write_bytes_seen[NUM_CTX];
  longint unsigned bytes_seen_prev[NUM_CTX];
  int reads_out[NUM_CTX];
  int writes_out[NUM_CTX];
  int reads_out_max[NUM_CTX];
  int writes_out_max[NUM_CTX];
  int reads_total = 0;
  int writes_total = 0;
  int reads_total_max = 0;
  int writes_total_max = 0;
  int be_reads = 0;
  int be_writes = 0;
  int be_reads_max = 0;
  int be_writes_max = 0;
  int protocol_errors = 0;
  int faults_total = 0;
  int ok_beats = 0;
  int ok_writes = 0;
  int port_ok_beats[NUM_RD];

  // Test controls
  bit auto_cmd = 1'b1;
  bit be_cap_check = 1'b0;
  bit bucket_check = 1'b0;
  bit traffic_on = 1'b0;
  bit full_bursts = 1'b0;
  bit [NUM_CTX-1:0] rd_port_mask[NUM_RD];
  bit [NUM_CTX-1:0] wr_port_mask[NUM_WR];
  int rd_rate[NUM_RD];
  int wr_rate[NUM_WR];
  int miss_per_mille[NUM_CTX];
  int abort_per_100k[NUM_CTX];
  int plan_depth = 4;
  longint bucket_floor[NUM_CTX];
  longint bucket_start[NUM_CTX];
  bit windows_dirty;
  // A boosted context is boosted on the units in boost_units. The command
  // processor's streams belong to no unit.
  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) unit_boost[u] = boost & {NUM_CTX{boost_units[u]}};
  end

  function automatic int stream_unit(bit write, int port);
    if (write) begin
      case (port)
        WS_OUTPUT: return int'(UNIT_WARP);
        WS_SCATTER: return int'(UNIT_SCAT);
        WS_PYRAMID: return int'(UNIT_PYR);
        WS_FLOW: return int'(UNIT_FLOW);
        WS_DEPTH: return int'(UNIT_DEP);
        default: return -1;
      endcase
    end
    case (port)
      RS_TEXEL, RS_VECTOR: return int'(UNIT_WARP);
      RS_SCATTER: return int'(UNIT_SCAT);
      RS_PYRAMID: return int'(UNIT_PYR);
      RS_FLOW_I, RS_FLOW_J, RS_FLOW_FIELD: return int'(UNIT_FLOW);
      RP_DEPTH: return int'(UNIT_DEP);
      default: return -1;
    endcase
  endfunction

  // AXI stream of a port
  function automatic int port_stream(bit write, int port);
    return (!write && port == RP_DEPTH) ? RS_DEPTH : port;
  endfunction

  // Ports that issue on a stream
  function automatic void stream_ports(bit write, int stream, output int first, output int second);
    first  = stream;
    second = (!write && stream == RS_DEPTH) ? RP_DEPTH : -1;
  endfunction

  // Unit whose give-up discards the port's requests, or -1
  function automatic int give_up_unit(bit write, int port);
    if (write && port != WS_SCATTER && port != WS_PYRAMID && port != WS_DEPTH) return -1;
    return stream_unit(write, port);
  endfunction

  // Ports of the warp path, which go ahead of the other deadline-class ports
  function automatic bit warp_port(bit write, int port);
    return stream_unit(write, port) == int'(UNIT_WARP);
  endfunction

  function automatic bit port_boosted(bit write, int port, int ctx);
    int unit;
    unit = stream_unit(write, port);
    return unit >= 0 && unit_boost[unit][ctx];
  endfunction

  // Bytes issued per port, all contexts
  longint unsigned rd_port_bytes[NUM_RD];
  longint unsigned wr_port_bytes[NUM_WR];

  // Contexts that may be boosted in this phase, so the memory checks them at the global limits
  bit [NUM_CTX-1:0] boost_quota;

  typedef struct packed {
    logic [39:0] lo;
    logic [39:0] hi;
    logic        on_read;
    logic        on_write;
  } region_t;
  region_t error_regions[$];

  // ---------------------------------------------------------------------------------------------
  // Helpers

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic int unsigned mix32(int unsigned value);
    int unsigned x;
    x = value;
    x = (x ^ (x >> 16)) * 32'h7feb_352d;
    x = (x ^ (x >> 15)) * 32'h846c_a68b;
    return x ^ (x >> 16);
  endfunction

  function automatic logic [31:0] pattern_word(longint unsigned addr);
    return mix32(32'(addr >> 2) ^ 32'(addr >> 34) ^ 32'h5a5a_c396);
  endfunction

  function automatic logic [255:0] pattern_beat(longint unsigned addr);
    logic [255:0] value;
    for (int w = 0; w < 8; w++) value[w*32+:32] = pattern_word((addr & ~64'h1f) + 64'(w * 4));
    return value;
  endfunction

  function automatic logic [255:0] write_data(logic [31:0] uid, int beat);
    logic [255:0] value;
    for (int w = 0; w < 8; w++) value[w*32+:32] = mix32(uid * 64 + 32'(beat * 8 + w));
    return value;
  endfunction

  function automatic logic [31:0] write_strobe(logic [31:0] uid, int beat);
    int unsigned h;
    h = mix32(uid ^ 32'(beat * 977) ^ 32'h1357_9bdf);
    return (h[1:0] == 2'b00) ? mix32(h) : 32'hffff_ffff;
  endfunction

  function automatic longint unsigned burst_last(longint unsigned addr, int len);
    return addr + (longint'(len) + 1) * 32 - 64'd1;
  endfunction

  // Byte-range window model, written apart from the engine's block compare
  function automatic bit model_window_ok(int ctx, longint unsigned addr, int len, bit write);
    longint unsigned first;
    longint unsigned last;
    longint unsigned low;
    longint unsigned high;
    first = addr;
    last  = burst_last(addr, len);
    if (addr % 32 != 0) return 1'b0;
    if ((first / 256) != (last / 256)) return 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      low  = longint'(cfg[ctx].windows[w].base) & ~64'hff;
      high = longint'(cfg[ctx].windows[w].limit) | 64'hff;
      if ((write ? cfg[ctx].windows[w].write_enable : cfg[ctx].windows[w].read_enable) &&
          first >= low && last <= high) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_error_region(longint unsigned addr, int len, bit write);
    foreach (error_regions[i]) begin
      if ((write ? error_regions[i].on_write : error_regions[i].on_read) &&
          addr <= longint'(error_regions[i].hi) &&
          burst_last(
              addr, len
          ) >= longint'(error_regions[i].lo)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  function automatic longint unsigned read_base(int ctx);
    return RD_REGION + longint'(ctx) * CTX_STRIDE;
  endfunction

  function automatic longint unsigned write_base(int ctx);
    return WR_REGION + longint'(ctx) * CTX_STRIDE;
  endfunction

  // Lines that a read can reach are filled with the pattern before it is presented
  task automatic prime(longint unsigned addr, int len);
    longint unsigned line;
    for (int b = 0; b <= len; b++) begin
      line = (addr >> 5) + longint'(b);
      if (!primed.exists(line)) begin
        for (int w = 0; w < 8; w++) begin
          u_mem.write_word(40'((line << 5) + longint'(w * 4)), pattern_word(
                           (line << 5) + longint'(w * 4)));
        end
        primed[line] = 1'b1;
      end
    end
  endtask

  function automatic plan_t make_plan(int ctx, longint unsigned addr, int len);
    plan_t plan;
    plan.uid  = uid_next;
    plan.ctx  = 3'(ctx);
    plan.addr = 40'(addr);
    plan.len  = 3'(len);
    uid_next++;
    return plan;
  endfunction

  task automatic plan_read(int port, int ctx, longint unsigned addr, int len,
                           output longint unsigned uid);
    plan_t plan;
    plan = make_plan(ctx, addr, len);
    rd_plan[port].push_back(plan);
    uid = plan.uid;
  endtask

  task automatic plan_write(int port, int ctx, longint unsigned addr, int len,
                            output longint unsigned uid);
    plan_t plan;
    plan = make_plan(ctx, addr, len);
    wr_plan[port].push_back(plan);
    uid = plan.uid;
  endtask

  // Random burst inside the context's own region, or a miss now and then. The pyramid's reads
  // take even blocks and the depth unit's odd ones, so an AR of their shared stream names its
  // port.
  task automatic random_burst(int ctx, bit write, int port, output longint unsigned addr,
                              output int len);
    int start;
    int block;
    block = int'(rand_below(32'(REGION_BLOCKS)));
    if (!write && port == RS_PYRAMID) block = block & ~1;
    if (!write && port == RP_DEPTH) block = block | 1;
    if (full_bursts) begin
      start = 0;
      len   = 7;
    end else begin
      start = int'(rand_below(8));
      len   = int'(rand_below(8 - start));
    end
    addr = (write ? write_base(ctx) : read_base(ctx)) + longint'(block * 256 + start * 32);
    if (rand_below(1000) < miss_per_mille[ctx]) begin
      case (rand_below(
          3
      ))
        0: addr = addr + longint'(REGION_BLOCKS * 256);
        1: addr = (write ? read_base(ctx) : write_base(ctx)) + longint'(block * 256 + start * 32);
        default: addr = addr + 64'd16;
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Clock process: monitors first, then the drivers for the next cycle

  logic prev_rst_n;

  task automatic clear_model();
    for (int p = 0; p < rd_ports; p++) begin
      rd_plan[p].delete();
      rd_presenting[p] = 1'b0;
      rd_tag_next[p]   = '0;
      for (int t = 0; t < tag_count; t++) rd_rec[p][t] = '0;
    end
    for (int p = 0; p < wr_ports; p++) begin
      wr_plan[p].delete();
      wr_presenting[p] = 1'b0;
      wr_tag_next[p]   = '0;
      wr_beat_tags[p].delete();
      wr_beat_index[p] = 0;
      for (int t = 0; t < tag_count; t++) wr_rec[p][t] = '0;
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < contexts; c++) begin
        unit_unissued[u][c] = 0;
        unit_presented_prev[u][c] = 1'b0;
        give_up_seen[u][c] = 1'b0;
        give_up_rise[u][c] = -1;
        waiting_high_cycles[u][c] = 0;
        issued_pulses[u][c] = 0;
      end
    end
    unit_presented_prev_valid = 1'b0;
    aw_order.delete();
    w_seen.delete();
    w_beat_count = 0;
    for (int i = 0; i < 64; i++) begin
      id_best_effort_rd[i].delete();
      id_best_effort_wr[i].delete();
    end
    for (int c = 0; c < contexts; c++) begin
      outstanding[c] = 0;
      stop_since[c] = -1;
      fault_at[c] = -1;
      faults_in_epoch[c] = 0;
      error_cpls_in_epoch[c] = 0;
      discards_in_epoch[c] = 0;
      cmd_stop[c] = 1'b0;
      abort_request[c] = 1'b0;
      stop_delay[c] = -1;
      quiesce[c] = 1'b0;
      idle_run[c] = 0;
      reads_out[c] = 0;
      writes_out[c] = 0;
      bytes_seen[c] = 0;
      flow_bytes_seen[c] = 0;
      flow_bytes_seen_prev[c] = 0;
      flow_bytes_last[c] = '0;
      ctx_bytes_last[c] = '0;
      bytes_seen_prev[c] = 0;
      read_bytes_seen[c] = 0;
      write_bytes_seen[c] = 0;
      bucket_floor[c] = 0;
      bucket_start[c] = -1;
      for (int p = 0; p < rd_ports; p++) begin
        last_ok_order[p][0][c] = 0;
        last_ok_order[p][1][c] = 0;
      end
    end
    reads_total = 0;
    writes_total = 0;
    be_reads = 0;
    be_writes = 0;
  endtask

  function automatic bit ok_allowed(int ctx);
    if (stop_since[ctx] >= 0 && longint'(cycle) > stop_since[ctx]) return 1'b0;
    if (fault_at[ctx] >= 0 && longint'(cycle) > fault_at[ctx]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit blocked_at(int ctx, longint unsigned when);
    if (stop_since[ctx] >= 0 && longint'(when) >= stop_since[ctx]) return 1'b1;
    if (fault_at[ctx] >= 0 && longint'(when) >= fault_at[ctx]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic finish_request(bit write, int port, int tag, int status);
    rec_t r;
    r = write ? wr_rec[port][tag] : rd_rec[port][tag];
    result_status[r.uid] = status;
    result_beats[r.uid] = int'(r.beats);
    outstanding[r.ctx]--;
    if (!r.issued && stream_unit(write, port) >= 0)
      unit_unissued[stream_unit(write, port)][r.ctx]--;
    if (write) begin
      wr_rec[port][tag].live = 1'b0;
      wr_rec[port][tag].finished = cycle;
    end else begin
      rd_rec[port][tag].live = 1'b0;
      rd_rec[port][tag].finished = cycle;
    end
  endtask

  task automatic check_status(bit write, int port, rec_t r, cpl_status_e status, bit first);
    string kind;
    kind = write ? "write" : "read";
    case (status)
      CPL_OK: begin
        if (!r.window_ok || r.error_region) begin
          fail($sformatf(
               "%s port %0d ctx %0d addr %h: OK for a request that must fail",
               kind,
               port,
               r.ctx,
               r.addr
               ));
        end
        if (!ok_allowed(int'(r.ctx))) begin
          fail(
              $sformatf(
              "%s port %0d ctx %0d addr %h: OK after the context stopped", kind, port, r.ctx, r.addr
              ));
        end
        if (first) begin
          if (r.order <= last_ok_order[port][write][r.ctx]) begin
            fail($sformatf("%s port %0d ctx %0d: completion out of request order", kind, port, r.ctx
                 ));
          end
          last_ok_order[port][write][r.ctx] = r.order;
        end
      end
      CPL_ERROR: begin
        if (r.window_ok && !r.error_region) begin
          fail($sformatf(
               "%s port %0d ctx %0d addr %h: ERROR without a cause", kind, port, r.ctx, r.addr));
        end
        if (first) error_cpls_in_epoch[r.ctx]++;
      end
      CPL_DISCARD: begin
        // Discards of a context that is not stopped must come from a give-up of the port's unit
        if (!blocked_at(
                int'(r.ctx), cycle
            ) && give_up_unit(
                write, port
            ) >= 0 && give_up_seen[give_up_unit(
                write, port
            )][r.ctx]) begin
          if (r.issued) begin
            fail($sformatf(
                 "%s port %0d ctx %0d: an issued request completed as given up", kind, port, r.ctx
                 ));
          end
          if (first) give_up_discards++;
        end else if (!blocked_at(int'(r.ctx), cycle) && port == (write ? WS_CMD : RS_CMD)) begin
          // The command processor's port bounces a head that its own context's limits hold
          if (r.issued) begin
            fail($sformatf(
                 "%s port %0d ctx %0d: an issued request completed as bounced", kind, port, r.ctx));
          end
          if (first) bounce_discards++;
        end else if (first) begin
          discards_in_epoch[r.ctx]++;
        end
      end
      default: fail($sformatf("%s port %0d: unknown status %0d", kind, port, status));
    endcase
  endtask

  task automatic check_read_completion(int port);
    rec_t r;
    int   tag;
    tag = int'(rd_cpl[port].tag);
    r   = rd_rec[port][tag];
    if (!r.live) begin
      fail($sformatf("read port %0d: completion with tag %0d that is not outstanding", port, tag));
      return;
    end
    if (rd_cpl[port].ctx != r.ctx) fail($sformatf("read port %0d: context mismatch", port));
    check_status(1'b0, port, r, rd_cpl[port].status, r.beats == 0);
    if (rd_cpl[port].status == CPL_OK) begin
      ok_beats++;
      port_ok_beats[port]++;
      if (rd_cpl[port].data != pattern_beat(longint'(r.addr) + longint'(r.beats) * 32)) begin
        fail($sformatf(
             "read port %0d ctx %0d addr %h beat %0d: data mismatch", port, r.ctx, r.addr, r.beats
             ));
      end
    end
    r.beats++;
    rd_rec[port][tag].beats = r.beats;
    if (r.beats > 4'(r.len) + 1) fail($sformatf("read port %0d: too many beats", port));
    if (rd_cpl[port].last) begin
      if (r.issued && r.beats != 4'(r.len) + 1) begin
        fail($sformatf(
             "read port %0d ctx %0d addr %h: %0d beats for len %0d",
             port,
             r.ctx,
             r.addr,
             r.beats,
             r.len
             ));
      end
      if (!r.issued && (r.beats != 1 || rd_cpl[port].status == CPL_OK)) begin
        fail($sformatf(
             "read port %0d ctx %0d addr %h: a read never issued completed wrongly",
             port,
             r.ctx,
             r.addr
             ));
      end
      finish_request(1'b0, port, tag, int'(rd_cpl[port].status));
    end else if (!r.issued) begin
      fail($sformatf(
           "read port %0d ctx %0d addr %h: beats for a read never issued", port, r.ctx, r.addr));
    end
  endtask

  task automatic check_write_completion(int port);
    rec_t r;
    int   tag;
    tag = int'(wr_cpl[port].tag);
    r   = wr_rec[port][tag];
    if (!r.live) begin
      fail($sformatf("write port %0d: completion with tag %0d that is not outstanding", port, tag));
      return;
    end
    if (wr_cpl[port].ctx != r.ctx) fail($sformatf("write port %0d: context mismatch", port));
    check_status(1'b1, port, r, wr_cpl[port].status, 1'b1);
    if (r.beats_sent != 4'(r.len) + 1) begin
      fail($sformatf(
           "write port %0d ctx %0d addr %h: completed before its beats were taken",
           port,
           r.ctx,
           r.addr
           ));
    end
    if (!r.issued && wr_cpl[port].status == CPL_OK) begin
      fail($sformatf("write port %0d ctx %0d: OK for a write never issued", port, r.ctx));
    end
    if (wr_cpl[port].status == CPL_OK) ok_writes++;
    finish_request(1'b1, port, tag, int'(wr_cpl[port].status));
  endtask

  // Oldest unissued request that an address handshake can belong to, on every port of the ID's
  // stream. Tests keep the depth port's addresses apart from the pyramid's, so the port is
  // never ambiguous.
  function automatic void find_request(bit write, logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                                       logic [AXI_LEN_W-1:0] len, output int port,
                                       output int found);
    int ports[2];
    longint unsigned best;
    rec_t r;
    stream_ports(write, int'(id[2:0]), ports[0], ports[1]);
    port  = ports[0];
    found = -1;
    best  = '1;
    for (int i = 0; i < 2; i++) begin
      if (ports[i] < 0 || ports[i] >= (write ? NUM_WR : NUM_RD)) continue;
      for (int t = 0; t < tag_count; t++) begin
        r = write ? wr_rec[ports[i]][t] : rd_rec[ports[i]][t];
        if (r.live && !r.issued && r.ctx == id[5:3] && r.addr == addr && 8'(r.len) == len &&
            r.order < best) begin
          best  = r.order;
          found = t;
          port  = ports[i];
        end
      end
    end
  endfunction

  // Address handshake: find the oldest matching request of that ID
  task automatic match_address(bit write, logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                               logic [AXI_LEN_W-1:0] len);
    int   ctx;
    int   port;
    int   found;
    rec_t r;
    ctx = int'(id[5:3]);
    if (len > 7 || (write && int'(id[2:0]) >= NUM_WR)) begin
      fail($sformatf("%s id %h: bad length or stream", write ? "AW" : "AR", id));
      return;
    end
    find_request(write, id, addr, len, port, found);
    if (found < 0) begin
      fail($sformatf(
           "%s id %h addr %h len %0d: no such request waits", write ? "AW" : "AR", id, addr, len));
      return;
    end
    r = write ? wr_rec[port][found] : rd_rec[port][found];
    if (!r.window_ok)
      fail($sformatf("%s addr %h: issued outside the windows", write ? "AW" : "AR", addr));
    if (blocked_at(ctx, r.accept_cycle)) begin
      fail($sformatf(
           "%s ctx %0d addr %h: accepted after the stop and still issued",
           write ? "AW" : "AR",
           ctx,
           addr
           ));
    end
    if (give_up_unit(
            write, port
        ) >= 0 && give_up_rise[give_up_unit(
            write, port
        )][ctx] >= 0 && longint'(r.accept_cycle) >= give_up_rise[give_up_unit(
            write, port
        )][ctx] + 2) begin
      fail($sformatf(
           "%s ctx %0d addr %h: accepted while its unit was given up and still issued",
           write ? "AW" : "AR",
           ctx,
           addr
           ));
    end
    if (stream_unit(write, port) >= 0) unit_unissued[stream_unit(write, port)][ctx]--;
    if (stream_unit(write, port) == int'(UNIT_FLOW))
      flow_bytes_seen[ctx] += (longint'(len) + 1) * 32;
    if (write) begin
      wr_rec[port][found].issued = 1'b1;
      aw_order.push_back({3'(port), 8'(found)});
      id_best_effort_wr[id].push_back(!cfg[ctx].deadline_class && !port_boosted(1'b1, port, ctx));
      writes_out[ctx]++;
      writes_total++;
      if (!cfg[ctx].deadline_class && !port_boosted(1'b1, port, ctx)) be_writes++;
      wr_port_bytes[port] += (longint'(len) + 1) * 32;
    end else begin
      rd_rec[port][found].issued = 1'b1;
      id_best_effort_rd[id].push_back(!cfg[ctx].deadline_class && !port_boosted(1'b0, port, ctx));
      reads_out[ctx]++;
      reads_total++;
      if (!cfg[ctx].deadline_class && !port_boosted(1'b0, port, ctx)) be_reads++;
      rd_port_bytes[port] += (longint'(len) + 1) * 32;
    end
    bytes_seen[ctx] += (longint'(len) + 1) * 32;
    if (write) write_bytes_seen[ctx] += (longint'(len) + 1) * 32;
    else read_bytes_seen[ctx] += (longint'(len) + 1) * 32;
  endtask

  // W beats follow the AW order; they may come before their AW
  task automatic match_write_beats();
    rec_t r;
    ref_t head;
    while (aw_order.size() > 0 && w_seen.size() > 0) begin
      head = aw_order[0];
      r = wr_rec[head.port][head.tag];
      if (w_seen[0].data != write_data(
              r.uid[31:0], w_beat_count
          ) || w_seen[0].strobe != write_strobe(
              r.uid[31:0], w_beat_count
          )) begin
        fail($sformatf(
             "W ctx %0d addr %h beat %0d: data or strobe mismatch", r.ctx, r.addr, w_beat_count));
      end
      if (w_seen[0].last != (w_beat_count == int'(r.len))) begin
        fail($sformatf("W ctx %0d addr %h beat %0d: WLAST wrong", r.ctx, r.addr, w_beat_count));
      end
      void'(w_seen.pop_front());
      if (w_beat_count == int'(r.len)) begin
        w_beat_count = 0;
        void'(aw_order.pop_front());
      end else begin
        w_beat_count++;
      end
    end
  endtask

  // A response error can complete its request in the cycle its fault is reported
  function automatic bit recent(rec_t r);
    return r.uid != 0 && (r.live || cycle - r.finished <= 16);
  endfunction

  task automatic check_fault();
    int   ctx;
    bit   matched;
    rec_t r;
    ctx = int'(fault.ctx);
    faults_total++;
    faults_in_epoch[ctx]++;
    if (faults_in_epoch[ctx] > 1) fail($sformatf("ctx %0d: second fault before its stop", ctx));
    if (stop_since[ctx] >= 0 && longint'(cycle) > stop_since[ctx] + 8) begin
      fail($sformatf("ctx %0d: fault while stopped", ctx));
    end
    if (fault_at[ctx] < 0) fault_at[ctx] = longint'(cycle);
    matched = 1'b0;
    for (int p = 0; p < rd_ports; p++) begin
      for (int t = 0; t < tag_count; t++) begin
        r = rd_rec[p][t];
        if (recent(
                r
            ) && int'(r.ctx) == ctx && r.addr == fault.addr &&
                ((fault.cause == FAULT_WINDOW_RD && !r.window_ok) ||
                 (fault.cause == FAULT_RESP_RD && r.window_ok && r.error_region))) begin
          matched = 1'b1;
        end
      end
    end
    for (int p = 0; p < wr_ports; p++) begin
      for (int t = 0; t < tag_count; t++) begin
        r = wr_rec[p][t];
        if (recent(
                r
            ) && int'(r.ctx) == ctx && r.addr == fault.addr &&
                ((fault.cause == FAULT_WINDOW_WR && !r.window_ok) ||
                 (fault.cause == FAULT_RESP_WR && r.window_ok && r.error_region))) begin
          matched = 1'b1;
        end
      end
    end
    if (!matched) begin
      fail($sformatf(
           "ctx %0d: fault cause %0d addr %h matches no outstanding request",
           ctx,
           fault.cause,
           fault.addr
           ));
    end
    if (auto_cmd && !cmd_stop[ctx] && stop_delay[ctx] < 0) stop_delay[ctx] = int'(rand_below(8));
  endtask

  task automatic end_epoch(int ctx);
    if (outstanding[ctx] != 0) begin
      fail($sformatf("ctx %0d: stop released with %0d requests open", ctx, outstanding[ctx]));
    end
    if (error_cpls_in_epoch[ctx] > 0 && faults_in_epoch[ctx] != 1) begin
      fail($sformatf(
           "ctx %0d: %0d error completions and %0d faults",
           ctx,
           error_cpls_in_epoch[ctx],
           faults_in_epoch[ctx]
           ));
    end
    epochs_done[ctx]++;
    stop_since[ctx] = -1;
    fault_at[ctx] = -1;
    faults_in_epoch[ctx] = 0;
    error_cpls_in_epoch[ctx] = 0;
    discards_in_epoch[ctx] = 0;
    quiesce[ctx] = 1'b0;
    idle_run[ctx] = 0;
    for (int p = 0; p < rd_ports; p++) begin
      last_ok_order[p][0][ctx] = 0;
      last_ok_order[p][1][ctx] = 0;
    end
  endtask

  // Waiting and issued flags are registered, so they describe the cycle before. A request
  // leaves the engine's waiting count when it is dropped, before its completion reaches the
  // model, so the model's count is an upper bound.
  task automatic check_unit_flags();
    bit presented[NUM_UNITS][NUM_CTX];
    bit address  [NUM_UNITS][NUM_CTX];
    int unit;
    for (int u = 0; u < NUM_UNITS; u++) begin
      for (int c = 0; c < contexts; c++) begin
        presented[u][c] = 1'b0;
        address[u][c]   = 1'b0;
        if (give_up[u][c]) begin
          give_up_seen[u][c] = 1'b1;
          if (give_up_rise[u][c] < 0) give_up_rise[u][c] = longint'(cycle);
        end else begin
          give_up_rise[u][c] = -1;
        end
        if (unit_waiting[u][c]) waiting_high_cycles[u][c]++;
        if (unit_issued[u][c]) issued_pulses[u][c]++;
        if (!unit_presented_prev_valid) continue;
        if (unit_presented_prev[u][c] && !unit_waiting[u][c]) begin
          fail($sformatf("unit %0d ctx %0d: a request was presented but waiting is low", u, c));
        end
        if (unit_waiting[u][c] && !unit_presented_prev[u][c] && unit_unissued[u][c] == 0) begin
          fail($sformatf("unit %0d ctx %0d: waiting with no request presented or queued", u, c));
        end
        if (unit_issued[u][c] != unit_address_prev[u][c]) begin
          fail($sformatf(
               "unit %0d ctx %0d: issued flag %0d after %0d address handshakes",
               u,
               c,
               unit_issued[u][c],
               unit_address_prev[u][c]
               ));
        end
      end
    end
    for (int p = 0; p < rd_ports; p++) begin
      unit = stream_unit(1'b0, p);
      if (rd_req_valid[p] && unit >= 0) presented[unit][rd_req[p].ctx] = 1'b1;
    end
    for (int p = 0; p < wr_ports; p++) begin
      unit = stream_unit(1'b1, p);
      if (wr_req_valid[p] && unit >= 0) presented[unit][wr_req[p].ctx] = 1'b1;
    end
    if (arvalid && arready) begin
      int port;
      int found;
      find_request(1'b0, arid, araddr, arlen, port, found);
      unit = stream_unit(1'b0, port);
      if (unit >= 0) address[unit][arid[5:3]] = 1'b1;
    end
    unit = stream_unit(1'b1, int'(awid[2:0]));
    if (awvalid && awready && unit >= 0) address[unit][awid[5:3]] = 1'b1;
    unit_presented_prev = presented;
    unit_address_prev = address;
    unit_presented_prev_valid = 1'b1;
  endtask

  task automatic monitor();
    // Idle means nothing accepted is still open
    for (int c = 0; c < contexts; c++) begin
      if (ctx_idle[c] && outstanding[c] != 0) begin
        fail($sformatf("ctx %0d: idle with %0d requests open", c, outstanding[c]));
      end
      if (stop[c] && !(rd_eligible[c] && wr_eligible[c]) && stop_since[c] >= 0 &&
          longint'(cycle) > stop_since[c]) begin
        fail($sformatf("ctx %0d: stopped but not eligible", c));
      end
    end

    check_unit_flags();

    // Faults first, since a response error completes in the cycle its fault is reported
    if (fault_valid) check_fault();
    if (protocol_error) protocol_errors++;

    // Completions
    for (int p = 0; p < rd_ports; p++) if (rd_cpl_valid[p]) check_read_completion(p);
    for (int p = 0; p < wr_ports; p++) if (wr_cpl_valid[p]) check_write_completion(p);

    // Byte counters include a burst by the cycle after its address handshake
    for (int c = 0; c < contexts; c++) begin
      if (longint'(ctx_bytes[c]) < (bytes_seen_prev[c] & 64'hffff_ffff)) begin
        fail($sformatf("ctx %0d: byte counter %0d behind %0d", c, ctx_bytes[c], bytes_seen_prev[c]
             ));
      end
      bytes_seen_prev[c] = bytes_seen[c];

      // The flow counter moves in the same cycles as the context's counter, by no more
      if (longint'(flow_bytes[c]) < (flow_bytes_seen_prev[c] & 64'hffff_ffff)) begin
        fail($sformatf(
             "ctx %0d: flow byte counter %0d behind %0d", c, flow_bytes[c], flow_bytes_seen_prev[c]
             ));
      end
      if (longint'(flow_bytes[c] - flow_bytes_last[c]) > longint'(ctx_bytes[c] - ctx_bytes_last[c]))
      begin
        fail($sformatf("ctx %0d: flow byte counter moved ahead of the context's", c));
      end
      flow_bytes_seen_prev[c] = flow_bytes_seen[c];
      flow_bytes_last[c] = flow_bytes[c];
      ctx_bytes_last[c] = ctx_bytes[c];
    end

    // Address and data channels
    if (arvalid && arready) match_address(1'b0, arid, araddr, arlen);
    if (awvalid && awready) match_address(1'b1, awid, awaddr, awlen);
    if (wvalid && wready) w_seen.push_back({wdata, wstrb, wlast});
    match_write_beats();

    // Responses leaving the memory
    if (rvalid && rready && rlast && !inject_r) begin
      reads_out[rid[5:3]]--;
      reads_total--;
      if (id_best_effort_rd[rid].size() > 0 && id_best_effort_rd[rid].pop_front()) be_reads--;
    end
    if (bvalid && bready && !inject_b) begin
      writes_out[bid[5:3]]--;
      writes_total--;
      if (id_best_effort_wr[bid].size() > 0 && id_best_effort_wr[bid].pop_front()) be_writes--;
    end
    for (int c = 0; c < contexts; c++) begin
      if (reads_out[c] > reads_out_max[c]) reads_out_max[c] = reads_out[c];
      if (writes_out[c] > writes_out_max[c]) writes_out_max[c] = writes_out[c];
    end
    if (reads_total > reads_total_max) reads_total_max = reads_total;
    if (writes_total > writes_total_max) writes_total_max = writes_total;
    if (be_reads > be_reads_max) be_reads_max = be_reads;
    if (be_writes > be_writes_max) be_writes_max = be_writes;
    if (be_cap_check && (be_reads > int'(be_read_cap) || be_writes > int'(be_write_cap))) begin
      fail($sformatf(
           "best-effort outstanding %0d reads %0d writes above the caps", be_reads, be_writes));
    end

    // Token bucket bound over every interval since the bucket was enabled
    if (bucket_check) begin
      for (int c = 0; c < contexts; c++) begin
        longint level;
        if (!cfg[c].bucket_enable || boost[c]) begin
          bucket_start[c] = -1;
          continue;
        end
        level = longint'(bytes_seen[c]) * 256 - longint'(cfg[c].bucket_rate) * longint'(cycle);
        if (bucket_start[c] < 0) begin
          bucket_start[c] = longint'(cycle);
          bucket_floor[c] = longint'(bytes_seen_prev[c]) * 256 -
              longint'(cfg[c].bucket_rate) * longint'(cycle);
        end
        if (level - bucket_floor[c] > (longint'(cfg[c].bucket_depth) + BUCKET_SLACK) * 256) begin
          fail($sformatf(
               "ctx %0d: token bucket bound exceeded by %0d bytes",
               c,
               (level - bucket_floor[c]) / 256 - longint'(cfg[c].bucket_depth)
               ));
        end
        if (level < bucket_floor[c]) bucket_floor[c] = level;
      end
    end
  endtask

  task automatic accept();
    rec_t r;
    int   tag;
    for (int p = 0; p < rd_ports; p++) begin
      if (rd_req_valid[p] && rd_req_ready[p]) begin
        tag = int'(rd_req[p].tag);
        if (rd_rec[p][tag].live) fail($sformatf("read port %0d: tag %0d reused", p, tag));
        r = '0;
        r.live = 1'b1;
        r.uid = rd_present[p].uid;
        r.ctx = rd_present[p].ctx;
        r.addr = rd_present[p].addr;
        r.len = rd_present[p].len;
        r.window_ok = model_window_ok(int'(r.ctx), longint'(r.addr), int'(r.len), 1'b0);
        r.error_region = model_error_region(longint'(r.addr), int'(r.len), 1'b0);
        r.order = order_next++;
        r.accept_cycle = cycle;
        rd_rec[p][tag] = r;
        outstanding[r.ctx]++;
        if (stream_unit(1'b0, p) >= 0) unit_unissued[stream_unit(1'b0, p)][r.ctx]++;
        rd_presenting[p] = 1'b0;
      end
    end
    for (int p = 0; p < wr_ports; p++) begin
      if (wr_req_valid[p] && wr_req_ready[p]) begin
        tag = int'(wr_req[p].tag);
        if (wr_rec[p][tag].live) fail($sformatf("write port %0d: tag %0d reused", p, tag));
        r = '0;
        r.live = 1'b1;
        r.uid = wr_present[p].uid;
        r.ctx = wr_present[p].ctx;
        r.addr = wr_present[p].addr;
        r.len = wr_present[p].len;
        r.window_ok = model_window_ok(int'(r.ctx), longint'(r.addr), int'(r.len), 1'b1);
        r.error_region = model_error_region(longint'(r.addr), int'(r.len), 1'b1);
        r.order = order_next++;
        r.accept_cycle = cycle;
        wr_rec[p][tag] = r;
        outstanding[r.ctx]++;
        if (stream_unit(1'b1, p) >= 0) unit_unissued[stream_unit(1'b1, p)][r.ctx]++;
        wr_presenting[p] = 1'b0;
        wr_beat_tags[p].push_back(8'(tag));
      end
      if (wr_beat_valid[p] && wr_beat_ready[p]) begin
        tag = int'(wr_beat_tags[p][0]);
        wr_rec[p][tag].beats_sent++;
        if (wr_beat_index[p] == int'(wr_rec[p][tag].len)) begin
          wr_beat_index[p] = 0;
          void'(wr_beat_tags[p].pop_front());
        end else begin
          wr_beat_index[p]++;
        end
      end
    end
  endtask

  // The command processor keeps at most one request of a context on its ports, and the bounce
  // relies on it
  function automatic bit cmd_open(bit write, int ctx);
    if (write) begin
      foreach (wr_plan[WS_CMD][i]) if (wr_plan[WS_CMD][i].ctx == 3'(ctx)) return 1'b1;
      if (wr_presenting[WS_CMD] && wr_present[WS_CMD].ctx == 3'(ctx)) return 1'b1;
      for (int t = 0; t < tag_count; t++) begin
        if (wr_rec[WS_CMD][t].live && wr_rec[WS_CMD][t].ctx == 3'(ctx)) return 1'b1;
      end
    end else begin
      foreach (rd_plan[RS_CMD][i]) if (rd_plan[RS_CMD][i].ctx == 3'(ctx)) return 1'b1;
      if (rd_presenting[RS_CMD] && rd_present[RS_CMD].ctx == 3'(ctx)) return 1'b1;
      for (int t = 0; t < tag_count; t++) begin
        if (rd_rec[RS_CMD][t].live && rd_rec[RS_CMD][t].ctx == 3'(ctx)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic generate_traffic();
    longint unsigned addr;
    longint unsigned uid;
    int len;
    int ctx;
    int choices[$];
    if (!traffic_on) return;
    for (int p = 0; p < rd_ports; p++) begin
      if (rd_plan[p].size() < plan_depth && rand_below(100) < rd_rate[p]) begin
        choices.delete();
        for (int c = 0; c < contexts; c++)
        if (rd_port_mask[p][c] && !quiesce[c] && !(p == RS_CMD && cmd_open(1'b0, c)))
          choices.push_back(c);
        if (choices.size() > 0) begin
          ctx = choices[rand_below(choices.size())];
          random_burst(ctx, 1'b0, p, addr, len);
          plan_read(p, ctx, addr, len, uid);
        end
      end
    end
    for (int p = 0; p < wr_ports; p++) begin
      if (wr_plan[p].size() < plan_depth && rand_below(100) < wr_rate[p]) begin
        choices.delete();
        for (int c = 0; c < contexts; c++)
        if (wr_port_mask[p][c] && !quiesce[c] && !(p == WS_CMD && cmd_open(1'b1, c)))
          choices.push_back(c);
        if (choices.size() > 0) begin
          ctx = choices[rand_below(choices.size())];
          random_burst(ctx, 1'b1, p, addr, len);
          plan_write(p, ctx, addr, len, uid);
        end
      end
    end
  endtask

  // Command processor stand-in: stop on a fault or an abort, reset once idle
  task automatic command_model();
    bit presenting;
    for (int c = 0; c < contexts; c++) begin
      if (abort_request[c]) begin
        abort_request[c] = 1'b0;
        if (!cmd_stop[c] && stop_delay[c] < 0) stop_delay[c] = 0;
      end
      if (auto_cmd && !cmd_stop[c] && stop_delay[c] < 0 && abort_per_100k[c] > 0 && rand_below(
              100000
          ) < abort_per_100k[c]) begin
        stop_delay[c] = 0;
      end
      if (stop_delay[c] == 0) begin
        cmd_stop[c]   = 1'b1;
        stop_since[c] = longint'(cycle) + 1;
        stop_delay[c] = -1;
      end else if (stop_delay[c] > 0) begin
        stop_delay[c]--;
      end
      if (cmd_stop[c] && longint'(cycle) > stop_since[c]) begin
        if (ctx_idle[c]) quiesce[c] = 1'b1;
        presenting = 1'b0;
        for (int p = 0; p < rd_ports; p++)
        if (rd_presenting[p] && rd_present[p].ctx == 3'(c)) presenting = 1'b1;
        for (int p = 0; p < wr_ports; p++)
        if (wr_presenting[p] && wr_present[p].ctx == 3'(c)) presenting = 1'b1;
        idle_run[c] = (quiesce[c] && ctx_idle[c] && !presenting) ? idle_run[c] + 1 : 0;
        if (idle_run[c] >= 6) begin
          cmd_stop[c] = 1'b0;
          end_epoch(c);
        end
      end
    end
  endtask

  // Each port presents its planned requests in order, skipping contexts that are quiescing
  task automatic drive();
    int pick;
    for (int p = 0; p < rd_ports; p++) begin
      if (!rd_presenting[p]) begin
        pick = -1;
        for (int i = 0; i < rd_plan[p].size(); i++) begin
          if (!quiesce[rd_plan[p][i].ctx]) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0 && !rd_rec[p][rd_tag_next[p]].live) begin
          rd_present[p] = rd_plan[p][pick];
          prime(longint'(rd_present[p].addr), int'(rd_present[p].len));
          rd_plan[p].delete(pick);
          rd_presenting[p] = 1'b1;
          rd_req[p].ctx  <= rd_present[p].ctx;
          rd_req[p].addr <= rd_present[p].addr;
          rd_req[p].len  <= rd_present[p].len;
          rd_req[p].tag  <= rd_tag_next[p];
          rd_tag_next[p]++;
        end
      end
      rd_req_valid[p] <= rd_presenting[p];
    end
    for (int p = 0; p < wr_ports; p++) begin
      if (!wr_presenting[p]) begin
        pick = -1;
        for (int i = 0; i < wr_plan[p].size(); i++) begin
          if (!quiesce[wr_plan[p][i].ctx]) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0 && !wr_rec[p][wr_tag_next[p]].live) begin
          wr_present[p] = wr_plan[p][pick];
          wr_plan[p].delete(pick);
          wr_presenting[p] = 1'b1;
          wr_req[p].ctx  <= wr_present[p].ctx;
          wr_req[p].addr <= wr_present[p].addr;
          wr_req[p].len  <= wr_present[p].len;
          wr_req[p].tag  <= wr_tag_next[p];
          wr_tag_next[p]++;
        end
      end
      wr_req_valid[p] <= wr_presenting[p];

      // Beats of accepted writes, with an occasional gap
      if (wr_beat_tags[p].size() > 0 && rand_below(100) >= beat_gap_percent) begin
        wr_beat_valid[p] <= 1'b1;
        wr_beat[p].data <= write_data(wr_rec[p][wr_beat_tags[p][0]].uid[31:0], wr_beat_index[p]);
        wr_beat[p].strobe <= write_strobe(
            wr_rec[p][wr_beat_tags[p][0]].uid[31:0], wr_beat_index[p]
        );
        wr_beat[p].last <= wr_beat_index[p] == int'(wr_rec[p][wr_beat_tags[p][0]].len);
      end else begin
        wr_beat_valid[p] <= 1'b0;
      end
    end
    for (int c = 0; c < contexts; c++) stop[c] <= cmd_stop[c];
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (prev_rst_n) clear_model();
      // Requests planned during reset are presented from the first cycle after it
      drive();
    end else begin
      if (windows_dirty) begin
        memory_windows();
        windows_dirty = 1'b0;
      end
      monitor();
      accept();
      generate_traffic();
      command_model();
      drive();
    end
    prev_rst_n = rst_n;
    cycle++;
  end

  // ---------------------------------------------------------------------------------------------
  // Test sequences

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit all_quiet();
    for (int c = 0; c < contexts; c++) begin
      if (outstanding[c] != 0 || cmd_stop[c] || stop_delay[c] >= 0) return 1'b0;
    end
    for (int p = 0; p < rd_ports; p++) if (rd_presenting[p] || rd_plan[p].size() > 0) return 1'b0;
    for (int p = 0; p < wr_ports; p++) begin
      if (wr_presenting[p] || wr_plan[p].size() > 0 || wr_beat_tags[p].size() > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string phase, int limit);
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (!all_quiet() || ctx_idle != '1) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: traffic did not drain in %0d cycles", phase, limit));
        for (int c = 0; c < contexts; c++) begin
          if (outstanding[c] != 0) $display("  ctx %0d: %0d open", c, outstanding[c]);
        end
        return;
      end
    end
    wait_cycles(4);
    for (int c = 0; c < contexts; c++) begin
      if (longint'(ctx_bytes[c]) != (bytes_seen[c] & 64'hffff_ffff)) begin
        fail($sformatf(
             "%s: ctx %0d byte counter %0d, bursts seen %0d", phase, c, ctx_bytes[c], bytes_seen[c]
             ));
      end
      if (longint'(flow_bytes[c]) != (flow_bytes_seen[c] & 64'hffff_ffff)) begin
        fail($sformatf(
             "%s: ctx %0d flow byte counter %0d, flow bursts seen %0d",
             phase,
             c,
             flow_bytes[c],
             flow_bytes_seen[c]
             ));
      end
      if (discards_in_epoch[c] > 0 && stop_since[c] < 0 && fault_at[c] < 0) begin
        fail($sformatf("%s: ctx %0d has discards without a stop", phase, c));
      end
    end
  endtask

  function automatic window_t make_window(longint unsigned base, longint unsigned limit, bit read,
                                          bit write);
    window_t w;
    w.base = 40'(base);
    w.limit = 40'(limit);
    w.read_enable = read;
    w.write_enable = write;
    return w;
  endfunction

  // Every context gets its read and write regions as windows 0 and 1
  task automatic default_config();
    for (int c = 0; c < contexts; c++) begin
      cfg[c] = '0;
      cfg[c].weight = 8'd1;
      cfg[c].read_quota = 6'd16;
      cfg[c].write_quota = 5'd8;
      cfg[c].windows[0] =
          make_window(read_base(c), read_base(c) + (REGION_BLOCKS - 1) * 256, 1'b1, 1'b0);
      cfg[c].windows[1] =
          make_window(write_base(c), write_base(c) + (REGION_BLOCKS - 1) * 256, 1'b0, 1'b1);
      miss_per_mille[c] = 0;
      abort_per_100k[c] = 0;
    end
    be_read_cap = 6'd24;
    be_write_cap = 5'd12;
    drr_quantum = 24'h1000;
    boost = '0;
    boost_units = '1;
    boost_quota = '0;
    give_up = '0;
    for (int p = 0; p < rd_ports; p++) begin
      rd_port_mask[p] = '0;
      rd_rate[p] = 0;
    end
    for (int p = 0; p < wr_ports; p++) begin
      wr_port_mask[p] = '0;
      wr_rate[p] = 0;
    end
    error_regions.delete();
    u_mem.clear_error_regions();
    full_bursts = 1'b0;
    be_cap_check = 1'b0;
    bucket_check = 1'b0;
    beat_gap_percent = 0;
    auto_cmd = 1'b1;
    plan_depth = 4;
    windows_dirty = 1'b1;
    u_mem.set_latency(1, 40);
    u_mem.set_fixed_latency(0);
    u_mem.set_backpressure(0);
    u_mem.set_reorder(1'b1);
    u_mem.set_interleave(1'b1);
  endtask

  // The memory model checks the same windows and quotas
  task automatic memory_windows();
    u_mem.clear_windows();
    for (int c = 0; c < contexts; c++) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (cfg[c].windows[w].read_enable || cfg[c].windows[w].write_enable) begin
          u_mem.set_window(c, w, cfg[c].windows[w].base & ~40'hff, cfg[c].windows[w].limit | 40'hff,
                           cfg[c].windows[w].read_enable, cfg[c].windows[w].write_enable);
        end
      end
      if (boost_quota[c]) u_mem.set_quota(c, 32, 16);
      else
        u_mem.set_quota(c, int'(cfg[c].read_quota) > 32 ? 32 : int'(cfg[c].read_quota),
                        int'(cfg[c].write_quota) > 16 ? 16 : int'(cfg[c].write_quota));
    end
  endtask

  task automatic add_error_region(longint unsigned lo, longint unsigned hi, bit on_read,
                                  bit on_write);
    error_regions.push_back({40'(lo), 40'(hi), on_read, on_write});
    u_mem.add_error_region(40'(lo), 40'(hi), on_read, on_write);
  endtask

  task automatic block_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  task automatic start_phase(string name);
    $display("phase %s at cycle %0d", name, cycle);
    block_reset(4);
    default_config();
    for (int c = 0; c < contexts; c++) begin
      reads_out_max[c]  = 0;
      writes_out_max[c] = 0;
    end
    reads_total_max = 0;
    writes_total_max = 0;
    be_reads_max = 0;
    be_writes_max = 0;
    protocol_errors = 0;
  endtask

  // Wait for one request's completion and return its status
  task automatic wait_result(longint unsigned uid, int limit, output int status, output int beats);
    int waited;
    waited = 0;
    while (!result_status.exists(
        uid
    )) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("request %0d did not complete in %0d cycles", uid, limit));
        status = -1;
        beats  = 0;
        return;
      end
    end
    status = result_status[uid];
    beats  = result_beats[uid];
  endtask

  task automatic expect_result(string what, longint unsigned uid, cpl_status_e status, int beats);
    int seen_status;
    int seen_beats;
    wait_result(uid, 5000, seen_status, seen_beats);
    if (seen_status != int'(status) || seen_beats != beats) begin
      fail($sformatf(
           "%s: status %0d with %0d beats, expected %0d with %0d",
           what,
           seen_status,
           seen_beats,
           status,
           beats
           ));
    end
  endtask

  task automatic wait_epoch(int ctx, int count, int limit);
    int waited;
    waited = 0;
    while (epochs_done[ctx] < count) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("ctx %0d: stop and reset did not finish", ctx));
        return;
      end
    end
  endtask

  // Random traffic on every port, with faults, aborts, boosts and error responses
  task automatic test_random();
    start_phase("random");
    cfg[0].deadline_class = 1'b1;
    cfg[1].deadline_class = 1'b1;
    cfg[3].weight = 8'd3;
    cfg[4].weight = 8'd0;
    cfg[5].bucket_enable = 1'b1;
    cfg[5].bucket_rate = 16'h0100;
    cfg[5].bucket_depth = 24'h000800;
    cfg[6].read_quota = 6'd4;
    cfg[6].write_quota = 5'd2;
    miss_per_mille[6] = 8;
    abort_per_100k[2] = 40;
    boost_quota[3] = 1'b1;
    windows_dirty = 1'b1;
    add_error_region(read_base(4) + 64'h4000, read_base(4) + 64'h40ff, 1'b1, 1'b0);
    add_error_region(write_base(3) + 64'h2000, write_base(3) + 64'h20ff, 1'b0, 1'b1);
    u_mem.set_latency(1, 60);
    u_mem.set_backpressure(20);
    beat_gap_percent = 10;
    bucket_check = 1'b1;
    rd_port_mask[0] = 8'b0111_1111;
    rd_port_mask[1] = 8'b0000_0011;
    rd_port_mask[2] = 8'b0000_0101;
    rd_port_mask[3] = 8'b0001_0100;
    rd_port_mask[4] = 8'b0010_1000;
    rd_port_mask[5] = 8'b0100_0010;
    rd_port_mask[6] = 8'b0011_0000;
    rd_port_mask[7] = 8'b0100_1001;
    rd_port_mask[RP_DEPTH] = 8'b0010_1100;
    wr_port_mask[0] = 8'b0111_1111;
    wr_port_mask[1] = 8'b0000_0011;
    wr_port_mask[2] = 8'b0001_1100;
    wr_port_mask[3] = 8'b0110_0000;
    wr_port_mask[4] = 8'b0100_1010;
    wr_port_mask[WS_DEPTH] = 8'b0001_0100;
    for (int p = 0; p < rd_ports; p++) rd_rate[p] = 30;
    for (int p = 0; p < wr_ports; p++) wr_rate[p] = 20;
    traffic_on = 1'b1;
    for (int i = 0; i < 40; i++) begin
      wait_cycles(1000);
      boost[3] = rand_below(2) != 0;
    end
    boost = '0;
    drain("random", 20000);
    if (faults_total == 0 || epochs_done[2] == 0 || ok_beats == 0 || ok_writes == 0) begin
      fail($sformatf(
           "random: too little happened (faults %0d, aborts %0d)", faults_total, epochs_done[2]));
    end
    $display("random: %0d read beats and %0d writes OK, %0d faults, max reads %0d writes %0d",
             ok_beats, ok_writes, faults_total, reads_total_max, writes_total_max);
  endtask

  // A boosted context reaches the global limits whatever its own quotas
  task automatic boosted_limits(int ctx, string label);
    reads_out_max[ctx] = 0;
    writes_out_max[ctx] = 0;
    boost[ctx] = 1'b1;
    wait_cycles(2000);
    $display("limits: boosted at %s, %0d reads and %0d writes outstanding at most", label,
             reads_out_max[ctx], writes_out_max[ctx]);
    if (reads_out_max[ctx] != 32 || writes_out_max[ctx] != 16)
      fail($sformatf(
           "limits: boosted at %s reached %0d reads %0d writes",
           label,
           reads_out_max[ctx],
           writes_out_max[ctx]
           ));
  endtask

  // Quotas, global limits and best-effort caps at their edges
  task automatic test_limits();
    longint unsigned uid;
    longint unsigned bytes_mark;
    start_phase("limits");
    u_mem.set_fixed_latency(200);
    full_bursts = 1'b1;
    plan_depth = 8;

    // One deadline context takes every read and write slot
    cfg[0].deadline_class = 1'b1;
    cfg[0].read_quota = 6'd32;
    cfg[0].write_quota = 5'd16;
    windows_dirty = 1'b1;
    for (int p = 0; p < rd_ports; p++) rd_port_mask[p] = 8'b0000_0001;
    for (int p = 0; p < wr_ports; p++) wr_port_mask[p] = 8'b0000_0001;
    for (int p = 0; p < rd_ports; p++) rd_rate[p] = 100;
    for (int p = 0; p < wr_ports; p++) wr_rate[p] = 100;
    traffic_on = 1'b1;
    wait_cycles(3000);
    drain("limits quota 32", 5000);
    if (reads_out_max[0] != 32 || writes_out_max[0] != 16) begin
      fail($sformatf(
           "limits: ctx 0 reached %0d reads and %0d writes, expected 32 and 16",
           reads_out_max[0],
           writes_out_max[0]
           ));
    end

    // Three contexts ask for more than the global limits
    for (int c = 1; c <= 3; c++) begin
      cfg[c].deadline_class = 1'b1;
      cfg[c].read_quota = 6'd16;
      cfg[c].write_quota = 5'd8;
    end
    windows_dirty = 1'b1;
    for (int p = 0; p < rd_ports; p++) rd_port_mask[p] = 8'b0000_1110;
    for (int p = 0; p < wr_ports; p++) wr_port_mask[p] = 8'b0000_1110;
    reads_total_max  = 0;
    writes_total_max = 0;
    for (int c = 1; c <= 3; c++) begin
      reads_out_max[c]  = 0;
      writes_out_max[c] = 0;
    end
    traffic_on = 1'b1;
    wait_cycles(3000);
    drain("limits global", 5000);
    if (reads_total_max != 32 || writes_total_max != 16) begin
      fail($sformatf(
           "limits: global maximum %0d reads %0d writes, expected 32 and 16",
           reads_total_max,
           writes_total_max
           ));
    end
    for (int c = 1; c <= 3; c++) begin
      if (reads_out_max[c] > 16 || writes_out_max[c] > 8) fail("limits: quota exceeded");
    end

    // Best-effort caps with deadline traffic beside them
    for (int c = 1; c <= 3; c++) cfg[c].deadline_class = 1'b0;
    be_read_cap = 6'd5;
    be_write_cap = 5'd3;
    be_cap_check = 1'b1;
    be_reads_max = 0;
    be_writes_max = 0;
    reads_total_max = 0;
    for (int p = 0; p < rd_ports; p++) rd_port_mask[p] = (p < 2) ? 8'b0000_0001 : 8'b0000_1110;
    for (int p = 0; p < wr_ports; p++) wr_port_mask[p] = (p < 2) ? 8'b0000_0001 : 8'b0000_1110;
    traffic_on = 1'b1;
    wait_cycles(3000);
    drain("limits caps", 5000);
    if (be_reads_max != 5 || be_writes_max != 3) begin
      fail($sformatf(
           "limits: best effort reached %0d reads %0d writes, caps 5 and 3",
           be_reads_max,
           be_writes_max
           ));
    end

    // A cap of 0 holds best effort back until it is raised
    be_read_cap  = 6'd0;
    be_reads_max = 0;
    plan_read(3, 2, read_base(2), 7, uid);
    wait_cycles(1000);
    if (be_reads_max != 0 || result_status.exists(uid)) fail("limits: read passed a cap of 0");
    be_read_cap = 6'd1;
    expect_result("limits cap raised", uid, CPL_OK, 8);

    // A quota of 0 blocks its context, and a quota of 1 lets one read through at a time
    cfg[4].read_quota = 6'd0;
    cfg[4].deadline_class = 1'b1;
    windows_dirty = 1'b1;
    for (int p = 0; p < rd_ports; p++) rd_port_mask[p] = '0;
    for (int p = 0; p < wr_ports; p++) wr_port_mask[p] = '0;
    rd_port_mask[4] = 8'b0001_0000;
    rd_port_mask[5] = 8'b0001_0000;
    rd_rate[4] = 100;
    rd_rate[5] = 100;
    reads_out_max[4] = 0;
    traffic_on = 1'b1;
    wait_cycles(1000);
    if (reads_out_max[4] != 0) fail("limits: a read passed a quota of 0");
    if (rd_eligible[4]) fail("limits: eligible with quota 0");
    cfg[4].read_quota = 6'd1;
    windows_dirty = 1'b1;
    wait_cycles(2000);
    drain("limits quota 1", 8000);
    if (reads_out_max[4] != 1) fail($sformatf("limits: quota 1 gave %0d", reads_out_max[4]));

    // A boosted best-effort context is served at the global limits at quota 0 and 1
    cfg[4].deadline_class = 1'b0;
    cfg[4].read_quota = 6'd0;
    cfg[4].write_quota = 5'd0;
    be_read_cap = 6'd24;
    boost_quota[4] = 1'b1;
    windows_dirty = 1'b1;
    wr_port_mask[3] = 8'b0001_0000;
    wr_port_mask[4] = 8'b0001_0000;
    wr_rate[3] = 100;
    wr_rate[4] = 100;
    reads_out_max[4] = 0;
    writes_out_max[4] = 0;
    traffic_on = 1'b1;
    wait_cycles(1000);
    if (reads_out_max[4] != 0 || writes_out_max[4] != 0) fail("limits: quota 0 passed unboosted");
    boosted_limits(4, "quota 0");
    boost[4] = 1'b0;
    wait_cycles(1000);
    bytes_mark = bytes_seen[4];
    wait_cycles(1000);
    if (bytes_seen[4] != bytes_mark) fail("limits: quota 0 issued after the boost fell");

    cfg[4].read_quota = 6'd1;
    cfg[4].write_quota = 5'd1;
    windows_dirty = 1'b1;
    wait_cycles(1000);
    boosted_limits(4, "quota 1");
    boost[4] = 1'b0;
    drain("limits boosted quota 1", 20000);
  endtask

  // Token buckets at zero rate, full, with boost, and under the rate bound
  task automatic test_bucket();
    longint unsigned count_mark;
    longint unsigned uid;
    start_phase("bucket");
    full_bursts = 1'b1;
    bucket_check = 1'b1;
    plan_depth = 8;

    // Zero rate: the full bucket drains once and then holds the context
    cfg[2].bucket_enable = 1'b1;
    cfg[2].bucket_rate = 16'h0000;
    cfg[2].bucket_depth = 24'h000400;
    boost_quota[2] = 1'b1;
    windows_dirty = 1'b1;
    rd_port_mask[1] = 8'b0000_0100;
    rd_port_mask[2] = 8'b0000_0100;
    wr_port_mask[1] = 8'b0000_0100;
    rd_rate[1] = 100;
    rd_rate[2] = 100;
    wr_rate[1] = 100;
    rd_port_mask[3] = 8'b0000_1000;
    rd_rate[3] = 50;
    traffic_on = 1'b1;
    wait_cycles(2000);
    count_mark = bytes_seen[2];
    if (count_mark < 64'h400 || count_mark > 64'h400 + BUCKET_SLACK) begin
      fail($sformatf("bucket: zero rate let %0d bytes through, depth 1024", count_mark));
    end
    wait_cycles(2000);
    if (bytes_seen[2] != count_mark) fail("bucket: zero rate kept issuing");
    if (rd_eligible[2] || wr_eligible[2]) fail("bucket: eligible with an empty bucket");

    // Boost bypasses the bucket, and its end holds the context again
    boost[2] = 1'b1;
    wait_cycles(500);
    if (bytes_seen[2] == count_mark) fail("bucket: boost did not bypass the bucket");
    boost[2] = 1'b0;
    wait_cycles(300);
    count_mark = bytes_seen[2];
    wait_cycles(1500);
    if (bytes_seen[2] != count_mark) fail("bucket: zero rate issued after the boost");

    // Disabling the bucket lets everything through
    cfg[2].bucket_enable = 1'b0;
    drain("bucket zero rate", 20000);

    // One byte a cycle: the long-run rate matches, and the bound holds throughout
    cfg[2].bucket_enable = 1'b1;
    cfg[2].bucket_rate = 16'h0100;
    cfg[2].bucket_depth = 24'h000800;
    traffic_on = 1'b1;
    wait_cycles(500);
    count_mark = bytes_seen[2];
    wait_cycles(20000);
    if (bytes_seen[2] - count_mark < 64'd18000 || bytes_seen[2] - count_mark > 64'd20000 + 64'h800 +
        BUCKET_SLACK) begin
      fail($sformatf(
           "bucket: %0d bytes in 20000 cycles at one byte a cycle", bytes_seen[2] - count_mark));
    end
    traffic_on = 1'b0;

    // Full bucket: an idle spell does not store more than the depth
    wait_cycles(6000);
    count_mark = bytes_seen[2];
    traffic_on = 1'b1;
    wait_cycles(300);
    if (bytes_seen[2] - count_mark > 64'h800 + 64'd300 + BUCKET_SLACK) begin
      fail($sformatf("bucket: %0d bytes after an idle spell, depth 2048", bytes_seen[2] - count_mark
           ));
    end
    cfg[2].bucket_enable = 1'b0;
    drain("bucket rate", 20000);

    // Zero depth still passes the rate
    cfg[2].bucket_enable = 1'b1;
    cfg[2].bucket_rate = 16'h0400;
    cfg[2].bucket_depth = 24'h000000;
    traffic_on = 1'b1;
    wait_cycles(300);
    count_mark = bytes_seen[2];
    wait_cycles(5000);
    if (bytes_seen[2] - count_mark < 64'd18000 || bytes_seen[2] - count_mark > 64'd20000 + BUCKET_SLACK)
    begin
      fail($sformatf(
           "bucket: zero depth gave %0d bytes in 5000 cycles at 4 bytes a cycle",
           bytes_seen[2] - count_mark
           ));
    end
    cfg[2].bucket_enable = 1'b0;
    drain("bucket zero depth", 20000);
    plan_read(1, 2, read_base(2), 0, uid);
    expect_result("bucket after disable", uid, CPL_OK, 1);
  endtask

  // Boost on one unit leaves the context's other streams to its own limits
  task automatic test_unit_boost();
    longint unsigned warp_mark;
    longint unsigned flow_mark;
    longint unsigned warp_bytes;
    longint unsigned bound;
    bit flow_pending_seen;
    start_phase("unit_boost");
    full_bursts = 1'b1;
    plan_depth = 8;

    // Context 5 reads on a warp and a flow stream and writes on the output stream, at one
    // byte a cycle and quota 8, and is boosted on the flow unit only
    cfg[5].bucket_enable = 1'b1;
    cfg[5].bucket_rate = 16'h0100;
    cfg[5].bucket_depth = 24'h000800;
    cfg[5].read_quota = 6'd8;
    cfg[5].write_quota = 5'd4;
    boost_quota[5] = 1'b1;
    windows_dirty = 1'b1;
    rd_port_mask[RS_TEXEL] = 8'b0010_0000;
    rd_port_mask[RS_FLOW_I] = 8'b0010_0000;
    wr_port_mask[WS_OUTPUT] = 8'b0010_0000;
    rd_rate[RS_TEXEL] = 100;
    rd_rate[RS_FLOW_I] = 100;
    wr_rate[WS_OUTPUT] = 100;
    traffic_on = 1'b1;
    wait_cycles(3000);
    boost_units = NUM_UNITS'(1) << UNIT_FLOW;
    boost[5] = 1'b1;
    wait_cycles(100);
    warp_mark = rd_port_bytes[RS_TEXEL] + wr_port_bytes[WS_OUTPUT];
    flow_mark = rd_port_bytes[RS_FLOW_I];
    reads_out_max[5] = 0;
    flow_pending_seen = 1'b0;
    for (int i = 0; i < 20000; i++) begin
      @(posedge clk);
      if (unit_pending[UNIT_FLOW][5]) flow_pending_seen = 1'b1;
      if (unit_pending[UNIT_PYR][5] || unit_pending[UNIT_SCAT][5]) begin
        fail("unit_boost: pending on a unit without traffic");
      end
    end
    warp_bytes = rd_port_bytes[RS_TEXEL] + wr_port_bytes[WS_OUTPUT] - warp_mark;
    bound = 64'h800 + 64'd20000 + 64'd4096;
    $display(
        "unit_boost: %0d bytes on the warp streams (bound %0d), %0d on the boosted flow stream",
        warp_bytes, bound, rd_port_bytes[RS_FLOW_I] - flow_mark);
    if (warp_bytes > bound) fail("unit_boost: unboosted streams passed the bucket bound");
    if (warp_bytes < 64'd10000) fail("unit_boost: unboosted streams starved below the rate");
    if (rd_port_bytes[RS_FLOW_I] - flow_mark < 64'd200000) begin
      fail("unit_boost: boosted flow stream held back");
    end
    if (reads_out_max[5] <= 8) fail("unit_boost: boosted stream kept to the quota");
    if (!flow_pending_seen) fail("unit_boost: no flow transactions pending");

    // With the bucket empty the command processor's flags are low, and the output stream's
    // flag follows the boost of the warp unit
    cfg[5].bucket_rate = 16'h0000;
    wait_cycles(3000);
    if (rd_eligible[5] || wr_eligible[5]) fail("unit_boost: eligible with an empty bucket");
    if (output_eligible[5]) fail("unit_boost: output eligible with an empty bucket");
    boost_units = NUM_UNITS'(1) << UNIT_WARP;
    wait_cycles(4);
    if (wr_eligible[5]) fail("unit_boost: command processor flag follows the warp boost");
    if (!output_eligible[5]) fail("unit_boost: output flag low with the warp unit boosted");
    boost[5] = 1'b0;
    boost_units = '1;
    cfg[5].bucket_enable = 1'b0;
    drain("unit_boost", 20000);
    if (unit_pending != '0) fail("unit_boost: pending after the drain");
  endtask

  // Window edges, permissions and a miss in the middle of a stream
  task automatic test_window();
    longint unsigned uid;
    longint unsigned base;
    longint unsigned ids[$];
    int done;
    int status;
    int beats;
    int ok_count;
    start_phase("window");
    base = 64'h3_0000_0000;
    cfg[1].windows[0] = make_window(base + 64'h1000, base + 64'h1f00, 1'b1, 1'b0);
    cfg[1].windows[1] = make_window(base + 64'h4000, base + 64'h4000, 1'b1, 1'b1);
    cfg[1].windows[2] = make_window(base + 64'h8000, base + 64'h8100, 1'b0, 1'b1);
    cfg[1].windows[3] = make_window(base + 64'h9100, base + 64'h9000, 1'b1, 1'b1);
    windows_dirty = 1'b1;

    // Other contexts keep running beside
    rd_port_mask[0] = 8'b0000_0001;
    rd_port_mask[3] = 8'b0000_0101;
    rd_port_mask[7] = 8'b0000_0100;
    wr_port_mask[3] = 8'b0000_0101;
    rd_rate[0] = 40;
    rd_rate[3] = 40;
    rd_rate[7] = 40;
    wr_rate[3] = 40;
    u_mem.set_backpressure(20);
    traffic_on = 1'b1;

    // Hits at the base and at the limit
    plan_read(1, 1, base + 64'h1000, 7, uid);
    expect_result("window base", uid, CPL_OK, 8);
    plan_read(1, 1, base + 64'h1f00, 7, uid);
    expect_result("window limit block", uid, CPL_OK, 8);
    plan_read(2, 1, base + 64'h1fe0, 0, uid);
    expect_result("window last beat", uid, CPL_OK, 1);
    plan_read(2, 1, base + 64'h4000, 3, uid);
    expect_result("window single block read", uid, CPL_OK, 4);
    plan_write(2, 1, base + 64'h4080, 3, uid);
    expect_result("window single block write", uid, CPL_OK, 0);
    plan_write(4, 1, base + 64'h8000, 7, uid);
    expect_result("window write base", uid, CPL_OK, 0);
    plan_write(4, 1, base + 64'h81e0, 0, uid);
    expect_result("window write limit", uid, CPL_OK, 0);

    // Misses, each faulting the context once
    done = 0;
    plan_read(1, 1, base + 64'h0fe0, 0, uid);
    expect_result("window below base", uid, CPL_ERROR, 1);
    wait_epoch(1, ++done, 2000);
    plan_read(1, 1, base + 64'h2000, 0, uid);
    expect_result("window above limit", uid, CPL_ERROR, 1);
    wait_epoch(1, ++done, 2000);
    plan_read(2, 1, base + 64'h8000, 1, uid);
    expect_result("window read without permission", uid, CPL_ERROR, 1);
    wait_epoch(1, ++done, 2000);
    plan_write(1, 1, base + 64'h1000, 1, uid);
    expect_result("window write without permission", uid, CPL_ERROR, 0);
    wait_epoch(1, ++done, 2000);
    plan_read(1, 1, base + 64'h9000, 0, uid);
    expect_result("window empty", uid, CPL_ERROR, 1);
    wait_epoch(1, ++done, 2000);
    plan_read(1, 1, base + 64'h10f0, 0, uid);
    expect_result("window unaligned", uid, CPL_ERROR, 1);
    wait_epoch(1, ++done, 2000);
    plan_read(1, 1, base + 64'h10e0, 1, uid);
    expect_result("window burst across a block", uid, CPL_ERROR, 1);
    wait_epoch(1, ++done, 2000);

    // A miss in the middle of a stream of hits on two ports
    ids.delete();
    for (int i = 0; i < 40; i++) begin
      plan_read(1 + (i % 2), 1, base + 64'h1000 + longint'(i[3:0]) * 256, 7, uid);
      ids.push_back(uid);
      if (i == 20) begin
        plan_read(1, 1, base + 64'h2100, 7, uid);
        ids.push_back(uid);
      end
    end
    ok_count = 0;
    foreach (ids[i]) begin
      wait_result(ids[i], 5000, status, beats);
      if (status == int'(CPL_OK)) ok_count++;
      if (i == 21 && status != int'(CPL_ERROR)) fail("window stream: the miss did not fail");
    end
    if (ok_count == 0) fail("window stream: no read count_mark the miss completed OK");
    wait_epoch(1, ++done, 4000);
    drain("window", 10000);
  endtask

  // Error responses on reads and writes, also two contexts at once
  task automatic test_error();
    longint unsigned uid;
    longint unsigned uid2;
    int status;
    int beats;
    start_phase("error");
    add_error_region(read_base(4) + 64'h100, read_base(4) + 64'h1ff, 1'b1, 1'b0);
    add_error_region(write_base(5) + 64'h100, write_base(5) + 64'h1ff, 1'b0, 1'b1);
    rd_port_mask[0] = 8'b0000_0011;
    wr_port_mask[0] = 8'b0000_0011;
    rd_rate[0] = 50;
    wr_rate[0] = 50;
    u_mem.set_latency(5, 30);
    traffic_on = 1'b1;
    plan_read(2, 4, read_base(4) + 64'h100, 7, uid);
    wait_result(uid, 2000, status, beats);
    if (status != int'(CPL_DISCARD) || beats != 8) begin
      fail($sformatf("error read: last beat status %0d after %0d beats", status, beats));
    end
    wait_epoch(4, 1, 2000);
    plan_write(3, 5, write_base(5) + 64'h1c0, 1, uid);
    expect_result("error write", uid, CPL_ERROR, 0);
    wait_epoch(5, 1, 2000);

    // A window miss and an error response of different contexts together
    plan_read(4, 6, read_base(6) + 64'h10_0000, 0, uid);
    plan_write(4, 5, write_base(5) + 64'h100, 0, uid2);
    wait_result(uid, 2000, status, beats);
    if (status != int'(CPL_ERROR)) fail("error: window miss beside an error response");
    wait_result(uid2, 2000, status, beats);
    if (status != int'(CPL_ERROR)) fail("error: error response beside a window miss");
    wait_epoch(6, 1, 2000);
    wait_epoch(5, 2, 2000);
    drain("error", 10000);
  endtask

  // Stop a context with 32 reads in flight while others keep going
  task automatic test_stop();
    longint unsigned uid;
    longint unsigned first_uid;
    int waited;
    int other_ok;
    start_phase("stop");
    u_mem.set_fixed_latency(200);
    cfg[0].deadline_class = 1'b1;
    cfg[0].read_quota = 6'd32;
    windows_dirty = 1'b1;
    plan_depth = 8;
    for (int i = 0; i < 32; i++) begin
      plan_read(1 + (i % 7), 0, read_base(0) + longint'(i * 256), 7, uid);
      if (i == 0) first_uid = uid;
    end
    waited = 0;
    while (reads_out[0] < 32 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (reads_out[0] != 32) fail($sformatf("stop: only %0d reads in flight", reads_out[0]));

    // Other contexts start, then context 0 stops and keeps presenting requests
    rd_port_mask[0] = 8'b0000_0110;
    rd_port_mask[3] = 8'b0000_0010;
    rd_port_mask[5] = 8'b0000_0100;
    wr_port_mask[0] = 8'b0000_0110;
    wr_port_mask[2] = 8'b0000_1000;
    rd_rate[0] = 60;
    rd_rate[3] = 60;
    rd_rate[5] = 60;
    wr_rate[0] = 60;
    wr_rate[2] = 60;
    traffic_on = 1'b1;
    wait_cycles(20);
    other_ok = ok_writes;
    abort_request[0] = 1'b1;
    wait_cycles(5);
    for (int i = 0; i < 8; i++) plan_read(1 + (i % 7), 0, read_base(0) + 64'h8000, 3, uid);
    wait_epoch(0, 1, 3000);
    if (ok_writes == other_ok) fail("stop: other contexts made no progress");
    rd_port_mask[6] = 8'b0000_0001;
    rd_rate[6] = 60;
    wait_cycles(2000);
    drain("stop", 10000);
    if (!result_status.exists(first_uid) || result_status[first_uid] == int'(CPL_OK)) begin
      fail("stop: the first in-flight read of the stopped context completed OK");
    end
  endtask

  function automatic void expect_open(string what, longint unsigned uid);
    if (result_status.exists(uid)) fail({what, ": completed, expected it to wait"});
  endfunction

  // Quotas of 0 for a context, which is boosted on one unit only
  task automatic boost_at_zero_quota(int ctx, unit_e unit);
    cfg[ctx].read_quota = 6'd0;
    cfg[ctx].write_quota = 5'd0;
    boost_quota[ctx] = 1'b1;
    windows_dirty = 1'b1;
    boost_units = NUM_UNITS'(1) << unit;
    boost[ctx] = 1'b1;
    wait_cycles(4);
  endtask

  // A give-up discards a context's requests at the heads of its unit's given-up ports only.
  // The context's requests on other units and other contexts' requests behind it go on.
  task automatic test_give_up();
    longint unsigned pyr_read;
    longint unsigned pyr_write;
    longint unsigned pyr_late;
    longint unsigned pyr_after;
    longint unsigned flow_read;
    longint unsigned flow_write;
    longint unsigned scat_read;
    longint unsigned warp_read;
    longint unsigned other_read;
    longint unsigned uid;
    int discards_before;
    start_phase("give_up");

    // A DRR_QUANTUM of 0 acts as 256, so the best-effort reads below still move
    drr_quantum = 24'd0;

    // Context 2 has quotas of 0 and is boosted on the warp unit only
    boost_at_zero_quota(2, UNIT_WARP);
    if (!ctx_blocked[2] || ctx_blocked[3]) fail("give_up: blocked flags wrong with quotas of 0");

    plan_read(RS_PYRAMID, 2, read_base(2), 3, pyr_read);
    plan_read(RS_PYRAMID, 3, read_base(3) + 256, 7, other_read);
    plan_write(WS_PYRAMID, 2, write_base(2), 1, pyr_write);
    plan_read(RS_FLOW_I, 2, read_base(2) + 512, 0, flow_read);
    plan_write(WS_FLOW, 2, write_base(2) + 512, 2, flow_write);
    plan_read(RS_TEXEL, 2, read_base(2) + 1024, 7, warp_read);
    wait_cycles(400);

    // Stalled on the pyramid and the flow unit, moving on the warp unit
    expect_result("give_up: boosted warp read", warp_read, CPL_OK, 8);
    expect_open("give_up: pyramid read at quota 0", pyr_read);
    expect_open("give_up: read of another context behind it", other_read);
    expect_open("give_up: pyramid write at quota 0", pyr_write);
    expect_open("give_up: flow read at quota 0", flow_read);
    if (!unit_waiting[UNIT_PYR][2] || !unit_waiting[UNIT_FLOW][2] || !unit_waiting[UNIT_PYR][3])
    begin
      fail("give_up: stalled requests not reported waiting");
    end
    if (unit_waiting[UNIT_WARP][2]) fail("give_up: warp unit waiting after its read was issued");
    if (issued_pulses[UNIT_WARP][2] != 1 || issued_pulses[UNIT_PYR][2] != 0 ||
        issued_pulses[UNIT_FLOW][2] != 0) begin
      fail("give_up: issued pulses do not match the address handshakes");
    end

    // Give up context 2 on the pyramid
    discards_before = give_up_discards;
    give_up[UNIT_PYR][2] = 1'b1;
    expect_result("give_up: given-up pyramid read", pyr_read, CPL_DISCARD, 1);
    expect_result("give_up: given-up pyramid write", pyr_write, CPL_DISCARD, 0);
    expect_result("give_up: other context on the given-up port", other_read, CPL_OK, 8);
    plan_read(RS_PYRAMID, 2, read_base(2) + 64, 1, pyr_late);
    plan_read(RS_SCATTER, 2, read_base(2) + 2048, 2, scat_read);
    expect_result("give_up: pyramid read presented while given up", pyr_late, CPL_DISCARD, 1);
    wait_cycles(100);
    expect_open("give_up: flow read of the same context", flow_read);
    expect_open("give_up: scatter read of the same context", scat_read);
    if (unit_waiting[UNIT_PYR][2] || unit_waiting[UNIT_PYR][3]) begin
      fail("give_up: pyramid still waiting after the discards");
    end
    if (!unit_waiting[UNIT_FLOW][2] || !unit_waiting[UNIT_SCAT][2]) begin
      fail("give_up: other units of the context stopped waiting");
    end

    // On the flow unit the read port is given up and the write port is not
    give_up[UNIT_FLOW][2] = 1'b1;
    expect_result("give_up: given-up flow read", flow_read, CPL_DISCARD, 1);
    wait_cycles(100);
    expect_open("give_up: flow write of a given-up context", flow_write);
    if (!unit_waiting[UNIT_FLOW][2]) fail("give_up: held flow write not reported waiting");
    if (give_up_discards - discards_before != 4) begin
      fail($sformatf("give_up: %0d discards, expected 4", give_up_discards - discards_before));
    end

    // With its quotas back, the context's other streams go on while the give-ups stay
    cfg[2].read_quota = 6'd16;
    cfg[2].write_quota = 5'd8;
    boost[2] = 1'b0;
    boost_units = '1;
    boost_quota[2] = 1'b0;
    windows_dirty = 1'b1;
    expect_result("give_up: held flow write", flow_write, CPL_OK, 0);
    expect_result("give_up: scatter read", scat_read, CPL_OK, 3);
    plan_read(RS_PYRAMID, 2, read_base(2) + 128, 0, uid);
    expect_result("give_up: pyramid read with its quota back", uid, CPL_DISCARD, 1);
    if (ctx_blocked[2]) fail("give_up: blocked with its quotas back");

    // After the give-up, the pyramid serves the context again
    give_up = '0;
    plan_read(RS_PYRAMID, 2, read_base(2) + 192, 1, pyr_after);
    expect_result("give_up: pyramid read after the give-up", pyr_after, CPL_OK, 2);

    // An empty bucket at rate 0 blocks a context, whatever its boosts
    cfg[4].bucket_enable = 1'b1;
    cfg[4].bucket_rate   = 16'h0000;
    cfg[4].bucket_depth  = 24'h000000;
    wait_cycles(4);
    if (ctx_blocked[4]) fail("give_up: blocked before the bucket went below zero");
    plan_read(RS_CMD, 4, read_base(4), 0, uid);
    expect_result("give_up: read that empties the bucket", uid, CPL_OK, 1);
    boost_units = NUM_UNITS'(1) << UNIT_PYR;
    boost[4] = 1'b1;
    wait_cycles(4);
    if (!ctx_blocked[4]) fail("give_up: not blocked with the bucket below zero");
    cfg[4].bucket_enable = 1'b0;
    boost[4] = 1'b0;
    wait_cycles(4);
    if (ctx_blocked[4]) fail("give_up: blocked with the bucket off");
    drain("give_up", 20000);
    if (unit_waiting != '0) fail("give_up: waiting after the drain");
  endtask

  // A head of the command processor's port that its context's quota or bucket holds is
  // bounced once it has waited 16 cycles with another request behind it, and that request goes
  // on. A held head alone keeps its place.
  task automatic test_bounce();
    longint unsigned held_read;
    longint unsigned held_write;
    longint unsigned other_read;
    longint unsigned other_write;
    longint unsigned uid;
    longint unsigned start;
    int bounces_before;
    start_phase("bounce");
    drr_quantum = 24'd0;

    // Quotas of 0 on a best-effort and a deadline context
    cfg[5].read_quota = 6'd0;
    cfg[5].write_quota = 5'd0;
    cfg[6].read_quota = 6'd0;
    cfg[6].deadline_class = 1'b1;
    windows_dirty = 1'b1;
    wait_cycles(4);

    bounces_before = bounce_discards;
    plan_read(RS_CMD, 5, read_base(5), 3, held_read);
    plan_write(WS_CMD, 5, write_base(5), 0, held_write);
    wait_cycles(100);
    expect_open("bounce: lone read held by its quota", held_read);
    expect_open("bounce: lone write held by its quota", held_write);

    start = cycle;
    plan_read(RS_CMD, 1, read_base(1), 3, other_read);
    plan_write(WS_CMD, 1, write_base(1), 0, other_write);
    expect_result("bounce: read held by its quota", held_read, CPL_DISCARD, 1);
    expect_result("bounce: write held by its quota", held_write, CPL_DISCARD, 0);
    if (cycle - start > 30) begin
      fail($sformatf(
           "bounce: held heads left %0d cycles after a request came behind them", cycle - start));
    end
    expect_result("bounce: read behind the bounced head", other_read, CPL_OK, 4);
    expect_result("bounce: write behind the bounced head", other_write, CPL_OK, 0);

    start = cycle;
    plan_read(RS_CMD, 6, read_base(6), 0, held_read);
    plan_read(RS_CMD, 1, read_base(1) + 32, 0, other_read);
    expect_result("bounce: deadline read held by its quota", held_read, CPL_DISCARD, 1);
    expect_result("bounce: read behind the deadline read", other_read, CPL_OK, 1);
    if (cycle - start > 60) begin
      fail($sformatf("bounce: deadline read took %0d cycles to leave", cycle - start));
    end

    // A bucket below zero at rate 0 holds the head as well
    cfg[4].bucket_enable = 1'b1;
    cfg[4].bucket_rate   = 16'h0000;
    cfg[4].bucket_depth  = 24'h000000;
    wait_cycles(4);
    plan_read(RS_CMD, 4, read_base(4), 0, uid);
    expect_result("bounce: read that empties the bucket", uid, CPL_OK, 1);
    plan_read(RS_CMD, 4, read_base(4) + 32, 0, held_read);
    plan_read(RS_CMD, 1, read_base(1) + 64, 0, other_read);
    expect_result("bounce: read held by its bucket", held_read, CPL_DISCARD, 1);
    expect_result("bounce: read behind the bucket", other_read, CPL_OK, 1);
    if (bounce_discards - bounces_before != 4) begin
      fail($sformatf("bounce: %0d bounces, expected 4", bounce_discards - bounces_before));
    end

    // The same read once the quota is back goes out
    cfg[5].read_quota = 6'd8;
    windows_dirty = 1'b1;
    wait_cycles(4);
    plan_read(RS_CMD, 5, read_base(5), 3, uid);
    expect_result("bounce: read with its quota back", uid, CPL_OK, 4);
    cfg[4].bucket_enable  = 1'b0;
    cfg[6].deadline_class = 1'b0;
    drain("bounce", 20000);
  endtask

  // Block reset in mid-traffic and requests in the first cycle after it
  task automatic test_reset();
    longint unsigned rd_uid;
    longint unsigned wr_uid;
    longint unsigned depth_uid;
    start_phase("reset");
    for (int p = 0; p < rd_ports; p++) rd_port_mask[p] = 8'b0000_1111;
    for (int p = 0; p < wr_ports; p++) wr_port_mask[p] = 8'b0000_1111;
    for (int p = 0; p < rd_ports; p++) rd_rate[p] = 50;
    for (int p = 0; p < wr_ports; p++) wr_rate[p] = 50;
    u_mem.set_backpressure(20);
    traffic_on = 1'b1;
    wait_cycles(3000);
    traffic_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    plan_read(3, 2, read_base(2) + 64'h500, 7, rd_uid);
    plan_write(1, 3, write_base(3) + 64'h700, 3, wr_uid);
    plan_read(RP_DEPTH, 2, read_base(2) + 64'h900, 3, depth_uid);
    wait_cycles(2);
    rst_n = 1'b1;
    @(posedge clk);
    if (!rd_req_valid[3] || !wr_req_valid[1] || !rd_req_valid[RP_DEPTH]) begin
      fail("reset: requests not presented after reset");
    end
    expect_result("reset first read", rd_uid, CPL_OK, 8);
    expect_result("reset first write", wr_uid, CPL_OK, 0);
    expect_result("reset first depth read", depth_uid, CPL_OK, 4);
    traffic_on = 1'b1;
    wait_cycles(3000);
    drain("reset", 10000);
  endtask

  // Responses that match no transaction, and an RLAST in the wrong place
  task automatic test_protocol();
    longint unsigned uid;
    int waited;
    start_phase("protocol");
    u_mem.set_fixed_latency(400);
    @(negedge clk);
    inject_rid = 6'h2a;
    inject_rlast = 1'b1;
    inject_rdata = '0;
    inject_r = 1'b1;
    @(negedge clk);
    inject_r   = 1'b0;
    inject_bid = 6'h13;
    inject_b   = 1'b1;
    @(negedge clk);
    inject_b = 1'b0;
    wait_cycles(5);
    if (protocol_errors != 2)
      fail($sformatf("protocol: %0d errors for two strays", protocol_errors));

    // The engine keeps its own beat count when RLAST comes early
    plan_read(2, 1, read_base(1) + 64'h300, 1, uid);
    waited = 0;
    while (reads_out[1] == 0 && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    inject_rid = 6'b001_010;
    inject_rdata = pattern_beat(read_base(1) + 64'h300);
    inject_rlast = 1'b1;
    inject_r = 1'b1;
    @(negedge clk);
    inject_rdata = pattern_beat(read_base(1) + 64'h320);
    @(negedge clk);
    inject_r = 1'b0;
    expect_result("protocol early RLAST", uid, CPL_OK, 2);

    // The memory's own answer then has no transaction left
    wait_cycles(500);
    if (protocol_errors != 5) fail($sformatf("protocol: %0d errors, expected 5", protocol_errors));
    drain("protocol", 2000);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Positional timewarp: the depth unit's ports and the two deadline tiers

  // Share of each read and write port in the bytes issued over an interval
  longint unsigned rd_port_mark[NUM_RD];
  longint unsigned wr_port_mark[NUM_WR];

  task automatic mark_port_bytes();
    for (int p = 0; p < rd_ports; p++) rd_port_mark[p] = rd_port_bytes[p];
    for (int p = 0; p < wr_ports; p++) wr_port_mark[p] = wr_port_bytes[p];
  endtask

  function automatic longint unsigned rd_port_delta(int port);
    return rd_port_bytes[port] - rd_port_mark[port];
  endfunction

  function automatic longint unsigned wr_port_delta(int port);
    return wr_port_bytes[port] - wr_port_mark[port];
  endfunction

  // Two values within a fraction of the larger one
  function automatic bit near(longint unsigned a, longint unsigned b, real fraction);
    longint unsigned high;
    longint unsigned low;
    high = (a > b) ? a : b;
    low  = (a > b) ? b : a;
    return high != 0 && real'(high - low) <= fraction * real'(high);
  endfunction

  // The pyramid's and the depth unit's reads share stream 4. Their beats must reach the port
  // that asked for them, with the memory reordering across IDs and interleaving beats, on one
  // context and across contexts, with other streams of the same contexts beside them.
  task automatic test_shared();
    int pyramid_before;
    int depth_before;
    start_phase("shared");
    cfg[1].deadline_class = 1'b1;
    for (int c = 0; c < 4; c++) cfg[c].read_quota = 6'd32;
    windows_dirty = 1'b1;
    u_mem.set_latency(1, 150);
    u_mem.set_backpressure(20);

    // One context alone on both ports
    rd_port_mask[RS_PYRAMID] = 8'b0000_0001;
    rd_port_mask[RP_DEPTH] = 8'b0000_0001;
    rd_port_mask[RS_TEXEL] = 8'b0000_0001;
    rd_rate[RS_PYRAMID] = 100;
    rd_rate[RP_DEPTH] = 100;
    rd_rate[RS_TEXEL] = 30;
    plan_depth = 8;
    traffic_on = 1'b1;
    wait_cycles(4000);
    drain("shared one context", 20000);
    if (port_ok_beats[RS_PYRAMID] < 200 || port_ok_beats[RP_DEPTH] < 200) begin
      fail($sformatf(
           "shared: one context moved %0d pyramid and %0d depth beats",
           port_ok_beats[RS_PYRAMID],
           port_ok_beats[RP_DEPTH]
           ));
    end

    // Four contexts on both ports, and on the other streams
    pyramid_before = port_ok_beats[RS_PYRAMID];
    depth_before = port_ok_beats[RP_DEPTH];
    rd_port_mask[RS_PYRAMID] = 8'b0000_1111;
    rd_port_mask[RP_DEPTH] = 8'b0000_1111;
    rd_port_mask[RS_TEXEL] = 8'b0000_0011;
    rd_port_mask[RS_FLOW_I] = 8'b0000_1100;
    rd_port_mask[RS_SCATTER] = 8'b0000_0101;
    wr_port_mask[WS_DEPTH] = 8'b0000_1111;
    wr_port_mask[WS_PYRAMID] = 8'b0000_0011;
    rd_rate[RS_FLOW_I] = 30;
    rd_rate[RS_SCATTER] = 30;
    wr_rate[WS_DEPTH] = 30;
    wr_rate[WS_PYRAMID] = 30;
    traffic_on = 1'b1;
    wait_cycles(8000);
    drain("shared four contexts", 20000);
    if (port_ok_beats[RS_PYRAMID] - pyramid_before < 400 ||
        port_ok_beats[RP_DEPTH] - depth_before < 400) begin
      fail($sformatf(
           "shared: four contexts moved %0d pyramid and %0d depth beats",
           port_ok_beats[RS_PYRAMID] - pyramid_before,
           port_ok_beats[RP_DEPTH] - depth_before
           ));
    end
    $display("shared: %0d pyramid and %0d depth beats OK", port_ok_beats[RS_PYRAMID],
             port_ok_beats[RP_DEPTH]);
  endtask

  // An issued read ends with all its beats, whatever its status, and one that met an error
  // response does not end OK
  task automatic expect_beats(string what, longint unsigned uid, int beats, bit failed);
    int seen_status;
    int seen_beats;
    wait_result(uid, 100, seen_status, seen_beats);
    if (seen_beats != beats || (failed && seen_status == int'(CPL_OK))) begin
      fail($sformatf(
           "%s: status %0d with %0d beats, expected %0d beats", what, seen_status, seen_beats, beats
           ));
    end
  endtask

  // Error responses and a stop on stream 4 reach the port of the read they belong to
  task automatic test_shared_error();
    longint unsigned pyramid_error;
    longint unsigned depth_error;
    longint unsigned pyramid_uid[8];
    longint unsigned depth_uid[8];
    longint unsigned other_uid;
    int epochs[NUM_CTX];
    start_phase("shared_error");
    epochs = epochs_done;
    u_mem.set_fixed_latency(150);
    cfg[0].deadline_class = 1'b1;
    cfg[0].read_quota = 6'd32;
    cfg[1].read_quota = 6'd32;
    windows_dirty = 1'b1;
    plan_depth = 16;

    // Context 1: an error on a depth read among pyramid and depth reads in flight
    add_error_region(read_base(1) + 64'h0300, read_base(1) + 64'h03ff, 1'b1, 1'b0);
    for (int i = 0; i < 4; i++) begin
      plan_read(RS_PYRAMID, 1, read_base(1) + 64'h1000 + longint'(i * 512), 7, pyramid_uid[i]);
      plan_read(RP_DEPTH, 1, read_base(1) + 64'h1100 + longint'(i * 512), 7, depth_uid[i]);
    end
    plan_read(RP_DEPTH, 1, read_base(1) + 64'h0300, 3, depth_error);
    for (int i = 4; i < 8; i++) begin
      plan_read(RS_PYRAMID, 1, read_base(1) + 64'h1000 + longint'(i * 512), 7, pyramid_uid[i]);
      plan_read(RP_DEPTH, 1, read_base(1) + 64'h1100 + longint'(i * 512), 7, depth_uid[i]);
    end
    plan_read(RS_PYRAMID, 2, read_base(2), 7, other_uid);
    wait_epoch(1, epochs[1] + 1, 5000);
    expect_beats("shared_error: depth read with an error response", depth_error, 4, 1'b1);
    for (int i = 0; i < 8; i++) begin
      expect_beats("shared_error: pyramid read in flight", pyramid_uid[i], 8, 1'b0);
      expect_beats("shared_error: depth read in flight", depth_uid[i], 8, 1'b0);
    end
    expect_result("shared_error: other context on the pyramid port", other_uid, CPL_OK, 8);

    // Context 1 again: an error on a pyramid read
    add_error_region(read_base(1) + 64'h0400, read_base(1) + 64'h04ff, 1'b1, 1'b0);
    plan_read(RP_DEPTH, 1, read_base(1) + 64'h2100, 7, depth_uid[0]);
    plan_read(RS_PYRAMID, 1, read_base(1) + 64'h0400, 1, pyramid_error);
    plan_read(RP_DEPTH, 1, read_base(1) + 64'h2300, 7, depth_uid[1]);
    wait_epoch(1, epochs[1] + 2, 5000);
    expect_beats("shared_error: pyramid read with an error response", pyramid_error, 2, 1'b1);
    expect_beats("shared_error: depth read beside the error", depth_uid[0], 8, 1'b0);
    expect_beats("shared_error: depth read beside the error", depth_uid[1], 8, 1'b0);

    // Context 0 stops with 32 reads in flight on both ports
    for (int i = 0; i < 16; i++) begin
      plan_read(RS_PYRAMID, 0, read_base(0) + longint'(i * 512), 7, pyramid_uid[i%8]);
      plan_read(RP_DEPTH, 0, read_base(0) + 256 + longint'(i * 512), 7, depth_uid[i%8]);
    end
    while (reads_out[0] < 32 && cycle < 600000) @(negedge clk);
    abort_request[0] = 1'b1;
    plan_read(RP_DEPTH, 0, read_base(0) + 64'h9100, 0, depth_uid[0]);
    plan_read(RS_PYRAMID, 0, read_base(0) + 64'h9000, 0, pyramid_uid[0]);
    plan_read(RS_PYRAMID, 3, read_base(3), 7, other_uid);
    wait_epoch(0, epochs[0] + 1, 5000);
    expect_result("shared_error: pyramid read behind the stop", pyramid_uid[0], CPL_DISCARD, 1);
    expect_result("shared_error: depth read behind the stop", depth_uid[0], CPL_DISCARD, 1);
    expect_result("shared_error: other context beside the stop", other_uid, CPL_OK, 8);
    drain("shared_error", 10000);
  endtask

  // The warp path's ports go ahead of every other deadline-class or boosted port, and take
  // turns among themselves. The other deadline-class ports take turns as before.
  task automatic test_tiers();
    longint unsigned warp_bytes;
    longint unsigned bulk_bytes;
    start_phase("tiers");
    full_bursts = 1'b1;
    plan_depth  = 8;
    u_mem.set_fixed_latency(100);
    cfg[0].deadline_class = 1'b1;
    cfg[0].read_quota = 6'd8;
    cfg[0].write_quota = 5'd4;
    windows_dirty = 1'b1;

    // One deadline context on every tier
    rd_port_mask[RS_TEXEL] = 8'b0000_0001;
    rd_port_mask[RS_VECTOR] = 8'b0000_0001;
    rd_port_mask[RS_PYRAMID] = 8'b0000_0001;
    rd_port_mask[RP_DEPTH] = 8'b0000_0001;
    rd_port_mask[RS_FLOW_J] = 8'b0000_0001;
    wr_port_mask[WS_OUTPUT] = 8'b0000_0001;
    wr_port_mask[WS_PYRAMID] = 8'b0000_0001;
    wr_port_mask[WS_DEPTH] = 8'b0000_0001;
    for (int p = 0; p < rd_ports; p++) rd_rate[p] = 100;
    for (int p = 0; p < wr_ports; p++) wr_rate[p] = 100;
    traffic_on = 1'b1;
    wait_cycles(1000);
    mark_port_bytes();
    wait_cycles(5000);
    warp_bytes = rd_port_delta(RS_TEXEL) + rd_port_delta(RS_VECTOR);
    bulk_bytes = rd_port_delta(RS_PYRAMID) + rd_port_delta(RP_DEPTH) + rd_port_delta(RS_FLOW_J);
    $display("PERF tiers deadline reads warp=%0d (texel %0d vector %0d) bulk=%0d", warp_bytes,
             rd_port_delta(RS_TEXEL), rd_port_delta(RS_VECTOR), bulk_bytes);
    $display("PERF tiers deadline writes output=%0d bulk=%0d", wr_port_delta(WS_OUTPUT),
             wr_port_delta(WS_PYRAMID) + wr_port_delta(WS_DEPTH));
    if (warp_bytes == 0 || bulk_bytes * 50 > warp_bytes) begin
      fail($sformatf("tiers: warp reads %0d bytes, bulk reads %0d", warp_bytes, bulk_bytes));
    end
    if (!near(rd_port_delta(RS_TEXEL), rd_port_delta(RS_VECTOR), 0.10)) begin
      fail("tiers: the two warp read ports did not take turns");
    end
    if (wr_port_delta(
            WS_OUTPUT
        ) == 0 || (wr_port_delta(
            WS_PYRAMID
        ) + wr_port_delta(
            WS_DEPTH
        )) * 50 > wr_port_delta(
            WS_OUTPUT
        )) begin
      fail("tiers: bulk writes went beside the strip writer");
    end

    // Without the warp path the other deadline-class ports take turns
    rd_port_mask[RS_TEXEL]  = '0;
    rd_port_mask[RS_VECTOR] = '0;
    wr_port_mask[WS_OUTPUT] = '0;
    wait_cycles(1000);
    mark_port_bytes();
    wait_cycles(5000);
    $display("PERF tiers bulk reads pyramid=%0d depth=%0d flow=%0d", rd_port_delta(RS_PYRAMID),
             rd_port_delta(RP_DEPTH), rd_port_delta(RS_FLOW_J));
    if (!near(
            rd_port_delta(RS_PYRAMID), rd_port_delta(RP_DEPTH), 0.10
        ) || !near(
            rd_port_delta(RS_PYRAMID), rd_port_delta(RS_FLOW_J), 0.10
        ) || !near(
            wr_port_delta(WS_PYRAMID), wr_port_delta(WS_DEPTH), 0.10
        )) begin
      fail("tiers: the bulk ports did not take turns");
    end
    drain("tiers deadline", 20000);

    // A best-effort context boosted on the warp unit goes ahead of a deadline context's bulk
    // reads, which its boost lets it take the global slots from
    cfg[0].read_quota = 6'd32;
    cfg[0].write_quota = 5'd16;
    boost_quota[2] = 1'b1;
    windows_dirty = 1'b1;
    boost_units = NUM_UNITS'(1) << UNIT_WARP;
    boost[2] = 1'b1;
    rd_port_mask[RS_TEXEL] = 8'b0000_0100;
    rd_port_mask[RS_VECTOR] = 8'b0000_0100;
    wr_port_mask[WS_OUTPUT] = 8'b0000_0100;
    traffic_on = 1'b1;
    wait_cycles(1000);
    mark_port_bytes();
    wait_cycles(5000);
    warp_bytes = rd_port_delta(RS_TEXEL) + rd_port_delta(RS_VECTOR);
    bulk_bytes = rd_port_delta(RS_PYRAMID) + rd_port_delta(RP_DEPTH) + rd_port_delta(RS_FLOW_J);
    $display("PERF tiers boosted warp=%0d deadline bulk=%0d", warp_bytes, bulk_bytes);
    if (warp_bytes == 0 || bulk_bytes * 50 > warp_bytes) begin
      fail($sformatf(
           "tiers: boosted warp reads %0d bytes, deadline bulk reads %0d", warp_bytes, bulk_bytes));
    end
    drain("tiers boosted", 20000);
    boost = '0;
  endtask

  // Boost, give-up, pending and waiting flags and byte counts follow the port: the depth
  // unit's ports count as unit 4 although its reads share the pyramid's stream
  task automatic test_depth_port();
    longint unsigned depth_read;
    longint unsigned depth_write;
    longint unsigned pyramid_read;
    longint unsigned depth_held;
    longint unsigned depth_write_held;
    longint unsigned pyramid_held;
    longint unsigned flow_mark;
    start_phase("depth_port");
    drr_quantum = 24'd0;
    boost_at_zero_quota(2, UNIT_DEP);
    flow_mark = flow_bytes[2];

    // Boosted on the depth unit: its ports move, the pyramid's waits at quota 0
    plan_read(RP_DEPTH, 2, read_base(2) + 64'h0100, 7, depth_read);
    plan_write(WS_DEPTH, 2, write_base(2), 1, depth_write);
    plan_read(RS_PYRAMID, 2, read_base(2), 3, pyramid_read);
    wait_cycles(400);
    expect_result("depth_port: boosted depth read", depth_read, CPL_OK, 8);
    expect_result("depth_port: boosted depth write", depth_write, CPL_OK, 0);
    expect_open("depth_port: pyramid read at quota 0", pyramid_read);
    if (!unit_waiting[UNIT_PYR][2] || unit_waiting[UNIT_DEP][2]) begin
      fail("depth_port: waiting flags do not follow the port");
    end
    if (!unit_pending[UNIT_PYR][2] || unit_pending[UNIT_DEP][2]) begin
      fail("depth_port: pending flags do not follow the port");
    end
    // The read's and the write's address handshakes can fall in one cycle, which pulses once
    if (issued_pulses[UNIT_DEP][2] == 0 || issued_pulses[UNIT_DEP][2] > 2 ||
        issued_pulses[UNIT_PYR][2] != 0) begin
      fail($sformatf(
           "depth_port: issued pulses %0d for the depth unit, %0d for the pyramid",
           issued_pulses[UNIT_DEP][2],
           issued_pulses[UNIT_PYR][2]
           ));
    end
    if (flow_bytes[2] != flow_mark) fail("depth_port: depth bytes counted as flow bytes");

    // A give-up of the pyramid leaves the depth unit's port alone
    give_up[UNIT_PYR][2] = 1'b1;
    expect_result("depth_port: given-up pyramid read", pyramid_read, CPL_DISCARD, 1);
    plan_read(RP_DEPTH, 2, read_base(2) + 64'h0300, 7, depth_read);
    expect_result("depth_port: depth read beside a pyramid give-up", depth_read, CPL_OK, 8);
    give_up  = '0;

    // Without the boost both units wait, and a give-up of the depth unit discards its ports only
    boost[2] = 1'b0;
    plan_read(RP_DEPTH, 2, read_base(2) + 64'h0500, 0, depth_held);
    plan_write(WS_DEPTH, 2, write_base(2) + 64'h0100, 0, depth_write_held);
    plan_read(RS_PYRAMID, 2, read_base(2) + 64'h0400, 0, pyramid_held);
    wait_cycles(100);
    expect_open("depth_port: depth read at quota 0", depth_held);
    expect_open("depth_port: depth write at quota 0", depth_write_held);
    if (!unit_waiting[UNIT_DEP][2] || !unit_pending[UNIT_DEP][2]) begin
      fail("depth_port: held depth requests not reported");
    end
    give_up[UNIT_DEP][2] = 1'b1;
    expect_result("depth_port: given-up depth read", depth_held, CPL_DISCARD, 1);
    expect_result("depth_port: given-up depth write", depth_write_held, CPL_DISCARD, 0);
    wait_cycles(50);
    expect_open("depth_port: pyramid read beside a depth give-up", pyramid_held);
    if (unit_waiting[UNIT_DEP][2] || unit_pending[UNIT_DEP][2]) begin
      fail("depth_port: depth unit still reported after its discards");
    end

    // Quotas back: the pyramid's read goes on
    give_up = '0;
    cfg[2].read_quota = 6'd16;
    cfg[2].write_quota = 5'd8;
    boost_quota[2] = 1'b0;
    boost_units = '1;
    windows_dirty = 1'b1;
    expect_result("depth_port: pyramid read with its quota back", pyramid_held, CPL_OK, 1);
    drain("depth_port", 10000);
  endtask

  // Equal-weight best-effort contexts through different ports
  task automatic test_fairness(int cycles);
    longint unsigned read_start [NUM_CTX];
    longint unsigned write_start[NUM_CTX];
    start_phase("fairness");
    full_bursts = 1'b1;
    plan_depth = 8;
    cfg[0].deadline_class = 1'b1;
    cfg[1].deadline_class = 1'b1;
    miss_per_mille[7] = 2;
    windows_dirty = 1'b1;
    u_mem.set_latency(50, 250);
    u_mem.set_backpressure(20);
    rd_port_mask[0] = 8'b1000_0011;
    rd_port_mask[1] = 8'b0000_0100;
    rd_port_mask[2] = 8'b0000_1000;
    rd_port_mask[3] = 8'b0000_1000;
    rd_port_mask[4] = 8'b0001_0000;
    rd_port_mask[5] = 8'b0010_0000;
    rd_port_mask[6] = 8'b0010_0000;
    rd_port_mask[7] = 8'b0100_0000;
    wr_port_mask[0] = 8'b1000_0011;
    wr_port_mask[1] = 8'b0000_0100;
    wr_port_mask[2] = 8'b0000_1000;
    wr_port_mask[3] = 8'b0001_0000;
    wr_port_mask[4] = 8'b0010_0000;
    for (int p = 0; p < rd_ports; p++) rd_rate[p] = 100;
    for (int p = 0; p < wr_ports; p++) wr_rate[p] = 100;
    rd_rate[0] = 20;
    wr_rate[0] = 20;
    traffic_on = 1'b1;
    wait_cycles(10000);
    for (int c = 0; c < contexts; c++) begin
      read_start[c]  = read_bytes_seen[c];
      write_start[c] = write_bytes_seen[c];
    end
    wait_cycles(cycles);
    check_spread("reads", read_start, read_bytes_seen, 2, 6);
    check_spread("writes", write_start, write_bytes_seen, 2, 5);
    drain("fairness", 20000);
  endtask

  task automatic check_spread(string what, longint unsigned start[NUM_CTX],
                              longint unsigned now[NUM_CTX], int first, int last);
    longint unsigned low;
    longint unsigned high;
    longint unsigned got;
    low  = '1;
    high = 0;
    for (int c = first; c <= last; c++) begin
      got = now[c] - start[c];
      if (got < low) low = got;
      if (got > high) high = got;
      $display("PERF fairness %s ctx %0d bytes=%0d", what, c, got);
    end
    $display("PERF fairness %s spread=%0.2f%%", what, 100.0 * real'(high - low) / real'(high));
    if (high == 0 || real'(high - low) > 0.10 * real'(high)) begin
      fail($sformatf("fairness: best-effort %s spread %0d to %0d bytes", what, low, high));
    end
  endtask

  initial begin
    string name;
    int seed;
    int watchdog_cycles;
    clk = 1'b0;
    cycle = 0;
    prev_rst_n = 1'b0;
    windows_dirty = 1'b0;
    rd_req_valid = '0;
    rd_req = '0;
    wr_req_valid = '0;
    wr_req = '0;
    wr_beat_valid = '0;
    wr_beat = '0;
    cfg = '0;
    be_read_cap = '0;
    be_write_cap = '0;
    drr_quantum = '0;
    boost = '0;
    boost_units = '1;
    stop = '0;
    give_up = '0;
    inject_r = 1'b0;
    inject_rid = '0;
    inject_rdata = '0;
    inject_rlast = 1'b0;
    inject_b = 1'b0;
    inject_bid = '0;
    for (int c = 0; c < contexts; c++) epochs_done[c] = 0;
    name = TEST;
    void'($value$plusargs("test=%s", name));
    seed = DEFAULT_SEED;
    void'($value$plusargs("seed=%d", seed));
    rng = 32'h9e37_79b9 ^ 32'(seed);
    u_mem.set_seed(32'(seed) * 32'd2654435761 + 1);
    clear_model();

    fork
      begin
        case (name)
          "quick": begin
            test_random();
            test_limits();
            test_bucket();
            test_unit_boost();
            test_window();
            test_error();
            test_stop();
            test_reset();
            test_protocol();
            test_give_up();
            test_bounce();
            test_shared();
            test_shared_error();
            test_tiers();
            test_depth_port();
          end
          "random": test_random();
          "limits": test_limits();
          "bucket": test_bucket();
          "unit_boost": test_unit_boost();
          "window": test_window();
          "error": test_error();
          "stop": test_stop();
          "reset": test_reset();
          "protocol": test_protocol();
          "give_up": test_give_up();
          "bounce": test_bounce();
          "shared": test_shared();
          "shared_error": test_shared_error();
          "tiers": test_tiers();
          "depth_port": test_depth_port();
          "fairness": test_fairness(1000000);
          default: fail({"unknown test ", name});
        endcase
      end
      begin
        watchdog_cycles = (name == "fairness") ? 1100000 : 600000;
        while (cycle < longint'(watchdog_cycles)) @(posedge clk);
        fail($sformatf("cycle watchdog after %0d cycles", watchdog_cycles));
      end
    join_any
    disable fork;

    $display("%0d cycles: %0d read beats and %0d writes OK, %0d faults, %0d protocol errors",
             cycle, ok_beats, ok_writes, faults_total, protocol_errors);
    if (u_mem.error_count != 0) fail($sformatf("memory model saw %0d errors", u_mem.error_count));
    if (errors == 0) begin
      $display("TEST PASSED: axi_engine_%s", name);
      $finish;
    end else begin
      $display("TEST FAILED: axi_engine_%s", name);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
