`include "kc_assert.svh"

module kc_seq_capture
  import kc_pkg::*;
#(
    parameter  int unsigned WbDepth = 16,
    localparam int unsigned CreditW = $clog2(WbDepth + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // read-port operation chosen this cycle
    input  logic                                     op_valid_i,
    input  logic          [   SlotW-1:0]             op_slot_i,
    input  logic                                     op_issue_i,
    input  kc_step_e                                 op_step_i,
    input  logic                                     op_solution_i,
    input  logic          [    IdxW-1:0]             op_col_i,
    input  logic          [    IdxW-1:0]             op_row_i,
    input  logic          [         1:0]             op_beats_i,
    // reciprocal or end beat chosen this cycle
    input  logic                                     tail_valid_i,
    input  logic          [   SlotW-1:0]             tail_slot_i,
    input  kc_wb_kind_e                              tail_kind_i,
    // slot attributes
    input  logic          [NumSlots-1:0][  TagW-1:0] slot_tag_i,
    input  logic          [NumSlots-1:0][OrderW-1:0] slot_order_i,
    input  logic          [NumSlots-1:0][ShiftW-1:0] slot_shift_i,
    input  logic          [NumSlots-1:0][ FracW-1:0] slot_afrac_i,
    input  logic          [NumSlots-1:0][ NrhsW-1:0] slot_nrhs_i,
    output logic          [ CreditW-1:0]             credit_o,
    // slot store and reciprocal store reads
    output logic                                     rd_valid_o,
    output logic          [   SlotW-1:0]             rd_slot_o,
    input  kc_slot_rows_t                            rd_rows_i,
    output logic                                     issue_valid_o,
    output kc_issue_t                                issue_o,
    output logic                                     recip_rd_valid_o,
    output logic          [   SlotW-1:0]             recip_rd_slot_o,
    input  kc_recip_t     [MaxOrder-1:0]             recip_rd_i,
    // writeback
    output logic                                     wb_valid_o,
    output kc_wb_t                                   wb_o,
    input  logic                                     wb_ready_i,
    // results back to the slot state
    output logic                                     row_sat_valid_o,
    output logic          [   SlotW-1:0]             row_sat_slot_o,
    output logic                                     end_valid_o,
    output logic          [   SlotW-1:0]             end_slot_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned WordsPerBeat = DataW / WordW;
  localparam int unsigned ExpW = 8;
  localparam int unsigned ExpLsb = 24;
  localparam int unsigned WordIdxW = $clog2(WordsPerBeat);
  localparam int unsigned WordSelW = $clog2(MaxOrder / WordsPerBeat);
  localparam int unsigned RoundBias = 1 << (GuardW - 1);
  localparam int signed ExpBias = 6;
  localparam int unsigned HalfOrder = MaxOrder / 2;

  typedef struct packed {
    logic [SlotW-1:0] op_slot;
    logic op_issue;
    kc_step_e op_step;
    logic op_solution;
    logic [IdxW-1:0] op_col;
    logic [IdxW-1:0] op_row;
    logic [1:0] op_beats;
    logic [SlotW-1:0] tail_slot;
    kc_wb_kind_e tail_kind;
  } stage_t;

  typedef struct packed {
    logic [SlotW-1:0] op_slot;
    logic op_solution;
    logic [IdxW-1:0] op_row;
    logic [1:0] op_beats;
    logic [SlotW-1:0] tail_slot;
    kc_wb_kind_e tail_kind;
  } capture_t;

  typedef logic [MaxOrder-1:0][ElemW-1:0] row_t;

  logic read_op_q, data_op_q, push_op_q;
  logic read_tail_q, data_tail_q, push_tail_q;
  stage_t read_q;
  capture_t data_q, push_q;
  row_t first_row_q, second_row_q;
  kc_recip_t [WordsPerBeat-1:0] recip_words_q;
  logic issue_valid_q;
  kc_issue_t issue_q;
  logic [CreditW-1:0] credit_q;

  function automatic logic [AW:0] to_int16(input logic [ElemW-1:0] value);
    logic signed [ElemW:0] biased;
    logic signed [ElemW-GuardW:0] shifted;
    logic clip;
    biased = $signed({value[ElemW-1], value}) + (ElemW + 1)'(RoundBias);
    shifted = (ElemW - GuardW + 1)'(biased >>> GuardW);
    clip = shifted[AW] != shifted[AW-1];
    if (!clip) return {1'b0, shifted[AW-1:0]};
    return {1'b1, shifted[AW], {(AW - 1) {!shifted[AW]}}};
  endfunction

  // pipeline valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_op_q <= 1'b0;
      data_op_q <= 1'b0;
      push_op_q <= 1'b0;
      read_tail_q <= 1'b0;
      data_tail_q <= 1'b0;
      push_tail_q <= 1'b0;
      issue_valid_q <= 1'b0;
    end else begin
      read_op_q <= op_valid_i;
      data_op_q <= read_op_q;
      push_op_q <= data_op_q;
      read_tail_q <= tail_valid_i;
      data_tail_q <= read_tail_q;
      push_tail_q <= data_tail_q;
      issue_valid_q <= read_op_q && read_q.op_issue;
    end
  end

  // pipeline payload
  always_ff @(posedge clk_i) begin
    read_q.op_slot <= op_slot_i;
    read_q.op_issue <= op_issue_i;
    read_q.op_step <= op_step_i;
    read_q.op_solution <= op_solution_i;
    read_q.op_col <= op_col_i;
    read_q.op_row <= op_row_i;
    read_q.op_beats <= op_beats_i;
    read_q.tail_slot <= tail_slot_i;
    read_q.tail_kind <= tail_kind_i;
    data_q.op_slot <= read_q.op_slot;
    data_q.op_solution <= read_q.op_solution;
    data_q.op_row <= read_q.op_row;
    data_q.op_beats <= read_q.op_beats;
    data_q.tail_slot <= read_q.tail_slot;
    data_q.tail_kind <= read_q.tail_kind;
    push_q <= data_q;
    issue_q.step <= read_q.op_step;
    issue_q.nrhs <= slot_nrhs_i[read_q.op_slot];
    issue_q.slot <= read_q.op_slot;
    issue_q.col <= read_q.op_col;
    issue_q.order <= slot_order_i[read_q.op_slot];
    issue_q.shift <= slot_shift_i[read_q.op_slot];
  end

  assign rd_valid_o = read_op_q;
  assign rd_slot_o = read_q.op_slot;
  assign recip_rd_valid_o = read_tail_q && (read_q.tail_kind != WbEnd);
  assign recip_rd_slot_o = read_q.tail_slot;
  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;

  // captured rows and reciprocal words
  always_ff @(posedge clk_i) begin
    if (data_op_q) begin
      first_row_q  <= rd_rows_i[data_q.op_row];
      second_row_q <= rd_rows_i[data_q.op_row+IdxW'(1)];
    end
    if (data_tail_q && (data_q.tail_kind != WbEnd)) begin
      for (int word = 0; word < WordsPerBeat; word++) begin
        recip_words_q[word] <= recip_rd_i[{data_q.tail_kind==WbRecipHi, WordIdxW'(word)}];
      end
    end
  end

  // beats into the queue
  logic [1:0] push_valid;
  logic [1:0][$bits(kc_wb_t)-1:0] push_data;
  kc_wb_t first_beat, second_beat, tail_beat;
  logic first_clip, second_clip;
  logic [SlotW-1:0] op_slot, tail_slot;
  logic [IdxW-1:0] second_row;

  assign op_slot = push_q.op_slot;
  assign tail_slot = push_q.tail_slot;
  assign second_row = push_q.op_row + IdxW'(1);

  always_comb begin
    logic [MaxOrder-1:0][AW-1:0] first_lanes, second_lanes;
    logic [AW:0] converted;
    first_clip  = 1'b0;
    second_clip = 1'b0;
    for (int lane = 0; lane < MaxOrder; lane++) begin
      logic live;
      if (push_q.op_solution) begin
        // a solution sits in the upper halves of two rows
        converted = to_int16((lane < HalfOrder) ? first_row_q[HalfOrder+lane] : second_row_q[lane]);
        live = OrderW'(lane) < slot_order_i[op_slot];
      end else begin
        converted = to_int16(first_row_q[lane]);
        live = IdxW'(lane) <= push_q.op_row;
      end
      first_lanes[lane] = live ? converted[AW-1:0] : '0;
      first_clip |= converted[AW] && live;
      converted = to_int16(second_row_q[lane]);
      second_lanes[lane] = (IdxW'(lane) <= second_row) ? converted[AW-1:0] : '0;
      second_clip |= converted[AW] && (IdxW'(lane) <= second_row) && (push_q.op_beats == 2'd2);
    end
    first_beat.tag = slot_tag_i[op_slot];
    first_beat.kind = push_q.op_solution ? WbSolution : WbRow;
    first_beat.row = push_q.op_solution ? (push_q.op_row >> 1) : push_q.op_row;
    first_beat.order = slot_order_i[op_slot];
    first_beat.data = first_lanes;
    second_beat = first_beat;
    second_beat.row = second_row;
    second_beat.data = second_lanes;
  end

  always_comb begin
    logic [WordsPerBeat-1:0][WordW-1:0] words;
    logic signed [ExpW-1:0] exponent;
    logic [WordSelW-1:0] half;
    half = WordSelW'(push_q.tail_kind == WbRecipHi);
    for (int word = 0; word < WordsPerBeat; word++) begin
      exponent = ExpW'(slot_afrac_i[tail_slot] >> 1) - ExpW'(slot_shift_i[tail_slot]) -
          ExpW'($signed(recip_words_q[word].half_exp)) - ExpW'(ExpBias);
      words[word] = '0;
      if (OrderW'({half, WordIdxW'(word)}) < slot_order_i[tail_slot]) begin
        words[word][ExpLsb+:ExpW] = exponent;
        words[word][RecipW-1:0]   = recip_words_q[word].recip;
      end
    end
    tail_beat.tag   = slot_tag_i[tail_slot];
    tail_beat.kind  = push_q.tail_kind;
    tail_beat.row   = '0;
    tail_beat.order = slot_order_i[tail_slot];
    tail_beat.data  = (push_q.tail_kind == WbEnd) ? '0 : words;
  end

  // row beats first, then the tail beat, lanes packed from lane 0
  always_comb begin
    logic op_push;
    op_push = push_op_q && (push_q.op_beats != '0);
    push_valid = '0;
    push_data[0] = first_beat;
    push_data[1] = second_beat;
    if (op_push) begin
      push_valid[0] = 1'b1;
      if (push_q.op_beats == 2'd2) begin
        push_valid[1] = 1'b1;
      end else if (push_tail_q) begin
        push_valid[1] = 1'b1;
        push_data[1]  = tail_beat;
      end
    end else if (push_tail_q) begin
      push_valid[0] = 1'b1;
      push_data[0]  = tail_beat;
    end
  end

  kc_seq_fifo2 #(
      .Width($bits(kc_wb_t)),
      .Depth(WbDepth)
  ) u_wb_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_data_i (push_data),
      .pop_valid_o (wb_valid_o),
      .pop_ready_i (wb_ready_i),
      .pop_data_o  (wb_o)
  );

  assign row_sat_valid_o = push_op_q && (push_q.op_beats != '0) && (first_clip || second_clip);
  assign row_sat_slot_o = op_slot;
  assign end_valid_o = push_tail_q && (push_q.tail_kind == WbEnd);
  assign end_slot_o = tail_slot;

  // queue room, taken when an operation is chosen and given back on every pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(WbDepth);
    end else begin
      credit_q <= credit_q - (op_valid_i ? CreditW'(op_beats_i) : '0) -
          CreditW'(tail_valid_i) + CreditW'(wb_valid_o && wb_ready_i);
    end
  end

  assign credit_o = credit_q;

  `KC_ASSERT(cap_room_a,
             (op_valid_i ? CreditW'(op_beats_i) : '0) + CreditW'(tail_valid_i) <= credit_q)
  `KC_ASSERT(cap_credit_range_a, credit_q <= CreditW'(WbDepth))
  `KC_ASSERT(cap_op_beats_a, op_valid_i |-> op_beats_i <= 2'd2)
  `KC_ASSERT(cap_lanes_a, !(push_op_q && push_q.op_beats == 2'd2 && push_tail_q))
  `KC_ASSERT(cap_tail_kind_a, tail_valid_i |-> tail_kind_i != WbRow && tail_kind_i != WbSolution)
  `KC_ASSERT(cap_solution_one_beat_a,
             op_valid_i && op_solution_i |-> op_beats_i == 2'd1 && !op_issue_i)
  `KC_ASSERT(cap_solution_row_a,
             op_valid_i && op_solution_i |-> !op_row_i[0] && op_row_i < IdxW'(2 * MaxRhs))
  `KC_COVER(cap_solution_beat_c, wb_valid_o && wb_ready_i && wb_o.kind == WbSolution)
  `KC_ASSERT(wb_valid_hold_a, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o))
  `KC_ASSERT_KNOWN(wb_valid_known_a, wb_valid_o)
  `KC_ASSERT(wb_payload_known_a, wb_valid_o |-> !$isunknown(wb_o))
  `KC_ASSERT_KNOWN(rd_valid_known_a, rd_valid_o)
  `KC_ASSERT_KNOWN(recip_rd_valid_known_a, recip_rd_valid_o)
  `KC_COVER(cap_three_beats_c, push_valid == 2'b11)

endmodule
