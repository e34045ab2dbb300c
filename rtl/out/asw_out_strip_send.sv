// Beat sender of the strip writer. Each requested burst is queued with its
// buffer, and its words are read from the buffer RAM one a cycle into a
// three-entry beat queue while it has room. The buffer is released with its
// last read, and a FIFO of burst contexts keeps each context held until the
// last beat of its burst has left.
module asw_out_strip_send
  import asw_pkg::*;
  import asw_axi_pkg::*;
#(
    parameter int NUM_BUFFERS = 8
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Only the width of each job is used, by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  warp_job_t [                      NUM_CTX-1:0] i_warp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          i_request_accept,
    input  ctx_t                                          i_request_ctx,
    input  logic      [          $clog2(NUM_BUFFERS)-1:0] i_request_buffer,
    input  logic      [                        LEN_W-1:0] i_request_len,
    input  logic                                          i_buffer_write,
    input  logic      [$clog2(NUM_BUFFERS*MAX_BEATS)-1:0] i_buffer_write_address,
    input  logic      [      BEAT_BYTES/4+AXI_DATA_W-1:0] i_buffer_write_data,
    output logic      [                  NUM_BUFFERS-1:0] o_buffer_release,
    output logic      [                      NUM_CTX-1:0] o_sender_held,
    output logic                                          o_wr_beat_valid,
    input  logic                                          i_wr_beat_ready,
    output wr_beat_t                                      o_wr_beat,
    // Read only by the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                          i_close,
    input  logic      [          $clog2(NUM_BUFFERS)-1:0] i_close_buffer,
    input  ctx_t                                          i_close_ctx,
    input  coord_t                                        i_close_x
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int PIXEL_BYTES = 4;
  localparam int WORD_PIXELS = BEAT_BYTES / PIXEL_BYTES;
  localparam int BUFFER_WORDS = MAX_BEATS;
  localparam int BUFFER_W = $clog2(NUM_BUFFERS);
  localparam int WORD_W = $clog2(BUFFER_WORDS);
  localparam int RAM_WORDS = NUM_BUFFERS * BUFFER_WORDS;
  localparam int RAM_W = WORD_PIXELS + AXI_DATA_W;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  // Bursts between their request and their last beat: one a buffer, and the
  // beats of at most four finished reads. A power of two keeps the FIFO's
  // read pointer inside its storage.
  localparam int SENDER_DEPTH = 2 ** $clog2(NUM_BUFFERS + OUT_DEPTH + 1);
  localparam int SENDER_COUNT_W = $clog2(SENDER_DEPTH + 1);

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SENDER_COUNT_W-1:0] sender_count_t;

  typedef struct packed {
    buffer_t          buffer;
    logic [LEN_W-1:0] len;
  } beat_job_t;

  // Burst queue
  // The queues hold one entry a buffer at most, so their fill levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(NUM_BUFFERS+1)-1:0] job_count;
  logic                                  job_in_ready;
  logic                                  beat_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  job_valid;
  beat_job_t                             job_head;
  beat_job_t                             job_in;
  word_t                                 read_word_r;
  logic                                  ram_read;
  logic                                  read_last;
  logic                                  in_flight_r;
  logic                                  in_flight_last_r;
  logic      [                RAM_W-1:0] ram_read_data;
  logic      [          OUT_COUNT_W-1:0] beat_queue_count;
  wr_beat_t                              beat_in;

  assign job_in = '{buffer: i_request_buffer, len: i_request_len};

  asw_fifo #(
      .WIDTH($bits(beat_job_t)),
      .DEPTH(NUM_BUFFERS)
  ) u_job_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_request_accept),
      .o_in_ready (job_in_ready),
      .i_in_data  (job_in),
      .o_out_valid(job_valid),
      .i_out_ready(ram_read && read_last),
      .o_out_data (job_head),
      .o_count    (job_count)
  );

  // Buffer reads
  assign ram_read  = job_valid && 32'(beat_queue_count) + 32'(in_flight_r) < OUT_DEPTH;
  assign read_last = read_word_r == word_t'(job_head.len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_word_r      <= '0;
      in_flight_r      <= 1'b0;
      in_flight_last_r <= 1'b0;
    end else begin
      in_flight_r      <= ram_read;
      in_flight_last_r <= ram_read && read_last;
      if (ram_read) begin
        read_word_r <= read_last ? '0 : read_word_r + 1'b1;
      end
    end
  end

  asw_ram_1r1w #(
      .WORDS(RAM_WORDS),
      .WIDTH(RAM_W)
  ) u_buffers (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_enable  (ram_read),
      .i_read_address ({job_head.buffer, read_word_r}),
      .o_read_data    (ram_read_data),
      .i_write_enable (i_buffer_write),
      .i_write_address(i_buffer_write_address),
      .i_write_data   (i_buffer_write_data)
  );

  always_comb begin
    beat_in.data = ram_read_data[AXI_DATA_W-1:0];
    beat_in.last = in_flight_last_r;
    for (int pixel = 0; pixel < WORD_PIXELS; pixel++) begin
      beat_in.strobe[pixel*PIXEL_BYTES+:PIXEL_BYTES] = {PIXEL_BYTES{ram_read_data[AXI_DATA_W+pixel]}};
    end
  end

  asw_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_beat_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (in_flight_r),
      .o_in_ready (beat_queue_ready),
      .i_in_data  (beat_in),
      .o_out_valid(o_wr_beat_valid),
      .i_out_ready(i_wr_beat_ready),
      .o_out_data (o_wr_beat),
      .o_count    (beat_queue_count)
  );

  // Contexts of the bursts from request to last beat. A discard completion
  // can arrive before the beats of its burst have left.
  logic          beat_last_taken;
  logic          sender_ready;
  logic          sender_valid;
  ctx_t          sender_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  sender_count_t sender_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  sender_count_t sender_count_r  [NUM_CTX];

  assign beat_last_taken = o_wr_beat_valid && i_wr_beat_ready && o_wr_beat.last;

  asw_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(SENDER_DEPTH)
  ) u_sender_ctx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_in_valid (i_request_accept),
      .o_in_ready (sender_ready),
      .i_in_data  (i_request_ctx),
      .o_out_valid(sender_valid),
      .i_out_ready(beat_last_taken),
      .o_out_data (sender_ctx),
      .o_count    (sender_fill)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) sender_count_r[ctx] <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        sender_count_r[ctx] <= sender_count_r[ctx]
            + sender_count_t'(i_request_accept && i_request_ctx == CTX_W'(ctx))
            - sender_count_t'(beat_last_taken && sender_ctx == CTX_W'(ctx));
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) o_sender_held[ctx] = sender_count_r[ctx] != '0;
    o_buffer_release = '0;
    if (ram_read && read_last) o_buffer_release[job_head.buffer] = 1'b1;
  end

`ifndef SYNTHESIS
  // Shadow state for the checks. A buffer is read only after its segment
  // closed and before it is taken again, so the position at the close serves.
  coord_t  buffer_x_r         [NUM_BUFFERS];
  ctx_t    buffer_ctx_r       [NUM_BUFFERS];
  buffer_t in_flight_buffer_r;
  word_t   in_flight_word_r;
  int      beats_owed_r;
  int      word_pixels_used;

  // Pixels up to the last one marked valid
  always_comb begin
    word_pixels_used = 0;
    for (int pixel = 0; pixel < WORD_PIXELS; pixel++) begin
      if (beat_in.strobe[pixel*PIXEL_BYTES]) word_pixels_used = pixel + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_owed_r <= 0;
    end else begin
      beats_owed_r <= beats_owed_r + (i_request_accept ? 32'(i_request_len) + 1 : 0)
          - ((o_wr_beat_valid && i_wr_beat_ready) ? 1 : 0);
    end
    if (i_close) begin
      buffer_x_r[i_close_buffer]   <= i_close_x;
      buffer_ctx_r[i_close_buffer] <= i_close_ctx;
    end
    in_flight_buffer_r <= job_head.buffer;
    in_flight_word_r   <= read_word_r;
  end

  // Queues
  a_job_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_accept |-> job_in_ready);

  a_beat_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r |-> beat_queue_ready);

  a_sender_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_accept |-> sender_ready);

  a_sender_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_last_taken |-> sender_valid && sender_count_r[sender_ctx] != '0);

  // Write beats
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_beat_valid && !i_wr_beat_ready
      |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_beats_follow_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_beat_valid |-> beats_owed_r > 0);

  a_strobes_on_valid_pixels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r |-> 32'(buffer_x_r[in_flight_buffer_r]) + WORD_PIXELS * 32'(in_flight_word_r)
      + word_pixels_used <= 32'(i_warp_job[buffer_ctx_r[in_flight_buffer_r]].width));
`endif

endmodule
