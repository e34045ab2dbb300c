// Data stage of the gradient unit. It holds the I line buffer and the J cache
// data, two banks each by tile x parity, one half tile a word. A block starts
// once its J lines have landed and its I slots are loaded, reads up to three
// half-tile rows from each store and picks the clamped 7x7 I and 6x6 J
// windows out of them. Fill writes win the RAM port, and the reads wait.
module asw_grad_gather
  import asw_pkg::*;
  import asw_axi_pkg::*;
  import asw_flow_pkg::*;
  import asw_grad_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_block_valid,
    output logic                              o_block_pop,
    input  block_t                            i_block,
    input  logic          [ J_LINES-1:0]      i_line_busy,
    input  logic          [ I_SLOTS-1:0]      i_slot_loading,
    input  logic                              i_ifill_valid,
    input  logic                              i_ifill_bank,
    input  logic          [I_WORD_W-1:0]      i_ifill_word,
    input  beat_t                             i_ifill_data,
    input  logic                              i_jfill_valid,
    input  logic                              i_jfill_bank,
    input  logic          [J_WORD_W-1:0]      i_jfill_word,
    input  beat_t                             i_jfill_data,
    output logic                              o_window_valid,
    input  logic                              i_window_ready,
    output pixel_window_t                     o_window,
    output logic                              o_jrelease_valid,
    output logic          [         1:0][1:0] o_jrelease_need,
    output line_t         [         1:0][1:0] o_jrelease_lines,
    output logic                              o_irelease_valid,
    output slot_t                             o_irelease_slot_low,
    output slot_t                             o_irelease_slot_high,
    output logic                              o_busy
);

  typedef logic [1:0] step_t;

  logic          active_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload and weights go to the window straight from the FIFO head
  block_t        block_r;
  /* verilator lint_on UNUSEDSIGNAL */
  step_t         i_step_r;
  step_t         j_step_r;
  logic          i_capture_r;
  step_t         i_capture_step_r;
  logic          j_capture_r;
  step_t         j_capture_step_r;
  logic          window_valid_r;
  pixel_window_t window_r;

  // Start once the block's data is in place and the window register is free
  logic          lines_ready;
  logic          slots_ready;
  logic          start;
  logic          done;

  always_comb begin
    lines_ready = 1'b1;
    for (int y = 0; y < 2; y++) begin
      for (int x = 0; x < 2; x++) begin
        if (i_block.j_need[y][x] && i_line_busy[i_block.j_lines[y][x]]) lines_ready = 1'b0;
      end
    end
  end

  // Slot and step views padded to every index value, the extra entries
  // repeating the last. Step 3 means the reads are done, and the RAM address
  // must still be defined then.
  logic    [       2**SLOT_W-1:0]            slot_loading;
  i_read_t [2**$bits(step_t)-1:0][BANKS-1:0] i_read_steps;
  j_read_t [2**$bits(step_t)-1:0]            j_read_steps;

  always_comb begin
    for (int s = 0; s < 2 ** SLOT_W; s++) begin
      slot_loading[s] = i_slot_loading[view_entry(s, I_SLOTS)];
    end
    for (int step = 0; step < 2 ** $bits(step_t); step++) begin
      i_read_steps[step] = block_r.i_reads[view_entry(step, READS)];
      j_read_steps[step] = block_r.j_reads[view_entry(step, READS)];
    end
  end

  assign slots_ready = !slot_loading[i_block.slot_low] && !slot_loading[i_block.slot_high];
  assign start = !active_r && i_block_valid && lines_ready && slots_ready &&
      (!window_valid_r || i_window_ready);
  assign o_block_pop = start;

  // Reads, one half-tile row of both banks a cycle in each store
  logic             i_read;
  logic             i_skip;
  logic             j_read;
  logic             j_skip;
  logic [BANKS-1:0] j_bank_read;

  assign i_skip = active_r && i_step_r != 2'd3 && !i_read_steps[i_step_r][0].enable;
  assign i_read = active_r && i_step_r != 2'd3 && !i_skip && !i_ifill_valid;
  assign j_skip = active_r && j_step_r != 2'd3 && !j_read_steps[j_step_r].enable;
  assign j_read = active_r && j_step_r != 2'd3 && !j_skip && !i_jfill_valid;
  assign done   = active_r && i_step_r == 2'd3 && j_step_r == 2'd3 && !i_capture_r && !j_capture_r;

  always_comb begin
    for (int b = 0; b < BANKS; b++) j_bank_read[b] = j_read && block_r.j_bank_enable[b];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      i_capture_r    <= 1'b0;
      j_capture_r    <= 1'b0;
      window_valid_r <= 1'b0;
    end else begin
      if (start) active_r <= 1'b1;
      else if (done) active_r <= 1'b0;
      i_capture_r <= i_read;
      j_capture_r <= j_read;
      if (done) window_valid_r <= 1'b1;
      else if (i_window_ready) window_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      block_r  <= i_block;
      i_step_r <= '0;
      j_step_r <= '0;
    end else begin
      if (i_read || i_skip) i_step_r <= i_step_r + 1'b1;
      if (j_read || j_skip) j_step_r <= j_step_r + 1'b1;
    end
    i_capture_step_r <= i_step_r;
    j_capture_step_r <= j_step_r;
  end

  // Line buffer and J data stores
  logic [BANKS-1:0][HALF_W-1:0] i_data;
  logic [BANKS-1:0][HALF_W-1:0] j_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic i_write_here;
    logic j_write_here;

    assign i_write_here = i_ifill_valid && i_ifill_bank == b[0];
    assign j_write_here = i_jfill_valid && i_jfill_bank == b[0];

    asw_ram_1p #(
        .WORDS(I_WORDS),
        .WIDTH(HALF_W)
    ) u_i_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (i_write_here || i_read),
        .i_write     (i_write_here),
        .i_address   (i_write_here ? i_ifill_word : i_read_steps[i_step_r][b].word),
        .i_write_data(i_ifill_data),
        .o_read_data (i_data[b])
    );

    asw_ram_1p #(
        .WORDS(J_WORDS),
        .WIDTH(HALF_W)
    ) u_j_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_enable(j_write_here || j_bank_read[b]),
        .i_write(j_write_here),
        .i_address   (j_write_here ? i_jfill_word :
                          {block_r.j_lines[j_read_steps[j_step_r].y_high][block_r.j_bank_x_high[b]],
                           j_read_steps[j_step_r].half}),
        .i_write_data(i_jfill_data),
        .o_read_data(j_data[b])
    );
  end

  // Pixel of a half-tile pair: row 0 to 3, column 0 to 15 across the two banks
  function automatic luma_t pick_pixel(logic [BANKS-1:0][HALF_W-1:0] data, logic [1:0] row,
                                       logic [3:0] column);
    return data[column[3]][{row, column[2:0]}*LUMA_W+:LUMA_W];
  endfunction

  // Window assembly
  always_ff @(posedge i_clk) begin
    if (start) begin
      window_r.fx   <= i_block.fx;
      window_r.fy   <= i_block.fy;
      window_r.ctx  <= i_block.ctx;
      window_r.user <= i_block.user;
    end
    if (i_capture_r) begin
      for (int a = 0; a < I_SPAN; a++) begin
        if (block_r.i_rows[a][3:2] == i_capture_step_r) begin
          for (int b = 0; b < I_SPAN; b++) begin
            window_r.i_pixels[a][b] <=
                pick_pixel(i_data, block_r.i_rows[a][1:0], block_r.i_cols[b]);
          end
        end
      end
    end
    if (j_capture_r) begin
      for (int a = 0; a < J_SPAN; a++) begin
        if (block_r.j_rows[a][3:2] == j_capture_step_r) begin
          for (int b = 0; b < J_SPAN; b++) begin
            window_r.j_pixels[a][b] <=
                pick_pixel(j_data, block_r.j_rows[a][1:0], block_r.j_cols[b]);
          end
        end
      end
    end
  end

  assign o_window_valid       = window_valid_r;
  assign o_window             = window_r;

  // Lines and slots are released once every read has been captured
  assign o_jrelease_valid     = done;
  assign o_jrelease_need      = block_r.j_need;
  assign o_jrelease_lines     = block_r.j_lines;
  assign o_irelease_valid     = done;
  assign o_irelease_slot_low  = block_r.slot_low;
  assign o_irelease_slot_high = block_r.slot_high;
  assign o_busy               = active_r || window_valid_r;

`ifndef SYNTHESIS
  // Checks
  a_window_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_window_valid && !i_window_ready |=> o_window_valid && $stable(
      o_window
  ));

  a_lines_stay_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> !(block_r.j_need[0][0] && i_line_busy[block_r.j_lines[0][0]]));
`endif

endmodule
