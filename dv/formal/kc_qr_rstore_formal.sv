module kc_qr_rstore_formal
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    parameter bit Invariants = 1'b1,
    parameter bit Exponent   = 1'b0,
    parameter bit Result     = 1'b0
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              bind_valid_i,
    input kc_qr_bind_t                       bind_i,
    input logic                              issue_valid_i,
    input kc_qr_issue_t                      issue_i,
    input kc_qr_row_t                        wr_data_i,
    input logic                              res_on_rotate_i,
    input logic              [ QrResW-1:0]   res_value_i,
    input logic                              gen_on_rotate_i,
    input kc_qr_gen_t                        gen_i,
    input logic                              rank_req_valid_i,
    input kc_qr_rank_req_t                   rank_req_i,
    input logic              [  SlotW-1:0]   watch_slot_i,
    input logic              [ QrColW-1:0]   watch_row_i
);

  localparam int unsigned Depth = QrResAddAt + 1;
  localparam int unsigned MagW = QrElemW;
  localparam int unsigned ExpReadAt = QrWriteAt - 7;

  typedef logic [MagW-1:0] mag_t;

  function automatic mag_t magnitude(input logic signed [QrElemW-1:0] value);
    magnitude = value[QrElemW-1] ? mag_t'(-value) : mag_t'(value);
  endfunction

  logic signed [QrElemW-1:0] diag;
  logic [QrResW-1:0] res_sum;
  kc_qr_row_t rrow;
  kc_qr_fmt_t fmt;
  kc_qr_recip_t recip;
  logic [QrMaxCols-1:0] rank_le;
  logic exp_valid;
  kc_qr_exp_t exp_result;

  logic rrow_wr_valid, res_add_valid, gen_valid;
  kc_qr_rrow_wr_t rrow_wr;
  kc_qr_res_add_t res_add;

  // issue pipe, of which the checks read the first Depth stages
  logic [QrPipeDepth:1] pipe_valid;
  kc_qr_issue_t [QrPipeDepth:1] pipe;

  kc_qr_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid_i),
      .issue_i      (issue_i),
      .pipe_valid_o (pipe_valid),
      .pipe_o       (pipe)
  );

  kc_qr_rstore dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bind_valid_i    (bind_valid_i),
      .bind_i          (bind_i),
      .issue_valid_i   (issue_valid_i),
      .issue_i         (issue_i),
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
      .gen_i           (gen_i),
      .rank_req_valid_i(rank_req_valid_i),
      .rank_req_i      (rank_req_i),
      .rank_le_o       (rank_le),
      .exp_valid_o     (exp_valid),
      .exp_o           (exp_result)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  function automatic logic writes_row(input kc_qr_op_e op);
    writes_row = (op == QrLoad) || (op == QrRotate);
  endfunction

  // rotation array and generator at their fixed offsets
  assign rrow_wr_valid = pipe_valid[QrWriteAt] && writes_row(pipe[QrWriteAt].op);
  assign rrow_wr.slot = pipe[QrWriteAt].slot;
  assign rrow_wr.row = pipe[QrWriteAt].col;
  assign rrow_wr.data = wr_data_i;
  assign res_add_valid = pipe_valid[QrResAddAt] && ((pipe[QrResAddAt].op == QrZeroRow) ||
      (pipe[QrResAddAt].op == QrRotate && res_on_rotate_i));
  assign res_add.slot = pipe[QrResAddAt].slot;
  assign res_add.value = res_value_i;
  assign gen_valid = pipe_valid[QrGenOutAt] && ((pipe[QrGenOutAt].op inside {QrRecip, QrRoot}) ||
      (pipe[QrGenOutAt].op == QrRotate && gen_on_rotate_i));

  // watched slot and row, fixed for the run
  logic [SlotW-1:0] watch_slot_q;
  logic [QrColW-1:0] watch_row_q;
  always_ff @(posedge clk_i) begin
    watch_slot_q <= watch_slot_i;
    watch_row_q  <= watch_row_i;
  end

  logic [QrColsW-1:0] cols_q;
  logic bound_q, root_job_q;

  // sequencer rules: an r row is busy from its step's issue to the write-back, a slot is bound and
  // its exponent issued with nothing of it in flight, and nothing follows the exponent until its
  // result
  logic [NumSlots-1:0] slot_flight, exp_flight;
  logic row_taken;

  always_comb begin
    slot_flight = '0;
    exp_flight = '0;
    row_taken = 1'b0;
    for (int k = 1; k <= Depth; k++) begin
      if (pipe_valid[k]) begin
        slot_flight[pipe[k].slot] = 1'b1;
        if (k < QrWriteAt && pipe[k].op == QrExp) exp_flight[pipe[k].slot] = 1'b1;
        if (k <= QrWriteAt && writes_row(pipe[k].op) && pipe[k].slot == issue_i.slot &&
            pipe[k].col == issue_i.col) begin
          row_taken = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (watch_slot_i == watch_slot_q && watch_row_i == watch_row_q);
      if (bind_valid_i) begin
        assume (!slot_flight[bind_i.slot]);
        assume (bind_i.cols != '0 && bind_i.cols <= QrColsW'(QrMaxCols));
      end
      if (issue_valid_i) begin
        assume (issue_i.op <= QrWbX);
        assume (issue_i.cols != '0 && issue_i.cols <= QrColsW'(QrMaxCols));
        assume (QrColsW'(issue_i.col) < issue_i.cols);
        assume (!(bind_valid_i && bind_i.slot == issue_i.slot));
        assume (!exp_flight[issue_i.slot]);
        if (issue_i.op inside {QrLoad, QrRotate, QrBack, QrWbRow}) assume (!row_taken);
        if (issue_i.op == QrExp) assume (!slot_flight[issue_i.slot]);
        if (issue_i.slot == watch_slot_i) begin
          assume (bound_q && issue_i.cols == cols_q);
          if (issue_i.op == QrExp) assume (root_job_q);
        end
      end
      if (rrow_wr_valid) assume ($signed(wr_data_i[rrow_wr.row]) > 0);
      if (rank_req_valid_i) assume (!(rrow_wr_valid && rrow_wr.slot == rank_req_i.slot));
    end
  end

  // reference of the watched slot
  logic fmt_known_q;
  logic [QrMaxCols-1:0] ever_q, job_q, recip_ever_q, recip_job_q;
  logic [QrMaxCols-1:0][QrElemW-1:0] diag_ref_q;
  logic [QrMaxCols-1:0][MagW-1:0] row_max_ref_q, z_ref_q;
  logic [QrMaxCols-1:0][QrYW-1:0] y_ref_q;
  logic [QrMaxCols-1:0][HalfExpW-1:0] half_ref_q;
  logic [QrElemW-1:0] root_ref_q;
  logic root_sat_ref_q;
  logic [QrResW-1:0] res_ref_q;
  kc_qr_row_t row_ref_q;
  kc_qr_fmt_t fmt_ref_q;

  logic watch_wr, watch_gen, watch_res, watch_bind, watch_exp;
  mag_t write_max;
  logic [QrResW:0] res_wide;

  assign watch_wr = rrow_wr_valid && rrow_wr.slot == watch_slot_i;
  assign watch_gen = gen_valid && pipe[QrGenOutAt].slot == watch_slot_i;
  assign watch_res = res_add_valid && res_add.slot == watch_slot_i;
  assign watch_bind = bind_valid_i && bind_i.slot == watch_slot_i;
  assign watch_exp = pipe_valid[QrWriteAt] && pipe[QrWriteAt].op == QrExp &&
      pipe[QrWriteAt].slot == watch_slot_i;
  assign res_wide = {1'b0, res_ref_q} + {1'b0, res_value_i};

  always_comb begin
    write_max = '0;
    for (int k = 0; k < QrElems; k++) begin
      if (magnitude(wr_data_i[k]) > write_max) write_max = magnitude(wr_data_i[k]);
    end
  end

  // what the exponent choice must read: rows the job wrote below n, its root and its reciprocals
  logic [QrMaxCols:0][MagW-1:0] value_ref;
  logic [QrMaxCols-1:0][MagW-1:0] z_sel_ref;
  logic [QrMaxCols-1:0][HalfExpW-1:0] half_sel_ref;
  logic recip_all;

  always_comb begin
    recip_all = 1'b1;
    for (int row = 0; row < QrMaxCols; row++) begin
      logic used;
      used = QrColsW'(row) < cols_q;
      value_ref[row] = (used && job_q[row]) ? row_max_ref_q[row] : '0;
      z_sel_ref[row] = (used && job_q[row]) ? z_ref_q[row] : '0;
      half_sel_ref[row] = used ? half_ref_q[row] : {1'b0, {(HalfExpW - 1) {1'b1}}};
      if (used && !recip_job_q[row]) recip_all = 1'b0;
    end
    value_ref[QrMaxCols] = root_ref_q;
  end

  logic exp_read_ok;
  always_comb begin
    exp_read_ok = (dut.exp_root_q[1] == root_ref_q) && (dut.exp_root_sat_q[1] == root_sat_ref_q) &&
        (dut.exp_recip_all_q[1] == recip_all);
    for (int row = 0; row <= QrMaxCols; row++) begin
      if (dut.exp_value_q[row] != value_ref[row]) exp_read_ok = 1'b0;
    end
    for (int row = 0; row < QrMaxCols; row++) begin
      if (dut.exp_z_q[row] != z_sel_ref[row]) exp_read_ok = 1'b0;
      if ((QrColsW'(row) >= cols_q || recip_job_q[row]) && dut.exp_half_q[row] != half_sel_ref[row]) begin
        exp_read_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= 1'b0;
      fmt_known_q <= 1'b0;
      ever_q <= '0;
      job_q <= '0;
      recip_ever_q <= '0;
      recip_job_q <= '0;
      root_job_q <= 1'b0;
      cols_q <= '0;
    end else begin
      if (watch_bind) begin
        bound_q <= 1'b1;
        job_q <= '0;
        recip_job_q <= '0;
        root_job_q <= 1'b0;
        cols_q <= bind_i.cols;
      end
      if (watch_wr) begin
        ever_q[rrow_wr.row] <= 1'b1;
        job_q[rrow_wr.row]  <= 1'b1;
      end
      if (watch_gen && pipe[QrGenOutAt].op == QrRecip) begin
        recip_ever_q[pipe[QrGenOutAt].col] <= 1'b1;
        recip_job_q[pipe[QrGenOutAt].col]  <= 1'b1;
      end
      if (watch_gen && pipe[QrGenOutAt].op == QrRoot) root_job_q <= 1'b1;
      if (watch_exp) fmt_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_bind) res_ref_q <= '0;
    if (watch_res) res_ref_q <= res_wide[QrResW] ? '1 : res_wide[QrResW-1:0];
    if (watch_wr) begin
      diag_ref_q[rrow_wr.row] <= wr_data_i[rrow_wr.row];
      row_max_ref_q[rrow_wr.row] <= write_max;
      z_ref_q[rrow_wr.row] <= magnitude(wr_data_i[QrBElem]);
      if (rrow_wr.row == watch_row_i) row_ref_q <= wr_data_i;
    end
    if (watch_gen && pipe[QrGenOutAt].op == QrRecip) begin
      y_ref_q[pipe[QrGenOutAt].col] <= gen_i.y;
      half_ref_q[pipe[QrGenOutAt].col] <= gen_i.half_exp;
    end
    if (watch_gen && pipe[QrGenOutAt].op == QrRoot) begin
      root_ref_q <= gen_i.root;
      root_sat_ref_q <= gen_i.sat;
    end
    if (watch_exp) begin
      fmt_ref_q.r_shift <= exp_result.r_shift;
      fmt_ref_q.fx <= exp_result.fx;
    end
  end

  // values expected at the outputs one cycle after they are read
  logic diag_check_q, res_check_q, row_check_q, recip_check_q, fmt_check_q, rank_check_q;
  logic [QrElemW-1:0] diag_expect_q;
  logic [QrResW-1:0] res_expect_q;
  kc_qr_row_t row_expect_q;
  kc_qr_recip_t recip_expect_q;
  kc_qr_fmt_t fmt_expect_q;
  logic [QrMaxCols-1:0] rank_expect_q, rank_known_q;
  logic watch_issue, watch_read;
  logic [QrColW-1:0] read_col;

  assign watch_issue = issue_valid_i && issue_i.slot == watch_slot_i;
  assign watch_read = pipe_valid[QrRowReadAt] && pipe[QrRowReadAt].slot == watch_slot_i;
  assign read_col = pipe[QrRowReadAt].col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_check_q  <= 1'b0;
      res_check_q   <= 1'b0;
      row_check_q   <= 1'b0;
      recip_check_q <= 1'b0;
      fmt_check_q   <= 1'b0;
      rank_check_q  <= 1'b0;
    end else begin
      diag_check_q  <= watch_issue && ever_q[issue_i.col];
      res_check_q   <= watch_issue && bound_q;
      row_check_q   <= watch_read && read_col == watch_row_i && ever_q[read_col] &&
          (pipe[QrRowReadAt].op inside {QrRotate, QrBack, QrWbRow});
      recip_check_q <= watch_read && recip_ever_q[read_col];
      fmt_check_q   <= watch_read && fmt_known_q;
      rank_check_q  <= rank_req_valid_i && rank_req_i.slot == watch_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    diag_expect_q <= diag_ref_q[issue_i.col];
    res_expect_q <= res_ref_q;
    row_expect_q <= row_ref_q;
    recip_expect_q.y <= y_ref_q[read_col];
    recip_expect_q.half_exp <= half_ref_q[read_col];
    fmt_expect_q <= fmt_ref_q;
    rank_known_q <= ever_q;
    for (int row = 0; row < QrMaxCols; row++) begin
      rank_expect_q[row] <= 64'(diag_ref_q[row]) <= (64'(rank_req_i.epsilon) << rank_req_i.shift);
    end
  end

  if (!Exponent) begin : g_rows
    // operands at I+1 hold the last value written before the issue
    rstore_diag_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !diag_check_q || (diag == diag_expect_q));
    rstore_res_sum_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !res_check_q || (res_sum == res_expect_q));
    // the row read at I+18 returns the last write of that row
    rstore_row_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !row_check_q || (rrow == row_expect_q));
    rstore_recip_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !recip_check_q || (recip == recip_expect_q));
    rstore_rank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !rank_check_q || ((rank_le & rank_known_q) == (rank_expect_q & rank_known_q)));
    // the ram never reads the word it writes
    rstore_ram_word_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(dut.u_ram.re_i && dut.u_ram.we_i && dut.u_ram.raddr_i == dut.u_ram.waddr_i));
  end else begin : g_exp
    // the exponent result comes at I+22 of every QrExp
    rstore_exp_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        exp_valid == (pipe_valid[QrWriteAt] && pipe[QrWriteAt].op == QrExp));
    rstore_exp_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !exp_valid || exp_result.slot == pipe[QrWriteAt].slot);
    // the choice reads, at I+15, only the rows the job wrote below n
    rstore_exp_read_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(pipe_valid[ExpReadAt+1] && pipe[ExpReadAt+1].op == QrExp &&
          pipe[ExpReadAt+1].slot == watch_slot_i) || exp_read_ok);
    // the slot format read at I+18 is the slot's last exponent result
    rstore_fmt_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !fmt_check_q || (fmt == fmt_expect_q));
  end

  rstore_row_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_check_q && res_check_q && rrow != '0);
  rstore_exp_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_valid[ExpReadAt+1] && pipe[ExpReadAt+1].op == QrExp &&
      pipe[ExpReadAt+1].slot == watch_slot_i && value_ref[0] != '0 && cols_q > 1);

  // exponent result of the watched slot
  if (Result) begin : g_result
    logic [7:1] exp_at;

    always_comb begin
      for (int stage = 1; stage <= 7; stage++) begin
        exp_at[stage] = pipe_valid[ExpReadAt+stage] && pipe[ExpReadAt+stage].op == QrExp &&
            pipe[ExpReadAt+stage].slot == watch_slot_i;
      end
    end

    kc_qr_rstore_exp_check u_check (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .exp_at_i         (exp_at),
        .value_i          (value_ref),
        .z_i              (z_sel_ref),
        .half_i           (half_sel_ref),
        .recip_all_i      (recip_all),
        .root_i           (root_ref_q),
        .root_sat_i       (root_sat_ref_q),
        .group_i          (dut.exp_group_q),
        .z_bits_i         (dut.exp_z_bits_q),
        .half_min_i       ({dut.exp_half_min_q[3], dut.exp_half_min_q[2]}),
        .recip_all_stage_i({dut.exp_recip_all_q[3], dut.exp_recip_all_q[2]}),
        .max_i            ({dut.exp_max_q[4], dut.exp_max_q[3]}),
        .z_len_i          (dut.exp_z_len_q),
        .base_i           (dut.exp_base_q),
        .shift_i          ({dut.exp_shift_q[6], dut.exp_shift_q[5]}),
        .fx_i             ({dut.exp_fx_q[6], dut.exp_fx_q[5], dut.exp_fx_q[4]}),
        .root_stage_i     ({dut.exp_root_q[5], dut.exp_root_q[4], dut.exp_root_q[3], dut.exp_root_q[2]}),
        .root_sat_stage_i ({dut.exp_root_sat_q[6], dut.exp_root_sat_q[5], dut.exp_root_sat_q[4],
                            dut.exp_root_sat_q[3], dut.exp_root_sat_q[2]}),
        .root_rounded_i   (dut.exp_root_rounded_q),
        .exp_valid_i      (exp_valid),
        .exp_i            (exp_result)
    );
  end

  // relations that make the proof inductive
  if (Invariants) begin : g_inv
    localparam int unsigned RowAddrW = SlotW + QrColW;
    logic pipe_ok, store_ok;
    logic [RowAddrW-1:0] watch_addr;

    assign watch_addr = {watch_slot_i, watch_row_i};

    always_comb begin
      pipe_ok = 1'b1;
      if (dut.max_valid_q != (pipe_valid[QrWriteAt+1] && writes_row(pipe[QrWriteAt+1].op))) begin
        pipe_ok = 1'b0;
      end
      if (dut.max_valid_q && (dut.max_slot_q != pipe[QrWriteAt+1].slot ||
          dut.max_row_q != pipe[QrWriteAt+1].col)) begin
        pipe_ok = 1'b0;
      end
      if (dut.group_valid_q != (pipe_valid[QrWriteAt+2] && writes_row(pipe[QrWriteAt+2].op))) begin
        pipe_ok = 1'b0;
      end
      if (dut.group_valid_q && (dut.group_slot_q != pipe[QrWriteAt+2].slot ||
          dut.group_row_q != pipe[QrWriteAt+2].col)) begin
        pipe_ok = 1'b0;
      end

      // the history keeps the sequencer's rules
      for (int k = 1; k <= Depth; k++) begin
        if (pipe_valid[k]) begin
          if (pipe[k].op > QrWbX || pipe[k].cols == '0 || pipe[k].cols > QrColsW'(QrMaxCols) ||
              QrColsW'(pipe[k].col) >= pipe[k].cols) begin
            pipe_ok = 1'b0;
          end
          if (pipe[k].slot == watch_slot_i && (!bound_q || pipe[k].cols != cols_q)) pipe_ok = 1'b0;
          if (pipe[k].slot == watch_slot_i && pipe[k].op == QrExp && !root_job_q) pipe_ok = 1'b0;
          for (int l = k + 1; l <= Depth; l++) begin
            if (pipe_valid[l] && pipe[l].slot == pipe[k].slot) begin
              if (pipe[l].op == QrExp && l - k < QrWriteAt) pipe_ok = 1'b0;
              if (pipe[k].op == QrExp) pipe_ok = 1'b0;
              if (writes_row(pipe[l].op) && l - k <= QrWriteAt && pipe[l].col == pipe[k].col &&
                  (pipe[k].op inside {QrLoad, QrRotate, QrBack, QrWbRow})) begin
                pipe_ok = 1'b0;
              end
            end
          end
        end
      end

      store_ok = 1'b1;
      if ((job_q & ~ever_q) != '0 || (recip_job_q & ~recip_ever_q) != '0) store_ok = 1'b0;
      if (!bound_q && (job_q != '0 || recip_job_q != '0 || root_job_q)) store_ok = 1'b0;
      if (!Exponent) begin
        if (ever_q[watch_row_i] && dut.u_ram.g_model.mem_q[watch_addr] != row_ref_q) store_ok = 1'b0;
        if (bound_q && dut.res_q[watch_slot_i] != res_ref_q) store_ok = 1'b0;
      end else begin
        if (dut.written_q[watch_slot_i] != job_q) store_ok = 1'b0;
        if (dut.recip_ok_q[watch_slot_i] != recip_job_q) store_ok = 1'b0;
        if (root_job_q && (dut.root_q[watch_slot_i] != root_ref_q ||
            dut.root_sat_q[watch_slot_i] != root_sat_ref_q)) begin
          store_ok = 1'b0;
        end
        if (fmt_known_q && dut.fmt_q[watch_slot_i] != fmt_ref_q) store_ok = 1'b0;
      end
      for (int row = 0; row < QrMaxCols; row++) begin
        logic at_max, at_group;
        at_max = dut.max_valid_q && dut.max_slot_q == watch_slot_i && dut.max_row_q == QrColW'(row);
        at_group = dut.group_valid_q && dut.group_slot_q == watch_slot_i &&
            dut.group_row_q == QrColW'(row);
        if (ever_q[row]) begin
          if (!Exponent && dut.diag_q[watch_slot_i][row] != diag_ref_q[row]) store_ok = 1'b0;
          if (Exponent && !at_max && !at_group && (dut.row_max_q[watch_slot_i][row] != row_max_ref_q[row] ||
              dut.z_abs_q[watch_slot_i][row] != z_ref_q[row])) begin
            store_ok = 1'b0;
          end
        end
        if (Exponent && at_max) begin
          mag_t top;
          top = '0;
          for (int k = 0; k < QrElems; k++) begin
            if (dut.elem_abs_q[k] > top) top = dut.elem_abs_q[k];
          end
          if (top != row_max_ref_q[row] || dut.elem_abs_q[QrBElem] != z_ref_q[row]) store_ok = 1'b0;
        end
        if (Exponent && at_group) begin
          mag_t top;
          top = '0;
          for (int group = 0; group < 3; group++) begin
            if (dut.group_max_q[group] > top) top = dut.group_max_q[group];
          end
          if (top != row_max_ref_q[row] || dut.group_z_q != z_ref_q[row]) store_ok = 1'b0;
        end
        if (recip_ever_q[row] && (dut.recip_q[watch_slot_i][row].y != y_ref_q[row] ||
            dut.recip_q[watch_slot_i][row].half_exp != half_ref_q[row])) begin
          store_ok = 1'b0;
        end
      end
    end

    rstore_inv_pipe_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_ok);
    rstore_inv_store_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) store_ok);
  end

endmodule
