`include "kc_assert.svh"

module kc_qr_gen
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic         [ QrPipeDepth:1] pipe_valid_i,
    // only the op of the first stages is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_issue_t [ QrPipeDepth:1] pipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed  [   QrElemW-1:0] diag_i,
    input  logic signed  [   QrElemW-1:0] ctx_elem_i,
    input  logic         [    QrResW-1:0] res_sum_i,
    output logic                          gen_valid_o,
    output kc_qr_gen_t                    gen_o,
    output kc_qr_cs_t    [QrNumLanes-1:0] lane_cs_o
);

  // stages, numbered by the cycle after issue in which their logic runs
  localparam int unsigned RsqrtLatency = 10;
  localparam int unsigned SquareStage = QrOperandAt;
  localparam int unsigned SumStage = SquareStage + 1;
  localparam int unsigned PivotStage = SumStage + 1;
  localparam int unsigned RootStage = PivotStage + RsqrtLatency;
  localparam int unsigned ProdStage = RootStage + 1;
  localparam int unsigned ErrStage = ProdStage + 1;
  localparam int unsigned YStage = ErrStage + 1;
  localparam int unsigned CsPartStage = YStage + 1;
  localparam int unsigned CsStage = CsPartStage + 1;
  localparam int unsigned OutStage = QrGenOutAt;

  // squares of the operands, split on the low half
  localparam int unsigned SplitW = QrElemW / 2;
  localparam int unsigned HiW = QrElemW - SplitW;
  localparam int unsigned PartW = 2 * SplitW + 1;
  localparam int unsigned SumW = QrResW + 2;

  // kc_rsqrt takes values below 2^47, so d is pre-shifted below 2^47 rather than 2^48. the bits
  // dropped by the larger shift lie below the mantissa's rounding bit, and m and h do not change
  localparam int unsigned PivotLimitW = AccW - 1;
  localparam int unsigned MaxPreHalf = (QrResW - PivotLimitW + 1) / 2;
  localparam int unsigned PreHalfW = $clog2(MaxPreHalf + 1);

  // newton step on d
  localparam int unsigned NormW = 32;
  localparam int unsigned NormShift = 16;
  localparam int unsigned MaxNormLeft = 30;
  localparam int unsigned NormWideW = QrResW + MaxNormLeft;
  localparam int unsigned NormAmountW = $clog2(NormWideW);
  localparam int unsigned RcpSqW = 2 * RecipW;
  localparam int unsigned NormSplitW = NormW / 2;
  localparam int unsigned ProdPartW = NormSplitW + RcpSqW;
  localparam int unsigned ProdW = NormW + RcpSqW;
  localparam int unsigned ErrShift = 36;
  localparam int unsigned ErrW = 32;
  localparam logic [ProdW-1:0] ErrBias = (ProdW'(3) << (ErrShift + 30)) +
      ((ProdW'(1) << ErrShift) - 1);
  localparam int unsigned YProdW = RecipW + ErrW;
  localparam int unsigned YShift = 26;

  // c and s
  localparam int unsigned CsPartW = SplitW + QrYW + 2;
  localparam int unsigned CsSumW = QrElemW + QrYW + 1;
  localparam int unsigned CsRoundBase = 7;
  localparam int unsigned CsShiftBase = 8;
  localparam int unsigned CsAmountW = 5;

  // residual norm
  localparam int signed RootPoint = 10;
  localparam int unsigned RootWideW = SqrtW + (1 << (HalfExpW - 1));
  localparam int unsigned RootOutW = QrElemW - 1;
  localparam logic [QrElemW-1:0] RootMax = QrElemW'((1 << RootOutW) - 1);

  typedef struct packed {
    logic signed [PartW-1:0] hi_hi;
    logic signed [PartW-1:0] hi_lo;
    logic signed [PartW-1:0] lo_lo;
  } square_parts_t;

  // the op, the pre-shift and the zero flag travel through kc_rsqrt in its tag fields
  typedef struct packed {
    logic zero;
    logic [PreHalfW-1:0] pre_half;
  } pivot_tag_t;

  // tag widths
  if ($bits(pivot_tag_t) != SlotW) begin : g_bad_tag
    $fatal(
        1, "kc_qr_gen: the pivot tag has %0d bits, the slot field %0d", $bits(pivot_tag_t), SlotW
    );
  end
  if ($bits(kc_qr_op_e) != IdxW) begin : g_bad_op
    $fatal(1, "kc_qr_gen: the op has %0d bits, the col field %0d", $bits(kc_qr_op_e), IdxW);
  end

  logic [OutStage:SquareStage] valid;
  kc_qr_op_e op[OutStage:SquareStage];

  logic signed [QrElemW-1:0] p, q;
  square_parts_t p_parts, q_parts;
  square_parts_t p_parts_q, q_parts_q;
  logic [QrResW-1:0] res_sum_q;
  logic signed [QrElemW-1:0] p_q[CsPartStage:SumStage];
  logic signed [QrElemW-1:0] q_q[CsPartStage:SumStage];
  logic signed [SumW-1:0] square_sum;
  logic [QrResW-1:0] d_q[RootStage:PivotStage];

  logic [PreHalfW-1:0] pre_half;
  logic d_zero;
  logic [AccW-1:0] pivot_wide;
  kc_pivot_t pivot;
  pivot_tag_t pivot_tag, root_tag;
  logic rsqrt_valid;
  kc_root_t rsqrt_out;

  logic signed [HalfExpW-1:0] half_exp;
  logic [NormAmountW-1:0] norm_amount;
  logic [NormWideW-1:0] norm_wide;
  logic [NormW-1:0] norm_q;
  logic [RcpSqW-1:0] rcp_sq_q;
  logic [RecipW-1:0] rcp_q[YStage:ProdStage];
  logic signed [HalfExpW-1:0] half_exp_q[CsStage:ProdStage];
  logic [ProdPartW-1:0] prod_hi_q, prod_lo_q;
  logic [ErrW-1:0] err_q;
  logic [QrYW-1:0] y_q[CsStage:CsPartStage];

  logic signed [HalfExpW:0] root_left;
  logic [RootWideW-1:0] root_wide;
  logic [SqrtW:0] root_right;
  logic [QrElemW-1:0] root;
  logic root_sat;
  logic [QrElemW-1:0] root_q[CsStage:ProdStage];
  logic root_sat_q[CsStage:ProdStage];

  logic [CsAmountW-1:0] cs_round_at;
  logic [CsAmountW-1:0] cs_amount;
  logic signed [CsPartW-1:0] c_hi_q, c_lo_q, s_hi_q, s_lo_q;
  logic signed [CsSumW-1:0] c_sum, s_sum;
  logic signed [QrCsW-1:0] c, s;
  logic c_sat, s_sat;
  kc_qr_gen_t gen_q;
  // One copy of c and s per lane, so that each drives the products of its own lane only. The
  // copies are kept, because synthesis would otherwise join equal registers back into one.
  (* keep *) kc_qr_cs_t lane_cs_q[QrNumLanes];

  // the low product bits fall below the truncations of the newton step
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProdW-1:0] err_full;
  logic [YProdW-1:0] y_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic square_parts_t square_parts(input logic signed [QrElemW-1:0] value);
    logic signed [HiW:0] hi;
    logic signed [SplitW:0] lo;
    hi = (HiW + 1)'(value >>> SplitW);
    lo = $signed({1'b0, value[SplitW-1:0]});
    square_parts.hi_hi = PartW'(hi * hi);
    square_parts.hi_lo = PartW'(hi * lo);
    square_parts.lo_lo = PartW'(lo * lo);
  endfunction

  function automatic logic signed [SumW-1:0] square_of(input square_parts_t parts);
    return (SumW'(parts.hi_hi) <<< (2 * SplitW)) + (SumW'(parts.hi_lo) <<< (SplitW + 1)) +
        SumW'(parts.lo_lo);
  endfunction

  function automatic logic signed [QrCsW-1:0] clip_cs(input logic signed [CsSumW-1:0] value);
    if (value > CsSumW'((1 << (QrCsW - 1)) - 1)) return QrCsW'((1 << (QrCsW - 1)) - 1);
    if (value < -CsSumW'(1 << (QrCsW - 1))) return QrCsW'(-(1 << (QrCsW - 1)));
    return QrCsW'(value);
  endfunction

  // operations of the generator in the issue pipe
  always_comb begin
    for (int n = SquareStage; n <= OutStage; n++) begin
      op[n] = pipe_i[n].op;
      valid[n] = pipe_valid_i[n] && (op[n] inside {QrRotate, QrRecip, QrRoot});
    end
  end

  // q is zero for a reciprocal, and the root takes the residual sum alone
  assign p = (op[SquareStage] == QrRoot) ? '0 : diag_i;
  assign q = (op[SquareStage] == QrRotate) ? ctx_elem_i : '0;
  assign p_parts = square_parts(p);
  assign q_parts = square_parts(q);

  always_ff @(posedge clk_i) begin
    if (valid[SquareStage]) begin
      p_parts_q <= p_parts;
      q_parts_q <= q_parts;
      res_sum_q <= res_sum_i;
      p_q[SumStage] <= p;
      q_q[SumStage] <= q;
    end
    for (int n = SumStage + 1; n <= CsPartStage; n++) begin
      if (valid[n-1]) begin
        p_q[n] <= p_q[n-1];
        q_q[n] <= q_q[n-1];
      end
    end
  end

  // d = p^2 + q^2
  assign square_sum = square_of(p_parts_q) + square_of(q_parts_q);

  always_ff @(posedge clk_i) begin
    if (valid[SumStage]) begin
      d_q[PivotStage] <= (op[SumStage] == QrRoot) ? res_sum_q : square_sum[QrResW-1:0];
    end
    for (int n = PivotStage + 1; n <= RootStage; n++) begin
      if (valid[n-1]) d_q[n] <= d_q[n-1];
    end
  end

  // smallest even pre-shift k that brings d below the unit's limit
  always_comb begin
    pre_half = PreHalfW'(MaxPreHalf);
    for (int j = MaxPreHalf; j >= 0; j--) begin
      if ((d_q[PivotStage] >> (PivotLimitW + 2 * j)) == '0) pre_half = PreHalfW'(j);
    end
  end

  // a zero residual sum still goes through the unit as 1, and its root is forced to 0
  assign d_zero = d_q[PivotStage] == '0;
  assign pivot_wide = AccW'(d_q[PivotStage] >> {pre_half, 1'b0});
  assign pivot_tag.zero = d_zero;
  assign pivot_tag.pre_half = pre_half;
  assign pivot.slot = pivot_tag;
  assign pivot.col = op[PivotStage];
  assign pivot.value = d_zero ? AccW'(1) : pivot_wide;

  kc_rsqrt u_rsqrt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid[PivotStage]),
      .in_i       (pivot),
      .out_valid_o(rsqrt_valid),
      .out_o      (rsqrt_out)
  );

  assign root_tag = rsqrt_out.slot;
  assign half_exp = rsqrt_out.half_exp + HalfExpW'(root_tag.pre_half);

  // D = d << (16 - 2h) or d >> (2h - 16), as one right shift of d << 30
  assign norm_amount = NormAmountW'(2 * half_exp + HalfExpW'(MaxNormLeft - NormShift));
  assign norm_wide = {d_q[RootStage], MaxNormLeft'(0)} >> norm_amount;

  // residual norm
  assign root_left = (HalfExpW + 1)'(half_exp) - (HalfExpW + 1)'(RootPoint);
  assign root_wide = RootWideW'(rsqrt_out.root) << root_left[HalfExpW-2:0];
  assign root_right = ((SqrtW + 1)'(rsqrt_out.root) + ((SqrtW + 1)'(1) << (-root_left - 1))) >>
      (-root_left);

  always_comb begin
    root = '0;
    root_sat = 1'b0;
    if (root_tag.zero) begin
      root = '0;
    end else if (!root_left[HalfExpW]) begin
      root_sat = root_wide > RootWideW'(RootMax);
      root = root_sat ? RootMax : QrElemW'(root_wide);
    end else begin
      root = QrElemW'(root_right);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[RootStage]) begin
      norm_q <= norm_wide[NormW-1:0];
      rcp_sq_q <= RcpSqW'(rsqrt_out.recip) * RcpSqW'(rsqrt_out.recip);
      rcp_q[ProdStage] <= rsqrt_out.recip;
      half_exp_q[ProdStage] <= half_exp;
      root_q[ProdStage] <= root;
      root_sat_q[ProdStage] <= root_sat;
    end
    for (int n = ProdStage + 1; n <= CsStage; n++) begin
      if (valid[n-1]) begin
        half_exp_q[n] <= half_exp_q[n-1];
        root_q[n] <= root_q[n-1];
        root_sat_q[n] <= root_sat_q[n-1];
      end
    end
    for (int n = ProdStage + 1; n <= YStage; n++) begin
      if (valid[n-1]) rcp_q[n] <= rcp_q[n-1];
    end
  end

  // t = (D * RCP^2) >> 36 in two halves of D, and 3 * 2^30 - t taken as one biased subtraction
  always_ff @(posedge clk_i) begin
    if (valid[ProdStage]) begin
      prod_hi_q <= ProdPartW'(norm_q[NormW-1:NormSplitW]) * ProdPartW'(rcp_sq_q);
      prod_lo_q <= ProdPartW'(norm_q[NormSplitW-1:0]) * ProdPartW'(rcp_sq_q);
    end
  end

  assign err_full = ErrBias - (ProdW'(prod_hi_q) << NormSplitW) - ProdW'(prod_lo_q);

  always_ff @(posedge clk_i) begin
    if (valid[ErrStage]) err_q <= err_full[ErrShift+:ErrW];
  end

  // y = (RCP * (3 * 2^30 - t)) >> 26
  assign y_prod = YProdW'(rcp_q[YStage]) * YProdW'(err_q);

  always_ff @(posedge clk_i) begin
    if (valid[YStage]) y_q[CsPartStage] <= y_prod[YShift+:QrYW];
    for (int n = CsPartStage + 1; n <= CsStage; n++) begin
      if (valid[n-1]) y_q[n] <= y_q[n-1];
    end
  end

  // c and s from products on the two halves of p and q, with the rounding half in the low one
  assign cs_round_at = CsAmountW'(half_exp_q[CsPartStage] + HalfExpW'(CsRoundBase));

  always_ff @(posedge clk_i) begin
    if (valid[CsPartStage]) begin
      c_hi_q <= CsPartW'(p_q[CsPartStage] >>> SplitW) * $signed({1'b0, y_q[CsPartStage]});
      s_hi_q <= CsPartW'(q_q[CsPartStage] >>> SplitW) * $signed({1'b0, y_q[CsPartStage]});
      c_lo_q <= $signed(
          CsPartW'(p_q[CsPartStage][SplitW-1:0]) * CsPartW'(y_q[CsPartStage]) +
          (CsPartW'(1) << cs_round_at)
      );
      s_lo_q <= $signed(
          CsPartW'(q_q[CsPartStage][SplitW-1:0]) * CsPartW'(y_q[CsPartStage]) +
          (CsPartW'(1) << cs_round_at)
      );
    end
  end

  assign cs_amount = CsAmountW'(half_exp_q[CsStage] + HalfExpW'(CsShiftBase));
  assign c_sum = ((CsSumW'(c_hi_q) <<< SplitW) + CsSumW'(c_lo_q)) >>> cs_amount;
  assign s_sum = ((CsSumW'(s_hi_q) <<< SplitW) + CsSumW'(s_lo_q)) >>> cs_amount;
  assign c = clip_cs(c_sum);
  assign s = clip_cs(s_sum);
  assign c_sat = CsSumW'(c) != c_sum;
  assign s_sat = CsSumW'(s) != s_sum;

  // result
  always_ff @(posedge clk_i) begin
    if (valid[CsStage]) begin
      gen_q.c <= c;
      gen_q.s <= s;
      for (int lane = 0; lane < QrNumLanes; lane++) begin
        lane_cs_q[lane].c <= c;
        lane_cs_q[lane].s <= s;
      end
      gen_q.y <= y_q[CsStage];
      gen_q.half_exp <= half_exp_q[CsStage];
      gen_q.root <= (op[CsStage] == QrRoot) ? root_q[CsStage] : '0;
      unique case (op[CsStage])
        QrRotate: gen_q.sat <= c_sat || s_sat;
        QrRoot:   gen_q.sat <= root_sat_q[CsStage];
        default:  gen_q.sat <= 1'b0;
      endcase
    end
  end

  assign gen_valid_o = valid[OutStage];
  assign gen_o = gen_q;

  for (genvar lane = 0; lane < QrNumLanes; lane++) begin : g_lane_cs
    assign lane_cs_o[lane] = lane_cs_q[lane];
  end

  // checks
`ifndef SYNTHESIS
  // a zero residual sum runs the newton step on 1 with a zero D, so its error term is meaningless
  logic err_checked;
  assign err_checked = valid[YStage] && !(op[YStage] == QrRoot && root_q[YStage] == '0);
`endif

  `KC_ASSERT_KNOWN(gen_pipe_valid_known_a, pipe_valid_i[OutStage:SquareStage])
  `KC_ASSERT(gen_pipe_known_a, pipe_valid_i[SquareStage] |-> !$isunknown(op[SquareStage]))
  `KC_ASSERT(gen_diag_known_a, valid[SquareStage] && op[SquareStage] != QrRoot |-> !$isunknown
                               (diag_i))
  `KC_ASSERT(gen_ctx_elem_known_a,
             valid[SquareStage] && op[SquareStage] == QrRotate |-> !$isunknown(ctx_elem_i))
  `KC_ASSERT(gen_res_sum_known_a, valid[SquareStage] && op[SquareStage] == QrRoot |-> !$isunknown
                                  (res_sum_i))
  `KC_ASSERT(gen_square_fits_a,
             valid[SumStage] && op[SumStage] != QrRoot |-> square_sum >>> QrResW == '0)
  `KC_ASSERT(gen_pivot_nonzero_a, valid[PivotStage] && op[PivotStage] != QrRoot |-> !d_zero)
  `KC_ASSERT(gen_rsqrt_aligned_a, rsqrt_valid == valid[RootStage])
  `KC_ASSERT(gen_rsqrt_op_a, rsqrt_valid |-> rsqrt_out.col == op[RootStage])
  `KC_ASSERT(gen_norm_fits_a, valid[RootStage] |-> norm_wide >> NormW == '0)
  `KC_ASSERT(gen_err_range_a, err_checked |-> err_q[ErrW-1] != err_q[ErrW-2])
  `KC_ASSERT(gen_out_known_a, gen_valid_o |-> !$isunknown(gen_o))
  for (genvar lane = 0; lane < QrNumLanes; lane++) begin : g_lane_cs_check
    `KC_ASSERT(gen_lane_cs_a,
               gen_valid_o |-> lane_cs_o[lane].c == gen_o.c && lane_cs_o[lane].s == gen_o.s)
  end
  `KC_ASSERT(gen_root_zero_a, gen_valid_o && op[OutStage] != QrRoot |-> gen_o.root == '0)
  `KC_COVER(gen_rotate_c, gen_valid_o && op[OutStage] == QrRotate)
  `KC_COVER(gen_recip_c, gen_valid_o && op[OutStage] == QrRecip)
  `KC_COVER(gen_root_zero_c, valid[RootStage] && root_tag.zero)
  `KC_COVER(gen_root_clip_c, valid[RootStage] && root_sat)
  `KC_COVER(gen_root_left_c, valid[RootStage] && !root_tag.zero && !root_left[HalfExpW])
  `KC_COVER(gen_pre_shift_c, valid[PivotStage] && pre_half != '0)
  `KC_COVER(gen_pre_shift_max_c, valid[PivotStage] && pre_half == PreHalfW'(MaxPreHalf))
  `KC_COVER(gen_back_to_back_c, valid[SquareStage] && valid[SumStage])

endmodule
