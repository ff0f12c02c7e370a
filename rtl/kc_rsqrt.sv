`include "kc_assert.svh"

module kc_rsqrt
  import kc_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      in_valid_i,
    input  kc_pivot_t in_i,
    output logic      out_valid_o,
    output kc_root_t  out_o
);

  localparam int unsigned NumStages = 10;

  // normalization
  localparam int unsigned NumPairs = AccW / 2;
  localparam int unsigned PairW = $clog2(NumPairs);
  localparam int unsigned NormW = MantW + 1;
  localparam logic [MantW-1:0] MantMin = MantW'(1) << (MantW - 2);
  localparam int unsigned HalfExpBias = (MantW - 2) / 2;

  // seed and newton steps
  localparam int unsigned IndexShift = 9;
  localparam int unsigned ProdShift = 16;
  localparam int unsigned Y1Shift = 15;
  localparam int unsigned Y1SqShift = 2;
  localparam int unsigned Y2Shift = 19;

  // these widths are the largest values reached over every mantissa, so no term is clipped
  localparam int unsigned SeedW = 11;
  localparam int unsigned SquareW = 22;
  localparam int unsigned Err0W = 22;
  localparam int unsigned Y1W = 17;
  localparam int unsigned Y1SqW = 32;
  localparam int unsigned Err1W = 32;
  localparam int unsigned Y2W = 29;

  // products keep only the bits up to the top of the field taken from them
  localparam int unsigned Prod0W = ProdShift + Err0W;
  localparam int unsigned Prod1W = ProdShift + Err1W;
  localparam int unsigned Prod2W = Y1Shift + Y1W;
  localparam int unsigned Prod3W = Y2Shift + Y2W;
  localparam int unsigned Prod4W = MantW + Y2W + 1;

  // 3 * 2^20 - (p >> 16) is taken as (3 * 2^36 + 2^16 - 1 - p) >> 16, which is equal and lets the
  // subtraction merge into the multiplier tree
  localparam logic [Prod0W-1:0] Step0Bias = (Prod0W'(3) << (ProdShift + 20)) +
      Prod0W'((1 << ProdShift) - 1);
  localparam logic [Prod1W-1:0] Step1Bias = (Prod1W'(3) << (ProdShift + 30)) +
      Prod1W'((1 << ProdShift) - 1);

  // outputs
  localparam int unsigned RecipShift = 11;
  localparam int unsigned RootShift = 26;
  localparam int unsigned RecipSumW = Y2W + 1;
  localparam int unsigned RecipFullW = RecipSumW - RecipShift;
  localparam int unsigned RootSumW = Prod4W - RootShift;
  localparam logic [RecipSumW-1:0] RecipHalf = RecipSumW'(1) << (RecipShift - 1);
  localparam logic [Prod4W-1:0] RootHalf = Prod4W'(1) << (RootShift - 1);
  localparam logic [RecipW-1:0] RecipMax = '1;
  localparam logic [SqrtW-1:0] RootMax = '1;

  // the two widest products are split on the 16-bit half of one operand and summed a stage later
  localparam int unsigned SplitW = 16;
  localparam int unsigned Part1W = MantW + SplitW;
  localparam int unsigned Part3W = Y1W + SplitW;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0]  col;
  } tag_t;

  logic [NumStages-1:0] valid_q;
  tag_t in_tag;
  tag_t [NumStages-1:0] tag_q;

  logic [PairW-1:0] pair;
  logic [AccW-1:0] pivot_q;
  logic [PairW-1:0] pair_q;
  logic [NormW-1:0] norm;
  logic [NormW:0] rounded;
  logic round_overflow;
  logic [MantW-1:0] mant;
  logic signed [HalfExpW-1:0] half_exp;
  logic [MantW-1:0]
      mant_seed_q,
      mant_err0_q,
      mant_y1_q,
      mant_y1sq_q,
      mant_part1_q,
      mant_err1_q,
      mant_part3_q,
      mant_y2_q;
  logic signed [HalfExpW-1:0] half_exp_q[NumStages-2:1];
  logic [SeedW-1:0] seed, seed_q, seed_err0_q;
  logic [SquareW-1:0] square, square_q;
  logic [Err0W-1:0] err0_q;
  logic [Y1W-1:0] y1_q, y1_sq_q, y1_part1_q, y1_err1_q;
  logic [Y1SqW-1:0] y1_sq_half_q;
  logic [Part1W-1:0] part1_hi_q, part1_lo_q;
  logic [Err1W-1:0] err1_q;
  logic [Part3W-1:0] part3_hi_q, part3_lo_q;
  logic [Y2W-1:0] y2_q;
  logic [RecipFullW-1:0] recip_full;
  logic [RecipW-1:0] recip_out_q;
  logic [RootSumW-1:0] root_sum;
  logic [SqrtW-1:0] root_out_q;

  // the low bits of these sums fall below the truncations of the algorithm
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Prod0W-1:0] prod0;
  logic [Prod1W-1:0] prod1;
  logic [Prod2W-1:0] prod2;
  logic [Prod3W-1:0] prod3;
  logic [Prod4W-1:0] prod4;
  logic [2*Y1W-1:0] y1_square;
  logic [RecipSumW-1:0] recip_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [HalfExpW-1:0] half_exp_out_q;

  // valid and tag pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-2:0], in_valid_i};
    end
  end

  assign in_tag.slot = in_i.slot;
  assign in_tag.col  = in_i.col;

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[NumStages-2:0], in_tag};
  end

  // highest nonzero bit pair
  always_comb begin
    pair = '0;
    for (int unsigned i = 0; i < NumPairs; i++) begin
      if (in_i.value[2*i+:2] != '0) pair = PairW'(i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      pivot_q <= in_i.value;
      pair_q  <= pair;
    end
  end

  // one right shift of d << 15 by twice the pair index serves both signs of E, and it leaves the
  // rounding bit below the mantissa
  assign norm = NormW'({pivot_q, (MantW - 1)'(0)} >> {pair_q, 1'b0});

  // mantissa rounding
  assign rounded = {1'b0, norm} + (NormW + 1)'(1);
  assign round_overflow = rounded[NormW];
  assign mant = round_overflow ? MantMin : rounded[NormW-1:1];
  assign half_exp = HalfExpW'(pair_q) - HalfExpW'(HalfExpBias) + HalfExpW'(round_overflow);

  // seed lookup
  kc_rsqrt_table u_table (
      .index_i (mant[MantW-1:IndexShift]),
      .seed_o  (seed),
      .square_o(square)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      mant_seed_q <= mant;
      seed_q <= seed;
      square_q <= square;
      half_exp_q[1] <= half_exp;
    end
  end

  // first newton error term
  assign prod0 = Step0Bias - Prod0W'(mant_seed_q) * Prod0W'(square_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      mant_err0_q <= mant_seed_q;
      seed_err0_q <= seed_q;
      err0_q <= prod0[ProdShift+:Err0W];
      half_exp_q[2] <= half_exp_q[1];
    end
  end

  // first estimate
  assign prod2 = Prod2W'(seed_err0_q) * Prod2W'(err0_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      mant_y1_q <= mant_err0_q;
      y1_q <= prod2[Y1Shift+:Y1W];
      half_exp_q[3] <= half_exp_q[2];
    end
  end

  // first estimate squared
  assign y1_square = (2 * Y1W)'(y1_q) * (2 * Y1W)'(y1_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      mant_y1sq_q <= mant_y1_q;
      y1_sq_q <= y1_q;
      y1_sq_half_q <= y1_square[Y1SqShift+:Y1SqW];
      half_exp_q[4] <= half_exp_q[3];
    end
  end

  // second newton error term, partial products
  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      mant_part1_q <= mant_y1sq_q;
      y1_part1_q <= y1_sq_q;
      part1_hi_q <= Part1W'(mant_y1sq_q) * Part1W'(y1_sq_half_q[Y1SqW-1:SplitW]);
      part1_lo_q <= Part1W'(mant_y1sq_q) * Part1W'(y1_sq_half_q[SplitW-1:0]);
      half_exp_q[5] <= half_exp_q[4];
    end
  end

  // second newton error term, sum
  assign prod1 = Step1Bias - (Prod1W'(part1_hi_q) << SplitW) - Prod1W'(part1_lo_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      mant_err1_q <= mant_part1_q;
      y1_err1_q <= y1_part1_q;
      err1_q <= prod1[ProdShift+:Err1W];
      half_exp_q[6] <= half_exp_q[5];
    end
  end

  // second estimate, partial products
  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      mant_part3_q <= mant_err1_q;
      part3_hi_q <= Part3W'(y1_err1_q) * Part3W'(err1_q[Err1W-1:SplitW]);
      part3_lo_q <= Part3W'(y1_err1_q) * Part3W'(err1_q[SplitW-1:0]);
      half_exp_q[7] <= half_exp_q[6];
    end
  end

  // second estimate, sum
  assign prod3 = (Prod3W'(part3_hi_q) << SplitW) + Prod3W'(part3_lo_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      mant_y2_q <= mant_part3_q;
      y2_q <= prod3[Y2Shift+:Y2W];
      half_exp_q[8] <= half_exp_q[7];
    end
  end

  // reciprocal, root product and limits
  assign recip_sum = RecipSumW'(y2_q) + RecipHalf;
  assign recip_full = recip_sum[RecipSumW-1:RecipShift];
  assign prod4 = Prod4W'(mant_y2_q) * Prod4W'(y2_q) + RootHalf;
  assign root_sum = prod4[Prod4W-1:RootShift];

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      recip_out_q <= (recip_full > RecipFullW'(RecipMax)) ? RecipMax : recip_full[RecipW-1:0];
      root_out_q <= (root_sum > RootSumW'(RootMax)) ? RootMax : root_sum[SqrtW-1:0];
      half_exp_out_q <= half_exp_q[8];
    end
  end

  assign out_valid_o = valid_q[NumStages-1];

  always_comb begin
    out_o.slot     = tag_q[NumStages-1].slot;
    out_o.col      = tag_q[NumStages-1].col;
    out_o.recip    = recip_out_q;
    out_o.root     = root_out_q;
    out_o.half_exp = half_exp_out_q;
  end

  // checks
  `KC_ASSERT_KNOWN(rsqrt_in_valid_known_a, in_valid_i)
  `KC_ASSERT_KNOWN(rsqrt_out_valid_known_a, out_valid_o)
  `KC_ASSERT(rsqrt_in_known_a, in_valid_i |-> !$isunknown(in_i))
  `KC_ASSERT(rsqrt_in_positive_a, in_valid_i |-> in_i.value != '0 && !in_i.value[AccW-1])
  `KC_ASSERT(rsqrt_mant_range_a, valid_q[1] |-> mant_seed_q >= MantMin)
  `KC_ASSERT(rsqrt_out_known_a, out_valid_o |-> !$isunknown(out_o))
  `KC_COVER(rsqrt_round_overflow_c, valid_q[0] && round_overflow)
  `KC_COVER(rsqrt_recip_limit_c, valid_q[8] && recip_full > RecipFullW'(RecipMax))
  `KC_COVER(rsqrt_back_to_back_c, in_valid_i && valid_q[0])

endmodule
