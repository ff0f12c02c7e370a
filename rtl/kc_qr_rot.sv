`include "kc_assert.svh"

module kc_qr_rot
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         issue_valid_i,
    input  kc_qr_issue_t                 issue_i,
    input  logic         [QrPipeDepth:1] pipe_valid_i,
    // no stage past the residual addition, and no entry field, is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_issue_t [QrPipeDepth:1] pipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed  [  QrElemW-1:0] ctx_elem_o,

    input logic       [     DataW-1:0] land_data_i,
    input logic                        gen_valid_i,
    input kc_qr_gen_t                  gen_i,
    input kc_qr_cs_t  [QrNumLanes-1:0] lane_cs_i,
    input kc_qr_row_t                  rrow_i,
    // only the r row shift is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_qr_fmt_t                  fmt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           rrow_wr_valid_o,
    output kc_qr_rrow_wr_t rrow_wr_o,
    output logic           res_add_valid_o,
    output kc_qr_res_add_t res_add_o,
    output logic           ctx_wb_valid_o,
    output kc_qr_ctx_wb_t  ctx_wb_o,
    output logic           beat_valid_o,
    output kc_qr_beat_t    beat_o
);

  // stages, numbered by the cycle after issue in which their logic runs
  localparam int unsigned FetchStage = QrRowReadAt;
  localparam int unsigned ProdStage = QrGenOutAt;
  localparam int unsigned SumStage = ProdStage + 1;
  localparam int unsigned ClipStage = SumStage + 1;
  localparam int unsigned LandStage = QrLandReadAt + 1;
  localparam int unsigned RoundStage = QrGenOutAt;
  localparam int unsigned BeatStage = QrBeatAt;
  localparam int unsigned WriteStage = QrWriteAt;
  localparam int unsigned ResAddStage = QrResAddAt;
  localparam int unsigned LastStage = ResAddStage;

  localparam int unsigned EntryW = SlotW + QrCtxW;
  localparam int unsigned OutElems = DataW / QrOutW;
  localparam int unsigned SplitW = QrElemW / 2;
  localparam int unsigned PartW = 2 * SplitW + 1;
  localparam int unsigned SquareW = 2 * AW;
  localparam int unsigned ShiftedSquareW = SquareW + 2 * ((1 << QrShiftW) - 1);
  localparam logic [QrResW-1:0] ResMax = '1;
  localparam logic signed [2*QrCsW:0] CsNormTolerance = (2 * QrCsW + 1)'(1) <<< 25;

  logic [LastStage:1] valid;

  logic [QrElems-1:0][QrElemW-1:0] issue_elem;
  logic signed [QrElemW-1:0] ctx_elem_q;
  logic [QrElems-1:0][QrElemW-1:0] fetch_elem;

  logic fetch_valid, sum_valid, sum_load, clip_valid, move_valid;
  logic zero_row_at_land, zero_row_at_write, rotate_at_write;
  logic round_valid, beat_step, wr_valid;
  logic prod_rotate_q, prod_load_q;
  logic load_negate_q[ProdStage:QrOperandAt+1];
  logic [QrElems-1:0] clip_zero_v, move_keep, beat_keep;
  logic [QrElems-1:0][AW-1:0] move_elem;

  logic [QrElems-1:0][QrElemW-1:0] r_new, v_new;
  logic [QrElems-1:0] r_sat, v_sat;
  // b does not count toward the nonzero mask
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QrElems-1:0] v_nonzero;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QrElems-1:0][QrOutW-1:0] beat_elem;
  logic [QrElems-1:0] beat_sat;

  logic gen_sat_q[ClipStage:SumStage];
  logic wb_sat_q;
  logic signed [AW-1:0] land_b;
  logic [SquareW-1:0] b_square_q;
  logic [ShiftedSquareW-1:0] b_square_shifted;
  logic [QrResW-1:0] zero_row_value;
  // the square of v_8 takes lane 8's clipped value ahead of its register
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QrElems-1:0][QrElemW-1:0] v_clip;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [QrElemW-1:0] v_last;
  logic signed [SplitW:0] v_last_hi, v_last_lo;
  logic signed [PartW-1:0] v_hi_hi_q, v_hi_lo_q, v_lo_lo_q;
  logic [QrResW-1:0] v_last_square;
  logic res_add_valid_q;
  kc_qr_res_add_t res_add_q;

  logic beat_valid_q;
  logic [SlotW-1:0] beat_slot_q;
  logic [QrColW-1:0] beat_index_q;
  logic beat_last_q;
  logic [OutElems-1:0][QrOutW-1:0] beat_data;

  function automatic logic [EntryW-1:0] entry_of(input logic [SlotW-1:0] slot,
                                                 input logic [QrCtxW-1:0] ctx);
    return {slot, ctx};
  endfunction

  // issued ops that touch the array
  always_comb begin
    for (int n = 1; n <= LastStage; n++) begin
      valid[n] = pipe_valid_i[n] &&
          (pipe_i[n].op inside {QrMove, QrZeroRow, QrLoad, QrRotate, QrWbRow});
    end
  end

  // context element for the generator
  always_ff @(posedge clk_i) begin
    if (issue_valid_i) ctx_elem_q <= issue_elem[issue_i.col];
  end

  // the product stage decodes its op a cycle early to keep the wide enables off the multiplier
  // path, and a load takes its sign from v_col as read at issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_rotate_q <= 1'b0;
      prod_load_q   <= 1'b0;
    end else begin
      prod_rotate_q <= valid[ProdStage-1] && pipe_i[ProdStage-1].op == QrRotate;
      prod_load_q   <= valid[ProdStage-1] && pipe_i[ProdStage-1].op == QrLoad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[QrOperandAt]) load_negate_q[QrOperandAt+1] <= ctx_elem_q[QrElemW-1];
    for (int n = QrOperandAt + 2; n <= ProdStage; n++) begin
      if (valid[n-1]) load_negate_q[n] <= load_negate_q[n-1];
    end
  end

  assign ctx_elem_o = ctx_elem_q;

  // lane controls
  assign fetch_valid = valid[FetchStage] && pipe_i[FetchStage].op inside {QrRotate, QrLoad};
  assign sum_valid = valid[SumStage] && pipe_i[SumStage].op inside {QrRotate, QrLoad};
  assign sum_load = valid[SumStage] && pipe_i[SumStage].op == QrLoad;
  assign clip_valid = valid[ClipStage] && pipe_i[ClipStage].op inside {QrRotate, QrLoad};
  assign move_valid = valid[LandStage] && pipe_i[LandStage].op == QrMove;
  assign zero_row_at_land = valid[LandStage] && pipe_i[LandStage].op == QrZeroRow;
  assign round_valid = valid[RoundStage] && pipe_i[RoundStage].op == QrWbRow &&
      !pipe_i[RoundStage].empty;
  assign beat_step = valid[BeatStage-1] && pipe_i[BeatStage-1].op == QrWbRow;
  assign wr_valid = valid[WriteStage] && pipe_i[WriteStage].op inside {QrMove, QrRotate};
  assign zero_row_at_write = valid[WriteStage] && pipe_i[WriteStage].op == QrZeroRow;
  assign rotate_at_write = valid[WriteStage] && pipe_i[WriteStage].op == QrRotate;

  always_comb begin
    for (int k = 0; k < QrElems; k++) begin
      clip_zero_v[k] = (pipe_i[ClipStage].op == QrRotate) && (k == int'(pipe_i[ClipStage].col));
      if (k == QrBElem) begin
        move_keep[k] = 1'b1;
        move_elem[k] = land_data_i[QrBElemOut*AW+:AW];
        beat_keep[k] = !pipe_i[BeatStage-1].empty;
      end else begin
        move_keep[k] = k < int'(pipe_i[LandStage].cols);
        move_elem[k] = land_data_i[k*AW+:AW];
        beat_keep[k] = !pipe_i[BeatStage-1].empty && (k >= int'(pipe_i[BeatStage-1].col)) &&
            (k < int'(pipe_i[BeatStage-1].cols));
      end
    end
  end

  // lanes
  for (genvar k = 0; k < QrElems; k++) begin : g_lane
    kc_qr_rot_lane u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .issue_entry_i(entry_of(issue_i.slot, issue_i.ctx)),
        .issue_elem_o (issue_elem[k]),
        .fetch_valid_i(fetch_valid),
        .fetch_entry_i(entry_of(pipe_i[FetchStage].slot, pipe_i[FetchStage].ctx)),
        .fetch_elem_o (fetch_elem[k]),
        .prod_valid_i (prod_rotate_q),
        .c_i          (lane_cs_i[k].c),
        .s_i          (lane_cs_i[k].s),
        .r_i          (rrow_i[k]),
        .load_valid_i (prod_load_q),
        .load_negate_i(load_negate_q[ProdStage]),
        .sum_valid_i  (sum_valid),
        .sum_load_i   (sum_load),
        .clip_valid_i (clip_valid),
        .clip_zero_v_i(clip_zero_v[k]),
        .move_valid_i (move_valid),
        .move_keep_i  (move_keep[k]),
        .move_elem_i  (move_elem[k]),
        .move_shift_i (pipe_i[LandStage].shift),
        .round_valid_i(round_valid),
        .round_shift_i(fmt_i.r_shift),
        .beat_valid_i (beat_step),
        .beat_keep_i  (beat_keep[k]),
        .wr_valid_i   (wr_valid),
        .wr_entry_i   (entry_of(pipe_i[WriteStage].slot, pipe_i[WriteStage].ctx)),
        .v_clip_o     (v_clip[k]),
        .r_new_o      (r_new[k]),
        .v_new_o      (v_new[k]),
        .r_sat_o      (r_sat[k]),
        .v_sat_o      (v_sat[k]),
        .v_nonzero_o  (v_nonzero[k]),
        .beat_elem_o  (beat_elem[k]),
        .beat_sat_o   (beat_sat[k])
    );
  end

  // clip of c or s, carried to the write
  always_ff @(posedge clk_i) begin
    if (valid[ProdStage]) gen_sat_q[SumStage] <= prod_rotate_q && gen_i.sat;
    if (valid[SumStage]) gen_sat_q[ClipStage] <= gen_sat_q[SumStage];
    if (valid[ClipStage]) wb_sat_q <= gen_sat_q[ClipStage];
  end

  // r row and context write-back
  assign rrow_wr_valid_o = valid[WriteStage] && pipe_i[WriteStage].op inside {QrLoad, QrRotate};
  assign rrow_wr_o.slot = pipe_i[WriteStage].slot;
  assign rrow_wr_o.row = pipe_i[WriteStage].col;
  assign rrow_wr_o.data = r_new;

  assign ctx_wb_valid_o = valid[WriteStage] && (pipe_i[WriteStage].op != QrWbRow);
  assign ctx_wb_o.slot = pipe_i[WriteStage].slot;
  assign ctx_wb_o.ctx = pipe_i[WriteStage].ctx;

  always_comb begin
    ctx_wb_o.nonzero = '0;
    ctx_wb_o.sat = 1'b0;
    unique case (pipe_i[WriteStage].op)
      QrMove: begin
        ctx_wb_o.nonzero = v_nonzero[QrMaxCols-1:0];
        ctx_wb_o.sat = |v_sat;
      end
      QrLoad:  ctx_wb_o.sat = |r_sat;
      QrRotate: begin
        ctx_wb_o.nonzero = v_nonzero[QrMaxCols-1:0];
        ctx_wb_o.sat = wb_sat_q || (|r_sat) || (|v_sat);
      end
      default: ;
    endcase
  end

  // residual term, b^2 << 2 shift of a zero row or v_8^2 of a finished row
  assign land_b = land_data_i[QrBElemOut*AW+:AW];

  always_ff @(posedge clk_i) begin
    if (zero_row_at_land) b_square_q <= SquareW'(land_b * land_b);
  end

  assign b_square_shifted = ShiftedSquareW'(b_square_q) << {pipe_i[WriteStage].shift, 1'b0};
  assign zero_row_value = (b_square_shifted > ShiftedSquareW'(ResMax)) ? ResMax :
      QrResW'(b_square_shifted);
  assign v_last = v_clip[QrBElem];
  assign v_last_hi = (SplitW + 1)'(v_last >>> SplitW);
  assign v_last_lo = $signed({1'b0, v_last[SplitW-1:0]});

  always_ff @(posedge clk_i) begin
    if (valid[ClipStage] && pipe_i[ClipStage].op == QrRotate) begin
      v_hi_hi_q <= PartW'(v_last_hi * v_last_hi);
      v_hi_lo_q <= PartW'(v_last_hi * v_last_lo);
      v_lo_lo_q <= PartW'(v_last_lo * v_last_lo);
    end
  end

  assign v_last_square = QrResW'((QrResW'(v_hi_hi_q) <<< (2 * SplitW)) +
                                 (QrResW'(v_hi_lo_q) <<< (SplitW + 1)) + QrResW'(v_lo_lo_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_add_valid_q <= 1'b0;
    end else begin
      res_add_valid_q <= zero_row_at_write || (rotate_at_write && v_nonzero[QrMaxCols-1:0] == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[WriteStage]) begin
      res_add_q.slot  <= pipe_i[WriteStage].slot;
      res_add_q.value <= (pipe_i[WriteStage].op == QrZeroRow) ? zero_row_value : v_last_square;
    end
  end

  assign res_add_valid_o = res_add_valid_q;
  assign res_add_o = res_add_q;

  // r row beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_step) begin
      beat_slot_q  <= pipe_i[BeatStage-1].slot;
      beat_index_q <= pipe_i[BeatStage-1].col;
      beat_last_q  <= pipe_i[BeatStage-1].last;
    end
  end

  always_comb begin
    beat_data = '0;
    for (int k = 0; k < QrMaxCols; k++) beat_data[k] = beat_elem[k];
    beat_data[QrBElemOut] = beat_elem[QrBElem];
  end

  assign beat_valid_o = beat_valid_q;

  always_comb begin
    beat_o.slot = beat_slot_q;
    beat_o.index = QrColsW'(beat_index_q);
    beat_o.last = beat_last_q;
    beat_o.strb = '1;
    beat_o.data = beat_data;
    beat_o.x_shift = '0;
    beat_o.sat = |beat_sat;
  end

  // checks
`ifndef SYNTHESIS
  logic ctx_clash, row_clash;
  logic signed [2*QrCsW:0] cs_norm;

  // a context or r row is never issued again before its write-back
  always_comb begin
    ctx_clash = 1'b0;
    row_clash = 1'b0;
    for (int n = 1; n <= WriteStage; n++) begin
      if (valid[n] && pipe_i[n].op inside {QrMove, QrLoad, QrRotate} &&
          issue_i.op inside {QrMove, QrLoad, QrRotate} &&
          entry_of(
              pipe_i[n].slot, pipe_i[n].ctx
          ) == entry_of(
              issue_i.slot, issue_i.ctx
          )) begin
        ctx_clash = 1'b1;
      end
      if (valid[n] && pipe_i[n].op inside {QrLoad, QrRotate} &&
          issue_i.op inside {QrLoad, QrRotate} && pipe_i[n].slot == issue_i.slot &&
          pipe_i[n].col == issue_i.col) begin
        row_clash = 1'b1;
      end
    end
  end

  assign cs_norm = (2 * QrCsW + 1)'(gen_i.c * gen_i.c) + (2 * QrCsW + 1)'(gen_i.s * gen_i.s) -
      ((2 * QrCsW + 1)'(1) <<< (2 * QrCsFrac));
`endif

  `KC_ASSERT_KNOWN(rot_issue_valid_known_a, issue_valid_i)
  `KC_ASSERT(rot_issue_known_a, issue_valid_i |-> !$isunknown(issue_i))
  `KC_ASSERT(rot_ctx_clash_a, issue_valid_i |-> !ctx_clash)
  `KC_ASSERT(rot_row_clash_a, issue_valid_i |-> !row_clash)
  `KC_ASSERT(rot_prod_rotate_a,
             prod_rotate_q == (valid[ProdStage] && pipe_i[ProdStage].op == QrRotate))
  `KC_ASSERT(rot_prod_load_a, prod_load_q == (valid[ProdStage] && pipe_i[ProdStage].op == QrLoad))
  `KC_ASSERT(
      rot_load_sign_a,
      prod_load_q |-> load_negate_q[ProdStage] == fetch_elem[pipe_i[ProdStage].col][QrElemW-1])
  `KC_ASSERT(rot_gen_valid_a, prod_rotate_q |-> gen_valid_i && !$isunknown(gen_i))
  for (genvar k = 0; k < QrElems; k++) begin : g_lane_cs_check
    `KC_ASSERT(rot_lane_cs_a,
               prod_rotate_q |-> lane_cs_i[k].c == gen_i.c && lane_cs_i[k].s == gen_i.s)
  end
  `KC_ASSERT(rot_cs_norm_a,
             prod_rotate_q |-> cs_norm < CsNormTolerance && cs_norm > -CsNormTolerance)
  `KC_ASSERT(rot_rrow_known_a, prod_rotate_q |-> !$isunknown(rrow_i))
  `KC_ASSERT(rot_wb_row_known_a, round_valid |-> !$isunknown({rrow_i, fmt_i.r_shift}))
  `KC_ASSERT(rot_land_known_a, move_valid || zero_row_at_land |-> !$isunknown(land_data_i))
  `KC_ASSERT(rot_one_ctx_write_a,
             wr_valid |-> !zero_row_at_write && !rrow_wr_valid_o || rotate_at_write)
  `KC_ASSERT(rot_ctx_write_known_a, wr_valid |-> !$isunknown(v_new))
  `KC_ASSERT(rot_one_row_write_a,
             rrow_wr_valid_o |-> pipe_i[WriteStage].op inside {QrLoad, QrRotate})
  `KC_ASSERT(rot_row_write_known_a, rrow_wr_valid_o |-> !$isunknown(rrow_wr_o))
  `KC_ASSERT(rot_ctx_wb_ops_a,
             ctx_wb_valid_o |-> pipe_i[WriteStage].op inside {QrMove, QrZeroRow, QrLoad, QrRotate})
  `KC_ASSERT(rot_ctx_wb_known_a, ctx_wb_valid_o |-> !$isunknown(ctx_wb_o))
  `KC_ASSERT(rot_one_res_add_a,
             res_add_valid_o |-> pipe_i[ResAddStage].op inside {QrZeroRow, QrRotate})
  `KC_ASSERT(rot_square_source_a, rotate_at_write |-> v_last_square == QrResW'($signed
                                  (v_new[QrBElem]) * $signed(v_new[QrBElem])))
  `KC_ASSERT(rot_res_add_known_a, res_add_valid_o |-> !$isunknown(res_add_o))
  `KC_ASSERT(rot_beat_ops_a, beat_valid_o |-> pipe_i[BeatStage].op == QrWbRow)
  `KC_ASSERT(rot_empty_beat_zero_a,
             beat_valid_o && pipe_i[BeatStage].empty |-> beat_o.data == '0 && !beat_o.sat)
  `KC_ASSERT(rot_beat_known_a, beat_valid_o |-> !$isunknown(beat_o))
  `KC_COVER(rot_rotate_finished_c, res_add_valid_o && pipe_i[ResAddStage].op == QrRotate)
  `KC_COVER(rot_zero_row_c, res_add_valid_o && pipe_i[ResAddStage].op == QrZeroRow)
  `KC_COVER(rot_zero_row_clip_c, zero_row_at_write && b_square_shifted > ShiftedSquareW'(ResMax))
  `KC_COVER(rot_load_negated_c, prod_load_q && load_negate_q[ProdStage])
  `KC_COVER(rot_load_clip_c, rrow_wr_valid_o && pipe_i[WriteStage].op == QrLoad && |r_sat)
  `KC_COVER(rot_rotate_clip_c, rotate_at_write && ctx_wb_o.sat)
  `KC_COVER(rot_empty_beat_c, beat_valid_o && pipe_i[BeatStage].empty)
  `KC_COVER(rot_beat_clip_c, beat_valid_o && beat_o.sat)
  `KC_COVER(rot_back_to_back_c, prod_rotate_q && sum_valid && clip_valid)

endmodule
