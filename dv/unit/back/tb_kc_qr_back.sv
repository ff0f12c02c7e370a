module tb_kc_qr_back;
  import kc_pkg::*;
  import kc_qr_pkg::*;

  localparam int NumCycles = 60000;
  localparam longint ElemMax = (64'sd1 <<< 27) - 1;
  localparam longint ElemMin = -(64'sd1 <<< 27);

  typedef logic signed [191:0] wide_t;

  typedef enum int {
    PhaseFree,
    PhaseSteps,
    PhaseBeat,
    PhaseDrain
  } phase_e;

  typedef struct {
    kc_qr_row_t   row;
    kc_qr_recip_t recip;
    kc_qr_fmt_t   fmt;
  } operand_t;

  typedef struct {
    int slot;
    int col;
    bit sat;
    longint x;
  } done_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic bind_valid;
  kc_qr_bind_t bind_data;
  logic issue_valid;
  kc_qr_issue_t issue;
  kc_qr_row_t rrow;
  kc_qr_recip_t recip;
  kc_qr_fmt_t fmt;
  logic back_done_valid;
  kc_qr_back_done_t back_done;
  logic beat_valid;
  kc_qr_beat_t beat;

  always #5 clk_i = ~clk_i;

  logic [QrPipeDepth:1] pipe_valid;
  kc_qr_issue_t [QrPipeDepth:1] pipe;

  kc_qr_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid),
      .issue_i      (issue),
      .pipe_valid_o (pipe_valid),
      .pipe_o       (pipe)
  );

  kc_qr_back dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bind_valid_i     (bind_valid),
      .bind_i           (bind_data),
      .pipe_valid_i     (pipe_valid),
      .pipe_i           (pipe),
      .rrow_i           (rrow),
      .recip_i          (recip),
      .fmt_i            (fmt),
      .back_done_valid_o(back_done_valid),
      .back_done_o      (back_done),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat)
  );

  // reference state of each slot's job
  longint r_elem[NumSlots][QrMaxCols][QrElems];
  longint y_of[NumSlots][QrMaxCols];
  int half_of[NumSlots][QrMaxCols];
  int fx_of[NumSlots];
  longint x_ref[NumSlots][QrMaxCols];

  phase_e phase[NumSlots];
  int cols_of[NumSlots];
  int next_col[NumSlots];
  longint ready_at[NumSlots];
  longint bind_at[NumSlots];

  int bind_plan[longint];
  operand_t operand_plan[longint];
  done_t done_expect[longint];
  kc_qr_beat_t beat_expect[longint];

  longint cycle;
  int errors = 0;
  int steps = 0;
  int beats = 0;
  int jobs = 0;
  int t_clips = 0;
  int x_clips = 0;
  int negative = 0;
  int round_ups = 0;

  function automatic longint random_below(int length);
    longint value;
    if (length <= 0) return 0;
    value = {$urandom, $urandom};
    return value & ((64'sd1 <<< length) - 1);
  endfunction

  function automatic longint random_elem(int length);
    longint value = random_below(length);
    if ($urandom_range(0, 1)) value = -value;
    if ($urandom_range(0, 30) == 0) value = $urandom_range(0, 1) ? ElemMax : ElemMin;
    if (value > ElemMax) value = ElemMax;
    if (value < ElemMin) value = ElemMin;
    return value;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  // x_i of the specification, from the reference x of the earlier steps
  function automatic done_t step_result(int slot, int col);
    done_t result;
    wide_t t = wide_t'(r_elem[slot][col][QrBElem]) <<< fx_of[slot];
    wide_t t_max = (wide_t'(1) <<< (QrBackW - 1)) - 1;
    wide_t x_max = (wide_t'(1) <<< (QrXW - 1)) - 1;
    wide_t product;
    result.slot = slot;
    result.col  = col;
    result.sat  = 0;
    for (int k = col + 1; k < cols_of[slot]; k++) begin
      t = t - wide_t'(r_elem[slot][col][k]) * wide_t'(x_ref[slot][k]);
    end
    if (t > t_max) begin
      t = t_max;
      result.sat = 1;
      t_clips++;
    end else if (t < -t_max - 1) begin
      t = -t_max - 1;
      result.sat = 1;
      t_clips++;
    end
    product = (t * wide_t'(y_of[slot][col]) + (wide_t'(1) <<< (29 + half_of[slot][col]))) >>>
        (30 + half_of[slot][col]);
    if (product > x_max) begin
      product = x_max;
      result.sat = 1;
      x_clips++;
    end else if (product < -x_max - 1) begin
      product = -x_max - 1;
      result.sat = 1;
      x_clips++;
    end
    result.x = longint'(product);
    return result;
  endfunction

  function automatic kc_qr_beat_t beat_result(int slot, bit last);
    kc_qr_beat_t result;
    longint top = 0;
    int shift = 0;
    result = '0;
    for (int i = 0; i < cols_of[slot]; i++) begin
      if (magnitude(x_ref[slot][i]) > top) top = magnitude(x_ref[slot][i]);
    end
    if (top >= 32768) shift = bit_length(top) - 15;
    if (shift > 0 && ((top + (64'sd1 <<< (shift - 1))) >>> shift) > 32767) begin
      shift++;
      round_ups++;
    end
    for (int i = 0; i < cols_of[slot]; i++) begin
      longint value = x_ref[slot][i];
      if (shift > 0) value = (value + (64'sd1 <<< (shift - 1))) >>> shift;
      if (value > 32767) begin
        value = 32767;
        result.sat = 1;
      end else if (value < -32768) begin
        value = -32768;
        result.sat = 1;
      end
      result.data[16*i+:16] = 16'(value);
      result.strb[2*i+:2]   = 2'b11;
    end
    result.slot = SlotW'(slot);
    result.index = QrColsW'(QrMaxCols);
    result.last = last;
    result.x_shift = QrXExpW'(shift);
    return result;
  endfunction

  // a new problem for the slot; some are built so that x_0 = z_0 exactly, to reach the
  // rounding of the output shift
  task automatic new_job(int slot);
    bit exact = $urandom_range(0, 7) == 0;
    int length = $urandom_range(1, 28);
    cols_of[slot] = exact ? 1 : $urandom_range(1, QrMaxCols);
    fx_of[slot]   = exact ? 0 : $urandom_range(0, 54);
    for (int row = 0; row < QrMaxCols; row++) begin
      for (int elem = 0; elem < QrElems; elem++) begin
        r_elem[slot][row][elem] = random_elem(length);
      end
      r_elem[slot][row][row] = magnitude(random_elem(length)) + 1;
      if (r_elem[slot][row][row] > ElemMax) r_elem[slot][row][row] = ElemMax;
      y_of[slot][row] = (64'sd1 <<< 22) + random_below(23);
      half_of[slot][row] = $urandom_range(0, 27) - 7;
      if ($urandom_range(0, 3) == 0)
        r_elem[slot][row][QrBElem] = random_elem($urandom_range(0, 12));
    end
    if (exact) begin
      int top = $urandom_range(16, 27);
      y_of[slot][0] = 64'sd1 <<< 23;
      half_of[slot][0] = -7;
      r_elem[slot][0][QrBElem] = (64'sd1 <<< top) - 1 - random_below(top - 16);
    end
    next_col[slot] = cols_of[slot] - 1;
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_outputs(longint c);
    if (done_expect.exists(c)) begin
      done_t expect_done = done_expect[c];
      steps++;
      if (back_done_valid !== 1'b1 || back_done.slot !== SlotW'(expect_done.slot) ||
          back_done.col !== QrColW'(expect_done.col) || back_done.sat !== expect_done.sat) begin
        fail($sformatf(
             "back_done %b %p, expected slot %0d col %0d sat %0d",
             back_done_valid,
             back_done,
             expect_done.slot,
             expect_done.col,
             expect_done.sat
             ));
      end
      if (dut.step_out_x !== QrXW'(expect_done.x)) begin
        fail($sformatf("x %0d, expected %0d", dut.step_out_x, expect_done.x));
      end
      if (expect_done.x < 0) negative++;
    end else if (back_done_valid !== 1'b0) begin
      fail("back_done_valid_o without a step");
    end
    if (beat_expect.exists(c)) begin
      beats++;
      if (beat_valid !== 1'b1 || beat !== beat_expect[c]) begin
        fail($sformatf("beat %b %p, expected %p", beat_valid, beat, beat_expect[c]));
      end
    end else if (beat_valid !== 1'b0) begin
      fail("beat_valid_o without a QrWbX");
    end
  endtask

  task automatic advance_phase(int slot, longint c);
    case (phase[slot])
      PhaseFree: begin
        if (c >= bind_at[slot] && !bind_plan.exists(c)) begin
          bind_plan[c] = slot;
          new_job(slot);
          phase[slot] = PhaseSteps;
          ready_at[slot] = c + 1;
          jobs++;
        end
      end
      PhaseDrain: begin
        if (c >= ready_at[slot]) begin
          phase[slot]   = PhaseFree;
          bind_at[slot] = c + $urandom_range(0, 10);
        end
      end
      default: ;
    endcase
  endtask

  task automatic drive(longint c);
    int order[NumSlots];
    for (int slot = 0; slot < NumSlots; slot++) advance_phase(slot, c);

    issue_valid = 1'b0;
    issue = 'x;
    if ($urandom_range(0, 9) < 9) begin
      for (int slot = 0; slot < NumSlots; slot++) order[slot] = slot;
      order.shuffle();
      foreach (order[index]) begin
        int slot = order[index];
        if (!issue_valid && (phase[slot] inside {PhaseSteps, PhaseBeat}) && c >= ready_at[slot]
            && !(bind_plan.exists(
                c
            ) && bind_plan[c] == slot)) begin
          issue_valid = 1'b1;
          issue = '0;
          issue.slot = SlotW'(slot);
          issue.cols = QrColsW'(cols_of[slot]);
          issue.shift = QrShiftW'($urandom);
          issue.ctx = QrCtxW'($urandom);
          issue.entry = QrEntryW'($urandom);
          issue.last = 1'($urandom);
          if (phase[slot] == PhaseSteps) begin
            int col = next_col[slot];
            done_t result = step_result(slot, col);
            operand_t operand;
            issue.op  = QrBack;
            issue.col = QrColW'(col);
            for (int elem = 0; elem < QrElems; elem++) begin
              operand.row[elem] = QrElemW'(r_elem[slot][col][elem]);
            end
            operand.recip.y = QrYW'(y_of[slot][col]);
            operand.recip.half_exp = HalfExpW'(half_of[slot][col]);
            operand.fmt.fx = QrFxW'(fx_of[slot]);
            operand.fmt.r_shift = QrOutExpW'($urandom);
            operand_plan[c+QrGenOutAt] = operand;
            done_expect[c+QrBackWriteAt] = result;
            x_ref[slot][col] = result.x;
            ready_at[slot] = c + QrBackWriteAt + 1;
            if (col == 0) phase[slot] = PhaseBeat;
            else next_col[slot] = col - 1;
          end else begin
            issue.op = QrWbX;
            issue.col = QrColW'($urandom);
            beat_expect[c+QrBeatAt] = beat_result(slot, issue.last);
            ready_at[slot] = c + QrDoneAt;
            phase[slot] = PhaseDrain;
          end
        end
      end
      // other operations pass by without effect
      foreach (order[index]) begin
        int slot = order[index];
        if (!issue_valid && (phase[slot] inside {PhaseSteps, PhaseBeat}) && !(bind_plan.exists(
                c
            ) && bind_plan[c] == slot) && $urandom_range(
                0, 1
            )) begin
          issue_valid = 1'b1;
          issue = '0;
          issue.op = kc_qr_op_e'($urandom_range(0, 6));
          issue.slot = SlotW'(slot);
          issue.col = QrColW'($urandom);
          issue.cols = QrColsW'($urandom_range(1, QrMaxCols));
        end
      end
    end

    bind_valid = bind_plan.exists(c);
    bind_data  = '0;
    if (bind_valid) begin
      bind_data.slot   = SlotW'(bind_plan[c]);
      bind_data.cols   = QrColsW'(cols_of[bind_plan[c]]);
      bind_data.opcode = QrOpSolve;
    end

    if (operand_plan.exists(c)) begin
      rrow  = operand_plan[c].row;
      recip = operand_plan[c].recip;
      fmt   = operand_plan[c].fmt;
    end else begin
      rrow  = 'x;
      recip = 'x;
      fmt   = 'x;
    end
  endtask

  initial begin
    bind_valid  = 1'b0;
    issue_valid = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      phase[slot]   = PhaseFree;
      bind_at[slot] = $urandom_range(0, 40);
    end
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    for (cycle = 0; cycle < NumCycles; cycle++) begin
      drive(cycle);
      @(negedge clk_i);
      check_outputs(cycle);
      @(posedge clk_i);
      #1;
    end

    $display(
        "back: %0d jobs, %0d steps, %0d beats, %0d clipped t, %0d clipped x, %0d negative x, %0d shifts rounded up, %0d errors",
        jobs, steps, beats, t_clips, x_clips, negative, round_ups, errors);
    if (errors != 0 || beats < 100 || t_clips == 0 || round_ups == 0 || negative == 0) begin
      $error("back test failed");
    end
    $finish;
  end

endmodule
