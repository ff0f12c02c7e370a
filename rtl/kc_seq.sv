`include "kc_assert.svh"

module kc_seq
  import kc_pkg::*;
#(
    parameter int unsigned NumDotUnits = NumDot
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  kc_client_cfg_t [NumClients-1:0] cfg_i,
    // slot start
    input  logic                            slot_start_valid_i,
    input  kc_slot_start_t                  slot_start_i,
    output logic                            slot_start_ready_o,
    // slot store read
    output logic                            rd_valid_o,
    output logic           [     SlotW-1:0] rd_slot_o,
    input  kc_slot_rows_t                   rd_rows_i,
    // dot array
    output logic                            issue_valid_o,
    output kc_issue_t                       issue_o,
    input  logic                            res_ready_valid_i,
    input  kc_res_ready_t                   res_ready_i,
    input  logic                            pivot_valid_i,
    input  kc_pivot_t                       pivot_i,
    // square root
    output logic                            root_req_valid_o,
    output kc_pivot_t                       root_req_o,
    input  logic                            root_valid_i,
    input  kc_root_t                        root_i,
    // scaling
    output logic                            scale_valid_o,
    output kc_scale_cmd_t                   scale_o,
    input  logic                            col_done_valid_i,
    input  kc_col_done_t                    col_done_i,
    // reciprocal store
    output logic                            recip_wr_valid_o,
    output kc_recip_wr_t                    recip_wr_o,
    output logic                            recip_rd_valid_o,
    output logic           [     SlotW-1:0] recip_rd_slot_o,
    input  kc_recip_t      [  MaxOrder-1:0] recip_rd_i,
    output logic                            step_rd_valid_o,
    output logic           [     SlotW-1:0] step_rd_slot_o,
    output logic           [      IdxW-1:0] step_rd_idx_o,
    input  kc_recip_t                       step_rd_i,
    // writeback
    output logic                            wb_valid_o,
    output kc_wb_t                          wb_o,
    input  logic                            wb_ready_i,
    // release
    output logic                            slot_done_valid_o,
    output kc_slot_done_t                   slot_done_o
);

  localparam int unsigned WbDepth = 16;
  localparam int unsigned CreditW = $clog2(WbDepth + 1);
  localparam int unsigned WideW = 64;
  localparam int unsigned ShiftAmtW = 6;
  localparam int unsigned AlignBase = 38;
  localparam int unsigned EpsBase = 30;
  localparam int unsigned RecipHalf = MaxOrder / 2;
  localparam int unsigned ByteOffW = $clog2(BeatBytes);
  localparam int unsigned RowCounts = 1 << OrderW;
  localparam int unsigned NumPasses = NumBanks / NumDotUnits;

  typedef enum logic [3:0] {
    PhIdle,
    PhRun,
    PhFinal,
    PhNpdRow,
    PhRecipLo,
    PhRecipHi,
    PhEnd,
    PhDrain,
    PhSolve,
    PhSolution
  } phase_e;

  typedef struct packed {
    logic [IdxW-1:0] col;
    logic [RecipW-1:0] recip;
    logic [SqrtW-1:0] root;
    logic signed [HalfExpW-1:0] half_exp;
  } root_hold_t;

  // lines of packed L held whole, or at all, by the first r rows
  function automatic logic [RowCounts-1:0][IdxW-1:0] line_counts(input bit partial);
    line_counts = '0;
    for (int rows = 0; rows <= MaxOrder; rows++) begin
      line_counts[rows] = IdxW'((rows * (rows + 1) + (partial ? BeatBytes - 1 : 0)) >> ByteOffW);
    end
  endfunction

  localparam logic [RowCounts-1:0][IdxW-1:0] FullLines = line_counts(1'b0);
  localparam logic [RowCounts-1:0][IdxW-1:0] AllLines = line_counts(1'b1);

  if (NumDotUnits != 1 && NumDotUnits != 2 && NumDotUnits != 4 && NumDotUnits != 8) begin : g_bad_count
    $fatal(1, "kc_seq: NumDotUnits must be 1, 2, 4 or 8, not %0d", NumDotUnits);
  end

  function automatic logic [AccW-1:0] sat_acc(input logic [WideW-1:0] value);
    if (value[WideW-1:AccW-1] == '0 || value[WideW-1:AccW-1] == '1) return value[AccW-1:0];
    return value[WideW-1] ? {1'b1, {(AccW - 1) {1'b0}}} : {1'b0, {(AccW - 1) {1'b1}}};
  endfunction

  // slot state
  phase_e phase_q[NumSlots];
  phase_e phase_d[NumSlots];
  logic [NumSlots-1:0][TagW-1:0] tag_q;
  logic [NumSlots-1:0][ClientW-1:0] client_q;
  logic [NumSlots-1:0][OrderW-1:0] order_q;
  logic [NumSlots-1:0][ShiftW-1:0] shift_q;
  logic [NumSlots-1:0][FracW-1:0] afrac_q;
  logic [NumSlots-1:0][AccW-1:0] eps_al_q;
  logic [NumSlots-1:0][IdxW-1:0] next_col_q, next_col_d;
  logic [NumSlots-1:0][OrderW-1:0] written_q, written_d;
  logic [NumSlots-1:0][IdxW-1:0] lines_q, lines_d;
  logic [NumSlots-1:0] pivot_ok_q, pivot_ok_d;
  logic [NumSlots-1:0] not_pd_q, not_pd_d;
  logic [NumSlots-1:0][IdxW-1:0] fail_col_q, fail_col_d;
  logic [NumSlots-1:0] sat_q, sat_d;
  logic [NumSlots-1:0] root_held_q, root_held_d;
  logic [NumSlots-1:0] res_held_q, res_held_d;
  root_hold_t [NumSlots-1:0] root_q;
  logic [NumSlots-1:0] solve_q;
  logic [NumSlots-1:0][NrhsW-1:0] nrhs_q;
  logic [NumSlots-1:0][IdxW-1:0] step_q, step_d;
  logic [NumSlots-1:0] back_q, back_d;
  logic [NumSlots-1:0] step_wait_q, step_wait_d;

  // start and pivot compare
  logic start_fire;
  logic start_pend_q;
  logic [SlotW-1:0] start_slot_q;
  logic [AccW-1:0] start_d0_q;
  logic [ShiftAmtW-1:0] align_shift, eps_shift;
  logic [WideW-1:0] a00_wide;
  logic cmp_valid, cmp_pass;
  logic [SlotW-1:0] cmp_slot;
  logic [ IdxW-1:0] cmp_col;
  logic [ AccW-1:0] cmp_value;

  assign slot_start_ready_o = !start_pend_q;
  assign start_fire = slot_start_valid_i && slot_start_ready_o;
  assign align_shift = ShiftAmtW'(AlignBase) - ShiftAmtW'({slot_start_i.shift, 1'b0});
  assign eps_shift = ShiftAmtW'(EpsBase) - ShiftAmtW'({slot_start_i.shift, 1'b0});
  assign a00_wide = WideW'($signed(slot_start_i.a00)) << align_shift;

  // a waiting d0 only takes the comparator in a cycle without a pivot from the dot array
  assign cmp_valid = pivot_valid_i || start_pend_q;
  assign cmp_slot = pivot_valid_i ? pivot_i.slot : start_slot_q;
  assign cmp_col = pivot_valid_i ? pivot_i.col : '0;
  assign cmp_value = pivot_valid_i ? pivot_i.value : start_d0_q;
  assign cmp_pass = $signed(cmp_value) > $signed(eps_al_q[cmp_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pend_q <= 1'b0;
    end else begin
      if (start_fire) start_pend_q <= 1'b1;
      else if (!pivot_valid_i) start_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_fire) begin
      start_slot_q <= slot_start_i.slot;
      start_d0_q <= sat_acc(a00_wide);
      tag_q[slot_start_i.slot] <= slot_start_i.tag;
      client_q[slot_start_i.slot] <= slot_start_i.client;
      order_q[slot_start_i.slot] <= slot_start_i.order;
      shift_q[slot_start_i.slot] <= slot_start_i.shift;
      afrac_q[slot_start_i.slot] <= slot_start_i.afrac;
      solve_q[slot_start_i.slot] <= slot_start_i.opcode == OpSolve;
      nrhs_q[slot_start_i.slot] <= slot_start_i.nrhs;
      eps_al_q[slot_start_i.slot] <= AccW'(cfg_i[slot_start_i.client].epsilon) << eps_shift;
    end
  end

  // a passing pivot goes to the square root in the cycle of its compare, whose inputs are all
  // flops, so the square root registers it before any arithmetic
  assign root_req_valid_o = cmp_valid && cmp_pass;
  assign root_req_o.slot  = cmp_slot;
  assign root_req_o.col   = cmp_col;
  assign root_req_o.value = cmp_value;

  // roots, residuals and the scale queue
  logic root_go, res_go;
  logic [1:0] scale_push_valid;
  logic [1:0][SlotW-1:0] scale_push_slot;
  logic [1:0] queue_push_valid;
  logic [1:0][SlotW-1:0] queue_push_slot;
  logic queue_pop;
  logic [SlotW-1:0] queue_slot;
  logic scale_bypass;
  logic scale_pop;
  logic [SlotW-1:0] scale_slot;
  root_hold_t scale_root;
  logic scale_valid_q;
  kc_scale_cmd_t scale_q;
  logic recip_wr_valid_q;
  kc_recip_wr_t recip_wr_q;

  assign root_go = root_valid_i &&
      ((root_i.col == IdxW'(order_q[root_i.slot] - OrderW'(1))) || res_held_q[root_i.slot] ||
       (res_ready_valid_i && (res_ready_i.slot == root_i.slot)));
  // residuals of a solve step need no root, the reciprocal is looked up when the scale leaves
  assign res_go = res_ready_valid_i && ((phase_q[res_ready_i.slot] == PhSolve) ||
      (root_held_q[res_ready_i.slot] && !(root_valid_i && (root_i.slot == res_ready_i.slot))));

  always_comb begin
    scale_push_valid   = '0;
    scale_push_slot[0] = root_i.slot;
    scale_push_slot[1] = res_ready_i.slot;
    if (root_go) begin
      scale_push_valid[0] = 1'b1;
      scale_push_valid[1] = res_go;
    end else if (res_go) begin
      scale_push_valid[0] = 1'b1;
      scale_push_slot[0]  = res_ready_i.slot;
    end
  end

  // an empty queue is bypassed, and a second push of the cycle moves to lane 0
  assign scale_bypass = !queue_pop && scale_push_valid[0];

  always_comb begin
    queue_push_valid = scale_push_valid;
    queue_push_slot  = scale_push_slot;
    if (scale_bypass) begin
      queue_push_valid   = {1'b0, scale_push_valid[1]};
      queue_push_slot[0] = scale_push_slot[1];
    end
  end

  kc_seq_fifo2 #(
      .Width(SlotW),
      .Depth(NumSlots)
  ) u_scale_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queue_push_valid),
      .push_data_i (queue_push_slot),
      .pop_valid_o (queue_pop),
      .pop_ready_i (1'b1),
      .pop_data_o  (queue_slot)
  );

  assign scale_pop  = queue_pop || scale_bypass;
  assign scale_slot = queue_pop ? queue_slot : scale_push_slot[0];

  // a root that arrives in this cycle is not in root_q yet
  always_comb begin
    scale_root = root_q[scale_slot];
    if (scale_bypass && root_go) begin
      scale_root.col = root_i.col;
      scale_root.recip = root_i.recip;
      scale_root.root = root_i.root;
      scale_root.half_exp = root_i.half_exp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
      recip_wr_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= scale_pop;
      recip_wr_valid_q <= root_valid_i;
    end
  end

  logic scale_solve;

  assign scale_solve = phase_q[scale_slot] == PhSolve;
  assign step_rd_valid_o = scale_pop && scale_solve;
  assign step_rd_slot_o = scale_slot;
  assign step_rd_idx_o = step_q[scale_slot];

  always_ff @(posedge clk_i) begin
    scale_q.slot <= scale_slot;
    scale_q.step <= !scale_solve ? StepFactor : back_q[scale_slot] ? StepBack : StepForward;
    scale_q.nrhs <= nrhs_q[scale_slot];
    scale_q.col <= scale_solve ? step_q[scale_slot] : scale_root.col;
    scale_q.order <= order_q[scale_slot];
    scale_q.recip <= scale_root.recip;
    scale_q.root <= scale_root.root;
    scale_q.half_exp <= scale_root.half_exp;
    recip_wr_q.slot <= root_i.slot;
    recip_wr_q.idx <= root_i.col;
    recip_wr_q.value.half_exp <= root_i.half_exp;
    recip_wr_q.value.recip <= root_i.recip;
    if (root_valid_i) begin
      root_q[root_i.slot].col <= root_i.col;
      root_q[root_i.slot].recip <= root_i.recip;
      root_q[root_i.slot].root <= root_i.root;
      root_q[root_i.slot].half_exp <= root_i.half_exp;
    end
  end

  assign scale_valid_o = scale_valid_q;

  // the looked-up reciprocal arrives with the registered command
  always_comb begin
    scale_o = scale_q;
    if (scale_q.step != StepFactor) begin
      scale_o.recip = step_rd_i.recip;
      scale_o.half_exp = step_rd_i.half_exp;
    end
  end
  assign recip_wr_valid_o = recip_wr_valid_q;
  assign recip_wr_o = recip_wr_q;

  // candidates for the read port and for the tail beats
  logic [CreditW-1:0] credit;
  logic [NumSlots-1:0] issue_ok, final_ok, npd_ok, step_ok, solution_ok, op_cand, tail_cand;
  logic [NumSlots-1:0][1:0] op_beats, op_lanes;
  logic [NumSlots-1:0][IdxW-1:0] op_index;
  logic [NumSlots-1:0][OrderW-1:0] op_rows;
  logic [CreditW-1:0] op_room;
  logic [1:0] lanes, op_lane_budget;
  logic tail_go;
  logic [NumSlots-1:0][ClientW-1:0] slot_client;
  logic [NumClients-1:0][WeightW-1:0] client_weight;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      issue_ok[slot] = (phase_q[slot] == PhRun) && pivot_ok_q[slot] &&
          (written_q[slot] == OrderW'(next_col_q[slot])) &&
          (OrderW'(next_col_q[slot]) + OrderW'(1) < order_q[slot]);
      final_ok[slot] = (phase_q[slot] == PhFinal);
      npd_ok[slot] = (phase_q[slot] == PhNpdRow) && (written_q[slot] == OrderW'(next_col_q[slot]));
      step_ok[slot] = (phase_q[slot] == PhSolve) && !step_wait_q[slot];
      solution_ok[slot] = phase_q[slot] == PhSolution;
      tail_cand[slot] = (phase_q[slot] == PhRecipLo) || (phase_q[slot] == PhRecipHi) ||
          (phase_q[slot] == PhEnd);
      // an issue emits the lines that are whole, the last read of a job every line left
      op_index[slot] = lines_q[slot];
      op_rows[slot] = final_ok[slot] ? order_q[slot] : OrderW'(next_col_q[slot]);
      if (step_ok[slot]) begin
        op_beats[slot] = 2'd0;
      end else if (solution_ok[slot]) begin
        op_beats[slot] = 2'd1;
        op_index[slot] = step_q[slot];
      end else if (final_ok[slot] || npd_ok[slot]) begin
        op_beats[slot] = 2'(AllLines[op_rows[slot]] - lines_q[slot]);
      end else begin
        op_beats[slot] = 2'(FullLines[op_rows[slot]] - lines_q[slot]);
      end
      op_lanes[slot] = (op_beats[slot] == 2'd3) ? 2'd2 : op_beats[slot];
      slot_client[slot] = client_q[slot];
    end
    for (int client = 0; client < NumClients; client++) begin
      client_weight[client] = cfg_i[client].weight;
    end
  end

  // a tail beat takes one push lane and one entry of room
  assign tail_go = (tail_cand != '0) && (credit != '0);
  assign op_room = credit - CreditW'(tail_go);
  assign op_lane_budget = lanes - 2'(tail_go);

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      op_cand[slot] = (issue_ok[slot] || final_ok[slot] || npd_ok[slot] || step_ok[slot] ||
                       solution_ok[slot]) &&
          (CreditW'(op_beats[slot]) <= op_room) && (op_lanes[slot] <= op_lane_budget);
    end
  end

  logic op_grant;
  logic [SlotW-1:0] op_slot;

  // issue passes, the lowest group still to do goes next
  logic [NumSlots-1:0][PassW-1:0] pass_next;
  logic [NumSlots-1:0] pass_last;
  logic [NumSlots-1:0] pass_first;

  if (NumPasses == 1) begin : g_one_pass
    assign pass_next  = '0;
    assign pass_last  = '1;
    assign pass_first = '1;
  end else begin : g_passes
    // bank groups that hold rows col to order - 1, row r sits in bank r mod 8
    function automatic logic [NumPasses-1:0] factor_passes(input logic [IdxW-1:0] col,
                                                           input logic [OrderW-1:0] order);
      factor_passes = '0;
      for (int row = 0; row < MaxOrder; row++) begin
        if ((IdxW'(row) >= col) && (OrderW'(row) < order)) begin
          factor_passes[(row%NumBanks)/NumDotUnits] = 1'b1;
        end
      end
    endfunction

    // right-hand side k is summed in bank k
    function automatic logic [NumPasses-1:0] solve_passes(input logic [NrhsW-1:0] nrhs);
      solve_passes = '0;
      for (int rhs = 0; rhs < MaxRhs; rhs++) begin
        if (NrhsW'(rhs) < nrhs) solve_passes[rhs/NumDotUnits] = 1'b1;
      end
    endfunction

    logic [NumSlots-1:0][NumPasses-1:0] passes_done_q, passes_done_d;
    logic [NumSlots-1:0][NumPasses-1:0] passes_left;

    always_comb begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        logic [NumPasses-1:0] lowest;
        passes_left[slot] = (phase_q[slot] == PhSolve) ? solve_passes(nrhs_q[slot]) :
            factor_passes(next_col_q[slot], order_q[slot]);
        passes_left[slot] = passes_left[slot] & ~passes_done_q[slot];
        lowest = passes_left[slot] & (~passes_left[slot] + NumPasses'(1));
        pass_next[slot] = '0;
        for (int pass = 0; pass < NumPasses; pass++) begin
          if (lowest[pass]) pass_next[slot] |= PassW'(pass);
        end
        pass_last[slot]  = (passes_left[slot] & ~lowest) == '0;
        pass_first[slot] = passes_done_q[slot] == '0;
      end
    end

    // the last pass clears the record for the next column or step
    always_comb begin
      passes_done_d = passes_done_q;
      if (op_grant && (issue_ok[op_slot] || step_ok[op_slot])) begin
        passes_done_d[op_slot] = pass_last[op_slot] ? '0 :
            passes_done_q[op_slot] | (NumPasses'(1) << pass_next[op_slot]);
      end
      if (start_fire) passes_done_d[slot_start_i.slot] = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) passes_done_q <= '0;
      else passes_done_q <= passes_done_d;
    end

    `KC_ASSERT(seq_passes_left_a,
               op_grant && (issue_ok[op_slot] || step_ok[op_slot]) |-> passes_left[op_slot] != '0)
  end

  kc_seq_arb u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (op_cand),
      .client_i     (slot_client),
      .weight_i     (client_weight),
      .grant_valid_o(op_grant),
      .grant_slot_o (op_slot)
  );

  // tail beats in plain round robin
  logic [SlotW-1:0] tail_ptr_q, tail_slot;
  logic [NumSlots-1:0] tail_above, tail_pool, tail_onehot;
  kc_wb_kind_e tail_kind;

  always_comb begin
    tail_above  = tail_cand & ~((NumSlots'(2) << tail_ptr_q) - NumSlots'(1));
    tail_pool   = (tail_above != '0) ? tail_above : tail_cand;
    tail_onehot = tail_pool & (~tail_pool + NumSlots'(1));
    tail_slot   = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (tail_onehot[slot]) tail_slot |= SlotW'(slot);
    end
    case (phase_q[tail_slot])
      PhRecipLo: tail_kind = WbRecipLo;
      PhRecipHi: tail_kind = WbRecipHi;
      default:   tail_kind = WbEnd;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tail_ptr_q <= '0;
    else if (tail_go) tail_ptr_q <= tail_slot;
  end

  // capture and writeback path
  logic row_sat_valid, end_valid;
  logic [SlotW-1:0] row_sat_slot, end_slot;

  kc_seq_capture #(
      .WbDepth(WbDepth)
  ) u_capture (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .op_valid_i      (op_grant),
      .op_slot_i       (op_slot),
      .op_issue_i      (issue_ok[op_slot] || step_ok[op_slot]),
      .op_step_i       (!step_ok[op_slot] ? StepFactor : back_q[op_slot] ? StepBack : StepForward),
      .op_solution_i   (solution_ok[op_slot]),
      .op_col_i        (step_ok[op_slot] ? step_q[op_slot] : next_col_q[op_slot]),
      .op_pass_i       (pass_next[op_slot]),
      .op_last_i       (pass_last[op_slot]),
      .op_index_i      (op_index[op_slot]),
      .op_rows_i       (op_rows[op_slot]),
      .op_beats_i      (op_beats[op_slot]),
      .tail_valid_i    (tail_go),
      .tail_slot_i     (tail_slot),
      .tail_kind_i     (tail_kind),
      .slot_tag_i      (tag_q),
      .slot_order_i    (order_q),
      .slot_shift_i    (shift_q),
      .slot_afrac_i    (afrac_q),
      .slot_nrhs_i     (nrhs_q),
      .credit_o        (credit),
      .lanes_o         (lanes),
      .rd_valid_o      (rd_valid_o),
      .rd_slot_o       (rd_slot_o),
      .rd_rows_i       (rd_rows_i),
      .issue_valid_o   (issue_valid_o),
      .issue_o         (issue_o),
      .recip_rd_valid_o(recip_rd_valid_o),
      .recip_rd_slot_o (recip_rd_slot_o),
      .recip_rd_i      (recip_rd_i),
      .wb_valid_o      (wb_valid_o),
      .wb_o            (wb_o),
      .wb_ready_i      (wb_ready_i),
      .row_sat_valid_o (row_sat_valid),
      .row_sat_slot_o  (row_sat_slot),
      .end_valid_o     (end_valid),
      .end_slot_o      (end_slot)
  );

  // slot state update
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      phase_d[slot] = phase_q[slot];
    end
    next_col_d = next_col_q;
    written_d = written_q;
    lines_d = lines_q;
    pivot_ok_d = pivot_ok_q;
    not_pd_d = not_pd_q;
    fail_col_d = fail_col_q;
    sat_d = sat_q;
    root_held_d = root_held_q;
    res_held_d = res_held_q;
    step_d = step_q;
    back_d = back_q;
    step_wait_d = step_wait_q;

    // columns and solve steps written
    if (col_done_valid_i) begin
      sat_d[col_done_i.slot] = sat_q[col_done_i.slot] || col_done_i.sat;
      if (phase_q[col_done_i.slot] == PhSolve) begin
        step_wait_d[col_done_i.slot] = 1'b0;
        if (!back_q[col_done_i.slot]) begin
          if (OrderW'(step_q[col_done_i.slot]) + OrderW'(1) == order_q[col_done_i.slot]) begin
            back_d[col_done_i.slot] = 1'b1;
          end else begin
            step_d[col_done_i.slot] = step_q[col_done_i.slot] + IdxW'(1);
          end
        end else if (step_q[col_done_i.slot] == '0) begin
          phase_d[col_done_i.slot] = PhSolution;
        end else begin
          step_d[col_done_i.slot] = step_q[col_done_i.slot] - IdxW'(1);
        end
      end else begin
        written_d[col_done_i.slot] = written_q[col_done_i.slot] + OrderW'(1);
      end
      if ((OrderW'(col_done_i.col) + OrderW'(1) == order_q[col_done_i.slot]) &&
          (phase_q[col_done_i.slot] == PhRun)) begin
        phase_d[col_done_i.slot] = PhFinal;
      end
    end

    // pivot verdict
    if (cmp_valid) begin
      if (cmp_pass) begin
        pivot_ok_d[cmp_slot] = 1'b1;
      end else begin
        not_pd_d[cmp_slot] = 1'b1;
        fail_col_d[cmp_slot] = cmp_col;
        phase_d[cmp_slot] = (cmp_col == '0) ? PhEnd : PhNpdRow;
      end
    end

    // scale pairing
    if (scale_pop) begin
      root_held_d[scale_slot] = 1'b0;
      res_held_d[scale_slot]  = 1'b0;
    end
    if (root_valid_i && !root_go) root_held_d[root_i.slot] = 1'b1;
    if (res_ready_valid_i && !res_go && !root_go) res_held_d[res_ready_i.slot] = 1'b1;
    if (res_ready_valid_i && !res_go && root_go && (root_i.slot != res_ready_i.slot)) begin
      res_held_d[res_ready_i.slot] = 1'b1;
    end

    // read port grant
    if (op_grant) begin
      if (!step_ok[op_slot] && !solution_ok[op_slot]) begin
        lines_d[op_slot] = lines_q[op_slot] + IdxW'(op_beats[op_slot]);
      end
      if (issue_ok[op_slot]) begin
        if (pass_last[op_slot]) begin
          next_col_d[op_slot] = next_col_q[op_slot] + IdxW'(1);
          pivot_ok_d[op_slot] = 1'b0;
        end
      end else if (step_ok[op_slot]) begin
        if (pass_last[op_slot]) step_wait_d[op_slot] = 1'b1;
      end else if (solution_ok[op_slot]) begin
        step_d[op_slot] = step_q[op_slot] + IdxW'(1);
        if (NrhsW'(step_q[op_slot]) + NrhsW'(1) == nrhs_q[op_slot]) phase_d[op_slot] = PhEnd;
      end else if (final_ok[op_slot]) begin
        phase_d[op_slot] = PhRecipLo;
      end else begin
        phase_d[op_slot] = PhEnd;
      end
    end

    // tail grant
    if (tail_go) begin
      case (phase_q[tail_slot])
        PhRecipLo:
        phase_d[tail_slot] = (order_q[tail_slot] > OrderW'(RecipHalf)) ? PhRecipHi :
            solve_q[tail_slot] ? PhSolve : PhEnd;
        PhRecipHi: phase_d[tail_slot] = solve_q[tail_slot] ? PhSolve : PhEnd;
        default: phase_d[tail_slot] = PhDrain;
      endcase
      step_d[tail_slot] = '0;
      back_d[tail_slot] = 1'b0;
      step_wait_d[tail_slot] = 1'b0;
    end

    if (row_sat_valid) sat_d[row_sat_slot] = 1'b1;
    if (end_valid) phase_d[end_slot] = PhIdle;

    // a new matrix
    if (start_fire) begin
      phase_d[slot_start_i.slot] = PhRun;
      next_col_d[slot_start_i.slot] = '0;
      written_d[slot_start_i.slot] = '0;
      lines_d[slot_start_i.slot] = '0;
      pivot_ok_d[slot_start_i.slot] = 1'b0;
      not_pd_d[slot_start_i.slot] = 1'b0;
      fail_col_d[slot_start_i.slot] = '0;
      sat_d[slot_start_i.slot] = 1'b0;
      root_held_d[slot_start_i.slot] = 1'b0;
      res_held_d[slot_start_i.slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        phase_q[slot] <= PhIdle;
      end
      next_col_q  <= '0;
      written_q   <= '0;
      lines_q     <= '0;
      step_q      <= '0;
      back_q      <= '0;
      step_wait_q <= '0;
      pivot_ok_q  <= '0;
      not_pd_q    <= '0;
      fail_col_q  <= '0;
      sat_q       <= '0;
      root_held_q <= '0;
      res_held_q  <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        phase_q[slot] <= phase_d[slot];
      end
      next_col_q  <= next_col_d;
      written_q   <= written_d;
      lines_q     <= lines_d;
      step_q      <= step_d;
      back_q      <= back_d;
      step_wait_q <= step_wait_d;
      pivot_ok_q  <= pivot_ok_d;
      not_pd_q    <= not_pd_d;
      fail_col_q  <= fail_col_d;
      sat_q       <= sat_d;
      root_held_q <= root_held_d;
      res_held_q  <= res_held_d;
    end
  end

  // release
  logic slot_done_valid_q;
  kc_slot_done_t slot_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_done_valid_q <= 1'b0;
    else slot_done_valid_q <= end_valid;
  end

  always_ff @(posedge clk_i) begin
    slot_done_q.slot <= end_slot;
    slot_done_q.tag <= tag_q[end_slot];
    slot_done_q.not_pd <= not_pd_q[end_slot];
    slot_done_q.fail_col <= fail_col_q[end_slot];
    slot_done_q.sat <= sat_q[end_slot];
    slot_done_q.shift <= shift_q[end_slot];
  end

  assign slot_done_valid_o = slot_done_valid_q;
  assign slot_done_o = slot_done_q;

`ifndef SYNTHESIS
  // shadow bookkeeping for the checks below
  typedef logic [MaxOrder-1:0] col_mask_t;
  col_mask_t chk_passed_q[NumSlots];
  col_mask_t chk_issued_q[NumSlots];
  col_mask_t chk_res_q[NumSlots];
  col_mask_t chk_scaled_q[NumSlots];
  col_mask_t chk_written_q[NumSlots];
  col_mask_t chk_pivot_q[NumSlots];
  logic [NumSlots-1:0] chk_root_out_q;
  logic [NumSlots-1:0][IdxW-1:0] chk_root_col_q;
  logic [NumSlots-1:0] chk_step_out_q;
  logic [NumSlots-1:0] chk_step_res_q;
  logic chk_issue_factor, chk_scale_factor;
  col_mask_t chk_rows_q[NumSlots];
  logic [NumSlots-1:0][PassW-1:0] chk_pass_q;
  logic [NumSlots-1:0][IdxW-1:0] chk_pass_col_q;
  logic [NumSlots-1:0] chk_pass_factor_q;
  col_mask_t chk_need_rows, chk_pass_rows;
  logic [NumSlots-1:0] chk_end_out_q;
  logic [NumSlots-1:0] chk_queued_q;

  assign chk_issue_factor = issue_valid_o && (issue_o.step == StepFactor);
  assign chk_scale_factor = scale_valid_o && (scale_o.step == StepFactor);

  // rows that an issue needs, and those that its pass carries, from the bank of each row
  always_comb begin
    for (int row = 0; row < MaxOrder; row++) begin
      if (issue_o.step == StepFactor) begin
        chk_need_rows[row] = (IdxW'(row) >= issue_o.col) && (OrderW'(row) < issue_o.order);
      end else begin
        chk_need_rows[row] = (row >= RecipHalf) && (NrhsW'(row - RecipHalf) < issue_o.nrhs);
      end
      chk_pass_rows[row] = chk_need_rows[row] &&
          (((row % NumBanks) / NumDotUnits) == int'(issue_o.pass));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        chk_passed_q[slot]  <= '0;
        chk_issued_q[slot]  <= '0;
        chk_res_q[slot]     <= '0;
        chk_scaled_q[slot]  <= '0;
        chk_written_q[slot] <= '0;
        chk_pivot_q[slot]   <= '0;
        chk_rows_q[slot]    <= '0;
      end
      chk_pass_q <= '0;
      chk_pass_col_q <= '0;
      chk_pass_factor_q <= '0;
      chk_root_out_q <= '0;
      chk_root_col_q <= '0;
      chk_step_out_q <= '0;
      chk_step_res_q <= '0;
      chk_end_out_q <= '0;
      chk_queued_q <= '0;
    end else begin
      if (tail_go && (tail_kind == WbEnd)) chk_end_out_q[tail_slot] <= 1'b1;
      if (end_valid) chk_end_out_q[end_slot] <= 1'b0;
      if (queue_pop) chk_queued_q[queue_slot] <= 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (queue_push_valid[lane]) chk_queued_q[queue_push_slot[lane]] <= 1'b1;
      end
      if (issue_valid_o && !chk_issue_factor && issue_o.last) chk_step_out_q[issue_o.slot] <= 1'b1;
      if (col_done_valid_i && phase_q[col_done_i.slot] == PhSolve) begin
        chk_step_out_q[col_done_i.slot] <= 1'b0;
      end
      if (res_ready_valid_i && phase_q[res_ready_i.slot] == PhSolve) begin
        chk_step_res_q[res_ready_i.slot] <= 1'b1;
      end
      if (scale_valid_o && !chk_scale_factor) chk_step_res_q[scale_o.slot] <= 1'b0;
      if (root_req_valid_o) begin
        chk_passed_q[root_req_o.slot][root_req_o.col] <= 1'b1;
        chk_root_out_q[root_req_o.slot] <= 1'b1;
      end
      if (chk_issue_factor && issue_o.last) chk_issued_q[issue_o.slot][issue_o.col] <= 1'b1;
      if (issue_valid_o) begin
        chk_rows_q[issue_o.slot] <= issue_o.last ? '0 : chk_rows_q[issue_o.slot] | chk_pass_rows;
        chk_pass_q[issue_o.slot] <= issue_o.pass;
        chk_pass_col_q[issue_o.slot] <= issue_o.col;
        chk_pass_factor_q[issue_o.slot] <= chk_issue_factor;
      end
      if (res_ready_valid_i && phase_q[res_ready_i.slot] == PhRun) begin
        chk_res_q[res_ready_i.slot][res_ready_i.col] <= 1'b1;
      end
      if (chk_scale_factor) chk_scaled_q[scale_o.slot][scale_o.col] <= 1'b1;
      if (col_done_valid_i && phase_q[col_done_i.slot] != PhSolve) begin
        chk_written_q[col_done_i.slot][col_done_i.col] <= 1'b1;
      end
      if (pivot_valid_i) chk_pivot_q[pivot_i.slot][pivot_i.col] <= 1'b1;
      if (root_valid_i) begin
        chk_root_out_q[root_i.slot] <= 1'b0;
        chk_root_col_q[root_i.slot] <= root_i.col;
      end
      if (start_fire) begin
        chk_passed_q[slot_start_i.slot]   <= '0;
        chk_issued_q[slot_start_i.slot]   <= '0;
        chk_res_q[slot_start_i.slot]      <= '0;
        chk_scaled_q[slot_start_i.slot]   <= '0;
        chk_written_q[slot_start_i.slot]  <= '0;
        chk_pivot_q[slot_start_i.slot]    <= '0;
        chk_rows_q[slot_start_i.slot]     <= '0;
        chk_root_out_q[slot_start_i.slot] <= 1'b0;
      end
    end
  end

  function automatic col_mask_t below(input logic [OrderW-1:0] order);
    return col_mask_t'((MaxOrder + 1)'(1) << order) - col_mask_t'(1);
  endfunction

  logic [NumSlots-1:0] chk_quiet;
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      chk_quiet[slot] = ((chk_issued_q[slot] & ~chk_written_q[slot]) == '0) &&
          ((chk_scaled_q[slot] & ~chk_written_q[slot]) == '0) &&
          (((chk_scaled_q[slot] << 1) & below(order_q[slot]) & ~chk_pivot_q[slot]) == '0) &&
          !chk_root_out_q[slot] && !chk_step_out_q[slot] && (chk_rows_q[slot] == '0);
    end
  end

  // slot state against the column records and the work in flight
  logic [NumSlots-1:0]
      chk_count_ok, chk_record_ok, chk_run_ok, chk_done_ok, chk_column_ok, chk_held_ok, chk_idle_ok;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic run, last, pend, root_wait;
      logic [OrderW-1:0] written, next;
      logic [IdxW-1:0] col;
      col_mask_t at_col, done_cols, issued_cols, open_cols;
      written = written_q[slot];
      next = OrderW'(next_col_q[slot]);
      col = written[IdxW-1:0];
      at_col = col_mask_t'(1) << written;
      done_cols = below(written);
      issued_cols = done_cols & below(order_q[slot] - OrderW'(1));
      open_cols = (chk_issued_q[slot] | chk_res_q[slot]) & at_col;
      run = phase_q[slot] == PhRun;
      last = written + OrderW'(1) == order_q[slot];
      pend = start_pend_q && (start_slot_q == SlotW'(slot));
      root_wait = root_held_q[slot] && !chk_queued_q[slot];

      // written columns
      chk_count_ok[slot] = (phase_q[slot] == PhIdle) ||
          ((chk_written_q[slot] == done_cols) && (written <= order_q[slot]));

      // issued, answered, scaled and pivoted columns, the current one apart
      chk_record_ok[slot] = 1'b1;
      if (phase_q[slot] != PhIdle) begin
        if ((chk_issued_q[slot] & ~at_col) != issued_cols) chk_record_ok[slot] = 1'b0;
        if ((chk_res_q[slot] & ~at_col) != issued_cols) chk_record_ok[slot] = 1'b0;
        if ((chk_scaled_q[slot] & ~at_col) != done_cols) chk_record_ok[slot] = 1'b0;
        if ((chk_pivot_q[slot] & ~at_col) != (done_cols & ~col_mask_t'(1))) begin
          chk_record_ok[slot] = 1'b0;
        end
        if ((open_cols != '0) && !(run && !last)) chk_record_ok[slot] = 1'b0;
        if (((chk_scaled_q[slot] & at_col) != '0) && !run) chk_record_ok[slot] = 1'b0;
        if (((chk_pivot_q[slot] & at_col) != '0) && !((written != '0) && (written < order_q[slot]))) begin
          chk_record_ok[slot] = 1'b0;
        end
      end

      // counters of a running slot
      chk_run_ok[slot] = 1'b1;
      if (run) begin
        if (!((written < order_q[slot]) && (next < order_q[slot]))) chk_run_ok[slot] = 1'b0;
        if (!((next == written) || (next == written + OrderW'(1)))) chk_run_ok[slot] = 1'b0;
        if (not_pd_q[slot]) chk_run_ok[slot] = 1'b0;
        if (pivot_ok_q[slot] && !((next == written) && chk_passed_q[slot][col])) begin
          chk_run_ok[slot] = 1'b0;
        end
        if (last && ((next != written) || (chk_root_out_q[slot] && !pivot_ok_q[slot]))) begin
          chk_run_ok[slot] = 1'b0;
        end
      end

      // every column written after the factorization
      chk_done_ok[slot] = !(phase_q[slot] inside {PhFinal, PhRecipLo, PhRecipHi, PhSolve,
                                                   PhSolution}) ||
          ((written == order_q[slot]) && !not_pd_q[slot]);

      // one column on the root side
      chk_column_ok[slot] = (int'(pend) + int'(chk_root_out_q[slot]) + int'(root_wait) <= 1) &&
          !(root_held_q[slot] && res_held_q[slot]);
      if (pend && !(run && (written == '0) && (next == '0) && !pivot_ok_q[slot])) begin
        chk_column_ok[slot] = 1'b0;
      end

      // held halves and queued scales belong to the current column
      chk_held_ok[slot] = 1'b1;
      if (root_held_q[slot] && !(run && (OrderW'(root_q[slot].col) == written) && !last &&
                                 !chk_root_out_q[slot] &&
                                 (chk_root_col_q[slot] == root_q[slot].col))) begin
        chk_held_ok[slot] = 1'b0;
      end
      if (res_held_q[slot] && !(run && (written + OrderW'(1) == next) && chk_res_q[slot][col])) begin
        chk_held_ok[slot] = 1'b0;
      end
      if (chk_queued_q[slot] && !((phase_q[slot] == PhSolve) ||
                                  (run && (OrderW'(root_q[slot].col) == written)))) begin
        chk_held_ok[slot] = 1'b0;
      end

      // nothing of the factorization outside the run phase
      chk_idle_ok[slot] = 1'b1;
      if (!run && (pend || root_held_q[slot] || res_held_q[slot] || chk_root_out_q[slot])) begin
        chk_idle_ok[slot] = 1'b0;
      end
      if (step_wait_q[slot] && (phase_q[slot] != PhSolve)) chk_idle_ok[slot] = 1'b0;
      if ((phase_q[slot] inside {PhSolve, PhSolution}) && !solve_q[slot]) chk_idle_ok[slot] = 1'b0;
      if (chk_end_out_q[slot] && (phase_q[slot] != PhDrain)) chk_idle_ok[slot] = 1'b0;
    end
  end

  // the arbiter's age order over its waiting slots singles out one oldest slot
  logic chk_arb_order_ok;

  always_comb begin
    chk_arb_order_ok = 1'b1;
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int other = 0; other < NumSlots; other++) begin
        if ((slot != other) && u_arb.waiting_q[slot] && u_arb.waiting_q[other]) begin
          if (u_arb.older_q[slot][other] == u_arb.older_q[other][slot]) chk_arb_order_ok = 1'b0;
          for (int third = 0; third < NumSlots; third++) begin
            if ((third != slot) && (third != other) && u_arb.waiting_q[third] &&
                u_arb.older_q[slot][other] && u_arb.older_q[other][third] &&
                !u_arb.older_q[slot][third]) begin
              chk_arb_order_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  `KC_ASSERT(seq_written_count_a, chk_count_ok == '1)
  `KC_ASSERT(seq_records_a, chk_record_ok == '1)
  `KC_ASSERT(seq_run_counts_a, chk_run_ok == '1)
  `KC_ASSERT(seq_factor_done_a, chk_done_ok == '1)
  `KC_ASSERT(seq_one_column_a, chk_column_ok == '1)
  `KC_ASSERT(seq_held_run_a, chk_held_ok == '1)
  `KC_ASSERT(seq_idle_quiet_a, chk_idle_ok == '1)
  `KC_ASSERT(seq_arb_order_a, chk_arb_order_ok)
  `KC_ASSERT(
      seq_pivot_col_a,
      pivot_valid_i |-> phase_q[pivot_i.slot] == PhRun && OrderW'(pivot_i.col) == written_q[pivot_i.slot] && next_col_q[pivot_i.slot] == pivot_i.col && !pivot_ok_q[pivot_i.slot])
  `KC_ASSERT(
      seq_root_col_a,
      root_valid_i |-> phase_q[root_i.slot] == PhRun && OrderW'(root_i.col) == written_q[root_i.slot] && chk_root_out_q[root_i.slot])
  `KC_ASSERT(
      seq_res_col_a,
      res_ready_valid_i && phase_q[res_ready_i.slot] == PhRun |-> OrderW'(res_ready_i.col) == written_q[res_ready_i.slot] && OrderW'(next_col_q[res_ready_i.slot]) == written_q[res_ready_i.slot] + OrderW'(1))
  `KC_ASSERT(
      seq_issue_col_a,
      chk_issue_factor |-> phase_q[issue_o.slot] == PhRun && OrderW'(issue_o.col) == written_q[issue_o.slot] && (!issue_o.last || OrderW'(next_col_q[issue_o.slot]) == written_q[issue_o.slot] + OrderW'(1)))
  `KC_ASSERT(
      seq_scale_col_a,
      chk_scale_factor |-> phase_q[scale_o.slot] == PhRun && OrderW'(scale_o.col) == written_q[scale_o.slot] && scale_o.order == order_q[scale_o.slot] && !root_held_q[scale_o.slot] && !res_held_q[scale_o.slot] && pivot_ok_q[scale_o.slot] == (written_q[scale_o.slot] + OrderW'(1) == order_q[scale_o.slot]))
  `KC_ASSERT(
      seq_col_done_col_a,
      col_done_valid_i && phase_q[col_done_i.slot] != PhSolve |-> OrderW'(col_done_i.col) == written_q[col_done_i.slot])
  `KC_ASSERT(
      seq_end_once_a,
      (tail_go && tail_kind == WbEnd |-> !chk_end_out_q[tail_slot]) and(end_valid |-> chk_end_out_q[end_slot] && phase_q[end_slot] == PhDrain))
  `KC_ASSERT(
      seq_queue_once_a,
      (queue_push_valid[0] |-> !chk_queued_q[queue_push_slot[0]]) and(queue_push_valid[1] |-> !chk_queued_q[queue_push_slot[1]] && queue_push_slot[1] != queue_push_slot[0]) and(queue_pop |-> chk_queued_q[queue_slot]))
  `KC_ASSERT(
      seq_issue_after_prev_col_a,
      chk_issue_factor |-> (issue_o.col == '0) || chk_written_q[issue_o.slot][issue_o.col-IdxW'(1)])
  `KC_ASSERT(seq_issue_pivot_passed_a, chk_issue_factor |-> chk_passed_q[issue_o.slot][issue_o.col])
  `KC_ASSERT(seq_issue_once_a, chk_issue_factor |-> !chk_issued_q[issue_o.slot][issue_o.col])
  `KC_ASSERT(seq_issue_col_range_a,
             chk_issue_factor |-> OrderW'(issue_o.col) + OrderW'(1) < issue_o.order)
  `KC_ASSERT(
      seq_scale_after_res_a,
      chk_scale_factor && (OrderW'(scale_o.col) + OrderW'(1) < scale_o.order) |-> chk_res_q[scale_o.slot][scale_o.col])
  `KC_ASSERT(seq_scale_root_col_a, chk_scale_factor |-> chk_root_col_q[scale_o.slot] == scale_o.col)
  `KC_ASSERT(seq_scale_once_a, chk_scale_factor |-> !chk_scaled_q[scale_o.slot][scale_o.col])
  `KC_ASSERT(seq_step_one_a, issue_valid_o && !chk_issue_factor |-> !chk_step_out_q[issue_o.slot])
  `KC_ASSERT(
      seq_step_phase_a,
      issue_valid_o && !chk_issue_factor |-> phase_q[issue_o.slot] == PhSolve && solve_q[issue_o.slot])
  `KC_ASSERT(seq_step_scale_after_res_a,
             scale_valid_o && !chk_scale_factor |-> chk_step_res_q[scale_o.slot])
  `KC_ASSERT(seq_step_all_written_a,
             issue_valid_o && !chk_issue_factor |-> chk_written_q[issue_o.slot] == below(
             order_q[issue_o.slot]))
  `KC_ASSERT(seq_step_col_range_a,
             issue_valid_o && !chk_issue_factor |-> OrderW'(issue_o.col) < issue_o.order)
  `KC_ASSERT(
      seq_root_held_col_a,
      res_ready_valid_i && root_held_q[res_ready_i.slot] |-> root_q[res_ready_i.slot].col == res_ready_i.col)
  `KC_ASSERT(seq_done_quiet_a, slot_done_valid_o |-> chk_quiet[slot_done_o.slot])
  `KC_ASSERT(
      seq_lines_complete_a,
      end_valid |-> lines_q[end_slot] == AllLines[not_pd_q[end_slot]?OrderW'(fail_col_q[end_slot]) : order_q[end_slot]])
  `KC_ASSERT(
      seq_lines_in_order_a,
      op_grant && issue_ok[op_slot] && pass_first[op_slot] |-> lines_q[op_slot] == FullLines[next_col_q[op_slot]-IdxW'(next_col_q[op_slot]!='0)])
  `KC_ASSERT(seq_pass_lines_once_a,
             op_grant && issue_ok[op_slot] && !pass_first[op_slot] |-> op_beats[op_slot] == '0)
  `KC_ASSERT(seq_pass_cols_written_a, chk_issue_factor |-> (chk_written_q[issue_o.slot] & below(
                                      OrderW'(issue_o.col))) == below(OrderW'(issue_o.col)))
  `KC_ASSERT(seq_pass_useful_a, issue_valid_o |-> chk_pass_rows != '0)
  `KC_ASSERT(seq_pass_once_a, issue_valid_o |-> (chk_pass_rows & chk_rows_q[issue_o.slot]) == '0)
  `KC_ASSERT(
      seq_pass_cover_a,
      issue_valid_o && issue_o.last |-> (chk_rows_q[issue_o.slot] | chk_pass_rows) == chk_need_rows)
  `KC_ASSERT(
      seq_pass_same_step_a,
      issue_valid_o && chk_rows_q[issue_o.slot] != '0 |-> issue_o.col == chk_pass_col_q[issue_o.slot] && chk_issue_factor == chk_pass_factor_q[issue_o.slot] && issue_o.pass > chk_pass_q[issue_o.slot])
  `KC_ASSERT(seq_done_phase_a, slot_done_valid_o |-> phase_q[slot_done_o.slot] == PhIdle)
  `KC_ASSERT(seq_start_free_a, start_fire |-> phase_q[slot_start_i.slot] == PhIdle)
  `KC_ASSERT(seq_root_no_overlap_a, root_req_valid_o |-> !chk_root_out_q[root_req_o.slot])
  `KC_ASSERT(seq_root_one_pending_a, root_valid_i |-> !root_held_q[root_i.slot])
  `KC_ASSERT(
      seq_event_slot_live_a,
      (res_ready_valid_i |-> phase_q[res_ready_i.slot] inside {PhRun, PhSolve}) and(col_done_valid_i |-> phase_q[col_done_i.slot] inside {PhRun, PhNpdRow, PhSolve}) and(pivot_valid_i |-> phase_q[pivot_i.slot] == PhRun))
  `KC_ASSERT(seq_start_hold_a,
             slot_start_valid_i && !slot_start_ready_o |=> slot_start_valid_i && $stable
             (slot_start_i))
  `KC_ASSERT_KNOWN(seq_issue_known_a, issue_valid_o)
  `KC_ASSERT_KNOWN(seq_scale_known_a, scale_valid_o)
  `KC_ASSERT_KNOWN(seq_root_req_known_a, root_req_valid_o)
  `KC_ASSERT_KNOWN(seq_slot_done_known_a, slot_done_valid_o)
  `KC_ASSERT(seq_scale_payload_known_a, scale_valid_o |-> !$isunknown(scale_o))
  `KC_ASSERT(seq_issue_payload_known_a, issue_valid_o |-> !$isunknown(issue_o))
  `KC_COVER(seq_npd_c, slot_done_valid_o && slot_done_o.not_pd)
  `KC_COVER(seq_solve_done_c, slot_done_valid_o && solve_q[slot_done_o.slot] && !slot_done_o.not_pd)
  `KC_COVER(seq_solve_npd_c, slot_done_valid_o && solve_q[slot_done_o.slot] && slot_done_o.not_pd)
  `KC_COVER(seq_step_with_root_c, res_go && root_go)
  `KC_COVER(seq_two_scale_push_c, scale_push_valid == 2'b11)
  `KC_COVER(seq_scale_bypass_root_c, scale_bypass && root_go)
  `KC_COVER(seq_scale_bypass_res_c, scale_bypass && !root_go)
  `KC_COVER(seq_d0_waits_c, start_pend_q && pivot_valid_i)
`endif

endmodule
