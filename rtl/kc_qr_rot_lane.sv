`include "kc_assert.svh"

module kc_qr_rot_lane
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    localparam int unsigned EntryW  = SlotW + QrCtxW,
    localparam int unsigned ScaledW = QrElemW + QrCsW + 1 - QrCsFrac
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [ EntryW-1:0] issue_entry_i,
    output logic signed [QrElemW-1:0] issue_elem_o,
    input  logic                      fetch_valid_i,
    input  logic        [ EntryW-1:0] fetch_entry_i,
    output logic signed [QrElemW-1:0] fetch_elem_o,

    input logic                      prod_valid_i,
    input logic signed [  QrCsW-1:0] c_i,
    input logic signed [  QrCsW-1:0] s_i,
    input logic signed [QrElemW-1:0] r_i,
    input logic                      load_valid_i,
    input logic                      load_negate_i,
    input logic                      sum_valid_i,
    input logic                      sum_load_i,
    input logic                      clip_valid_i,
    input logic                      clip_zero_v_i,

    input logic                       move_valid_i,
    input logic                       move_keep_i,
    input logic signed [      AW-1:0] move_elem_i,
    input logic        [QrShiftW-1:0] move_shift_i,

    input logic                 round_valid_i,
    input logic [QrOutExpW-1:0] round_shift_i,
    input logic                 beat_valid_i,
    input logic                 beat_keep_i,

    input logic              wr_valid_i,
    input logic [EntryW-1:0] wr_entry_i,

    output logic signed [QrElemW-1:0] v_clip_o,
    output logic signed [QrElemW-1:0] r_new_o,
    output logic signed [QrElemW-1:0] v_new_o,
    output logic                      r_sat_o,
    output logic                      v_sat_o,
    output logic                      v_nonzero_o,
    output logic signed [ QrOutW-1:0] beat_elem_o,
    output logic                      beat_sat_o
);

  localparam int unsigned NumEntries = NumSlots * QrNumContexts;
  localparam int unsigned SplitW = QrCsW / 2;
  localparam int unsigned ProdW = QrElemW + SplitW + 1;
  localparam int unsigned SumW = QrElemW + QrCsW + 1;
  localparam logic signed [ProdW-1:0] RoundHalf = ProdW'(1) <<< (QrCsFrac - 1);
  localparam int unsigned MoveW = AW + (1 << QrShiftW);
  localparam int unsigned RoundW = QrElemW + (1 << QrOutExpW) + 2;

  typedef struct packed {
    logic signed [ProdW-1:0] hi;
    logic signed [ProdW-1:0] lo;
  } split_prod_t;

  logic signed [QrElemW-1:0] ctx_q[NumEntries];
  logic signed [QrElemW-1:0] fetch_q;

  logic signed [QrElemW:0] load_q;
  split_prod_t cr_q, sv_q, cv_q, sr_q;
  logic signed [SumW-1:0] r_sum, v_sum;
  logic signed [ScaledW-1:0] r_scaled_q, v_scaled_q;
  logic signed [QrElemW-1:0] r_clip, v_clip, move_clip;
  logic r_clipped, v_clipped, move_clipped;
  logic signed [MoveW-1:0] move_wide;

  logic signed [QrElemW-1:0] r_new_q, v_new_q;
  logic r_sat_q, v_sat_q;

  logic signed [RoundW-1:0] round_wide;
  logic signed [QrElemW-1:0] rounded;
  logic signed [QrElemW-1:0] rounded_q;
  logic signed [QrOutW-1:0] beat_clip;
  logic beat_clipped;
  logic signed [QrOutW-1:0] beat_elem_q;
  logic beat_sat_q;

  function automatic split_prod_t split_mult(input logic signed [QrCsW-1:0] factor,
                                             input logic signed [QrElemW-1:0] value,
                                             input logic signed [ProdW-1:0] addend);
    split_mult.hi = ProdW'(factor >>> SplitW) * ProdW'(value);
    split_mult.lo = $signed({1'b0, factor[SplitW-1:0]}) * ProdW'(value) + addend;
  endfunction

  function automatic logic signed [SumW-1:0] join_prod(input split_prod_t prod);
    return (SumW'(prod.hi) <<< SplitW) + SumW'(prod.lo);
  endfunction

  // context element, one entry per slot and context
  always_ff @(posedge clk_i) begin
    if (wr_valid_i) ctx_q[wr_entry_i] <= v_new_q;
    if (fetch_valid_i) fetch_q <= ctx_q[fetch_entry_i];
  end

  assign issue_elem_o = ctx_q[issue_entry_i];
  assign fetch_elem_o = fetch_q;

  // products, split on the halves of c and s so that r, which comes late from the r store's ram,
  // is not the recoded operand
  always_ff @(posedge clk_i) begin
    if (prod_valid_i) begin
      cr_q <= split_mult(c_i, r_i, RoundHalf);
      sv_q <= split_mult(s_i, fetch_q, '0);
      cv_q <= split_mult(c_i, fetch_q, RoundHalf);
      sr_q <= split_mult(s_i, r_i, '0);
    end
  end

  // a load takes v or -v, one bit wider so that -(-2^27) is clipped like any other value
  always_ff @(posedge clk_i) begin
    if (load_valid_i) load_q <= load_negate_i ? -(QrElemW + 1)'(fetch_q) : (QrElemW + 1)'(fetch_q);
  end

  // sums
  assign r_sum = join_prod(cr_q) + join_prod(sv_q);
  assign v_sum = join_prod(cv_q) - join_prod(sr_q);

  always_ff @(posedge clk_i) begin
    if (sum_valid_i) begin
      r_scaled_q <= sum_load_i ? ScaledW'(load_q) : ScaledW'(r_sum >>> QrCsFrac);
      v_scaled_q <= sum_load_i ? ScaledW'(load_q) : ScaledW'(v_sum >>> QrCsFrac);
    end
  end

  // clip
  function automatic logic signed [QrElemW-1:0] clip_elem(input logic signed [ScaledW-1:0] value);
    if (value > ScaledW'((1 << (QrElemW - 1)) - 1)) return QrElemW'((1 << (QrElemW - 1)) - 1);
    if (value < -ScaledW'(1 << (QrElemW - 1))) return QrElemW'(-(1 << (QrElemW - 1)));
    return QrElemW'(value);
  endfunction

  assign r_clip = clip_elem(r_scaled_q);
  assign v_clip = clip_elem(v_scaled_q);
  assign r_clipped = ScaledW'(r_clip) != r_scaled_q;
  assign v_clipped = ScaledW'(v_clip) != v_scaled_q;

  // moved element, a << shift
  assign move_wide = MoveW'(move_elem_i) <<< move_shift_i;
  assign move_clip = (move_wide > MoveW'((1 << (QrElemW - 1)) - 1)) ?
      QrElemW'((1 << (QrElemW - 1)) - 1) :
      (move_wide < -MoveW'(1 << (QrElemW - 1))) ? QrElemW'(-(1 << (QrElemW - 1))) :
      QrElemW'(move_wide);
  assign move_clipped = MoveW'(move_clip) != move_wide;

  always_ff @(posedge clk_i) begin
    if (clip_valid_i) begin
      r_new_q <= r_clip;
      r_sat_q <= r_clipped;
      v_new_q <= clip_zero_v_i ? '0 : v_clip;
      v_sat_q <= !clip_zero_v_i && v_clipped;
    end else if (move_valid_i) begin
      v_new_q <= move_keep_i ? move_clip : '0;
      v_sat_q <= move_keep_i && move_clipped;
    end
  end

  assign v_clip_o = v_clip;
  assign r_new_o = r_new_q;
  assign v_new_o = v_new_q;
  assign r_sat_o = r_sat_q;
  assign v_sat_o = v_sat_q;
  assign v_nonzero_o = v_new_q != '0;

  // writeback rounding, (2R + 2^q) >> (q + 1) covers q = 0 too
  assign round_wide = ((RoundW'(r_i) <<< 1) + (RoundW'(1) << round_shift_i)) >>>
      (round_shift_i + 1);
  assign rounded = QrElemW'(round_wide);

  always_ff @(posedge clk_i) begin
    if (round_valid_i) rounded_q <= rounded;
  end

  assign beat_clip = (rounded_q > QrElemW'((1 << QrOutMagW) - 1)) ? QrOutW'((1 << QrOutMagW) - 1) :
      (rounded_q < -QrElemW'(1 << QrOutMagW)) ? QrOutW'(-(1 << QrOutMagW)) : QrOutW'(rounded_q);
  assign beat_clipped = QrElemW'(beat_clip) != rounded_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_elem_q <= beat_keep_i ? beat_clip : '0;
      beat_sat_q  <= beat_keep_i && beat_clipped;
    end
  end

  assign beat_elem_o = beat_elem_q;
  assign beat_sat_o  = beat_sat_q;

  // checks
  `KC_ASSERT(lane_fetch_known_a, fetch_valid_i |-> !$isunknown(fetch_entry_i))
  `KC_ASSERT(lane_write_known_a, wr_valid_i |-> !$isunknown({wr_entry_i, v_new_q}))
  `KC_ASSERT(lane_prod_known_a, prod_valid_i |-> !$isunknown({c_i, s_i, r_i, fetch_q}))
  `KC_ASSERT(lane_load_known_a, load_valid_i |-> !$isunknown({load_negate_i, fetch_q}))
  `KC_ASSERT(lane_one_op_a, !(prod_valid_i && load_valid_i))
  `KC_ASSERT(lane_one_result_a, !(clip_valid_i && move_valid_i))
  `KC_ASSERT(lane_round_fits_a, round_valid_i |-> RoundW'(rounded) == round_wide)
  `KC_COVER(lane_r_clip_c, clip_valid_i && r_clipped)
  `KC_COVER(lane_v_clip_c, clip_valid_i && !clip_zero_v_i && v_clipped)
  `KC_COVER(lane_beat_clip_c, beat_valid_i && beat_keep_i && beat_clipped)

endmodule
