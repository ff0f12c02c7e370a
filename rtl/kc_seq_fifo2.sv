`include "kc_assert.svh"

module kc_seq_fifo2 #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    localparam int unsigned Lanes = 2,
    localparam int unsigned BankDepth = Depth / Lanes
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Lanes-1:0]            push_valid_i,
    input  logic [Lanes-1:0][Width-1:0] push_data_i,
    output logic                        pop_valid_o,
    input  logic                        pop_ready_i,
    output logic [Width-1:0]            pop_data_o
);

  localparam int unsigned BankCountW = $clog2(BankDepth + 1);

  logic wr_bank_q, rd_bank_q;
  logic [Lanes-1:0] bank_push_valid, bank_push_ready;
  logic [Lanes-1:0][Width-1:0] bank_push_data;
  logic [Lanes-1:0] bank_pop_valid, bank_pop_ready;
  logic [Lanes-1:0][Width-1:0] bank_pop_data;
  logic [Lanes-1:0][BankCountW-1:0] bank_count;

  // lane 0 goes to the bank after the last write, lane 1 to the other one
  always_comb begin
    for (int bank = 0; bank < Lanes; bank++) begin
      if (1'(bank) == wr_bank_q) begin
        bank_push_valid[bank] = push_valid_i[0];
        bank_push_data[bank]  = push_data_i[0];
      end else begin
        bank_push_valid[bank] = push_valid_i[1];
        bank_push_data[bank]  = push_data_i[1];
      end
      bank_pop_ready[bank] = pop_ready_i && (1'(bank) == rd_bank_q);
    end
  end

  for (genvar bank = 0; bank < Lanes; bank++) begin : gen_bank
    kc_fifo #(
        .Width(Width),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(bank_push_valid[bank]),
        .push_ready_o(bank_push_ready[bank]),
        .push_data_i (bank_push_data[bank]),
        .pop_valid_o (bank_pop_valid[bank]),
        .pop_ready_i (bank_pop_ready[bank]),
        .pop_data_o  (bank_pop_data[bank]),
        .count_o     (bank_count[bank])
    );
  end

  assign pop_valid_o = bank_pop_valid[rd_bank_q];
  assign pop_data_o  = bank_pop_data[rd_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      wr_bank_q <= wr_bank_q ^ push_valid_i[0] ^ push_valid_i[1];
      if (pop_valid_o && pop_ready_i) rd_bank_q <= !rd_bank_q;
    end
  end

  `KC_ASSERT(fifo2_lanes_packed_a, push_valid_i[1] |-> push_valid_i[0])
  `KC_ASSERT(fifo2_no_overflow_a, (bank_push_valid & ~bank_push_ready) == '0)
  `KC_ASSERT(
      fifo2_banks_balanced_a,
      (bank_count[0] == bank_count[1]) || (bank_count[0] == bank_count[1] + BankCountW'(1)) || (bank_count[1] == bank_count[0] + BankCountW'(1)))
  `KC_ASSERT(fifo2_bank_turn_a, (bank_count[0] == bank_count[1]) == (wr_bank_q == rd_bank_q))
  `KC_ASSERT(fifo2_read_bank_ahead_a, bank_count[rd_bank_q] >= bank_count[~rd_bank_q])
  `KC_ASSERT(fifo2_pop_stable_a, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o))

endmodule
