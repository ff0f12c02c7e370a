`include "kc_assert.svh"

module kc_qr_back_step
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic         [QrPipeDepth:1]           pipe_valid_i,
    // only the stages from the operand read on are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_issue_t [QrPipeDepth:1]           pipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kc_qr_row_t                             rrow_i,
    input  kc_qr_recip_t                           recip_i,
    input  logic         [    QrFxW-1:0]           fx_i,
    input  logic         [QrMaxCols-1:0][QrXW-1:0] x_i,
    output logic                                   out_valid_o,
    output logic         [    SlotW-1:0]           out_slot_o,
    output logic         [   QrColW-1:0]           out_col_o,
    output logic signed  [     QrXW-1:0]           out_x_o,
    output logic                                   out_sat_o
);

  localparam int unsigned StartAt = QrRowReadAt + 1;
  localparam int unsigned NumSteps = QrBackWriteAt - StartAt;

  // products are split into 16-bit pieces of the wide operand
  localparam int unsigned PartW = 16;
  localparam int unsigned XParts = QrXW / PartW;
  localparam int unsigned NumLanes = QrMaxCols - 1;
  localparam int unsigned LowLanes = (NumLanes + 1) / 2;
  localparam int unsigned LaneW = QrElemW + PartW + 1;
  localparam int unsigned LaneSumW = LaneW + $clog2(NumLanes);
  localparam int unsigned LowMidW = LaneSumW + PartW + 1;
  localparam int unsigned DotSumW = QrElemW + QrXW + $clog2(NumLanes) + 1;
  localparam int unsigned ShiftedW = QrElemW + (1 << QrFxW) - 1;
  localparam int unsigned DiffW = ShiftedW + 1;

  // t * y with t in five pieces, the top one signed
  localparam int unsigned TParts = (QrBackW + PartW - 1) / PartW;
  localparam int unsigned TTopW = QrBackW - (TParts - 1) * PartW;
  localparam int unsigned TyW = PartW + QrYW + 1;
  localparam int unsigned TyTopW = TTopW + QrYW + 1;
  localparam int unsigned PairW = TyW + PartW + 2;
  localparam int unsigned ProdW = QrBackW + QrYW + 1;
  localparam int unsigned RoundShiftW = $clog2(ProdW);

  // x_i rounds at bit 29 + h
  localparam int unsigned RoundBase = 29;

  localparam logic signed [QrBackW-1:0] TMax = {1'b0, {(QrBackW - 1) {1'b1}}};
  localparam logic signed [QrBackW-1:0] TMin = {1'b1, {(QrBackW - 1) {1'b0}}};
  localparam logic signed [QrXW-1:0] XMax = {1'b0, {(QrXW - 1) {1'b1}}};
  localparam logic signed [QrXW-1:0] XMin = {1'b1, {(QrXW - 1) {1'b0}}};

  logic in_valid;
  logic [QrColW-1:0] in_col;
  logic [QrColsW-1:0] in_cols;
  logic [NumSteps:1] valid;

  logic signed [QrElemW-1:0] r_q[NumLanes];
  logic signed [QrXW-1:0] x_q[NumLanes];
  logic signed [QrElemW-1:0] z_q;
  logic [QrFxW-1:0] fx_q;
  logic [QrYW-1:0] y_q[1:7];
  logic signed [HalfExpW-1:0] half_q[1:10];

  logic signed [LaneW-1:0] lane_part_q[NumLanes][XParts];
  logic signed [ShiftedW-1:0] z_shifted_q[2:5];
  logic signed [LaneSumW-1:0] low_lanes_sum[XParts];
  logic signed [LaneSumW-1:0] high_lanes_sum[XParts];
  logic signed [LaneSumW-1:0] low_lanes_sum_q[XParts];
  logic signed [LaneSumW-1:0] high_lanes_sum_q[XParts];
  logic signed [LowMidW-1:0] low_mid_q;
  logic signed [LaneSumW-1:0] high_q;
  logic signed [DotSumW-1:0] dot_q;
  logic signed [DiffW-1:0] diff_q;
  logic diff_clip;
  logic signed [QrBackW-1:0] t_q;
  logic t_sat_q[7:10];

  logic signed [TyW-1:0] ty_part_q[TParts-1];
  logic signed [TyTopW-1:0] ty_top_q;
  logic signed [TyTopW-1:0] ty_top_keep_q;
  logic signed [PairW-1:0] ty_low_q;
  logic signed [PairW-1:0] ty_mid_q;
  logic signed [ProdW-1:0] prod_q;
  logic signed [ProdW-1:0] prod_shifted;
  logic [RoundShiftW-1:0] round_shift;
  logic x_clip;
  logic signed [QrXW-1:0] x_out_q;
  logic x_sat_q;

  if (QrBackWriteAt > QrPipeDepth) begin : g_bad_depth
    $fatal(1, "kc_qr_back_step: the issue pipe ends before the write at I+%0d", QrBackWriteAt);
  end

  // steps in the issue pipe, step k at stage StartAt + k
  assign in_valid = pipe_valid_i[StartAt] && pipe_i[StartAt].op == QrBack;
  assign in_col   = pipe_i[StartAt].col;
  assign in_cols  = pipe_i[StartAt].cols;

  always_comb begin
    for (int step = 1; step <= NumSteps; step++) begin
      valid[step] = pipe_valid_i[StartAt+step] && pipe_i[StartAt+step].op == QrBack;
    end
  end

  // operands, lanes k = i + 1 to cols - 1 only
  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic used;
        used = QrColW'(lane + 1) > in_col && QrColsW'(lane + 1) < in_cols;
        r_q[lane] <= used ? $signed(rrow_i[lane+1]) : '0;
        x_q[lane] <= used ? $signed(x_i[lane+1]) : '0;
      end
      z_q <= $signed(rrow_i[QrBElem]);
      fx_q <= fx_i;
      y_q[1] <= recip_i.y;
      half_q[1] <= recip_i.half_exp;
    end
  end

  // lane products in pieces of x, and z << fx
  always_ff @(posedge clk_i) begin
    if (valid[1]) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int part = 0; part < XParts - 1; part++) begin
          lane_part_q[lane][part] <= r_q[lane] * $signed({1'b0, x_q[lane][part*PartW+:PartW]});
        end
        lane_part_q[lane][XParts-1] <= r_q[lane] * $signed(x_q[lane][QrXW-1-:PartW]);
      end
      z_shifted_q[2] <= ShiftedW'(z_q) <<< fx_q;
      y_q[2] <= y_q[1];
      half_q[2] <= half_q[1];
    end
  end

  // lane sums per piece, in two halves that the next stage adds, so that neither stage sums all
  // seven lanes
  always_comb begin
    for (int part = 0; part < XParts; part++) begin
      low_lanes_sum[part]  = '0;
      high_lanes_sum[part] = '0;
      for (int lane = 0; lane < LowLanes; lane++) begin
        low_lanes_sum[part] = low_lanes_sum[part] + LaneSumW'(lane_part_q[lane][part]);
      end
      for (int lane = LowLanes; lane < NumLanes; lane++) begin
        high_lanes_sum[part] = high_lanes_sum[part] + LaneSumW'(lane_part_q[lane][part]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      low_lanes_sum_q <= low_lanes_sum;
      high_lanes_sum_q <= high_lanes_sum;
      z_shifted_q[3] <= z_shifted_q[2];
      y_q[3] <= y_q[2];
      half_q[3] <= half_q[2];
    end
  end

  // dot product, low and middle pieces
  always_ff @(posedge clk_i) begin
    if (valid[3]) begin
      low_mid_q <= LowMidW'(low_lanes_sum_q[0]) + LowMidW'(high_lanes_sum_q[0]) +
          (LowMidW'(low_lanes_sum_q[1]) <<< PartW) + (LowMidW'(high_lanes_sum_q[1]) <<< PartW);
      high_q <= low_lanes_sum_q[XParts-1] + high_lanes_sum_q[XParts-1];
      z_shifted_q[4] <= z_shifted_q[3];
      y_q[4] <= y_q[3];
      half_q[4] <= half_q[3];
    end
  end

  // dot product, top piece
  always_ff @(posedge clk_i) begin
    if (valid[4]) begin
      dot_q <= DotSumW'(low_mid_q) + (DotSumW'(high_q) <<< (2 * PartW));
      z_shifted_q[5] <= z_shifted_q[4];
      y_q[5] <= y_q[4];
      half_q[5] <= half_q[4];
    end
  end

  // t before saturation
  always_ff @(posedge clk_i) begin
    if (valid[5]) begin
      diff_q <= DiffW'(z_shifted_q[5]) - DiffW'(dot_q);
      y_q[6] <= y_q[5];
      half_q[6] <= half_q[5];
    end
  end

  // t saturated to 76 bits
  assign diff_clip = diff_q > DiffW'(TMax) || diff_q < DiffW'(TMin);

  always_ff @(posedge clk_i) begin
    if (valid[6]) begin
      if (diff_q > DiffW'(TMax)) begin
        t_q <= TMax;
      end else if (diff_q < DiffW'(TMin)) begin
        t_q <= TMin;
      end else begin
        t_q <= QrBackW'(diff_q);
      end
      t_sat_q[7] <= diff_clip;
      y_q[7] <= y_q[6];
      half_q[7] <= half_q[6];
    end
  end

  // t * y in pieces of t
  always_ff @(posedge clk_i) begin
    if (valid[7]) begin
      for (int part = 0; part < TParts - 1; part++) begin
        ty_part_q[part] <= $signed({1'b0, t_q[part*PartW+:PartW]}) * $signed({1'b0, y_q[7]});
      end
      ty_top_q   <= $signed(t_q[QrBackW-1-:TTopW]) * $signed({1'b0, y_q[7]});
      t_sat_q[8] <= t_sat_q[7];
      half_q[8]  <= half_q[7];
    end
  end

  // t * y, pairs of pieces
  always_ff @(posedge clk_i) begin
    if (valid[8]) begin
      ty_low_q <= PairW'(ty_part_q[0]) + (PairW'(ty_part_q[1]) <<< PartW);
      ty_mid_q <= PairW'(ty_part_q[2]) + (PairW'(ty_part_q[3]) <<< PartW);
      ty_top_keep_q <= ty_top_q;
      t_sat_q[9] <= t_sat_q[8];
      half_q[9] <= half_q[8];
    end
  end

  // t * y with the rounding term
  always_ff @(posedge clk_i) begin
    if (valid[9]) begin
      prod_q <= ProdW'(ty_low_q) + (ProdW'(ty_mid_q) <<< (2 * PartW)) +
          (ProdW'(ty_top_keep_q) <<< ((TParts - 1) * PartW)) +
          (ProdW'(1) <<< (int'(RoundBase) + int'(half_q[9])));
      t_sat_q[10] <= t_sat_q[9];
      half_q[10] <= half_q[9];
    end
  end

  // x_i shifted and saturated to 48 bits
  assign round_shift = RoundShiftW'(int'(RoundBase) + 1 + int'(half_q[10]));
  assign prod_shifted = prod_q >>> round_shift;
  assign x_clip = prod_shifted > ProdW'(XMax) || prod_shifted < ProdW'(XMin);

  always_ff @(posedge clk_i) begin
    if (valid[10]) begin
      if (prod_shifted > ProdW'(XMax)) begin
        x_out_q <= XMax;
      end else if (prod_shifted < ProdW'(XMin)) begin
        x_out_q <= XMin;
      end else begin
        x_out_q <= QrXW'(prod_shifted);
      end
      x_sat_q <= x_clip || t_sat_q[10];
    end
  end

  assign out_valid_o = valid[NumSteps];
  assign out_slot_o  = pipe_i[QrBackWriteAt].slot;
  assign out_col_o   = pipe_i[QrBackWriteAt].col;
  assign out_x_o     = x_out_q;
  assign out_sat_o   = x_sat_q;

  // checks
  `KC_ASSERT_KNOWN(back_step_valid_known_a, in_valid)
  `KC_ASSERT(back_step_in_known_a, in_valid |-> !$isunknown({pipe_i[StartAt].slot, in_col, in_cols,
                                                             rrow_i[QrBElem], recip_i, fx_i}))
  `KC_ASSERT(back_step_col_range_a, in_valid |-> QrColsW'(in_col) < in_cols)
  `KC_ASSERT(back_step_round_range_a, in_valid |-> recip_i.half_exp >= -$signed
                                      (HalfExpW'(RoundBase)))
  `KC_ASSERT(back_step_out_known_a, out_valid_o |-> !$isunknown({out_x_o, out_sat_o}))
  `KC_COVER(back_step_t_clip_c, valid[6] && diff_clip)
  `KC_COVER(back_step_x_clip_c, valid[10] && x_clip)
  `KC_COVER(back_step_x_negative_c, out_valid_o && out_x_o < 0)
  `KC_COVER(back_step_back_to_back_c, in_valid && valid[1])
  `KC_COVER(back_step_all_lanes_c, in_valid && in_col == '0 && in_cols == QrColsW'(QrMaxCols))

endmodule
