`include "kc_assert.svh"

module kc_qr_seq_slot
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    parameter int unsigned Slot = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             bind_valid_i,
    // addresses and tag belong to the dma and the scheduler
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_bind_t                      bind_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             scan_valid_i,
    input  kc_qr_scan_t                      scan_i,
    input  logic                             landed_valid_i,
    input  kc_qr_landed_t                    landed_i,
    input  logic                             rd_err_valid_i,
    input  logic             [    SlotW-1:0] rd_err_slot_i,
    input  logic                             rd_done_valid_i,
    input  kc_qr_rd_done_t                   rd_done_i,
    // pipe stages of this slot's operations at I+22 and I+23
    input  logic                             wb_valid_i,
    input  kc_qr_op_e                        wb_op_i,
    input  logic             [   QrCtxW-1:0] wb_ctx_i,
    input  logic             [   QrColW-1:0] wb_col_i,
    input  logic                             done_i,
    input  logic                             ctx_wb_valid_i,
    // the context number comes from the pipe
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_ctx_wb_t                    ctx_wb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             rank_sel_i,
    input  logic                             rank_ans_i,
    input  logic             [QrMaxCols-1:0] rank_le_i,
    input  logic                             exp_valid_i,
    input  kc_qr_exp_t                       exp_i,
    input  logic                             back_done_valid_i,
    input  kc_qr_back_done_t                 back_done_i,
    input  logic                             beat_valid_i,
    // the beat's data goes to the dma only
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_beat_t                      beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             credit_ok_i,
    input  logic                             grant_i,
    input  logic                             end_sel_i,
    output logic                             bound_o,
    output logic             [  ClientW-1:0] client_o,
    output logic                             cand_o,
    output kc_qr_issue_t                     issue_o,
    output logic                             rank_want_o,
    output kc_qr_rank_req_t                  rank_req_o,
    output logic                             end_want_o,
    output kc_qr_job_end_t                   end_o,
    output logic                             idle_o
);

  localparam logic [SlotW-1:0] SlotId = SlotW'(Slot);
  localparam int unsigned CountW = $clog2(QrDoneAt + 1);
  localparam int unsigned MaskW = QrMaxCols + 1;

  typedef enum logic [3:0] {
    PhIdle,
    PhScan,
    PhRotate,
    PhRank,
    PhRecip,
    PhExp,
    PhExpWait,
    PhWrite,
    PhEnd
  } phase_e;

  phase_e phase_q, phase_d;

  // job settings
  logic [ClientW-1:0] client_q;
  logic solve_q;
  logic [QrRowsW-1:0] rows_q;
  logic [QrColsW-1:0] cols_q;
  logic [EpsW-1:0] eps_q;
  logic [QrShiftW-1:0] shift_q;

  // progress
  logic [CountW-1:0] count_q;
  logic rd_err_q, rd_err_d;
  logic rd_done_q, rd_done_d;
  logic rank_sent_q, rank_sent_d;
  logic root_left_q, root_left_d;
  logic [QrColsW-1:0] recip_col_q, recip_col_d;
  logic [QrColsW-1:0] wb_col_q, wb_col_d;
  logic [QrColsW-1:0] back_left_q, back_left_d;
  logic back_busy_q, back_busy_d;
  logic x_left_q, x_left_d;
  logic [QrColsW-1:0] beats_left_q, beats_left_d;

  // record fields
  logic rank_def_q, rank_def_d;
  logic [QrColW-1:0] fail_col_q, fail_col_d;
  logic sat_q, sat_d;
  logic [QrOutExpW-1:0] r_shift_q;
  logic [QrFxW-1:0] fx_q;
  logic [QrOutW-1:0] residual_q;
  logic [QrXExpW-1:0] x_shift_q;

  logic bind_hit, scan_hit, landed_hit, err_hit, rd_done_hit, ctx_wb_hit, exp_hit, back_hit;
  logic beat_hit;
  logic stopped, run, full_solve;
  logic [QrMaxCols-1:0] col_mask, fail_mask, empty, busy;
  logic board_cand, rows_done;
  kc_qr_op_e board_op;
  logic [QrCtxW-1:0] board_ctx;
  logic [QrColW-1:0] board_col;
  logic [QrEntryW-1:0] board_entry;
  logic back_ok, row_ok, x_ok;
  logic [QrColW-1:0] back_col;

  // events of this slot
  assign bind_hit = bind_valid_i && (bind_i.slot == SlotId);
  assign scan_hit = scan_valid_i && (scan_i.slot == SlotId);
  assign landed_hit = landed_valid_i && (landed_i.slot == SlotId);
  assign rd_done_hit = rd_done_valid_i && (rd_done_i.slot == SlotId);
  assign err_hit = (rd_err_valid_i && (rd_err_slot_i == SlotId)) || (rd_done_hit && rd_done_i.err);
  assign ctx_wb_hit = ctx_wb_valid_i && (ctx_wb_i.slot == SlotId);
  assign exp_hit = exp_valid_i && (exp_i.slot == SlotId);
  assign back_hit = back_done_valid_i && (back_done_i.slot == SlotId);
  assign beat_hit = beat_valid_i && (beat_i.slot == SlotId);

  // a read error reported in this cycle blocks the grant in kc_qr_seq, after the arbiter
  assign stopped = rd_err_q || err_hit;
  assign run = (phase_q == PhRotate) && !rd_err_q;
  assign full_solve = solve_q && !rank_def_q;
  assign col_mask = QrMaxCols'((MaskW'(1) << cols_q) - MaskW'(1));

  kc_qr_seq_board u_board (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (bind_hit),
      .rows_i          (rows_q),
      .cols_i          (cols_q),
      .run_i           (run),
      .landed_valid_i  (landed_hit),
      .landed_entry_i  (landed_i.entry),
      .landed_nonzero_i(landed_i.nonzero),
      .wb_valid_i      (wb_valid_i),
      .wb_op_i         (wb_op_i),
      .wb_ctx_i        (wb_ctx_i),
      .wb_col_i        (wb_col_i),
      .wb_nonzero_i    (ctx_wb_i.nonzero),
      .grant_i         (grant_i && (phase_q == PhRotate)),
      .cand_o          (board_cand),
      .op_o            (board_op),
      .ctx_o           (board_ctx),
      .col_o           (board_col),
      .entry_o         (board_entry),
      .empty_o         (empty),
      .busy_o          (busy),
      .rows_done_o     (rows_done)
  );

  // end-of-problem operations
  assign back_col = back_left_q[QrColW-1:0] - QrColW'(1);
  assign back_ok = (back_left_q != '0) && !back_busy_q;
  assign row_ok = (wb_col_q < cols_q) && credit_ok_i;
  assign x_ok = x_left_q && (back_left_q == '0) && !back_busy_q && credit_ok_i;

  always_comb begin
    issue_o = '0;
    issue_o.slot = SlotId;
    issue_o.shift = shift_q;
    issue_o.cols = cols_q;
    issue_o.last = (beats_left_q == QrColsW'(1));
    cand_o = 1'b0;
    unique case (phase_q)
      PhRotate: begin
        cand_o = board_cand;
        issue_o.op = board_op;
        issue_o.ctx = board_ctx;
        issue_o.col = board_col;
        issue_o.entry = board_entry;
        issue_o.last = 1'b0;
      end
      PhRecip: begin
        cand_o = root_left_q || (recip_col_q != '0);
        issue_o.op = root_left_q ? QrRoot : QrRecip;
        issue_o.col = QrColW'(cols_q - recip_col_q);
        issue_o.last = 1'b0;
      end
      PhExp: begin
        cand_o = (count_q == '0);
        issue_o.op = QrExp;
        issue_o.last = 1'b0;
      end
      PhWrite: begin
        cand_o = back_ok || row_ok || x_ok;
        if (back_ok) begin
          issue_o.op   = QrBack;
          issue_o.col  = back_col;
          issue_o.last = 1'b0;
        end else if (row_ok) begin
          issue_o.op = QrWbRow;
          issue_o.col = wb_col_q[QrColW-1:0];
          issue_o.empty = empty[wb_col_q[QrColW-1:0]];
        end else begin
          issue_o.op = QrWbX;
        end
      end
      default: ;
    endcase
    if (rd_err_q) cand_o = 1'b0;
  end

  // rank port and record
  assign rank_want_o = (phase_q == PhRank) && !rank_sent_q && !stopped;
  assign rank_req_o.slot = SlotId;
  assign rank_req_o.epsilon = eps_q;
  assign rank_req_o.shift = shift_q;
  assign fail_mask = (rank_le_i | empty) & col_mask;

  assign bound_o = (phase_q != PhIdle);
  assign client_o = client_q;
  assign idle_o = (count_q == '0) && !back_busy_q;
  assign end_want_o = bound_o && idle_o && rd_done_q &&
      (rd_err_q ? !((phase_q == PhRank) && rank_sent_q) : (phase_q == PhEnd));

  always_comb begin
    end_o = '0;
    end_o.slot = SlotId;
    end_o.rd_err = 1'b1;
    if (!rd_err_q) begin
      end_o.rd_err = 1'b0;
      end_o.rank_def = rank_def_q;
      end_o.fail_col = fail_col_q;
      end_o.sat = sat_q;
      end_o.r_exp = $signed(QrRecExpW'(r_shift_q)) - $signed(QrRecExpW'(shift_q));
      if (full_solve) end_o.x_exp = $signed(QrRecExpW'(x_shift_q)) - $signed(QrRecExpW'(fx_q));
      end_o.residual = residual_q;
    end
  end

  // phases
  always_comb begin
    phase_d = phase_q;
    rd_err_d = rd_err_q || err_hit;
    rd_done_d = rd_done_q || rd_done_hit;
    rank_sent_d = rank_sent_q || rank_sel_i;
    root_left_d = root_left_q;
    recip_col_d = recip_col_q;
    wb_col_d = wb_col_q;
    back_left_d = back_left_q;
    back_busy_d = back_busy_q && !back_hit;
    x_left_d = x_left_q;
    beats_left_d = beats_left_q;
    rank_def_d = rank_def_q;
    fail_col_d = fail_col_q;
    sat_d = sat_q || (ctx_wb_hit && ctx_wb_i.sat) || (exp_hit && exp_i.sat) ||
        (back_hit && back_done_i.sat) || (beat_hit && beat_i.sat);

    unique case (phase_q)
      PhScan: if (scan_hit) phase_d = PhRotate;
      PhRotate: if (rows_done && (count_q == '0)) phase_d = PhRank;
      PhRank: begin
        if (rank_ans_i) begin
          rank_def_d = (fail_mask != '0);
          fail_col_d = lowest_col(fail_mask);
          root_left_d = 1'b1;
          recip_col_d = (solve_q && (fail_mask == '0)) ? cols_q : '0;
          phase_d = PhRecip;
        end
      end
      PhRecip: begin
        if (grant_i) begin
          if (root_left_q) root_left_d = 1'b0;
          else recip_col_d = recip_col_q - QrColsW'(1);
        end
        if (!root_left_q && (recip_col_q == '0)) phase_d = PhExp;
      end
      PhExp: if (grant_i) phase_d = PhExpWait;
      PhExpWait: begin
        if (exp_hit) begin
          wb_col_d = '0;
          back_left_d = full_solve ? cols_q : '0;
          x_left_d = full_solve;
          beats_left_d = cols_q + QrColsW'(full_solve);
          phase_d = PhWrite;
        end
      end
      PhWrite: begin
        if (grant_i) begin
          if (issue_o.op == QrBack) begin
            back_left_d = back_left_q - QrColsW'(1);
            back_busy_d = 1'b1;
          end else begin
            beats_left_d = beats_left_q - QrColsW'(1);
            if (issue_o.op == QrWbRow) wb_col_d = wb_col_q + QrColsW'(1);
            else x_left_d = 1'b0;
          end
        end
        if (beats_left_q == '0) phase_d = PhEnd;
      end
      default: ;
    endcase

    if (end_sel_i) phase_d = PhIdle;
    if (bind_hit) begin
      phase_d = PhScan;
      rd_err_d = 1'b0;
      rd_done_d = 1'b0;
      rank_sent_d = 1'b0;
      root_left_d = 1'b0;
      recip_col_d = '0;
      wb_col_d = '0;
      back_left_d = '0;
      back_busy_d = 1'b0;
      x_left_d = 1'b0;
      beats_left_d = '0;
      rank_def_d = 1'b0;
      fail_col_d = '0;
      sat_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PhIdle;
      count_q      <= '0;
      rd_err_q     <= 1'b0;
      rd_done_q    <= 1'b0;
      rank_sent_q  <= 1'b0;
      root_left_q  <= 1'b0;
      recip_col_q  <= '0;
      wb_col_q     <= '0;
      back_left_q  <= '0;
      back_busy_q  <= 1'b0;
      x_left_q     <= 1'b0;
      beats_left_q <= '0;
      rank_def_q   <= 1'b0;
      fail_col_q   <= '0;
      sat_q        <= 1'b0;
      client_q     <= '0;
      solve_q      <= 1'b0;
      rows_q       <= '0;
      cols_q       <= '0;
      shift_q      <= '0;
    end else begin
      phase_q      <= phase_d;
      count_q      <= count_q + CountW'(grant_i) - CountW'(done_i);
      rd_err_q     <= rd_err_d;
      rd_done_q    <= rd_done_d;
      rank_sent_q  <= rank_sent_d;
      root_left_q  <= root_left_d;
      recip_col_q  <= recip_col_d;
      wb_col_q     <= wb_col_d;
      back_left_q  <= back_left_d;
      back_busy_q  <= back_busy_d;
      x_left_q     <= x_left_d;
      beats_left_q <= beats_left_d;
      rank_def_q   <= rank_def_d;
      fail_col_q   <= fail_col_d;
      sat_q        <= sat_d;
      if (bind_hit) begin
        client_q <= bind_i.client;
        solve_q  <= (bind_i.opcode == QrOpSolve);
        rows_q   <= bind_i.rows;
        cols_q   <= bind_i.cols;
        shift_q  <= '0;
      end
      if (scan_hit) shift_q <= scan_i.shift;
    end
  end

  // returned values
  always_ff @(posedge clk_i) begin
    if (bind_hit) eps_q <= bind_i.epsilon;
    if (exp_hit) begin
      r_shift_q  <= exp_i.r_shift;
      fx_q       <= exp_i.fx;
      residual_q <= exp_i.residual;
    end
    if (beat_hit && (beat_i.index == QrColsW'(QrMaxCols))) x_shift_q <= beat_i.x_shift;
  end

`ifndef SYNTHESIS
  // issues of the job, whose bound sizes the issue counts of the job end reports
  logic [QrCostW-1:0] chk_issues_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_issues_q <= '0;
    else chk_issues_q <= bind_hit ? '0 : chk_issues_q + QrCostW'(grant_i);
  end
`endif

  // inputs of this slot
  `KC_ASSERT(slot_bind_free_a, bind_hit |-> (phase_q == PhIdle) && !end_sel_i)
  `KC_ASSERT(
      slot_bind_shape_a,
      bind_hit |-> (bind_i.rows != '0) && (bind_i.rows <= QrRowsW'(QrMaxRows)) && (bind_i.cols != '0) && (bind_i.cols <= QrColsW'(QrMaxCols)))
  `KC_ASSERT(slot_scan_once_a,
             scan_hit |-> (phase_q == PhScan) || ((phase_q != PhIdle) && rd_err_q))
  `KC_ASSERT(slot_landed_bound_a, landed_hit |-> bound_o)
  `KC_ASSERT(slot_err_bound_a, err_hit |-> bound_o && !rd_done_q)
  `KC_ASSERT(slot_rd_done_once_a, rd_done_hit |-> bound_o && !rd_done_q)
  `KC_ASSERT(slot_ctx_wb_flight_a, ctx_wb_hit |-> count_q != '0)
  `KC_ASSERT(slot_exp_wait_a, exp_hit |-> (phase_q == PhExpWait))
  `KC_ASSERT(slot_back_wait_a,
             back_hit |-> back_busy_q && (back_done_i.col == back_left_q[QrColW-1:0]))
  `KC_ASSERT(slot_beat_flight_a, beat_hit |-> count_q != '0)

  // operations of this slot
  `KC_ASSERT(slot_grant_cand_a, grant_i |-> cand_o && bound_o)
  `KC_ASSERT(slot_count_range_a, count_q <= CountW'(QrDoneAt))
  `KC_ASSERT(slot_issues_range_a,
             bound_o |-> int'(chk_issues_q) <= (int'(rows_q) + 3) * (int'(cols_q) + 1))
  `KC_ASSERT(slot_done_flight_a, done_i |-> count_q != '0)
  `KC_ASSERT(slot_row_not_busy_a,
             grant_i && (issue_o.op == QrWbRow || issue_o.op == QrBack) |-> !busy[issue_o.col])
  `KC_ASSERT(slot_one_back_a, grant_i && (issue_o.op == QrBack) |-> !back_busy_q)
  `KC_ASSERT(slot_end_ops_idle_a, (phase_q > PhRank) |-> busy == '0)
  `KC_ASSERT(slot_short_rank_def_a,
             (phase_q > PhRank) && (rows_q < QrRowsW'(cols_q)) |-> rank_def_q)
  `KC_ASSERT(slot_release_idle_a, end_sel_i |-> end_want_o)
  `KC_ASSERT(slot_stopped_quiet_a, rd_err_q |-> !cand_o && !rank_want_o)

  `KC_COVER(slot_rank_def_c, rank_ans_i && (fail_mask != '0))
  `KC_COVER(slot_full_solve_c, (phase_q == PhWrite) && full_solve && back_ok)
  `KC_COVER(slot_row_during_back_c, grant_i && (issue_o.op == QrWbRow) && back_busy_q)
  `KC_COVER(slot_credit_wait_c, (phase_q == PhWrite) && (wb_col_q < cols_q) && !credit_ok_i)
  `KC_COVER(slot_err_rotating_c, err_hit && (phase_q == PhRotate) && (count_q != '0))
  `KC_COVER(slot_empty_row_beat_c, grant_i && (issue_o.op == QrWbRow) && issue_o.empty)

endmodule
