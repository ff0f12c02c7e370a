`include "kc_assert.svh"

module kc_seq_pass
  import kc_pkg::*;
#(
    parameter int unsigned NumDotUnits = NumDot
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // slot state
    input  logic [NumSlots-1:0]             slot_solve_i,
    input  logic [NumSlots-1:0][ NrhsW-1:0] slot_nrhs_i,
    input  logic [NumSlots-1:0][  IdxW-1:0] slot_col_i,
    input  logic [NumSlots-1:0][OrderW-1:0] slot_order_i,
    input  logic                            start_valid_i,
    input  logic [   SlotW-1:0]             start_slot_i,
    // granted issue
    input  logic                            issue_valid_i,
    input  logic [   SlotW-1:0]             issue_slot_i,
    // next pass of each slot
    output logic [NumSlots-1:0][ PassW-1:0] pass_next_o,
    output logic [NumSlots-1:0]             pass_last_o,
    output logic [NumSlots-1:0]             pass_first_o
);

  localparam int unsigned NumPasses = NumBanks / NumDotUnits;

  if (NumPasses < 2) begin : g_bad_count
    $fatal(1, "kc_seq_pass: NumDotUnits must leave at least two passes, not %0d", NumDotUnits);
  end

  // bank groups that hold rows col to order - 1, row r sits in bank r mod 8
  function automatic logic [NumPasses-1:0] factor_passes(input logic [IdxW-1:0] col,
                                                         input logic [OrderW-1:0] order);
    factor_passes = '0;
    for (int row = 0; row < MaxOrder; row++) begin
      if ((IdxW'(row) >= col) && (OrderW'(row) < order)) begin
        factor_passes[(row%NumBanks)/NumDotUnits] = 1'b1;
      end
    end
  endfunction

  // right-hand side k is summed in bank k
  function automatic logic [NumPasses-1:0] solve_passes(input logic [NrhsW-1:0] nrhs);
    solve_passes = '0;
    for (int rhs = 0; rhs < MaxRhs; rhs++) begin
      if (NrhsW'(rhs) < nrhs) solve_passes[rhs/NumDotUnits] = 1'b1;
    end
  endfunction

  logic [NumSlots-1:0][NumPasses-1:0] passes_done_q, passes_done_d;
  logic [NumSlots-1:0][NumPasses-1:0] passes_left;

  // the lowest group still to do goes next
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [NumPasses-1:0] lowest;
      passes_left[slot] = slot_solve_i[slot] ? solve_passes(slot_nrhs_i[slot]) :
          factor_passes(slot_col_i[slot], slot_order_i[slot]);
      passes_left[slot] = passes_left[slot] & ~passes_done_q[slot];
      lowest = passes_left[slot] & (~passes_left[slot] + NumPasses'(1));
      pass_next_o[slot] = '0;
      for (int pass = 0; pass < NumPasses; pass++) begin
        if (lowest[pass]) pass_next_o[slot] |= PassW'(pass);
      end
      pass_last_o[slot]  = (passes_left[slot] & ~lowest) == '0;
      pass_first_o[slot] = passes_done_q[slot] == '0;
    end
  end

  // the last pass clears the record for the next column or step
  always_comb begin
    passes_done_d = passes_done_q;
    if (issue_valid_i) begin
      passes_done_d[issue_slot_i] = pass_last_o[issue_slot_i] ? '0 :
          passes_done_q[issue_slot_i] | (NumPasses'(1) << pass_next_o[issue_slot_i]);
    end
    if (start_valid_i) passes_done_d[start_slot_i] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) passes_done_q <= '0;
    else passes_done_q <= passes_done_d;
  end

  `KC_ASSERT(seq_passes_left_a, issue_valid_i |-> passes_left[issue_slot_i] != '0)

endmodule
