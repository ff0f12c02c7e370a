module kc_seq_formal
  import kc_pkg::*;
#(
    parameter int unsigned NumDotUnits  = NumDot,
    parameter int unsigned ActiveSlots  = 4,
    parameter int unsigned MaxJobOrder  = 3,
    parameter int unsigned ResLatency   = 2,
    parameter int unsigned ScaleLatency = 2,
    parameter int unsigned PivotLatency = 1,
    parameter int unsigned RootLatency  = 2,
    parameter bit          Invariants   = 1'b0
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input kc_client_cfg_t [NumClients-1:0] cfg_i,
    input logic                            slot_start_valid_i,
    input kc_slot_start_t                  slot_start_i,
    input logic           [      AccW-1:0] pivot_value_i,
    input logic                            col_sat_i,
    input logic           [    RecipW-1:0] root_recip_i,
    input logic           [     SqrtW-1:0] root_value_i,
    input logic signed    [  HalfExpW-1:0] root_half_exp_i,
    input logic                            wb_ready_i
);

  typedef logic [MaxOrder-1:0] col_mask_t;

  typedef struct packed {
    logic valid;
    logic factor;
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0] col;
    logic [OrderW-1:0] order;
  } flight_t;

  logic slot_start_ready;
  logic rd_valid;
  logic [SlotW-1:0] rd_slot;
  logic issue_valid;
  kc_issue_t issue;
  logic root_req_valid;
  kc_pivot_t root_req;
  logic scale_valid;
  kc_scale_cmd_t scale;
  logic recip_wr_valid;
  kc_recip_wr_t recip_wr;
  logic recip_rd_valid;
  logic [SlotW-1:0] recip_rd_slot;
  logic wb_valid;
  kc_wb_t wb;
  logic slot_done_valid;
  kc_slot_done_t slot_done;

  logic res_ready_valid, pivot_valid, root_valid, col_done_valid;
  logic issue_factor, scale_factor, res_factor, col_done_factor;
  kc_res_ready_t res_ready;
  kc_pivot_t pivot;
  kc_root_t root;
  kc_col_done_t col_done;

  kc_seq #(
      .NumDotUnits(NumDotUnits)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .slot_start_valid_i(slot_start_valid_i),
      .slot_start_i      (slot_start_i),
      .slot_start_ready_o(slot_start_ready),
      .rd_valid_o        (rd_valid),
      .rd_slot_o         (rd_slot),
      .rd_rows_i         ('0),
      .issue_valid_o     (issue_valid),
      .issue_o           (issue),
      .res_ready_valid_i (res_ready_valid),
      .res_ready_i       (res_ready),
      .pivot_valid_i     (pivot_valid),
      .pivot_i           (pivot),
      .root_req_valid_o  (root_req_valid),
      .root_req_o        (root_req),
      .root_valid_i      (root_valid),
      .root_i            (root),
      .scale_valid_o     (scale_valid),
      .scale_o           (scale),
      .col_done_valid_i  (col_done_valid),
      .col_done_i        (col_done),
      .recip_wr_valid_o  (recip_wr_valid),
      .recip_wr_o        (recip_wr),
      .recip_rd_valid_o  (recip_rd_valid),
      .recip_rd_slot_o   (recip_rd_slot),
      .recip_rd_i        ('0),
      .wb_valid_o        (wb_valid),
      .wb_o              (wb),
      .wb_ready_i        (wb_ready_i),
      .slot_done_valid_o (slot_done_valid),
      .slot_done_o       (slot_done)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // dot array and square root as fixed-latency pipes, residuals after the last pass of a column
  flight_t res_pipe_q  [  ResLatency];
  flight_t scale_pipe_q[ScaleLatency];
  flight_t pivot_pipe_q[PivotLatency];
  flight_t root_pipe_q [ RootLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ResLatency; i++) res_pipe_q[i] <= '0;
      for (int i = 0; i < ScaleLatency; i++) scale_pipe_q[i] <= '0;
      for (int i = 0; i < PivotLatency; i++) pivot_pipe_q[i] <= '0;
      for (int i = 0; i < RootLatency; i++) root_pipe_q[i] <= '0;
    end else begin
      res_pipe_q[0] <= '{issue_valid && issue.last, issue_factor, issue.slot, issue.col, issue.order};
      for (int i = 1; i < ResLatency; i++) res_pipe_q[i] <= res_pipe_q[i-1];
      scale_pipe_q[0] <= '{scale_valid, scale_factor, scale.slot, scale.col, scale.order};
      for (int i = 1; i < ScaleLatency; i++) scale_pipe_q[i] <= scale_pipe_q[i-1];
      pivot_pipe_q[0] <= scale_pipe_q[ScaleLatency-1];
      pivot_pipe_q[0].valid <= scale_pipe_q[ScaleLatency-1].valid &&
          scale_pipe_q[ScaleLatency-1].factor &&
          (OrderW'(scale_pipe_q[ScaleLatency-1].col) + OrderW'(1) < scale_pipe_q[ScaleLatency-1].order);
      for (int i = 1; i < PivotLatency; i++) pivot_pipe_q[i] <= pivot_pipe_q[i-1];
      root_pipe_q[0] <= '{root_req_valid, 1'b1, root_req.slot, root_req.col, '0};
      for (int i = 1; i < RootLatency; i++) root_pipe_q[i] <= root_pipe_q[i-1];
    end
  end

  // solve steps use the same pipes without a pivot
  assign issue_factor = issue_valid && (issue.step == StepFactor);
  assign scale_factor = scale_valid && (scale.step == StepFactor);
  assign res_factor = res_ready_valid && res_pipe_q[ResLatency-1].factor;
  assign col_done_factor = col_done_valid && scale_pipe_q[ScaleLatency-1].factor;

  assign res_ready_valid = res_pipe_q[ResLatency-1].valid;
  assign res_ready.slot = res_pipe_q[ResLatency-1].slot;
  assign res_ready.col = res_pipe_q[ResLatency-1].col;
  assign col_done_valid = scale_pipe_q[ScaleLatency-1].valid;
  assign col_done.slot = scale_pipe_q[ScaleLatency-1].slot;
  assign col_done.col = scale_pipe_q[ScaleLatency-1].col;
  assign col_done.sat = col_sat_i;
  assign pivot_valid = pivot_pipe_q[PivotLatency-1].valid;
  assign pivot.slot = pivot_pipe_q[PivotLatency-1].slot;
  assign pivot.col = pivot_pipe_q[PivotLatency-1].col + IdxW'(1);
  assign pivot.value = pivot_value_i;
  assign root_valid = root_pipe_q[RootLatency-1].valid;
  assign root.slot = root_pipe_q[RootLatency-1].slot;
  assign root.col = root_pipe_q[RootLatency-1].col;
  assign root.recip = root_recip_i;
  assign root.root = root_value_i;
  assign root.half_exp = root_half_exp_i;

  // slot start held until taken, into a free slot, small orders
  logic start_fire;
  logic start_wait_q;
  kc_slot_start_t start_held_q;
  logic [NumSlots-1:0] busy_q;
  logic [NumSlots-1:0][OrderW-1:0] order_q;
  logic [NumSlots-1:0][TagW-1:0] tag_q;

  assign start_fire = slot_start_valid_i && slot_start_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_wait_q <= 1'b0;
    else start_wait_q <= slot_start_valid_i && !slot_start_ready;
  end

  always_ff @(posedge clk_i) begin
    start_held_q <= slot_start_i;
    if (start_fire) begin
      order_q[slot_start_i.slot] <= slot_start_i.order;
      tag_q[slot_start_i.slot]   <= slot_start_i.tag;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (start_wait_q) assume (slot_start_valid_i && (slot_start_i == start_held_q));
      if (slot_start_valid_i) begin
        assume (!busy_q[slot_start_i.slot] && (32'(slot_start_i.slot) < ActiveSlots));
        assume ((slot_start_i.order != '0) && (slot_start_i.order <= OrderW'(MaxJobOrder)));
      end
    end
  end

  // column history of every slot since its start
  col_mask_t passed_q[NumSlots];
  col_mask_t issued_q[NumSlots];
  col_mask_t res_q[NumSlots];
  col_mask_t scaled_q[NumSlots];
  col_mask_t written_q[NumSlots];
  col_mask_t pivot_q[NumSlots];
  logic [NumSlots-1:0] root_out_q;
  logic [NumSlots-1:0][IdxW-1:0] root_col_q;
  logic [NumSlots-1:0][RecipW-1:0] root_recip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      root_out_q <= '0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        passed_q[slot] <= '0;
        issued_q[slot] <= '0;
        res_q[slot] <= '0;
        scaled_q[slot] <= '0;
        written_q[slot] <= '0;
        pivot_q[slot] <= '0;
      end
    end else begin
      if (slot_done_valid) busy_q[slot_done.slot] <= 1'b0;
      if (root_req_valid) begin
        passed_q[root_req.slot][root_req.col] <= 1'b1;
        root_out_q[root_req.slot] <= 1'b1;
      end
      if (root_valid) root_out_q[root.slot] <= 1'b0;
      if (issue_factor && issue.last) issued_q[issue.slot][issue.col] <= 1'b1;
      if (res_factor) res_q[res_ready.slot][res_ready.col] <= 1'b1;
      if (scale_factor) scaled_q[scale.slot][scale.col] <= 1'b1;
      if (col_done_factor) written_q[col_done.slot][col_done.col] <= 1'b1;
      if (pivot_valid) pivot_q[pivot.slot][pivot.col] <= 1'b1;
      if (start_fire) begin
        busy_q[slot_start_i.slot] <= 1'b1;
        root_out_q[slot_start_i.slot] <= 1'b0;
        passed_q[slot_start_i.slot] <= '0;
        issued_q[slot_start_i.slot] <= '0;
        res_q[slot_start_i.slot] <= '0;
        scaled_q[slot_start_i.slot] <= '0;
        written_q[slot_start_i.slot] <= '0;
        pivot_q[slot_start_i.slot] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      root_col_q[root.slot]   <= root.col;
      root_recip_q[root.slot] <= root.recip;
    end
  end

  // anything of a slot still inside the pipes
  logic [NumSlots-1:0] in_flight;
  logic [NumSlots-1:0] quiet;

  function automatic col_mask_t below(input logic [OrderW-1:0] order);
    return col_mask_t'((MaxOrder + 1)'(1) << order) - col_mask_t'(1);
  endfunction

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < ResLatency; i++) begin
      if (res_pipe_q[i].valid) in_flight[res_pipe_q[i].slot] = 1'b1;
    end
    for (int i = 0; i < ScaleLatency; i++) begin
      if (scale_pipe_q[i].valid) in_flight[scale_pipe_q[i].slot] = 1'b1;
    end
    for (int i = 0; i < PivotLatency; i++) begin
      if (pivot_pipe_q[i].valid) in_flight[pivot_pipe_q[i].slot] = 1'b1;
    end
    for (int i = 0; i < RootLatency; i++) begin
      if (root_pipe_q[i].valid) in_flight[root_pipe_q[i].slot] = 1'b1;
    end
    if (issue_valid) in_flight[issue.slot] = 1'b1;
    if (scale_valid) in_flight[scale.slot] = 1'b1;
    if (root_req_valid) in_flight[root_req.slot] = 1'b1;
    for (int slot = 0; slot < NumSlots; slot++) begin
      quiet[slot] = !in_flight[slot] && !root_out_q[slot] &&
          ((issued_q[slot] & ~written_q[slot]) == '0) &&
          ((scaled_q[slot] & ~written_q[slot]) == '0) &&
          (((scaled_q[slot] << 1) & below(order_q[slot]) & ~pivot_q[slot]) == '0);
    end
  end

  logic scale_last_col;
  assign scale_last_col = OrderW'(scale.col) + OrderW'(1) == scale.order;

  seq_issue_after_prev_col_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_factor || (issue.col == '0) || written_q[issue.slot][issue.col-IdxW'(1)]);
  seq_issue_pivot_passed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_factor || passed_q[issue.slot][issue.col]);
  seq_issue_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_factor || (busy_q[issue.slot] && !issued_q[issue.slot][issue.col] &&
                       (OrderW'(issue.col) + OrderW'(1) < order_q[issue.slot])));
  seq_scale_after_res_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scale_factor || scale_last_col || res_q[scale.slot][scale.col]);
  seq_scale_root_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scale_factor || (!root_out_q[scale.slot] && passed_q[scale.slot][scale.col] &&
                       (root_col_q[scale.slot] == scale.col) &&
                       (root_recip_q[scale.slot] == scale.recip)));
  seq_scale_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scale_factor || (busy_q[scale.slot] && !scaled_q[scale.slot][scale.col] &&
                       (scale.order == order_q[scale.slot])));
  seq_root_no_overlap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !root_req_valid || (busy_q[root_req.slot] && !root_out_q[root_req.slot]));
  seq_done_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !slot_done_valid || (busy_q[slot_done.slot] && quiet[slot_done.slot] &&
                           (slot_done.tag == tag_q[slot_done.slot])));

  // strengthening invariants of the unbounded proof
  if (Invariants) begin : g_inv
    localparam logic [3:0] PhaseIdle = 4'd0;
    localparam logic [3:0] PhaseRun = 4'd1;
    localparam logic [3:0] PhaseFinal = 4'd2;
    localparam logic [3:0] PhaseRecipLo = 4'd4;
    localparam logic [3:0] PhaseRecipHi = 4'd5;
    localparam logic [3:0] PhaseDrain = 4'd7;
    localparam logic [3:0] PhaseSolve = 4'd8;
    localparam logic [3:0] PhaseSolution = 4'd9;

    localparam int unsigned BankDepth = NumSlots / 2;

    logic [NumSlots-1:0] slot_ok, records_ok, phase_ok, root_ok, res_ok, scale_ok, end_ok, steps_ok;
    logic queue_ok;
    logic [1:0][BankDepth-1:0] queue_live;
    logic [1:0][BankDepth-1:0][SlotW-1:0] queue_slot;

    // the scale queue, two banks filled and read in turn
    always_comb begin
      queue_ok = ((queue_count(0) == queue_count(1)) ==
                  (dut.u_scale.u_scale_queue.wr_bank_q == dut.u_scale.u_scale_queue.rd_bank_q)) &&
          (queue_count(dut.u_scale.u_scale_queue.rd_bank_q) >= queue_count(!dut.u_scale.u_scale_queue.rd_bank_q));
      for (int b = 0; b < 2; b++) begin
        int count, rd, wr;
        count = queue_count(b);
        rd = (b == 0) ? int'(dut.u_scale.u_scale_queue.gen_bank[0].u_bank.rd_ptr_q) :
            int'(dut.u_scale.u_scale_queue.gen_bank[1].u_bank.rd_ptr_q);
        wr = (b == 0) ? int'(dut.u_scale.u_scale_queue.gen_bank[0].u_bank.wr_ptr_q) :
            int'(dut.u_scale.u_scale_queue.gen_bank[1].u_bank.wr_ptr_q);
        if ((count > BankDepth) || (rd >= BankDepth) || (wr >= BankDepth) ||
            ((wr - rd + ((wr < rd) ? BankDepth : 0)) != ((count == BankDepth) ? 0 : count)))
          queue_ok = 1'b0;
        for (int j = 0; j < BankDepth; j++) begin
          queue_live[b][j] = ((j - rd + ((j < rd) ? BankDepth : 0)) < count);
          queue_slot[b][j] = (b == 0) ? dut.u_scale.u_scale_queue.gen_bank[0].u_bank.mem_q[j] :
              dut.u_scale.u_scale_queue.gen_bank[1].u_bank.mem_q[j];
        end
      end
    end

    function automatic int queue_count(input logic bank);
      return bank ? int'(dut.u_scale.u_scale_queue.gen_bank[1].u_bank.count_q) :
          int'(dut.u_scale.u_scale_queue.gen_bank[0].u_bank.count_q);
    endfunction

    always_comb begin
      for (int s = 0; s < NumSlots; s++) begin
        logic [3:0] phase;
        logic busy, run, solving, pend, ok, hold_root, hold_res, root_waits, res_waits, last_col;
        logic done, read_issue, read_step, read_last, early, scaling;
        logic [OrderW-1:0] written, next, order;
        logic [IdxW-1:0] col;
        col_mask_t at_col;
        int root_n, pivot_n, scale_n, queue_n, res_pipe_n, res_n, step_n, end_n;

        phase = 4'(dut.phase_q[s]);
        busy = busy_q[s];
        run = phase == PhaseRun;
        solving = phase == PhaseSolve;
        written = dut.written_q[s];
        next = OrderW'(dut.next_col_q[s]);
        order = order_q[s];
        col = written[IdxW-1:0];
        at_col = col_mask_t'(1) << written;
        last_col = written + OrderW'(1) == order;
        ok = dut.pivot_ok_q[s];
        hold_root = dut.u_scale.root_held_q[s];
        hold_res = dut.u_scale.res_held_q[s];
        pend = dut.start_pend_q && (dut.start_slot_q == SlotW'(s));
        done = dut.slot_done_valid_q && (dut.slot_done_q.slot == SlotW'(s));
        read_issue = dut.u_capture.read_op_q && dut.u_capture.read_q.op_issue &&
            (dut.u_capture.read_q.op_slot == SlotW'(s));
        read_step = read_issue && (dut.u_capture.read_q.op_step != StepFactor);
        read_issue = read_issue && !read_step;
        read_last = dut.u_capture.read_q.op_last;
        // issue passes before the last one of a column or step leave no residuals
        early = (read_issue || read_step) && !read_last;

        // factor work of the slot in the pipes, and solve steps apart
        root_n = 0;
        pivot_n = 0;
        scale_n = 0;
        queue_n = 0;
        res_pipe_n = 0;
        step_n = 0;
        scaling = 1'b0;
        for (int i = 0; i < RootLatency; i++) begin
          if (root_pipe_q[i].valid && (root_pipe_q[i].slot == SlotW'(s))) root_n++;
        end
        for (int i = 0; i < PivotLatency; i++) begin
          if (pivot_pipe_q[i].valid && (pivot_pipe_q[i].slot == SlotW'(s))) pivot_n++;
        end
        for (int i = 0; i < ScaleLatency; i++) begin
          if (scale_pipe_q[i].valid && (scale_pipe_q[i].slot == SlotW'(s))) begin
            if (scale_pipe_q[i].factor) scaling = 1'b1;
            else step_n++;
          end
        end
        for (int i = 0; i < ResLatency; i++) begin
          if (res_pipe_q[i].valid && (res_pipe_q[i].slot == SlotW'(s))) begin
            if (res_pipe_q[i].factor) res_pipe_n++;
            else step_n++;
          end
        end
        for (int b = 0; b < 2; b++) begin
          for (int j = 0; j < BankDepth; j++) begin
            if (queue_live[b][j] && (queue_slot[b][j] == SlotW'(s))) queue_n++;
          end
        end
        if (solving) begin
          step_n += queue_n;
          queue_n = 0;
        end
        scale_n = int'(scaling) + queue_n + int'(scale_factor && (scale.slot == SlotW'(s)));
        if (scale_valid && !scale_factor && (scale.slot == SlotW'(s))) step_n++;
        if (issue_valid && !issue_factor && issue.last && (issue.slot == SlotW'(s))) step_n++;
        if (read_step && read_last) step_n++;
        res_n = res_pipe_n + int'(issue_factor && issue.last && (issue.slot == SlotW'(s))) +
            int'(read_issue && read_last);
        if (issue_valid && !issue.last && (issue.slot == SlotW'(s))) early = 1'b1;
        end_n = 0;
        if (dut.u_capture.read_tail_q && (dut.u_capture.read_q.tail_kind == WbEnd) &&
            (dut.u_capture.read_q.tail_slot == SlotW'(s)))
          end_n++;
        if (dut.u_capture.data_tail_q && (dut.u_capture.data_q.tail_kind == WbEnd) &&
            (dut.u_capture.data_q.tail_slot == SlotW'(s)))
          end_n++;
        if (dut.u_capture.push_tail_q && (dut.u_capture.push_q.tail_kind == WbEnd) &&
            (dut.u_capture.push_q.tail_slot == SlotW'(s)))
          end_n++;
        // a queued slot keeps its held flags until the pop
        root_waits = hold_root && (queue_n == 0);
        res_waits = hold_res && (queue_n == 0);

        // a slot without a job is idle with nothing in flight
        slot_ok[s] = busy ? (((phase >= PhaseRun) && (phase <= PhaseDrain)) ||
                             (((phase == PhaseSolve) || (phase == PhaseSolution)) &&
                              dut.solve_q[s]) || ((phase == PhaseIdle) && done)) :
            ((phase == PhaseIdle) && !done && !pend && !hold_root && !hold_res &&
             !root_out_q[s] && (root_n == 0) && (pivot_n == 0) && (scale_n == 0) &&
             (res_n == 0) && (step_n == 0) && !early && (end_n == 0));
        if (32'(s) >= ActiveSlots) slot_ok[s] = slot_ok[s] && !busy;
        if (done && (phase != PhaseIdle)) slot_ok[s] = 1'b0;

        // column records against the counters, the current column apart
        records_ok[s] = !busy || ((order != '0) && (order <= OrderW'(MaxJobOrder)) &&
            (dut.order_q[s] == order) && (dut.tag_q[s] == tag_q[s]) && (written <= order) &&
            (written_q[s] == below(written)) &&
            (scaled_q[s] == (below(written) | (scaling ? at_col : '0))) &&
            ((issued_q[s] & ~at_col) == (below(written) & below(order - OrderW'(1)))) &&
            ((res_q[s] & ~at_col) == (below(written) & below(order - OrderW'(1)))) &&
            ((pivot_q[s] & ~at_col) == (below(written) & ~col_mask_t'(1))) &&
            (((issued_q[s] & at_col) != '0) == (run && !last_col && ((res_pipe_n != 0) || hold_res ||
                                                       (scale_n != 0)))) &&
            (((res_q[s] & at_col) != '0) == (run && !last_col && (hold_res || (scale_n != 0)))) &&
            (((pivot_q[s] & at_col) != '0) == ((written != '0) && (written < order) &&
                                 !(run && (pend || (pivot_n != 0))))));

        // column counters by phase
        phase_ok[s] = 1'b1;
        if (busy && run && !((written < order) && (next < order) &&
                             ((next == written) || (next == written + OrderW'(1))) &&
                             !dut.not_pd_q[s]))
          phase_ok[s] = 1'b0;
        if (busy && (phase inside {PhaseFinal, PhaseRecipLo, PhaseRecipHi, PhaseSolve,
                                   PhaseSolution}) && ((written != order) || dut.not_pd_q[s]))
          phase_ok[s] = 1'b0;
        if (busy && !run && (pend || hold_root || hold_res || root_out_q[s] || (root_n != 0) ||
                             (pivot_n != 0) || (scale_n != 0) || (res_n != 0)))
          phase_ok[s] = 1'b0;
        if (pend && !(busy && run && (written == '0) && (next == '0) && !ok)) phase_ok[s] = 1'b0;

        // one column on the root side: d0 compare, pivot, root request, held root, scale
        root_ok[s] = (root_out_q[s] == (root_n != 0)) && (root_n <= 1) && !(hold_root && hold_res);
        if (busy && run && ((int'(pend) + pivot_n + root_n + int'(root_waits) + scale_n) != 1))
          root_ok[s] = 1'b0;
        for (int i = 0; i < PivotLatency; i++) begin
          if (pivot_pipe_q[i].valid && (pivot_pipe_q[i].slot == SlotW'(s)) &&
              !((OrderW'(pivot_pipe_q[i].col) + OrderW'(1) == written) && (next == written) && !ok))
            root_ok[s] = 1'b0;
        end
        for (int i = 0; i < RootLatency; i++) begin
          if (root_pipe_q[i].valid && (root_pipe_q[i].slot == SlotW'(s)) &&
              (OrderW'(root_pipe_q[i].col) != written))
            root_ok[s] = 1'b0;
        end
        if (root_waits && !((OrderW'(dut.u_scale.root_q[s].col) == written) && !last_col))
          root_ok[s] = 1'b0;
        if (busy && run && !pend && (pivot_n == 0) && !passed_q[s][col]) root_ok[s] = 1'b0;
        if ((hold_root || (queue_n != 0)) && !((root_col_q[s] == dut.u_scale.root_q[s].col) &&
                                               (root_recip_q[s] == dut.u_scale.root_q[s].recip)))
          root_ok[s] = 1'b0;
        if (scale_factor && (scale.slot == SlotW'(s)) &&
            !((root_col_q[s] == scale.col) && (root_recip_q[s] == scale.recip)))
          root_ok[s] = 1'b0;

        // one column on the residual side, only while its root is outstanding or held
        res_ok[s] = res_n <= 1;
        if (busy && run && ((root_n != 0) || root_waits) &&
            ((res_n + int'(res_waits) + int'(ok && (next == written) && !last_col)) !=
             (last_col ? 0 : 1)))
          res_ok[s] = 1'b0;
        if (busy && run && (root_n == 0) && !root_waits && ((res_n != 0) || res_waits))
          res_ok[s] = 1'b0;
        if (busy && run && ok && (next != written)) res_ok[s] = 1'b0;
        if (busy && run && last_col && (next != written)) res_ok[s] = 1'b0;
        if (busy && run && last_col && ((root_n != 0) || hold_root || (scale_n != 0)) && !ok)
          res_ok[s] = 1'b0;
        if (hold_res && !(busy && run && (written + OrderW'(1) == next) && res_q[s][col]))
          res_ok[s] = 1'b0;
        for (int i = 0; i < ResLatency; i++) begin
          if (res_pipe_q[i].valid && res_pipe_q[i].factor && (res_pipe_q[i].slot == SlotW'(s)) &&
              !((OrderW'(res_pipe_q[i].col) == written) && (written + OrderW'(1) == next)))
            res_ok[s] = 1'b0;
        end
        if (issue_factor && (issue.slot == SlotW'(s)) &&
            !((OrderW'(issue.col) == written) && (!issue.last || (written + OrderW'(1) == next))))
          res_ok[s] = 1'b0;
        if (read_issue && !((OrderW'(dut.u_capture.read_q.op_col) == written) &&
                            (!read_last || (written + OrderW'(1) == next))))
          res_ok[s] = 1'b0;
        if (early && !(busy && ((run && !last_col) || solving))) res_ok[s] = 1'b0;

        // the scale of a column uses its root, after both halves were taken
        scale_ok[s] = scale_n <= 1;
        if ((scale_n != queue_n) && (hold_root || hold_res)) scale_ok[s] = 1'b0;
        if ((scale_n != 0) && ((res_n != 0) || (ok != last_col) ||
                               (next != (last_col ? written : written + OrderW'(1)))))
          scale_ok[s] = 1'b0;
        if ((queue_n != 0) && (OrderW'(dut.u_scale.root_q[s].col) != written)) scale_ok[s] = 1'b0;
        if (scale_factor && (scale.slot == SlotW'(s)) && (OrderW'(scale.col) != written))
          scale_ok[s] = 1'b0;
        for (int i = 0; i < ScaleLatency; i++) begin
          if (scale_pipe_q[i].valid && scale_pipe_q[i].factor &&
              (scale_pipe_q[i].slot == SlotW'(s)) &&
              !((OrderW'(scale_pipe_q[i].col) == written) && (scale_pipe_q[i].order == order)))
            scale_ok[s] = 1'b0;
        end

        // one solve step at a time, only in the solve phase
        steps_ok[s] = (step_n == (dut.step_wait_q[s] && solving ? 1 : 0)) &&
            !(solving && (hold_root || hold_res));
        if (read_step && !solving) steps_ok[s] = 1'b0;
        if (issue_valid && !issue_factor && (issue.slot == SlotW'(s)) && !solving)
          steps_ok[s] = 1'b0;

        // one end beat in the capture pipeline, only while draining
        end_ok[s] = (end_n <= 1) && ((end_n == 0) || (busy && (phase == PhaseDrain)));
      end
    end

    seq_inv_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok == '1);
    seq_inv_records_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) records_ok == '1);
    seq_inv_phase_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) phase_ok == '1);
    seq_inv_root_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) root_ok == '1);
    seq_inv_res_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) res_ok == '1);
    seq_inv_scale_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) scale_ok == '1);
    seq_inv_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) steps_ok == '1);
    seq_inv_end_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) end_ok == '1);
    seq_inv_queue_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok);

    // the arbiter's age order is total over its waiting slots, so the oldest one is unique
    logic arb_ok;

    always_comb begin
      arb_ok = 1'b1;
      for (int slot = 0; slot < NumSlots; slot++) begin
        for (int other = 0; other < NumSlots; other++) begin
          if ((slot != other) && dut.u_arb.waiting_q[slot] && dut.u_arb.waiting_q[other]) begin
            if (dut.u_arb.older_q[slot][other] == dut.u_arb.older_q[other][slot]) arb_ok = 1'b0;
            for (int third = 0; third < NumSlots; third++) begin
              if ((third != slot) && (third != other) && dut.u_arb.waiting_q[third] &&
                  dut.u_arb.older_q[slot][other] && dut.u_arb.older_q[other][third] &&
                  !dut.u_arb.older_q[slot][third])
                arb_ok = 1'b0;
            end
          end
        end
      end
    end

    seq_inv_arb_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) arb_ok);

  end

  seq_done_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_done_valid && !slot_done.not_pd && (order_q[slot_done.slot] == OrderW'(MaxJobOrder)));
  seq_npd_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_done_valid && slot_done.not_pd);

endmodule
