module kc_qr_back_formal
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    parameter bit Invariants = 1'b1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 bind_valid_i,
    input kc_qr_bind_t          bind_i,
    input logic                 issue_valid_i,
    input kc_qr_issue_t         issue_i,
    input kc_qr_row_t           rrow_i,
    input kc_qr_recip_t         recip_i,
    input kc_qr_fmt_t           fmt_i,
    input logic     [SlotW-1:0] watch_slot_i
);

  localparam int unsigned Depth = QrBackWriteAt + 3;
  localparam int unsigned LenW = 7;

  typedef logic [QrXW-1:0] mag_t;

  function automatic logic [LenW-1:0] length(input logic [63:0] value);
    length = '0;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) length = LenW'(b + 1);
    end
  endfunction

  logic done_valid, beat_valid;
  kc_qr_back_done_t done;
  kc_qr_beat_t beat;

  // issue pipe, three stages longer than the sequencer's to follow the largest |x|
  logic [Depth:1] pipe_valid;
  kc_qr_issue_t [Depth:1] pipe;

  kc_qr_pipe #(
      .Depth(Depth)
  ) u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid_i),
      .issue_i      (issue_i),
      .pipe_valid_o (pipe_valid),
      .pipe_o       (pipe)
  );

  kc_qr_back dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bind_valid_i     (bind_valid_i),
      .bind_i           (bind_i),
      .pipe_valid_i     (pipe_valid[QrPipeDepth:1]),
      .pipe_i           (pipe[QrPipeDepth:1]),
      .rrow_i           (rrow_i),
      .recip_i          (recip_i),
      .fmt_i            (fmt_i),
      .back_done_valid_o(done_valid),
      .back_done_o      (done),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  logic [SlotW-1:0] watch_slot_q;
  always_ff @(posedge clk_i) watch_slot_q <= watch_slot_i;

  // back substitution of each slot: one step at a time, i = n-1 down to 0, and the x beat after
  // the last step has settled
  logic [NumSlots-1:0] slot_flight, back_flight, back_recent;
  logic bound_q;
  logic [QrColsW-1:0] cols_q;
  logic [QrColsW-1:0] left_q;

  always_comb begin
    slot_flight = '0;
    back_flight = '0;
    back_recent = '0;
    for (int k = 1; k <= Depth; k++) begin
      if (pipe_valid[k]) begin
        slot_flight[pipe[k].slot] = 1'b1;
        if (pipe[k].op == QrBack) begin
          if (k <= QrBackWriteAt) back_flight[pipe[k].slot] = 1'b1;
          if (k <= QrBackWriteAt + 1) back_recent[pipe[k].slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (watch_slot_i == watch_slot_q);
      if (bind_valid_i) begin
        assume (!slot_flight[bind_i.slot]);
        assume (bind_i.cols != '0 && bind_i.cols <= QrColsW'(QrMaxCols));
      end
      if (issue_valid_i) begin
        assume (issue_i.op <= QrWbX);
        assume (issue_i.cols != '0 && issue_i.cols <= QrColsW'(QrMaxCols));
        assume (QrColsW'(issue_i.col) < issue_i.cols);
        assume (!(bind_valid_i && bind_i.slot == issue_i.slot));
        if (issue_i.op == QrBack) assume (!back_flight[issue_i.slot]);
        if (issue_i.op == QrWbX) assume (!back_recent[issue_i.slot]);
        if (issue_i.slot == watch_slot_i) begin
          assume (bound_q && issue_i.cols == cols_q);
          if (issue_i.op == QrBack) assume (left_q != '0 && QrColsW'(issue_i.col) + 1 == left_q);
        end
      end
    end
  end

  // reference of the watched slot: x of every step of the job and the largest |x|
  logic [QrMaxCols-1:0] solved_q;
  logic [QrMaxCols-1:0][QrXW-1:0] x_ref_q;
  mag_t largest_ref_q;
  logic watch_done, watch_bind, watch_beat;
  mag_t done_mag;

  assign watch_done = done_valid && done.slot == watch_slot_i;
  assign watch_bind = bind_valid_i && bind_i.slot == watch_slot_i;
  assign watch_beat = beat_valid && pipe[QrBeatAt].slot == watch_slot_i;
  assign done_mag = dut.step_out_x[QrXW-1] ? mag_t'(-dut.step_out_x) : mag_t'(dut.step_out_x);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q  <= 1'b0;
      solved_q <= '0;
      cols_q   <= '0;
      left_q   <= '0;
    end else begin
      if (watch_bind) begin
        bound_q  <= 1'b1;
        solved_q <= '0;
        cols_q   <= bind_i.cols;
        left_q   <= bind_i.cols;
      end
      if (issue_valid_i && issue_i.slot == watch_slot_i && issue_i.op == QrBack) begin
        left_q <= left_q - QrColsW'(1);
      end
      if (watch_done) solved_q[done.col] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_bind) largest_ref_q <= '0;
    if (watch_done) begin
      x_ref_q[done.col] <= dut.step_out_x;
      if (done_mag > largest_ref_q) largest_ref_q <= done_mag;
    end
  end

  // expected x beat: output shift from the largest |x|, then every x rounded and saturated
  logic [LenW-1:0] x_len, shift_base, shift_ref;
  logic [QrXW:0] largest_rounded;
  logic [QrMaxCols-1:0][QrOutW-1:0] x_out_ref;
  logic [QrMaxCols-1:0] x_clip_ref;

  always_comb begin
    x_len = length(64'(largest_ref_q));
    shift_base = (x_len > LenW'(15)) ? x_len - LenW'(15) : '0;
    largest_rounded = (shift_base == '0) ? {1'b0, largest_ref_q} :
        {1'b0, largest_ref_q} + ((QrXW + 1)'(1) << (shift_base - 1));
    shift_ref = shift_base + LenW'((largest_rounded >> shift_base) > 32767);
    for (int i = 0; i < QrMaxCols; i++) begin
      logic signed [QrXW+1:0] rounded;
      rounded = (shift_ref == '0) ? (QrXW + 2)'($signed(x_ref_q[i])) :
          ((QrXW + 2)'($signed(x_ref_q[i])) + ((QrXW + 2)'(1) << (shift_ref - 1))) >>> shift_ref;
      x_clip_ref[i] = rounded > 32767 || rounded < -32768;
      x_out_ref[i] = (rounded > 32767) ? 16'h7fff : (rounded < -32768) ? 16'h8000 : QrOutW'(rounded);
    end
  end

  // values the steps must read: x of the lanes above the step, from the steps before it
  logic step_in;
  logic [SlotW-1:0] step_slot;
  logic [QrColW-1:0] step_col;
  logic [QrColsW-1:0] step_cols;
  logic step_x_ok;

  assign step_in = dut.u_step.in_valid;
  assign step_slot = pipe[QrRowReadAt+1].slot;
  assign step_col = dut.u_step.in_col;
  assign step_cols = dut.u_step.in_cols;

  always_comb begin
    step_x_ok = 1'b1;
    for (int k = 0; k < QrMaxCols; k++) begin
      if (QrColW'(k) > step_col && QrColsW'(k) < step_cols) begin
        if (!solved_q[k] || dut.u_step.x_i[k] != x_ref_q[k]) step_x_ok = 1'b0;
      end
    end
  end

  // every step is done once, at I+30, for its own slot and row
  back_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid == (pipe_valid[QrBackWriteAt] && pipe[QrBackWriteAt].op == QrBack));
  back_done_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid || (done.slot == pipe[QrBackWriteAt].slot && done.col == pipe[QrBackWriteAt].col));
  // a step starts at I+19 and reads the x written by the earlier steps of its job
  back_step_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_in == (pipe_valid[QrRowReadAt+1] && pipe[QrRowReadAt+1].op == QrBack));
  back_step_x_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(step_in && step_slot == watch_slot_i) || step_x_ok);
  // the x beat at I+21 of every QrWbX
  back_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid == (pipe_valid[QrBeatAt] && pipe[QrBeatAt].op == QrWbX));
  back_beat_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !beat_valid || (beat.slot == pipe[QrBeatAt].slot && beat.last == pipe[QrBeatAt].last &&
      beat.index == QrColsW'(QrMaxCols) &&
      beat.strb == StrbW'((64'(1) << (2 * pipe[QrBeatAt].cols)) - 64'(1))));
  back_beat_shift_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(watch_beat && bound_q) || beat.x_shift == QrXExpW'(shift_ref));
  logic beat_data_ok;
  always_comb begin
    beat_data_ok = 1'b1;
    for (int i = 0; i < QrMaxCols; i++) begin
      if (QrColsW'(i) < cols_q) begin
        if (solved_q[i] && beat.data[i*QrOutW+:QrOutW] != x_out_ref[i]) beat_data_ok = 1'b0;
      end else if (beat.data[i*QrOutW+:QrOutW] != '0) begin
        beat_data_ok = 1'b0;
      end
    end
    if (beat.data[DataW-1:QrMaxCols*QrOutW] != '0) beat_data_ok = 1'b0;
    if ((solved_q | ~((QrMaxCols'(1) << cols_q) - QrMaxCols'(1))) == '1 &&
        beat.sat != ((x_clip_ref & ((QrMaxCols'(1) << cols_q) - QrMaxCols'(1))) != '0)) begin
      beat_data_ok = 1'b0;
    end
  end
  back_beat_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(watch_beat && bound_q) || beat_data_ok);

  back_solve_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      watch_beat && bound_q && solved_q[0] && beat.data[QrOutW-1:0] != '0);

  // relations that make the proof inductive
  if (Invariants) begin : g_inv
    logic pipe_ok, store_ok;
    logic [QrMaxCols-1:0][QrXW-1:0] x_stored;

    for (genvar k = 0; k < QrMaxCols; k++) begin : g_stored
      assign x_stored[k] = dut.g_x[k].x_q[watch_slot_i];
    end

    always_comb begin
      pipe_ok = 1'b1;
      if (dut.mag_valid_q != (pipe_valid[QrBackWriteAt+1] && pipe[QrBackWriteAt+1].op == QrBack) ||
          dut.top_valid_q != (pipe_valid[QrBackWriteAt+2] && pipe[QrBackWriteAt+2].op == QrBack) ||
          dut.base_valid_q != (pipe_valid[QrBackWriteAt+3] && pipe[QrBackWriteAt+3].op == QrBack)) begin
        pipe_ok = 1'b0;
      end
      if ((dut.mag_valid_q && dut.mag_slot_q != pipe[QrBackWriteAt+1].slot) ||
          (dut.top_valid_q && dut.top_slot_q != pipe[QrBackWriteAt+2].slot) ||
          (dut.base_valid_q && dut.base_slot_q != pipe[QrBackWriteAt+3].slot)) begin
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
          for (int l = k + 1; l <= Depth; l++) begin
            if (pipe_valid[l] && pipe[l].slot == pipe[k].slot && pipe[l].op == QrBack) begin
              if (pipe[k].op == QrBack && l - k <= QrBackWriteAt) pipe_ok = 1'b0;
              if (pipe[k].op == QrWbX && l - k <= QrBackWriteAt + 1) pipe_ok = 1'b0;
            end
          end
        end
      end

      store_ok = 1'b1;
      for (int k = 0; k < QrMaxCols; k++) begin
        if (solved_q[k] && x_stored[k] != x_ref_q[k]) store_ok = 1'b0;
      end
      if (!bound_q && solved_q != '0) store_ok = 1'b0;

      // largest |x| and output shift of the watched slot, settled three cycles after each step
      if (bound_q) begin
        logic settling;
        settling = 1'b0;
        for (int k = QrBackWriteAt + 1; k <= Depth; k++) begin
          if (pipe_valid[k] && pipe[k].op == QrBack && pipe[k].slot == watch_slot_i) begin
            settling = 1'b1;
          end
        end
        if (dut.mag_valid_q && dut.mag_slot_q == watch_slot_i) begin
          if (largest_ref_q != ((dut.mag_q > dut.largest_q[watch_slot_i]) ? dut.mag_q :
              dut.largest_q[watch_slot_i])) begin
            store_ok = 1'b0;
          end
        end else if (dut.largest_q[watch_slot_i] != largest_ref_q) begin
          store_ok = 1'b0;
        end
        if (!settling && dut.shift_q[watch_slot_i] != QrXExpW'(shift_ref)) store_ok = 1'b0;
      end

      // steps of the watched slot so far: rows from left_q up, the last one possibly in flight
      if (left_q > cols_q) store_ok = 1'b0;
      if (solved_q != ((QrMaxCols'(1) << cols_q) - (QrMaxCols'(1) << (left_q + QrColsW'(back_flight[watch_slot_i]))))) store_ok = 1'b0;
      if (back_flight[watch_slot_i] && left_q == cols_q) store_ok = 1'b0;
      for (int k = 1; k <= QrBackWriteAt; k++) begin
        if (pipe_valid[k] && pipe[k].op == QrBack && pipe[k].slot == watch_slot_i &&
            QrColsW'(pipe[k].col) != left_q) begin
          store_ok = 1'b0;
        end
      end
    end

    back_inv_pipe_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_ok);
    back_inv_store_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) store_ok);
  end

endmodule
