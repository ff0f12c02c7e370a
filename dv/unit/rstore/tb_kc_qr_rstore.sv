module tb_kc_qr_rstore;
  import kc_pkg::*;
  import kc_qr_pkg::*;

  localparam int NumCycles = 60000;
  localparam int RotateOps = 40;
  localparam longint ElemMax = (64'sd1 <<< 27) - 1;
  localparam longint ElemMin = -(64'sd1 <<< 27);
  localparam longint ResMax = (64'sd1 <<< 56) - 1;

  typedef enum int {
    PhaseFree,
    PhaseRotate,
    PhaseEnd,
    PhaseExp,
    PhaseWrite,
    PhaseDrain
  } phase_e;

  typedef struct {
    kc_qr_op_e op;
    int col;
    bit empty;
  } pending_t;

  typedef struct {
    bit known;
    longint value;
  } scalar_expect_t;

  typedef struct {
    bit row_known;
    kc_qr_row_t row;
    bit fmt_known;
    kc_qr_fmt_t fmt;
    bit recip_known;
    kc_qr_recip_t recip;
  } row_expect_t;

  typedef struct {
    int slot;
    int col;
  } read_t;

  typedef struct {
    logic [QrMaxCols-1:0] known;
    logic [QrMaxCols-1:0] le;
  } rank_expect_t;

  typedef struct {
    kc_qr_op_e op;
    int slot;
    int col;
  } gen_plan_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic bind_valid;
  kc_qr_bind_t bind_data;
  logic issue_valid;
  kc_qr_issue_t issue;
  logic signed [QrElemW-1:0] diag;
  logic [QrResW-1:0] res_sum;
  kc_qr_row_t rrow;
  kc_qr_fmt_t fmt;
  kc_qr_recip_t recip;
  logic rrow_wr_valid;
  kc_qr_rrow_wr_t rrow_wr;
  logic res_add_valid;
  kc_qr_res_add_t res_add;
  logic gen_valid;
  kc_qr_gen_t gen;
  logic rank_req_valid;
  kc_qr_rank_req_t rank_req;
  logic [QrMaxCols-1:0] rank_le;
  logic exp_valid;
  kc_qr_exp_t exp_data;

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

  kc_qr_rstore dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bind_valid_i    (bind_valid),
      .bind_i          (bind_data),
      .issue_valid_i   (issue_valid),
      .issue_i         (issue),
      .pipe_valid_i    (pipe_valid),
      .pipe_i          (pipe),
      .diag_o          (diag),
      .res_sum_o       (res_sum),
      .rrow_o          (rrow),
      .fmt_o           (fmt),
      .recip_o         (recip),
      .rrow_wr_valid_i (rrow_wr_valid),
      .rrow_wr_i       (rrow_wr),
      .res_add_valid_i (res_add_valid),
      .res_add_i       (res_add),
      .gen_valid_i     (gen_valid),
      .gen_i           (gen),
      .rank_req_valid_i(rank_req_valid),
      .rank_req_i      (rank_req),
      .rank_le_o       (rank_le),
      .exp_valid_o     (exp_valid),
      .exp_o           (exp_data)
  );

  // reference state
  longint r_elem[NumSlots][QrMaxCols][QrElems];
  bit r_known[NumSlots][QrMaxCols];
  bit written[NumSlots][QrMaxCols];
  longint diag_ref[NumSlots][QrMaxCols];
  bit diag_known[NumSlots][QrMaxCols];
  longint res_ref[NumSlots];
  bit res_known[NumSlots];
  kc_qr_recip_t recip_ref[NumSlots][QrMaxCols];
  bit recip_known[NumSlots][QrMaxCols];
  bit recip_job[NumSlots][QrMaxCols];
  longint root_ref[NumSlots];
  bit root_sat_ref[NumSlots];
  kc_qr_fmt_t fmt_ref[NumSlots];
  bit fmt_known[NumSlots];

  // slot flow
  phase_e phase[NumSlots];
  int cols_of[NumSlots];
  int ops_left[NumSlots];
  longint quiet_at[NumSlots];
  longint row_free_at[NumSlots][QrMaxCols];
  longint bind_at[NumSlots];
  pending_t pending[NumSlots][$];

  // plans and expectations by cycle
  kc_qr_rrow_wr_t rrow_plan[longint];
  kc_qr_res_add_t res_plan[longint];
  gen_plan_t gen_plan[longint];
  read_t read_plan[longint];
  int bind_plan[longint];
  scalar_expect_t diag_expect[longint];
  scalar_expect_t res_expect[longint];
  row_expect_t row_expect[longint];
  kc_qr_exp_t exp_expect[longint];
  rank_expect_t rank_expect[longint];

  longint cycle;
  int errors = 0;
  int checks = 0;
  int exp_checks = 0;
  int exp_round_up = 0;
  int exp_fx_set = 0;
  int res_saturated = 0;
  int rank_checks = 0;
  int jobs = 0;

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

  function automatic longint random_below(int length);
    longint value;
    if (length <= 0) return 0;
    value = {$urandom, $urandom};
    return value & ((64'sd1 <<< length) - 1);
  endfunction

  // values of every size, with runs of ones that make the rounding carry
  function automatic longint random_elem(int length);
    longint value;
    case ($urandom_range(
        0, 9
    ))
      0: value = ElemMin;
      1: value = ElemMax;
      2: value = (length >= 16) ? ((64'sd1 <<< length) - 1 - random_below(length - 16)) : 0;
      default: value = random_below(length);
    endcase
    if ($urandom_range(0, 1) && value != ElemMin) value = -value;
    if (value > ElemMax) value = ElemMax;
    if (value < ElemMin) value = ElemMin;
    return value;
  endfunction

  function automatic longint random_diag(int length);
    longint value = magnitude(random_elem(length));
    if (value > ElemMax) value = ElemMax;
    return (value == 0) ? 1 : value;
  endfunction

  function automatic kc_qr_exp_t expect_exp(int slot, int cols);
    kc_qr_exp_t result;
    longint top = root_ref[slot];
    longint z = 0;
    longint rounded;
    int half_min = 1000;
    bit all_recips = 1;
    int shift = 0;
    for (int row = 0; row < cols; row++) begin
      if (written[slot][row]) begin
        for (int elem = 0; elem < QrElems; elem++) begin
          if (magnitude(r_elem[slot][row][elem]) > top) top = magnitude(r_elem[slot][row][elem]);
        end
        if (magnitude(r_elem[slot][row][QrBElem]) > z) z = magnitude(r_elem[slot][row][QrBElem]);
      end
      if (recip_job[slot][row]) begin
        if (int'(recip_ref[slot][row].half_exp) < half_min) begin
          half_min = int'(recip_ref[slot][row].half_exp);
        end
      end else begin
        all_recips = 0;
      end
    end
    if (top >= 32768) shift = bit_length(top) - 15;
    if (shift > 0 && ((top + (64'sd1 <<< (shift - 1))) >>> shift) > 32767) begin
      shift++;
      exp_round_up++;
    end
    rounded = (shift > 0) ? ((root_ref[slot] + (64'sd1 <<< (shift - 1))) >>> shift) :
        root_ref[slot];
    result.slot = SlotW'(slot);
    result.r_shift = QrOutExpW'(shift);
    result.fx = (z == 0 || !all_recips) ? '0 : QrFxW'(35 + half_min - bit_length(z));
    if (result.fx != '0) exp_fx_set++;
    result.residual = (rounded > 32767) ? 16'h7fff : 16'(rounded);
    result.sat = root_sat_ref[slot] || rounded > 32767;
    return result;
  endfunction

  // model effects of the inputs of cycle c
  task automatic apply_updates(longint c);
    if (bind_plan.exists(c)) begin
      int slot = bind_plan[c];
      for (int row = 0; row < QrMaxCols; row++) begin
        written[slot][row]   = 0;
        recip_job[slot][row] = 0;
      end
      res_ref[slot]   = 0;
      res_known[slot] = 1;
    end
    if (rrow_plan.exists(c)) begin
      kc_qr_rrow_wr_t wr = rrow_plan[c];
      for (int elem = 0; elem < QrElems; elem++) begin
        r_elem[wr.slot][wr.row][elem] = longint'($signed(wr.data[elem]));
      end
      r_known[wr.slot][wr.row] = 1;
      written[wr.slot][wr.row] = 1;
      diag_ref[wr.slot][wr.row] = longint'($signed(wr.data[wr.row]));
      diag_known[wr.slot][wr.row] = 1;
    end
    if (res_plan.exists(c)) begin
      longint sum = res_ref[res_plan[c].slot] + longint'(res_plan[c].value);
      if (sum > ResMax) begin
        sum = ResMax;
        res_saturated++;
      end
      res_ref[res_plan[c].slot] = sum;
    end
    if (gen_plan.exists(c)) begin
      gen_plan_t plan = gen_plan[c];
      if (plan.op == QrRecip) begin
        recip_ref[plan.slot][plan.col]   = '{y: gen.y, half_exp: gen.half_exp};
        recip_known[plan.slot][plan.col] = 1;
        recip_job[plan.slot][plan.col]   = 1;
      end else if (plan.op == QrRoot) begin
        root_ref[plan.slot] = longint'(gen.root);
        root_sat_ref[plan.slot] = gen.sat;
      end
    end
    if (exp_expect.exists(c)) begin
      fmt_ref[exp_expect[c].slot]   = '{r_shift: exp_expect[c].r_shift, fx: exp_expect[c].fx};
      fmt_known[exp_expect[c].slot] = 1;
    end
  endtask

  // expected r store read of cycle c + 1, from the state after cycle c
  task automatic plan_read(longint c);
    if (read_plan.exists(c + 1)) begin
      read_t read = read_plan[c+1];
      row_expect_t expect_row;
      expect_row.row_known = r_known[read.slot][read.col];
      for (int elem = 0; elem < QrElems; elem++) begin
        expect_row.row[elem] = QrElemW'(r_elem[read.slot][read.col][elem]);
      end
      expect_row.fmt_known = fmt_known[read.slot];
      expect_row.fmt = fmt_ref[read.slot];
      expect_row.recip_known = recip_known[read.slot][read.col];
      expect_row.recip = recip_ref[read.slot][read.col];
      row_expect[c+2] = expect_row;
    end
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_outputs(longint c);
    if (diag_expect.exists(c) && diag_expect[c].known) begin
      checks++;
      if (diag !== QrElemW'(diag_expect[c].value)) begin
        fail($sformatf("diag %0d, expected %0d", diag, diag_expect[c].value));
      end
    end
    if (res_expect.exists(c) && res_expect[c].known) begin
      checks++;
      if (res_sum !== QrResW'(res_expect[c].value)) begin
        fail($sformatf("res_sum %0h, expected %0h", res_sum, res_expect[c].value));
      end
    end
    if (row_expect.exists(c)) begin
      if (row_expect[c].row_known) begin
        checks++;
        if (rrow !== row_expect[c].row)
          fail($sformatf("rrow %0h, expected %0h", rrow, row_expect[c].row));
      end
      if (row_expect[c].fmt_known) begin
        checks++;
        if (fmt !== row_expect[c].fmt)
          fail($sformatf("fmt %0h, expected %0h", fmt, row_expect[c].fmt));
      end
      if (row_expect[c].recip_known) begin
        checks++;
        if (recip !== row_expect[c].recip) begin
          fail($sformatf("recip %0h, expected %0h", recip, row_expect[c].recip));
        end
      end
    end
    if (exp_expect.exists(c)) begin
      exp_checks++;
      if (exp_valid !== 1'b1 || exp_data !== exp_expect[c]) begin
        fail($sformatf("exp %b %p, expected %p", exp_valid, exp_data, exp_expect[c]));
      end
    end else if (exp_valid !== 1'b0) begin
      fail("exp_valid_o without a QrExp");
    end
    if (rank_expect.exists(c)) begin
      rank_checks++;
      if (((rank_le ^ rank_expect[c].le) & rank_expect[c].known) != '0 || $isunknown(
              rank_le & rank_expect[c].known
          )) begin
        fail($sformatf(
             "rank_le %b, expected %b on %b", rank_le, rank_expect[c].le, rank_expect[c].known));
      end
    end
  endtask

  // one operation of the slot's current phase, or none
  function automatic bit next_op(int slot, longint c, output pending_t op);
    case (phase[slot])
      PhaseRotate: begin
        int row = $urandom_range(0, cols_of[slot] - 1);
        int pick = $urandom_range(0, 9);
        if (ops_left[slot] == 0) return 0;
        if (pick == 0) begin
          op = '{op: QrZeroRow, col: 0, empty: 0};
          return 1;
        end
        if (pick == 1) begin
          op = '{op: QrMove, col: 0, empty: 0};
          return 1;
        end
        if (row_free_at[slot][row] > c) return 0;
        op = '{op: written[slot][row] ? QrRotate : QrLoad, col: row, empty: 0};
        return 1;
      end
      PhaseEnd, PhaseExp, PhaseWrite: begin
        if (pending[slot].size() == 0) return 0;
        op = pending[slot].pop_front();
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  task automatic advance_phase(int slot, longint c);
    case (phase[slot])
      PhaseFree: begin
        if (c >= bind_at[slot] && !bind_plan.exists(c)) begin
          bind_plan[c] = slot;
          phase[slot] = PhaseRotate;
          cols_of[slot] = $urandom_range(1, QrMaxCols);
          ops_left[slot] = $urandom_range(1, RotateOps);
          for (int row = 0; row < QrMaxCols; row++) row_free_at[slot][row] = c + 1;
          quiet_at[slot] = c + 1;
          jobs++;
        end
      end
      PhaseRotate: begin
        if (ops_left[slot] == 0 && c >= quiet_at[slot]) begin
          bit want_recips = $urandom_range(0, 9) < 7;
          int skip = ($urandom_range(0, 9) == 0) ? $urandom_range(0, cols_of[slot] - 1) : -1;
          pending[slot].push_back('{op: QrRoot, col: 0, empty: 0});
          for (int row = 0; row < cols_of[slot]; row++) begin
            if (want_recips && written[slot][row] && row != skip) begin
              pending[slot].push_back('{op: QrRecip, col: row, empty: 0});
            end
          end
          phase[slot] = PhaseEnd;
        end
      end
      PhaseEnd: begin
        if (pending[slot].size() == 0 && c >= quiet_at[slot]) begin
          pending[slot].push_back('{op: QrExp, col: 0, empty: 0});
          phase[slot] = PhaseExp;
        end
      end
      PhaseExp: begin
        if (pending[slot].size() == 0 && c >= quiet_at[slot]) begin
          for (int row = 0; row < cols_of[slot]; row++) begin
            pending[slot].push_back('{op: QrWbRow, col: row, empty: !written[slot][row]});
            if (written[slot][row]) pending[slot].push_back('{op: QrBack, col: row, empty: 0});
          end
          phase[slot] = PhaseWrite;
        end
      end
      PhaseWrite: begin
        if (pending[slot].size() == 0) phase[slot] = PhaseDrain;
      end
      PhaseDrain: begin
        if (c >= quiet_at[slot]) begin
          phase[slot]   = PhaseFree;
          bind_at[slot] = c + $urandom_range(0, 20);
        end
      end
      default: ;
    endcase
  endtask

  // inputs of cycle c
  task automatic drive(longint c);
    int order[NumSlots];
    bit issued = 0;
    pending_t op;

    for (int slot = 0; slot < NumSlots; slot++) advance_phase(slot, c);

    issue_valid = 1'b0;
    issue = '0;
    if ($urandom_range(0, 9) < 8) begin
      for (int slot = 0; slot < NumSlots; slot++) order[slot] = slot;
      order.shuffle();
      foreach (order[index]) begin
        int slot = order[index];
        if (!issued && phase[slot] != PhaseFree && !(bind_plan.exists(
                c
            ) && bind_plan[c] == slot) && next_op(
                slot, c, op
            )) begin
          issued = 1;
          issue_valid = 1'b1;
          issue.op = op.op;
          issue.slot = SlotW'(slot);
          issue.col = QrColW'(op.col);
          issue.cols = QrColsW'(cols_of[slot]);
          issue.empty = op.empty;
          issue.shift = QrShiftW'($urandom);
          issue.entry = QrEntryW'($urandom);
          issue.ctx = QrCtxW'($urandom);
          issue.last = 1'($urandom);
          if (phase[slot] == PhaseRotate && op.op != QrMove) ops_left[slot]--;
          if (quiet_at[slot] < c + QrDoneAt) quiet_at[slot] = c + QrDoneAt;
          diag_expect[c+1] = '{known: diag_known[slot][op.col], value: diag_ref[slot][op.col]};
          res_expect[c+1]  = '{known: res_known[slot], value: res_ref[slot]};
          case (op.op)
            QrLoad, QrRotate: begin
              kc_qr_rrow_wr_t wr;
              int length = $urandom_range(0, 28);
              wr.slot = SlotW'(slot);
              wr.row  = QrColW'(op.col);
              for (int elem = 0; elem < QrElems; elem++) begin
                wr.data[elem] = QrElemW'(random_elem(length));
              end
              wr.data[op.col] = QrElemW'(random_diag($urandom_range(1, 28)));
              rrow_plan[c+QrWriteAt] = wr;
              row_free_at[slot][op.col] = c + QrWriteAt + 1;
            end
            default: ;
          endcase
          if (op.op == QrZeroRow || (op.op == QrRotate && $urandom_range(0, 2) == 0)) begin
            kc_qr_res_add_t add;
            add.slot = SlotW'(slot);
            add.value = ($urandom_range(0, 19) == 0) ? (QrResW'(1) << 55) +
                QrResW'(random_below(54)) : QrResW'(random_below($urandom_range(0, 54)));
            res_plan[c+QrResAddAt] = add;
          end
          if (op.op inside {QrRotate, QrRecip, QrRoot}) begin
            gen_plan[c+QrGenOutAt] = '{op: op.op, slot: slot, col: op.col};
          end
          if (op.op inside {QrRotate, QrBack, QrWbRow}) begin
            read_plan[c+QrRowReadAt] = '{slot: slot, col: op.col};
          end
          if (op.op == QrExp) begin
            exp_expect[c+QrWriteAt] = expect_exp(slot, cols_of[slot]);
          end
        end
      end
    end

    bind_valid = bind_plan.exists(c);
    bind_data  = '0;
    if (bind_valid) begin
      bind_data.slot = SlotW'(bind_plan[c]);
      bind_data.cols = QrColsW'(cols_of[bind_plan[c]]);
      bind_data.epsilon = EpsW'($urandom);
    end

    rrow_wr_valid = rrow_plan.exists(c);
    rrow_wr = rrow_wr_valid ? rrow_plan[c] : 'x;
    res_add_valid = res_plan.exists(c);
    res_add = res_add_valid ? res_plan[c] : 'x;

    gen_valid = gen_plan.exists(c);
    gen = 'x;
    if (gen_valid) begin
      gen.c = QrCsW'($urandom);
      gen.s = QrCsW'($urandom);
      gen.y = QrYW'($urandom);
      gen.half_exp = HalfExpW'($urandom_range(0, 27) - 7);
      gen.root = QrElemW'(random_below($urandom_range(0, 27)));
      gen.sat = $urandom_range(0, 9) == 0;
    end

    // rank requests on slots whose diagonal does not change in this cycle
    rank_req_valid = 1'b0;
    rank_req = 'x;
    if ($urandom_range(0, 3) == 0) begin
      int slot = $urandom_range(0, NumSlots - 1);
      if (!(rrow_wr_valid && rrow_wr.slot == SlotW'(slot))) begin
        rank_expect_t expect_rank;
        rank_req_valid = 1'b1;
        rank_req.slot = SlotW'(slot);
        rank_req.epsilon = EpsW'($urandom);
        rank_req.shift = QrShiftW'($urandom_range(0, 25));
        for (int row = 0; row < QrMaxCols; row++) begin
          expect_rank.known[row] = diag_known[slot][row];
          expect_rank.le[row] = diag_ref[slot][row] <=
              (longint'(rank_req.epsilon) <<< rank_req.shift);
        end
        rank_expect[c+1] = expect_rank;
      end
    end
  endtask

  initial begin
    bind_valid = 1'b0;
    issue_valid = 1'b0;
    rrow_wr_valid = 1'b0;
    res_add_valid = 1'b0;
    gen_valid = 1'b0;
    rank_req_valid = 1'b0;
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
      apply_updates(cycle);
      plan_read(cycle);
      @(posedge clk_i);
      #1;
    end

    $display(
        "rstore: %0d jobs, %0d checks, %0d exponents (%0d rounded up, %0d with fx), %0d rank answers, %0d saturated sums, %0d errors",
        jobs, checks, exp_checks, exp_round_up, exp_fx_set, rank_checks, res_saturated, errors);
    if (errors != 0 || exp_checks < 100 || rank_checks < 1000 || res_saturated == 0) begin
      $error("rstore test failed");
    end
    $finish;
  end

endmodule
