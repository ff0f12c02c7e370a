`include "kc_assert.svh"

module kc_dot_unit
  import kc_pkg::*;
#(
    parameter  int unsigned NumLanes  = MaxOrder,
    localparam int unsigned Halves    = 2,
    localparam int unsigned HalfLanes = NumLanes / Halves,
    localparam int unsigned ProdW     = 2 * ElemW,
    localparam int unsigned SumW      = ProdW + $clog2(NumLanes)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic                                  dual_i,
    input  logic        [NumLanes-1:0][ElemW-1:0] row_i,
    input  logic        [NumLanes-1:0][ElemW-1:0] bcast_i,
    output logic                                  valid_o,
    output logic signed [    SumW-1:0]            sum_lo_o,
    output logic signed [    SumW-1:0]            sum_hi_o
);

  localparam int unsigned Stages = 4;
  localparam int unsigned LowW = ElemW / 2;
  localparam int unsigned PartW = ElemW + LowW;
  localparam int unsigned PartSumW = PartW + $clog2(HalfLanes);

  logic [Stages-1:0] valid_q;
  logic [Stages-3:0] dual_q;
  logic [NumLanes-1:0][ElemW-1:0] row_q;
  logic [NumLanes-1:0][ElemW-1:0] bcast_q;
  logic signed [PartW-1:0] prod_low_d[NumLanes];
  logic signed [PartW-1:0] prod_high_d[NumLanes];
  logic signed [PartW-1:0] prod_low_q[NumLanes];
  logic signed [PartW-1:0] prod_high_q[NumLanes];
  logic signed [PartSumW-1:0] part_low_d[Halves];
  logic signed [PartSumW-1:0] part_high_d[Halves];
  logic signed [PartSumW-1:0] part_low_q[Halves];
  logic signed [PartSumW-1:0] part_high_q[Halves];
  logic signed [PartSumW-1:0] join_low_q;
  logic signed [PartSumW-1:0] join_high_q;
  logic signed [SumW-1:0] sum_lo_q;
  logic signed [SumW-1:0] sum_hi_q;

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // operand latch
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      row_q <= row_i;
      bcast_q <= bcast_i;
      dual_q[0] <= dual_i;
    end
  end

  // split products, low half unsigned
  // A whole 20x20 product misses the clock at the slow corner, so each lane multiplies
  // by the two halves of the broadcast element. The halves are rejoined in the last stage.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      prod_low_d[lane]  = $signed(row_q[lane]) * $signed({1'b0, bcast_q[lane][LowW-1:0]});
      prod_high_d[lane] = $signed(row_q[lane]) * $signed(bcast_q[lane][ElemW-1:LowW]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      prod_low_q  <= prod_low_d;
      prod_high_q <= prod_high_d;
      dual_q[1]   <= dual_q[0];
    end
  end

  // partial sums per half
  always_comb begin
    for (int side = 0; side < Halves; side++) begin
      part_low_d[side]  = '0;
      part_high_d[side] = '0;
      for (int lane = 0; lane < HalfLanes; lane++) begin
        part_low_d[side]  = part_low_d[side] + PartSumW'(prod_low_q[side*HalfLanes+lane]);
        part_high_d[side] = part_high_d[side] + PartSumW'(prod_high_q[side*HalfLanes+lane]);
      end
    end
  end

  // Half 0's share of a 16-lane dot is selected one stage early and registered, so the
  // four-operand sum of the last stage does not wait on a select that drives about 50 pins.
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      part_low_q  <= part_low_d;
      part_high_q <= part_high_d;
      join_low_q  <= dual_q[1] ? part_low_d[0] : '0;
      join_high_q <= dual_q[1] ? part_high_d[0] : '0;
    end
  end

  // join halves for a 16-lane dot
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sum_lo_q <= (SumW'(part_high_q[0]) <<< LowW) + SumW'(part_low_q[0]);
      sum_hi_q <= (SumW'(part_high_q[1]) <<< LowW) + SumW'(part_low_q[1]) +
          (SumW'(join_high_q) <<< LowW) + SumW'(join_low_q);
    end
  end

  assign valid_o  = valid_q[Stages-1];
  assign sum_lo_o = sum_lo_q;
  assign sum_hi_o = sum_hi_q;

  `KC_ASSERT_KNOWN(dot_valid_known_a, valid_q)
  `KC_ASSERT(dot_dual_known_a, valid_i |-> !$isunknown(dual_i))
  `KC_COVER(dot_dual_c, valid_i && dual_i)
  `KC_COVER(dot_back_to_back_c, valid_i && valid_q[0])

endmodule
