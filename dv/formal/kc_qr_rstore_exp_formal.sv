module kc_qr_rstore_exp_formal
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    parameter bit Stages = 1'b1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            bind_valid_i,
    input kc_qr_bind_t     bind_i,
    input logic            issue_valid_i,
    input kc_qr_issue_t    issue_i,
    input logic            rrow_wr_valid_i,
    input kc_qr_rrow_wr_t  rrow_wr_i,
    input logic            res_add_valid_i,
    input kc_qr_res_add_t  res_add_i,
    input logic            gen_valid_i,
    input kc_qr_gen_t      gen_i,
    input logic            rank_req_valid_i,
    input kc_qr_rank_req_t rank_req_i
);

  localparam int unsigned ExpReadAt = QrWriteAt - 7;

  logic signed [QrElemW-1:0] diag;
  logic [QrResW-1:0] res_sum;
  kc_qr_row_t rrow;
  kc_qr_fmt_t fmt;
  kc_qr_recip_t recip;
  logic [QrMaxCols-1:0] rank_le;
  logic exp_valid;
  kc_qr_exp_t exp_result;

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
      .rrow_wr_valid_i (rrow_wr_valid_i),
      .rrow_wr_i       (rrow_wr_i),
      .res_add_valid_i (res_add_valid_i),
      .res_add_i       (res_add_i),
      .gen_valid_i     (gen_valid_i),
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

  logic [7:1] exp_at;
  logic [QrMaxCols-1:0][HalfExpW-1:0] half_read;

  always_comb begin
    for (int stage = 1; stage <= 7; stage++) begin
      exp_at[stage] = pipe_valid[ExpReadAt+stage] && pipe[ExpReadAt+stage].op == QrExp;
    end
    for (int row = 0; row < QrMaxCols; row++) begin
      half_read[row] = dut.exp_half_q[row];
    end
  end

  rstore_exp_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exp_valid == exp_at[7]);

  // The registers loaded at I+15 are cut to free values, so the choice is checked for every value
  // they can hold. The exponent task of the R store proof shows what they hold for a job.
  kc_qr_rstore_exp_check #(
      .Stages(Stages)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .exp_at_i(exp_at),
      .value_i(dut.exp_value_q),
      .z_i(dut.exp_z_q),
      .half_i(half_read),
      .recip_all_i(dut.exp_recip_all_q[1]),
      .root_i(dut.exp_root_q[1]),
      .root_sat_i(dut.exp_root_sat_q[1]),
      .group_i(dut.exp_group_q),
      .z_bits_i(dut.exp_z_bits_q),
      .half_min_i({dut.exp_half_min_q[3], dut.exp_half_min_q[2]}),
      .recip_all_stage_i({dut.exp_recip_all_q[3], dut.exp_recip_all_q[2]}),
      .max_i({dut.exp_max_q[4], dut.exp_max_q[3]}),
      .z_len_i(dut.exp_z_len_q),
      .base_i(dut.exp_base_q),
      .shift_i({dut.exp_shift_q[6], dut.exp_shift_q[5]}),
      .fx_i({dut.exp_fx_q[6], dut.exp_fx_q[5], dut.exp_fx_q[4]}),
      .root_stage_i({dut.exp_root_q[5], dut.exp_root_q[4], dut.exp_root_q[3], dut.exp_root_q[2]}),
      .root_sat_stage_i({
        dut.exp_root_sat_q[6],
        dut.exp_root_sat_q[5],
        dut.exp_root_sat_q[4],
        dut.exp_root_sat_q[3],
        dut.exp_root_sat_q[2]
      }),
      .root_rounded_i(dut.exp_root_rounded_q),
      .exp_valid_i(exp_valid),
      .exp_i(exp_result)
  );

endmodule
