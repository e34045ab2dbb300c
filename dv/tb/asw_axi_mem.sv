// AXI4 memory model with response latency, reordering and access checkers
//
// The parameters, ports and knob tasks near the top are shared with the unit testbenches, so
// they stay stable. Checker errors go through report(); while set_expect_errors(1) is in force
// they print without $error and count in expected_error_count, so self-tests can provoke them.
module asw_axi_mem #(
    parameter int ADDR_W = 40,
    parameter int MAX_READS = 64,
    parameter int MAX_WRITES = 32,
    parameter int READ_LIMIT = 32,
    parameter int WRITE_LIMIT = 16,
    parameter int NUM_WRITE_STREAMS = 5,
    parameter string NAME = "axi_mem",
    localparam int ID_W = 6
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Write address
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [  ID_W-1:0] i_awid,
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic [       7:0] i_awlen,
    input  logic [       2:0] i_awsize,
    input  logic [       1:0] i_awburst,
    input  logic [       3:0] i_awcache,
    input  logic [       2:0] i_awprot,
    // Write data
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [     255:0] i_wdata,
    input  logic [      31:0] i_wstrb,
    input  logic              i_wlast,
    // Write response
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [  ID_W-1:0] o_bid,
    output logic [       1:0] o_bresp,
    // Read address
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [       7:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic [       3:0] i_arcache,
    input  logic [       2:0] i_arprot,
    // Read data
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [     255:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast
);

  localparam int NUM_CTX = 8;
  localparam int NUM_WINDOWS = 4;
  localparam int MAX_ERROR_REGIONS = 16;
  localparam int MAX_ORDER_REGIONS = 32;
  localparam int BEATS = 8;
  localparam int BEAT_BYTES = 32;
  localparam int BURST_BYTES = 256;
  localparam int W_BUFFER_BEATS = 64;
  localparam int MAX_MESSAGES = 200;
  localparam int LINE_W = ADDR_W - 5;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] RLAST_RIGHT = 2'd0;
  localparam logic [1:0] RLAST_EARLY = 2'd1;
  localparam logic [1:0] RLAST_MISSING = 2'd2;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    logic [ID_W-1:0]         id;
    addr_t                   addr;
    logic [7:0]              len;
    logic [1:0]              resp;
    logic [63:0]             due;
    logic [31:0]             seq;
    logic [7:0]              sent;
    logic [1:0]              rlast_fault;
    logic [BEATS-1:0][255:0] data;
  } read_txn_t;

  typedef struct packed {
    logic [ID_W-1:0]         id;
    addr_t                   addr;
    logic [7:0]              len;
    logic [1:0]              resp;
    logic [63:0]             due;
    logic [31:0]             seq;
    logic [7:0]              beats;
    logic                    data_done;
    logic [BEATS-1:0][255:0] data;
    logic [BEATS-1:0][31:0]  strobe;
  } write_txn_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strobe;
    logic         last;
  } write_beat_t;

  // Contents
  logic [255:0] lines[line_t];

  // Knobs
  int unsigned rng_state = 32'h1234_5678;
  int latency_min = 1;
  int latency_max = 1;
  int fixed_latency = 0;
  int backpressure = 0;
  int rvalid_gaps = 0;
  bit reorder = 1'b0;
  bit interleave = 1'b0;
  bit raw_hazard = 1'b0;
  bit window_check = 1'b1;
  bit ready_check = 1'b1;
  bit reset_cycles_done = 1'b0;
  bit expect_errors = 1'b0;

  addr_t region_lo[MAX_ERROR_REGIONS];
  addr_t region_hi[MAX_ERROR_REGIONS];
  bit region_read[MAX_ERROR_REGIONS];
  bit region_write[MAX_ERROR_REGIONS];
  logic [1:0] region_resp[MAX_ERROR_REGIONS];
  int num_regions = 0;

  addr_t order_lo[MAX_ORDER_REGIONS];
  addr_t order_hi[MAX_ORDER_REGIONS];
  int num_order_regions = 0;
  longint unsigned order_reads = 0;

  // Reads that get a wrong RLAST, and the beats sent with one
  addr_t rlast_lo[MAX_ERROR_REGIONS];
  addr_t rlast_hi[MAX_ERROR_REGIONS];
  logic [1:0] rlast_kind[MAX_ERROR_REGIONS];
  int num_rlast_regions = 0;
  longint unsigned rlast_faults_sent = 0;

  // Initialized in their declarations, because testbenches configure at time zero
  bit window_valid[NUM_CTX][NUM_WINDOWS] = '{default: 1'b0};
  addr_t window_base[NUM_CTX][NUM_WINDOWS];
  addr_t window_limit[NUM_CTX][NUM_WINDOWS];
  bit window_read[NUM_CTX][NUM_WINDOWS];
  bit window_write[NUM_CTX][NUM_WINDOWS];

  int quota_read[NUM_CTX] = '{default: READ_LIMIT};
  int quota_write[NUM_CTX] = '{default: WRITE_LIMIT};

  // Shared limit of the contexts in cap_mask, checked only when a case names them
  logic [NUM_CTX-1:0] cap_mask = '0;
  int cap_read = READ_LIMIT;
  int cap_write = WRITE_LIMIT;

  // Counters that testbenches read
  int error_count = 0;
  int expected_error_count = 0;
  longint unsigned cycle = 0;
  longint unsigned reads_accepted = 0;
  longint unsigned writes_accepted = 0;

  // Transactions
  read_txn_t reads[$];
  write_txn_t writes[$];
  write_beat_t write_beats[$];
  int ctx_reads[NUM_CTX] = '{default: 0};
  int ctx_writes[NUM_CTX] = '{default: 0};
  int unsigned next_seq = 0;
  int unsigned r_seq = 0;
  int unsigned b_seq = 0;

  // B responses for IDs with no write outstanding, sent ahead of the real ones
  localparam int unsigned STRAY_SEQ = 32'hFFFF_FFFF;
  logic [ID_W-1:0] stray_b_ids[$];

  // Handshake stability trackers
  bit aw_hold = 1'b0;
  bit w_hold = 1'b0;
  bit ar_hold = 1'b0;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] aw_saved;
  logic [255+32+1:0] w_saved;
  logic [ID_W+ADDR_W+8+3+2+4+3-1:0] ar_saved;
  bit ready_low_reported = 1'b0;

  // Knob tasks

  task automatic set_seed(input int unsigned seed);
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
  endtask

  task automatic set_latency(input int min_cycles, input int max_cycles);
    latency_min = (min_cycles < 1) ? 1 : min_cycles;
    latency_max = (max_cycles < latency_min) ? latency_min : max_cycles;
  endtask

  task automatic set_fixed_latency(input int cycles);
    fixed_latency = cycles;
  endtask

  task automatic set_backpressure(input int percent);
    backpressure = (percent > 100) ? 100 : percent;
  endtask

  task automatic set_rvalid_gaps(input int percent);
    rvalid_gaps = (percent > 100) ? 100 : percent;
  endtask

  task automatic set_reorder(input bit on);
    reorder = on;
  endtask

  task automatic set_interleave(input bit on);
    interleave = on;
  endtask

  task automatic set_raw_hazard(input bit on);
    raw_hazard = on;
  endtask

  task automatic add_error_region(input addr_t lo, input addr_t hi, input bit on_read,
                                  input bit on_write, input logic [1:0] resp = RESP_SLVERR);
    if (num_regions == MAX_ERROR_REGIONS) begin
      report("more error regions than the model holds");
      return;
    end
    region_lo[num_regions] = lo;
    region_hi[num_regions] = hi;
    region_read[num_regions] = on_read;
    region_write[num_regions] = on_write;
    region_resp[num_regions] = resp;
    num_regions++;
  endtask

  task automatic clear_error_regions();
    num_regions = 0;
  endtask

  task automatic add_rlast_region(input addr_t lo, input addr_t hi, input logic [1:0] kind);
    if (num_rlast_regions == MAX_ERROR_REGIONS) begin
      report("more RLAST regions than the model holds");
      return;
    end
    rlast_lo[num_rlast_regions] = lo;
    rlast_hi[num_rlast_regions] = hi;
    rlast_kind[num_rlast_regions] = kind;
    num_rlast_regions++;
  endtask

  task automatic add_order_region(input addr_t lo, input addr_t hi);
    if (num_order_regions == MAX_ORDER_REGIONS) begin
      report("more order regions than the model holds");
      return;
    end
    order_lo[num_order_regions] = lo;
    order_hi[num_order_regions] = hi;
    num_order_regions++;
  endtask

  task automatic set_window(input int ctx, input int index, input addr_t base, input addr_t limit,
                            input bit on_read, input bit on_write);
    if (ctx < 0 || ctx >= NUM_CTX || index < 0 || index >= NUM_WINDOWS) begin
      report($sformatf("window %0d of context %0d does not exist", index, ctx));
      return;
    end
    window_valid[ctx][index] = 1'b1;
    window_base[ctx][index]  = base;
    window_limit[ctx][index] = limit;
    window_read[ctx][index]  = on_read;
    window_write[ctx][index] = on_write;
  endtask

  task automatic clear_windows();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int w = 0; w < NUM_WINDOWS; w++) window_valid[c][w] = 1'b0;
    end
  endtask

  task automatic set_window_check(input bit on);
    window_check = on;
  endtask

  task automatic set_quota(input int ctx, input int read_quota, input int write_quota);
    if (ctx < 0 || ctx >= NUM_CTX) begin
      report($sformatf("quota for context %0d, which does not exist", ctx));
      return;
    end
    quota_read[ctx]  = read_quota;
    quota_write[ctx] = write_quota;
  endtask

  task automatic set_ready_check(input bit on);
    ready_check = on;
  endtask

  task automatic set_expect_errors(input bit on);
    expect_errors = on;
  endtask

  function automatic int outstanding_reads();
    return reads.size();
  endfunction

  function automatic int outstanding_writes();
    return writes.size();
  endfunction

  // One config.txt line; known is low for keys that belong to someone else
  task automatic apply_config(input string line, output bit known);
    string key;
    string text;
    string kind;
    int count;
    int scanned;
    int a;
    int b;
    int c;
    addr_t lo;
    addr_t hi;

    known = 1'b1;
    count = $sscanf(line, "%s", key);
    if (count != 1) begin
      known = 1'b0;
      return;
    end
    case (key)
      "seed": begin
        if ($sscanf(line, "%s %d", key, a) != 2) report({"bad config line: ", line});
        else set_seed(a);
      end
      "latency": begin
        if ($sscanf(line, "%s %d %d", key, a, b) != 3) report({"bad config line: ", line});
        else set_latency(a, b);
      end
      "fixed_latency": begin
        if ($sscanf(line, "%s %d", key, a) != 2) report({"bad config line: ", line});
        else set_fixed_latency(a);
      end
      "backpressure": begin
        if ($sscanf(line, "%s %d", key, a) != 2) report({"bad config line: ", line});
        else set_backpressure(a);
      end
      "rvalid_gaps": begin
        if ($sscanf(line, "%s %d", key, a) != 2) report({"bad config line: ", line});
        else set_rvalid_gaps(a);
      end
      "reorder": begin
        if ($sscanf(line, "%s %d", key, a) != 2) report({"bad config line: ", line});
        else set_reorder(a != 0);
      end
      "interleave": begin
        if ($sscanf(line, "%s %d", key, a) != 2) report({"bad config line: ", line});
        else set_interleave(a != 0);
      end
      "raw_hazard": begin
        if ($sscanf(line, "%s %d", key, a) != 2) report({"bad config line: ", line});
        else set_raw_hazard(a != 0);
      end
      "error_region": begin
        // An optional fifth field picks the response, SLVERR by default. Each form is scanned
        // with its own format, because a simulator may clear a string that finds no field.
        kind  = "slverr";
        count = count_fields(line);
        if (count == 4) scanned = $sscanf(line, "%s %h %h %s", key, lo, hi, text);
        else scanned = $sscanf(line, "%s %h %h %s %s", key, lo, hi, text, kind);
        if (!(count inside {4, 5}) || scanned != count || !(text inside {"rd", "wr", "rw"}) ||
                !(kind inside {"slverr", "decerr", "exokay"})) begin
          report({"bad config line: ", line});
        end else begin
          add_error_region(
              lo, hi, text != "wr", text != "rd",
              kind == "decerr" ? RESP_DECERR : kind == "exokay" ? RESP_EXOKAY : RESP_SLVERR);
        end
      end
      "rlast_region": begin
        if (count_fields(line) != 4 || $sscanf(line, "%s %h %h %s", key, lo, hi, text) != 4 ||
            lo > hi || !(text inside {"early", "missing"}))
          report({"bad config line: ", line});
        else add_rlast_region(lo, hi, text == "early" ? RLAST_EARLY : RLAST_MISSING);
      end
      "order_region": begin
        if (count_fields(line) != 3 || $sscanf(line, "%s %h %h", key, lo, hi) != 3 || lo > hi)
          report({"bad config line: ", line});
        else add_order_region(lo, hi);
      end
      "window": begin
        if ($sscanf(
                line, "%s %h %h %h %h %s", key, a, b, lo, hi, text
            ) != 6 || !perm_valid(
                text
            ) || a < 0 || a >= NUM_CTX || b < 0 || b >= NUM_WINDOWS) begin
          report({"bad config line: ", line});
        end else begin
          set_window(a, b, lo, hi, text != "w", text != "r");
        end
      end
      "quota": begin
        if ($sscanf(line, "%s %d %d %d", key, a, b, c) != 4 || a < 0 || a >= NUM_CTX) begin
          report({"bad config line: ", line});
        end else begin
          set_quota(a, b, c);
        end
      end
      "shared_cap": begin
        count = $sscanf(line, "%s %h %d %d", key, a, b, c);
        if (count != 4 || count_fields(line) != 4 || a <= 0 || a >= (1 << NUM_CTX)) begin
          report({"bad config line: ", line});
        end else begin
          cap_mask  = NUM_CTX'(a);
          cap_read  = b;
          cap_write = c;
        end
      end
      default: known = 1'b0;
    endcase
  endtask

  function automatic bit perm_valid(input string text);
    return text == "r" || text == "w" || text == "rw";
  endfunction

  // Backdoor

  task automatic write_word(input addr_t addr, input logic [31:0] data);
    line_t line = line_t'(addr >> 5);
    logic [255:0] value = lines.exists(line) ? lines[line] : '0;
    value[addr[4:2]*32+:32] = data;
    lines[line] = value;
  endtask

  function automatic logic [31:0] read_word(input addr_t addr);
    line_t line = line_t'(addr >> 5);
    if (!lines.exists(line)) return '0;
    return lines[line][addr[4:2]*32+:32];
  endfunction

  task automatic load_memory(input string path, output int errors);
    int fd;
    int words;
    string line;
    addr_t addr;
    logic [31:0] data;

    errors = 0;
    words = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report({"cannot open ", path});
      errors = 1;
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line = strip_comment(line);
      if (is_blank(line)) continue;
      if (count_fields(
              line
          ) != 2 || $sscanf(
              line, "%h %h", addr, data
          ) != 2 || addr[1:0] != 2'b00) begin
        report({"unparsed line in ", path, ": ", line});
        errors++;
        continue;
      end
      write_word(addr, data);
      words++;
    end
    $fclose(fd);
    $display("%s: loaded %0d words from %s", NAME, words, path);
  endtask

  task automatic compare_expect(input string path, output int errors);
    int fd;
    int words;
    int count;
    string line;
    addr_t addr;
    logic [31:0] expected;
    logic [31:0] mask;
    logic [31:0] seen;

    errors = 0;
    words = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report({"cannot open ", path});
      errors = 1;
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      line = strip_comment(line);
      if (is_blank(line)) continue;
      count = count_fields(line);
      mask  = '1;
      if (count == 3) count = $sscanf(line, "%h %h %h", addr, expected, mask) + 1;
      else if (count == 2) count = $sscanf(line, "%h %h", addr, expected) + 2;
      if (count != 4 || addr[1:0] != 2'b00) begin
        report({"unparsed line in ", path, ": ", line});
        errors++;
        continue;
      end
      seen = read_word(addr);
      words++;
      if ((seen & mask) != (expected & mask)) begin
        errors++;
        if (errors <= 20) begin
          report($sformatf("memory %h: expected %h mask %h, seen %h", addr, expected, mask, seen));
        end
      end
    end
    $fclose(fd);
    if (errors > 20) report($sformatf("%0d more memory mismatches not shown", errors - 20));
    $display("%s: compared %0d words from %s, %0d mismatches", NAME, words, path, errors);
  endtask

  // Drops the comment and the line end
  function automatic string strip_comment(input string line);
    int last = line.len() - 1;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") begin
        last = i - 1;
        break;
      end
    end
    while (last >= 0 && (line[last] == "\n" || line[last] == 8'd13)) last--;
    return line.substr(0, last);
  endfunction

  // Whitespace-separated fields; some simulators' $sscanf return -1 for missing optional fields
  function automatic int count_fields(input string line);
    int count = 0;
    bit in_field = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
        in_field = 1'b0;
      end else if (!in_field) begin
        in_field = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit is_blank(input string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != 8'd13) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Error reporting

  function automatic void report(input string message);
    if (expect_errors) begin
      expected_error_count++;
      $display("%s: expected checker error at cycle %0d: %s", NAME, cycle, message);
    end else begin
      error_count++;
      if (error_count <= MAX_MESSAGES) $error("%s: cycle %0d: %s", NAME, cycle, message);
      if (error_count == MAX_MESSAGES)
        $display("%s: further errors are counted but not shown", NAME);
    end
  endfunction

  // Random numbers

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned pick_latency();
    if (fixed_latency > 0) return fixed_latency;
    if (latency_max <= latency_min) return latency_min;
    return latency_min + next_random() % (latency_max - latency_min + 1);
  endfunction

  function automatic bit drop_ready();
    if (backpressure <= 0) return 1'b0;
    return (next_random() % 100) < backpressure;
  endfunction

  function automatic bit drop_rvalid();
    if (rvalid_gaps <= 0) return 1'b0;
    return (next_random() % 100) < rvalid_gaps;
  endfunction

  // Burst checks

  function automatic addr_t burst_end(input addr_t addr, input logic [7:0] len);
    return addr + ((addr_t'(len) + addr_t'(1)) << 5) - addr_t'(1);
  endfunction

  // Response of the first region that a burst touches, OKAY outside every region
  function automatic logic [1:0] region_response(input addr_t lo, input addr_t hi,
                                                 input bit is_write);
    for (int r = 0; r < num_regions; r++) begin
      if ((is_write ? region_write[r] : region_read[r]) && lo <= region_hi[r] && hi >= region_lo[r])
        return region_resp[r];
    end
    return RESP_OKAY;
  endfunction

  function automatic logic [1:0] rlast_fault(input addr_t lo, input addr_t hi);
    for (int r = 0; r < num_rlast_regions; r++) begin
      if (lo <= rlast_hi[r] && hi >= rlast_lo[r]) return rlast_kind[r];
    end
    return RLAST_RIGHT;
  endfunction

  task automatic check_request(input bit is_write, input logic [ID_W-1:0] id, input addr_t addr,
                               input logic [7:0] len, input logic [2:0] size,
                               input logic [1:0] burst, input logic [3:0] cache,
                               input logic [2:0] prot);
    string kind = is_write ? "write" : "read";
    int ctx = int'(id[5:3]);
    addr_t last = burst_end(addr, len);
    bit covered = 1'b0;
    int stream = int'(id[2:0]);
    int shared = shared_count(cap_mask, is_write) + 1;

    if (burst != 2'b01)
      report($sformatf("%s id %h addr %h: burst %0d, not INCR", kind, id, addr, burst));
    if (size != 3'd5) report($sformatf("%s id %h addr %h: size %0d, not 5", kind, id, addr, size));
    if (len > 8'd7) report($sformatf("%s id %h addr %h: len %0d above 7", kind, id, addr, len));
    if (addr[4:0] != 5'd0)
      report($sformatf("%s id %h addr %h: not 32-byte aligned", kind, id, addr));
    if (len <= 8'd7 && (int'(addr[7:0]) + (int'(len) + 1) * BEAT_BYTES) > BURST_BYTES) begin
      report($sformatf("%s id %h addr %h len %0d crosses a 256-byte boundary", kind, id, addr, len
             ));
    end
    if (cache != 4'b0011)
      report($sformatf("%s id %h addr %h: cache %b, not 0011", kind, id, addr, cache));
    if (prot != 3'b000)
      report($sformatf("%s id %h addr %h: prot %b, not 000", kind, id, addr, prot));
    if (is_write && stream >= NUM_WRITE_STREAMS) begin
      report($sformatf("write id %h: stream %0d is not a write stream", id, stream));
    end

    // Windows of the context in ID bits 5:3
    if (window_check) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (window_valid[ctx][w] && (is_write ? window_write[ctx][w] : window_read[ctx][w]) &&
            addr >= window_base[ctx][w] && last <= window_limit[ctx][w])
          covered = 1'b1;
      end
      if (!covered) begin
        report($sformatf(
               "%s id %h addr %h to %h: outside every %s window of context %0d",
               kind,
               id,
               addr,
               last,
               kind,
               ctx
               ));
      end
    end

    // Quotas, counted with this request
    if (is_write) begin
      if (cap_mask[ctx] && shared > cap_write) begin
        report($sformatf(
               "write id %h: %0d writes of the capped contexts outstanding, cap %0d",
               id,
               shared,
               cap_write
               ));
      end
      if (ctx_writes[ctx] + 1 > quota_write[ctx]) begin
        report($sformatf(
               "write id %h: context %0d has %0d writes outstanding, quota %0d",
               id,
               ctx,
               ctx_writes[ctx] + 1,
               quota_write[ctx]
               ));
      end
      if (writes.size() + 1 > WRITE_LIMIT) begin
        report($sformatf(
               "write id %h: %0d writes outstanding, limit %0d", id, writes.size() + 1, WRITE_LIMIT
               ));
      end
    end else begin
      if (cap_mask[ctx] && shared > cap_read) begin
        report($sformatf(
               "read id %h: %0d reads of the capped contexts outstanding, cap %0d",
               id,
               shared,
               cap_read
               ));
      end
      if (ctx_reads[ctx] + 1 > quota_read[ctx]) begin
        report($sformatf(
               "read id %h: context %0d has %0d reads outstanding, quota %0d",
               id,
               ctx,
               ctx_reads[ctx] + 1,
               quota_read[ctx]
               ));
      end
      if (reads.size() + 1 > READ_LIMIT) begin
        report($sformatf(
               "read id %h: %0d reads outstanding, limit %0d", id, reads.size() + 1, READ_LIMIT));
      end
    end
  endtask

  function automatic int shared_count(input logic [NUM_CTX-1:0] mask, input bit is_write);
    int total = 0;
    for (int c = 0; c < NUM_CTX; c++) if (mask[c]) total += is_write ? ctx_writes[c] : ctx_reads[c];
    return total;
  endfunction

  // A read that touches an order region must not overtake an earlier write to the same bytes
  // whose B response has not been sent yet
  task automatic check_read_order(input logic [ID_W-1:0] id, input addr_t addr, input addr_t last);
    bit touched = 1'b0;
    for (int r = 0; r < num_order_regions; r++) begin
      if (addr <= order_hi[r] && last >= order_lo[r]) touched = 1'b1;
    end
    if (!touched) return;
    order_reads++;
    foreach (writes[i]) begin
      if (writes[i].addr <= last && burst_end(writes[i].addr, writes[i].len) >= addr) begin
        report($sformatf(
               "read id %h addr %h to %h overtakes write id %h addr %h, whose B is still due",
               id,
               addr,
               last,
               writes[i].id,
               writes[i].addr
               ));
      end
    end
  endtask

  // End-of-case checks of the model itself
  task automatic final_check();
    if (num_order_regions == 0) return;
    $display("%s: %0d reads checked against unacknowledged writes in order regions", NAME,
             order_reads);
    if (order_reads == 0) report("no read touched an order region, so the order check saw nothing");
  endtask

  // Memory access

  function automatic logic [255:0] line_value(input addr_t addr);
    line_t line = line_t'(addr >> 5);
    return lines.exists(line) ? lines[line] : '0;
  endfunction

  task automatic commit_write(input int index);
    line_t line;
    logic [255:0] value;
    for (int beat = 0; beat <= int'(writes[index].len) && beat < BEATS; beat++) begin
      line  = line_t'((writes[index].addr >> 5) + addr_t'(beat));
      value = lines.exists(line) ? lines[line] : '0;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (writes[index].strobe[beat][i]) value[i*8+:8] = writes[index].data[beat][i*8+:8];
      end
      lines[line] = value;
    end
  endtask

  // Acceptance

  task automatic accept_read();
    read_txn_t txn;
    addr_t last;
    check_request(1'b0, i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot);
    last = burst_end(i_araddr, i_arlen);
    check_read_order(i_arid, i_araddr, last);
    txn = '0;
    txn.id = i_arid;
    txn.addr = i_araddr;
    txn.len = (i_arlen > 8'd7) ? 8'd7 : i_arlen;
    txn.resp = region_response(i_araddr, last, 1'b0);
    txn.rlast_fault = rlast_fault(i_araddr, last);
    txn.due = cycle + 64'(pick_latency());
    txn.seq = next_seq++;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (!txn.resp[1] && beat <= int'(txn.len))
        txn.data[beat] = line_value(i_araddr + addr_t'(beat * BEAT_BYTES));
    end
    reads.push_back(txn);
    ctx_reads[i_arid[5:3]]++;
    reads_accepted++;
  endtask

  task automatic accept_write_address();
    write_txn_t txn;
    check_request(1'b1, i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot);
    txn = '0;
    txn.id = i_awid;
    txn.addr = i_awaddr;
    txn.len = (i_awlen > 8'd7) ? 8'd7 : i_awlen;
    txn.resp = region_response(i_awaddr, burst_end(i_awaddr, i_awlen), 1'b1);
    txn.seq = next_seq++;
    writes.push_back(txn);
    ctx_writes[i_awid[5:3]]++;
    writes_accepted++;
  endtask

  // W beats are matched to write addresses in order, and may arrive first
  task automatic assemble_writes();
    int target;
    write_beat_t beat;
    while (write_beats.size() > 0) begin
      target = -1;
      for (int i = 0; i < writes.size(); i++) begin
        if (!writes[i].data_done) begin
          target = i;
          break;
        end
      end
      if (target < 0) break;
      beat = write_beats.pop_front();
      if (beat.last != (writes[target].beats == writes[target].len)) begin
        report($sformatf(
               "write id %h addr %h: WLAST %0d on beat %0d of %0d",
               writes[target].id,
               writes[target].addr,
               beat.last,
               writes[target].beats,
               writes[target].len + 1
               ));
      end
      writes[target].data[writes[target].beats[2:0]]   = beat.data;
      writes[target].strobe[writes[target].beats[2:0]] = beat.strobe;
      writes[target].beats++;
      if (writes[target].beats == writes[target].len + 1) begin
        writes[target].data_done = 1'b1;
        writes[target].due = cycle + 64'(pick_latency());
        if (!raw_hazard && !writes[target].resp[1]) commit_write(target);
      end
    end
  endtask

  // Response choice

  function automatic int find_read(input int unsigned seq);
    for (int i = 0; i < reads.size(); i++) if (reads[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic int find_write(input int unsigned seq);
    for (int i = 0; i < writes.size(); i++) if (writes[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic bit read_eligible(input int index);
    if (reads[index].due > cycle) return 1'b0;
    if (!reorder && index != 0) return 1'b0;
    for (int j = 0; j < index; j++) if (reads[j].id == reads[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit write_eligible(input int index);
    if (!writes[index].data_done || writes[index].due > cycle) return 1'b0;
    if (!reorder && index != 0) return 1'b0;
    for (int j = 0; j < index; j++) if (writes[j].id == writes[index].id) return 1'b0;
    return 1'b1;
  endfunction

  // An early RLAST comes on the first beat of a longer burst, a missing one on the last beat
  task automatic drive_read_beat(input int index);
    int beat = int'(reads[index].sent);
    bit last = (beat == int'(reads[index].len));
    bit rlast = last;
    if (reads[index].rlast_fault == RLAST_EARLY && beat == 0 && !last) rlast = 1'b1;
    if (reads[index].rlast_fault == RLAST_MISSING && last) rlast = 1'b0;
    r_seq = reads[index].seq;
    o_rvalid <= 1'b1;
    o_rid <= reads[index].id;
    o_rdata <= reads[index].data[beat[2:0]];
    o_rresp <= reads[index].resp;
    o_rlast <= rlast;
  endtask

  task automatic choose_read();
    int current;
    int candidates[$];
    current = r_seq_active() ? find_read(r_seq) : -1;

    // A gap can fall between two beats of one burst as well
    if (drop_rvalid()) begin
      o_rvalid <= 1'b0;
      return;
    end

    // A burst in progress keeps the channel unless interleaving is on
    if (current >= 0 && !interleave) begin
      drive_read_beat(current);
      return;
    end
    for (int i = 0; i < reads.size(); i++) begin
      if (read_eligible(i) || (reads[i].sent != 0)) candidates.push_back(i);
    end
    if (candidates.size() == 0) begin
      o_rvalid <= 1'b0;
      return;
    end
    drive_read_beat(candidates[next_random()%candidates.size()]);
  endtask

  function automatic bit r_seq_active();
    int index = find_read(r_seq);
    return index >= 0 && reads[index].sent != 0;
  endfunction

  function automatic bit write_outstanding(input logic [ID_W-1:0] id);
    foreach (writes[i]) if (writes[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  task automatic send_stray_b(input logic [ID_W-1:0] id);
    stray_b_ids.push_back(id);
  endtask

  task automatic choose_write_response();
    int candidates[$];
    int index;
    if (stray_b_ids.size() > 0) begin
      b_seq = STRAY_SEQ;
      o_bvalid <= 1'b1;
      o_bid <= stray_b_ids.pop_front();
      o_bresp <= RESP_OKAY;
      return;
    end
    for (int i = 0; i < writes.size(); i++) if (write_eligible(i)) candidates.push_back(i);
    if (candidates.size() == 0) begin
      o_bvalid <= 1'b0;
      return;
    end
    index = candidates[next_random()%candidates.size()];
    b_seq = writes[index].seq;
    o_bvalid <= 1'b1;
    o_bid <= writes[index].id;
    o_bresp <= writes[index].resp;
  endtask

  // Reset drops everything outstanding and keeps the contents
  task automatic drop_all();
    reads.delete();
    writes.delete();
    write_beats.delete();
    stray_b_ids.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_reads[c]  = 0;
      ctx_writes[c] = 0;
    end
    aw_hold = 1'b0;
    w_hold = 1'b0;
    ar_hold = 1'b0;
    ready_low_reported = 1'b0;
    o_awready <= 1'b0;
    o_wready  <= 1'b0;
    o_arready <= 1'b0;
    o_rvalid  <= 1'b0;
    o_bvalid  <= 1'b0;
  endtask

  // Valid must stay high with a stable payload until ready
  task automatic check_stability();
    logic [ID_W+ADDR_W+8+3+2+4+3-1:0] aw_now;
    logic [ID_W+ADDR_W+8+3+2+4+3-1:0] ar_now;
    logic [255+32+1:0] w_now;
    aw_now = {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot};
    ar_now = {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot};
    w_now  = {i_wdata, i_wstrb, i_wlast};
    if (aw_hold && !i_awvalid) report("AWVALID dropped before AWREADY");
    else if (aw_hold && aw_now != aw_saved) report("AW payload changed while AWVALID waited");
    if (w_hold && !i_wvalid) report("WVALID dropped before WREADY");
    else if (w_hold && w_now != w_saved) report("W payload changed while WVALID waited");
    if (ar_hold && !i_arvalid) report("ARVALID dropped before ARREADY");
    else if (ar_hold && ar_now != ar_saved) report("AR payload changed while ARVALID waited");
    aw_hold  = i_awvalid && !o_awready;
    w_hold   = i_wvalid && !o_wready;
    ar_hold  = i_arvalid && !o_arready;
    aw_saved = aw_now;
    w_saved  = w_now;
    ar_saved = ar_now;
  endtask

  // Clocked behaviour
  initial begin
    o_awready <= 1'b0;
    o_wready <= 1'b0;
    o_arready <= 1'b0;
    o_rvalid <= 1'b0;
    o_rid <= '0;
    o_rdata <= '0;
    o_rresp <= '0;
    o_rlast <= 1'b0;
    o_bvalid <= 1'b0;
    o_bid <= '0;
    o_bresp <= '0;
    forever begin
      @(posedge i_clk);
      cycle++;
      if (!i_rst_n) begin
        drop_all();
        reset_cycles_done = 1'b0;
      end else begin
        step();
        reset_cycles_done = 1'b1;
      end
    end
  end

  task automatic step();
    int index;
    bit r_free;
    bit b_free;

    check_stability();
    // The readies are registered, so they rise in the second cycle after reset
    if (ready_check && reset_cycles_done && (!i_rready || !i_bready)) begin
      if (!ready_low_reported) report("RREADY or BREADY low from the second cycle after reset");
      ready_low_reported = 1'b1;
    end else begin
      ready_low_reported = 1'b0;
    end

    // Responses retire before new requests count against the quotas
    r_free = !o_rvalid || i_rready;
    if (o_rvalid && i_rready) begin
      index = find_read(r_seq);
      if (index >= 0) begin
        if (o_rlast != (reads[index].sent == reads[index].len)) rlast_faults_sent++;
        reads[index].sent++;
        if (reads[index].sent == reads[index].len + 1) begin
          ctx_reads[reads[index].id[5:3]]--;
          reads.delete(index);
        end
      end
    end
    b_free = !o_bvalid || i_bready;
    if (o_bvalid && i_bready) begin
      index = find_write(b_seq);
      if (index >= 0) begin
        if (raw_hazard && !writes[index].resp[1]) commit_write(index);
        ctx_writes[writes[index].id[5:3]]--;
        writes.delete(index);
      end
    end

    // Requests
    if (i_arvalid && o_arready) accept_read();
    if (i_awvalid && o_awready) accept_write_address();
    if (i_wvalid && o_wready) write_beats.push_back({i_wdata, i_wstrb, i_wlast});
    assemble_writes();

    // Next responses
    if (r_free) choose_read();
    if (b_free) choose_write_response();

    // Ready outputs for the next cycle
    o_arready <= !drop_ready() && reads.size() < MAX_READS;
    o_awready <= !drop_ready() && writes.size() < MAX_WRITES;
    o_wready  <= !drop_ready() && write_beats.size() < W_BUFFER_BEATS;
  endtask

endmodule
