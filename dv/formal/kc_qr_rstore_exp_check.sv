module kc_qr_rstore_exp_check
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    parameter bit Stages = 1'b1
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic       [                    7:1]                exp_at_i,
    // what the choice read at I+15, seen at I+16
    input logic       [            QrMaxCols:0][  QrElemW-1:0] value_i,
    input logic       [          QrMaxCols-1:0][  QrElemW-1:0] z_i,
    input logic       [          QrMaxCols-1:0][ HalfExpW-1:0] half_i,
    input logic                                                recip_all_i,
    input logic       [            QrElemW-1:0]                root_i,
    input logic                                                root_sat_i,
    // registers of the choice
    input logic       [                    2:0][  QrElemW-1:0] group_i,
    input logic       [            QrElemW-1:0]                z_bits_i,
    input logic       [                    3:2][ HalfExpW-1:0] half_min_i,
    input logic       [                    3:2]                recip_all_stage_i,
    input logic       [                    4:3][  QrElemW-1:0] max_i,
    input logic       [$clog2(QrElemW + 1)-1:0]                z_len_i,
    input logic       [          QrOutExpW-1:0]                base_i,
    input logic       [                    6:5][QrOutExpW-1:0] shift_i,
    input logic       [                    6:4][    QrFxW-1:0] fx_i,
    input logic       [                    5:2][  QrElemW-1:0] root_stage_i,
    input logic       [                    6:2]                root_sat_stage_i,
    input logic       [              QrElemW:0]                root_rounded_i,
    // result
    input logic                                                exp_valid_i,
    input kc_qr_exp_t                                          exp_i
);

  localparam int unsigned MagW = QrElemW;
  localparam int unsigned LenW = $clog2(MagW + 1);
  localparam int unsigned FirstStage = 2;
  localparam int unsigned LastStage = 7;
  localparam int unsigned WideW = 64;

  typedef logic [MagW-1:0] mag_t;

  // reference arithmetic, written from the interface rules
  function automatic logic [LenW-1:0] length(input mag_t value);
    length = '0;
    for (int b = 0; b < MagW; b++) begin
      if (value >= (mag_t'(1) << b)) length = length + LenW'(1);
    end
  endfunction

  function automatic logic [WideW-1:0] round_half(input logic [QrOutExpW-1:0] shift);
    round_half = (shift == '0) ? '0 : WideW'(1) << (shift - QrOutExpW'(1));
  endfunction

  function automatic logic [WideW-1:0] rounded(input mag_t value,
                                               input logic [QrOutExpW-1:0] shift);
    rounded = (WideW'(value) + round_half(shift)) >> shift;
  endfunction

  // largest value, z length, smallest half exponent and root of one exponent choice
  typedef struct packed {
    mag_t top;
    logic [LenW-1:0] z_len;
    logic signed [HalfExpW-1:0] half_min;
    logic recip_all;
    mag_t root;
    logic root_sat;
  } summary_t;

  function automatic logic [QrOutExpW-1:0] base_of(input summary_t sum);
    base_of = (sum.top < (mag_t'(1) << QrOutMagW)) ? '0 :
        QrOutExpW'(length(sum.top) - LenW'(QrOutMagW));
  endfunction

  function automatic logic [QrOutExpW-1:0] shift_of(input summary_t sum);
    shift_of = base_of(sum) + QrOutExpW'(rounded(sum.top, base_of(sum)) > WideW'(QrOutMax));
  endfunction

  // zero when z is zero or a reciprocal is missing
  function automatic logic [QrFxW-1:0] fx_of(input summary_t sum);
    logic signed [WideW-1:0] fx_full;
    fx_full = WideW'(signed'(QrFxBase)) + WideW'(sum.half_min) - WideW'(signed'({1'b0, sum.z_len}));
    fx_of = (sum.z_len == '0 || !sum.recip_all) ? '0 : fx_full[QrFxW-1:0];
  endfunction

  function automatic logic [QrOutW-1:0] residual_of(input summary_t sum);
    logic [WideW-1:0] norm;
    norm = rounded(sum.root, shift_of(sum));
    residual_of = (norm > WideW'(QrOutMax)) ? QrOutMax : norm[QrOutW-1:0];
  endfunction

  function automatic logic sat_of(input summary_t sum);
    sat_of = (rounded(sum.root, shift_of(sum)) > WideW'(QrOutMax)) || sum.root_sat;
  endfunction

  summary_t summary;
  mag_t z_top;

  always_comb begin
    summary.top = value_i[0];
    for (int row = 1; row <= QrMaxCols; row++) begin
      if (value_i[row] > summary.top) summary.top = value_i[row];
    end
    z_top = '0;
    summary.half_min = signed'(half_i[0]);
    for (int row = 0; row < QrMaxCols; row++) begin
      if (z_i[row] > z_top) z_top = z_i[row];
      if (signed'(half_i[row]) < summary.half_min) summary.half_min = signed'(half_i[row]);
    end
    summary.z_len = length(z_top);
    summary.recip_all = recip_all_i;
    summary.root = root_i;
    summary.root_sat = root_sat_i;
  end

  // summaries follow their exponent down the pipe
  summary_t [LastStage:FirstStage] summary_q;

  always_ff @(posedge clk_i) begin
    summary_q[FirstStage] <= summary;
    for (int stage = FirstStage + 1; stage <= LastStage; stage++) begin
      summary_q[stage] <= summary_q[stage-1];
    end
  end

  // expected values of each stage
  logic [LastStage:FirstStage][QrOutExpW-1:0] base_at, shift_at;
  logic [LastStage:FirstStage][QrFxW-1:0] fx_at;
  logic [LastStage:FirstStage][QrOutW-1:0] residual_at;
  logic [LastStage:FirstStage] sat_at;

  always_comb begin
    for (int stage = FirstStage; stage <= LastStage; stage++) begin
      base_at[stage] = base_of(summary_q[stage]);
      shift_at[stage] = shift_of(summary_q[stage]);
      fx_at[stage] = fx_of(summary_q[stage]);
      residual_at[stage] = residual_of(summary_q[stage]);
      sat_at[stage] = sat_of(summary_q[stage]);
    end
  end

  // result at I+22
  rstore_exp_made_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !exp_at_i[LastStage] || exp_valid_i);
  rstore_exp_shift_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !exp_at_i[LastStage] || exp_i.r_shift == shift_at[LastStage]);
  rstore_exp_fx_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !exp_at_i[LastStage] || exp_i.fx == fx_at[LastStage]);
  rstore_exp_residual_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !exp_at_i[LastStage] || exp_i.residual == residual_at[LastStage]);
  rstore_exp_sat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !exp_at_i[LastStage] || exp_i.sat == sat_at[LastStage]);

  rstore_exp_round_up_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      exp_at_i[LastStage] && shift_at[LastStage] != base_at[LastStage] && fx_at[LastStage] != '0);
  rstore_exp_large_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      exp_at_i[LastStage] && base_at[LastStage] > QrOutExpW'(10) && residual_at[LastStage] != '0 &&
      !sat_at[LastStage]);
  rstore_exp_back_to_back_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      exp_at_i[LastStage] && exp_at_i[LastStage-1] && shift_at[LastStage] != shift_at[LastStage-1]);

  // each stage of the choice against the summary of its exponent
  if (Stages) begin : g_stages
    logic [LastStage-1:FirstStage] stage_ok;
    logic [LenW-1:0] z_bits_len;
    mag_t group_top;

    assign z_bits_len = length(z_bits_i);

    always_comb begin
      group_top = '0;
      for (int group = 0; group < 3; group++) begin
        if (group_i[group] > group_top) group_top = group_i[group];
      end
    end

    // The smallest half exponent is compared only with every reciprocal present, because fx does not
    // depend on it otherwise.
    always_comb begin
      stage_ok = '1;

      // group maxima and z bits
      if (group_top != summary_q[2].top || z_bits_len != summary_q[2].z_len ||
          (summary_q[2].recip_all && half_min_i[2] != summary_q[2].half_min) ||
          recip_all_stage_i[2] != summary_q[2].recip_all || root_stage_i[2] != summary_q[2].root ||
          root_sat_stage_i[2] != summary_q[2].root_sat) begin
        stage_ok[2] = 1'b0;
      end

      // largest value and z length
      if (max_i[3] != summary_q[3].top || LenW'(z_len_i) != summary_q[3].z_len ||
          (summary_q[3].recip_all && half_min_i[3] != summary_q[3].half_min) ||
          recip_all_stage_i[3] != summary_q[3].recip_all || root_stage_i[3] != summary_q[3].root ||
          root_sat_stage_i[3] != summary_q[3].root_sat) begin
        stage_ok[3] = 1'b0;
      end

      // shift before rounding and fx
      if (base_i != base_at[4] || max_i[4] != summary_q[4].top || fx_i[4] != fx_at[4] ||
          root_stage_i[4] != summary_q[4].root || root_sat_stage_i[4] != summary_q[4].root_sat) begin
        stage_ok[4] = 1'b0;
      end

      // shift after rounding
      if (shift_i[5] != shift_at[5] || fx_i[5] != fx_at[5] || root_stage_i[5] != summary_q[5].root ||
          root_sat_stage_i[5] != summary_q[5].root_sat) begin
        stage_ok[5] = 1'b0;
      end

      // residual norm before the shift
      if (WideW'(root_rounded_i) != WideW'(summary_q[6].root) + round_half(shift_at[6]) ||
          shift_i[6] != shift_at[6] || fx_i[6] != fx_at[6] ||
          root_sat_stage_i[6] != summary_q[6].root_sat) begin
        stage_ok[6] = 1'b0;
      end
    end

    for (genvar stage = FirstStage; stage < LastStage; stage++) begin : g_stage
      rstore_exp_stage_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !exp_at_i[stage] || stage_ok[stage]);
    end
  end

endmodule
