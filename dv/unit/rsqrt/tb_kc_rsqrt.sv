module tb_kc_rsqrt;
  import kc_pkg::*;

  localparam int Latency = 10;
  localparam int RandomPerLength = 200;
  localparam int MaxBitLength = 47;
  localparam real Ulp = 1.0;

  typedef struct {
    longint unsigned pivot;
    logic [SlotW+IdxW-1:0] tag;
    longint issued;
  } expect_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic in_valid;
  kc_pivot_t in_pivot;
  logic out_valid;
  kc_root_t out_root;

  expect_t pending[$];
  longint cycle = 0;
  logic [SlotW+IdxW-1:0] next_tag = '0;
  int sent = 0;
  int checked = 0;
  int overflow_cases = 0;
  int recip_limit_cases = 0;
  int back_to_back = 0;
  int inexact = 0;
  real worst_recip = 0.0;
  real worst_root = 0.0;
  real worst_recip_pivot = 0.0;
  real worst_root_pivot = 0.0;

  always #5 clk_i = ~clk_i;

  kc_rsqrt dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_i       (in_pivot),
      .out_valid_o(out_valid),
      .out_o      (out_root)
  );

  // reference normalization
  function automatic int bit_length(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function automatic void normalize(input longint unsigned pivot, output longint unsigned mant,
                                    output int exponent, output bit overflow);
    int length = bit_length(pivot);
    exponent = (length % 2 == 0) ? length - 16 : length - 15;
    if (exponent <= 0) mant = pivot << -exponent;
    else mant = (pivot + (64'd1 << (exponent - 1))) >> exponent;
    overflow = (mant == 64'd1 << 16);
    if (overflow) begin
      mant = 64'd1 << 14;
      exponent += 2;
    end
  endfunction

  // integer steps of the specification, with the seed table computed here
  function automatic longint seed_of(longint unsigned mant);
    real index = real'(mant >> 9);
    return longint'($floor(1024.0 * $sqrt(128.0 / (index + 0.5)) + 0.5));
  endfunction

  function automatic void newton(input longint unsigned mant, output longint recip,
                                 output longint root);
    longint y0, t0, y1, t1, y2;
    y0 = seed_of(mant);
    t0 = (longint'(mant) * y0 * y0) >>> 16;
    y1 = (y0 * ((64'sd3 <<< 20) - t0)) >>> 15;
    t1 = (longint'(mant) * ((y1 * y1) >>> 2)) >>> 16;
    y2 = (y1 * ((64'sd3 <<< 30) - t1)) >>> 19;
    recip = (y2 + 1024) >>> 11;
    if (recip > 262143) recip = 262143;
    root = (longint'(mant) * y2 + (64'sd1 <<< 25)) >>> 26;
    if (root > 262143) root = 262143;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real max_real(real a, real b);
    return (a > b) ? a : b;
  endfunction

  // checks of one result
  task automatic check_result(expect_t item);
    longint unsigned mant;
    int exponent;
    bit overflow;
    real fraction, exact_fraction, recip_ref, root_ref, recip_err, root_err;
    real recip_bound, root_bound, recip_exact, root_exact;
    longint recip_spec, root_spec;

    normalize(item.pivot, mant, exponent, overflow);
    if (overflow) overflow_cases++;
    checked++;

    if ({out_root.slot, out_root.col} !== item.tag)
      $error("result out of order: tag %0h, expected %0h", {out_root.slot, out_root.col}, item.tag);
    if (cycle - item.issued != Latency)
      $error("pivot %0d: latency %0d, expected %0d", item.pivot, cycle - item.issued, Latency);
    if ($isunknown(out_root)) $error("pivot %0d: unknown result %h", item.pivot, out_root);
    if (out_root.half_exp !== HalfExpW'(exponent / 2))
      $error("pivot %0d: h %0d, expected %0d", item.pivot, out_root.half_exp, exponent / 2);

    // bit exact against the specification
    newton(mant, recip_spec, root_spec);
    if (out_root.recip != RecipW'(recip_spec) || out_root.root != SqrtW'(root_spec)) begin
      $error("m %0d: RCP %0d SQ %0d, specification gives %0d %0d", mant, out_root.recip,
             out_root.root, recip_spec, root_spec);
      inexact++;
    end

    // against the normalized mantissa
    fraction  = real'(mant) / 65536.0;
    recip_ref = 131072.0 / $sqrt(fraction);
    root_ref  = 262144.0 * $sqrt(fraction);
    if (recip_ref >= 262144.0) recip_limit_cases++;
    recip_err = abs_real(real'(out_root.recip) - recip_ref);
    root_err = abs_real(real'(out_root.root) - root_ref);
    worst_recip = max_real(worst_recip, recip_err);
    worst_root = max_real(worst_root, root_err);
    if (recip_err > Ulp) $error("m %0d: RCP %0d, expected %f", mant, out_root.recip, recip_ref);
    if (root_err > Ulp) $error("m %0d: SQ %0d, expected %f", mant, out_root.root, root_ref);

    // against the pivot itself, allowing for the rounding of the mantissa
    exact_fraction = real'(item.pivot) / (2.0 ** exponent) / 65536.0;
    recip_exact = 131072.0 / $sqrt(exact_fraction);
    root_exact = 262144.0 * $sqrt(exact_fraction);
    recip_bound = Ulp + recip_exact * abs_real(fraction - exact_fraction) / exact_fraction;
    root_bound = Ulp + root_exact * abs_real(fraction - exact_fraction) / exact_fraction;
    recip_err = abs_real(real'(out_root.recip) - recip_exact);
    root_err = abs_real(real'(out_root.root) - root_exact);
    worst_recip_pivot = max_real(worst_recip_pivot, recip_err);
    worst_root_pivot = max_real(worst_root_pivot, root_err);
    if (recip_err > recip_bound)
      $error(
          "pivot %0d: RCP %0d, exact %f, bound %f",
          item.pivot,
          out_root.recip,
          recip_exact,
          recip_bound
      );
    if (root_err > root_bound)
      $error(
          "pivot %0d: SQ %0d, exact %f, bound %f", item.pivot, out_root.root, root_exact, root_bound
      );
  endtask

  // scoreboard
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (out_valid) begin
        if (pending.size() == 0) $error("result without a pivot");
        else check_result(pending.pop_front());
      end
      if (in_valid) begin
        if (pending.size() > 0 && pending[$].issued == cycle - 1) back_to_back++;
        pending.push_back('{pivot: in_pivot.value, tag: {in_pivot.slot, in_pivot.col},
                          issued: cycle});
        sent++;
      end
      if (out_valid !== 1'b1 && pending.size() > 0 && cycle - pending[0].issued > Latency)
        $error("pivot %0d: no result after %0d cycles", pending[0].pivot, Latency);
    end
    cycle <= cycle + 1;
  end

  // stimulus
  task automatic send(longint unsigned pivot);
    in_valid <= 1'b1;
    in_pivot.value <= AccW'(pivot);
    {in_pivot.slot, in_pivot.col} <= next_tag;
    next_tag <= next_tag + 1'b1;
    @(posedge clk_i);
    in_valid <= 1'b0;
    in_pivot <= 'x;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic drain();
    idle(Latency + 2);
  endtask

  function automatic longint unsigned random_of_length(int length);
    longint unsigned value = {$urandom(), $urandom()};
    longint unsigned top = 64'd1 << (length - 1);
    return top | (value & (top - 1));
  endfunction

  initial begin
    longint unsigned pivot;
    int exponent;

    in_valid = 1'b0;
    in_pivot = 'x;
    repeat (3) @(posedge clk_i);
    if (out_valid !== 1'b0) $error("output valid during reset");
    rst_ni <= 1'b1;
    idle(2);

    // every mantissa, back to back
    for (int unsigned mant = 1 << 14; mant < 1 << 16; mant++) send(mant);
    drain();
    $display("mantissa sweep: worst RCP error %f ulp, worst SQ error %f ulp", worst_recip,
             worst_root);

    // every bit length, random values with random gaps
    for (int length = 1; length <= MaxBitLength; length++) begin
      send(64'd1 << (length - 1));
      send((64'd1 << length) - 1);
      for (int i = 0; i < RandomPerLength; i++) begin
        send(random_of_length(length));
        if ($urandom_range(7) == 0) idle($urandom_range(Latency + 1, 1));
      end
    end
    drain();

    // rounding to 2^16 and just below it
    for (int length = 18; length <= MaxBitLength; length += 2) begin
      exponent = length - 16;
      pivot = (64'd1 << length) - (64'd1 << (exponent - 1));
      send(pivot);
      send(pivot - 1);
      send(pivot + 1);
    end
    drain();
    if (overflow_cases < (MaxBitLength - 16) / 2)
      $error("only %0d rounding overflows seen", overflow_cases);
    if (recip_limit_cases == 0) $error("RCP limit never reached");

    // reset with pivots in flight
    for (int i = 0; i < Latency / 2; i++) send(random_of_length(30));
    rst_ni <= 1'b0;
    idle(1);
    pending.delete();
    idle(1);
    rst_ni <= 1'b1;
    idle(Latency + 2);

    $display("pivots sent %0d, results checked %0d, back to back %0d, rounding overflows %0d",
             sent, checked, back_to_back, overflow_cases);
    $display("results differing from the specification's integer steps %0d", inexact);
    $display("worst RCP error %f ulp, worst SQ error %f ulp against the mantissa", worst_recip,
             worst_root);
    $display("worst RCP error %f, worst SQ error %f against the pivot", worst_recip_pivot,
             worst_root_pivot);
    if (pending.size() != 0) $error("%0d results missing", pending.size());
    if (checked + Latency / 2 != sent) $error("sent %0d, checked %0d", sent, checked);
    if (back_to_back < 1 << 15) $error("too few back to back pivots");
    $finish;
  end

endmodule
