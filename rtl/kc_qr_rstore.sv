`include "kc_assert.svh"

module kc_qr_rstore
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            bind_valid_i,
    input  kc_qr_bind_t                     bind_i,
    input  logic                            issue_valid_i,
    input  kc_qr_issue_t                    issue_i,
    input  logic            [QrPipeDepth:1] pipe_valid_i,
    // only op, slot, col, cols and empty up to the residual addition are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_issue_t    [QrPipeDepth:1] pipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed     [  QrElemW-1:0] diag_o,
    output logic            [   QrResW-1:0] res_sum_o,
    output kc_qr_row_t                      rrow_o,
    output kc_qr_fmt_t                      fmt_o,
    output kc_qr_recip_t                    recip_o,
    input  logic                            rrow_wr_valid_i,
    input  kc_qr_rrow_wr_t                  rrow_wr_i,
    input  logic                            res_add_valid_i,
    input  kc_qr_res_add_t                  res_add_i,
    input  logic                            gen_valid_i,
    input  kc_qr_gen_t                      gen_i,
    input  logic                            rank_req_valid_i,
    input  kc_qr_rank_req_t                 rank_req_i,
    output logic            [QrMaxCols-1:0] rank_le_o,
    output logic                            exp_valid_o,
    output kc_qr_exp_t                      exp_o
);

  localparam int unsigned RowAddrW = SlotW + QrColW;
  localparam int unsigned RamDepth = NumSlots * QrMaxCols;
  localparam int unsigned RowW = $bits(kc_qr_row_t);
  localparam int unsigned LenW = $clog2(QrElemW + 1);
  localparam int unsigned LastStage = QrResAddAt;
  localparam int unsigned ThreshW = EpsW + (1 << QrShiftW) - 1;

  // exponent steps
  localparam int unsigned ExpSteps = 7;
  localparam int unsigned ExpReadAt = QrWriteAt - ExpSteps;
  localparam int unsigned MaxGroups = 3;
  localparam int unsigned MaxInputs = QrMaxCols + 1;
  localparam logic signed [HalfExpW-1:0] HalfExpMax = {1'b0, {(HalfExpW - 1) {1'b1}}};
  localparam int unsigned FxSumW = QrFxW + 2;

  typedef logic [QrElemW-1:0] mag_t;

  function automatic mag_t magnitude(input logic signed [QrElemW-1:0] value);
    return value[QrElemW-1] ? mag_t'(-value) : mag_t'(value);
  endfunction

  function automatic mag_t max2(input mag_t a, input mag_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic mag_t max3(input mag_t a, input mag_t b, input mag_t c);
    return max2(max2(a, b), c);
  endfunction

  function automatic logic [QrElemW:0] round_half(input logic [QrOutExpW-1:0] shift);
    return (shift == '0) ? '0 : (QrElemW + 1)'(1) << (shift - QrOutExpW'(1));
  endfunction

  function automatic logic op_reads_row(input kc_qr_op_e op);
    return op == QrRotate || op == QrBack || op == QrWbRow;
  endfunction

  logic row_read;
  logic [RowAddrW-1:0] row_read_addr;
  logic [RowAddrW-1:0] row_write_addr;
  kc_qr_row_t ram_rdata;

  logic signed [QrElemW-1:0] diag_q[NumSlots][QrMaxCols];
  logic [QrMaxCols-1:0] written_q[NumSlots];
  logic [QrMaxCols-1:0] recip_ok_q[NumSlots];
  kc_qr_recip_t recip_q[NumSlots][QrMaxCols];
  logic [QrElemW-1:0] root_q[NumSlots];
  logic [NumSlots-1:0] root_sat_q;
  logic [QrResW-1:0] res_q[NumSlots];
  kc_qr_fmt_t fmt_q[NumSlots];
  mag_t row_max_q[NumSlots][QrMaxCols];
  mag_t z_abs_q[NumSlots][QrMaxCols];

  logic [QrResW:0] res_total;
  logic [QrResW-1:0] res_next;
  logic recip_write, root_write;

  logic max_valid_q, group_valid_q;
  logic [SlotW-1:0] max_slot_q, group_slot_q;
  logic [QrColW-1:0] max_row_q, group_row_q;
  mag_t [QrElems-1:0] elem_abs_q;
  mag_t [MaxGroups-1:0] group_max_q;
  mag_t group_z_q;

  logic [ThreshW-1:0] rank_threshold;
  logic signed [QrMaxCols-1:0][QrElemW-1:0] rank_diag;
  logic [QrMaxCols-1:0] rank_le_q;

  logic [ExpSteps-1:0] exp_at;
  mag_t [MaxInputs-1:0] exp_value_q;
  mag_t [QrMaxCols-1:0] exp_z_q;
  logic signed [HalfExpW-1:0] exp_half_q[QrMaxCols];
  logic exp_recip_all_q[1:3];
  mag_t exp_root_q[1:5];
  logic exp_root_sat_q[1:6];
  logic signed [HalfExpW-1:0] half_min;
  logic signed [HalfExpW-1:0] exp_half_min_q[2:3];
  mag_t z_bits, exp_z_bits_q;
  mag_t [MaxGroups-1:0] exp_group_q;
  mag_t exp_max_q[3:4];
  logic [LenW-1:0] exp_z_len_q;
  logic [QrOutExpW-1:0] exp_base_q;
  logic [QrOutExpW-1:0] exp_shift_q[5:6];
  logic signed [FxSumW-1:0] fx_sum;
  logic [QrFxW-1:0] exp_fx_q[4:6];
  logic max_carry;
  logic [QrElemW:0] exp_root_rounded_q;
  logic [QrElemW:0] root_shifted;
  logic res_clip;
  kc_qr_exp_t exp_q;
  logic exp_valid_q;

  // operands at I+1
  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      diag_o    <= diag_q[issue_i.slot][issue_i.col];
      res_sum_o <= res_q[issue_i.slot];
    end
  end

  // r ram
  assign row_read = pipe_valid_i[QrRowReadAt] && op_reads_row(pipe_i[QrRowReadAt].op);
  assign row_read_addr = {pipe_i[QrRowReadAt].slot, pipe_i[QrRowReadAt].col};
  assign row_write_addr = {rrow_wr_i.slot, rrow_wr_i.row};

  kc_ram_1r1w #(
      .Depth(RamDepth),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (row_read),
      .raddr_i(row_read_addr),
      .rdata_o(ram_rdata),
      .we_i   (rrow_wr_valid_i),
      .waddr_i(row_write_addr),
      .wdata_i(rrow_wr_i.data)
  );

  assign rrow_o = ram_rdata;

  // slot format and reciprocal at I+19
  always_ff @(posedge clk_i) begin
    if (pipe_valid_i[QrRowReadAt]) begin
      fmt_o   <= fmt_q[pipe_i[QrRowReadAt].slot];
      recip_o <= recip_q[pipe_i[QrRowReadAt].slot][pipe_i[QrRowReadAt].col];
    end
  end

  // diagonal copy
  always_ff @(posedge clk_i) begin
    if (rrow_wr_valid_i) begin
      diag_q[rrow_wr_i.slot][rrow_wr_i.row] <= rrow_wr_i.data[rrow_wr_i.row];
    end
  end

  // written and reciprocal flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        written_q[slot]  <= '0;
        recip_ok_q[slot] <= '0;
      end
    end else begin
      if (bind_valid_i) begin
        written_q[bind_i.slot]  <= '0;
        recip_ok_q[bind_i.slot] <= '0;
      end
      if (rrow_wr_valid_i) begin
        written_q[rrow_wr_i.slot][rrow_wr_i.row] <= 1'b1;
      end
      if (recip_write) begin
        recip_ok_q[pipe_i[QrGenOutAt].slot][pipe_i[QrGenOutAt].col] <= 1'b1;
      end
    end
  end

  // reciprocals and residual root from the generator
  assign recip_write = gen_valid_i && pipe_valid_i[QrGenOutAt] && pipe_i[QrGenOutAt].op == QrRecip;
  assign root_write  = gen_valid_i && pipe_valid_i[QrGenOutAt] && pipe_i[QrGenOutAt].op == QrRoot;

  always_ff @(posedge clk_i) begin
    if (recip_write) begin
      recip_q[pipe_i[QrGenOutAt].slot][pipe_i[QrGenOutAt].col].y <= gen_i.y;
      recip_q[pipe_i[QrGenOutAt].slot][pipe_i[QrGenOutAt].col].half_exp <= gen_i.half_exp;
    end
    if (root_write) begin
      root_q[pipe_i[QrGenOutAt].slot] <= gen_i.root;
      root_sat_q[pipe_i[QrGenOutAt].slot] <= gen_i.sat;
    end
  end

  // residual sums
  assign res_total = {1'b0, res_q[res_add_i.slot]} + {1'b0, res_add_i.value};
  assign res_next  = res_total[QrResW] ? '1 : res_total[QrResW-1:0];

  always_ff @(posedge clk_i) begin
    if (bind_valid_i) begin
      res_q[bind_i.slot] <= '0;
    end
    if (res_add_valid_i) begin
      res_q[res_add_i.slot] <= res_next;
    end
  end

  // row maxima, element magnitudes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_valid_q   <= 1'b0;
      group_valid_q <= 1'b0;
    end else begin
      max_valid_q   <= rrow_wr_valid_i;
      group_valid_q <= max_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rrow_wr_valid_i) begin
      max_slot_q <= rrow_wr_i.slot;
      max_row_q  <= rrow_wr_i.row;
      for (int elem = 0; elem < QrElems; elem++) begin
        elem_abs_q[elem] <= magnitude(rrow_wr_i.data[elem]);
      end
    end
  end

  // row maxima, groups of three
  always_ff @(posedge clk_i) begin
    if (max_valid_q) begin
      group_slot_q <= max_slot_q;
      group_row_q  <= max_row_q;
      group_z_q    <= elem_abs_q[QrBElem];
      for (int group = 0; group < MaxGroups; group++) begin
        group_max_q[group] <=
            max3(elem_abs_q[3*group], elem_abs_q[3*group+1], elem_abs_q[3*group+2]);
      end
    end
  end

  // row maxima, store
  always_ff @(posedge clk_i) begin
    if (group_valid_q) begin
      row_max_q[group_slot_q][group_row_q] <= max3(group_max_q[0], group_max_q[1], group_max_q[2]);
      z_abs_q[group_slot_q][group_row_q]   <= group_z_q;
    end
  end

  // rank check
  assign rank_threshold = ThreshW'(rank_req_i.epsilon) << rank_req_i.shift;

  always_comb begin
    for (int row = 0; row < QrMaxCols; row++) begin
      rank_diag[row] = diag_q[rank_req_i.slot][row];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_req_valid_i) begin
      for (int row = 0; row < QrMaxCols; row++) begin
        rank_le_q[row] <= ThreshW'(unsigned'(rank_diag[row])) <= rank_threshold;
      end
    end
  end

  assign rank_le_o = rank_le_q;

  // exponent choice
  always_comb begin
    for (int step = 0; step < ExpSteps; step++) begin
      exp_at[step] = pipe_valid_i[ExpReadAt+step] && pipe_i[ExpReadAt+step].op == QrExp;
    end
  end

  // The slot is read at I+15 rather than at issue, so row maxima that are still settling from a
  // write just before the QrExp are complete.
  always_ff @(posedge clk_i) begin
    if (exp_at[0]) begin
      for (int row = 0; row < QrMaxCols; row++) begin
        logic used;
        used = QrColsW'(row) < pipe_i[ExpReadAt].cols;
        if (used && written_q[pipe_i[ExpReadAt].slot][row]) begin
          exp_value_q[row] <= row_max_q[pipe_i[ExpReadAt].slot][row];
          exp_z_q[row] <= z_abs_q[pipe_i[ExpReadAt].slot][row];
        end else begin
          exp_value_q[row] <= '0;
          exp_z_q[row] <= '0;
        end
        exp_half_q[row] <= used ? recip_q[pipe_i[ExpReadAt].slot][row].half_exp : HalfExpMax;
      end
      exp_value_q[QrMaxCols] <= root_q[pipe_i[ExpReadAt].slot];
      exp_root_q[1] <= root_q[pipe_i[ExpReadAt].slot];
      exp_root_sat_q[1] <= root_sat_q[pipe_i[ExpReadAt].slot];
      exp_recip_all_q[1] <= (recip_ok_q[pipe_i[ExpReadAt].slot] |
          ~((QrMaxCols'(1) << pipe_i[ExpReadAt].cols) - QrMaxCols'(1))) == '1;
    end
  end

  // partial maxima, z bits and smallest half exponent
  always_comb begin
    half_min = exp_half_q[0];
    z_bits   = exp_z_q[0];
    for (int row = 1; row < QrMaxCols; row++) begin
      if (exp_half_q[row] < half_min) half_min = exp_half_q[row];
      z_bits = z_bits | exp_z_q[row];
    end
  end

  always_ff @(posedge clk_i) begin
    if (exp_at[1]) begin
      for (int group = 0; group < MaxGroups; group++) begin
        exp_group_q[group] <=
            max3(exp_value_q[3*group], exp_value_q[3*group+1], exp_value_q[3*group+2]);
      end
      exp_z_bits_q <= z_bits;
      exp_half_min_q[2] <= half_min;
      exp_recip_all_q[2] <= exp_recip_all_q[1];
      exp_root_q[2] <= exp_root_q[1];
      exp_root_sat_q[2] <= exp_root_sat_q[1];
    end
  end

  // largest value and length of z
  always_ff @(posedge clk_i) begin
    if (exp_at[2]) begin
      exp_max_q[3] <= max3(exp_group_q[0], exp_group_q[1], exp_group_q[2]);
      exp_z_len_q <= LenW'(bit_length(QrLengthInW'(exp_z_bits_q)));
      exp_half_min_q[3] <= exp_half_min_q[2];
      exp_recip_all_q[3] <= exp_recip_all_q[2];
      exp_root_q[3] <= exp_root_q[2];
      exp_root_sat_q[3] <= exp_root_sat_q[2];
    end
  end

  // output shift before rounding, and fx
  assign fx_sum = FxSumW'(signed'(QrFxBase)) +
      {{(FxSumW - HalfExpW) {exp_half_min_q[3][HalfExpW-1]}}, exp_half_min_q[3]} -
      FxSumW'(signed'({1'b0, exp_z_len_q}));

  always_ff @(posedge clk_i) begin
    if (exp_at[3]) begin
      exp_base_q <= QrOutExpW'(out_shift_base(QrLengthInW'(exp_max_q[3])));
      exp_max_q[4] <= exp_max_q[3];
      exp_fx_q[4] <= (exp_z_len_q == '0 || !exp_recip_all_q[3]) ? '0 : fx_sum[QrFxW-1:0];
      exp_root_q[4] <= exp_root_q[3];
      exp_root_sat_q[4] <= exp_root_sat_q[3];
    end
  end

  // one more when the largest value rounds up to 2^15
  assign max_carry = out_shift_carry(QrLengthInW'(exp_max_q[4]), QrLengthW'(exp_base_q));

  always_ff @(posedge clk_i) begin
    if (exp_at[4]) begin
      exp_shift_q[5] <= exp_base_q + QrOutExpW'(max_carry);
      exp_fx_q[5] <= exp_fx_q[4];
      exp_root_q[5] <= exp_root_q[4];
      exp_root_sat_q[5] <= exp_root_sat_q[4];
    end
  end

  // residual norm, rounding
  always_ff @(posedge clk_i) begin
    if (exp_at[5]) begin
      exp_root_rounded_q <= {1'b0, exp_root_q[5]} + round_half(exp_shift_q[5]);
      exp_shift_q[6] <= exp_shift_q[5];
      exp_fx_q[6] <= exp_fx_q[5];
      exp_root_sat_q[6] <= exp_root_sat_q[5];
    end
  end

  // residual norm, shift and clip
  assign root_shifted = exp_root_rounded_q >> exp_shift_q[6];
  assign res_clip = root_shifted > (QrElemW + 1)'(QrOutMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= 1'b0;
    end else begin
      exp_valid_q <= exp_at[6];
    end
  end

  always_ff @(posedge clk_i) begin
    if (exp_at[6]) begin
      exp_q.slot     <= pipe_i[QrWriteAt-1].slot;
      exp_q.r_shift  <= exp_shift_q[6];
      exp_q.fx       <= exp_fx_q[6];
      exp_q.residual <= res_clip ? QrOutMax : root_shifted[QrOutW-1:0];
      exp_q.sat      <= res_clip || exp_root_sat_q[6];
    end
  end

  assign exp_valid_o = exp_valid_q;
  assign exp_o = exp_q;

  // slot formats
  always_ff @(posedge clk_i) begin
    if (exp_valid_q) begin
      fmt_q[exp_q.slot].r_shift <= exp_q.r_shift;
      fmt_q[exp_q.slot].fx <= exp_q.fx;
    end
  end

  // checks
  `KC_ASSERT_KNOWN(rstore_bind_valid_known_a, bind_valid_i)
  `KC_ASSERT_KNOWN(rstore_issue_valid_known_a, issue_valid_i)
  `KC_ASSERT_KNOWN(rstore_rrow_wr_valid_known_a, rrow_wr_valid_i)
  `KC_ASSERT_KNOWN(rstore_res_add_valid_known_a, res_add_valid_i)
  `KC_ASSERT_KNOWN(rstore_gen_valid_known_a, gen_valid_i)
  `KC_ASSERT_KNOWN(rstore_rank_req_valid_known_a, rank_req_valid_i)
  `KC_ASSERT_KNOWN(rstore_exp_valid_known_a, exp_valid_o)
  `KC_ASSERT(rstore_bind_known_a, bind_valid_i |-> !$isunknown(bind_i))
  `KC_ASSERT(rstore_issue_known_a, issue_valid_i |-> !$isunknown(issue_i))
  `KC_ASSERT(rstore_rrow_wr_known_a, rrow_wr_valid_i |-> !$isunknown(rrow_wr_i))
  `KC_ASSERT(rstore_res_add_known_a, res_add_valid_i |-> !$isunknown(res_add_i))
  `KC_ASSERT(rstore_rank_req_known_a, rank_req_valid_i |-> !$isunknown(rank_req_i))
  `KC_ASSERT(rstore_exp_known_a, exp_valid_o |-> !$isunknown(exp_o))
  `KC_ASSERT(rstore_gen_known_a,
             gen_valid_i && (pipe_i[QrGenOutAt].op inside {QrRecip, QrRoot}) |-> !$isunknown(gen_i))

  // every row write and residual addition belongs to the operation issued for it
  `KC_ASSERT(
      rstore_row_write_op_a,
      rrow_wr_valid_i |-> pipe_valid_i[QrWriteAt] && (pipe_i[QrWriteAt].op inside {QrLoad, QrRotate}) && pipe_i[QrWriteAt].slot == rrow_wr_i.slot && pipe_i[QrWriteAt].col == rrow_wr_i.row)
  `KC_ASSERT(
      rstore_row_write_made_a,
      pipe_valid_i[QrWriteAt] && (pipe_i[QrWriteAt].op inside {QrLoad, QrRotate}) |-> rrow_wr_valid_i)
  `KC_ASSERT(
      rstore_res_add_op_a,
      res_add_valid_i |-> pipe_valid_i[QrResAddAt] && (pipe_i[QrResAddAt].op inside {QrZeroRow, QrRotate}) && pipe_i[QrResAddAt].slot == res_add_i.slot)
  `KC_ASSERT(rstore_res_add_made_a,
             pipe_valid_i[QrResAddAt] && pipe_i[QrResAddAt].op == QrZeroRow |-> res_add_valid_i)
  `KC_ASSERT(
      rstore_gen_op_a,
      gen_valid_i |-> pipe_valid_i[QrGenOutAt] && (pipe_i[QrGenOutAt].op inside {QrRotate, QrRecip, QrRoot}))
  `KC_ASSERT(
      rstore_gen_made_a,
      pipe_valid_i[QrGenOutAt] && (pipe_i[QrGenOutAt].op inside {QrRecip, QrRoot}) |-> gen_valid_i)

  // a row is busy from issue to write-back, so the ram never reads the word being written
  `KC_ASSERT(rstore_read_not_written_a,
             row_read && rrow_wr_valid_i |-> row_read_addr != row_write_addr)
  `KC_ASSERT(
      rstore_read_loaded_row_a,
      row_read && !(pipe_i[QrRowReadAt].op == QrWbRow && pipe_i[QrRowReadAt].empty) |-> written_q[pipe_i[QrRowReadAt].slot][pipe_i[QrRowReadAt].col])
  `KC_ASSERT(rstore_diag_positive_a, rrow_wr_valid_i |-> $signed(rrow_wr_i.data[rrow_wr_i.row]) > 0)

  // a bound slot has nothing in flight
  `KC_ASSERT(
      rstore_bind_idle_a,
      bind_valid_i |-> !(issue_valid_i && issue_i.slot == bind_i.slot) && !(rrow_wr_valid_i && rrow_wr_i.slot == bind_i.slot) && !(res_add_valid_i && res_add_i.slot == bind_i.slot) && !(max_valid_q && max_slot_q == bind_i.slot) && !(group_valid_q && group_slot_q == bind_i.slot))
  for (genvar stage = 1; stage <= LastStage; stage++) begin : g_bind_check
    `KC_ASSERT(rstore_bind_stage_idle_a,
               bind_valid_i |-> !(pipe_valid_i[stage] && pipe_i[stage].slot == bind_i.slot))
  end

  // the row maxima of the slot have settled when its exponent is chosen
  `KC_ASSERT(
      rstore_exp_rows_settled_a,
      exp_at[0] |-> !(rrow_wr_valid_i && rrow_wr_i.slot == pipe_i[ExpReadAt].slot) && !(max_valid_q && max_slot_q == pipe_i[ExpReadAt].slot) && !(group_valid_q && group_slot_q == pipe_i[ExpReadAt].slot))
  `KC_ASSERT(rstore_exp_op_a, exp_valid_o |-> pipe_i[QrWriteAt].op == QrExp)
  `KC_ASSERT(rstore_exp_slot_a, exp_valid_o |-> pipe_i[QrWriteAt].slot == exp_o.slot)
  `KC_ASSERT(
      rstore_fx_range_a,
      exp_at[3] && exp_z_len_q != '0 && exp_recip_all_q[3] |-> fx_sum >= 0 && fx_sum < FxSumW'(1 << QrFxW))

  // the rank answer in the next cycle compares the diagonal as it stood at the request
  `KC_ASSERT(rstore_rank_stable_a,
             rank_req_valid_i |-> !(rrow_wr_valid_i && rrow_wr_i.slot == rank_req_i.slot))
  for (genvar row = 0; row < QrMaxCols; row++) begin : g_rank_check
    `KC_ASSERT(rstore_rank_answer_a,
               rank_req_valid_i && !$isunknown(
                   rank_diag[row]
               ) |=> rank_le_o[row] == ($past(
                   longint'(unsigned'(rank_diag[row]))
               ) <= ($past(
                   longint'(rank_req_i.epsilon)
               ) << $past(
                   rank_req_i.shift
               ))))
  end

  `KC_COVER(rstore_read_and_write_c, row_read && rrow_wr_valid_i)
  `KC_COVER(rstore_res_saturated_c, res_add_valid_i && res_total[QrResW])
  `KC_COVER(rstore_bind_and_add_c, bind_valid_i && res_add_valid_i && bind_i.slot != res_add_i.slot)
  `KC_COVER(rstore_exp_round_up_c, exp_at[4] && max_carry)
  `KC_COVER(rstore_exp_small_c, exp_at[4] && exp_base_q == '0)
  `KC_COVER(rstore_exp_z_zero_c, exp_at[3] && exp_z_len_q == '0)
  `KC_COVER(rstore_exp_root_sat_c, exp_valid_o && exp_o.sat)
  `KC_COVER(rstore_exp_back_to_back_c, exp_at[0] && exp_at[1])
  `KC_COVER(rstore_rank_mixed_c, rank_req_valid_i ##1 rank_le_o != '0 && rank_le_o != '1)

endmodule
