// Memory port model of the unit testbenches, in the manner of the AXI engine's
// ports. Reads complete after a random latency, in request order on each port
// or, with i_reorder, in request order per context only. Writes complete in
// order. With i_raw_hazard the written data lands in memory only with the
// write completion, so a read issued before that sees the old data. A port
// named in ORDER_CHECK reports every read that overlaps an unacknowledged
// write, which is how a unit that skips its wait for write responses shows.
module asw_unit_mem
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_unit_mem_pkg::*;
#(
    parameter int READ_PORTS = 1,
    parameter logic [READ_PORTS-1:0] ORDER_CHECK = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CTX-1:0] i_stop,

    // Settings, read at every request
    input int i_rd_latency_min,
    input int i_rd_latency_max,
    input int i_wr_latency_min,
    input int i_wr_latency_max,
    input int i_ready_percent,
    input int i_max_reads,
    input int i_max_writes,
    input bit i_reorder,
    input bit i_raw_hazard,
    input logic [READ_PORTS-1:0] i_rd_hold,
    input logic i_wr_hold,

    // Read ports
    input  logic     [READ_PORTS-1:0] i_rd_req_valid,
    output logic     [READ_PORTS-1:0] o_rd_req_ready,
    input  mem_req_t [READ_PORTS-1:0] i_rd_req,
    output logic     [READ_PORTS-1:0] o_rd_cpl_valid,
    output rd_cpl_t  [READ_PORTS-1:0] o_rd_cpl,

    // Write port
    input  logic     i_wr_req_valid,
    output logic     o_wr_req_ready,
    input  mem_req_t i_wr_req,
    input  logic     i_wr_beat_valid,
    output logic     o_wr_beat_ready,
    input  wr_beat_t i_wr_beat,
    output logic     o_wr_cpl_valid,
    output wr_cpl_t  o_wr_cpl
);

  asw_unit_mem_store store;

  typedef struct {
    mem_req_t    req;
    longint      due;
    int          beat;
    cpl_status_e status;
  } read_t;

  typedef struct {
    mem_req_t    req;
    longint      due;
    int          beats;
    cpl_status_e status;
    wr_beat_t    data[$];
  } write_t;

  longint cycle;
  read_t  reads            [READ_PORTS] [$];
  longint read_last_due    [READ_PORTS];
  write_t writes           [         $];
  write_t write_done       [         $];
  longint write_last_due;

  // Counts for the testbench's reports
  int     requests         [READ_PORTS];
  int     outstanding_peak [READ_PORTS];
  int     reads_done;
  int     writes_accepted;
  int     writes_completed;

  function automatic int outstanding_reads();
    int count = 0;
    for (int p = 0; p < READ_PORTS; p++) count += reads[p].size();
    return count;
  endfunction

  function automatic bit idle();
    return outstanding_reads() == 0 && writes.size() == 0 && write_done.size() == 0;
  endfunction

  function automatic longint pick(int low, int high);
    return longint'($urandom_range(high, low));
  endfunction

  function automatic bit burst_ok(mem_req_t req);
    return req.addr[4:0] == '0 && 32'(req.addr[7:0]) + 32 * (32'(req.len) + 1) <= 256;
  endfunction

  function automatic bit overlaps(mem_req_t first, mem_req_t second);
    longint first_low;
    longint second_low;
    first_low  = longint'(first.addr);
    second_low = longint'(second.addr);
    return first_low < second_low + 32 * (longint'(second.len) + 1)
        && second_low < first_low + 32 * (longint'(first.len) + 1);
  endfunction

  // A discarded write never lands, so it is no hazard
  function automatic bit write_pending(mem_req_t req);
    foreach (writes[k]) begin
      if (writes[k].status != CPL_DISCARD && overlaps(writes[k].req, req)) return 1'b1;
    end
    foreach (write_done[k]) begin
      if (write_done[k].status != CPL_DISCARD && overlaps(write_done[k].req, req)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ready gates, drawn each cycle with the outstanding limits
  logic [READ_PORTS-1:0] rd_gate_r;
  logic                  wr_gate_r;
  logic                  beat_gate_r;

  function automatic bit chance();
    return int'($urandom_range(99)) < i_ready_percent;
  endfunction

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_ready
    assign o_rd_req_ready[p] = rst_n && rd_gate_r[p] && !i_rd_hold[p];
  end

  assign o_wr_req_ready  = rst_n && wr_gate_r && !i_wr_hold;
  assign o_wr_beat_ready = rst_n && beat_gate_r;

  // Reads
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int p = 0; p < READ_PORTS; p++) begin
        reads[p].delete();
        read_last_due[p] = 0;
      end
      o_rd_cpl_valid <= '0;
      rd_gate_r <= '0;
    end else begin
      for (int p = 0; p < READ_PORTS; p++) begin
        int pick_index;

        if (i_rd_req_valid[p] && o_rd_req_ready[p]) begin
          read_t entry;
          entry.req = i_rd_req[p];
          entry.beat = 0;
          entry.status = store.accept_read(p, i_rd_req[p]);
          if (i_stop[i_rd_req[p].ctx]) entry.status = CPL_DISCARD;
          if (!burst_ok(i_rd_req[p])) begin
            store.error(
                $sformatf(
                "port %0d read %h len %0d breaks a burst rule", p, i_rd_req[p].addr, i_rd_req[p].len
                ));
          end
          if (ORDER_CHECK[p] && write_pending(i_rd_req[p])) begin
            store.error($sformatf(
                        "port %0d read %h len %0d overlaps an unacknowledged write",
                        p,
                        i_rd_req[p].addr,
                        i_rd_req[p].len
                        ));
          end

          // A burst that is never issued completes at once with a single beat
          if (entry.status == CPL_DISCARD) begin
            entry.req.len = '0;
            entry.due = cycle + 2;
          end else begin
            entry.due = cycle + pick(i_rd_latency_min, i_rd_latency_max);
          end
          if (!i_reorder && entry.due < read_last_due[p]) entry.due = read_last_due[p];
          read_last_due[p] = entry.due;
          reads[p].push_back(entry);
          requests[p]++;
          if (reads[p].size() > outstanding_peak[p]) outstanding_peak[p] = reads[p].size();
        end

        // Oldest burst of some context that is due, at random among contexts
        pick_index = -1;
        if (i_reorder) begin
          int candidates[$];
          logic [NUM_CTX-1:0] seen;
          candidates.delete();
          seen = '0;
          for (int k = 0; k < reads[p].size(); k++) begin
            if (!seen[reads[p][k].req.ctx] && reads[p][k].due <= cycle) candidates.push_back(k);
            seen[reads[p][k].req.ctx] = 1'b1;
          end
          if (candidates.size() > 0) pick_index = candidates[$urandom_range(candidates.size()-1)];
        end else if (reads[p].size() > 0 && reads[p][0].due <= cycle) begin
          pick_index = 0;
        end

        o_rd_cpl_valid[p] <= 1'b0;
        if (pick_index >= 0) begin
          read_t   entry;
          rd_cpl_t beat;
          entry = reads[p][pick_index];
          beat.ctx = entry.req.ctx;
          beat.tag = entry.req.tag;
          beat.last = entry.beat == int'(entry.req.len);
          beat.status = entry.status;
          if (beat.status == CPL_OK && i_stop[entry.req.ctx]) beat.status = CPL_DISCARD;
          beat.status = store.read_status(p, entry.req, entry.beat, beat.status);
          beat.data = (entry.status == CPL_DISCARD) ? '0 :
              store.read_beat(p, entry.req, entry.beat);
          o_rd_cpl[p] <= beat;
          o_rd_cpl_valid[p] <= 1'b1;
          if (beat.last) begin
            reads[p].delete(pick_index);
            reads_done++;
          end else begin
            reads[p][pick_index].beat++;
          end
        end
        rd_gate_r[p] <= chance() && (i_max_reads == 0 || reads[p].size() < i_max_reads);
      end
    end
  end

  // Writes
  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      write_done.delete();
      write_last_due = 0;
      o_wr_cpl_valid <= 1'b0;
      wr_gate_r <= 1'b0;
      beat_gate_r <= 1'b0;
    end else begin
      if (i_wr_req_valid && o_wr_req_ready) begin
        write_t entry;
        entry.req = i_wr_req;
        entry.beats = 0;
        entry.status = store.accept_write(i_wr_req);
        if (i_stop[i_wr_req.ctx]) entry.status = CPL_DISCARD;
        if (!burst_ok(i_wr_req)) begin
          store.error($sformatf("write %h len %0d breaks a burst rule", i_wr_req.addr, i_wr_req.len
                      ));
        end
        writes.push_back(entry);
        writes_accepted++;
      end

      if (i_wr_beat_valid && o_wr_beat_ready) begin
        if (writes.size() == 0) begin
          store.error("write beat without a request");
        end else begin
          if (i_wr_beat.last != (writes[0].beats == int'(writes[0].req.len))) begin
            store.error("write beat last flag out of place");
          end
          if (i_raw_hazard) begin
            writes[0].data.push_back(i_wr_beat);
          end else begin
            store.write_beat(writes[0].req, writes[0].beats, i_wr_beat, writes[0].status);
          end
          writes[0].beats++;
          if (writes[0].beats > int'(writes[0].req.len)) begin
            write_t entry;
            entry = writes.pop_front();
            entry.due = cycle + pick(i_wr_latency_min, i_wr_latency_max);
            if (entry.due < write_last_due) entry.due = write_last_due;
            write_last_due = entry.due;
            write_done.push_back(entry);
          end
        end
      end

      o_wr_cpl_valid <= 1'b0;
      if (write_done.size() > 0 && write_done[0].due <= cycle) begin
        write_t entry;
        entry = write_done.pop_front();
        entry.status = store.write_status(entry.req, entry.status);
        foreach (entry.data[b]) store.write_beat(entry.req, b, entry.data[b], entry.status);
        o_wr_cpl.ctx <= entry.req.ctx;
        o_wr_cpl.tag <= entry.req.tag;
        o_wr_cpl.status <= entry.status;
        o_wr_cpl_valid <= 1'b1;
        writes_completed++;
      end
      wr_gate_r <= chance() && (i_max_writes == 0 || writes.size() + write_done.size() < i_max_writes);
      beat_gate_r <= chance();
    end
  end

endmodule
