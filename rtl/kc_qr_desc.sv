`include "kc_assert.svh"

module kc_qr_desc
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // word 1 above the user tag and the reserved control bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DescBeatW-1:0] beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output kc_desc_check_t                  check_o,
    output logic           [QrPayloadW-1:0] payload_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned LineShift = $clog2(DescBytes);
  localparam int unsigned RowsRange = 0;
  localparam int unsigned RRange = 1;
  localparam int unsigned XRange = 2;

  // reserved control bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  kc_qr_desc_ctrl_t ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AddrW-1:0] rows_addr, r_addr, x_addr;
  logic [QrRowsW-1:0] rows;
  logic [QrColsW-1:0] cols;
  logic solving, misaligned, shape_bad;

  assign ctrl = kc_qr_desc_ctrl_t'(beat_i[WordW-1:0]);
  assign rows_addr = beat_i[2*WordW+:WordW];
  assign r_addr = beat_i[3*WordW+:WordW];
  assign x_addr = beat_i[4*WordW+:WordW];
  assign rows = QrRowsW'(ctrl.rows);
  assign cols = QrColsW'(ctrl.cols);
  assign solving = (ctrl.opcode == 4'(QrOpSolve));

  // checks
  assign shape_bad = (rows == '0) || (rows > QrRowsW'(QrMaxRows)) || (cols == '0) ||
      (cols > QrColsW'(QrMaxCols));
  assign misaligned = (rows_addr[LineShift-1:0] != '0) || (r_addr[LineShift-1:0] != '0) ||
      (solving && (x_addr[LineShift-1:0] != '0));

  always_comb begin
    check_o = '0;
    check_o.bad = !(solving || (ctrl.opcode == 4'(QrOpFactor))) || shape_bad || misaligned;
    check_o.range[RowsRange] = '{
        check: 1'b1,
        addr: rows_addr,
        bytes: RangeBytesW'(rows) << LineShift
    };
    check_o.range[RRange] = '{check: 1'b1, addr: r_addr, bytes: RangeBytesW'(cols) << LineShift};
    // the x range counts only when the job solves
    check_o.range[XRange] = '{check: solving, addr: x_addr, bytes: RangeBytesW'(DescBytes)};
  end

  // fields after the head, which the ring fills in
  /* verilator lint_off UNUSEDSIGNAL */
  kc_qr_job_desc_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job = '0;
    job.opcode = kc_qr_opcode_e'(ctrl.opcode);
    job.rows = rows;
    job.cols = cols;
    job.user_tag = beat_i[WordW+:UserTagW];
    job.a_addr = rows_addr;
    job.r_addr = r_addr;
    job.x_addr = x_addr;
  end

  assign payload_o = job[QrPayloadW-1:0];

  `KC_ASSERT(qr_desc_good_shape_a,
             !check_o.bad |-> rows inside {[1 : QrMaxRows]} && cols inside {[1 : QrMaxCols]})
  `KC_ASSERT(qr_desc_rows_fit_a,
             !check_o.bad |-> check_o.range[RowsRange].bytes <= RangeBytesW'(QrMaxRows * DescBytes))

endmodule
