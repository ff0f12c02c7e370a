`include "kc_assert.svh"

module kc_qr_seq_board
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic      [  QrRowsW-1:0] rows_i,
    input  logic      [  QrColsW-1:0] cols_i,
    input  logic                      run_i,
    input  logic                      landed_valid_i,
    input  logic      [ QrEntryW-1:0] landed_entry_i,
    input  logic      [QrMaxCols-1:0] landed_nonzero_i,
    // operation of the slot at I+22, with the context's new nonzero mask
    input  logic                      wb_valid_i,
    input  kc_qr_op_e                 wb_op_i,
    input  logic      [   QrCtxW-1:0] wb_ctx_i,
    input  logic      [   QrColW-1:0] wb_col_i,
    input  logic      [QrMaxCols-1:0] wb_nonzero_i,
    input  logic                      grant_i,
    output logic                      cand_o,
    output kc_qr_op_e                 op_o,
    output logic      [   QrCtxW-1:0] ctx_o,
    output logic      [   QrColW-1:0] col_o,
    output logic      [ QrEntryW-1:0] entry_o,
    output logic      [QrMaxCols-1:0] empty_o,
    output logic      [QrMaxCols-1:0] busy_o,
    output logic                      rows_done_o
);

  localparam int unsigned PosW = QrColsW;
  localparam int unsigned MaskW = QrMaxCols + 1;
  localparam logic [PosW-1:0] PosAll = PosW'(QrMaxCols);

  // landing entries
  logic [QrLandEntries-1:0] landed_q, landed_d;
  logic [QrLandEntries-1:0] land_zero_q;
  logic [QrRowsW-1:0] next_row_q, next_row_d;
  logic rows_left_q, rows_left_d;

  // contexts, each with every step below pos issued, skipped or consumed
  logic [QrNumContexts-1:0] ctx_valid_q, ctx_valid_d;
  logic [QrNumContexts-1:0] ctx_flight_q, ctx_flight_d;
  logic [QrNumContexts-1:0][QrColW-1:0] ctx_col_q, ctx_col_d;
  logic [QrNumContexts-1:0][PosW-1:0] ctx_pos_q, ctx_pos_d;

  // older_q[a][b] is set when context a holds an earlier row than context b. The entries of a free
  // context are stale until the move that fills it rewrites them.
  logic [QrNumContexts-1:0][QrNumContexts-1:0] older_q, older_d;

  // r rows
  logic [QrMaxCols-1:0] busy_q, busy_d;
  logic [QrMaxCols-1:0] empty_q, empty_d;

  logic [QrMaxCols-1:0] col_mask;
  logic [QrNumContexts-1:0] step_ok, step_pick;
  logic [QrCtxW-1:0] step_ctx;
  logic [QrColW-1:0] step_col;
  logic step_load;
  logic [QrEntryW-1:0] entry;
  logic row_ready, zero_row, ctx_free, move_ok;
  logic [QrCtxW-1:0] free_ctx;
  logic [QrMaxCols-1:0] wb_mask;
  logic more_rows;

  assign col_mask = QrMaxCols'((MaskW'(1) << cols_i) - MaskW'(1));

  // next step of each context; the step column, the zero flag of an entry and the rows left are
  // kept in flops to keep the candidate ahead of the arbiter short
  always_comb begin
    for (int c = 0; c < QrNumContexts; c++) begin
      step_ok[c] = run_i && ctx_valid_q[c] && !ctx_flight_q[c] && !busy_q[ctx_col_q[c]];
      // no row may overtake an older one on any r row
      for (int o = 0; o < QrNumContexts; o++) begin
        if (ctx_valid_q[o] && older_q[o][c] && (ctx_pos_q[o] <= PosW'(ctx_col_q[c]))) begin
          step_ok[c] = 1'b0;
        end
      end
    end
  end

  // oldest ready context
  always_comb begin
    for (int c = 0; c < QrNumContexts; c++) begin
      step_pick[c] = step_ok[c];
      for (int o = 0; o < QrNumContexts; o++) begin
        if (step_ok[o] && older_q[o][c]) step_pick[c] = 1'b0;
      end
    end
    step_ctx  = '0;
    step_col  = '0;
    step_load = 1'b0;
    for (int c = 0; c < QrNumContexts; c++) begin
      if (step_pick[c]) begin
        step_ctx  = step_ctx | QrCtxW'(c);
        step_col  = step_col | ctx_col_q[c];
        step_load = step_load | empty_q[ctx_col_q[c]];
      end
    end
  end

  // next landed row
  assign entry = next_row_q[QrEntryW-1:0];
  assign zero_row = land_zero_q[entry];
  assign row_ready = run_i && rows_left_q && landed_q[entry];
  assign more_rows = (next_row_q + QrRowsW'(1) < rows_i);
  assign ctx_free = (ctx_valid_q != '1);
  assign move_ok = row_ready && (zero_row || ctx_free);

  always_comb begin
    free_ctx = '0;
    for (int c = QrNumContexts - 1; c >= 0; c--) begin
      if (!ctx_valid_q[c]) free_ctx = QrCtxW'(c);
    end
  end

  // oldest step first, then the next row
  always_comb begin
    cand_o  = 1'b1;
    op_o    = QrMove;
    ctx_o   = '0;
    col_o   = '0;
    entry_o = entry;
    if (step_ok != '0) begin
      op_o  = step_load ? QrLoad : QrRotate;
      ctx_o = step_ctx;
      col_o = step_col;
    end else if (move_ok) begin
      op_o  = zero_row ? QrZeroRow : QrMove;
      ctx_o = free_ctx;
    end else begin
      cand_o = 1'b0;
    end
  end

  assign empty_o = empty_q;
  assign busy_o = busy_q;
  assign rows_done_o = (next_row_q == rows_i) && (ctx_valid_q == '0);
  assign wb_mask = wb_nonzero_i & col_mask;

  always_comb begin
    landed_d     = landed_q;
    next_row_d   = next_row_q;
    rows_left_d  = rows_left_q;
    ctx_valid_d  = ctx_valid_q;
    ctx_flight_d = ctx_flight_q;
    ctx_col_d    = ctx_col_q;
    ctx_pos_d    = ctx_pos_q;
    older_d      = older_q;
    busy_d       = busy_q;
    empty_d      = empty_q;

    // write-backs at I+22
    if (wb_valid_i) begin
      case (wb_op_i)
        QrMove, QrRotate: begin
          ctx_flight_d[wb_ctx_i] = 1'b0;
          ctx_col_d[wb_ctx_i] = lowest_col(wb_mask);
          ctx_pos_d[wb_ctx_i] = (wb_mask == '0) ? PosAll : PosW'(lowest_col(wb_mask));
          if (wb_mask == '0) ctx_valid_d[wb_ctx_i] = 1'b0;
        end
        QrLoad: begin
          ctx_flight_d[wb_ctx_i] = 1'b0;
          ctx_valid_d[wb_ctx_i]  = 1'b0;
        end
        default: ;
      endcase
      if (wb_op_i == QrLoad || wb_op_i == QrRotate) busy_d[wb_col_i] = 1'b0;
    end

    if (landed_valid_i) begin
      landed_d[landed_entry_i] = 1'b1;
    end

    // issued step or move
    if (grant_i) begin
      case (op_o)
        QrMove: begin
          landed_d[entry] = 1'b0;
          next_row_d = next_row_q + QrRowsW'(1);
          rows_left_d = more_rows;
          ctx_valid_d[ctx_o] = 1'b1;
          ctx_flight_d[ctx_o] = 1'b1;
          ctx_pos_d[ctx_o] = '0;
          older_d[ctx_o] = '0;
          for (int o = 0; o < QrNumContexts; o++) begin
            older_d[o][ctx_o] = ctx_valid_q[o];
          end
        end
        QrZeroRow: begin
          landed_d[entry] = 1'b0;
          next_row_d = next_row_q + QrRowsW'(1);
          rows_left_d = more_rows;
        end
        QrLoad: begin
          busy_d[col_o] = 1'b1;
          empty_d[col_o] = 1'b0;
          ctx_flight_d[ctx_o] = 1'b1;
          ctx_pos_d[ctx_o] = PosAll;
        end
        default: begin
          busy_d[col_o] = 1'b1;
          ctx_flight_d[ctx_o] = 1'b1;
          ctx_pos_d[ctx_o] = PosW'(col_o) + PosW'(1);
        end
      endcase
    end

    if (clear_i) begin
      landed_d = '0;
      next_row_d = '0;
      rows_left_d = 1'b1;
      ctx_valid_d = '0;
      ctx_flight_d = '0;
      older_d = '0;
      busy_d = '0;
      empty_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q     <= '0;
      next_row_q   <= '0;
      rows_left_q  <= 1'b0;
      ctx_valid_q  <= '0;
      ctx_flight_q <= '0;
      ctx_col_q    <= '0;
      ctx_pos_q    <= '0;
      older_q      <= '0;
      busy_q       <= '0;
      empty_q      <= '1;
      land_zero_q  <= '0;
    end else begin
      landed_q     <= landed_d;
      next_row_q   <= next_row_d;
      rows_left_q  <= rows_left_d;
      ctx_valid_q  <= ctx_valid_d;
      ctx_flight_q <= ctx_flight_d;
      ctx_col_q    <= ctx_col_d;
      ctx_pos_q    <= ctx_pos_d;
      older_q      <= older_d;
      busy_q       <= busy_d;
      empty_q      <= empty_d;
      if (landed_valid_i) begin
        land_zero_q[landed_entry_i] <= ((landed_nonzero_i & col_mask) == '0);
      end
    end
  end

  // landing and context rules
  `KC_ASSERT(board_land_free_a, landed_valid_i |-> !landed_q[landed_entry_i])
  `KC_ASSERT(board_land_row_left_a, landed_valid_i |-> next_row_q < rows_i)
  `KC_ASSERT(
      board_wb_in_flight_a,
      wb_valid_i && (wb_op_i != QrZeroRow) |-> ctx_valid_q[wb_ctx_i] && ctx_flight_q[wb_ctx_i])
  `KC_ASSERT(board_wb_busy_a,
             wb_valid_i && (wb_op_i == QrLoad || wb_op_i == QrRotate) |-> busy_q[wb_col_i])
  `KC_ASSERT(
      board_rotate_forward_a,
      wb_valid_i && (wb_op_i == QrRotate) |-> ((wb_mask & QrMaxCols'((MaskW'(2) << wb_col_i) - MaskW'(1))) == '0))
  `KC_ASSERT(board_rows_left_a, rows_left_q == (next_row_q < rows_i))
  `KC_ASSERT(board_flight_valid_a, (ctx_flight_q & ~ctx_valid_q) == '0)
  `KC_ASSERT(board_busy_loaded_a, (busy_q & empty_q) == '0)
  `KC_ASSERT(board_step_in_cols_a,
             cand_o && (op_o == QrLoad || op_o == QrRotate) |-> PosW'(col_o) < PosW'(cols_i))
  `KC_ASSERT(board_issue_not_busy_a,
             grant_i && (op_o == QrLoad || op_o == QrRotate) |-> !busy_q[col_o])
  `KC_ASSERT(board_grant_cand_a, grant_i |-> cand_o)
  `KC_ASSERT(board_move_landed_a,
             grant_i && (op_o == QrMove || op_o == QrZeroRow) |-> rows_left_q && landed_q[entry_o])
  `KC_ASSERT(board_move_free_a, grant_i && (op_o == QrMove) |-> !ctx_valid_q[ctx_o])
  `KC_ASSERT(board_step_pick_a, $onehot0(step_pick) && ((step_pick == '0) == (step_ok == '0)))

  // age order of every pair of live contexts
  for (genvar a = 0; a < QrNumContexts; a++) begin : g_age
    `KC_ASSERT(board_age_self_a, !older_q[a][a])
    for (genvar b = a + 1; b < QrNumContexts; b++) begin : g_pair
      `KC_ASSERT(board_age_pair_a,
                 ctx_valid_q[a] && ctx_valid_q[b] |-> older_q[a][b] != older_q[b][a])
    end
  end

`ifndef SYNTHESIS
  // row and nonzero mask of each context
  logic [QrLandEntries-1:0][QrMaxCols-1:0] land_mask_q;
  logic [QrNumContexts-1:0][QrRowIdxW-1:0] ctx_row_q;
  logic [QrNumContexts-1:0][QrMaxCols-1:0] ctx_mask_q;
  logic [QrMaxCols-1:0] entry_mask;

  assign entry_mask = land_mask_q[entry] & col_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_mask_q <= '0;
      ctx_row_q   <= '0;
      ctx_mask_q  <= '0;
    end else begin
      if (landed_valid_i) begin
        land_mask_q[landed_entry_i] <= landed_nonzero_i;
      end
      if (wb_valid_i && (wb_op_i == QrMove || wb_op_i == QrRotate)) begin
        ctx_mask_q[wb_ctx_i] <= wb_mask;
      end
      if (grant_i && op_o == QrMove) begin
        ctx_row_q[ctx_o]  <= next_row_q[QrRowIdxW-1:0];
        ctx_mask_q[ctx_o] <= entry_mask;
      end
    end
  end

  `KC_ASSERT(
      board_move_mask_a,
      wb_valid_i && (wb_op_i == QrMove) |-> (wb_mask == ctx_mask_q[wb_ctx_i]) && (wb_mask != '0))
  for (genvar c = 0; c < QrNumContexts; c++) begin : g_ctx_check
    `KC_ASSERT(board_waiting_step_a,
               ctx_valid_q[c] && !ctx_flight_q[c] |->
               (ctx_mask_q[c] != '0) && (ctx_col_q[c] == lowest_col(
                   ctx_mask_q[c]
               )))
  end
  for (genvar a = 0; a < QrNumContexts; a++) begin : g_row_order
    for (genvar b = 0; b < QrNumContexts; b++) begin : g_pair
      if (a != b) begin : g_other
        `KC_ASSERT(
            board_row_order_a,
            ctx_valid_q[a] && ctx_valid_q[b] && older_q[a][b] |-> ctx_row_q[a] < ctx_row_q[b])
      end
    end
  end

  // rows reach every r row in row order
  logic [QrMaxCols-1:0] applied_q;
  logic [QrMaxCols-1:0][QrRowIdxW-1:0] applied_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_q <= '0;
    end else if (clear_i) begin
      applied_q <= '0;
    end else if (grant_i && (op_o == QrLoad || op_o == QrRotate)) begin
      applied_q[col_o] <= 1'b1;
      applied_row_q[col_o] <= ctx_row_q[ctx_o];
    end
  end

  `KC_ASSERT(
      board_rrow_order_a,
      grant_i && (op_o == QrLoad || op_o == QrRotate) && applied_q[col_o] |-> ctx_row_q[ctx_o] > applied_row_q[col_o])

  // ages seen by the covers
  logic [QrNumContexts-1:0] ahead, others, waiting, has_older;
  logic step_granted;

  assign others = ~(QrNumContexts'(1) << ctx_o);
  assign step_granted = grant_i && (op_o == QrLoad || op_o == QrRotate);

  always_comb begin
    for (int c = 0; c < QrNumContexts; c++) begin
      ahead[c] = ctx_valid_q[c] && older_q[c][ctx_o];
      waiting[c] = run_i && ctx_valid_q[c] && !ctx_flight_q[c] && !busy_q[ctx_col_q[c]];
      has_older[c] = 1'b0;
      for (int o = 0; o < QrNumContexts; o++) begin
        if (ctx_valid_q[o] && older_q[o][c]) has_older[c] = 1'b1;
      end
    end
  end

  `KC_COVER(board_four_in_flight_c, ctx_flight_q == '1)
  `KC_COVER(board_younger_step_c, grant_i && (op_o == QrRotate) && has_older[ctx_o])
  `KC_COVER(board_younger_load_c, grant_i && (op_o == QrLoad) && has_older[ctx_o])
  `KC_COVER(board_younger_held_c, (waiting & ~step_ok) != '0)
  `KC_COVER(board_oldest_first_c, grant_i && ($countones(step_ok) > 1))
  `KC_COVER(board_youngest_steps_c, step_granted && (ahead == others) && (ctx_flight_q == others))
`endif

  `KC_COVER(board_zero_row_c, grant_i && (op_o == QrZeroRow))
  `KC_COVER(board_fill_in_c, wb_valid_i && (wb_op_i == QrRotate) && (wb_mask != '0))

endmodule
