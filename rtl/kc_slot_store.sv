`include "kc_assert.svh"

module kc_slot_store
  import kc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         rd_valid_i,
    input  logic          [   SlotW-1:0] rd_slot_i,
    output kc_slot_rows_t                rd_rows_o,
    input  logic                         xfer_wr_valid_i,
    input  kc_slot_wr_t                  xfer_wr_i,
    input  logic                         res_wr_valid_i,
    input  kc_slot_wr_t                  res_wr_i,
    input  logic                         recip_wr_valid_i,
    input  kc_recip_wr_t                 recip_wr_i,
    input  logic                         recip_rd_valid_i,
    input  logic          [   SlotW-1:0] recip_rd_slot_i,
    output kc_recip_t     [MaxOrder-1:0] recip_rd_o,
    input  logic                         step_rd_valid_i,
    input  logic          [   SlotW-1:0] step_rd_slot_i,
    input  logic          [    IdxW-1:0] step_rd_idx_i,
    output kc_recip_t                    step_rd_o
);

  localparam int unsigned RowsPerBank = MaxOrder / NumBanks;
  localparam int unsigned HalfOrder = MaxOrder / 2;
  localparam int unsigned HalfIdxW = IdxW - 1;

  // row r sits in bank r mod 8
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar half = 0; half < RowsPerBank; half++) begin : g_row
      localparam int unsigned Row = bank + half * NumBanks;

      // upper 16 bits and guard bits of each element kept apart, 16 x 256 and 16 x 64 bits
      logic [MaxOrder-1:0][AW-1:0] main_q[NumSlots];
      logic [MaxOrder-1:0][GuardW-1:0] guard_q[NumSlots];
      logic [MaxOrder-1:0][ElemW-1:0] rd_row_q;

      // element writes
      always_ff @(posedge clk_i) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          for (int elem = 0; elem < MaxOrder; elem++) begin
            if (xfer_wr_valid_i && xfer_wr_i.slot == SlotW'(slot) && xfer_wr_i.mask[Row][elem])
            begin
              {main_q[slot][elem], guard_q[slot][elem]} <= xfer_wr_i.data[Row][elem];
            end else if (res_wr_valid_i && res_wr_i.slot == SlotW'(slot) &&
                         res_wr_i.mask[Row][elem]) begin
              {main_q[slot][elem], guard_q[slot][elem]} <= res_wr_i.data[Row][elem];
            end
          end
        end
      end

      // registered read of the state before this cycle's writes
      always_ff @(posedge clk_i) begin
        if (rd_valid_i) begin
          for (int elem = 0; elem < MaxOrder; elem++) begin
            rd_row_q[elem] <= {main_q[rd_slot_i][elem], guard_q[rd_slot_i][elem]};
          end
        end
      end

      assign rd_rows_o[Row] = rd_row_q;
    end
  end

  // reciprocals, entries 0..7 and 8..15 of every slot in arrays of 16 x 192 bits
  kc_recip_t [HalfOrder-1:0] recip_low_q[NumSlots];
  kc_recip_t [HalfOrder-1:0] recip_high_q[NumSlots];
  kc_recip_t [MaxOrder-1:0] recip_rd_q;
  logic recip_wr_high;
  logic [HalfIdxW-1:0] recip_wr_entry;

  assign recip_wr_high  = recip_wr_i.idx[IdxW-1];
  assign recip_wr_entry = recip_wr_i.idx[HalfIdxW-1:0];

  always_ff @(posedge clk_i) begin
    if (recip_wr_valid_i && !recip_wr_high) begin
      recip_low_q[recip_wr_i.slot][recip_wr_entry] <= recip_wr_i.value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (recip_wr_valid_i && recip_wr_high) begin
      recip_high_q[recip_wr_i.slot][recip_wr_entry] <= recip_wr_i.value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (recip_rd_valid_i)
      recip_rd_q <= {recip_high_q[recip_rd_slot_i], recip_low_q[recip_rd_slot_i]};
  end

  assign recip_rd_o = recip_rd_q;

  // one reciprocal for a solve step
  kc_recip_t step_rd_q;

  always_ff @(posedge clk_i) begin
    if (step_rd_valid_i) begin
      step_rd_q <= step_rd_idx_i[IdxW-1] ? recip_high_q[step_rd_slot_i][step_rd_idx_i[HalfIdxW-1:0]] :
          recip_low_q[step_rd_slot_i][step_rd_idx_i[HalfIdxW-1:0]];
    end
  end

  assign step_rd_o = step_rd_q;

  // checks
  `KC_ASSERT_KNOWN(store_rd_valid_known_a, rd_valid_i)
  `KC_ASSERT_KNOWN(store_xfer_valid_known_a, xfer_wr_valid_i)
  `KC_ASSERT_KNOWN(store_res_valid_known_a, res_wr_valid_i)
  `KC_ASSERT_KNOWN(store_recip_wr_valid_known_a, recip_wr_valid_i)
  `KC_ASSERT_KNOWN(store_recip_rd_valid_known_a, recip_rd_valid_i)
  `KC_ASSERT(store_rd_slot_known_a, rd_valid_i |-> !$isunknown(rd_slot_i))
  `KC_ASSERT(store_xfer_known_a, xfer_wr_valid_i |-> !$isunknown(xfer_wr_i.slot) && !$isunknown
                                 (xfer_wr_i.mask))
  `KC_ASSERT(store_res_known_a, res_wr_valid_i |-> !$isunknown(res_wr_i.slot) && !$isunknown
                                (res_wr_i.mask))
  `KC_ASSERT(store_recip_wr_known_a, recip_wr_valid_i |-> !$isunknown({recip_wr_i.slot,
                                                                       recip_wr_i.idx}))
  `KC_ASSERT(store_recip_rd_slot_known_a, recip_rd_valid_i |-> !$isunknown(recip_rd_slot_i))
  `KC_ASSERT_KNOWN(store_step_rd_valid_known_a, step_rd_valid_i)
  `KC_ASSERT(store_step_rd_known_a, step_rd_valid_i |-> !$isunknown({step_rd_slot_i, step_rd_idx_i}
                                                                       ))
  `KC_ASSERT(store_write_ports_apart_a,
             xfer_wr_valid_i && res_wr_valid_i |-> xfer_wr_i.slot != res_wr_i.slot)
  `KC_COVER(store_both_writes_c, xfer_wr_valid_i && res_wr_valid_i)
  `KC_COVER(store_read_during_write_c, rd_valid_i && res_wr_valid_i && rd_slot_i == res_wr_i.slot)
  `KC_COVER(store_recip_read_during_write_c,
            recip_rd_valid_i && recip_wr_valid_i && recip_rd_slot_i == recip_wr_i.slot)

endmodule
