module kc_qr_seq_board_formal
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    parameter bit Invariants = 1'b1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic     [  QrRowsW-1:0] job_rows_i,
    input logic     [  QrColsW-1:0] job_cols_i,
    input logic                     run_i,
    input logic                     landed_valid_i,
    input logic     [ QrEntryW-1:0] landed_entry_i,
    input logic     [QrMaxCols-1:0] landed_nonzero_i,
    input logic                     wb_valid_i,
    input logic                     wb_zero_i,
    input logic     [   QrCtxW-1:0] wb_ctx_i,
    input logic     [   QrColW-1:0] wb_zero_col_i,
    input logic     [QrMaxCols-1:0] wb_nonzero_i,
    input logic                     grant_i
);

  localparam int unsigned Ctx = QrNumContexts;
  localparam int unsigned ColPosW = QrColsW;
  localparam logic [ColPosW-1:0] NoCol = ColPosW'(QrMaxCols);

  typedef logic [QrMaxCols-1:0] mask_t;

  // first nonzero element, or QrMaxCols for none
  function automatic logic [ColPosW-1:0] first_set(input mask_t mask);
    first_set = NoCol;
    for (int k = QrMaxCols - 1; k >= 0; k--) begin
      if (mask[k]) first_set = ColPosW'(k);
    end
  endfunction

  logic cand, rows_done;
  kc_qr_op_e op;
  logic [QrCtxW-1:0] ctx;
  logic [QrColW-1:0] col;
  logic [QrEntryW-1:0] entry;
  mask_t empty, busy;
  kc_qr_op_e wb_op;
  logic [QrColW-1:0] wb_col;

  logic [QrRowsW-1:0] rows_q;
  logic [QrColsW-1:0] cols_q;

  kc_qr_seq_board dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .rows_i          (rows_q),
      .cols_i          (cols_q),
      .run_i           (run_i),
      .landed_valid_i  (landed_valid_i),
      .landed_entry_i  (landed_entry_i),
      .landed_nonzero_i(landed_nonzero_i),
      .wb_valid_i      (wb_valid_i),
      .wb_op_i         (wb_op),
      .wb_ctx_i        (wb_ctx_i),
      .wb_col_i        (wb_col),
      .wb_nonzero_i    (wb_nonzero_i),
      .grant_i         (grant_i),
      .cand_o          (cand),
      .op_o            (op),
      .ctx_o           (ctx),
      .col_o           (col),
      .entry_o         (entry),
      .empty_o         (empty),
      .busy_o          (busy),
      .rows_done_o     (rows_done)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // job shape, taken at the clear and seen from the next cycle as in the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
      cols_q <= '0;
    end else if (clear_i) begin
      rows_q <= job_rows_i;
      cols_q <= job_cols_i;
    end
  end

  mask_t col_mask;
  assign col_mask = mask_t'((9'(1) << cols_q) - 9'(1));

  // reference state of the job
  logic [QrLandEntries-1:0] landed_q;
  logic [QrLandEntries-1:0][QrMaxCols-1:0] land_mask_q;
  logic [QrRowsW-1:0] next_row_q;
  logic [Ctx-1:0] valid_q, flight_q;
  kc_qr_op_e [Ctx-1:0] flight_op_q;
  logic [Ctx-1:0][QrColW-1:0] flight_col_q;
  logic [Ctx-1:0][QrRowIdxW-1:0] row_q;
  logic [Ctx-1:0][QrMaxCols-1:0] mask_q;
  mask_t loaded_q, row_busy_q, applied_q;
  logic [QrMaxCols-1:0][QrRowIdxW-1:0] applied_row_q;

  // row held by each landing entry
  logic [QrLandEntries-1:0][QrRowsW-1:0] entry_row;
  always_comb begin
    for (int e = 0; e < QrLandEntries; e++) begin
      logic [QrEntryW-1:0] ahead;
      ahead = QrEntryW'(e) - next_row_q[QrEntryW-1:0];
      entry_row[e] = next_row_q + QrRowsW'(ahead);
    end
  end

  // environment
  logic ctx_wb;
  assign ctx_wb = wb_valid_i && !wb_zero_i;
  assign wb_op  = wb_zero_i ? QrZeroRow : flight_op_q[wb_ctx_i];
  assign wb_col = wb_zero_i ? wb_zero_col_i : flight_col_q[wb_ctx_i];

  always_comb begin
    if (rst_ni) begin
      if (clear_i) begin
        assume (flight_q == '0);
        assume (!landed_valid_i && !grant_i);
        assume ((job_rows_i != '0) && (job_rows_i <= QrRowsW'(QrMaxRows)));
        assume ((job_cols_i != '0) && (job_cols_i <= QrColsW'(QrMaxCols)));
      end
      if (landed_valid_i) begin
        assume (!landed_q[landed_entry_i] && (entry_row[landed_entry_i] < rows_q));
      end
      if (ctx_wb) begin
        assume (flight_q[wb_ctx_i]);
        if (flight_op_q[wb_ctx_i] == QrMove) assume ((wb_nonzero_i & col_mask) == mask_q[wb_ctx_i]);
        if (flight_op_q[wb_ctx_i] == QrRotate) begin
          assume ((wb_nonzero_i & col_mask &
                   mask_t'((9'(2) << flight_col_q[wb_ctx_i]) - 9'(1))) == '0);
        end
      end
      if (grant_i) assume (cand);
    end
  end

  // reference update: write-back first, then the issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q   <= '0;
      next_row_q <= '0;
      valid_q    <= '0;
      flight_q   <= '0;
      loaded_q   <= '0;
      row_busy_q <= '0;
      applied_q  <= '0;
    end else if (clear_i) begin
      landed_q   <= '0;
      next_row_q <= '0;
      valid_q    <= '0;
      flight_q   <= '0;
      loaded_q   <= '0;
      row_busy_q <= '0;
      applied_q  <= '0;
    end else begin
      if (landed_valid_i) landed_q[landed_entry_i] <= 1'b1;

      if (ctx_wb) begin
        flight_q[wb_ctx_i] <= 1'b0;
        case (flight_op_q[wb_ctx_i])
          QrLoad: begin
            valid_q[wb_ctx_i] <= 1'b0;
            row_busy_q[flight_col_q[wb_ctx_i]] <= 1'b0;
          end
          QrRotate: begin
            row_busy_q[flight_col_q[wb_ctx_i]] <= 1'b0;
            if ((wb_nonzero_i & col_mask) == '0) valid_q[wb_ctx_i] <= 1'b0;
          end
          default: ;
        endcase
      end

      if (grant_i) begin
        case (op)
          QrMove: begin
            landed_q[entry] <= 1'b0;
            next_row_q <= next_row_q + QrRowsW'(1);
            valid_q[ctx] <= 1'b1;
            flight_q[ctx] <= 1'b1;
          end
          QrZeroRow: begin
            landed_q[entry] <= 1'b0;
            next_row_q <= next_row_q + QrRowsW'(1);
          end
          default: begin
            flight_q[ctx] <= 1'b1;
            row_busy_q[col] <= 1'b1;
            applied_q[col] <= 1'b1;
            if (op == QrLoad) loaded_q[col] <= 1'b1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (landed_valid_i) land_mask_q[landed_entry_i] <= landed_nonzero_i;
    if (ctx_wb && flight_op_q[wb_ctx_i] == QrRotate) mask_q[wb_ctx_i] <= wb_nonzero_i & col_mask;
    if (grant_i && op != QrZeroRow) begin
      flight_op_q[ctx]  <= op;
      flight_col_q[ctx] <= col;
      if (op == QrMove) begin
        row_q[ctx]  <= next_row_q[QrRowIdxW-1:0];
        mask_q[ctx] <= land_mask_q[entry] & col_mask;
      end
      if (op == QrLoad || op == QrRotate) applied_row_q[col] <= row_q[ctx];
    end
  end

  // lowest r row each context can still reach
  logic [Ctx-1:0][ColPosW-1:0] reach;
  always_comb begin
    for (int c = 0; c < Ctx; c++) begin
      reach[c] = NoCol;
      if (valid_q[c]) begin
        if (!flight_q[c] || flight_op_q[c] == QrMove) reach[c] = first_set(mask_q[c]);
        else if (flight_op_q[c] == QrRotate) reach[c] = ColPosW'(flight_col_q[c]) + ColPosW'(1);
      end
    end
  end

  // position of each context: every step below it issued, skipped or consumed
  logic [Ctx-1:0][ColPosW-1:0] passed;
  always_comb begin
    for (int c = 0; c < Ctx; c++) begin
      passed[c] = first_set(mask_q[c]);
      if (flight_q[c]) begin
        case (flight_op_q[c])
          QrMove: passed[c] = '0;
          QrRotate: passed[c] = ColPosW'(flight_col_q[c]) + ColPosW'(1);
          default: passed[c] = NoCol;
        endcase
      end
    end
  end

  // contexts that may step by the slot's rules
  logic [Ctx-1:0] ready;
  always_comb begin
    for (int c = 0; c < Ctx; c++) begin
      logic [ColPosW-1:0] next;
      next = first_set(mask_q[c]);
      ready[c] = run_i && valid_q[c] && !flight_q[c] && (next < NoCol) &&
          !row_busy_q[next[QrColW-1:0]];
      for (int o = 0; o < Ctx; o++) begin
        if (valid_q[o] && (row_q[o] < row_q[c]) && (passed[o] <= next)) ready[c] = 1'b0;
      end
    end
  end

  // an offered step
  logic step, move, next_landed, overtake, older_ready;
  logic [QrCtxW:0] behind;
  assign step = cand && (op == QrLoad || op == QrRotate);
  assign move = cand && (op == QrMove || op == QrZeroRow);
  assign next_landed = (next_row_q < rows_q) && landed_q[next_row_q[QrEntryW-1:0]];

  always_comb begin
    overtake = 1'b0;
    older_ready = 1'b0;
    behind = '0;
    for (int o = 0; o < Ctx; o++) begin
      if (valid_q[o] && (row_q[o] < row_q[ctx])) begin
        behind = behind + 1'b1;
        if (reach[o] <= ColPosW'(col)) overtake = 1'b1;
        if (ready[o]) older_ready = 1'b1;
      end
    end
  end

  // a context steps to its next nonzero element only
  board_step_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !step || (valid_q[ctx] && !flight_q[ctx] && (ColPosW'(col) == first_set(mask_q[ctx]))));
  // an r row is not read before the write-back of its last step
  board_step_row_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step || !row_busy_q[col]);
  board_step_load_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step || ((op == QrLoad) == !loaded_q[col]));
  // no row passes an earlier one on any r row
  board_step_no_overtake_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step || !overtake);
  // the oldest context that may step is offered, ahead of any move
  board_step_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step || ready[ctx]);
  board_step_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step || !older_ready);
  board_step_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready == '0) || step);
  board_step_row_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !step || !applied_q[col] || (row_q[ctx] > applied_row_q[col]));
  board_move_landed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !move || (next_landed && (entry == next_row_q[QrEntryW-1:0])));
  board_move_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !move || ((op == QrZeroRow) == ((land_mask_q[entry] & col_mask) == '0)));
  board_move_free_ctx_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !move || (op == QrZeroRow) || !valid_q[ctx]);
  // busy is released exactly once per step, empty cleared by the load
  board_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == row_busy_q);
  board_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == ~loaded_q);
  board_rows_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rows_done == ((next_row_q == rows_q) && (valid_q == '0)));
  // with nothing in flight, remaining work is always offered
  board_no_stall_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(run_i && (flight_q == '0) && ((valid_q != '0) || next_landed)) || cand);

  board_two_rows_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      step && (behind != '0) && (op == QrRotate) && (applied_q != '0));
  board_four_in_flight_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flight_q == '1);
  board_youngest_steps_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i && step && (behind == (QrCtxW + 1)'(Ctx - 1)) && (flight_q == ~(Ctx'(1) << ctx)));
  board_done_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rows_done && (rows_q == QrRowsW'(3)) && (loaded_q != '0));

  // relations that make the proof inductive
  if (Invariants) begin : g_inv
    logic [Ctx-1:0] ctx_ok;
    logic [QrMaxCols-1:0] rrow_ok;
    logic [QrLandEntries-1:0] entry_ok;
    logic order_ok;

    always_comb begin
      for (int c = 0; c < Ctx; c++) begin
        ctx_ok[c] = 1'b1;
        if (flight_q[c] && !valid_q[c]) ctx_ok[c] = 1'b0;
        if (valid_q[c]) begin
          if (QrRowsW'(row_q[c]) >= next_row_q) ctx_ok[c] = 1'b0;
          if ((mask_q[c] & ~col_mask) != '0) ctx_ok[c] = 1'b0;
          if (!flight_q[c] || flight_op_q[c] == QrMove) begin
            if (mask_q[c] == '0) ctx_ok[c] = 1'b0;
          end
          if (!flight_q[c]) begin
            if (ColPosW'(dut.ctx_col_q[c]) != first_set(mask_q[c])) ctx_ok[c] = 1'b0;
            if (dut.ctx_pos_q[c] != first_set(mask_q[c])) ctx_ok[c] = 1'b0;
          end else begin
            case (flight_op_q[c])
              QrMove: if (dut.ctx_pos_q[c] != '0) ctx_ok[c] = 1'b0;
              QrLoad: begin
                if (dut.ctx_pos_q[c] != NoCol) ctx_ok[c] = 1'b0;
                if (!row_busy_q[flight_col_q[c]] || !loaded_q[flight_col_q[c]]) ctx_ok[c] = 1'b0;
              end
              QrRotate: begin
                if (dut.ctx_pos_q[c] != ColPosW'(flight_col_q[c]) + ColPosW'(1)) ctx_ok[c] = 1'b0;
                if (!row_busy_q[flight_col_q[c]] || !loaded_q[flight_col_q[c]]) ctx_ok[c] = 1'b0;
                if ((mask_q[c] & mask_t'((9'(1) << flight_col_q[c]) - 9'(1))) != '0) ctx_ok[c] = 1'b0;
                if (!mask_q[c][flight_col_q[c]]) ctx_ok[c] = 1'b0;
              end
              default: ctx_ok[c] = 1'b0;
            endcase
            if (flight_op_q[c] != QrMove) begin
              if (!applied_q[flight_col_q[c]] || applied_row_q[flight_col_q[c]] != row_q[c]) begin
                ctx_ok[c] = 1'b0;
              end
            end
          end
        end
      end

      // an r row in flight belongs to one step of one context
      for (int j = 0; j < QrMaxCols; j++) begin
        logic [QrCtxW:0] owners;
        owners = '0;
        for (int c = 0; c < Ctx; c++) begin
          if (flight_q[c] && (flight_op_q[c] == QrLoad || flight_op_q[c] == QrRotate) &&
              flight_col_q[c] == QrColW'(j)) begin
            owners = owners + 1'b1;
          end
        end
        rrow_ok[j] = (owners == (QrCtxW + 1)'(row_busy_q[j])) && (!loaded_q[j] || col_mask[j]) &&
            (loaded_q[j] == applied_q[j]) &&
            (!applied_q[j] || (QrRowsW'(applied_row_q[j]) < next_row_q));
        // a context that can still reach row j comes after every row already applied to it
        for (int c = 0; c < Ctx; c++) begin
          if (valid_q[c] && applied_q[j] && reach[c] <= ColPosW'(j) &&
              !(flight_q[c] && flight_op_q[c] != QrMove && flight_col_q[c] == QrColW'(j)) &&
              (row_q[c] <= applied_row_q[j])) begin
            rrow_ok[j] = 1'b0;
          end
        end
      end

      // every pair of live contexts: the age order follows the rows, and a younger step in flight
      // lies below what the older context can still reach
      order_ok = 1'b1;
      for (int a = 0; a < Ctx; a++) begin
        if (dut.older_q[a][a]) order_ok = 1'b0;
        for (int b = 0; b < Ctx; b++) begin
          if (a != b && valid_q[a] && valid_q[b]) begin
            if (row_q[a] == row_q[b]) order_ok = 1'b0;
            if (dut.older_q[a][b] != (row_q[a] < row_q[b])) order_ok = 1'b0;
            if ((row_q[a] < row_q[b]) && flight_q[b] && flight_op_q[b] != QrMove &&
                reach[a] <= ColPosW'(flight_col_q[b])) begin
              order_ok = 1'b0;
            end
          end
        end
      end

      for (int e = 0; e < QrLandEntries; e++) begin
        entry_ok[e] = !landed_q[e] || (entry_row[e] < rows_q);
        if (landed_q[e] && (dut.land_zero_q[e] != ((land_mask_q[e] & col_mask) == '0))) begin
          entry_ok[e] = 1'b0;
        end
      end
    end

    board_inv_ctx_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_ok == '1);
    board_inv_rrow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rrow_ok == '1);
    board_inv_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
    board_inv_entry_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_ok == '1);
    board_inv_state_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dut.landed_q == landed_q) && (dut.next_row_q == next_row_q) &&
        (dut.rows_left_q == (next_row_q < rows_q)) && (next_row_q <= rows_q) &&
        (rows_q <= QrRowsW'(QrMaxRows)) && (cols_q <= QrColsW'(QrMaxCols)) &&
        (dut.ctx_valid_q == valid_q) && (dut.ctx_flight_q == flight_q));
  end

endmodule
