// Display-side model of the strip stream with grant accounting
//
// A grant says that one whole strip fits in the channel's input FIFO. Every accepted header uses
// one, and the room comes back when the strip's last beat has arrived. The beats of a strip follow
// its header, and each line is logged for comparison.
module asw_stream_sink #(
    parameter int CHANNELS = 4,
    parameter int MAX_MESSAGES = 200,
    parameter string NAME = "stream_sink"
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_tvalid,
    output logic         o_tready,
    input  logic [127:0] i_tdata,
    input  logic         i_tuser,
    input  logic         i_tlast,
    input  logic [  1:0] i_tdest,
    output logic         o_grant_valid,
    input  logic         i_grant_ready,
    output logic [  1:0] o_grant_channel,
    input  logic         i_hdr_valid,
    output logic         o_hdr_ready,
    input  logic [  1:0] i_hdr_channel,
    input  logic [ 15:0] i_hdr_strip,
    input  logic [  4:0] i_hdr_lines,
    input  logic [ 11:0] i_hdr_width,
    input  logic         i_hdr_error
);

  typedef struct packed {
    logic [15:0] strip;
    logic [4:0]  lines;
    logic [11:0] width;
    logic        error;
  } header_t;

  int error_count = 0;
  int strips_done = 0;
  int lines_done = 0;
  longint unsigned beats = 0;
  longint unsigned cycle = 0;

  // Knobs
  int unsigned rng_state = 32'h8765_4321;
  int backpressure = 0;
  int max_grants = 1;
  logic [CHANNELS-1:0] channel_enable = '1;
  longint unsigned stall_until = 0;
  int log_fd = 0;

  // Per channel state: grants not yet used by a header, and strips granted but not yet received
  int grants[CHANNELS];
  int room_used[CHANNELS];
  header_t pending[CHANNELS][$];
  int beat_in_line[CHANNELS];
  int line_in_strip[CHANNELS];
  logic [31:0] line_pixels[CHANNELS][$];
  int grant_channel = 0;

  task automatic set_seed(input int unsigned seed);
    rng_state = (seed == 0) ? 32'h8765_4321 : seed;
  endtask

  task automatic set_backpressure(input int percent);
    backpressure = percent;
  endtask

  // Channels that get grants, and the strips that each channel's FIFO holds
  task automatic set_grants(input logic [CHANNELS-1:0] enable, input int per_channel);
    channel_enable = enable;
    max_grants = per_channel;
  endtask

  // Hold TREADY low for a number of cycles, to provoke the stream watchdog
  task automatic stall(input int cycles);
    stall_until = cycle + longint'(cycles);
  endtask

  task automatic open_log(input string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) report({"cannot open ", path});
  endtask

  task automatic close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endtask

  function automatic void report(input string message);
    error_count++;
    if (error_count <= MAX_MESSAGES) $error("%s: cycle %0d: %s", NAME, cycle, message);
    if (error_count == MAX_MESSAGES) $display("%s: further errors are counted but not shown", NAME);
  endfunction

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit drop_ready();
    if (backpressure <= 0) return 1'b0;
    return (next_random() % 100) < backpressure;
  endfunction

  // Strips still expected, for the end-of-test check
  function automatic int open_strips();
    int count = 0;
    for (int c = 0; c < CHANNELS; c++) count += pending[c].size();
    return count;
  endfunction

  function automatic int beats_per_line(input logic [11:0] width);
    return (int'(width) + 3) / 4;
  endfunction

  task automatic take_beat();
    int ch = int'(i_tdest);
    header_t header;
    int last_beat;
    if (ch >= CHANNELS || pending[ch].size() == 0) begin
      report($sformatf("beat on channel %0d without an accepted header", ch));
      return;
    end
    header = pending[ch][0];
    last_beat = beats_per_line(header.width) - 1;
    if (i_tuser != (line_in_strip[ch] == 0 && beat_in_line[ch] == 0)) begin
      report($sformatf(
             "channel %0d strip %0d line %0d beat %0d: TUSER %0d",
             ch,
             header.strip,
             line_in_strip[ch],
             beat_in_line[ch],
             i_tuser
             ));
    end
    if (i_tlast != (beat_in_line[ch] == last_beat)) begin
      report($sformatf(
             "channel %0d strip %0d line %0d beat %0d: TLAST %0d",
             ch,
             header.strip,
             line_in_strip[ch],
             beat_in_line[ch],
             i_tlast
             ));
    end
    for (int p = 0; p < 4; p++) begin
      if (beat_in_line[ch] * 4 + p < int'(header.width)) begin
        line_pixels[ch].push_back(i_tdata[p*32+:32]);
      end else if (i_tdata[p*32+:32] != 32'h0) begin
        report($sformatf(
               "channel %0d strip %0d line %0d: pixel %0d past the width is %h",
               ch,
               header.strip,
               line_in_strip[ch],
               beat_in_line[ch] * 4 + p,
               i_tdata[p*32+:32]
               ));
      end
    end
    beats++;
    if (beat_in_line[ch] < last_beat) begin
      beat_in_line[ch]++;
      return;
    end

    // Line complete
    if (log_fd != 0) begin
      $fwrite(log_fd, "%0d %0d %0d %0d", ch, header.strip, line_in_strip[ch], header.error);
      for (int i = 0; i < line_pixels[ch].size(); i++) $fwrite(log_fd, " %h", line_pixels[ch][i]);
      $fwrite(log_fd, "\n");
    end
    line_pixels[ch].delete();
    lines_done++;
    beat_in_line[ch] = 0;
    if (line_in_strip[ch] + 1 < int'(header.lines)) begin
      line_in_strip[ch]++;
      return;
    end
    line_in_strip[ch] = 0;
    void'(pending[ch].pop_front());
    room_used[ch]--;
    strips_done++;
  endtask

  task automatic reset_state();
    for (int c = 0; c < CHANNELS; c++) begin
      grants[c] = 0;
      room_used[c] = 0;
      pending[c].delete();
      beat_in_line[c]  = 0;
      line_in_strip[c] = 0;
      line_pixels[c].delete();
    end
    o_tready <= 1'b0;
    o_grant_valid <= 1'b0;
    o_hdr_ready <= 1'b0;
  endtask

  task automatic choose_grant();
    int ch;
    for (int i = 1; i <= CHANNELS; i++) begin
      ch = (grant_channel + i) % CHANNELS;
      if (channel_enable[ch] && room_used[ch] < max_grants) begin
        grant_channel = ch;
        o_grant_valid   <= 1'b1;
        o_grant_channel <= 2'(ch);
        return;
      end
    end
    o_grant_valid <= 1'b0;
  endtask

  initial begin
    o_grant_channel <= '0;
    reset_state();
    forever begin
      @(posedge i_clk);
      cycle++;
      if (!i_rst_n) begin
        reset_state();
        continue;
      end

      // Handshakes of the cycle that just ended
      if (o_grant_valid && i_grant_ready) begin
        grants[o_grant_channel]++;
        room_used[o_grant_channel]++;
      end
      if (i_hdr_valid && o_hdr_ready) begin
        if (int'(i_hdr_channel) >= CHANNELS || grants[i_hdr_channel] == 0) begin
          report($sformatf(
                 "header for channel %0d strip %0d without a grant", i_hdr_channel, i_hdr_strip));
        end else begin
          grants[i_hdr_channel]--;
          pending[i_hdr_channel].push_back({i_hdr_strip, i_hdr_lines, i_hdr_width, i_hdr_error});
        end
        if (i_hdr_lines != 5'd8 && i_hdr_lines != 5'd16) begin
          report($sformatf("header strip %0d with %0d lines", i_hdr_strip, i_hdr_lines));
        end
      end
      if (i_tvalid && o_tready) take_beat();

      // Outputs for the next cycle
      if (!(o_grant_valid && !i_grant_ready)) choose_grant();
      o_hdr_ready <= 1'b1;
      o_tready <= cycle >= stall_until && !drop_ready();
    end
  end

endmodule
