module tb_kc_qr_seq;
  import kc_pkg::*;
  import kc_qr_pkg::*;

  localparam int NumJobs = 400;
  localparam int Watchdog = 40000;
  localparam int BufferPlaces = QrWbCredits;

  // events that the unit models send back at fixed offsets
  typedef enum int {
    EvCtxWb,
    EvExp,
    EvBack,
    EvBeat,
    EvLanded,
    EvScan,
    EvRdErr,
    EvRdDone
  } event_e;

  typedef struct {
    longint t;
    event_e kind;
    int slot;
    int ctx;
    int col;
    int entry;
    int index;
    logic [QrMaxCols-1:0] mask;
    bit sat;
    bit last;
  } event_t;

  typedef longint row_t[QrElems];

  typedef struct {
    bit bound;
    int client;
    bit solves;
    int rows;
    int cols;
    int eps;
    int shift;
    int err_row;
    longint a[QrMaxRows][QrElems];
    // datapath model
    row_t r[QrMaxCols];
    bit empty[QrMaxCols];
    row_t ctx[QrNumContexts];
    bit ctx_live[QrNumContexts];
    int ctx_row[QrNumContexts];
    longint rs;
    // hazard bookkeeping: the cycle of the last write of each value
    longint row_w[QrMaxCols];
    int applied_row[QrMaxCols];
    longint ctx_w[QrNumContexts];
    longint rs_w;
    longint gen_w;
    longint exp_w;
    longint back_w;
    longint last_issue;
    int issued;
    // progress
    int next_move;
    int landed_rows;
    int entry_row[QrLandEntries];
    bit err_sent;
    longint err_t;
    bit rd_done_sent;
    bit scan_due;
    int recips;
    int roots;
    int exps;
    int backs;
    int next_back;
    int row_beats;
    bit row_beat_seen[QrMaxCols];
    int x_beats;
    int beats;
    int ranks;
    bit rank_def;
    int fail_col;
    bit sat;
    int r_shift;
    int fx;
    int residual;
    int x_shift;
  } job_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  kc_client_cfg_t [NumClients-1:0] cfg;
  logic bind_valid;
  kc_qr_bind_t bind_req;
  logic scan_valid;
  kc_qr_scan_t scan;
  logic landed_valid;
  kc_qr_landed_t landed;
  logic rd_err_valid;
  logic [SlotW-1:0] rd_err_slot;
  logic rd_done_valid;
  kc_qr_rd_done_t rd_done;
  logic issue_valid;
  kc_qr_issue_t issue;
  logic ctx_wb_valid;
  kc_qr_ctx_wb_t ctx_wb;
  logic rank_req_valid;
  kc_qr_rank_req_t rank_req;
  logic [QrMaxCols-1:0] rank_le;
  logic exp_valid;
  kc_qr_exp_t exp;
  logic back_done_valid;
  kc_qr_back_done_t back_done;
  logic beat_valid;
  kc_qr_beat_t beat;
  logic wb_credit;
  logic job_end_valid;
  kc_qr_job_end_t job_end;

  job_t job[NumSlots];
  event_t pending[$];
  longint cycle = 0;
  longint free_at[NumSlots];
  int jobs_bound = 0;
  int jobs_ended = 0;
  int errors = 0;
  int checks = 0;
  int buffer_used = 0;
  int drain_rate = 0;
  longint last_end = 0;
  int rank_slot = -1;
  int short_chains = 0;
  int min_chain = 1000;
  int issues = 0;
  int issued_since_end[NumClients];
  int shared_reports = 0;
  int rank_def_jobs = 0;
  int err_jobs = 0;
  int solved_jobs = 0;
  int zero_rows = 0;
  int younger_steps = 0;
  int youngest_steps = 0;
  int most_live = 0;
  longint ctx_wb_seen[NumSlots][QrNumContexts];

  always #5 clk_i = ~clk_i;

  kc_qr_seq dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .bind_valid_i     (bind_valid),
      .bind_i           (bind_req),
      .scan_valid_i     (scan_valid),
      .scan_i           (scan),
      .landed_valid_i   (landed_valid),
      .landed_i         (landed),
      .rd_err_valid_i   (rd_err_valid),
      .rd_err_slot_i    (rd_err_slot),
      .rd_done_valid_i  (rd_done_valid),
      .rd_done_i        (rd_done),
      .issue_valid_o    (issue_valid),
      .issue_o          (issue),
      .ctx_wb_valid_i   (ctx_wb_valid),
      .ctx_wb_i         (ctx_wb),
      .rank_req_valid_o (rank_req_valid),
      .rank_req_o       (rank_req),
      .rank_le_i        (rank_le),
      .exp_valid_i      (exp_valid),
      .exp_i            (exp),
      .back_done_valid_i(back_done_valid),
      .back_done_i      (back_done),
      .beat_valid_i     (beat_valid),
      .beat_i           (beat),
      .wb_credit_i      (wb_credit),
      .job_end_valid_o  (job_end_valid),
      .job_end_o        (job_end)
  );

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic int bit_length(longint unsigned value);
    int length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  function automatic longint clip(input longint value, input int width, inout bit sat);
    longint high = (64'sd1 <<< (width - 1)) - 1;
    longint low = -(64'sd1 <<< (width - 1));
    if (value > high) begin
      sat = 1'b1;
      return high;
    end
    if (value < low) begin
      sat = 1'b1;
      return low;
    end
    return value;
  endfunction

  // rotation arithmetic of the specification, with c and s from a real square root; the
  // sequencer never sees the values, only the order in which rows meet R rows
  function automatic void rotate(inout row_t r, inout row_t v, input int j, inout bit sat);
    real d = real'(r[j]) * real'(r[j]) + real'(v[j]) * real'(v[j]);
    longint c = clip(longint'($floor(real'(r[j]) * 4194304.0 / $sqrt(d) + 0.5)), QrCsW, sat);
    longint s = clip(longint'($floor(real'(v[j]) * 4194304.0 / $sqrt(d) + 0.5)), QrCsW, sat);
    row_t r_new, v_new;
    for (int k = 0; k < QrElems; k++) begin
      r_new[k] = clip((c * r[k] + s * v[k] + (64'sd1 <<< 21)) >>> 22, QrElemW, sat);
      v_new[k] = clip((c * v[k] - s * r[k] + (64'sd1 <<< 21)) >>> 22, QrElemW, sat);
    end
    v_new[j] = 0;
    r = r_new;
    v = v_new;
  endfunction

  function automatic void load(output row_t r, input row_t v, input int j, inout bit sat);
    for (int k = 0; k < QrElems; k++) r[k] = clip((v[j] > 0) ? v[k] : -v[k], QrElemW, sat);
  endfunction

  function automatic longint add_res(input longint rs, input longint v8);
    longint sum = rs + v8 * v8;
    longint limit = (64'sd1 <<< QrResW) - 1;
    return (sum > limit) ? limit : sum;
  endfunction

  function automatic void scaled_row(input int slot, input int i, output row_t v);
    for (int k = 0; k < QrElems; k++) v[k] = 0;
    for (int k = 0; k < job[slot].cols; k++) v[k] = job[slot].a[i][k] <<< job[slot].shift;
    v[QrBElem] = job[slot].a[i][QrBElem] <<< job[slot].shift;
  endfunction

  function automatic logic [QrMaxCols-1:0] nonzero_of(input row_t v);
    logic [QrMaxCols-1:0] mask = '0;
    for (int k = 0; k < QrMaxCols; k++) mask[k] = (v[k] != 0);
    return mask;
  endfunction

  function automatic int lowest(input logic [QrMaxCols-1:0] mask);
    for (int k = 0; k < QrMaxCols; k++) if (mask[k]) return k;
    return QrMaxCols;
  endfunction

  // problem
  task automatic make_job(input int slot);
    int kind = $urandom_range(0, 19);
    int zero_col = -1;
    longint column_sum[QrElems];
    longint top = 0;
    job[slot].rows = (kind < 10) ?
        $urandom_range(1, 16) : (kind < 17) ? $urandom_range(17, 64) : $urandom_range(1, 8);
    job[slot].cols = $urandom_range(1, QrMaxCols);
    job[slot].solves = $urandom_range(0, 1);
    job[slot].client = $urandom_range(0, NumClients - 1);
    job[slot].eps = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2000) : $urandom_range(0, 3);
    if ($urandom_range(0, 7) == 0) zero_col = $urandom_range(0, job[slot].cols - 1);
    for (int i = 0; i < job[slot].rows; i++) begin
      bit zero_row = ($urandom_range(0, 9) == 0);
      int density = $urandom_range(0, 3);
      for (int k = 0; k < QrElems; k++) job[slot].a[i][k] = 0;
      for (int k = 0; k < job[slot].cols; k++) begin
        if (!zero_row && k != zero_col && $urandom_range(0, 3) >= density) begin
          job[slot].a[i][k] = longint'($signed(16'($urandom)));
          if ($urandom_range(0, 3) == 0) job[slot].a[i][k] = $signed($urandom_range(0, 6)) - 3;
        end
      end
      job[slot].a[i][QrBElem] = longint'($signed(16'($urandom)));
    end
    for (int k = 0; k < QrElems; k++) begin
      column_sum[k] = 0;
      for (int i = 0; i < job[slot].rows; i++) begin
        if (k < job[slot].cols || k == QrBElem) begin
          column_sum[k] += job[slot].a[i][k] * job[slot].a[i][k];
        end
      end
      if (column_sum[k] > top) top = column_sum[k];
    end
    job[slot].shift = (52 - bit_length(top)) >>> 1;
    if (job[slot].shift > QrMaxShift) job[slot].shift = QrMaxShift;
    job[slot].err_row = -1;
    if ($urandom_range(0, 3) == 0) begin
      job[slot].err_row = (job[slot].rows > QrLandEntries && $urandom_range(0, 2) != 0) ?
          $urandom_range(QrLandEntries, job[slot].rows - 1) : $urandom_range(0, job[slot].rows - 1);
    end
  endtask

  // reference: rows applied one after the other as the specification orders them
  task automatic reference(input int slot, output row_t r[QrMaxCols], output bit empty[QrMaxCols],
                           output longint rs);
    bit sat;
    rs = 0;
    for (int j = 0; j < QrMaxCols; j++) begin
      empty[j] = 1'b1;
      for (int k = 0; k < QrElems; k++) r[j][k] = 0;
    end
    for (int i = 0; i < job[slot].rows; i++) begin
      row_t v;
      bit   consumed = 1'b0;
      scaled_row(slot, i, v);
      for (int j = 0; j < job[slot].cols && !consumed; j++) begin
        if (v[j] == 0) continue;
        if (empty[j]) begin
          load(r[j], v, j, sat);
          empty[j] = 1'b0;
          consumed = 1'b1;
        end else begin
          rotate(r[j], v, j, sat);
        end
      end
      if (!consumed) rs = add_res(rs, v[QrBElem]);
    end
  endtask

  function automatic void post(input event_t ev);
    pending.push_back(ev);
  endfunction

  function automatic event_t blank(input longint t, input event_e kind, input int slot);
    event_t ev;
    ev.t = t;
    ev.kind = kind;
    ev.slot = slot;
    ev.ctx = 0;
    ev.col = 0;
    ev.entry = 0;
    ev.index = 0;
    ev.mask = '0;
    ev.sat = 1'b0;
    ev.last = 1'b0;
    return ev;
  endfunction

  // a row handed to the landing buffer, or the read error that replaces it
  task automatic land_row(input int slot, input int i, input longint t);
    event_t ev;
    if (i == job[slot].err_row) begin
      post(blank(t, EvRdErr, slot));
      post(blank(t + $urandom_range(1, 12), EvRdDone, slot));
      return;
    end
    if (job[slot].err_row >= 0 && i > job[slot].err_row) return;
    ev = blank(t, EvLanded, slot);
    ev.index = i;
    ev.entry = i % QrLandEntries;
    for (int k = 0; k < job[slot].cols; k++) ev.mask[k] = (job[slot].a[i][k] != 0);
    post(ev);
    if (i == job[slot].rows - 1 && job[slot].err_row < 0) begin
      post(blank(t + $urandom_range(1, 8), EvRdDone, slot));
    end
  endtask

  task automatic bind_job(input int slot);
    longint scan_t;
    int first_rows;
    make_job(slot);
    job[slot].bound = 1'b1;
    for (int j = 0; j < QrMaxCols; j++) begin
      job[slot].empty[j] = 1'b1;
      job[slot].row_w[j] = -1;
      job[slot].applied_row[j] = -1;
      job[slot].row_beat_seen[j] = 1'b0;
      for (int k = 0; k < QrElems; k++) job[slot].r[j][k] = 0;
    end
    for (int c = 0; c < QrNumContexts; c++) begin
      job[slot].ctx_live[c] = 1'b0;
      job[slot].ctx_w[c] = -1;
      ctx_wb_seen[slot][c] = -1;
    end
    job[slot].rs = 0;
    job[slot].rs_w = -1;
    job[slot].gen_w = -1;
    job[slot].exp_w = -1;
    job[slot].back_w = -1;
    job[slot].last_issue = -100;
    job[slot].issued = 0;
    job[slot].next_move = 0;
    job[slot].landed_rows = 0;
    job[slot].err_sent = 1'b0;
    job[slot].err_t = -1;
    job[slot].rd_done_sent = 1'b0;
    job[slot].scan_due = 1'b0;
    job[slot].recips = 0;
    job[slot].roots = 0;
    job[slot].exps = 0;
    job[slot].backs = 0;
    job[slot].next_back = job[slot].cols - 1;
    job[slot].row_beats = 0;
    job[slot].x_beats = 0;
    job[slot].beats = 0;
    job[slot].ranks = 0;
    job[slot].sat = 1'b0;
    job[slot].x_shift = 0;

    bind_req = '0;
    bind_req.slot = SlotW'(slot);
    bind_req.tag = QrTagW'($urandom);
    bind_req.client = ClientW'(job[slot].client);
    bind_req.opcode = job[slot].solves ? QrOpSolve : QrOpFactor;
    bind_req.rows = QrRowsW'(job[slot].rows);
    bind_req.cols = QrColsW'(job[slot].cols);
    bind_req.epsilon = EpsW'(job[slot].eps);
    bind_valid = 1'b1;
    jobs_bound++;

    // first read: rows 0 to 15 land while the scan runs, the shift follows the last row
    first_rows = (job[slot].rows < QrLandEntries) ? job[slot].rows : QrLandEntries;
    for (int i = 0; i < first_rows; i++) land_row(slot, i, cycle + 3 + i + $urandom_range(0, 4));
    scan_t = cycle + 4 + job[slot].rows + $urandom_range(0, 6);
    if (job[slot].err_row < 0 || job[slot].err_row >= first_rows) begin
      event_t ev = blank(scan_t, EvScan, slot);
      job[slot].scan_due = 1'b1;
      post(ev);
    end
  endtask

  // the datapath's answer to one issued operation
  task automatic model_issue(input kc_qr_issue_t op);
    int slot = int'(op.slot);
    int j = int'(op.col);
    int c = int'(op.ctx);
    bit sat = 1'b0;
    event_t ev;
    issues++;
    if (!job[slot].bound) begin
      fail($sformatf("issue %s for unbound slot %0d", op.op.name(), slot));
      return;
    end
    issued_since_end[job[slot].client]++;
    job[slot].issued++;
    if (job[slot].err_t >= 0 && cycle > job[slot].err_t) begin
      fail($sformatf("issue %s for slot %0d after its read error", op.op.name(), slot));
    end
    check(op.shift == QrShiftW'(job[slot].shift) && op.cols == QrColsW'(job[slot].cols),
          "issue carries the slot's shift and cols");
    if (op.op != QrBack) job[slot].last_issue = cycle;
    case (op.op)
      QrMove, QrZeroRow: begin
        int   i = job[slot].next_move;
        row_t v;
        check(i < job[slot].rows, "row moved past the last row");
        check(int'(op.entry) == i % QrLandEntries && job[slot].entry_row[op.entry] == i, $sformatf(
              "slot %0d moves entry %0d, expected row %0d", slot, op.entry, i));
        job[slot].entry_row[op.entry] = -1;
        job[slot].next_move++;
        scaled_row(slot, i, v);
        ev = blank(cycle + QrWriteAt, EvCtxWb, slot);
        if (op.op == QrZeroRow) begin
          ev.col = -1;
          check(nonzero_of(v) == '0, "zero row issued for a row with nonzero elements");
          job[slot].rs   = add_res(job[slot].rs, v[QrBElem]);
          job[slot].rs_w = cycle + QrResAddAt;
          zero_rows++;
        end else begin
          check(nonzero_of(v) != '0, "move issued for a zero row");
          check(!job[slot].ctx_live[c], "move into a live context");
          job[slot].ctx[c] = v;
          job[slot].ctx_live[c] = 1'b1;
          job[slot].ctx_row[c] = i;
          begin
            int live = 0;
            for (int o = 0; o < QrNumContexts; o++) live += job[slot].ctx_live[o];
            if (live > most_live) most_live = live;
          end
          job[slot].ctx_w[c] = cycle + QrWriteAt;
          ev.ctx = c;
          ev.mask = nonzero_of(v);
        end
        if (i + QrLandEntries < job[slot].rows) begin
          land_row(slot, i + QrLandEntries, cycle + QrLandReadAt + 1 + $urandom_range(0, 6));
        end
        post(ev);
      end
      QrLoad, QrRotate: begin
        longint chain;
        check(job[slot].ctx_live[c], "step on a context without a row");
        check(job[slot].ctx_w[c] < cycle, "step before the context's write is seen");
        check(job[slot].row_w[j] < cycle, $sformatf(
              "slot %0d step on R row %0d before its write at %0d is seen",
              slot,
              j,
              job[slot].row_w[j]
              ));
        check(lowest(nonzero_of(job[slot].ctx[c])) == j, $sformatf(
              "slot %0d ctx %0d steps at %0d, its next nonzero is %0d",
              slot,
              c,
              j,
              lowest(
                  nonzero_of(job[slot].ctx[c])
              )
              ));
        check(job[slot].empty[j] == (op.op == QrLoad), "load and rotate follow the empty flag");
        chain = cycle - ctx_wb_seen[slot][c];
        if (chain < min_chain) min_chain = int'(chain);
        if (chain == 2) short_chains++;
        check(job[slot].ctx_row[c] > job[slot].applied_row[j], $sformatf(
              "slot %0d row %0d reaches R row %0d after row %0d", slot, job[slot].ctx_row[c], j,
              job[slot].applied_row[j]));
        job[slot].applied_row[j] = job[slot].ctx_row[c];
        begin
          int older = 0;
          for (int o = 0; o < QrNumContexts; o++) begin
            if (o != c && job[slot].ctx_live[o] && job[slot].ctx_row[o] < job[slot].ctx_row[c]) begin
              older++;
              check(lowest(nonzero_of(job[slot].ctx[o])) > j, $sformatf(
                    "slot %0d row %0d steps on R row %0d ahead of row %0d", slot,
                    job[slot].ctx_row[c], j, job[slot].ctx_row[o]));
            end
          end
          if (older > 0) younger_steps++;
          if (older == QrNumContexts - 1) youngest_steps++;
        end
        ev = blank(cycle + QrWriteAt, EvCtxWb, slot);
        ev.ctx = c;
        if (op.op == QrLoad) begin
          load(job[slot].r[j], job[slot].ctx[c], j, sat);
          job[slot].empty[j] = 1'b0;
          job[slot].ctx_live[c] = 1'b0;
        end else begin
          rotate(job[slot].r[j], job[slot].ctx[c], j, sat);
          ev.mask = nonzero_of(job[slot].ctx[c]);
          if (ev.mask == '0) begin
            job[slot].ctx_live[c] = 1'b0;
            job[slot].rs = add_res(job[slot].rs, job[slot].ctx[c][QrBElem]);
            job[slot].rs_w = cycle + QrResAddAt;
          end
        end
        ev.sat = sat || ($urandom_range(0, 199) == 0);
        job[slot].row_w[j] = cycle + QrWriteAt;
        job[slot].ctx_w[c] = cycle + QrWriteAt;
        post(ev);
      end
      QrRecip: begin
        check(job[slot].solves && !job[slot].rank_def, "reciprocal for a job that does not solves");
        check(j == job[slot].recips, "reciprocals in column order");
        check(job[slot].row_w[j] < cycle, "reciprocal before the R row is written");
        job[slot].recips++;
        job[slot].gen_w = cycle + QrGenOutAt;
      end
      QrRoot: begin
        check(job[slot].ranks == 1, "root before the rank check");
        check(job[slot].rs_w < cycle, "root before the last residual term is added");
        job[slot].roots++;
        job[slot].gen_w = cycle + QrGenOutAt;
      end
      QrExp: begin
        check(
            job[slot].roots == 1 && job[slot].recips == ((job[slot].solves && !job[slot].rank_def) ?
              job[slot].cols : 0),
            "exponents before every reciprocal and the root");
        check(job[slot].gen_w < cycle, "exponents before the generator results are stored");
        job[slot].exps++;
        job[slot].r_shift = $urandom_range(0, 31);
        job[slot].fx = $urandom_range(0, 63);
        job[slot].residual = $urandom_range(0, 65535);
        ev = blank(cycle + QrWriteAt, EvExp, slot);
        ev.sat = ($urandom_range(0, 19) == 0);
        job[slot].exp_w = cycle + QrWriteAt;
        post(ev);
      end
      QrBack: begin
        check(job[slot].solves && !job[slot].rank_def,
              "back substitution for a job that does not solves");
        check(job[slot].exp_w >= 0 && job[slot].exp_w < cycle,
              "back substitution before the exponents");
        check(j == job[slot].next_back, $sformatf(
              "back step %0d, expected %0d", j, job[slot].next_back));
        check(job[slot].back_w < cycle, "back step before the previous one is written");
        job[slot].next_back--;
        job[slot].backs++;
        job[slot].back_w = cycle + QrBackWriteAt;
        ev = blank(cycle + QrBackWriteAt, EvBack, slot);
        ev.col = j;
        ev.sat = ($urandom_range(0, 29) == 0);
        post(ev);
      end
      QrWbRow, QrWbX: begin
        int total = job[slot].cols + ((job[slot].solves && !job[slot].rank_def) ? 1 : 0);
        check(job[slot].exp_w >= 0 && job[slot].exp_w < cycle, "writeback before the exponents");
        job[slot].beats++;
        check(op.last == (job[slot].beats == total), "last marks the final beat");
        ev = blank(cycle + QrBeatAt, EvBeat, slot);
        ev.last = op.last;
        ev.sat = ($urandom_range(0, 29) == 0);
        if (op.op == QrWbRow) begin
          check(!job[slot].row_beat_seen[j], "R row written back twice");
          check(op.empty == job[slot].empty[j], "writeback carries the empty flag");
          check(job[slot].row_w[j] < cycle, "writeback before the R row is written");
          job[slot].row_beat_seen[j] = 1'b1;
          job[slot].row_beats++;
          ev.index = j;
        end else begin
          check(job[slot].solves && !job[slot].rank_def, "x beat for a job that does not solves");
          check(job[slot].backs == job[slot].cols && job[slot].back_w < cycle,
                "x beat before the last back step is written");
          job[slot].x_beats++;
          job[slot].x_shift = $urandom_range(0, 63);
          ev.index = QrMaxCols;
        end
        post(ev);
      end
      default: fail("unknown operation");
    endcase
  endtask

  task automatic check_end(input kc_qr_job_end_t e);
    int slot = int'(e.slot);
    row_t r_ref[QrMaxCols];
    bit empty_ref[QrMaxCols];
    longint rs_ref;
    if (!job[slot].bound) begin
      fail($sformatf("job end for unbound slot %0d", slot));
      return;
    end
    check(job[slot].rd_done_sent, "job end before the end of the reads");
    // every issue cycle up to this one is reported once, with the client that took it
    begin
      int clients_seen = 0;
      for (int client = 0; client < NumClients; client++) begin
        check(int'(e.issued[client]) == issued_since_end[client], $sformatf(
              "job end of slot %0d reports %0d issues of client %0d, %0d seen", slot,
              e.issued[client], client, issued_since_end[client]));
        if (issued_since_end[client] != 0) clients_seen++;
        issued_since_end[client] = 0;
      end
      if (clients_seen > 1) shared_reports++;
    end
    check(job[slot].issued <= (job[slot].rows + 3) * (job[slot].cols + 1), $sformatf(
          "slot %0d took %0d issues, more than (m + 3)(n + 1)", slot, job[slot].issued));
    foreach (pending[n]) begin
      if (pending[n].slot == slot && pending[n].kind inside {EvCtxWb, EvExp, EvBack, EvBeat}) begin
        fail($sformatf("slot %0d released with %s in flight", slot, pending[n].kind.name()));
      end
    end
    if (job[slot].err_row >= 0) begin
      err_jobs++;
      check(
          e.rd_err && !e.rank_def && e.fail_col == 0 && !e.sat && e.r_exp == 0 &&
            e.x_exp == 0 && e.residual == 0,
          $sformatf("slot %0d read-error record %p", slot, e));
    end else begin
      bit full;
      reference(slot, r_ref, empty_ref, rs_ref);
      for (int j = 0; j < job[slot].cols; j++) begin
        check(empty_ref[j] == job[slot].empty[j] && r_ref[j] == job[slot].r[j], $sformatf(
              "slot %0d R row %0d differs from the row-by-row reference", slot, j));
      end
      check(rs_ref == job[slot].rs, $sformatf(
            "slot %0d residual sum differs from the reference", slot));
      full = job[slot].solves && !job[slot].rank_def;
      if (job[slot].rank_def) rank_def_jobs++;
      if (full) solved_jobs++;
      check(job[slot].ranks == 1 && job[slot].roots == 1 && job[slot].exps == 1,
            "one rank check, root and exponent choice per job");
      check(
          job[slot].row_beats == job[slot].cols && job[slot].x_beats == (full ? 1 : 0) &&
            job[slot].backs == (full ? job[slot].cols : 0),
          "every beat and back step issued once");
      check(!e.rd_err, "record of a job without read error");
      check(
          e.rank_def == job[slot].rank_def && (!e.rank_def || int'(e.fail_col) == job[slot].fail_col)
            && (e.rank_def || e.fail_col == 0),
          $sformatf("slot %0d rank fields", slot));
      check(e.sat == job[slot].sat, $sformatf("slot %0d sat", slot));
      check(int'(e.r_exp) == job[slot].r_shift - job[slot].shift, "r_exp");
      check(int'(e.x_exp) == (full ? job[slot].x_shift - job[slot].fx : 0), "x_exp");
      check(int'(e.residual) == job[slot].residual, "residual");
    end
    job[slot].bound = 1'b0;
    free_at[slot]   = cycle + 1;
    jobs_ended++;
    last_end = cycle;
  endtask

  // rank threshold from the model's R
  function automatic bit [QrMaxCols-1:0] rank_of(input int slot);
    bit [QrMaxCols-1:0] le = '0;
    longint limit = longint'(job[slot].eps) <<< job[slot].shift;
    for (int j = 0; j < QrMaxCols; j++) le[j] = (job[slot].r[j][j] <= limit);
    return le;
  endfunction

  // one cycle of the environment, after the outputs of the cycle have settled
  task automatic step();
    int landed_pick = -1, scan_pick = -1, err_pick = -1, done_pick = -1;
    bind_valid = 1'b0;
    scan_valid = 1'b0;
    landed_valid = 1'b0;
    rd_err_valid = 1'b0;
    rd_done_valid = 1'b0;
    ctx_wb_valid = 1'b0;
    exp_valid = 1'b0;
    back_done_valid = 1'b0;
    beat_valid = 1'b0;
    wb_credit = 1'b0;
    rank_le = 'x;

    if (rank_slot >= 0) begin
      rank_le   = rank_of(rank_slot);
      rank_slot = -1;
    end
    if (rank_req_valid) begin
      int slot = int'(rank_req.slot);
      bit [QrMaxCols-1:0] le = rank_of(slot);
      bit [QrMaxCols-1:0] fail_mask = '0;
      check(job[slot].bound && job[slot].ranks == 0, "one rank request per job");
      check(job[slot].next_move == job[slot].rows, "rank request before every row is moved");
      for (int j = 0; j < QrMaxCols; j++) begin
        check(job[slot].row_w[j] < cycle, "rank request before an R row write is seen");
      end
      check(
          rank_req.epsilon == EpsW'(job[slot].eps) && rank_req.shift == QrShiftW'(job[slot].shift),
          "rank request carries epsilon and shift");
      for (int j = 0; j < job[slot].cols; j++) fail_mask[j] = le[j] || job[slot].empty[j];
      job[slot].rank_def = (fail_mask != '0);
      job[slot].fail_col = lowest(fail_mask);
      job[slot].ranks++;
      rank_slot = slot;
    end

    if (issue_valid) model_issue(issue);
    if (job_end_valid) check_end(job_end);

    // events due in this cycle, one per port
    for (int n = 0; n < pending.size(); n++) begin
      event_t ev = pending[n];
      if (ev.t > cycle) continue;
      case (ev.kind)
        EvCtxWb: begin
          check(ev.t == cycle, "context write-back missed its cycle");
          ctx_wb_valid = 1'b1;
          ctx_wb.slot = SlotW'(ev.slot);
          ctx_wb.ctx = QrCtxW'(ev.ctx);
          ctx_wb.nonzero = ev.mask;
          ctx_wb.sat = ev.sat;
          job[ev.slot].sat |= ev.sat;
          if (ev.col >= 0) ctx_wb_seen[ev.slot][ev.ctx] = cycle;
          pending.delete(n);
          n--;
        end
        EvExp: begin
          exp_valid = 1'b1;
          exp.slot = SlotW'(ev.slot);
          exp.r_shift = QrOutExpW'(job[ev.slot].r_shift);
          exp.fx = QrFxW'(job[ev.slot].fx);
          exp.residual = 16'(job[ev.slot].residual);
          exp.sat = ev.sat;
          job[ev.slot].sat |= ev.sat;
          pending.delete(n);
          n--;
        end
        EvBack: begin
          back_done_valid = 1'b1;
          back_done.slot  = SlotW'(ev.slot);
          back_done.col   = QrColW'(ev.col);
          back_done.sat   = ev.sat;
          job[ev.slot].sat |= ev.sat;
          pending.delete(n);
          n--;
        end
        EvBeat: begin
          beat_valid = 1'b1;
          beat = '0;
          beat.slot = SlotW'(ev.slot);
          beat.index = QrColsW'(ev.index);
          beat.last = ev.last;
          beat.sat = ev.sat;
          beat.x_shift = QrXExpW'(job[ev.slot].x_shift);
          job[ev.slot].sat |= ev.sat;
          check(buffer_used < BufferPlaces, "beat buffer overflow: a beat issued without credit");
          buffer_used++;
          pending.delete(n);
          n--;
        end
        EvLanded: begin
          if (landed_pick < 0) begin
            landed_pick = n;
            landed_valid = 1'b1;
            landed.slot = SlotW'(ev.slot);
            landed.entry = QrEntryW'(ev.entry);
            landed.nonzero = ev.mask;
            job[ev.slot].entry_row[ev.entry] = ev.index;
            job[ev.slot].landed_rows++;
            pending.delete(n);
            n--;
          end
        end
        EvScan: begin
          if (scan_pick < 0) begin
            scan_pick = n;
            scan_valid = 1'b1;
            scan.slot = SlotW'(ev.slot);
            scan.shift = QrShiftW'(job[ev.slot].shift);
            job[ev.slot].scan_due = 1'b0;
            pending.delete(n);
            n--;
          end
        end
        EvRdErr: begin
          if (err_pick < 0) begin
            err_pick = n;
            rd_err_valid = 1'b1;
            rd_err_slot = SlotW'(ev.slot);
            job[ev.slot].err_t = cycle;
            pending.delete(n);
            n--;
          end
        end
        EvRdDone: begin
          // the end of the reads follows the shift, the error report and every landed row
          if (done_pick < 0 && !job[ev.slot].scan_due &&
              (job[ev.slot].err_row < 0 || job[ev.slot].err_t >= 0) &&
              job[ev.slot].landed_rows == ((job[ev.slot].err_row >= 0) ? job[ev.slot].err_row :
                                           job[ev.slot].rows)) begin
            done_pick = n;
            rd_done_valid = 1'b1;
            rd_done.slot = SlotW'(ev.slot);
            rd_done.err = (job[ev.slot].err_row >= 0);
            job[ev.slot].rd_done_sent = 1'b1;
            pending.delete(n);
            n--;
          end
        end
        default: ;
      endcase
    end

    // the dma frees beat places at a pace that changes now and then, slow enough at times to run
    // out of credits
    if (cycle % 1000 == 0 && jobs_ended < NumJobs) drain_rate = $urandom_range(0, 2);
    if (buffer_used > 0 && $urandom_range(0, (1 << (2 * drain_rate + 1)) - 1) == 0) begin
      buffer_used--;
      wb_credit = 1'b1;
    end

    // the scheduler binds a free slot, sometimes in the first cycle it may
    if (jobs_bound < NumJobs && $urandom_range(0, 3) == 0) begin
      int start = $urandom_range(0, NumSlots - 1);
      for (int n = 0; n < NumSlots; n++) begin
        int slot = (start + n) % NumSlots;
        if (!job[slot].bound && free_at[slot] <= cycle) begin
          bind_job(slot);
          break;
        end
      end
    end
  endtask

  initial begin
    bind_valid = 1'b0;
    scan_valid = 1'b0;
    landed_valid = 1'b0;
    rd_err_valid = 1'b0;
    rd_done_valid = 1'b0;
    ctx_wb_valid = 1'b0;
    exp_valid = 1'b0;
    back_done_valid = 1'b0;
    beat_valid = 1'b0;
    wb_credit = 1'b0;
    bind_req = '0;
    scan = '0;
    landed = '0;
    rd_err_slot = '0;
    rd_done = '0;
    ctx_wb = '0;
    exp = '0;
    back_done = '0;
    beat = '0;
    rank_le = '0;
    for (int client = 0; client < NumClients; client++) begin
      cfg[client] = '0;
      cfg[client].enable = 1'b1;
      cfg[client].weight = WeightW'($urandom_range(0, 15));
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      job[slot].bound = 1'b0;
      free_at[slot]   = 0;
      for (int e = 0; e < QrLandEntries; e++) job[slot].entry_row[e] = -1;
    end
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    while (jobs_ended < NumJobs) begin
      @(negedge clk_i);
      cycle++;
      step();
      if (cycle - last_end > Watchdog) begin
        fail($sformatf("no job ended for %0d cycles, %0d of %0d done", Watchdog, jobs_ended, NumJobs
             ));
        break;
      end
    end
    drain_rate = 0;
    repeat (200) begin
      @(negedge clk_i);
      cycle++;
      step();
    end
    check(buffer_used == 0, "beat places left in use after the drain");
    check(pending.size() == 0 || errors > 0, "events left after the last job");
    $display("jobs %0d: read errors %0d, rank deficient %0d, solved %0d, zero rows %0d",
             jobs_ended, err_jobs, rank_def_jobs, solved_jobs, zero_rows);
    $display("issues %0d in %0d cycles, younger steps %0d, shortest chain %0d (%0d at 2 cycles)",
             issues, cycle, younger_steps, min_chain, short_chains);
    $display("most live contexts of a slot %0d, steps with %0d older rows live %0d", most_live,
             QrNumContexts - 1, youngest_steps);
    $display("job ends reporting issues of more than one client %0d", shared_reports);
    check(shared_reports > 0, "no job end reported the issues of several clients");
    check(most_live == QrNumContexts && youngest_steps > 0,
          "no slot stepped its youngest row behind every other context");
    if (errors == 0) $display("PASS: %0d checks", checks);
    else $error("FAIL: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
