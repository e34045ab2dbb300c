// Behavioural stand-in for the AXI engine and memory on stream 0 of the command processor
// Testbench processes update queues, counters and models with blocking assignments inside clocked
// blocks, and the request tags are not needed here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module asw_cmd_tb_engine
  import asw_pkg::*;
  import asw_axi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_rd_req_valid,
    output logic     o_rd_req_ready,
    input  mem_req_t i_rd_req,
    output logic     o_rd_cpl_valid,
    output rd_cpl_t  o_rd_cpl,

    input  logic     i_wr_req_valid,
    output logic     o_wr_req_ready,
    input  mem_req_t i_wr_req,
    input  logic     i_wr_beat_valid,
    output logic     o_wr_beat_ready,
    input  wr_beat_t i_wr_beat,
    output logic     o_wr_cpl_valid,
    output wr_cpl_t  o_wr_cpl,

    output logic   [NUM_CTX-1:0] o_rd_eligible,
    output logic   [NUM_CTX-1:0] o_wr_eligible,
    output logic                 o_fault_valid,
    output fault_t               o_fault,
    output logic   [NUM_CTX-1:0] o_ctx_idle,
    input  logic   [NUM_CTX-1:0] i_stop
);

  // Knobs, set by the testbench
  int unsigned latency_min = 4;
  int unsigned latency_max = 40;
  int unsigned ready_percent = 80;
  logic [NUM_CTX-1:0] rd_eligible_mask = '1;
  logic [NUM_CTX-1:0] wr_eligible_mask = '1;
  // Chance in percent that a context's flag is dropped for one cycle
  int unsigned eligible_drop_percent = 0;
  // Chance in percent that an accepted request of a running context is bounced, as the engine
  // does with a held head of the command processor's port
  int unsigned bounce_percent = 0;
  addr_t error_low = '1;
  addr_t error_high = '0;

  // Observations for the testbench
  int unsigned cycle = 0;
  int error_count = 0;
  int unsigned reads_accepted = 0;
  int unsigned writes_accepted = 0;
  int unsigned withdrawn = 0;
  int unsigned bounced = 0;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned sent;
    int unsigned due;
    bit          error;
    bit          discard;
  } read_t;

  typedef struct {
    addr_t       addr;
    int unsigned due;
    bit          has_beat;
    wr_beat_t    beat;
    bit          error;
    bit          discard;
  } write_t;

  logic [31:0] memory[longint];
  read_t read_queue[NUM_CTX][$];
  write_t write_queue[NUM_CTX][$];
  int beat_owner[$];
  fault_t fault_queue[$];

  function automatic void fail(input string message);
    error_count++;
    $display("ERROR engine stub: %s", message);
  endfunction

  function automatic logic [31:0] read_word(input addr_t addr);
    longint index;
    index = longint'(addr) >> 2;
    return memory.exists(index) ? memory[index] : 32'd0;
  endfunction

  function automatic void write_word(input addr_t addr, input logic [31:0] value);
    memory[longint'(addr)>>2] = value;
  endfunction

  function automatic bit in_error(input addr_t addr, input int unsigned bytes);
    return addr + addr_t'(bytes) - 1 >= error_low && addr <= error_high;
  endfunction

  function automatic int unsigned latency();
    return latency_min + ($urandom % (latency_max - latency_min + 1));
  endfunction

  function automatic void clear();
    for (int c = 0; c < NUM_CTX; c++) begin
      read_queue[c].delete();
      write_queue[c].delete();
    end
    beat_owner.delete();
    fault_queue.delete();
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  // Ready and eligibility are drawn each cycle
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_req_ready  <= 1'b0;
      o_wr_req_ready  <= 1'b0;
      o_wr_beat_ready <= 1'b0;
    end else begin
      o_rd_req_ready  <= ($urandom % 100) < ready_percent;
      o_wr_req_ready  <= ($urandom % 100) < ready_percent;
      o_wr_beat_ready <= ($urandom % 100) < ready_percent;
    end
  end

  // Flags are registered, as in the engine, so that the block and the checks below see each change
  // in the same cycle
  logic [NUM_CTX-1:0] rd_eligible_last;
  logic [NUM_CTX-1:0] wr_eligible_last;
  logic               rd_waiting;
  ctx_t               rd_waiting_ctx;
  logic               wr_waiting;
  ctx_t               wr_waiting_ctx;

  always @(posedge i_clk) begin
    logic [NUM_CTX-1:0] rd_drop;
    logic [NUM_CTX-1:0] wr_drop;
    rd_drop = '0;
    wr_drop = '0;
    if (eligible_drop_percent != 0) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rd_drop[c] = ($urandom % 100) < eligible_drop_percent;
        wr_drop[c] = ($urandom % 100) < eligible_drop_percent;
      end
    end
    if (!i_rst_n) begin
      o_rd_eligible <= '0;
      o_wr_eligible <= '0;
    end else begin
      o_rd_eligible <= rd_eligible_mask & ~rd_drop;
      o_wr_eligible <= wr_eligible_mask & ~wr_drop;
    end
    rd_eligible_last <= o_rd_eligible;
    wr_eligible_last <= o_wr_eligible;
  end

  // A request is presented only for a context whose flag was high in the cycle before
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_waiting <= 1'b0;
      wr_waiting <= 1'b0;
    end else begin
      if (i_rd_req_valid && !rd_eligible_last[i_rd_req.ctx]) begin
        fail(
            $sformatf(
            "read of context %0d presented while its flag was low in the cycle before", i_rd_req.ctx
            ));
      end
      if (i_wr_req_valid && !wr_eligible_last[i_wr_req.ctx]) begin
        fail($sformatf(
             "write of context %0d presented while its flag was low in the cycle before",
             i_wr_req.ctx
             ));
      end
      if (rd_waiting && (!i_rd_req_valid || i_rd_req.ctx != rd_waiting_ctx)) withdrawn++;
      if (wr_waiting && (!i_wr_req_valid || i_wr_req.ctx != wr_waiting_ctx)) withdrawn++;
      rd_waiting <= i_rd_req_valid && !o_rd_req_ready;
      rd_waiting_ctx <= i_rd_req.ctx;
      wr_waiting <= i_wr_req_valid && !o_wr_req_ready;
      wr_waiting_ctx <= i_wr_req.ctx;
    end
  end

  // Requests, responses and completions
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_cpl_valid <= 1'b0;
      o_rd_cpl <= '0;
      o_wr_cpl_valid <= 1'b0;
      o_wr_cpl <= '0;
      o_fault_valid <= 1'b0;
      o_fault <= '0;
      o_ctx_idle <= '1;
      clear();
    end else begin
      o_rd_cpl_valid <= 1'b0;
      o_wr_cpl_valid <= 1'b0;
      o_fault_valid  <= 1'b0;

      // Read requests
      if (i_rd_req_valid && o_rd_req_ready) begin
        read_t request;
        request.addr = i_rd_req.addr;
        request.beats = int'(i_rd_req.len) + 1;
        request.sent = 0;
        request.due = cycle + latency();
        request.discard = i_stop[i_rd_req.ctx];
        if (!request.discard && ($urandom % 100) < bounce_percent) begin
          request.discard = 1'b1;
          bounced++;
        end
        request.error = !request.discard && in_error(i_rd_req.addr, request.beats * BEAT_BYTES);
        if (request.discard) begin
          request.beats = 1;
          request.due   = cycle;
        end
        if (i_rd_req.addr[4:0] != '0) fail($sformatf("read address %h not aligned", i_rd_req.addr));
        if ((i_rd_req.addr & 40'hFF) + addr_t'(request.beats * BEAT_BYTES) > 40'h100) begin
          fail($sformatf("read at %h crosses 256 bytes", i_rd_req.addr));
        end
        read_queue[i_rd_req.ctx].push_back(request);
        reads_accepted++;
      end

      // One read beat a cycle, from a random context whose head is due
      begin
        int start;
        start = int'($urandom % NUM_CTX);
        for (int k = 0; k < NUM_CTX; k++) begin
          int c;
          c = (start + k) % NUM_CTX;
          if (read_queue[c].size() != 0 && read_queue[c][0].due <= cycle) begin
            read_t   request;
            rd_cpl_t beat;
            request = read_queue[c][0];
            beat = '0;
            beat.ctx = CTX_W'(c);
            for (int w = 0; w < 8; w++) begin
              beat.data[32*w+:32] =
                  read_word(request.addr + addr_t'(request.sent * BEAT_BYTES + 4 * w));
            end
            beat.last = request.sent + 1 == request.beats;
            if (request.discard || i_stop[c]) beat.status = CPL_DISCARD;
            else if (request.error) beat.status = CPL_ERROR;
            else beat.status = CPL_OK;
            if (request.error && request.sent == 0 && !i_stop[c]) begin
              fault_queue.push_back('{ctx: CTX_W'(c), cause: FAULT_RESP_RD, addr: request.addr});
            end
            o_rd_cpl_valid <= 1'b1;
            o_rd_cpl <= beat;
            read_queue[c][0].sent++;
            if (beat.last) void'(read_queue[c].pop_front());
            break;
          end
        end
      end

      // Write requests and their beats
      if (i_wr_req_valid && o_wr_req_ready) begin
        write_t request;
        request.addr = i_wr_req.addr;
        request.due = 0;
        request.has_beat = 1'b0;
        request.beat = '0;
        request.discard = i_stop[i_wr_req.ctx];
        if (!request.discard && ($urandom % 100) < bounce_percent) begin
          request.discard = 1'b1;
          bounced++;
        end
        request.error = !request.discard && in_error(i_wr_req.addr, BEAT_BYTES);
        if (i_wr_req.len != '0) fail("fence write longer than one beat");
        write_queue[i_wr_req.ctx].push_back(request);
        beat_owner.push_back(int'(i_wr_req.ctx));
        writes_accepted++;
      end
      if (i_wr_beat_valid && o_wr_beat_ready) begin
        if (beat_owner.size() == 0) begin
          fail("write beat without a request");
        end else begin
          int c;
          c = beat_owner.pop_front();
          for (int i = 0; i < write_queue[c].size(); i++) begin
            if (!write_queue[c][i].has_beat) begin
              write_queue[c][i].has_beat = 1'b1;
              write_queue[c][i].beat = i_wr_beat;
              write_queue[c][i].due = write_queue[c][i].discard ? cycle : cycle + latency();
              break;
            end
          end
          if (!i_wr_beat.last) fail("write beat without last");
        end
      end

      // One write completion a cycle
      for (int c = 0; c < NUM_CTX; c++) begin
        if (write_queue[c].size() != 0 && write_queue[c][0].has_beat
            && write_queue[c][0].due <= cycle) begin
          write_t request;
          request = write_queue[c][0];
          o_wr_cpl_valid <= 1'b1;
          o_wr_cpl.ctx   <= CTX_W'(c);
          o_wr_cpl.tag   <= '0;
          if (request.discard || i_stop[c]) begin
            o_wr_cpl.status <= CPL_DISCARD;
          end else if (request.error) begin
            o_wr_cpl.status <= CPL_ERROR;
            fault_queue.push_back('{ctx: CTX_W'(c), cause: FAULT_RESP_WR, addr: request.addr});
          end else begin
            o_wr_cpl.status <= CPL_OK;
            for (int w = 0; w < 8; w++) begin
              for (int b = 0; b < 4; b++) begin
                if (request.beat.strobe[4*w+b]) begin
                  logic [31:0] word;
                  word = read_word(request.addr + addr_t'(4 * w));
                  word[8*b+:8] = request.beat.data[32*w+8*b+:8];
                  write_word(request.addr + addr_t'(4 * w), word);
                end
              end
            end
          end
          void'(write_queue[c].pop_front());
          break;
        end
      end

      // Faults, one a cycle
      if (fault_queue.size() != 0) begin
        o_fault_valid <= 1'b1;
        o_fault <= fault_queue.pop_front();
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        o_ctx_idle[c] <= read_queue[c].size() == 0 && write_queue[c].size() == 0;
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
