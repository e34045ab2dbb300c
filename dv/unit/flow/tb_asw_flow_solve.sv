// Unit test of the flow solver datapath against the Flow section's formulas
module tb_asw_flow_solve;

  import asw_flow_pkg::*;
  import asw_recip_model_pkg::*;

  // The model and the stimulus are updated in order inside edge-triggered blocks
  /* verilator lint_off BLKSEQ */

  localparam int SEED = 29;
  localparam int WINDOWS_PER_KIND = 3000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int WINDOW = 25;
  localparam string NAME = "asw_flow_solve";

  typedef struct {
    longint gxx;
    longint gxy;
    longint gyy;
    longint bx;
    longint by;
    longint vx;
    longint vy;
    longint threshold;
    int     user;
    string  kind;
    bit     has_expected;
    longint expected_x;
    longint expected_y;
    longint expected_confidence;
    bit     expected_singular;
  } case_t;

  logic                           clk;
  logic                           rst_n;
  logic                           in_valid;
  grad_result_t                   result;
  flow_vec_t                      vx;
  flow_vec_t                      vy;
  logic         [           15:0] threshold;
  logic                           out_valid;
  flow_vec_t                      out_vx;
  flow_vec_t                      out_vy;
  logic         [            7:0] out_confidence;
  logic                           out_singular;
  logic         [GRAD_USER_W-1:0] out_user;

  always #5 clk = ~clk;

  asw_flow_solve u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (in_valid),
      .i_result    (result),
      .i_vx        (vx),
      .i_vy        (vy),
      .i_threshold (threshold),
      .o_valid     (out_valid),
      .o_vx        (out_vx),
      .o_vy        (out_vy),
      .o_confidence(out_confidence),
      .o_singular  (out_singular),
      .o_user      (out_user)
  );

  // Reference arithmetic
  function automatic longint isqrt(longint value);
    longint root;
    root = longint'($sqrt(real'(value)));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic longint step(longint n, int k, longint r);
    longint a;
    a = (k >= 4) ? (n >>> (k - 4)) : (n <<< (4 - k));
    a = clamp(a, -(64'sd1 <<< 23), (64'sd1 <<< 23) - 1);
    return -((a * r + (64'sd1 <<< 23)) >>> 24);
  endfunction

  function automatic void model(input case_t c, output longint ox, output longint oy,
                                output longint confidence, output bit singular);
    longint det;
    longint lambda;
    longint mantissa;
    longint r;
    int k;
    det = c.gxx * c.gyy - c.gxy * c.gxy;
    lambda = (c.gxx + c.gyy - isqrt((c.gxx - c.gyy) * (c.gxx - c.gyy) + 4 * c.gxy * c.gxy)) >>> 1;
    singular = det <= 0 || lambda < 16 * c.threshold;
    confidence = lambda < 0 ? 0 : clamp(lambda >>> 10, 0, 255);
    ox = c.vx;
    oy = c.vy;
    if (!singular) begin
      k = 0;
      for (int bit_index = 0; bit_index < 63; bit_index++) begin
        if (det[bit_index]) k = bit_index;
      end
      mantissa = (k >= 23) ? (det >> (k - 23)) : (det << (23 - k));
      r = longint'(reciprocal(wide_t'(mantissa)));
      ox = clamp(c.vx + step(c.gyy * c.bx - c.gxy * c.by, k, r), -2048, 2047);
      oy = clamp(c.vy + step(c.gxx * c.by - c.gxy * c.bx, k, r), -2048, 2047);
    end
  endfunction

  // Sums over a 5x5 window, as the gradient unit forms them
  function automatic case_t window_case(int ix[WINDOW], int iy[WINDOW], int it[WINDOW]);
    case_t c;
    c.gxx = 0;
    c.gxy = 0;
    c.gyy = 0;
    c.bx  = 0;
    c.by  = 0;
    for (int p = 0; p < WINDOW; p++) begin
      c.gxx += ix[p] * ix[p];
      c.gxy += ix[p] * iy[p];
      c.gyy += iy[p] * iy[p];
      c.bx += ix[p] * it[p];
      c.by += iy[p] * it[p];
    end
    return c;
  endfunction

  function automatic int random_int(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic longint random_vector();
    case ($urandom_range(
        5
    ))
      0: return -2048;
      1: return 2047;
      2: return random_int(-2048, -1900);
      3: return random_int(1900, 2047);
      default: return random_int(-2048, 2047);
    endcase
  endfunction

  function automatic longint random_threshold();
    case ($urandom_range(
        4
    ))
      0: return 0;
      1: return $urandom_range(16);
      2: return $urandom_range(1024);
      3: return $urandom_range(65535);
      default: return $urandom_range(16384);
    endcase
  endfunction

  // Window kinds
  function automatic case_t make_case(int kind);
    int ix[WINDOW];
    int iy[WINDOW];
    int it[WINDOW];
    int range_g;
    int ratio_num;
    int ratio_den;
    case_t c;
    range_g   = (kind == 3) ? 3 : (($urandom_range(3) == 0) ? 255 : random_int(1, 255));
    ratio_num = random_int(-4, 4);
    ratio_den = random_int(1, 4);
    for (int p = 0; p < WINDOW; p++) begin
      ix[p] = random_int(-range_g, range_g);
      iy[p] = random_int(-range_g, range_g);
      it[p] = random_int(-1020, 255);
      case (kind)
        // Rank one: Iy follows Ix exactly, so det is zero
        1: iy[p] = clamp(ix[p] * ratio_num / ratio_den, -255, 255);
        // Near-singular: rank one but for one pixel
        2: begin
          iy[p] = clamp(ix[p] * ratio_num / ratio_den, -255, 255);
          if (p == 12) iy[p] = clamp(iy[p] + random_int(-2, 2), -255, 255);
        end
        // Extremes of the pixel range
        4: begin
          ix[p] = ($urandom_range(1) != 0) ? 255 : -255;
          iy[p] = ($urandom_range(1) != 0) ? 255 : -255;
          it[p] = ($urandom_range(1) != 0) ? 255 : -1020;
        end
        default: ;
      endcase
    end
    c = window_case(ix, iy, it);
    c.vx = random_vector();
    c.vy = random_vector();
    c.threshold = (kind == 1 || kind == 2) ? $urandom_range(2) : random_threshold();
    c.kind = $sformatf("kind %0d", kind);
    return c;
  endfunction

  case_t inputs[$];
  case_t expected[$];
  int errors;
  int cycle;
  int checked;
  int singular_count;
  int model_checked;
  int clamped_count;
  int next_user;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    result = '0;
    vx = '0;
    vy = '0;
    threshold = '0;
    errors = 0;
    cycle = 0;
    checked = 0;
    singular_count = 0;
    model_checked = 0;
    clamped_count = 0;
    next_user = 0;
  end

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Check each result against the model in order
  always @(posedge clk) begin
    case_t c;
    longint ox;
    longint oy;
    longint confidence;
    bit singular;
    cycle++;
    if (!rst_n) begin
      if (cycle > 1 && out_valid) fail("o_valid high in reset");
      expected.delete();
    end else begin
      if (in_valid) expected.push_back(inputs.pop_front());
      if (out_valid) begin
        if (expected.size() == 0) begin
          fail("result without an input");
        end else begin
          c = expected.pop_front();
          model(c, ox, oy, confidence, singular);
          if (c.has_expected) begin
            if (c.expected_x != ox || c.expected_y != oy || c.expected_confidence != confidence
                || c.expected_singular != singular)
              fail($sformatf(
                   "%s: the formulas here give %0d %0d conf %0d sing %0d",
                   c.kind,
                   ox,
                   oy,
                   confidence,
                   singular
                   ));
            ox = c.expected_x;
            oy = c.expected_y;
            confidence = c.expected_confidence;
            singular = c.expected_singular;
            model_checked++;
          end
          checked++;
          if (singular) singular_count++;
          if (!singular && (ox == -2048 || ox == 2047 || oy == -2048 || oy == 2047))
            clamped_count++;
          if (longint'(out_vx) != ox || longint'(out_vy) != oy
              || longint'(out_confidence) != confidence || out_singular != singular
              || int'(out_user) != c.user) begin
            fail($sformatf(
                 "%s G %0d %0d %0d b %0d %0d d %0d %0d thr %0d: got %0d %0d conf %0d sing %0d user %0d, expected %0d %0d conf %0d sing %0d user %0d",
                 c.kind,
                 c.gxx,
                 c.gxy,
                 c.gyy,
                 c.bx,
                 c.by,
                 c.vx,
                 c.vy,
                 c.threshold,
                 out_vx,
                 out_vy,
                 out_confidence,
                 out_singular,
                 out_user,
                 ox,
                 oy,
                 confidence,
                 singular,
                 c.user
                 ));
          end
        end
      end
    end
  end

  // Drive the input list with random gaps
  bit stimulus_seeded;
  int valid_percent;

  initial begin
    stimulus_seeded = 1'b0;
    valid_percent   = 85;
  end

  always @(negedge clk) begin
    if (!stimulus_seeded) begin
      void'($urandom(SEED + 1));
      stimulus_seeded = 1'b1;
    end
    in_valid = rst_n && inputs.size() != 0 && ($urandom_range(99) < valid_percent);
    if (in_valid) begin
      inputs[0].user = next_user;
      next_user = (next_user + 1) % (1 << GRAD_USER_W);
      result.gxx = G_DIAG_W'(inputs[0].gxx);
      result.gxy = G_CROSS_W'(inputs[0].gxy);
      result.gyy = G_DIAG_W'(inputs[0].gyy);
      result.bx = B_SUM_W'(inputs[0].bx);
      result.by = B_SUM_W'(inputs[0].by);
      result.user = GRAD_USER_W'(inputs[0].user);
      vx = FLOW_VEC_W'(inputs[0].vx);
      vy = FLOW_VEC_W'(inputs[0].vy);
      threshold = 16'(inputs[0].threshold);
    end else begin
      result = grad_result_t'({$urandom, $urandom, $urandom, $urandom});
      vx = FLOW_VEC_W'($urandom);
      vy = FLOW_VEC_W'($urandom);
      threshold = 16'($urandom);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "watchdog");
    end
  end

  // Vectors from the flow model: inputs, then the new vector, confidence and singular flag
  string case_dir;

  task automatic load_vectors(string path);
    int file;
    case_t c;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    c.kind = "model";
    c.has_expected = 1'b1;
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        c.gxx,
        c.gxy,
        c.gyy,
        c.bx,
        c.by,
        c.vx,
        c.vy,
        c.threshold,
        c.expected_x,
        c.expected_y,
        c.expected_confidence,
        c.expected_singular
    ) == 12) begin
      inputs.push_back(c);
    end
    $fclose(file);
  endtask

  task automatic drain();
    wait (inputs.size() == 0);
    while (expected.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  initial begin
    int total;
    case_t c;
    void'($urandom(SEED));

    // Directed: all zero, a diagonal G, the largest sums
    c = '{0, 0, 0, 0, 0, 100, -100, 0, 0, "zero", 0, 0, 0, 0, 0};
    inputs.push_back(c);
    c = '{65536, 0, 65536, 4096, -4096, 0, 0, 0, 0, "diagonal", 0, 0, 0, 0, 0};
    inputs.push_back(c);
    c = '{
        1625625,
        1625625,
        1625625,
        6502500,
        6502500,
        2047,
        -2048,
        0,
        0,
        "full rank one",
        0,
        0,
        0,
        0,
        0
    };
    inputs.push_back(c);
    c = '{
        1625625,
        -1625625,
        1625625,
        -6502500,
        6502500,
        -2048,
        2047,
        0,
        0,
        "full anti",
        0,
        0,
        0,
        0,
        0
    };
    inputs.push_back(c);
    c = '{1, 0, 1, 6502500, -6502500, 2047, -2048, 0, 0, "tiny det large b", 0, 0, 0, 0, 0};
    inputs.push_back(c);
    c = '{2, 1, 1, -6502500, 6502500, -2048, 2047, 0, 0, "det one", 0, 0, 0, 0, 0};
    inputs.push_back(c);
    for (int kind = 0; kind <= 4; kind++) begin
      for (int i = 0; i < WINDOWS_PER_KIND; i++) inputs.push_back(make_case(kind));
    end
    if ($value$plusargs("case=%s", case_dir)) load_vectors({case_dir, "/vectors.txt"});
    total = inputs.size();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drain();
    if (checked != total) fail($sformatf("%0d of %0d results checked", checked, total));
    $display("checked %0d windows, %0d singular, %0d clamped, %0d from the flow model", checked,
             singular_count, clamped_count, model_checked);
    if (case_dir != "" && model_checked == 0) fail("no vector from the flow model was checked");
    if (singular_count < WINDOWS_PER_KIND || clamped_count < 100)
      fail("too few singular or clamped windows");

    // Back to back, then reset with the pipeline full
    valid_percent = 100;
    for (int i = 0; i < 200; i++) inputs.push_back(make_case(i % 5));
    repeat (20) @(negedge clk);
    rst_n = 1'b0;
    inputs.delete();
    repeat (3) @(negedge clk);

    // Input in the first cycle after reset
    for (int i = 0; i < 100; i++) inputs.push_back(make_case(i % 5));
    total = checked + 100;
    rst_n = 1'b1;
    drain();
    if (checked != total) fail($sformatf("%0d of %0d results after reset", checked, total));

    if (errors == 0) begin
      $display("TEST PASSED: %s", NAME);
      $finish;
    end else begin
      $display("TEST FAILED: %s", NAME);
      $fatal(1, "%0d errors", errors);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
