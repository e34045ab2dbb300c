// Self-test of the stream sink against a behavioural source
module tb_stream_sink_selftest;

  localparam int CHANNELS = 4;

  typedef struct {
    int channel;
    int index;
    int lines;
    int width;
    bit error;
    int zero_from;
    int seed;
  } strip_t;

  logic clk;
  logic rst_n;
  int errors = 0;
  string dir = "build";

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic tvalid;
  logic tready;
  logic [127:0] tdata;
  logic tuser;
  logic tlast;
  logic [1:0] tdest;
  logic grant_valid;
  logic grant_ready;
  logic [1:0] grant_channel;
  logic hdr_valid;
  logic hdr_ready;
  logic [1:0] hdr_channel;
  logic [15:0] hdr_strip;
  logic [4:0] hdr_lines;
  logic [11:0] hdr_width;
  logic hdr_error;

  assign grant_ready = rst_n;

  asw_stream_sink #(
      .NAME("sink")
  ) sink (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_tvalid       (tvalid),
      .o_tready       (tready),
      .i_tdata        (tdata),
      .i_tuser        (tuser),
      .i_tlast        (tlast),
      .i_tdest        (tdest),
      .o_grant_valid  (grant_valid),
      .i_grant_ready  (grant_ready),
      .o_grant_channel(grant_channel),
      .i_hdr_valid    (hdr_valid),
      .o_hdr_ready    (hdr_ready),
      .i_hdr_channel  (hdr_channel),
      .i_hdr_strip    (hdr_strip),
      .i_hdr_lines    (hdr_lines),
      .i_hdr_width    (hdr_width),
      .i_hdr_error    (hdr_error)
  );

  // Grants seen and used by the source, per channel. The source drives and samples on the falling
  // edge, so that it never races the sink's own sampling at the rising edge.
  int granted[CHANNELS];
  int used[CHANNELS];

  always @(negedge clk) begin
    if (!rst_n) begin
      foreach (granted[c]) granted[c] = 0;
    end else if (grant_valid && grant_ready) begin
      granted[grant_channel]++;
    end
  end

  function automatic logic [31:0] pixel(input int channel, input int index, input int line,
                                        input int x);
    return {8'(channel * 16 + index), 8'(line), 16'(x)} ^ 32'h5A5A_0000;
  endfunction

  // Expectation files

  function automatic void write_job(input int fd, input string mode, input int channel,
                                    input int strips, input int lines, input int width,
                                    input int first_index);
    $fwrite(fd, "job %s %0d\n", mode, strips);
    for (int s = 0; s < strips; s++) begin
      $fwrite(fd, "strip %0d %0d %0d 0\n", s, lines, width);
      for (int y = 0; y < lines; y++) begin
        for (int x = 0; x < width; x++) $fwrite(fd, "%h ", pixel(channel, first_index + s, y, x));
        $fwrite(fd, "\n");
      end
    end
  endfunction

  // Channel 0: 198-wide strips of 8 lines; channel 1: a cut job of 130-wide strips, then the
  // re-run; channel 3: 256-wide strips of 16 lines, two jobs.
  task automatic write_files();
    int fd;
    fd = $fopen({dir, "/stream_0.txt"}, "w");
    write_job(fd, "exact", 0, 3, 8, 198, 0);
    $fclose(fd);
    fd = $fopen({dir, "/stream_1.txt"}, "w");
    write_job(fd, "cut", 1, 4, 16, 130, 0);
    write_job(fd, "exact", 1, 2, 16, 130, 8);
    $fclose(fd);
    fd = $fopen({dir, "/stream_3.txt"}, "w");
    write_job(fd, "exact", 3, 2, 16, 256, 0);
    write_job(fd, "reset", 3, 1, 8, 64, 4);
    $fclose(fd);
  endtask

  task automatic open_files();
    sink.set_dir(dir);
    sink.open_expect(0);
    sink.open_expect(1);
    sink.open_expect(3);
  endtask

  // Source

  // Header, then the strip's beats with random gaps; fault picks one deliberate error
  task automatic send_strip(input strip_t strip, input string fault);
    int beats = (strip.width + 3) / 4;
    int x;
    logic [31:0] value;
    @(negedge clk);
    while (granted[strip.channel] == used[strip.channel]) @(negedge clk);
    used[strip.channel]++;
    hdr_valid = 1'b1;
    hdr_channel = 2'(strip.channel);
    hdr_strip = 16'(strip.index + (fault == "header" ? 1 : 0));
    hdr_lines = 5'(strip.lines);
    hdr_width = 12'(strip.width);
    hdr_error = strip.error;
    while (!hdr_ready) @(negedge clk);
    @(negedge clk);
    hdr_valid = 1'b0;
    for (int y = 0; y < strip.lines; y++) begin
      for (int b = 0; b < beats; b++) begin
        for (int p = 0; p < 4; p++) begin
          x = b * 4 + p;
          value = pixel(strip.channel, strip.seed, y, x);
          if (x >= strip.width) value = 32'h0;
          if (strip.error && x >= strip.zero_from) value = 32'h0;
          if (fault == "pixel" && y == 3 && x == 5) value ^= 32'h100;
          if (fault == "padding" && x == strip.width) value = 32'h1;
          if (fault == "mixed" && x == strip.zero_from + 1) begin
            value = pixel(strip.channel, strip.seed, y, x);
          end
          tdata[p*32+:32] = value;
        end
        tvalid = 1'b1;
        tdest = 2'(strip.channel);
        tuser = (y == 0 && b == 0) ^ (fault == "tuser" && y == 1 && b == 0);
        tlast = (b == beats - 1) ^ (fault == "tlast" && y == 2 && b == 0);
        while (!tready) @(negedge clk);
        @(negedge clk);
        tvalid = 1'b0;
        if ($urandom_range(0, 3) == 3) @(negedge clk);
      end
    end
  endtask

  // Strips of every channel in file order, channels taking turns strip by strip
  task automatic play(input string fault, input bit skip_last);
    strip_t list[$];
    strip_t strip;
    for (int s = 0; s < 3; s++) list.push_back('{0, s, 8, 198, 1'b0, 0, s});
    for (int s = 0; s < 2; s++) list.push_back('{1, s, 16, 130, 1'b0, 0, s});
    list.push_back('{1, 2, 16, 130, 1'b1, 64, 2});

    // The re-run's strips are numbered from 0 in their job
    for (int s = 0; s < 2; s++) list.push_back('{1, s, 16, 130, 1'b0, 0, s + 8});
    for (int s = 0; s < 2; s++) list.push_back('{3, s, 16, 256, 1'b0, 0, s});
    for (int i = 0; i < list.size(); i++) begin
      strip = list[i];
      if (skip_last && i == list.size() - 1) break;
      send_strip(strip, (i == 1 || (strip.error && fault == "mixed")) ? fault : "");
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic expect_count(input string what, input int baseline, input bit more);
    int after = sink.error_count;
    if (more && after == baseline) begin
      errors++;
      $error("selftest: %s was not reported", what);
    end
    if (!more && after != baseline) begin
      errors++;
      $error("selftest: %s gave %0d sink errors", what, after - baseline);
    end
    $display("selftest: %s: %0d sink errors", what, after - baseline);
  endtask

  initial begin
    string faults[$];
    int baseline;
    faults = '{"pixel", "padding", "tuser", "tlast", "header", "mixed"};
    void'($value$plusargs("workdir=%s", dir));
    tvalid = 1'b0;
    hdr_valid = 1'b0;
    tdata = '0;
    tuser = 1'b0;
    tlast = 1'b0;
    tdest = '0;
    hdr_channel = '0;
    hdr_strip = '0;
    hdr_lines = '0;
    hdr_width = '0;
    hdr_error = 1'b0;
    rst_n = 1'b0;
    foreach (used[c]) used[c] = 0;
    write_files();
    sink.set_seed(7);
    sink.set_grants(4'hF, 2);
    sink.set_backpressure(30);
    open_files();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Clean run, including a closed strip with a zero tail in the cut job
    baseline = sink.error_count;
    play("", 1'b0);
    sink.final_check();
    expect_count("clean run", baseline, 1'b0);

    // One deliberate fault a run
    sink.set_expect_errors(1'b1);
    foreach (faults[i]) begin
      open_files();
      baseline = sink.error_count;
      play(faults[i], 1'b0);
      sink.final_check();
      expect_count(faults[i], baseline, 1'b1);
    end

    // A missing strip is reported at the end
    open_files();
    baseline = sink.error_count;
    play("", 1'b1);
    sink.final_check();
    expect_count("missing strip", baseline, 1'b1);

    // A block reset drops the reset job and the open strips
    sink.set_expect_errors(1'b0);
    open_files();
    baseline = sink.error_count;
    play("", 1'b0);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    foreach (used[c]) used[c] = 0;
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    sink.final_check();
    expect_count("reset job", baseline, 1'b0);

    if (errors == 0) begin
      $display("TEST PASSED: stream_sink_selftest");
      $finish;
    end else begin
      $display("TEST FAILED: stream_sink_selftest (%0d errors)", errors);
      $fatal(1, "stream sink self-test failed");
    end
  end

endmodule
