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
    // bank group of an issue pass, and the last pass of its column or step
    input  logic          [   PassW-1:0]             op_pass_i,
    input  logic                                     op_last_i,
    // first line of L, or the right-hand side of a solution
    input  logic          [    IdxW-1:0]             op_index_i,
    // rows of L that are final
    input  logic          [  OrderW-1:0]             op_rows_i,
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
    output logic          [         1:0]             lanes_o,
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
  localparam int unsigned WordBytes = WordW / 8;
  localparam int unsigned WordsPerBeat = DataW / WordW;
  localparam int unsigned ExpW = 8;
  localparam int unsigned ExpLsb = 24;
  localparam int unsigned WordIdxW = $clog2(WordsPerBeat);
  localparam int unsigned WordSelW = $clog2(MaxOrder / WordsPerBeat);
  localparam int unsigned RoundBias = 1 << (GuardW - 1);
  localparam int signed ExpBias = 6;
  localparam int unsigned HalfOrder = MaxOrder / 2;
  localparam int unsigned ElemBytes = AW / 8;
  localparam int unsigned LaneW = $clog2(MaxOrder);
  localparam int unsigned ByteOffW = $clog2(BeatBytes);
  localparam int unsigned ByteCountW = ByteOffW + 1;
  localparam int unsigned TriangleMax = MaxOrder * (MaxOrder + 1);
  localparam int unsigned TriangleW = $clog2(TriangleMax + 1);
  localparam int unsigned NumLines = (TriangleMax + BeatBytes - 1) >> ByteOffW;
  localparam int unsigned MaxLines = 3;
  localparam int unsigned RowCounts = 1 << OrderW;
  localparam int unsigned LineNumW = IdxW + 1;
  localparam int unsigned RemainW = LineNumW + ByteOffW;

  typedef struct packed {
    logic [SlotW-1:0] op_slot;
    logic op_issue;
    kc_step_e op_step;
    logic op_solution;
    logic [IdxW-1:0] op_col;
    logic [PassW-1:0] op_pass;
    logic op_last;
    logic [IdxW-1:0] op_index;
    logic [OrderW-1:0] op_rows;
    logic [1:0] op_beats;
    logic [SlotW-1:0] tail_slot;
    kc_wb_kind_e tail_kind;
  } stage_t;

  typedef struct packed {
    logic [SlotW-1:0] op_slot;
    logic op_solution;
    logic [IdxW-1:0] op_index;
    logic [OrderW-1:0] op_rows;
    logic [1:0] op_beats;
    logic [SlotW-1:0] tail_slot;
    kc_wb_kind_e tail_kind;
  } capture_t;

  typedef logic [MaxOrder-1:0][ElemW-1:0] line_t;

  // bytes of packed L held by the first r rows
  function automatic logic [RowCounts-1:0][TriangleW-1:0] triangle_bytes();
    triangle_bytes = '0;
    for (int rows = 0; rows <= MaxOrder; rows++) begin
      triangle_bytes[rows] = TriangleW'(rows * (rows + 1));
    end
  endfunction

  localparam logic [RowCounts-1:0][TriangleW-1:0] TriangleBytes = triangle_bytes();

  logic read_op_q, data_op_q, push_op_q;
  logic read_tail_q, data_tail_q, push_tail_q;
  stage_t read_q;
  capture_t data_q, push_q;
  line_t [MaxLines-1:0] line_q;
  kc_recip_t [WordsPerBeat-1:0] recip_words_q;
  logic issue_valid_q;
  kc_issue_t issue_q;
  logic [CreditW-1:0] credit_q;
  logic spill_grant_q;
  logic spill_valid_q;
  kc_wb_t spill_q;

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
    read_q.op_pass <= op_pass_i;
    read_q.op_last <= op_last_i;
    read_q.op_index <= op_index_i;
    read_q.op_rows <= op_rows_i;
    read_q.op_beats <= op_beats_i;
    read_q.tail_slot <= tail_slot_i;
    read_q.tail_kind <= tail_kind_i;
    data_q.op_slot <= read_q.op_slot;
    data_q.op_solution <= read_q.op_solution;
    data_q.op_index <= read_q.op_index;
    data_q.op_rows <= read_q.op_rows;
    data_q.op_beats <= read_q.op_beats;
    data_q.tail_slot <= read_q.tail_slot;
    data_q.tail_kind <= read_q.tail_kind;
    push_q <= data_q;
    issue_q.pass <= read_q.op_pass;
    issue_q.last <= read_q.op_last;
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

  // packed triangle by fixed wiring
  line_t [NumLines-1:0] triangle;
  line_t solution;
  line_t [MaxLines-1:0] line_d;

  always_comb begin
    triangle = '0;
    for (int row = 0; row < MaxOrder; row++) begin
      for (int col = 0; col <= row; col++) begin
        int unsigned elem;
        elem = ((row * (row + 1)) >> 1) + col;
        triangle[elem>>LaneW][elem[LaneW-1:0]] = rd_rows_i[row][col];
      end
    end
  end

  // a solution sits in the upper halves of two rows
  always_comb begin
    logic [IdxW-1:0] row;
    row = IdxW'({data_q.op_index, 1'b0});
    for (int lane = 0; lane < HalfOrder; lane++) begin
      solution[lane] = rd_rows_i[row][HalfOrder+lane];
      solution[HalfOrder+lane] = rd_rows_i[row+IdxW'(1)][HalfOrder+lane];
    end
  end

  // line select
  always_comb begin
    for (int slot = 0; slot < MaxLines; slot++) begin
      logic [LineNumW-1:0] number;
      number = LineNumW'(data_q.op_index) + LineNumW'(slot);
      line_d[slot] = (number < LineNumW'(NumLines)) ? triangle[IdxW'(number)] : '0;
    end
    if (data_q.op_solution) line_d[0] = solution;
  end

  // captured lines and reciprocal words
  always_ff @(posedge clk_i) begin
    if (data_op_q && (data_q.op_beats != '0)) line_q <= line_d;
    if (data_tail_q && (data_q.tail_kind != WbEnd)) begin
      for (int word = 0; word < WordsPerBeat; word++) begin
        recip_words_q[word] <= recip_rd_i[{data_q.tail_kind==WbRecipHi, WordIdxW'(word)}];
      end
    end
  end

  // line beats
  kc_wb_t [MaxLines-1:0] line_beat;
  kc_wb_t tail_beat;
  logic line_clip;
  logic [SlotW-1:0] op_slot, tail_slot;

  assign op_slot   = push_q.op_slot;
  assign tail_slot = push_q.tail_slot;

  always_comb begin
    line_clip = 1'b0;
    for (int slot = 0; slot < MaxLines; slot++) begin
      logic [LineNumW-1:0] number;
      logic [RemainW-1:0] remain;
      logic [ByteCountW-1:0] count;
      logic [MaxOrder-1:0][AW-1:0] lanes;
      logic [AW:0] converted;
      logic live;
      number = LineNumW'(push_q.op_index) + LineNumW'(slot);
      remain = RemainW'(TriangleBytes[push_q.op_rows]) - {number, ByteOffW'(0)};
      count  = (remain >= RemainW'(BeatBytes)) ? ByteCountW'(BeatBytes) : remain[ByteCountW-1:0];
      if (push_q.op_solution) count = ByteCountW'({slot_order_i[op_slot], 1'b0});
      for (int lane = 0; lane < MaxOrder; lane++) begin
        converted = to_int16(line_q[slot][lane]);
        live = ByteCountW'(lane * ElemBytes) < count;
        lanes[lane] = live ? converted[AW-1:0] : '0;
        line_clip |= converted[AW] && live && (2'(slot) < push_q.op_beats);
      end
      line_beat[slot].tag   = slot_tag_i[op_slot];
      line_beat[slot].kind  = push_q.op_solution ? WbSolution : WbLine;
      line_beat[slot].index = IdxW'(number);
      line_beat[slot].bytes = count;
      line_beat[slot].order = slot_order_i[op_slot];
      line_beat[slot].data  = lanes;
    end
  end

  // reciprocal and end beats
  always_comb begin
    logic [WordsPerBeat-1:0][WordW-1:0] words;
    logic signed [ExpW-1:0] exponent;
    logic [WordSelW-1:0] half;
    logic [OrderW-1:0] left;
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
    left = slot_order_i[tail_slot] - OrderW'({half, WordIdxW'(0)});
    tail_beat.tag = slot_tag_i[tail_slot];
    tail_beat.kind = push_q.tail_kind;
    tail_beat.index = '0;
    tail_beat.bytes = (left >= OrderW'(WordsPerBeat)) ? ByteCountW'(BeatBytes) :
        ByteCountW'(left) * ByteCountW'(WordBytes);
    tail_beat.order = slot_order_i[tail_slot];
    tail_beat.data = words;
    if (push_q.tail_kind == WbEnd) begin
      tail_beat.bytes = '0;
      tail_beat.data  = '0;
    end
  end

  // the spilled line goes first, then the lines of this read, then the tail beat
  logic op_push;
  logic [1:0] push_valid;
  logic [1:0][$bits(kc_wb_t)-1:0] push_data;

  assign op_push = push_op_q && (push_q.op_beats != '0);

  always_comb begin
    push_valid   = '0;
    push_data[0] = line_beat[0];
    push_data[1] = line_beat[1];
    if (spill_valid_q) begin
      push_valid[0] = 1'b1;
      push_data[0]  = spill_q;
      if (op_push) begin
        push_valid[1] = 1'b1;
        push_data[1]  = line_beat[0];
      end else if (push_tail_q) begin
        push_valid[1] = 1'b1;
        push_data[1]  = tail_beat;
      end
    end else if (op_push) begin
      push_valid[0] = 1'b1;
      if (push_q.op_beats != 2'd1) begin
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

  // a three-line read has only two push lanes, so its last line waits one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_grant_q <= 1'b0;
      spill_valid_q <= 1'b0;
    end else begin
      spill_grant_q <= op_valid_i && (op_beats_i == 2'd3);
      spill_valid_q <= op_push && (push_q.op_beats == 2'd3);
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_push) spill_q <= line_beat[2];
  end

  // the grant after a three-line read leaves one lane for that line
  assign lanes_o = spill_grant_q ? 2'd1 : 2'd2;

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

  assign row_sat_valid_o = op_push && line_clip;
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

`ifndef SYNTHESIS
  logic [2:0] chk_grant_lanes, chk_push_lanes;
  logic [RemainW-1:0] chk_first_end, chk_last_start;

  assign chk_grant_lanes = (op_valid_i ? ((op_beats_i == 2'd3) ? 3'd2 : 3'(op_beats_i)) : 3'd0) +
      3'(tail_valid_i);
  assign chk_push_lanes = 3'(spill_valid_q) +
      (op_push ? ((push_q.op_beats == 2'd1) ? 3'd1 : 3'd2) : 3'd0) + 3'(push_tail_q);
  assign chk_first_end = {LineNumW'(op_index_i) + LineNumW'(1), ByteOffW'(0)};
  assign chk_last_start = {
    LineNumW'(op_index_i) + LineNumW'(op_beats_i) - LineNumW'(1), ByteOffW'(0)
  };
`endif

  `KC_ASSERT(cap_room_a,
             (op_valid_i ? CreditW'(op_beats_i) : '0) + CreditW'(tail_valid_i) <= credit_q)
  `KC_ASSERT(cap_credit_range_a, credit_q <= CreditW'(WbDepth))
  `KC_ASSERT(cap_grant_lanes_a, chk_grant_lanes <= 3'(lanes_o))
  `KC_ASSERT(cap_push_lanes_a, chk_push_lanes <= 3'd2)
  `KC_ASSERT(cap_issue_one_line_a, op_valid_i && op_issue_i |-> op_beats_i <= 2'd1)
  `KC_ASSERT(
      cap_issue_full_line_a,
      op_valid_i && op_issue_i && op_beats_i != '0 |-> chk_first_end <= RemainW'(TriangleBytes[op_rows_i]))
  `KC_ASSERT(
      cap_last_line_live_a,
      op_valid_i && !op_solution_i && op_beats_i != '0 |-> chk_last_start < RemainW'(TriangleBytes[op_rows_i]))
  `KC_ASSERT(cap_tail_kind_a, tail_valid_i |-> tail_kind_i != WbLine && tail_kind_i != WbSolution)
  `KC_ASSERT(cap_solution_one_beat_a,
             op_valid_i && op_solution_i |-> op_beats_i == 2'd1 && !op_issue_i)
  `KC_ASSERT(cap_solution_rhs_a, op_valid_i && op_solution_i |-> op_index_i < IdxW'(MaxRhs))
  `KC_COVER(cap_solution_beat_c, wb_valid_o && wb_ready_i && wb_o.kind == WbSolution)
  `KC_COVER(cap_partial_line_c,
            wb_valid_o && wb_ready_i && wb_o.kind == WbLine && wb_o.bytes != ByteCountW'(BeatBytes))
  `KC_COVER(cap_spill_shared_c, spill_valid_q && push_valid == 2'b11)
  `KC_ASSERT(wb_valid_hold_a, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o))
  `KC_ASSERT_KNOWN(wb_valid_known_a, wb_valid_o)
  `KC_ASSERT(wb_payload_known_a, wb_valid_o |-> !$isunknown(wb_o))
  `KC_ASSERT(
      wb_bytes_range_a,
      wb_valid_o && wb_o.kind != WbEnd |-> wb_o.bytes != '0 && wb_o.bytes <= ByteCountW'(BeatBytes))
  `KC_ASSERT_KNOWN(rd_valid_known_a, rd_valid_o)
  `KC_ASSERT_KNOWN(recip_rd_valid_known_a, recip_rd_valid_o)
  `KC_COVER(cap_three_beats_c, push_valid == 2'b11)

endmodule
