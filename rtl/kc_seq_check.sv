`include "kc_assert.svh"

module kc_seq_check
  import kc_pkg::*;
  import kc_seq_pkg::*;
#(
    parameter int unsigned NumDotUnits = NumDot
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // slot state
    input kc_seq_phase_e                               phase_i           [NumSlots],
    input logic           [NumSlots-1:0][  OrderW-1:0] order_i,
    input logic           [NumSlots-1:0]               solve_i,
    input logic           [NumSlots-1:0][  OrderW-1:0] written_i,
    input logic           [NumSlots-1:0][    IdxW-1:0] next_col_i,
    input logic           [NumSlots-1:0][    IdxW-1:0] lines_i,
    input logic           [NumSlots-1:0]               pivot_ok_i,
    input logic           [NumSlots-1:0]               not_pd_i,
    input logic           [NumSlots-1:0][    IdxW-1:0] fail_col_i,
    input logic           [NumSlots-1:0]               step_wait_i,
    input logic           [NumSlots-1:0]               root_held_i,
    input logic           [NumSlots-1:0]               res_held_i,
    input kc_root_hold_t  [NumSlots-1:0]               root_hold_i,
    // start and pivot compare
    input logic                                        slot_start_valid_i,
    input logic                                        slot_start_ready_i,
    input kc_slot_start_t                              slot_start_i,
    input logic                                        start_fire_i,
    input logic                                        start_pend_i,
    input logic           [   SlotW-1:0]               start_slot_i,
    // dot array, square root and scaling
    input logic                                        issue_valid_i,
    input kc_issue_t                                   issue_i,
    input logic                                        res_ready_valid_i,
    input kc_res_ready_t                               res_ready_i,
    input logic                                        pivot_valid_i,
    input kc_pivot_t                                   pivot_i,
    input logic                                        root_req_valid_i,
    input kc_pivot_t                                   root_req_i,
    input logic                                        root_valid_i,
    input kc_root_t                                    root_i,
    input logic                                        scale_valid_i,
    input kc_scale_cmd_t                               scale_i,
    input logic                                        col_done_valid_i,
    input kc_col_done_t                                col_done_i,
    // scale queue
    input logic           [         1:0]               queue_push_valid_i,
    input logic           [         1:0][   SlotW-1:0] queue_push_slot_i,
    input logic                                        queue_pop_i,
    input logic           [   SlotW-1:0]               queue_slot_i,
    // read port, tail beats and release
    input logic                                        op_grant_i,
    input logic           [   SlotW-1:0]               op_slot_i,
    input logic           [NumSlots-1:0]               issue_ok_i,
    input logic           [NumSlots-1:0]               pass_first_i,
    input logic           [NumSlots-1:0][         1:0] op_beats_i,
    input logic           [NumSlots-1:0]               arb_waiting_i,
    input logic           [NumSlots-1:0][NumSlots-1:0] arb_older_i,
    input logic                                        tail_go_i,
    input logic           [   SlotW-1:0]               tail_slot_i,
    input kc_wb_kind_e                                 tail_kind_i,
    input logic                                        end_valid_i,
    input logic           [   SlotW-1:0]               end_slot_i,
    input logic                                        slot_done_valid_i,
    input kc_slot_done_t                               slot_done_i
);

`ifndef SYNTHESIS
  localparam int unsigned RecipHalf = MaxOrder / 2;

  // shadow bookkeeping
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

  assign chk_issue_factor = issue_valid_i && (issue_i.step == StepFactor);
  assign chk_scale_factor = scale_valid_i && (scale_i.step == StepFactor);

  // rows that an issue needs, and those that its pass carries, from the bank of each row
  always_comb begin
    for (int row = 0; row < MaxOrder; row++) begin
      if (issue_i.step == StepFactor) begin
        chk_need_rows[row] = (IdxW'(row) >= issue_i.col) && (OrderW'(row) < issue_i.order);
      end else begin
        chk_need_rows[row] = (row >= RecipHalf) && (NrhsW'(row - RecipHalf) < issue_i.nrhs);
      end
      chk_pass_rows[row] = chk_need_rows[row] &&
          (((row % NumBanks) / NumDotUnits) == int'(issue_i.pass));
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
      if (tail_go_i && (tail_kind_i == WbEnd)) chk_end_out_q[tail_slot_i] <= 1'b1;
      if (end_valid_i) chk_end_out_q[end_slot_i] <= 1'b0;
      if (queue_pop_i) chk_queued_q[queue_slot_i] <= 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (queue_push_valid_i[lane]) chk_queued_q[queue_push_slot_i[lane]] <= 1'b1;
      end
      if (issue_valid_i && !chk_issue_factor && issue_i.last) chk_step_out_q[issue_i.slot] <= 1'b1;
      if (col_done_valid_i && phase_i[col_done_i.slot] == PhSolve) begin
        chk_step_out_q[col_done_i.slot] <= 1'b0;
      end
      if (res_ready_valid_i && phase_i[res_ready_i.slot] == PhSolve) begin
        chk_step_res_q[res_ready_i.slot] <= 1'b1;
      end
      if (scale_valid_i && !chk_scale_factor) chk_step_res_q[scale_i.slot] <= 1'b0;
      if (root_req_valid_i) begin
        chk_passed_q[root_req_i.slot][root_req_i.col] <= 1'b1;
        chk_root_out_q[root_req_i.slot] <= 1'b1;
      end
      if (chk_issue_factor && issue_i.last) chk_issued_q[issue_i.slot][issue_i.col] <= 1'b1;
      if (issue_valid_i) begin
        chk_rows_q[issue_i.slot] <= issue_i.last ? '0 : chk_rows_q[issue_i.slot] | chk_pass_rows;
        chk_pass_q[issue_i.slot] <= issue_i.pass;
        chk_pass_col_q[issue_i.slot] <= issue_i.col;
        chk_pass_factor_q[issue_i.slot] <= chk_issue_factor;
      end
      if (res_ready_valid_i && phase_i[res_ready_i.slot] == PhRun) begin
        chk_res_q[res_ready_i.slot][res_ready_i.col] <= 1'b1;
      end
      if (chk_scale_factor) chk_scaled_q[scale_i.slot][scale_i.col] <= 1'b1;
      if (col_done_valid_i && phase_i[col_done_i.slot] != PhSolve) begin
        chk_written_q[col_done_i.slot][col_done_i.col] <= 1'b1;
      end
      if (pivot_valid_i) chk_pivot_q[pivot_i.slot][pivot_i.col] <= 1'b1;
      if (root_valid_i) begin
        chk_root_out_q[root_i.slot] <= 1'b0;
        chk_root_col_q[root_i.slot] <= root_i.col;
      end
      if (start_fire_i) begin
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
          (((chk_scaled_q[slot] << 1) & below(order_i[slot]) & ~chk_pivot_q[slot]) == '0) &&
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
      written = written_i[slot];
      next = OrderW'(next_col_i[slot]);
      col = written[IdxW-1:0];
      at_col = col_mask_t'(1) << written;
      done_cols = below(written);
      issued_cols = done_cols & below(order_i[slot] - OrderW'(1));
      open_cols = (chk_issued_q[slot] | chk_res_q[slot]) & at_col;
      run = phase_i[slot] == PhRun;
      last = written + OrderW'(1) == order_i[slot];
      pend = start_pend_i && (start_slot_i == SlotW'(slot));
      root_wait = root_held_i[slot] && !chk_queued_q[slot];

      // written columns
      chk_count_ok[slot] = (phase_i[slot] == PhIdle) ||
          ((chk_written_q[slot] == done_cols) && (written <= order_i[slot]));

      // issued, answered, scaled and pivoted columns, the current one apart
      chk_record_ok[slot] = 1'b1;
      if (phase_i[slot] != PhIdle) begin
        if ((chk_issued_q[slot] & ~at_col) != issued_cols) chk_record_ok[slot] = 1'b0;
        if ((chk_res_q[slot] & ~at_col) != issued_cols) chk_record_ok[slot] = 1'b0;
        if ((chk_scaled_q[slot] & ~at_col) != done_cols) chk_record_ok[slot] = 1'b0;
        if ((chk_pivot_q[slot] & ~at_col) != (done_cols & ~col_mask_t'(1))) begin
          chk_record_ok[slot] = 1'b0;
        end
        if ((open_cols != '0) && !(run && !last)) chk_record_ok[slot] = 1'b0;
        if (((chk_scaled_q[slot] & at_col) != '0) && !run) chk_record_ok[slot] = 1'b0;
        if (((chk_pivot_q[slot] & at_col) != '0) && !((written != '0) && (written < order_i[slot]))) begin
          chk_record_ok[slot] = 1'b0;
        end
      end

      // counters of a running slot
      chk_run_ok[slot] = 1'b1;
      if (run) begin
        if (!((written < order_i[slot]) && (next < order_i[slot]))) chk_run_ok[slot] = 1'b0;
        if (!((next == written) || (next == written + OrderW'(1)))) chk_run_ok[slot] = 1'b0;
        if (not_pd_i[slot]) chk_run_ok[slot] = 1'b0;
        if (pivot_ok_i[slot] && !((next == written) && chk_passed_q[slot][col])) begin
          chk_run_ok[slot] = 1'b0;
        end
        if (last && ((next != written) || (chk_root_out_q[slot] && !pivot_ok_i[slot]))) begin
          chk_run_ok[slot] = 1'b0;
        end
      end

      // every column written after the factorization
      chk_done_ok[slot] = !(phase_i[slot] inside {PhFinal, PhRecipLo, PhRecipHi, PhSolve,
                                                   PhSolution}) ||
          ((written == order_i[slot]) && !not_pd_i[slot]);

      // one column on the root side
      chk_column_ok[slot] = (int'(pend) + int'(chk_root_out_q[slot]) + int'(root_wait) <= 1) &&
          !(root_held_i[slot] && res_held_i[slot]);
      if (pend && !(run && (written == '0) && (next == '0) && !pivot_ok_i[slot])) begin
        chk_column_ok[slot] = 1'b0;
      end

      // held halves and queued scales belong to the current column
      chk_held_ok[slot] = 1'b1;
      if (root_held_i[slot] && !(run && (OrderW'(root_hold_i[slot].col) == written) && !last &&
                                 !chk_root_out_q[slot] &&
                                 (chk_root_col_q[slot] == root_hold_i[slot].col))) begin
        chk_held_ok[slot] = 1'b0;
      end
      if (res_held_i[slot] && !(run && (written + OrderW'(1) == next) && chk_res_q[slot][col])) begin
        chk_held_ok[slot] = 1'b0;
      end
      if (chk_queued_q[slot] && !((phase_i[slot] == PhSolve) ||
                                  (run && (OrderW'(root_hold_i[slot].col) == written)))) begin
        chk_held_ok[slot] = 1'b0;
      end

      // nothing of the factorization outside the run phase
      chk_idle_ok[slot] = 1'b1;
      if (!run && (pend || root_held_i[slot] || res_held_i[slot] || chk_root_out_q[slot])) begin
        chk_idle_ok[slot] = 1'b0;
      end
      if (step_wait_i[slot] && (phase_i[slot] != PhSolve)) chk_idle_ok[slot] = 1'b0;
      if ((phase_i[slot] inside {PhSolve, PhSolution}) && !solve_i[slot]) chk_idle_ok[slot] = 1'b0;
      if (chk_end_out_q[slot] && (phase_i[slot] != PhDrain)) chk_idle_ok[slot] = 1'b0;
    end
  end

  // the arbiter's age order over its waiting slots singles out one oldest slot
  logic chk_arb_order_ok;

  always_comb begin
    chk_arb_order_ok = 1'b1;
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int other = 0; other < NumSlots; other++) begin
        if ((slot != other) && arb_waiting_i[slot] && arb_waiting_i[other]) begin
          if (arb_older_i[slot][other] == arb_older_i[other][slot]) chk_arb_order_ok = 1'b0;
          for (int third = 0; third < NumSlots; third++) begin
            if ((third != slot) && (third != other) && arb_waiting_i[third] &&
                arb_older_i[slot][other] && arb_older_i[other][third] &&
                !arb_older_i[slot][third]) begin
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
      pivot_valid_i |-> phase_i[pivot_i.slot] == PhRun && OrderW'(pivot_i.col) == written_i[pivot_i.slot] && next_col_i[pivot_i.slot] == pivot_i.col && !pivot_ok_i[pivot_i.slot])
  `KC_ASSERT(
      seq_root_col_a,
      root_valid_i |-> phase_i[root_i.slot] == PhRun && OrderW'(root_i.col) == written_i[root_i.slot] && chk_root_out_q[root_i.slot])
  `KC_ASSERT(
      seq_res_col_a,
      res_ready_valid_i && phase_i[res_ready_i.slot] == PhRun |-> OrderW'(res_ready_i.col) == written_i[res_ready_i.slot] && OrderW'(next_col_i[res_ready_i.slot]) == written_i[res_ready_i.slot] + OrderW'(1))
  `KC_ASSERT(
      seq_issue_col_a,
      chk_issue_factor |-> phase_i[issue_i.slot] == PhRun && OrderW'(issue_i.col) == written_i[issue_i.slot] && (!issue_i.last || OrderW'(next_col_i[issue_i.slot]) == written_i[issue_i.slot] + OrderW'(1)))
  `KC_ASSERT(
      seq_scale_col_a,
      chk_scale_factor |-> phase_i[scale_i.slot] == PhRun && OrderW'(scale_i.col) == written_i[scale_i.slot] && scale_i.order == order_i[scale_i.slot] && !root_held_i[scale_i.slot] && !res_held_i[scale_i.slot] && pivot_ok_i[scale_i.slot] == (written_i[scale_i.slot] + OrderW'(1) == order_i[scale_i.slot]))
  `KC_ASSERT(
      seq_col_done_col_a,
      col_done_valid_i && phase_i[col_done_i.slot] != PhSolve |-> OrderW'(col_done_i.col) == written_i[col_done_i.slot])
  `KC_ASSERT(
      seq_end_once_a,
      (tail_go_i && tail_kind_i == WbEnd |-> !chk_end_out_q[tail_slot_i]) and(end_valid_i |-> chk_end_out_q[end_slot_i] && phase_i[end_slot_i] == PhDrain))
  `KC_ASSERT(
      seq_queue_once_a,
      (queue_push_valid_i[0] |-> !chk_queued_q[queue_push_slot_i[0]]) and(queue_push_valid_i[1] |-> !chk_queued_q[queue_push_slot_i[1]] && queue_push_slot_i[1] != queue_push_slot_i[0]) and(queue_pop_i |-> chk_queued_q[queue_slot_i]))
  `KC_ASSERT(
      seq_issue_after_prev_col_a,
      chk_issue_factor |-> (issue_i.col == '0) || chk_written_q[issue_i.slot][issue_i.col-IdxW'(1)])
  `KC_ASSERT(seq_issue_pivot_passed_a, chk_issue_factor |-> chk_passed_q[issue_i.slot][issue_i.col])
  `KC_ASSERT(seq_issue_once_a, chk_issue_factor |-> !chk_issued_q[issue_i.slot][issue_i.col])
  `KC_ASSERT(seq_issue_col_range_a,
             chk_issue_factor |-> OrderW'(issue_i.col) + OrderW'(1) < issue_i.order)
  `KC_ASSERT(
      seq_scale_after_res_a,
      chk_scale_factor && (OrderW'(scale_i.col) + OrderW'(1) < scale_i.order) |-> chk_res_q[scale_i.slot][scale_i.col])
  `KC_ASSERT(seq_scale_root_col_a, chk_scale_factor |-> chk_root_col_q[scale_i.slot] == scale_i.col)
  `KC_ASSERT(seq_scale_once_a, chk_scale_factor |-> !chk_scaled_q[scale_i.slot][scale_i.col])
  `KC_ASSERT(seq_step_one_a, issue_valid_i && !chk_issue_factor |-> !chk_step_out_q[issue_i.slot])
  `KC_ASSERT(
      seq_step_phase_a,
      issue_valid_i && !chk_issue_factor |-> phase_i[issue_i.slot] == PhSolve && solve_i[issue_i.slot])
  `KC_ASSERT(seq_step_scale_after_res_a,
             scale_valid_i && !chk_scale_factor |-> chk_step_res_q[scale_i.slot])
  `KC_ASSERT(seq_step_all_written_a,
             issue_valid_i && !chk_issue_factor |-> chk_written_q[issue_i.slot] == below(
             order_i[issue_i.slot]))
  `KC_ASSERT(seq_step_col_range_a,
             issue_valid_i && !chk_issue_factor |-> OrderW'(issue_i.col) < issue_i.order)
  `KC_ASSERT(
      seq_root_held_col_a,
      res_ready_valid_i && root_held_i[res_ready_i.slot] |-> root_hold_i[res_ready_i.slot].col == res_ready_i.col)
  `KC_ASSERT(seq_done_quiet_a, slot_done_valid_i |-> chk_quiet[slot_done_i.slot])
  `KC_ASSERT(
      seq_lines_complete_a,
      end_valid_i |-> lines_i[end_slot_i] == AllLines[not_pd_i[end_slot_i]?OrderW'(fail_col_i[end_slot_i]) : order_i[end_slot_i]])
  `KC_ASSERT(
      seq_lines_in_order_a,
      op_grant_i && issue_ok_i[op_slot_i] && pass_first_i[op_slot_i] |-> lines_i[op_slot_i] == FullLines[next_col_i[op_slot_i]-IdxW'(next_col_i[op_slot_i]!='0)])
  `KC_ASSERT(
      seq_pass_lines_once_a,
      op_grant_i && issue_ok_i[op_slot_i] && !pass_first_i[op_slot_i] |-> op_beats_i[op_slot_i] == '0)
  `KC_ASSERT(seq_pass_cols_written_a, chk_issue_factor |-> (chk_written_q[issue_i.slot] & below(
                                      OrderW'(issue_i.col))) == below(OrderW'(issue_i.col)))
  `KC_ASSERT(seq_pass_useful_a, issue_valid_i |-> chk_pass_rows != '0)
  `KC_ASSERT(seq_pass_once_a, issue_valid_i |-> (chk_pass_rows & chk_rows_q[issue_i.slot]) == '0)
  `KC_ASSERT(
      seq_pass_cover_a,
      issue_valid_i && issue_i.last |-> (chk_rows_q[issue_i.slot] | chk_pass_rows) == chk_need_rows)
  `KC_ASSERT(
      seq_pass_same_step_a,
      issue_valid_i && chk_rows_q[issue_i.slot] != '0 |-> issue_i.col == chk_pass_col_q[issue_i.slot] && chk_issue_factor == chk_pass_factor_q[issue_i.slot] && issue_i.pass > chk_pass_q[issue_i.slot])
  `KC_ASSERT(seq_done_phase_a, slot_done_valid_i |-> phase_i[slot_done_i.slot] == PhIdle)
  `KC_ASSERT(seq_start_free_a, start_fire_i |-> phase_i[slot_start_i.slot] == PhIdle)
  `KC_ASSERT(seq_root_no_overlap_a, root_req_valid_i |-> !chk_root_out_q[root_req_i.slot])
  `KC_ASSERT(seq_root_one_pending_a, root_valid_i |-> !root_held_i[root_i.slot])
  `KC_ASSERT(
      seq_event_slot_live_a,
      (res_ready_valid_i |-> phase_i[res_ready_i.slot] inside {PhRun, PhSolve}) and(col_done_valid_i |-> phase_i[col_done_i.slot] inside {PhRun, PhNpdRow, PhSolve}) and(pivot_valid_i |-> phase_i[pivot_i.slot] == PhRun))
  `KC_ASSERT(seq_start_hold_a,
             slot_start_valid_i && !slot_start_ready_i |=> slot_start_valid_i && $stable
             (slot_start_i))
  `KC_ASSERT_KNOWN(seq_issue_known_a, issue_valid_i)
  `KC_ASSERT_KNOWN(seq_scale_known_a, scale_valid_i)
  `KC_ASSERT_KNOWN(seq_root_req_known_a, root_req_valid_i)
  `KC_ASSERT_KNOWN(seq_slot_done_known_a, slot_done_valid_i)
  `KC_ASSERT(seq_scale_payload_known_a, scale_valid_i |-> !$isunknown(scale_i))
  `KC_ASSERT(seq_issue_payload_known_a, issue_valid_i |-> !$isunknown(issue_i))
  `KC_COVER(seq_npd_c, slot_done_valid_i && slot_done_i.not_pd)
  `KC_COVER(seq_solve_done_c, slot_done_valid_i && solve_i[slot_done_i.slot] && !slot_done_i.not_pd)
  `KC_COVER(seq_solve_npd_c, slot_done_valid_i && solve_i[slot_done_i.slot] && slot_done_i.not_pd)
  `KC_COVER(seq_d0_waits_c, start_pend_i && pivot_valid_i)
`endif

endmodule
