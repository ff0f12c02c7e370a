`include "kc_assert.svh"

module kc_chol_desc
  import kc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the upper half of word 1 is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DescBeatW-1:0] beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output kc_desc_check_t                    check_o,
    output logic           [CholPayloadW-1:0] payload_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned EntryShift = $clog2(DescBytes);
  localparam int unsigned MaxAfrac = 14;
  localparam int unsigned RangeA = 0;
  localparam int unsigned RangeL = 1;
  localparam int unsigned RangeB = 2;

  // descriptor fields
  logic [AddrW-1:0] parse_a_addr, parse_l_addr, parse_b_addr;
  // reserved descriptor bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  kc_desc_ctrl_t parse_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OrderW-1:0] parse_order;
  logic parse_solve, parse_bad;
  logic [RangeBytesW-1:0] parse_a_bytes, parse_l_bytes, parse_b_bytes;

  always_comb begin
    parse_ctrl = kc_desc_ctrl_t'(beat_i[0*WordW+:WordW]);
    parse_a_addr = beat_i[2*WordW+:WordW];
    parse_l_addr = beat_i[3*WordW+:WordW];
    parse_b_addr = beat_i[4*WordW+:WordW];
    parse_order = parse_ctrl.order;
    parse_solve = parse_ctrl.opcode == OpSolve;
    parse_bad = ((parse_ctrl.opcode != OpFactor) && !parse_solve) || (parse_order == '0) ||
        (parse_order > OrderW'(MaxOrder)) || parse_ctrl.afrac[0] ||
        (parse_ctrl.afrac > FracW'(MaxAfrac)) || (parse_a_addr[EntryShift-1:0] != '0) ||
        (parse_l_addr[EntryShift-1:0] != '0) ||
        (parse_solve && ((parse_ctrl.nrhs == '0) || (parse_ctrl.nrhs > NrhsW'(MaxRhs)) ||
                         (parse_b_addr[EntryShift-1:0] != '0)));
    parse_b_bytes = parse_solve ? RangeBytesW'(parse_ctrl.nrhs) << EntryShift : '0;
    parse_a_bytes = RangeBytesW'(parse_order) * (RangeBytesW'(parse_order) + RangeBytesW'(1));
    parse_l_bytes = RangeBytesW'(recip_offset(parse_order)) + (RangeBytesW'(parse_order) << 2);
  end

  // ranges for the window check
  always_comb begin
    check_o = '0;
    check_o.bad = parse_bad;
    check_o.range[RangeA].check = 1'b1;
    check_o.range[RangeA].addr = parse_a_addr;
    check_o.range[RangeA].bytes = parse_a_bytes;
    check_o.range[RangeL].check = 1'b1;
    check_o.range[RangeL].addr = parse_l_addr;
    check_o.range[RangeL].bytes = parse_l_bytes;
    // a factor job has no b range
    check_o.range[RangeB].check = parse_solve;
    check_o.range[RangeB].addr = parse_b_addr;
    check_o.range[RangeB].bytes = parse_b_bytes;
  end

  // payload, the ring fills in the head
  /* verilator lint_off UNUSEDSIGNAL */
  kc_job_desc_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job = '0;
    job.opcode = kc_opcode_e'(parse_ctrl.opcode);
    job.order = parse_order;
    job.afrac = parse_ctrl.afrac;
    job.nrhs = parse_ctrl.nrhs;
    job.bfrac = parse_ctrl.bfrac;
    job.user_tag = beat_i[1*WordW+:UserTagW];
    job.a_addr = parse_a_addr;
    job.l_addr = parse_l_addr;
    job.b_addr = parse_b_addr;
  end

  assign payload_o = job[CholPayloadW-1:0];

  // assertions
  `KC_ASSERT(
      desc_solve_shape_a,
      !check_o.bad && job.opcode == OpSolve |-> job.nrhs != '0 && job.nrhs <= NrhsW'(MaxRhs) && job.b_addr[EntryShift-1:0] == '0)

endmodule
