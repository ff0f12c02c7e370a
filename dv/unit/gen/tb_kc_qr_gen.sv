module tb_kc_qr_gen;
  import kc_pkg::*;
  import kc_qr_pkg::*;

  localparam int Latency = QrGenOutAt;
  localparam int RandomOps = 40000;
  localparam longint ElemMax = (64'sd1 <<< (QrElemW - 1)) - 1;
  localparam longint ElemMin = -(64'sd1 <<< (QrElemW - 1));
  localparam longint CsMax = (64'sd1 <<< (QrCsW - 1)) - 1;
  localparam longint CsMin = -(64'sd1 <<< (QrCsW - 1));
  localparam longint RootMax = (64'sd1 <<< (QrElemW - 1)) - 1;
  localparam real CsScale = 4194304.0;

  // y is truncated from a converged Newton step, which leaves less than one LSB plus about 2^-10
  // LSB of residual error. c and s are p * y and q * y rounded at 2^22, so each is within half an
  // LSB of that rounding plus 2^22 times the relative error of y, which is below 1.01 / 2^22
  // because y is at least 2^22.
  localparam real YBound = 1.01;
  localparam real CsBound = 1.51;
  // RN rounds SQ to an integer, and SQ comes from a 16-bit mantissa that is itself rounded, so RN
  // is within half an LSB plus 2^-15 of sqrt(RS) relative.
  localparam real RootRelBound = 1.0 / 32768.0;

  typedef struct {
    kc_qr_op_e op;
    longint p;
    longint q;
    longint unsigned res_sum;
    longint issued;
  } expect_t;

  typedef struct {
    longint y;
    int h;
    longint sq;
    int k;
    longint mant;
    int length;
    bit overflow;
  } rsqrt_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic issue_valid;
  kc_qr_issue_t issue;
  logic signed [QrElemW-1:0] diag, ctx_elem;
  logic [QrResW-1:0] res_sum;
  logic gen_valid;
  kc_qr_gen_t gen;
  kc_qr_cs_t [QrNumLanes-1:0] lane_cs;

  // operands of the op issued in the previous cycle
  logic next_valid = 1'b0;
  logic signed [QrElemW-1:0] next_diag, next_ctx_elem;
  logic [QrResW-1:0] next_res_sum;

  expect_t pending[$];
  longint cycle = 0;
  int sent = 0;
  int checked = 0;
  int rotates = 0;
  int recips = 0;
  int roots = 0;
  int others = 0;
  int back_to_back = 0;
  int pre_shifted = 0;
  int below_limit = 0;
  int odd_length = 0;
  int even_length = 0;
  int overflow_cases = 0;
  int root_zero = 0;
  int root_left = 0;
  int root_right = 0;
  int root_clipped = 0;
  real worst_cs = 0.0;
  real worst_y = 0.0;
  real worst_root = 0.0;

  always #5 clk_i = ~clk_i;

  logic [QrPipeDepth:1] pipe_valid;
  kc_qr_issue_t [QrPipeDepth:1] pipe;

  kc_qr_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid),
      .issue_i      (issue),
      .pipe_valid_o (pipe_valid),
      .pipe_o       (pipe)
  );

  kc_qr_gen dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pipe_valid_i (pipe_valid),
      .pipe_i       (pipe),
      .diag_i       (diag),
      .ctx_elem_i   (ctx_elem),
      .res_sum_i    (res_sum),
      .gen_valid_o  (gen_valid),
      .gen_o        (gen),
      .lane_cs_o    (lane_cs)
  );

  always @(posedge clk_i) begin
    if (next_valid) begin
      diag <= next_diag;
      ctx_elem <= next_ctx_elem;
      res_sum <= next_res_sum;
    end else begin
      diag <= 'x;
      ctx_elem <= 'x;
      res_sum <= 'x;
    end
  end

  // reference of the integer steps
  function automatic int bit_length(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function automatic longint seed_of(longint unsigned mant);
    real index = real'(mant >> 9);
    return longint'($floor(1024.0 * $sqrt(128.0 / (index + 0.5)) + 0.5));
  endfunction

  function automatic rsqrt_t spec_rsqrt(longint unsigned d);
    rsqrt_t r;
    longint unsigned x;
    longint e_mant, y0, t0, y1, t1, y2, rcp, big_d, t;
    logic [127:0] triple;
    r.k = 0;
    while ((d >> r.k) >= (64'd1 << 48)) r.k += 2;
    x = d >> r.k;
    r.length = bit_length(x);
    e_mant = (r.length % 2 == 0) ? r.length - 16 : r.length - 15;
    if (e_mant <= 0) r.mant = x << -e_mant;
    else r.mant = (x + (64'd1 << (e_mant - 1))) >> e_mant;
    r.overflow = r.mant == 64'd1 << 16;
    if (r.overflow) begin
      r.mant = 64'd1 << 14;
      e_mant += 2;
    end
    r.h = int'(e_mant / 2) + r.k / 2;
    y0  = seed_of(r.mant);
    t0  = (r.mant * y0 * y0) >>> 16;
    y1  = (y0 * ((64'sd3 <<< 20) - t0)) >>> 15;
    t1  = (r.mant * ((y1 * y1) >>> 2)) >>> 16;
    y2  = (y1 * ((64'sd3 <<< 30) - t1)) >>> 19;
    rcp = (y2 + 1024) >>> 11;
    if (rcp > 262143) rcp = 262143;
    r.sq = (r.mant * y2 + (64'sd1 <<< 25)) >>> 26;
    if (r.sq > 262143) r.sq = 262143;
    if (2 * r.h <= 16) big_d = d << (16 - 2 * r.h);
    else big_d = d >> (2 * r.h - 16);
    triple = 128'(big_d) * 128'(rcp) * 128'(rcp);
    t = longint'(triple >> 36);
    r.y = (rcp * ((64'sd3 <<< 30) - t)) >>> 26;
    return r;
  endfunction

  function automatic longint clip(longint value, longint low, longint high, ref bit clipped);
    if (value > high) begin
      clipped = 1'b1;
      return high;
    end
    if (value < low) begin
      clipped = 1'b1;
      return low;
    end
    return value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real max_real(real a, real b);
    return (a > b) ? a : b;
  endfunction

  // checks of one result
  task automatic check_result(expect_t item);
    rsqrt_t r;
    longint unsigned d;
    longint c, s, root;
    bit sat;
    real exact_root, y_exact, c_exact, s_exact, error;

    checked++;
    if (cycle - item.issued != Latency)
      $error("op %s: latency %0d, expected %0d", item.op.name(), cycle - item.issued, Latency);
    if ($isunknown(gen)) $error("op %s: unknown result %h", item.op.name(), gen);

    if (item.op == QrRoot) begin
      roots++;
      sat = 1'b0;
      if (item.res_sum == 0) begin
        root_zero++;
        root = 0;
      end else begin
        r = spec_rsqrt(item.res_sum);
        if (r.h >= 10) begin
          root_left++;
          root = (r.sq <<< (r.h - 10));
          root = clip(root, 0, RootMax, sat);
          if (sat) root_clipped++;
        end else begin
          root_right++;
          root = (r.sq + (64'sd1 <<< (9 - r.h))) >>> (10 - r.h);
        end
        if (!sat) begin
          exact_root = $sqrt(real'(item.res_sum));
          error = abs_real(real'(gen.root) - exact_root);
          worst_root = max_real(worst_root, (error - 0.5) / exact_root);
          if (error > 0.5 + RootRelBound * exact_root)
            $error("RS %0d: RN %0d, sqrt %f", item.res_sum, gen.root, exact_root);
        end
      end
      if (gen.root !== QrElemW'(root) || gen.sat !== sat)
        $error(
            "RS %0d: RN %0d sat %0b, expected %0d %0b", item.res_sum, gen.root, gen.sat, root, sat
        );
      return;
    end

    d = longint'(item.p * item.p + item.q * item.q);
    r = spec_rsqrt(d);
    if (r.k != 0) pre_shifted++;
    // kc_rsqrt takes values below 2^47, so these are pre-shifted by the design but not here
    if (d >= (64'd1 << 47) && d < (64'd1 << 48)) below_limit++;
    if (r.length % 2 == 1) odd_length++;
    else even_length++;
    if (r.overflow) overflow_cases++;

    // bit exact against the specification
    if (gen.y !== QrYW'(r.y) || gen.half_exp !== HalfExpW'(r.h))
      $error("d %0d: y %0d h %0d, expected %0d %0d", d, gen.y, gen.half_exp, r.y, r.h);
    if (gen.root !== '0) $error("d %0d: root %0d on a %s", d, gen.root, item.op.name());

    // y against 1/sqrt(d)
    y_exact = (2.0 ** (30 + r.h)) / $sqrt(real'(d));
    error   = abs_real(real'(gen.y) - y_exact);
    worst_y = max_real(worst_y, error);
    if (error > YBound) $error("d %0d: y %0d, exact %f", d, gen.y, y_exact);

    if (item.op == QrRecip) begin
      recips++;
      if (gen.sat !== 1'b0) $error("d %0d: sat on a reciprocal", d);
      return;
    end

    rotates++;
    sat = 1'b0;
    c   = clip((item.p * r.y + (64'sd1 <<< (7 + r.h))) >>> (8 + r.h), CsMin, CsMax, sat);
    s   = clip((item.q * r.y + (64'sd1 <<< (7 + r.h))) >>> (8 + r.h), CsMin, CsMax, sat);
    if (gen.c !== QrCsW'(c) || gen.s !== QrCsW'(s) || gen.sat !== sat)
      $error(
          "p %0d q %0d: c %0d s %0d sat %0b, expected %0d %0d %0b",
          item.p,
          item.q,
          gen.c,
          gen.s,
          gen.sat,
          c,
          s,
          sat
      );

    // against float64
    c_exact = CsScale * real'(item.p) / $sqrt(real'(d));
    s_exact = CsScale * real'(item.q) / $sqrt(real'(d));
    error = max_real(abs_real(real'(gen.c) - c_exact), abs_real(real'(gen.s) - s_exact));
    worst_cs = max_real(worst_cs, error);
    if (error > CsBound)
      $error(
          "p %0d q %0d: c %0d s %0d, exact %f %f", item.p, item.q, gen.c, gen.s, c_exact, s_exact
      );
  endtask

  // scoreboard
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (gen_valid === 1'b1) begin
        if (pending.size() == 0) $error("result without an op");
        else check_result(pending.pop_front());
      end else if (gen_valid !== 1'b0) begin
        $error("unknown gen_valid_o");
      end
      if (pending.size() > 0 && cycle - pending[0].issued > Latency)
        $error("op %s: no result after %0d cycles", pending[0].op.name(), Latency);
      if (issue_valid && issue.op inside {QrRotate, QrRecip, QrRoot}) begin
        if (pending.size() > 0 && pending[$].issued == cycle - 1) back_to_back++;
        pending.push_back('{op: issue.op, p: next_diag,
                          q: (issue.op == QrRotate) ? next_ctx_elem : 0, res_sum: next_res_sum,
                          issued: cycle});
      end
    end
    cycle <= cycle + 1;
  end

  // stimulus
  task automatic send(kc_qr_op_e op, longint p, longint q, longint unsigned rs);
    issue_valid <= 1'b1;
    issue <= kc_qr_issue_t'($urandom);
    issue.op <= op;
    next_valid <= 1'b1;
    next_diag <= QrElemW'(p);
    next_ctx_elem <= QrElemW'(q);
    next_res_sum <= QrResW'(rs);
    @(posedge clk_i);
    issue_valid <= 1'b0;
    issue <= 'x;
    next_valid <= 1'b0;
    sent++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  function automatic longint random_bits(int length);
    longint value = {$urandom, $urandom};
    if (length >= 64) return value;
    return value & ((64'sd1 <<< length) - 1);
  endfunction

  // p in 1 to 2^27 - 1 with a random length
  function automatic longint random_p();
    int length = $urandom_range(QrElemW - 1, 1);
    return random_bits(length - 1) | (64'sd1 <<< (length - 1));
  endfunction

  // q in -2^27 to 2^27 - 1, never zero
  function automatic longint random_q();
    int length = $urandom_range(QrElemW - 1, 1);
    longint value = random_bits(length - 1) | (64'sd1 <<< (length - 1));
    if ($urandom_range(1, 0) == 1) value = -value;
    if ($urandom_range(200, 0) == 0) value = ElemMin;
    return value;
  endfunction

  function automatic longint isqrt(longint unsigned value);
    longint root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // p and q whose d rounds its mantissa up to 2^16, for a given even bit length
  task automatic send_overflow(int length);
    longint unsigned target, low;
    longint p, q, d;
    int exponent = length - 16;
    target = (64'd1 << length) - (64'd1 << (exponent - 2));
    low = (64'd1 << length) - (64'd1 << (exponent - 1));
    for (int attempt = 0; attempt < 64; attempt++) begin
      p = 1 + longint'($urandom) % isqrt(target / 2);
      q = isqrt(target - p * p);
      d = p * p + q * q;
      if (p <= ElemMax && q <= ElemMax && d >= low && d < (64'd1 << length)) begin
        send(QrRotate, p, ($urandom_range(1, 0) == 1) ? -q : q, 0);
        return;
      end
    end
  endtask

  longint edge_values[] = '{1, 2, 3, 255, 46341, 1 << 20, ElemMax};
  kc_qr_op_e other_ops[] = '{QrMove, QrZeroRow, QrLoad, QrExp, QrBack, QrWbRow, QrWbX};

  initial begin
    issue_valid = 1'b0;
    issue = 'x;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    idle(2);

    // edge operands
    foreach (edge_values[i]) begin
      automatic longint p = edge_values[i];
      send(QrRotate, p, 1, 0);
      send(QrRotate, p, -1, 0);
      send(QrRotate, p, p, 0);
      send(QrRotate, p, -p, 0);
      send(QrRotate, p, ElemMax, 0);
      send(QrRotate, p, ElemMin, 0);
      send(QrRotate, 1, p, 0);
      send(QrRecip, p, random_q(), 0);
      idle($urandom_range(3, 0));
    end

    // every bit length of d, and mantissas that round up to 2^16
    for (int length = 1; length < 2 * (QrElemW - 1); length++) begin
      automatic longint p = isqrt(64'd1 << (length - 1));
      send(QrRotate, p, 1, 0);
      send(QrRotate, p, -1, 0);
    end
    for (int length = 18; length <= 55; length += 2) begin
      repeat (4) send_overflow(length);
    end
    for (int n = 1; n < QrElemW; n++) begin
      send(QrRecip, (64'sd1 <<< n) - 1, 0, 0);
      send(QrRecip, 64'sd1 <<< (n - 1), 0, 0);
    end

    // residual roots over every length, the clip and zero
    send(QrRoot, 0, 0, 0);
    for (int length = 1; length <= QrResW; length++) begin
      send(QrRoot, 0, 0, (64'd1 << (length - 1)));
      send(QrRoot, 0, 0, (64'd1 << length) - 1);
      send(QrRoot, 0, 0, random_bits(length - 1) | (64'd1 << (length - 1)));
    end
    send(QrRoot, 0, 0, (ElemMax + 1) * (ElemMax + 1) - 1);
    send(QrRoot, 0, 0, ElemMax * ElemMax);
    idle(Latency + 2);

    // random mix, back to back and with gaps, other ops in between
    for (int i = 0; i < RandomOps; i++) begin
      automatic int pick = $urandom_range(99, 0);
      if (pick < 70) begin
        send(QrRotate, random_p(), random_q(), 0);
      end else if (pick < 80) begin
        send(QrRecip, random_p(), 0, 0);
      end else if (pick < 90) begin
        automatic int length = $urandom_range(QrResW, 0);
        send(QrRoot, 0, 0, (length == 0) ? 0 : random_bits(length - 1) | (64'd1 << (length - 1)));
      end else begin
        send(other_ops[$urandom_range(other_ops.size()-1, 0)], random_p(), random_q(), random_bits(
             QrResW));
        others++;
      end
      if ($urandom_range(7, 0) == 0) idle($urandom_range(4, 1));
    end
    idle(Latency + 2);

    if (pending.size() != 0) $error("%0d ops without a result", pending.size());
    if (pre_shifted == 0 || below_limit == 0 || overflow_cases == 0 || odd_length == 0 ||
        even_length == 0)
      $error(
          "normalization cases missed: pre-shift %0d, 2^47 to 2^48 %0d, round-up %0d",
          pre_shifted,
          below_limit,
          overflow_cases
      );
    if (root_zero == 0 || root_left == 0 || root_right == 0 || root_clipped == 0)
      $error(
          "root cases missed: zero %0d, left %0d, right %0d, clipped %0d",
          root_zero,
          root_left,
          root_right,
          root_clipped
      );
    if (back_to_back == 0) $error("no back-to-back ops");
    $display("checked %0d of %0d: %0d rotate, %0d recip, %0d root, %0d other ops, %0d back to back",
             checked, sent - others, rotates, recips, roots, others, back_to_back);
    $display("pre-shifted %0d, from 2^47 to 2^48 %0d, round-up %0d, odd %0d, even %0d",
             pre_shifted, below_limit, overflow_cases, odd_length, even_length);
    $display("root: zero %0d, h >= 10 %0d, h < 10 %0d, clipped %0d", root_zero, root_left,
             root_right, root_clipped);
    $display("worst |c - c_exact|, |s - s_exact| %f LSB (bound %f)", worst_cs, CsBound);
    $display("worst |y - 2^(30+h)/sqrt(d)| %f LSB (bound %f)", worst_y, YBound);
    $display("worst (|RN - sqrt(RS)| - 0.5) / sqrt(RS) %e (bound %e)", worst_root, RootRelBound);
    $finish;
  end

endmodule
