`include "kc_assert.svh"

module kc_dot_array
  import kc_pkg::*;
#(
    parameter int unsigned NumDotUnits = NumDot
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          issue_valid_i,
    input  kc_issue_t     issue_i,
    input  kc_slot_rows_t rows_i,
    output logic          res_ready_valid_o,
    output kc_res_ready_t res_ready_o,
    input  logic          scale_valid_i,
    input  kc_scale_cmd_t scale_i,
    output logic          res_wr_valid_o,
    output kc_slot_wr_t   res_wr_o,
    output logic          col_done_valid_o,
    output kc_col_done_t  col_done_o,
    output logic          pivot_valid_o,
    output kc_pivot_t     pivot_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned HalfLanes = MaxOrder / Halves;
  localparam int unsigned ProdW = 2 * ElemW;
  localparam int unsigned SumW = ProdW + $clog2(MaxOrder);
  localparam int unsigned IssueStages = 4;
  localparam int unsigned ScaleStages = 3;
  localparam int unsigned PartStages = 3;
  localparam int unsigned NumPasses = NumBanks / NumDotUnits;
  localparam int unsigned PassSelW = (NumPasses > 1) ? $clog2(NumPasses) : 1;
  localparam int unsigned GroupRows = (NumDotUnits < 4) ? NumDotUnits : 4;
  localparam int unsigned RowGroups = MaxOrder / GroupRows;
  localparam int unsigned GroupW = GroupRows * AccW;
  localparam int unsigned AlignTop = 38;
  localparam int unsigned AlignW = AW + AlignTop;
  localparam int unsigned AlignShiftW = $clog2(AlignTop + 1);
  localparam int unsigned ShiftAmtW = HalfExpW + 1;
  localparam int unsigned WindowOffset = 4;
  localparam int unsigned DiagHalfExp = 10;
  localparam int unsigned DiagMaxDrop = SqrtW + 1;
  localparam int unsigned DiagW = SqrtW + (1 << (HalfExpW - 1)) - DiagHalfExp;
  localparam int unsigned DropW = $clog2(DiagMaxDrop + 1);
  localparam logic [ElemW-1:0] DiagLimit = {1'b0, {(ElemW - 1) {1'b1}}};
  localparam int unsigned HalfIdxW = IdxW - 1;
  localparam int unsigned SquareSplit = ElemW / 2;
  localparam int unsigned SquarePartW = ElemW + SquareSplit + 1;

  function automatic logic signed [AccW-1:0] sat_acc(input logic signed [AlignW-1:0] value);
    logic fits;
    fits = &value[AlignW-1:AccW-1] || !(|value[AlignW-1:AccW-1]);
    if (fits) return value[AccW-1:0];
    return {value[AlignW-1], {(AccW - 1) {!value[AlignW-1]}}};
  endfunction

  function automatic logic signed [AccW-1:0] align(input logic [AW-1:0] raw,
                                                   input logic [ShiftW-1:0] shift);
    logic [AlignShiftW-1:0] amount;
    logic signed [AlignW-1:0] wide;
    amount = AlignShiftW'(AlignTop) - {1'b0, shift, 1'b0};
    wide   = AlignW'($signed(raw)) <<< amount;
    return sat_acc(wide);
  endfunction

  if (NumDotUnits != 1 && NumDotUnits != 2 && NumDotUnits != 4 && NumDotUnits != 8) begin : g_bad_count
    $fatal(1, "kc_dot_array: NumDotUnits must be 1, 2, 4 or 8, not %0d", NumDotUnits);
  end

  // issue operands
  logic [IdxW-1:0] issue_col;
  logic [IdxW-1:0] issue_next;
  logic issue_dual;
  logic [MaxOrder-1:0] lane_used;
  logic [MaxOrder-1:0][ElemW-1:0] pivot_row;
  logic [MaxOrder-1:0][ElemW-1:0] next_row;
  logic [PassSelW-1:0] issue_pass;
  logic [NumDotUnits-1:0][IdxW-1:0] unit_bank;
  logic [NumDotUnits-1:0][Halves-1:0][MaxOrder-1:0][ElemW-1:0] bank_row;
  logic [NumDotUnits-1:0][MaxOrder-1:0][ElemW-1:0] unit_row;
  logic [NumDotUnits-1:0][MaxOrder-1:0][ElemW-1:0] unit_bcast;
  logic [MaxOrder-1:0][AW-1:0] raw_a;

  assign issue_col  = issue_i.col;
  assign issue_next = issue_i.col + IdxW'(1);
  assign issue_dual = issue_col >= IdxW'(HalfLanes);
  assign pivot_row  = rows_i[issue_col];
  assign next_row   = rows_i[issue_next];
  assign issue_pass = PassSelW'(issue_i.pass);

  always_comb begin
    for (int lane = 0; lane < MaxOrder; lane++) begin
      lane_used[lane] = IdxW'(lane) < issue_col;
    end
  end

  // banks of the pass, unit k serves bank pass * NumDotUnits + k. the select is the registered
  // pass field, so the read data sees one more mux level and no decode.
  for (genvar unit = 0; unit < NumDotUnits; unit++) begin : g_route
    assign unit_bank[unit] = (NumPasses == 1) ? IdxW'(unit) :
        IdxW'(issue_pass) * IdxW'(NumDotUnits) + IdxW'(unit);

    for (genvar half = 0; half < Halves; half++) begin : g_half
      if (NumPasses == 1) begin : g_fixed
        assign bank_row[unit][half] = rows_i[unit+half*HalfLanes];
      end else begin : g_select
        logic [NumPasses-1:0][MaxOrder-1:0][ElemW-1:0] choice;

        for (genvar pass = 0; pass < NumPasses; pass++) begin : g_pass
          assign choice[pass] = rows_i[pass*NumDotUnits+unit+half*HalfLanes];
        end
        assign bank_row[unit][half] = choice[issue_pass];
      end
    end
  end

  // the half that holds pivot row j squares row j+1 for the partial pivot instead of its
  // own residual, which nothing reads. unused lanes clear both operands to keep stale X out.
  for (genvar unit = 0; unit < NumDotUnits; unit++) begin : g_unit_ops
    for (genvar half = 0; half < Halves; half++) begin : g_half
      for (genvar lane = 0; lane < HalfLanes; lane++) begin : g_lane
        localparam int unsigned Lane = half * HalfLanes + lane;

        logic used;
        logic pivot;
        logic [IdxW-1:0] split_row;
        logic [IdxW-1:0] dual_row;
        logic [ElemW-1:0] own_elem;
        logic [ElemW-1:0] bcast_elem;
        logic [ElemW-1:0] next_elem;

        assign split_row = unit_bank[unit] + IdxW'(half * HalfLanes);
        assign dual_row = unit_bank[unit] + IdxW'(HalfLanes);
        assign used = issue_dual ? lane_used[Lane] : lane_used[lane];
        assign pivot = issue_col == (issue_dual ? dual_row : split_row);
        assign own_elem = issue_dual ? bank_row[unit][1][Lane] : bank_row[unit][half][lane];
        assign bcast_elem = issue_dual ? pivot_row[Lane] : pivot_row[lane];
        assign next_elem = issue_dual ? next_row[Lane] : next_row[lane];
        assign unit_row[unit][Lane] = !used ? '0 : pivot ? next_elem : own_elem;
        assign unit_bcast[unit][Lane] = !used ? '0 : pivot ? next_elem : bcast_elem;
      end
    end
  end

  // solve operands, the sum of unit k lands on row 8 + k
  logic issue_solve;
  logic issue_back;
  logic [MaxRhs-1:0][MaxOrder-1:0][ElemW-1:0] rhs_vector;
  logic [MaxRhs-1:0][ElemW-1:0] rhs_value;
  logic [NumDotUnits-1:0][MaxOrder-1:0][ElemW-1:0] solve_row;
  logic [NumDotUnits-1:0][MaxOrder-1:0][ElemW-1:0] solve_bcast;
  logic [NumDotUnits-1:0][MaxOrder-1:0][ElemW-1:0] dot_row;
  logic [NumDotUnits-1:0][MaxOrder-1:0][ElemW-1:0] dot_bcast;

  assign issue_solve = issue_i.step != StepFactor;
  assign issue_back  = issue_i.step == StepBack;

  always_comb begin
    for (int rhs = 0; rhs < MaxRhs; rhs++) begin
      for (int elem = 0; elem < MaxOrder; elem++) begin
        rhs_vector[rhs][elem] = rows_i[2*rhs+elem/HalfLanes][HalfLanes+elem%HalfLanes];
      end
      rhs_value[rhs] = rhs_vector[rhs][issue_col];
    end
    for (int unit = 0; unit < NumDotUnits; unit++) begin
      for (int lane = 0; lane < MaxOrder; lane++) begin
        logic used;
        used = (unit_bank[unit] < IdxW'(MaxRhs)) && (NrhsW'(unit_bank[unit]) < issue_i.nrhs) &&
            (issue_back ? (IdxW'(lane) > issue_col) && (OrderW'(lane) < issue_i.order) :
                          IdxW'(lane) < issue_col);
        solve_row[unit][lane] = !used ? '0 : issue_back ? rows_i[lane][issue_col] : pivot_row[lane];
        solve_bcast[unit][lane] = !used ? '0 :
            rhs_vector[unit_bank[unit][$clog2(MaxRhs)-1:0]][lane];
      end
    end
  end

  assign dot_row   = issue_solve ? solve_row : unit_row;
  assign dot_bcast = issue_solve ? solve_bcast : unit_bcast;

  // raw A of each row, a(j+1,j+1) on row j
  for (genvar row = 0; row < MaxOrder; row++) begin : g_raw
    assign raw_a[row] = (issue_col == IdxW'(row)) ? next_row[issue_next][AW-1:0] :
        rows_i[row][issue_col][AW-1:0];
  end

  // dot units
  logic [NumDotUnits-1:0] unit_valid;
  logic signed [SumW-1:0] unit_sum_lo[NumDotUnits];
  logic signed [SumW-1:0] unit_sum_hi[NumDotUnits];

  for (genvar unit = 0; unit < NumDotUnits; unit++) begin : g_unit
    kc_dot_unit #(
        .NumLanes(MaxOrder)
    ) u_dot_unit (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (issue_valid_i),
        .dual_i  (issue_dual || issue_solve),
        .row_i   (dot_row[unit]),
        .bcast_i (dot_bcast[unit]),
        .valid_o (unit_valid[unit]),
        .sum_lo_o(unit_sum_lo[unit]),
        .sum_hi_o(unit_sum_hi[unit])
    );
  end

  // issue pipeline
  logic [IssueStages-1:0] issue_valid_q;
  kc_issue_t [IssueStages-1:0] issue_q;
  logic [IssueStages-2:0][MaxOrder-1:0][AW-1:0] raw_a_q;
  logic [IssueStages-2:0][MaxRhs-1:0][ElemW-1:0] rhs_value_q;
  logic signed [AccW-1:0] align_q[MaxOrder];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[IssueStages-2:0], issue_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      issue_q[0] <= issue_i;
      raw_a_q[0] <= raw_a;
      rhs_value_q[0] <= rhs_value;
    end
    for (int stage = 1; stage < IssueStages; stage++) begin
      if (issue_valid_q[stage-1]) issue_q[stage] <= issue_q[stage-1];
    end
    for (int stage = 1; stage < IssueStages - 1; stage++) begin
      if (issue_valid_q[stage-1]) begin
        raw_a_q[stage] <= raw_a_q[stage-1];
        rhs_value_q[stage] <= rhs_value_q[stage-1];
      end
    end
  end

  // aligned A
  always_ff @(posedge clk_i) begin
    if (issue_valid_q[IssueStages-2]) begin
      for (int row = 0; row < MaxOrder; row++) begin
        align_q[row] <= align(raw_a_q[IssueStages-2][row], issue_q[IssueStages-2].shift);
      end
      if (issue_q[IssueStages-2].step != StepFactor) begin
        for (int rhs = 0; rhs < MaxRhs; rhs++) begin
          align_q[HalfLanes+rhs] <= AccW'($signed(rhs_value_q[IssueStages-2][rhs])) <<< RhsAlign;
        end
      end
    end
  end

  // residuals, bank b of every pass comes from unit b mod NumDotUnits
  logic signed [SumW-1:0] row_sum[MaxOrder];
  logic [MaxOrder-1:0][AccW-1:0] residual;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      row_sum[bank] = unit_sum_lo[bank%NumDotUnits];
      row_sum[bank+HalfLanes] = unit_sum_hi[bank%NumDotUnits];
    end
    for (int row = 0; row < MaxOrder; row++) begin
      residual[row] = sat_acc(AlignW'(align_q[row]) - AlignW'(row_sum[row]));
    end
  end

  // only the last pass of a column lets the scale go
  logic res_last;

  assign res_last = (NumPasses == 1) || issue_q[IssueStages-1].last;
  assign res_ready_valid_o = issue_valid_q[IssueStages-1] && res_last;
  assign res_ready_o.slot = issue_q[IssueStages-1].slot;
  assign res_ready_o.col = issue_q[IssueStages-1].col;

  // residual buffer, one entry per slot split by row group. a pass writes only the groups of
  // its own banks, so the groups of earlier passes of the column are kept.
  logic [MaxOrder-1:0][AccW-1:0] res_rd;
  logic [RowGroups-1:0] group_write;

  for (genvar group = 0; group < RowGroups; group++) begin : g_resbuf
    localparam int unsigned GroupPass = ((group * GroupRows) % NumBanks) / NumDotUnits;

    assign group_write[group] = issue_valid_q[IssueStages-1] && ((NumPasses == 1) ||
        (PassSelW'(issue_q[IssueStages-1].pass) == PassSelW'(GroupPass)));

    kc_dot_resbuf #(
        .Depth(NumSlots),
        .Width(GroupW)
    ) u_resbuf (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .wr_valid_i(group_write[group]),
        .wr_addr_i (issue_q[IssueStages-1].slot),
        .wr_data_i (residual[group*GroupRows+:GroupRows]),
        .rd_valid_i(scale_valid_i),
        .rd_addr_i (scale_i.slot),
        .rd_data_o (res_rd[group*GroupRows+:GroupRows])
    );
  end

  // scale pipeline
  logic [ScaleStages-1:0] scale_valid_q;
  kc_scale_cmd_t [ScaleStages-1:0] scale_q;
  logic [PartStages-1:0][AccW-1:0] part_q;
  logic signed [ShiftAmtW-1:0] window_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= '0;
    end else begin
      scale_valid_q <= {scale_valid_q[ScaleStages-2:0], scale_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_i) scale_q[0] <= scale_i;
    for (int stage = 1; stage < ScaleStages; stage++) begin
      if (scale_valid_q[stage-1]) scale_q[stage] <= scale_q[stage-1];
    end
    if (scale_valid_q[0]) part_q[0] <= res_rd[scale_q[0].col];
    if (scale_valid_q[1]) part_q[1] <= part_q[0];
  end

  assign window_shift = ShiftAmtW'(scale_q[0].half_exp) + ShiftAmtW'(WindowOffset);

  // scale lanes
  logic [MaxOrder-1:0][ElemW-1:0] lane_value;
  logic [MaxOrder-1:0] lane_sat;

  for (genvar row = 0; row < MaxOrder; row++) begin : g_lane
    kc_scale_lane u_scale_lane (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (scale_valid_q[0]),
        .residual_i(res_rd[row]),
        .shift_i   (window_shift),
        .recip_i   (scale_q[0].recip),
        .value_o   (lane_value[row]),
        .sat_o     (lane_sat[row])
    );
  end

  // diagonal from the root
  logic signed [ShiftAmtW-1:0] diag_exp;
  logic [DropW-1:0] diag_drop;
  logic [DiagW-1:0] diag_wide;
  logic [ElemW-1:0] diag_d;
  logic [ElemW-1:0] diag_q;
  logic diag_sat_d;
  logic diag_sat_q;

  always_comb begin
    diag_exp  = ShiftAmtW'(scale_q[1].half_exp) - ShiftAmtW'(DiagHalfExp);
    diag_drop = '0;
    if (!diag_exp[ShiftAmtW-1]) begin
      diag_wide = DiagW'(scale_q[1].root) << diag_exp;
    end else begin
      // drops past SqrtW + 1 give zero, as the clamped drop does
      diag_drop = (-diag_exp > ShiftAmtW'(DiagMaxDrop)) ? DropW'(DiagMaxDrop) : DropW'(-diag_exp);
      diag_wide = (DiagW'(scale_q[1].root) + (DiagW'(1) << (diag_drop - DropW'(1)))) >> diag_drop;
    end
    diag_sat_d = diag_wide > DiagW'(DiagLimit);
    diag_d = diag_sat_d ? DiagLimit : diag_wide[ElemW-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q[1]) begin
      diag_q <= diag_d;
      diag_sat_q <= diag_sat_d;
    end
  end

  // column assembly
  logic [SlotW-1:0] last_slot;
  logic [IdxW-1:0] last_col;
  logic [OrderW-1:0] last_order;
  logic [MaxOrder-1:0] row_below;
  logic [MaxOrder-1:0][ElemW-1:0] column_d;
  logic column_sat_d;
  logic [IdxW-1:0] next_col;
  logic pivot_due_d;
  logic last_solve;
  logic [NrhsW-1:0] last_nrhs;
  logic [MaxRhs-1:0] rhs_live;

  assign last_slot = scale_q[ScaleStages-1].slot;
  assign last_col = scale_q[ScaleStages-1].col;
  assign last_order = scale_q[ScaleStages-1].order;
  assign last_solve = scale_q[ScaleStages-1].step != StepFactor;
  assign last_nrhs = scale_q[ScaleStages-1].nrhs;
  assign next_col = last_col + IdxW'(1);
  assign pivot_due_d = !last_solve && (({1'b0, last_col} + OrderW'(1)) < last_order);

  // solve step output
  always_comb begin
    for (int rhs = 0; rhs < MaxRhs; rhs++) begin
      rhs_live[rhs] = NrhsW'(rhs) < last_nrhs;
    end
    for (int row = 0; row < MaxOrder; row++) begin
      row_below[row] = (IdxW'(row) > last_col) && (OrderW'(row) < last_order);
      if (last_solve) begin
        column_d[row] = (row < 2 * MaxRhs) ? lane_value[HalfLanes+row/2] : '0;
      end else if (IdxW'(row) == last_col) begin
        column_d[row] = diag_q;
      end else if (row_below[row]) begin
        column_d[row] = lane_value[row];
      end else begin
        column_d[row] = '0;
      end
    end
    if (last_solve) begin
      column_sat_d = |(rhs_live & lane_sat[HalfLanes+:MaxRhs]);
    end else begin
      column_sat_d = diag_sat_q || |(row_below & lane_sat);
    end
  end

  // column write and done
  logic out_valid_q;
  logic [SlotW-1:0] out_slot_q;
  logic [IdxW-1:0] out_col_q;
  logic [OrderW-1:0] out_order_q;
  logic out_solve_q;
  logic [NrhsW-1:0] out_nrhs_q;
  logic [MaxOrder-1:0][ElemW-1:0] out_column_q;
  logic out_sat_q;
  logic out_pivot_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= scale_valid_q[ScaleStages-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q[ScaleStages-1]) begin
      out_slot_q <= last_slot;
      out_col_q <= last_col;
      out_order_q <= last_order;
      out_solve_q <= last_solve;
      out_nrhs_q <= last_nrhs;
      out_column_q <= column_d;
      out_sat_q <= column_sat_d;
      out_pivot_due_q <= pivot_due_d;
    end
  end

  always_comb begin
    res_wr_o.slot = out_slot_q;
    for (int row = 0; row < MaxOrder; row++) begin
      for (int elem = 0; elem < MaxOrder; elem++) begin
        if (out_solve_q) begin
          res_wr_o.mask[row][elem] = (row < 2 * MaxRhs) && (NrhsW'(row / 2) < out_nrhs_q) &&
              (1'(row % 2) == out_col_q[IdxW-1]) &&
              (elem == HalfLanes + int'(out_col_q[HalfIdxW-1:0]));
        end else begin
          res_wr_o.mask[row][elem] = (IdxW'(elem) == out_col_q) && (IdxW'(row) >= out_col_q) &&
              (OrderW'(row) < out_order_q);
        end
        res_wr_o.data[row][elem] = out_column_q[row];
      end
    end
  end

  assign res_wr_valid_o   = out_valid_q;
  assign col_done_valid_o = out_valid_q;
  assign col_done_o.slot  = out_slot_q;
  assign col_done_o.col   = out_col_q;
  assign col_done_o.sat   = out_sat_q;

  // pivot finish
  // row j+1 is squared straight from its lane while the column is assembled, so the pivot
  // follows the column write by one cycle. the square is split on the low half of one operand
  // and the halves are summed with the subtraction a stage later.
  logic signed [ElemW-1:0] next_value;
  logic signed [AccW-1:0] pivot_part;
  logic signed [AlignW-1:0] pivot_full;
  logic square_valid_q;
  logic [SlotW-1:0] square_slot_q;
  logic [IdxW-1:0] square_col_q;
  logic signed [SquarePartW-1:0] square_hi_q;
  logic signed [SquarePartW-1:0] square_lo_q;
  logic pivot_valid_q;
  kc_pivot_t pivot_q;

  assign next_value = lane_value[next_col];
  assign pivot_part = part_q[2];
  assign pivot_full = AlignW'(pivot_part) - (AlignW'(square_hi_q) <<< SquareSplit) -
      AlignW'(square_lo_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      pivot_valid_q  <= 1'b0;
    end else begin
      square_valid_q <= scale_valid_q[ScaleStages-1] && pivot_due_d;
      pivot_valid_q  <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q[ScaleStages-1] && pivot_due_d) begin
      square_slot_q <= last_slot;
      square_col_q <= next_col;
      square_hi_q <= next_value * $signed(next_value[ElemW-1:SquareSplit]);
      square_lo_q <= next_value * $signed({1'b0, next_value[SquareSplit-1:0]});
      part_q[2] <= part_q[1];
    end
    if (square_valid_q) begin
      pivot_q.slot  <= square_slot_q;
      pivot_q.col   <= square_col_q;
      pivot_q.value <= sat_acc(pivot_full);
    end
  end

  assign pivot_valid_o = pivot_valid_q;
  assign pivot_o = pivot_q;

  // input checks
  `KC_ASSERT_KNOWN(issue_valid_known_a, issue_valid_i)
  `KC_ASSERT_KNOWN(scale_valid_known_a, scale_valid_i)
  `KC_ASSERT(issue_known_a, issue_valid_i |-> !$isunknown(issue_i))
  `KC_ASSERT(scale_known_a, scale_valid_i |-> !$isunknown(scale_i))
  logic issue_shape_ok;
  logic scale_shape_ok;

  assign issue_shape_ok = issue_i.order != '0 && issue_i.order <= OrderW'(MaxOrder) &&
      OrderW'(issue_i.col) < issue_i.order;
  assign scale_shape_ok = scale_i.order != '0 && scale_i.order <= OrderW'(MaxOrder) &&
      OrderW'(scale_i.col) < scale_i.order;

  `KC_ASSERT(issue_shape_a, issue_valid_i |-> issue_shape_ok)
  `KC_ASSERT(scale_shape_a, scale_valid_i |-> scale_shape_ok)

  // pipeline checks
  `KC_ASSERT_KNOWN(issue_stage_known_a, issue_valid_q)
  `KC_ASSERT_KNOWN(scale_stage_known_a, scale_valid_q)
  `KC_ASSERT_KNOWN(out_valid_known_a, out_valid_q)
  `KC_ASSERT_KNOWN(square_valid_known_a, square_valid_q)
  `KC_ASSERT_KNOWN(pivot_valid_known_a, pivot_valid_q)
  `KC_ASSERT(unit_aligned_a, unit_valid == {NumDotUnits{issue_valid_q[IssueStages-1]}})
  `KC_ASSERT(col_done_with_res_wr_a, res_wr_valid_o == col_done_valid_o)
  `KC_ASSERT(col_done_known_a, col_done_valid_o |-> !$isunknown(col_done_o))
  `KC_ASSERT(pivot_known_a, pivot_valid_o |-> !$isunknown(pivot_o))

`ifndef SYNTHESIS
  // residual entries awaiting their scale command
  logic [NumSlots-1:0] entry_pending_q;
  logic [NumSlots-1:0][IdxW-1:0] entry_col_q;
  logic [SlotW-1:0] entry_slot;
  logic [IdxW-1:0] entry_col;

  assign entry_slot = issue_q[IssueStages-1].slot;
  assign entry_col  = issue_q[IssueStages-1].col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_pending_q <= '0;
      entry_col_q <= '0;
    end else begin
      if (scale_valid_i) entry_pending_q[scale_i.slot] <= 1'b0;
      if (issue_valid_q[IssueStages-1] && res_last) begin
        entry_pending_q[entry_slot] <= 1'b1;
        entry_col_q[entry_slot] <= entry_col;
      end
    end
  end

  logic scale_needs_entry;
  logic scale_entry_found;
  logic entry_replaceable;

  assign scale_needs_entry = scale_valid_i &&
      ((scale_i.step != StepFactor) || (OrderW'(scale_i.col) + OrderW'(1) < scale_i.order));
  assign scale_entry_found = entry_pending_q[scale_i.slot] &&
      entry_col_q[scale_i.slot] == scale_i.col;
  assign entry_replaceable = !entry_pending_q[entry_slot] ||
      (scale_valid_i && scale_i.slot == entry_slot);

  `KC_ASSERT(scale_entry_match_a, scale_needs_entry |-> scale_entry_found)
  `KC_ASSERT(entry_not_overwritten_a, issue_valid_q[IssueStages-1] |-> entry_replaceable)
`endif

  `KC_ASSERT(issue_nrhs_a,
             issue_valid_i && issue_solve |-> issue_i.nrhs != '0 && issue_i.nrhs <= NrhsW'(MaxRhs))
  `KC_ASSERT(issue_step_a, issue_valid_i |-> issue_i.step != kc_step_e'(2'd3))
  `KC_ASSERT(issue_pass_range_a, issue_valid_i |-> 32'(issue_i.pass) < NumPasses)
  `KC_ASSERT(solve_no_pivot_a, out_valid_q && out_solve_q |-> !out_pivot_due_q)
  `KC_COVER(issue_forward_c, issue_valid_i && issue_i.step == StepForward)
  `KC_COVER(issue_back_c, issue_valid_i && issue_i.step == StepBack)
  `KC_COVER(solve_sat_c, col_done_valid_o && out_solve_q && col_done_o.sat)
  `KC_COVER(issue_split_c, issue_valid_i && !issue_dual)
  `KC_COVER(issue_dual_c, issue_valid_i && issue_dual)
  `KC_COVER(issue_with_scale_c, issue_valid_i && scale_valid_i)
  `KC_COVER(column_sat_c, col_done_valid_o && col_done_o.sat)
  `KC_COVER(last_column_c, res_wr_valid_o && !out_pivot_due_q)

endmodule
