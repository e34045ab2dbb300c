// Tile cache data stage. The queued passes are registered, decoded and issued in
// order once every line they use is filled: one bank cycle, or two when a bank
// holds both the top half of its own class and the bottom half of the class three
// below. The banks register the reads and fill writes of a cycle and access their
// RAMs in the next. Each bank then picks and registers the words that the texel
// lanes take from it, and a cycle later the sixteen texels are gathered from the
// banks' picks until the last pass of the request, which goes to the response
// queue and out through a skid buffer.
module asw_tc_data
  import asw_pkg::*;
  import asw_tc_pkg::*;
#(
    parameter int OUT_DEPTH = 5
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_pass_valid,
    output logic                                       o_pass_ready,
    input  tc_pass_t                                   i_pass,
    input  logic       [NUM_CLASSES-1:0][NUM_WAYS-1:0] i_filled,
    output logic                                       o_release_valid,
    output logic       [NUM_CLASSES-1:0]               o_release_used,
    output way_t       [NUM_CLASSES-1:0]               o_release_ways,
    input  logic                                       i_beat_valid,
    input  bank_t                                      i_beat_bank,
    input  row_sel_t                                   i_beat_row,
    input  bank_addr_t                                 i_beat_address,
    input  texel_row_t                                 i_beat_data,
    input  logic                                       i_beat_force,
    output logic                                       o_beat_write,
    output logic                                       o_rsp_valid,
    input  logic                                       i_rsp_ready,
    output tc_texels_t                                 o_rsp_texels,
    output logic       [  TC_USER_W-1:0]               o_rsp_user
);

  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [NUM_TEXELS-1:0] texel_mask_t;
  typedef logic [HALF_ROWS-1:0] row_mask_t;

  typedef struct packed {
    bank_t    bank;
    row_sel_t row;
    column_t  column;
  } texel_pos_t;

  // Input register
  logic                          input_valid_r;
  tc_pass_t                      pass_r;

  // Pass decode
  logic        [NUM_CLASSES-1:0] need_top;
  logic        [NUM_CLASSES-1:0] need_bottom;
  logic        [  NUM_BANKS-1:0] conflict;
  texel_mask_t                   reads;
  texel_mask_t                   late;
  texel_pos_t  [ NUM_TEXELS-1:0] position;
  row_mask_t   [  NUM_BANKS-1:0] rows_first;
  row_mask_t   [  NUM_BANKS-1:0] rows_second;
  bank_addr_t  [  NUM_BANKS-1:0] address_first;
  bank_addr_t  [  NUM_BANKS-1:0] address_second;

  // Issue stage
  logic                          issue_valid_r;
  logic                          second_r;
  logic                          two_phase_r;
  row_mask_t   [  NUM_BANKS-1:0] rows_first_r;
  row_mask_t   [  NUM_BANKS-1:0] rows_second_r;
  bank_addr_t  [  NUM_BANKS-1:0] address_first_r;
  bank_addr_t  [  NUM_BANKS-1:0] address_second_r;
  texel_mask_t                   mask_first_r;
  texel_mask_t                   mask_second_r;
  texel_pos_t  [ NUM_TEXELS-1:0] position_r;
  logic        [NUM_CLASSES-1:0] used_r;
  way_t        [NUM_CLASSES-1:0] ways_r;
  logic        [  TC_USER_W-1:0] user_r;
  logic                          last_r;
  logic                          lines_ready;
  logic                          finishing;
  logic                          final_read;
  logic                          out_room;
  logic                          issue;
  logic                          advance;
  logic                          issue_load;
  row_mask_t   [  NUM_BANKS-1:0] rows_now;
  logic                          beat_conflict;

  // Banks
  row_mask_t   [  NUM_BANKS-1:0] read_rows;
  bank_addr_t  [  NUM_BANKS-1:0] read_address;
  logic        [  NUM_BANKS-1:0] load_bank;
  logic        [  NUM_BANKS-1:0] write_bank;
  lane_picks_t [  NUM_BANKS-1:0] bank_pick;
  tc_texels_t  [  NUM_BANKS-1:0] bank_texels;

  // Access stage, while the banks hold the request
  logic                          access_valid_r;
  texel_mask_t                   access_mask_r;
  texel_pos_t  [ NUM_TEXELS-1:0] access_position_r;
  logic        [  TC_USER_W-1:0] access_user_r;
  logic                          access_final_r;

  // Pick stage, while the banks pick their words
  logic                          read_valid_r;
  texel_mask_t                   read_mask_r;
  logic        [  TC_USER_W-1:0] read_user_r;
  logic                          read_final_r;

  // Gather stage
  logic                          gather_valid_r;
  texel_mask_t                   gather_mask_r;
  logic        [  TC_USER_W-1:0] gather_user_r;
  logic                          gather_final_r;
  tc_texels_t                    gather_r;
  tc_texels_t                    merged;
  logic        [OUT_COUNT_W-1:0] out_count;
  logic                          out_ready;
  logic                          out_valid;
  logic                          skid_ready;
  tc_texels_t                    out_texels;
  logic        [  TC_USER_W-1:0] out_user;

  // Input register. It keeps the request FIFO's output mux out of the decode.
  assign o_pass_ready = !input_valid_r || issue_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r <= 1'b0;
    end else if (o_pass_ready) begin
      input_valid_r <= i_pass_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_pass_ready && i_pass_valid) begin
      pass_r <= i_pass;
    end
  end

  // Pass decode
  always_comb begin
    need_top = '0;
    need_bottom = '0;
    for (int i = 0; i < NUM_TEXELS; i++) begin
      texel_loc_t loc;
      loc = pass_r.texels[i];
      reads[i] = pass_r.served[i] && pass_r.used[loc.tile_class];
      position[i].bank = bank_of(loc.tile_class, loc.half);
      position[i].row = loc.row;
      position[i].column = loc.column;
      if (reads[i] && loc.half) need_bottom[loc.tile_class] = 1'b1;
      if (reads[i] && !loc.half) need_top[loc.tile_class] = 1'b1;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      int below;
      below = (b + NUM_BANKS - BOTTOM_SKEW) % NUM_BANKS;
      conflict[b] = need_top[b] && need_bottom[below];
      address_first[b] = need_top[b] ? {1'b0, pass_r.ways[b]} : {1'b1, pass_r.ways[below]};
      address_second[b] = {1'b1, pass_r.ways[below]};
    end

    rows_first  = '0;
    rows_second = '0;
    for (int i = 0; i < NUM_TEXELS; i++) begin
      late[i] = reads[i] && pass_r.texels[i].half && conflict[position[i].bank];
      if (reads[i] && !late[i]) rows_first[position[i].bank][position[i].row] = 1'b1;
      if (late[i]) rows_second[position[i].bank][position[i].row] = 1'b1;
    end
  end

  // Issue stage
  always_comb begin
    lines_ready = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (used_r[c] && !i_filled[c][ways_r[c]]) lines_ready = 1'b0;
    end
  end

  assign finishing = second_r || !two_phase_r;
  assign final_read = finishing && last_r;
  assign out_room = 32'(out_count) + 32'(access_valid_r && access_final_r)
      + 32'(read_valid_r && read_final_r) + 32'(gather_valid_r && gather_final_r) < OUT_DEPTH;
  assign rows_now = second_r ? rows_second_r : rows_first_r;
  assign beat_conflict = i_beat_valid && rows_now[i_beat_bank][i_beat_row];
  assign issue = issue_valid_r && lines_ready && (!final_read || out_room)
      && !(beat_conflict && i_beat_force);
  assign advance = issue && finishing;
  assign issue_load = !issue_valid_r || advance;
  assign o_beat_write = i_beat_valid && !(issue && beat_conflict);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      second_r      <= 1'b0;
    end else if (issue_load) begin
      issue_valid_r <= input_valid_r;
      second_r      <= 1'b0;
    end else if (issue) begin
      second_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load && input_valid_r) begin
      two_phase_r      <= conflict != '0;
      rows_first_r     <= rows_first;
      rows_second_r    <= rows_second;
      address_first_r  <= address_first;
      address_second_r <= address_second;
      mask_first_r     <= pass_r.served & ~late;
      mask_second_r    <= late;
      position_r       <= position;
      used_r           <= pass_r.used;
      ways_r           <= pass_r.ways;
      user_r           <= pass_r.user;
      last_r           <= pass_r.last;
    end
  end

  assign o_release_valid = advance;
  assign o_release_used  = used_r;
  assign o_release_ways  = ways_r;

  // Banks
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_rows[b] = issue ? rows_now[b] : '0;
      read_address[b] = second_r ? address_second_r[b] : address_first_r[b];
      load_bank[b] = i_beat_valid && i_beat_bank == bank_t'(b);
      write_bank[b] = o_beat_write && i_beat_bank == bank_t'(b);
      for (int i = 0; i < NUM_TEXELS; i++) begin
        bank_pick[b][i].hit = access_mask_r[i] && access_position_r[i].bank == bank_t'(b);
        bank_pick[b][i].row = access_position_r[i].row;
        bank_pick[b][i].column = access_position_r[i].column;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    asw_tc_bank u_bank (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_read_rows    (read_rows[b]),
        .i_read_address (read_address[b]),
        .i_write_load   (load_bank[b]),
        .i_write_valid  (write_bank[b]),
        .i_write_row    (i_beat_row),
        .i_write_address(i_beat_address),
        .i_write_data   (i_beat_data),
        .i_pick_load    (access_valid_r),
        .i_pick         (bank_pick[b]),
        .i_read_valid   (read_valid_r),
        .o_texels       (bank_texels[b])
    );
  end

  // Access, pick and gather stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= 1'b0;
      read_valid_r   <= 1'b0;
      gather_valid_r <= 1'b0;
    end else begin
      access_valid_r <= issue;
      read_valid_r   <= access_valid_r;
      gather_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      access_mask_r     <= second_r ? mask_second_r : mask_first_r;
      access_position_r <= position_r;
      access_user_r     <= user_r;
      access_final_r    <= final_read;
    end
    if (access_valid_r) begin
      read_mask_r  <= access_mask_r;
      read_user_r  <= access_user_r;
      read_final_r <= access_final_r;
    end
    if (read_valid_r) begin
      gather_mask_r  <= read_mask_r;
      gather_user_r  <= read_user_r;
      gather_final_r <= read_final_r;
    end
  end

  // A lane's word comes from the one bank that it hit, and the other banks give zero
  always_comb begin
    for (int i = 0; i < NUM_TEXELS; i++) begin
      texel_t word;
      word = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        word |= bank_texels[b][i];
      end
      merged[i] = gather_mask_r[i] ? word : gather_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (gather_valid_r) begin
      gather_r <= merged;
    end
  end

  asw_fifo #(
      .WIDTH($bits(tc_texels_t) + TC_USER_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (gather_valid_r && gather_final_r),
      .o_in_ready (out_ready),
      .i_in_data  ({merged, gather_user_r}),
      .o_out_valid(out_valid),
      .i_out_ready(skid_ready),
      .o_out_data ({out_texels, out_user}),
      .o_count    (out_count)
  );

  // Registered response port
  asw_skid #(
      .WIDTH($bits(tc_texels_t) + TC_USER_W)
  ) u_rsp_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (out_valid),
      .o_in_ready (skid_ready),
      .i_in_data  ({out_texels, out_user}),
      .o_out_valid(o_rsp_valid),
      .i_out_ready(i_rsp_ready),
      .o_out_data ({o_rsp_texels, o_rsp_user})
  );

`ifndef SYNTHESIS
  // Checks
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_valid_r && gather_final_r |-> out_ready);

  a_forced_beat_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid && i_beat_force |-> o_beat_write);

  a_second_phase_only_when_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_r |-> issue_valid_r && two_phase_r);

  a_second_phase_lines_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_r |-> lines_ready);
`endif

endmodule
