module tb_kc_qr_rot;
  import kc_pkg::*;
  import kc_qr_pkg::*;

  localparam int NumOps = 30000;
  localparam longint ElemMax = (64'sd1 <<< 27) - 1;
  localparam longint ElemMin = -(64'sd1 <<< 27);

  typedef longint row_t[QrElems];

  typedef struct {
    kc_qr_issue_t issue;
    longint issued;
    // driven by the harness
    row_t rrow;
    logic [4:0] r_shift;
    longint c;
    longint s;
    bit gen_sat;
    logic [DataW-1:0] land;
    // expected
    longint ctx_elem;
    bit check_ctx_elem;
    bit exp_rrow;
    row_t rrow_new;
    bit exp_ctx_wb;
    logic [7:0] nonzero;
    bit sat;
    bit exp_res;
    longint res;
    bit exp_beat;
    logic [DataW-1:0] beat_data;
    bit beat_sat;
  } op_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic issue_valid;
  kc_qr_issue_t issue;
  logic signed [QrElemW-1:0] ctx_elem;
  logic [DataW-1:0] land_data;
  logic gen_valid;
  kc_qr_gen_t gen;
  kc_qr_cs_t [QrNumLanes-1:0] lane_cs;
  kc_qr_row_t rrow;
  kc_qr_fmt_t fmt;
  logic rrow_wr_valid, res_add_valid, ctx_wb_valid, beat_valid;
  kc_qr_rrow_wr_t rrow_wr;
  kc_qr_res_add_t res_add;
  kc_qr_ctx_wb_t ctx_wb;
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

  kc_qr_rot dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_valid_i  (issue_valid),
      .issue_i        (issue),
      .pipe_valid_i   (pipe_valid),
      .pipe_i         (pipe),
      .ctx_elem_o     (ctx_elem),
      .land_data_i    (land_data),
      .gen_valid_i    (gen_valid),
      .gen_i          (gen),
      .lane_cs_i      (lane_cs),
      .rrow_i         (rrow),
      .fmt_i          (fmt),
      .rrow_wr_valid_o(rrow_wr_valid),
      .rrow_wr_o      (rrow_wr),
      .res_add_valid_o(res_add_valid),
      .res_add_o      (res_add),
      .ctx_wb_valid_o (ctx_wb_valid),
      .ctx_wb_o       (ctx_wb),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat)
  );

  // model state
  longint ctx_model[NumSlots][QrNumContexts][QrElems];
  bit ctx_known[NumSlots][QrNumContexts];
  longint r_model[NumSlots][QrMaxCols][QrElems];
  longint ctx_free_at[NumSlots][QrNumContexts];
  longint row_free_at[NumSlots][QrMaxCols];

  op_t ops[longint];
  longint cycle = 0;
  int errors = 0;
  int counts[string];

  function automatic longint sat(longint value, int width, ref bit clipped);
    longint high = (64'sd1 <<< (width - 1)) - 1;
    longint low = -(64'sd1 <<< (width - 1));
    if (value > high) begin
      clipped = 1;
      return high;
    end
    if (value < low) begin
      clipped = 1;
      return low;
    end
    return value;
  endfunction

  function automatic longint rnd(longint value, int q);
    if (q == 0) return value;
    return (value + (64'sd1 <<< (q - 1))) >>> q;
  endfunction

  function automatic void note(string name);
    if (counts.exists(name)) counts[name]++;
    else counts[name] = 1;
  endfunction

  // reference of every op, computed at issue. The harness never issues an op on a context or r
  // row whose write is still in flight, so the state at issue is the state the op sees.
  function automatic op_t model_op(kc_qr_issue_t issue);
    op_t op;
    longint v[QrElems];
    longint a;
    bit clipped;
    op.issue = issue;
    op.issued = cycle;
    op.r_shift = 'x;
    op.land = 'x;
    op.gen_sat = 0;
    op.check_ctx_elem = 0;
    op.exp_rrow = 0;
    op.exp_ctx_wb = 0;
    op.exp_res = 0;
    op.exp_beat = 0;
    op.sat = 0;
    op.nonzero = '0;
    foreach (v[k]) v[k] = ctx_model[issue.slot][issue.ctx][k];
    foreach (op.rrow[k]) op.rrow[k] = r_model[issue.slot][issue.col][k];
    case (issue.op)
      QrMove: begin
        for (int e = 0; e < 16; e++) begin
          a = $urandom_range(3, 0) == 0 ? 0 : longint'($signed(16'($urandom)));
          if ($urandom_range(20, 0) != 0) a = a >>> $urandom_range(15, 0);
          op.land[16*e+:16] = 16'(a);
        end
        for (int k = 0; k < QrElems; k++) begin
          a = (k == QrBElem) ? longint'($signed(op.land[16*QrBElemOut+:16])) :
              longint'($signed(op.land[16*k+:16]));
          clipped = 0;
          v[k] = (k < QrMaxCols && k >= int'(issue.cols)) ? 0 : sat(a <<< issue.shift, 28, clipped);
          if (clipped) op.sat = 1;
          if (k < QrMaxCols && v[k] != 0) op.nonzero[k] = 1;
        end
        if (op.sat) note("move clip");
        foreach (v[k]) ctx_model[issue.slot][issue.ctx][k] = v[k];
        ctx_known[issue.slot][issue.ctx] = 1;
        op.exp_ctx_wb = 1;
      end
      QrZeroRow: begin
        op.land = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        a = longint'($signed(op.land[16*QrBElemOut+:16]));
        if ($urandom_range(15, 0) != 0) a = a >>> issue.shift;
        op.land[16*QrBElemOut+:16] = 16'(a);
        if (((a < 0 ? -a : a) <<< issue.shift) >= (64'sd1 <<< 28)) begin
          op.res = (64'sd1 <<< 56) - 1;
          note("zero row clip");
        end else begin
          op.res = (a <<< issue.shift) * (a <<< issue.shift);
        end
        op.exp_ctx_wb = 1;
        op.exp_res = 1;
      end
      QrLoad: begin
        op.check_ctx_elem = 1;
        op.ctx_elem = v[issue.col];
        for (int k = 0; k < QrElems; k++) begin
          clipped = 0;
          op.rrow_new[k] = sat((v[issue.col] < 0) ? -v[k] : v[k], 28, clipped);
          if (clipped) op.sat = 1;
        end
        if (v[issue.col] < 0) note("load negated");
        if (op.sat) note("load clip");
        foreach (v[k]) r_model[issue.slot][issue.col][k] = op.rrow_new[k];
        ctx_known[issue.slot][issue.ctx] = 0;
        op.exp_rrow = 1;
        op.exp_ctx_wb = 1;
      end
      QrRotate: begin
        real p, q, d;
        longint vn[QrElems];
        op.check_ctx_elem = 1;
        op.ctx_elem = v[issue.col];
        p = real'(op.rrow[issue.col]);
        q = real'(v[issue.col]);
        d = $sqrt(p * p + q * q);
        if (d == 0.0) begin
          p = 1.0;
          d = 1.0;
        end
        op.c = longint'(4194304.0 * p / d);
        op.s = longint'(4194304.0 * q / d);
        op.gen_sat = $urandom_range(50, 0) == 0;
        op.sat = op.gen_sat;
        for (int k = 0; k < QrElems; k++) begin
          clipped = 0;
          op.rrow_new[k] =
              sat((op.c * op.rrow[k] + op.s * v[k] + (64'sd1 <<< 21)) >>> 22, 28, clipped);
          if (clipped) op.sat = 1;
          clipped = 0;
          vn[k]   = sat((op.c * v[k] - op.s * op.rrow[k] + (64'sd1 <<< 21)) >>> 22, 28, clipped);
          if (k == int'(issue.col)) vn[k] = 0;
          else if (clipped) op.sat = 1;
          if (k < QrMaxCols && vn[k] != 0) op.nonzero[k] = 1;
        end
        if (op.sat && !op.gen_sat) note("rotate clip");
        foreach (v[k]) begin
          r_model[issue.slot][issue.col][k]   = op.rrow_new[k];
          ctx_model[issue.slot][issue.ctx][k] = vn[k];
        end
        op.exp_rrow   = 1;
        op.exp_ctx_wb = 1;
        if (op.nonzero == 0) begin
          op.exp_res = 1;
          op.res = vn[QrBElem] * vn[QrBElem];
          note("rotate finished");
        end
      end
      QrWbRow: begin
        op.r_shift   = 5'($urandom_range(13, 0));
        op.beat_data = '0;
        op.beat_sat  = 0;
        if (!issue.empty) begin
          for (int k = int'(issue.col); k < int'(issue.cols); k++) begin
            clipped = 0;
            op.beat_data[16*k+:16] = 16'(sat(rnd(op.rrow[k], op.r_shift), 16, clipped));
            if (clipped) op.beat_sat = 1;
          end
          clipped = 0;
          op.beat_data[16*QrBElemOut+:16] =
              16'(sat(rnd(op.rrow[QrBElem], op.r_shift), 16, clipped));
          if (clipped) op.beat_sat = 1;
          if (op.beat_sat) note("beat clip");
        end else begin
          note("empty beat");
        end
        op.exp_beat = 1;
      end
      default: ;
    endcase
    return op;
  endfunction

  // every lane gets the generator's c and s
  always_comb begin
    for (int k = 0; k < QrNumLanes; k++) begin
      lane_cs[k].c = gen.c;
      lane_cs[k].s = gen.s;
    end
  end

  // drive the inputs that other units give at fixed offsets
  always @(posedge clk_i) begin
    gen_valid <= 1'b0;
    gen <= 'x;
    rrow <= 'x;
    fmt <= 'x;
    land_data <= 'x;
    if (ops.exists(cycle + 1 - QrGenOutAt)) begin
      automatic op_t op = ops[cycle+1-QrGenOutAt];
      if (op.issue.op == QrRotate) begin
        gen_valid <= 1'b1;
        gen.c <= QrCsW'(op.c);
        gen.s <= QrCsW'(op.s);
        gen.sat <= op.gen_sat;
        gen.y <= '0;
        gen.half_exp <= '0;
        gen.root <= '0;
      end
      if (op.issue.op == QrRotate || (op.issue.op == QrWbRow && !op.issue.empty)) begin
        for (int k = 0; k < QrElems; k++) rrow[k] <= QrElemW'(op.rrow[k]);
      end
      if (op.issue.op == QrWbRow) begin
        fmt.r_shift <= op.r_shift;
        fmt.fx <= '0;
      end
    end
    if (ops.exists(cycle + 1 - QrBeatAt)) begin
      automatic op_t op = ops[cycle+1-QrBeatAt];
      if (op.issue.op inside {QrMove, QrZeroRow}) land_data <= op.land;
    end
  end

  task automatic fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // compare the outputs with the ops that are due in this cycle
  always @(posedge clk_i) begin
    if (rst_ni) begin
      op_t op;
      bit  due;
      // context element
      if (ops.exists(cycle - QrOperandAt)) begin
        op = ops[cycle-QrOperandAt];
        if (op.check_ctx_elem && ctx_elem !== QrElemW'(op.ctx_elem))
          fail($sformatf("ctx_elem_o %0d, expected %0d", ctx_elem, op.ctx_elem));
      end
      // beat
      due = ops.exists(cycle - QrBeatAt) && ops[cycle-QrBeatAt].exp_beat;
      if (beat_valid !== due) fail($sformatf("beat_valid_o %b, expected %b", beat_valid, due));
      if (due) begin
        op = ops[cycle-QrBeatAt];
        if (beat.data !== op.beat_data || beat.sat !== op.beat_sat || beat.slot !== op.issue.slot ||
            beat.index !== QrColsW'(op.issue.col) || beat.last !== op.issue.last ||
            beat.strb !== '1 || beat.x_shift !== '0)
          fail($sformatf(
               "beat %h sat %b, expected %h sat %b", beat.data, beat.sat, op.beat_data, op.beat_sat
               ));
        note("beat");
      end
      // r row and context write-back
      due = ops.exists(cycle - QrWriteAt) && ops[cycle-QrWriteAt].exp_rrow;
      if (rrow_wr_valid !== due)
        fail($sformatf("rrow_wr_valid_o %b, expected %b", rrow_wr_valid, due));
      if (due) begin
        op = ops[cycle-QrWriteAt];
        if (rrow_wr.slot !== op.issue.slot || rrow_wr.row !== op.issue.col)
          fail("rrow_wr_o address");
        for (int k = 0; k < QrElems; k++) begin
          if (rrow_wr.data[k] !== QrElemW'(op.rrow_new[k]))
            fail($sformatf(
                 "%s R[%0d] %0d, expected %0d",
                 op.issue.op.name(),
                 k,
                 $signed(
                     rrow_wr.data[k]
                 ),
                 op.rrow_new[k]
                 ));
        end
      end
      due = ops.exists(cycle - QrWriteAt) && ops[cycle-QrWriteAt].exp_ctx_wb;
      if (ctx_wb_valid !== due)
        fail($sformatf("ctx_wb_valid_o %b, expected %b", ctx_wb_valid, due));
      if (due) begin
        op = ops[cycle-QrWriteAt];
        if (ctx_wb.slot !== op.issue.slot || ctx_wb.ctx !== op.issue.ctx ||
            ctx_wb.sat !== op.sat ||
            (op.issue.op inside {QrMove, QrRotate} && ctx_wb.nonzero !== op.nonzero))
          fail($sformatf(
               "%s ctx_wb nonzero %b sat %b, expected %b %b",
               op.issue.op.name(),
               ctx_wb.nonzero,
               ctx_wb.sat,
               op.nonzero,
               op.sat
               ));
        note(op.issue.op.name());
      end
      // residual
      due = ops.exists(cycle - QrResAddAt) && ops[cycle-QrResAddAt].exp_res;
      if (res_add_valid !== due)
        fail($sformatf("res_add_valid_o %b, expected %b", res_add_valid, due));
      if (due) begin
        op = ops[cycle-QrResAddAt];
        if (res_add.slot !== op.issue.slot || res_add.value !== QrResW'(op.res))
          fail($sformatf("%s residual %0d, expected %0d", op.issue.op.name(), res_add.value, op.res
               ));
      end
      if (ops.exists(cycle - QrResAddAt)) ops.delete(cycle - QrResAddAt);
    end
    cycle <= cycle + 1;
  end

  // stimulus
  kc_qr_op_e other_ops[] = '{QrRecip, QrRoot, QrExp, QrBack, QrWbX};
  string required_cases[] = '{
      "rotate finished",
      "rotate clip",
      "load negated",
      "load clip",
      "beat clip",
      "empty beat",
      "move clip",
      "zero row clip"
  };

  function automatic bit try_issue(output kc_qr_issue_t next);
    automatic int pick = $urandom_range(99, 0);
    next = '0;
    next.entry = QrEntryW'($urandom);
    next.last = 1'($urandom);
    next.slot = SlotW'($urandom);
    next.ctx = QrCtxW'($urandom);
    next.col = QrColW'($urandom);
    next.shift = QrShiftW'($urandom_range(12, 0));
    next.cols = QrColsW'($urandom_range(QrMaxCols, 1));
    if (pick < 25) next.op = QrMove;
    else if (pick < 32) next.op = QrZeroRow;
    else if (pick < 42) next.op = QrLoad;
    else if (pick < 82) next.op = QrRotate;
    else if (pick < 92) next.op = QrWbRow;
    else next.op = other_ops[$urandom_range(other_ops.size()-1, 0)];
    if ($urandom_range(7, 0) == 0) next.shift = QrShiftW'($urandom_range(25, 13));
    if ($urandom_range(3, 0) == 0) next.cols = QrColsW'($urandom_range(2, 1));
    if (next.op == QrWbRow) next.col = QrColW'($urandom_range(int'(next.cols) - 1, 0));
    if (next.op inside {QrMove, QrLoad, QrRotate} && ctx_free_at[next.slot][next.ctx] > cycle)
      return 0;
    if (next.op inside {QrLoad, QrRotate, QrWbRow} && row_free_at[next.slot][next.col] > cycle)
      return 0;
    if (next.op inside {QrLoad, QrRotate} && !ctx_known[next.slot][next.ctx]) return 0;
    return 1;
  endfunction

  initial begin
    kc_qr_issue_t next;
    issue_valid = 1'b0;
    issue = 'x;
    foreach (r_model[slot, row, k]) begin
      r_model[slot][row][k] = longint'($signed(28'($urandom))) >>> $urandom_range(20, 0);
      if ($urandom_range(15, 0) == 0)
        r_model[slot][row][k] = ($urandom_range(1, 0) == 1) ? ElemMax : ElemMin;
    end
    foreach (ctx_free_at[slot, ctx]) begin
      ctx_free_at[slot][ctx] = 0;
      ctx_known[slot][ctx]   = 0;
    end
    foreach (row_free_at[slot, row]) row_free_at[slot][row] = 0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);
    @(negedge clk_i);

    for (int i = 0; i < NumOps; i++) begin
      if ($urandom_range(9, 0) != 0 && try_issue(next)) begin
        if (next.op == QrWbRow) next.empty = $urandom_range(7, 0) == 0;
        issue_valid <= 1'b1;
        issue <= next;
        ops[cycle] = model_op(next);
        if (next.op inside {QrMove, QrLoad, QrRotate})
          ctx_free_at[next.slot][next.ctx] = cycle + QrWriteAt + 1;
        if (next.op inside {QrLoad, QrRotate})
          row_free_at[next.slot][next.col] = cycle + QrWriteAt + 1;
        note("issued");
      end else begin
        issue_valid <= 1'b0;
        issue <= 'x;
      end
      @(negedge clk_i);
    end
    issue_valid <= 1'b0;
    issue <= 'x;
    repeat (QrResAddAt + 2) @(posedge clk_i);
    foreach (counts[name]) $display("%s: %0d", name, counts[name]);
    foreach (required_cases[i]) begin
      if (!counts.exists(required_cases[i])) $error("case never reached: %s", required_cases[i]);
    end
    $display("errors: %0d", errors);
    $finish;
  end

endmodule
