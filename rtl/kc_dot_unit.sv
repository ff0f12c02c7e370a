`include "kc_assert.svh"

module kc_dot_unit
  import kc_pkg::*;
#(
    parameter  int unsigned NumLanes  = MaxOrder,
    localparam int unsigned Halves    = 2,
    localparam int unsigned HalfLanes = NumLanes / Halves,
    localparam int unsigned ProdW     = 2 * ElemW,
    localparam int unsigned HalfSumW  = ProdW + $clog2(HalfLanes),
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

  logic [Stages-1:0] valid_q;
  logic [Stages-2:0] dual_q;
  logic [NumLanes-1:0][ElemW-1:0] row_q;
  logic [NumLanes-1:0][ElemW-1:0] bcast_q;
  logic signed [ProdW-1:0] prod_d[NumLanes];
  logic signed [ProdW-1:0] prod_q[NumLanes];
  logic signed [HalfSumW-1:0] half_d[Halves];
  logic signed [HalfSumW-1:0] half_q[Halves];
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

  // multiply
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      prod_d[lane] = $signed(row_q[lane]) * $signed(bcast_q[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      prod_q <= prod_d;
      dual_q[1] <= dual_q[0];
    end
  end

  // half sums
  always_comb begin
    for (int half = 0; half < Halves; half++) begin
      half_d[half] = '0;
      for (int lane = 0; lane < HalfLanes; lane++) begin
        half_d[half] = half_d[half] + HalfSumW'(prod_q[half*HalfLanes+lane]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      half_q <= half_d;
      dual_q[2] <= dual_q[1];
    end
  end

  // join halves for a 16-lane dot
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sum_lo_q <= SumW'(half_q[0]);
      sum_hi_q <= dual_q[2] ? SumW'(half_q[0]) + SumW'(half_q[1]) : SumW'(half_q[1]);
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
