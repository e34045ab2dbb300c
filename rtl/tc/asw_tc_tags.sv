// Tile cache tag stage. Each class keeps sixteen lines in flops with their tag
// (context and tile address), a count of queued uses, a filled bit and a fill
// request flag. A pass looks up its classes in one cycle, takes a line with no
// queued uses for every miss, and goes on through a register to the data stage's
// queue without waiting for its fills, so hits run ahead of the misses. The fill
// port issues the flagged lines one a cycle.
module asw_tc_tags
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_tc_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic       [    NUM_CTX-1:0]               i_stop,
    input  logic                                       i_invalidate_valid,
    input  ctx_t                                       i_invalidate_ctx,
    input  logic                                       i_lookup_valid,
    output logic                                       o_lookup_ready,
    input  tc_lookup_t                                 i_lookup,
    output logic                                       o_pass_valid,
    input  logic                                       i_pass_ready,
    output tc_pass_t                                   o_pass,
    output logic                                       o_rd_req_valid,
    input  logic                                       i_rd_req_ready,
    output mem_req_t                                   o_rd_req,
    input  logic                                       i_fill_done_valid,
    input  line_t                                      i_fill_done_line,
    input  logic                                       i_fill_done_failed,
    input  logic                                       i_release_valid,
    input  logic       [NUM_CLASSES-1:0]               i_release_used,
    input  way_t       [NUM_CLASSES-1:0]               i_release_ways,
    output logic       [NUM_CLASSES-1:0][NUM_WAYS-1:0] o_filled
);

  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [FILL_COUNT_W-1:0] fill_count_t;

  // Line state
  way_mask_t   [NUM_CLASSES-1:0]               line_valid_r;
  way_mask_t   [NUM_CLASSES-1:0]               line_filled_r;
  way_mask_t   [NUM_CLASSES-1:0]               line_wanted_r;
  ctx_t        [NUM_CLASSES-1:0][NUM_WAYS-1:0] line_ctx_r;
  tile_addr_t  [NUM_CLASSES-1:0][NUM_WAYS-1:0] line_addr_r;
  pending_t    [NUM_CLASSES-1:0][NUM_WAYS-1:0] pending_r;
  fill_count_t                                 fills_r;

  // Tag write, one cycle after the allocation
  way_mask_t   [NUM_CLASSES-1:0]               alloc_line_r;
  ctx_t                                        alloc_ctx_r;
  tile_addr_t  [NUM_CLASSES-1:0]               alloc_addr_r;
  logic        [NUM_CLASSES-1:0]               alloc_match;
  ctx_t        [NUM_CLASSES-1:0][NUM_WAYS-1:0] line_ctx;

  // Lookup
  logic                                        lookup_valid_r;
  tc_lookup_t                                  lookup_r;
  logic                                        stopped;
  way_mask_t   [NUM_CLASSES-1:0]               match;
  way_mask_t   [NUM_CLASSES-1:0]               busy;
  way_mask_t   [NUM_CLASSES-1:0]               candidate;
  way_mask_t   [NUM_CLASSES-1:0]               victim;
  way_t        [NUM_CLASSES-1:0]               victim_way;
  logic        [NUM_CLASSES-1:0]               hit;
  logic        [NUM_CLASSES-1:0]               need;
  logic        [NUM_CLASSES-1:0]               miss;
  logic        [NUM_CLASSES-1:0]               no_room;
  way_t        [NUM_CLASSES-1:0]               use_way;
  fill_count_t                                 new_fills;
  fill_count_t                                 fill_space;
  logic                                        fill_room;
  logic                                        can_commit;
  logic                                        commit;

  // Pass register
  logic                                        pass_free;
  logic                                        pass_valid_r;
  tc_pass_t                                    pass_r;

  // Per-line events
  way_mask_t   [NUM_CLASSES-1:0]               alloc_line;
  way_mask_t   [NUM_CLASSES-1:0]               use_line;
  way_mask_t   [NUM_CLASSES-1:0]               use_line_r;
  way_mask_t   [NUM_CLASSES-1:0]               counted;
  logic                                        release_valid_r;
  logic        [NUM_CLASSES-1:0]               release_used_r;
  way_t        [NUM_CLASSES-1:0]               release_ways_r;
  way_mask_t   [NUM_CLASSES-1:0]               release_line;
  way_mask_t   [NUM_CLASSES-1:0]               done_line;
  way_mask_t   [NUM_CLASSES-1:0]               drop_line;
  way_mask_t   [NUM_CLASSES-1:0]               issue_line;

  // Fill issue
  logic        [NUM_CLASSES-1:0]               wanted_class;
  logic        [NUM_CLASSES-1:0]               issue_class_grant;
  class_t                                      issue_class;
  way_mask_t                                   issue_ways;
  way_t                                        issue_way;
  logic                                        issue_load;
  logic                                        pick_valid_r;
  class_t                                      pick_class_r;
  way_t                                        pick_way_r;
  logic                                        pick_free;
  logic                                        request_load;
  logic                                        rd_req_valid_r;
  mem_req_t                                    rd_req_r;

  // Lookup register
  assign o_lookup_ready = !lookup_valid_r || commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
    end else if (o_lookup_ready) begin
      lookup_valid_r <= i_lookup_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_lookup_ready && i_lookup_valid) begin
      lookup_r <= i_lookup;
    end
  end

  // Compare and victim pick
  assign stopped = i_stop[lookup_r.ctx];

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      alloc_match[c] = alloc_ctx_r == lookup_r.ctx && alloc_addr_r[c] == lookup_r.class_addr[c];
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (alloc_line_r[c][w]) begin
          match[c][w] = line_valid_r[c][w] && alloc_match[c];
        end else begin
          match[c][w] = line_valid_r[c][w] && line_ctx_r[c][w] == lookup_r.ctx
              && line_addr_r[c][w] == lookup_r.class_addr[c];
        end
        counted[c][w] = pending_r[c][w] != '0;
        busy[c][w] = counted[c][w] || use_line_r[c][w];
      end
      hit[c] = match[c] != '0;

      // Prefer a line that holds nothing over one that may be hit again
      candidate[c] = ~busy[c] & ~line_valid_r[c];
      if (candidate[c] == '0) candidate[c] = ~busy[c];
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_victim
    asw_rr_arb #(
        .N(NUM_WAYS)
    ) u_victim_arb (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_request    (candidate[c]),
        .i_advance    (commit && miss[c]),
        .o_grant      (victim[c]),
        .o_grant_index(victim_way[c])
    );
  end

  always_comb begin
    new_fills = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      need[c] = lookup_r.used[c] && !stopped;
      miss[c] = need[c] && !hit[c];
      no_room[c] = miss[c] && victim[c] == '0;
      use_way[c] = hit[c] ? onehot_index(match[c]) : victim_way[c];
      new_fills += fill_count_t'(miss[c]);
    end
  end

  assign fill_space = fill_count_t'(MAX_FILLS) - fills_r;
  assign fill_room = new_fills <= fill_space;
  assign can_commit = lookup_valid_r && no_room == '0 && fill_room;
  assign commit = can_commit && pass_free;

  // Pass register. The push into the request FIFO comes from here rather than
  // from the hit and victim logic, because the FIFO macro's write enable has a
  // long setup. The register holds one pass while the FIFO is full.
  assign pass_free = !pass_valid_r || i_pass_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
    end else if (pass_free) begin
      pass_valid_r <= commit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      pass_r.user   <= lookup_r.user;
      pass_r.texels <= lookup_r.texels;
      pass_r.served <= lookup_r.served;
      pass_r.used   <= need;
      pass_r.ways   <= use_way;
      pass_r.last   <= lookup_r.last;
    end
  end

  assign o_pass_valid = pass_valid_r;
  assign o_pass = pass_r;

  // Fill issue: round robin over classes, lowest flagged way inside the class.
  // The pick is registered before the tag is read out for the request, because
  // arbitration and the 256-way tag mux do not fit one cycle together. The
  // picked line keeps its tag meanwhile since it has queued uses.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      wanted_class[c] = line_wanted_r[c] != '0;
    end
  end

  asw_rr_arb #(
      .N(NUM_CLASSES)
  ) u_issue_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (wanted_class),
      .i_advance    (issue_load),
      .o_grant      (issue_class_grant),
      .o_grant_index(issue_class)
  );

  assign issue_ways = line_wanted_r[issue_class];

  always_comb begin
    issue_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (issue_ways[w]) issue_way = way_t'(w);
    end
  end

  assign request_load = pick_valid_r && (!rd_req_valid_r || i_rd_req_ready);
  assign pick_free = !pick_valid_r || request_load;
  assign issue_load = wanted_class != '0 && pick_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (pick_free) begin
      pick_valid_r <= issue_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load) begin
      pick_class_r <= issue_class;
      pick_way_r   <= issue_way;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_valid_r <= 1'b0;
    end else if (request_load) begin
      rd_req_valid_r <= 1'b1;
    end else if (i_rd_req_ready) begin
      rd_req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_load) begin
      rd_req_r.ctx  <= line_ctx_r[pick_class_r][pick_way_r];
      rd_req_r.addr <= {line_addr_r[pick_class_r][pick_way_r], 8'h00};
      rd_req_r.len  <= LEN_W'(FILL_BEATS - 1);
      rd_req_r.tag  <= tag_t'({pick_class_r, pick_way_r});
    end
  end

  assign o_rd_req_valid = rd_req_valid_r;
  assign o_rd_req = rd_req_r;

  // Line events. Releases are registered on the way in, so a line stays busy
  // for a cycle after the data stage has finished with it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= i_release_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release_valid) begin
      release_used_r <= i_release_used;
      release_ways_r <= i_release_ways;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        alloc_line[c][w] = commit && miss[c] && victim[c][w];
        use_line[c][w] = commit && need[c] && (match[c][w] || (miss[c] && victim[c][w]));
        release_line[c][w] = release_valid_r && release_used_r[c] && release_ways_r[c] == way_t'(w);
        done_line[c][w] = i_fill_done_valid && i_fill_done_line == line_t'({class_t'(c), way_t'(w)});
        line_ctx[c][w] = alloc_line_r[c][w] ? alloc_ctx_r : line_ctx_r[c][w];
        drop_line[c][w] = (i_invalidate_valid && line_ctx[c][w] == i_invalidate_ctx)
            || i_stop[line_ctx[c][w]];
        issue_line[c][w] = issue_load && issue_class == class_t'(c) && issue_way == way_t'(w);
      end
    end
  end

  // Line state update. An allocation wins over an invalidate in the same cycle,
  // because its fill is issued later and so already sees the new contents. Uses
  // are counted a cycle after the commit, to keep the counters' adders off the
  // lookup path, and busy covers them in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r  <= '0;
      line_filled_r <= '0;
      line_wanted_r <= '0;
      pending_r     <= '0;
      use_line_r    <= '0;
    end else begin
      use_line_r <= use_line;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (alloc_line[c][w]) begin
            line_valid_r[c][w] <= 1'b1;
          end else if ((done_line[c][w] && i_fill_done_failed) || drop_line[c][w]) begin
            line_valid_r[c][w] <= 1'b0;
          end

          if (alloc_line[c][w]) begin
            line_filled_r[c][w] <= 1'b0;
          end else if (done_line[c][w]) begin
            line_filled_r[c][w] <= 1'b1;
          end

          if (alloc_line[c][w]) begin
            line_wanted_r[c][w] <= 1'b1;
          end else if (issue_line[c][w]) begin
            line_wanted_r[c][w] <= 1'b0;
          end

          if (use_line_r[c][w] && !release_line[c][w]) begin
            pending_r[c][w] <= pending_r[c][w] + 1'b1;
          end else if (release_line[c][w] && !use_line_r[c][w]) begin
            pending_r[c][w] <= pending_r[c][w] - 1'b1;
          end
        end
      end
    end
  end

  // Tag write. The tags are written a cycle after the commit, from registered
  // copies, because the commit would otherwise enable some 13,000 flops. The
  // compare and the drop check take the new tag from the copies in between, and
  // a fill request reads the tag two cycles after the allocation at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_line_r <= '0;
    end else begin
      alloc_line_r <= alloc_line;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_ctx_r  <= lookup_r.ctx;
    alloc_addr_r <= lookup_r.class_addr;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (alloc_line_r[c][w]) begin
          line_ctx_r[c][w]  <= alloc_ctx_r;
          line_addr_r[c][w] <= alloc_addr_r[c];
        end
      end
    end
  end

  // Fills between allocation and the write of their last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fills_r <= '0;
    end else begin
      fills_r <= fills_r + (commit ? new_fills : '0) - fill_count_t'(i_fill_done_valid);
    end
  end

  assign o_filled = line_filled_r;

`ifndef SYNTHESIS
  // Checks
  logic multiple_match;
  logic [NUM_CLASSES-1:0][NUM_WAYS-1:0] pending_full;

  always_comb begin
    multiple_match = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!$onehot0(match[c])) multiple_match = 1'b1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        pending_full[c][w] = pending_r[c][w] == '1;
      end
    end
  end

  a_pending_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_line & ~counted) == '0);

  a_pending_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (use_line_r & pending_full) == '0);

  a_no_replace_with_pending_uses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_line & busy) == '0);

  a_fills_in_flight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fills_r) <= MAX_FILLS);

  a_fill_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (done_line & (line_filled_r | line_wanted_r | ~busy)) == '0);

  a_issue_has_uses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue_line & ~busy) == '0);

  a_tags_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_valid_r |-> !multiple_match);

  a_picked_line_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> busy[pick_class_r][pick_way_r] && !line_filled_r[pick_class_r][pick_way_r]);

  a_tag_written_before_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> !alloc_line_r[pick_class_r][pick_way_r]);

  a_issue_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_load |-> issue_class_grant[issue_class] && issue_ways != '0);

  a_pass_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(
      o_pass
  ));

  a_rd_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));
`endif

endmodule
