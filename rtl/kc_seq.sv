`include "kc_assert.svh"

module kc_seq
  import kc_pkg::*;
  import kc_seq_pkg::*;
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
  localparam int unsigned NumPasses = NumBanks / NumDotUnits;

  if (NumDotUnits != 1 && NumDotUnits != 2 && NumDotUnits != 4 && NumDotUnits != 8) begin : g_bad_count
    $fatal(1, "kc_seq: NumDotUnits must be 1, 2, 4 or 8, not %0d", NumDotUnits);
  end

  function automatic logic [AccW-1:0] sat_acc(input logic [WideW-1:0] value);
    if (value[WideW-1:AccW-1] == '0 || value[WideW-1:AccW-1] == '1) return value[AccW-1:0];
    return value[WideW-1] ? {1'b1, {(AccW - 1) {1'b0}}} : {1'b0, {(AccW - 1) {1'b1}}};
  endfunction

  // slot state
  kc_seq_phase_e phase_q[NumSlots];
  kc_seq_phase_e phase_d[NumSlots];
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
  logic [NumSlots-1:0] slot_solve;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_solve[slot] = phase_q[slot] == PhSolve;
    end
  end

  kc_seq_scale u_scale (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_solve_i     (slot_solve),
      .slot_back_i      (back_q),
      .slot_step_i      (step_q),
      .slot_order_i     (order_q),
      .slot_nrhs_i      (nrhs_q),
      .start_valid_i    (start_fire),
      .start_slot_i     (slot_start_i.slot),
      .res_ready_valid_i(res_ready_valid_i),
      .res_ready_slot_i (res_ready_i.slot),
      .root_valid_i     (root_valid_i),
      .root_i           (root_i),
      .scale_valid_o    (scale_valid_o),
      .scale_o          (scale_o),
      .recip_wr_valid_o (recip_wr_valid_o),
      .recip_wr_o       (recip_wr_o),
      .step_rd_valid_o  (step_rd_valid_o),
      .step_rd_slot_o   (step_rd_slot_o),
      .step_rd_idx_o    (step_rd_idx_o),
      .step_rd_i        (step_rd_i)
  );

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
    kc_seq_pass #(
        .NumDotUnits(NumDotUnits)
    ) u_pass (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .slot_solve_i (slot_solve),
        .slot_nrhs_i  (nrhs_q),
        .slot_col_i   (next_col_q),
        .slot_order_i (order_q),
        .start_valid_i(start_fire),
        .start_slot_i (slot_start_i.slot),
        .issue_valid_i(op_grant && (issue_ok[op_slot] || step_ok[op_slot])),
        .issue_slot_i (op_slot),
        .pass_next_o  (pass_next),
        .pass_last_o  (pass_last),
        .pass_first_o (pass_first)
    );
  end

  kc_seq_arb u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (op_cand),
      .client_i     (slot_client),
      .weight_i     (client_weight),
      .lone_i       ('0),
      .ahead_i      ('0),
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
  kc_seq_check #(
      .NumDotUnits(NumDotUnits)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase_q),
      .order_i           (order_q),
      .solve_i           (solve_q),
      .written_i         (written_q),
      .next_col_i        (next_col_q),
      .lines_i           (lines_q),
      .pivot_ok_i        (pivot_ok_q),
      .not_pd_i          (not_pd_q),
      .fail_col_i        (fail_col_q),
      .step_wait_i       (step_wait_q),
      .root_held_i       (u_scale.root_held_q),
      .res_held_i        (u_scale.res_held_q),
      .root_hold_i       (u_scale.root_q),
      .slot_start_valid_i(slot_start_valid_i),
      .slot_start_ready_i(slot_start_ready_o),
      .slot_start_i      (slot_start_i),
      .start_fire_i      (start_fire),
      .start_pend_i      (start_pend_q),
      .start_slot_i      (start_slot_q),
      .issue_valid_i     (issue_valid_o),
      .issue_i           (issue_o),
      .res_ready_valid_i (res_ready_valid_i),
      .res_ready_i       (res_ready_i),
      .pivot_valid_i     (pivot_valid_i),
      .pivot_i           (pivot_i),
      .root_req_valid_i  (root_req_valid_o),
      .root_req_i        (root_req_o),
      .root_valid_i      (root_valid_i),
      .root_i            (root_i),
      .scale_valid_i     (scale_valid_o),
      .scale_i           (scale_o),
      .col_done_valid_i  (col_done_valid_i),
      .col_done_i        (col_done_i),
      .queue_push_valid_i(u_scale.queue_push_valid),
      .queue_push_slot_i (u_scale.queue_push_slot),
      .queue_pop_i       (u_scale.queue_pop),
      .queue_slot_i      (u_scale.queue_slot),
      .op_grant_i        (op_grant),
      .op_slot_i         (op_slot),
      .issue_ok_i        (issue_ok),
      .pass_first_i      (pass_first),
      .op_beats_i        (op_beats),
      .arb_waiting_i     (u_arb.waiting_q),
      .arb_older_i       (u_arb.older_q),
      .tail_go_i         (tail_go),
      .tail_slot_i       (tail_slot),
      .tail_kind_i       (tail_kind),
      .end_valid_i       (end_valid),
      .end_slot_i        (end_slot),
      .slot_done_valid_i (slot_done_valid_o),
      .slot_done_i       (slot_done_o)
  );
`endif

endmodule
