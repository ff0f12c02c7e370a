`include "kc_assert.svh"

module kc_qr_seq
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // only the weights are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_client_cfg_t   [NumClients-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              bind_valid_i,
    input  kc_qr_bind_t                       bind_i,
    input  logic                              scan_valid_i,
    input  kc_qr_scan_t                       scan_i,
    input  logic                              landed_valid_i,
    input  kc_qr_landed_t                     landed_i,
    input  logic                              rd_err_valid_i,
    input  logic             [     SlotW-1:0] rd_err_slot_i,
    input  logic                              rd_done_valid_i,
    input  kc_qr_rd_done_t                    rd_done_i,
    output logic                              issue_valid_o,
    output kc_qr_issue_t                      issue_o,
    output logic             [ QrPipeDepth:1] pipe_valid_o,
    output kc_qr_issue_t     [ QrPipeDepth:1] pipe_o,
    input  logic                              ctx_wb_valid_i,
    input  kc_qr_ctx_wb_t                     ctx_wb_i,
    output logic                              rank_req_valid_o,
    output kc_qr_rank_req_t                   rank_req_o,
    input  logic             [ QrMaxCols-1:0] rank_le_i,
    input  logic                              exp_valid_i,
    input  kc_qr_exp_t                        exp_i,
    input  logic                              back_done_valid_i,
    input  kc_qr_back_done_t                  back_done_i,
    input  logic                              beat_valid_i,
    input  kc_qr_beat_t                       beat_i,
    input  logic                              wb_credit_i,
    output logic                              job_end_valid_o,
    output kc_qr_job_end_t                    job_end_o
);

  localparam int unsigned CreditW = $clog2(QrWbCredits + 1);
  localparam int unsigned DoneStage = QrDoneAt - 1;

  function automatic logic [NumSlots-1:0] first_slot(input logic [NumSlots-1:0] request);
    return request & (~request + NumSlots'(1));
  endfunction

  function automatic logic [SlotW-1:0] slot_index(input logic [NumSlots-1:0] onehot);
    logic [SlotW-1:0] index;
    index = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (onehot[slot]) index |= SlotW'(slot);
    end
    return index;
  endfunction

  function automatic logic ctx_op(input kc_qr_op_e op);
    return (op == QrMove) || (op == QrZeroRow) || (op == QrLoad) || (op == QrRotate);
  endfunction

  function automatic logic wb_op(input kc_qr_op_e op);
    return (op == QrWbRow) || (op == QrWbX);
  endfunction

  // issued operations, stage k holding the one issued k cycles ago
  logic [QrPipeDepth:1] pipe_valid;
  kc_qr_issue_t [QrPipeDepth:1] pipe;

  logic [NumSlots-1:0] bound, cand, grant, rank_want, rank_sel, rank_ans, end_want, end_sel;
  logic [NumSlots-1:0] idle, wb_hit, done_hit;
  logic [NumSlots-1:0][ClientW-1:0] slot_client;
  kc_qr_issue_t [NumSlots-1:0] slot_issue;
  kc_qr_rank_req_t [NumSlots-1:0] slot_rank_req;
  kc_qr_job_end_t [NumSlots-1:0] slot_end;
  logic [NumClients-1:0][WeightW-1:0] client_weight;
  logic grant_valid, issue_ok;
  logic [NumSlots-1:0] err_now;
  logic [SlotW-1:0] grant_slot;
  logic [CreditW-1:0] credit_q;
  logic issue_valid_q;
  kc_qr_issue_t issue_q;
  logic rank_valid_q, rank_ans_valid_q;
  kc_qr_rank_req_t rank_q;
  logic [SlotW-1:0] rank_ans_slot_q;
  logic end_valid_q;
  kc_qr_job_end_t end_q;
  logic [NumClients-1:0][QrIssuedW-1:0] issued_q;
  logic [NumClients-1:0][QrIssuedW-1:0] issued_now;
  logic wb_stage, done_stage;

  for (genvar client = 0; client < NumClients; client++) begin : g_weight
    assign client_weight[client] = cfg_i[client].weight;
  end

  // pipe stages seen by the slots
  assign wb_stage   = pipe_valid[QrWriteAt] && ctx_op(pipe[QrWriteAt].op);
  assign done_stage = pipe_valid[DoneStage];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    assign wb_hit[slot] = wb_stage && (pipe[QrWriteAt].slot == SlotW'(slot));
    assign done_hit[slot] = done_stage && (pipe[DoneStage].slot == SlotW'(slot));
    assign err_now[slot] = (rd_err_valid_i && (rd_err_slot_i == SlotW'(slot))) ||
        (rd_done_valid_i && rd_done_i.err && (rd_done_i.slot == SlotW'(slot)));
    assign grant[slot] = issue_ok && (grant_slot == SlotW'(slot));
    assign rank_ans[slot] = rank_ans_valid_q && (rank_ans_slot_q == SlotW'(slot));

    kc_qr_seq_slot #(
        .Slot(slot)
    ) u_slot (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .bind_valid_i     (bind_valid_i),
        .bind_i           (bind_i),
        .scan_valid_i     (scan_valid_i),
        .scan_i           (scan_i),
        .landed_valid_i   (landed_valid_i),
        .landed_i         (landed_i),
        .rd_err_valid_i   (rd_err_valid_i),
        .rd_err_slot_i    (rd_err_slot_i),
        .rd_done_valid_i  (rd_done_valid_i),
        .rd_done_i        (rd_done_i),
        .wb_valid_i       (wb_hit[slot]),
        .wb_op_i          (pipe[QrWriteAt].op),
        .wb_ctx_i         (pipe[QrWriteAt].ctx),
        .wb_col_i         (pipe[QrWriteAt].col),
        .done_i           (done_hit[slot]),
        .ctx_wb_valid_i   (ctx_wb_valid_i),
        .ctx_wb_i         (ctx_wb_i),
        .rank_sel_i       (rank_sel[slot]),
        .rank_ans_i       (rank_ans[slot]),
        .rank_le_i        (rank_le_i),
        .exp_valid_i      (exp_valid_i),
        .exp_i            (exp_i),
        .back_done_valid_i(back_done_valid_i),
        .back_done_i      (back_done_i),
        .beat_valid_i     (beat_valid_i),
        .beat_i           (beat_i),
        .credit_ok_i      (credit_q != '0),
        .grant_i          (grant[slot]),
        .end_sel_i        (end_sel[slot]),
        .bound_o          (bound[slot]),
        .client_o         (slot_client[slot]),
        .cand_o           (cand[slot]),
        .issue_o          (slot_issue[slot]),
        .rank_want_o      (rank_want[slot]),
        .rank_req_o       (slot_rank_req[slot]),
        .end_want_o       (end_want[slot]),
        .end_o            (slot_end[slot]),
        .idle_o           (idle[slot])
    );
  end

  // issue arbitration
  logic [NumSlots-1:0] lone;
  logic [NumSlots-1:0][NumSlots-1:0] ahead;

  kc_qr_seq_order u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bind_valid_i(bind_valid_i),
      .bind_i      (bind_i),
      .bound_i     (bound),
      .client_i    (slot_client),
      .lone_o      (lone),
      .ahead_o     (ahead)
  );

  kc_seq_arb #(
      .LoneFirst     (1'b1),
      .OldestInClient(1'b1),
      .AgeLimit      (QrIssueAgeLimit),
      .ChargeAll     (1'b1)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (cand),
      .client_i     (slot_client),
      .weight_i     (client_weight),
      .lone_i       (lone),
      .ahead_i      (ahead),
      .grant_valid_o(grant_valid),
      .grant_slot_o (grant_slot)
  );

  // a read error stops its slot in the cycle it is reported; the check sits after the arbiter,
  // off the candidate path, and the arbiter counts the lost grant as served
  assign issue_ok = grant_valid && !err_now[grant_slot];

  // a slot waits at most for the lower slots that want the port in the same cycle, because
  // each slot asks once per job
  assign rank_sel = first_slot(rank_want);
  assign end_sel  = first_slot(end_want);

  // issue cycles per client, handed to the scheduler with the next job end
  always_comb begin
    for (int client = 0; client < NumClients; client++) begin
      issued_now[client] = issued_q[client] +
          QrIssuedW'(issue_ok && (slot_client[grant_slot] == ClientW'(client)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      credit_q <= CreditW'(QrWbCredits);
      rank_valid_q <= 1'b0;
      rank_ans_valid_q <= 1'b0;
      end_valid_q <= 1'b0;
      issued_q <= '0;
    end else begin
      issue_valid_q <= issue_ok;
      credit_q <= credit_q + CreditW'(wb_credit_i) - CreditW'(issue_ok && wb_op(
          slot_issue[grant_slot].op
      ));
      rank_valid_q <= (rank_want != '0);
      rank_ans_valid_q <= rank_valid_q;
      end_valid_q <= (end_want != '0);
      issued_q <= (end_want != '0) ? '0 : issued_now;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_q <= slot_issue[grant_slot];
    rank_q <= slot_rank_req[slot_index(rank_sel)];
    rank_ans_slot_q <= rank_q.slot;
    end_q <= slot_end[slot_index(end_sel)];
    end_q.issued <= issued_now;
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;

  // shared issue pipe of the datapath units
  kc_qr_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid_q),
      .issue_i      (issue_q),
      .pipe_valid_o (pipe_valid),
      .pipe_o       (pipe)
  );

  assign pipe_valid_o = pipe_valid;
  assign pipe_o = pipe;
  assign rank_req_valid_o = rank_valid_q;
  assign rank_req_o = rank_q;
  assign job_end_valid_o = end_valid_q;
  assign job_end_o = end_q;

  // the slot state lives in kc_qr_seq_slot; these check what crosses the slots
  `KC_ASSERT_KNOWN(seq_issue_valid_known_a, issue_valid_o)
  `KC_ASSERT_KNOWN(seq_issue_known_a, issue_valid_o ? issue_o : '0)
  `KC_ASSERT_KNOWN(seq_rank_valid_known_a, rank_req_valid_o)
  `KC_ASSERT_KNOWN(seq_end_valid_known_a, job_end_valid_o)
  `KC_ASSERT_KNOWN(seq_end_known_a, job_end_valid_o ? job_end_o : '0)
  `KC_ASSERT(seq_one_issue_a, $onehot0(grant))
  `KC_ASSERT(seq_issue_bound_a, issue_valid_o |-> bound[issue_o.slot])
  `KC_ASSERT(seq_grant_bound_a, grant_valid |-> bound[grant_slot] && cand[grant_slot])
  `KC_ASSERT(seq_credit_range_a, credit_q <= CreditW'(QrWbCredits))
  `KC_ASSERT(seq_credit_return_a, wb_credit_i |-> (credit_q != CreditW'(QrWbCredits)))
  `KC_ASSERT(seq_credit_used_a, issue_ok && wb_op(slot_issue[grant_slot].op) |-> credit_q != '0)
  `KC_ASSERT(seq_err_stops_a, grant_valid && err_now[grant_slot] |=> !issue_valid_o)

  // issue counts of the job end reports, which never wrap
  for (genvar client = 0; client < NumClients; client++) begin : g_issued_check
    `KC_ASSERT(seq_issued_range_a, issued_q[client] != '1)
  end
  `KC_ASSERT(seq_issued_sent_a, job_end_valid_o |-> $past(issued_now) == job_end_o.issued)

  // datapath write-backs against the issue pipe
  `KC_ASSERT(seq_ctx_wb_align_a, ctx_wb_valid_i == wb_stage)
  `KC_ASSERT(
      seq_ctx_wb_slot_a,
      ctx_wb_valid_i |-> (ctx_wb_i.slot == pipe[QrWriteAt].slot) && ((pipe[QrWriteAt].op == QrZeroRow) || (ctx_wb_i.ctx == pipe[QrWriteAt].ctx)))
  `KC_ASSERT(seq_exp_align_a,
             exp_valid_i == (pipe_valid[QrWriteAt] && (pipe[QrWriteAt].op == QrExp)))
  `KC_ASSERT(seq_exp_slot_a, exp_valid_i |-> exp_i.slot == pipe[QrWriteAt].slot)
  `KC_ASSERT(seq_beat_align_a, beat_valid_i == (pipe_valid[QrBeatAt] && wb_op(pipe[QrBeatAt].op)))
  `KC_ASSERT(seq_beat_slot_a, beat_valid_i |-> beat_i.slot == pipe[QrBeatAt].slot)
  `KC_ASSERT(
      seq_beat_index_a,
      beat_valid_i |-> beat_i.index == ((pipe[QrBeatAt].op == QrWbX) ? QrColsW'(QrMaxCols) : QrColsW'(pipe[QrBeatAt].col)))
  `KC_ASSERT(seq_back_done_bound_a, back_done_valid_i |-> bound[back_done_i.slot])

  // ports that serve one slot per cycle
  `KC_ASSERT(seq_rank_bound_a, rank_req_valid_o |-> bound[rank_req_o.slot])

  // a released slot has nothing in flight
  for (genvar stage = 1; stage <= DoneStage; stage++) begin : g_release_check
    `KC_ASSERT(seq_release_quiet_a,
               job_end_valid_o && pipe_valid[stage] |-> pipe[stage].slot != job_end_o.slot)
  end
  `KC_ASSERT(seq_release_issue_a,
             job_end_valid_o && issue_valid_o |-> issue_o.slot != job_end_o.slot)
  `KC_ASSERT(seq_release_free_a, job_end_valid_o |-> !bound[job_end_o.slot] && idle[job_end_o.slot])
  `KC_ASSERT(
      seq_release_fields_a,
      job_end_valid_o && job_end_o.rd_err |-> !job_end_o.rank_def && !job_end_o.sat && (job_end_o.r_exp == '0) && (job_end_o.x_exp == '0) && (job_end_o.residual == '0) && (job_end_o.fail_col == '0))

  `KC_COVER(seq_all_bound_c, bound == '1)
  `KC_COVER(seq_err_grant_dropped_c, grant_valid && !issue_ok)
  `KC_COVER(seq_issue_every_cycle_c, issue_valid_o && $past(issue_valid_o) && (cand != '0))
  `KC_COVER(seq_same_slot_twice_c, issue_valid_o && $past(issue_valid_o) && (issue_o.slot == $past
            (issue_o.slot)))
  `KC_COVER(seq_credits_out_c, (credit_q == '0) && wb_credit_i)
  `KC_COVER(seq_two_ends_wait_c, $countones(end_want) > 1)
  `KC_COVER(seq_rebind_next_c, $past(job_end_valid_o) && bind_valid_i && (bind_i.slot == $past
            (job_end_o.slot)))

endmodule
