`include "kc_assert.svh"

module kc_scale_lane
  import kc_pkg::*;
#(
    localparam int unsigned ShiftAmtW = HalfExpW + 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic signed [     AccW-1:0] residual_i,
    input  logic signed [ShiftAmtW-1:0] shift_i,
    input  logic        [   RecipW-1:0] recip_i,
    output logic signed [    ElemW-1:0] value_o,
    output logic                        sat_o
);

  localparam int unsigned WideW = AccW + WinW;
  localparam int unsigned AmountW = ShiftAmtW + 1;
  localparam int unsigned ProdW = WinW + RecipW + 1;
  localparam int unsigned DropBits = 21;
  localparam int unsigned RoundW = ProdW - DropBits;
  localparam logic signed [ProdW-1:0] RoundHalf = ProdW'(1) <<< (DropBits - 1);

  logic valid_q;
  // Every lane keeps its own copy of the reciprocal, because one register broadcast to all 16
  // multipliers misses timing. The copies are kept, or synthesis joins them back into one.
  (* keep *) logic [RecipW-1:0] recip_q;
  logic signed [AmountW-1:0] amount_signed;
  logic [AmountW-2:0] amount;
  logic signed [WideW-1:0] wide;
  logic wide_fits;
  logic signed [WinW-1:0] window_d;
  logic signed [WinW-1:0] window_q;
  logic window_sat_q;
  logic window_sat_prod_q;
  logic signed [ProdW-1:0] prod_q;
  logic signed [RoundW-1:0] rounded;
  logic value_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // the residual is moved up by WinW first so a single right shift by q + WinW covers both
  // signs of q. left shifts past WinW are clamped, which saturates exactly as the full shift.
  always_comb begin
    amount_signed = AmountW'(shift_i) + AmountW'(WinW);
    amount = amount_signed[AmountW-1] ? '0 : amount_signed[AmountW-2:0];
    wide = $signed({residual_i, {WinW{1'b0}}}) >>> amount;
    wide_fits = &wide[WideW-1:WinW-1] || !(|wide[WideW-1:WinW-1]);
    if (wide_fits) begin
      window_d = wide[WinW-1:0];
    end else begin
      window_d = {wide[WideW-1], {(WinW - 1) {!wide[WideW-1]}}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      window_q <= window_d;
      window_sat_q <= !wide_fits;
      recip_q <= recip_i;
    end
  end

  // multiply by the reciprocal, with the rounding half added in the multiplier tree so the
  // rounded value needs no adder after the register
  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      prod_q <= window_q * $signed({1'b0, recip_q}) + RoundHalf;
      window_sat_prod_q <= window_sat_q;
    end
  end

  // clip
  always_comb begin
    rounded = RoundW'(prod_q >>> DropBits);
    value_fits = &rounded[RoundW-1:ElemW-1] || !(|rounded[RoundW-1:ElemW-1]);
    if (value_fits) begin
      value_o = rounded[ElemW-1:0];
    end else begin
      value_o = {rounded[RoundW-1], {(ElemW - 1) {!rounded[RoundW-1]}}};
    end
  end

  assign sat_o = window_sat_prod_q || !value_fits;

  `KC_ASSERT_KNOWN(lane_valid_known_a, valid_q)
  `KC_ASSERT(lane_shift_known_a, valid_i |-> !$isunknown(shift_i))

endmodule
