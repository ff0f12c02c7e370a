`include "kc_assert.svh"

module kc_qr_back
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             bind_valid_i,
    input  kc_qr_bind_t                      bind_i,
    input  logic             [QrPipeDepth:1] pipe_valid_i,
    // the later stages belong to the step, and a few fields are read by neither
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_issue_t     [QrPipeDepth:1] pipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kc_qr_row_t                       rrow_i,
    input  kc_qr_recip_t                     recip_i,
    // only fx is used here, r_shift formats the beats of the rotation array
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_fmt_t                       fmt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             back_done_valid_o,
    output kc_qr_back_done_t                 back_done_o,
    output logic                             beat_valid_o,
    output kc_qr_beat_t                      beat_o
);

  localparam int unsigned LastStage = QrBeatAt - 1;
  localparam int unsigned RowAt = QrRowReadAt + 1;
  localparam int unsigned HalfW = QrXW + 2;

  // x beat steps
  localparam int unsigned BeatSteps = 3;
  localparam int unsigned BeatReadAt = QrBeatAt - BeatSteps;

  localparam logic signed [HalfW-1:0] OutMax = HalfW'(2 ** QrOutMagW - 1);
  localparam logic signed [HalfW-1:0] OutMin = -HalfW'(2 ** QrOutMagW);

  typedef logic [QrXW-1:0] mag_t;

  logic step_valid;
  logic [QrMaxCols-1:0][QrXW-1:0] step_x;
  logic [QrMaxCols-1:0][QrXW-1:0] beat_x;
  logic step_out_valid;
  logic [SlotW-1:0] step_out_slot;
  logic [QrColW-1:0] step_out_col;
  logic signed [QrXW-1:0] step_out_x;
  logic step_out_sat;

  mag_t largest_q[NumSlots];
  logic [QrXExpW-1:0] shift_q[NumSlots];
  logic mag_valid_q, top_valid_q, base_valid_q;
  logic [SlotW-1:0] mag_slot_q, top_slot_q, base_slot_q;
  mag_t mag_q, top_q, base_top_q;
  mag_t top_next;
  logic [QrXExpW-1:0] base_q;
  logic top_carry;

  logic [BeatSteps-1:0] beat_at;
  logic signed [QrXW-1:0] beat_x_q[QrMaxCols];
  logic [QrXExpW-1:0] beat_shift_q[1:2];
  logic signed [HalfW-1:0] beat_half_q[QrMaxCols];
  logic signed [HalfW-1:0] beat_round[QrMaxCols];
  logic [QrMaxCols-1:0] beat_clip;
  logic [QrMaxCols-1:0] beat_used;
  logic beat_valid_q;
  kc_qr_beat_t beat_q;

  // x store, one array per element
  for (genvar col = 0; col < QrMaxCols; col++) begin : g_x
    logic [QrXW-1:0] x_q[NumSlots];

    always_ff @(posedge clk_i) begin
      if (step_out_valid && step_out_col == QrColW'(col)) begin
        x_q[step_out_slot] <= step_out_x;
      end
    end

    assign step_x[col] = x_q[pipe_i[RowAt].slot];
    assign beat_x[col] = x_q[pipe_i[BeatReadAt].slot];
  end

  // back substitution step
  assign step_valid = pipe_valid_i[RowAt] && pipe_i[RowAt].op == QrBack;

  kc_qr_back_step u_step (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pipe_valid_i(pipe_valid_i),
      .pipe_i      (pipe_i),
      .rrow_i      (rrow_i),
      .recip_i     (recip_i),
      .fx_i        (fmt_i.fx),
      .x_i         (step_x),
      .out_valid_o (step_out_valid),
      .out_slot_o  (step_out_slot),
      .out_col_o   (step_out_col),
      .out_x_o     (step_out_x),
      .out_sat_o   (step_out_sat)
  );

  assign back_done_valid_o = step_out_valid;
  assign back_done_o.slot  = step_out_slot;
  assign back_done_o.col   = step_out_col;
  assign back_done_o.sat   = step_out_sat;

  // largest |x| of the slot, magnitude
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q  <= 1'b0;
      top_valid_q  <= 1'b0;
      base_valid_q <= 1'b0;
    end else begin
      mag_valid_q  <= step_out_valid;
      top_valid_q  <= mag_valid_q;
      base_valid_q <= top_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_out_valid) begin
      mag_slot_q <= step_out_slot;
      mag_q <= step_out_x[QrXW-1] ? mag_t'(-step_out_x) : mag_t'(step_out_x);
    end
  end

  // largest |x|, update
  assign top_next = (mag_q > largest_q[mag_slot_q]) ? mag_q : largest_q[mag_slot_q];

  always_ff @(posedge clk_i) begin
    if (bind_valid_i) begin
      largest_q[bind_i.slot] <= '0;
    end
    if (mag_valid_q) begin
      largest_q[mag_slot_q] <= top_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_valid_q) begin
      top_slot_q <= mag_slot_q;
      top_q <= top_next;
    end
  end

  // output shift of x before rounding
  always_ff @(posedge clk_i) begin
    if (top_valid_q) begin
      base_slot_q <= top_slot_q;
      base_top_q <= top_q;
      base_q <= QrXExpW'(out_shift_base(QrLengthInW'(top_q)));
    end
  end

  // one more when the largest |x| rounds up to 2^15
  assign top_carry = out_shift_carry(QrLengthInW'(base_top_q), QrLengthW'(base_q));

  always_ff @(posedge clk_i) begin
    if (bind_valid_i) begin
      shift_q[bind_i.slot] <= '0;
    end
    if (base_valid_q) begin
      shift_q[base_slot_q] <= base_q + QrXExpW'(top_carry);
    end
  end

  // x beat
  always_comb begin
    for (int step = 0; step < BeatSteps; step++) begin
      beat_at[step] = pipe_valid_i[BeatReadAt+step] && pipe_i[BeatReadAt+step].op == QrWbX;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_at[0]) begin
      for (int col = 0; col < QrMaxCols; col++) begin
        beat_x_q[col] <= $signed(beat_x[col]);
      end
      beat_shift_q[1] <= shift_q[pipe_i[BeatReadAt].slot];
    end
  end

  // (x + 2^(qx-1)) >> qx is taken as ((2x >> qx) + 1) >> 1, which is equal for every qx and
  // needs no variable rounding constant
  always_ff @(posedge clk_i) begin
    if (beat_at[1]) begin
      for (int col = 0; col < QrMaxCols; col++) begin
        beat_half_q[col] <= (HalfW'(beat_x_q[col]) <<< 1) >>> beat_shift_q[1];
      end
      beat_shift_q[2] <= beat_shift_q[1];
    end
  end

  always_comb begin
    for (int col = 0; col < QrMaxCols; col++) begin
      beat_used[col]  = QrColsW'(col) < pipe_i[QrBeatAt-1].cols;
      beat_round[col] = (beat_half_q[col] + HalfW'(1)) >>> 1;
      beat_clip[col]  = beat_round[col] > OutMax || beat_round[col] < OutMin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_at[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_at[2]) begin
      beat_q.slot  <= pipe_i[QrBeatAt-1].slot;
      beat_q.index <= QrColsW'(QrMaxCols);
      beat_q.last  <= pipe_i[QrBeatAt-1].last;
      beat_q.strb  <= (StrbW'(1) << (2 * pipe_i[QrBeatAt-1].cols)) - StrbW'(1);
      beat_q.data  <= '0;
      for (int col = 0; col < QrMaxCols; col++) begin
        if (beat_used[col]) begin
          if (beat_round[col] > OutMax) begin
            beat_q.data[col*QrOutW+:QrOutW] <= QrOutW'(OutMax);
          end else if (beat_round[col] < OutMin) begin
            beat_q.data[col*QrOutW+:QrOutW] <= QrOutW'(OutMin);
          end else begin
            beat_q.data[col*QrOutW+:QrOutW] <= QrOutW'(beat_round[col]);
          end
        end
      end
      beat_q.x_shift <= beat_shift_q[2];
      beat_q.sat <= (beat_clip & beat_used) != '0;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;

  // checks
  `KC_ASSERT_KNOWN(back_bind_valid_known_a, bind_valid_i)
  `KC_ASSERT_KNOWN(back_pipe_valid_known_a, pipe_valid_i)
  `KC_ASSERT_KNOWN(back_done_valid_known_a, back_done_valid_o)
  `KC_ASSERT_KNOWN(back_beat_valid_known_a, beat_valid_o)
  `KC_ASSERT(back_bind_known_a, bind_valid_i |-> !$isunknown(bind_i))
  `KC_ASSERT(back_done_known_a, back_done_valid_o |-> !$isunknown(back_done_o))
  `KC_ASSERT(back_beat_known_a, beat_valid_o |-> !$isunknown(beat_o))
  `KC_ASSERT(back_beat_cols_a,
             beat_valid_o |-> beat_o.strb != '0 && beat_o.strb[StrbW-1:2*QrMaxCols] == '0)
  `KC_ASSERT(back_beat_index_a, beat_valid_o |-> beat_o.index == QrColsW'(QrMaxCols))
  `KC_ASSERT(
      back_bind_update_a,
      bind_valid_i |-> !(mag_valid_q && mag_slot_q == bind_i.slot) && !(base_valid_q && base_slot_q == bind_i.slot))
  for (genvar stage = 1; stage <= LastStage; stage++) begin : g_bind_check
    `KC_ASSERT(back_bind_stage_idle_a,
               bind_valid_i |-> !(pipe_valid_i[stage] && pipe_i[stage].slot == bind_i.slot))
  end

`ifndef SYNTHESIS
  // shadow bookkeeping for the order of steps and beats
  logic [QrMaxCols-1:0] chk_written_q[NumSlots];
  logic [ NumSlots-1:0] chk_busy_q;
  logic [ NumSlots-1:0] chk_settling;
  logic [QrMaxCols-1:0] chk_lanes;
  logic [QrMaxCols-1:0] chk_cols;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) chk_written_q[slot] <= '0;
      chk_busy_q <= '0;
    end else begin
      if (bind_valid_i) chk_written_q[bind_i.slot] <= '0;
      if (step_out_valid) chk_written_q[step_out_slot][step_out_col] <= 1'b1;
      if (step_valid) chk_busy_q[pipe_i[RowAt].slot] <= 1'b1;
      if (step_out_valid) chk_busy_q[step_out_slot] <= 1'b0;
    end
  end

  always_comb begin
    chk_settling = '0;
    if (mag_valid_q) chk_settling[mag_slot_q] = 1'b1;
    if (top_valid_q) chk_settling[top_slot_q] = 1'b1;
    if (base_valid_q) chk_settling[base_slot_q] = 1'b1;
    chk_cols  = (QrMaxCols'(1) << pipe_i[RowAt].cols) - QrMaxCols'(1);
    chk_lanes = chk_cols & ~((QrMaxCols'(2) << pipe_i[RowAt].col) - QrMaxCols'(1));
  end

  // each step follows the end of the one before it and reads only x written by earlier steps
  `KC_ASSERT(back_step_one_at_a_time_a, step_valid |-> !chk_busy_q[pipe_i[RowAt].slot])
  `KC_ASSERT(
      back_step_order_a,
      step_valid |-> (chk_written_q[pipe_i[RowAt].slot] & chk_lanes) == chk_lanes && !chk_written_q[pipe_i[RowAt].slot][pipe_i[RowAt].col])
  `KC_ASSERT(back_step_inputs_known_a, step_valid |-> !$isunknown({rrow_i, recip_i, fmt_i.fx}))
  `KC_ASSERT(
      back_beat_after_steps_a,
      beat_at[0] |-> !chk_busy_q[pipe_i[BeatReadAt].slot] && !chk_settling[pipe_i[BeatReadAt].slot] && (chk_written_q[pipe_i[BeatReadAt].slot] & ((QrMaxCols'(1) << pipe_i[BeatReadAt].cols) - QrMaxCols'(1))) == ((QrMaxCols'(1) << pipe_i[BeatReadAt].cols) - QrMaxCols'(1)))
  `KC_ASSERT(back_bind_idle_a, bind_valid_i |-> !chk_busy_q[bind_i.slot])
`endif

  `KC_COVER(back_shift_round_up_c, base_valid_q && top_carry)
  `KC_COVER(back_shift_zero_c, base_valid_q && base_q == '0)
  `KC_COVER(back_beat_full_c, beat_valid_o && beat_o.strb == StrbW'({(2 * QrMaxCols) {1'b1}}))
  `KC_COVER(back_beat_one_c, beat_valid_o && beat_o.strb == 32'h3)
  `KC_COVER(back_done_sat_c, back_done_valid_o && back_done_o.sat)
  `KC_COVER(back_beat_and_done_c, beat_valid_o && back_done_valid_o)

endmodule
