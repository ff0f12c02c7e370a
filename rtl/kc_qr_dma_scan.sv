`include "kc_assert.svh"

module kc_qr_dma_scan
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    bind_valid_i,
    input  kc_qr_bind_t             bind_i,
    input  logic                    sum_valid_i,
    input  logic        [SlotW-1:0] sum_slot_i,
    input  logic        [DataW-1:0] sum_data_i,
    output logic                    scan_valid_o,
    output kc_qr_scan_t             scan_o
);

  localparam int unsigned SquareW = 2 * AW - 1;

  typedef logic signed [AW-1:0] element_t;

  function automatic element_t element_of(input logic [DataW-1:0] data, input int unsigned k);
    return data[k*AW+:AW];
  endfunction

  // slot shapes
  logic [NumSlots-1:0][QrRowsW-1:0] rows_q;
  logic [NumSlots-1:0][QrColsW-1:0] cols_q;
  logic [NumSlots-1:0][QrRowsW-1:0] count_q;

  // masked elements
  logic in_valid_q;
  logic [SlotW-1:0] in_slot_q;
  element_t [QrElems-1:0] in_elem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= sum_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_i) begin
      in_slot_q <= sum_slot_i;
      for (int k = 0; k < QrMaxCols; k++) begin
        in_elem_q[k] <= (QrColsW'(k) < cols_q[sum_slot_i]) ? element_of(sum_data_i, k) : '0;
      end
      in_elem_q[QrBElem] <= element_of(sum_data_i, QrBElemOut);
    end
  end

  // squares
  logic square_valid_q;
  logic [SlotW-1:0] square_slot_q;
  logic [QrElems-1:0][SquareW-1:0] square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      square_slot_q <= in_slot_q;
      for (int k = 0; k < QrElems; k++) begin
        square_q[k] <= SquareW'(in_elem_q[k] * in_elem_q[k]);
      end
    end
  end

  // column sums, one array per column to keep each under 4,096 bits
  logic [QrElems-1:0][QrSumW-1:0] sum_next;
  logic [QrElems-1:0][QrSumW-1:0] sum_read;
  logic sum_final;
  logic [SlotW-1:0] final_slot_q;

  for (genvar k = 0; k < QrElems; k++) begin : g_column
    logic [NumSlots-1:0][QrSumW-1:0] sum_q;

    assign sum_next[k] = sum_q[square_slot_q] + QrSumW'(square_q[k]);
    assign sum_read[k] = sum_q[final_slot_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_q <= '0;
      end else begin
        for (int s = 0; s < NumSlots; s++) begin
          if (bind_valid_i && bind_i.slot == SlotW'(s)) begin
            sum_q[s] <= '0;
          end else if (square_valid_q && square_slot_q == SlotW'(s)) begin
            sum_q[s] <= sum_next[k];
          end
        end
      end
    end
  end

  assign sum_final = square_valid_q &&
      (count_q[square_slot_q] + QrRowsW'(1) == rows_q[square_slot_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q  <= '0;
      cols_q  <= '0;
      count_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (bind_valid_i && bind_i.slot == SlotW'(s)) begin
          rows_q[s]  <= bind_i.rows;
          cols_q[s]  <= bind_i.cols;
          count_q[s] <= '0;
        end else if (square_valid_q && square_slot_q == SlotW'(s)) begin
          count_q[s] <= count_q[s] + QrRowsW'(1);
        end
      end
    end
  end

  // the bit length of the largest sum is the bit length of their or, so no compare tree is
  // needed. the or is taken a cycle after the last addition, from the stored sums.
  logic final_valid_q;
  logic [QrSumW-1:0] sum_bits;
  logic top_valid_q;
  logic [SlotW-1:0] top_slot_q;
  logic [QrSumW-1:0] top_bits_q;

  always_comb begin
    sum_bits = '0;
    for (int k = 0; k < QrElems; k++) begin
      sum_bits = sum_bits | sum_read[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
      top_valid_q   <= 1'b0;
    end else begin
      final_valid_q <= sum_final;
      top_valid_q   <= final_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_final) begin
      final_slot_q <= square_slot_q;
    end
    if (final_valid_q) begin
      top_slot_q <= final_slot_q;
      top_bits_q <= sum_bits;
    end
  end

  // shift of the problem
  logic [ QrRowsW-1:0] half_room;
  logic [QrShiftW-1:0] shift;

  assign half_room = QrRowsW'((QrNormLimitW - 32'(bit_length(QrLengthInW'(top_bits_q)))) >> 1);
  assign shift = (half_room > QrRowsW'(QrMaxShift)) ? QrShiftW'(QrMaxShift) : QrShiftW'(half_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_o <= 1'b0;
      scan_o <= '0;
    end else begin
      scan_valid_o <= top_valid_q;
      scan_o <= '{slot: top_slot_q, shift: shift};
    end
  end

  logic unused_bind;
  assign unused_bind = ^{
      bind_i.tag,
      bind_i.client,
      bind_i.opcode,
      bind_i.epsilon,
      bind_i.a_addr,
      bind_i.r_addr,
      bind_i.x_addr
  };

  `KC_ASSERT_KNOWN(scan_valid_known_a, scan_valid_o)
  `KC_ASSERT(sum_not_past_rows_a, square_valid_q |-> count_q[square_slot_q] < rows_q[square_slot_q])
  `KC_ASSERT(
      bind_not_summing_a,
      bind_valid_i |-> !(in_valid_q && in_slot_q == bind_i.slot) && !(square_valid_q && square_slot_q == bind_i.slot) && !(final_valid_q && final_slot_q == bind_i.slot))
  `KC_ASSERT(final_alone_a, final_valid_q |-> !(square_valid_q && square_slot_q == final_slot_q))
  `KC_ASSERT(sum_no_overflow_a, square_valid_q |-> sum_next[QrBElem] >= QrSumW'(square_q[QrBElem]))
  `KC_ASSERT(shift_range_a, scan_valid_o |-> scan_o.shift <= QrShiftW'(QrMaxShift))

  // the sums stay below 2^37, so the smallest shift that can occur is 7
  `KC_COVER(shift_smallest_c,
            scan_valid_o && scan_o.shift == QrShiftW'((QrNormLimitW - QrSumW) >> 1))
  `KC_COVER(shift_max_c, scan_valid_o && scan_o.shift == QrShiftW'(QrMaxShift))
  `KC_COVER(sums_back_to_back_c, square_valid_q && in_valid_q && in_slot_q == square_slot_q)

endmodule
