`include "kc_assert.svh"

module kc_qr_dma_land
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          bind_valid_i,
    input  kc_qr_bind_t                   bind_i,
    input  logic          [QrPipeDepth:1] pipe_valid_i,
    // only the op, slot and entry up to the landing read are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_issue_t  [QrPipeDepth:1] pipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // row beats from the read side
    input  logic                          row_valid_i,
    input  logic          [    SlotW-1:0] row_slot_i,
    input  logic          [QrRowIdxW-1:0] row_index_i,
    input  logic          [    DataW-1:0] row_data_i,
    output logic                          rready_o,
    output logic                          skid_valid_o,
    output logic          [    SlotW-1:0] skid_slot_o,
    // landing reads of moves
    output logic                          move_valid_o,
    output logic          [    SlotW-1:0] move_slot_o,
    output logic          [ QrEntryW-1:0] move_entry_o,
    output logic                          landed_valid_o,
    output kc_qr_landed_t                 landed_o,
    output logic          [    DataW-1:0] land_data_o
);

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrEntryW-1:0] entry;
  } place_t;

  function automatic logic [QrMaxCols-1:0] nonzero_of(input logic [DataW-1:0] data,
                                                      input logic [QrColsW-1:0] cols);
    logic [QrMaxCols-1:0] nonzero;
    for (int k = 0; k < QrMaxCols; k++) begin
      nonzero[k] = (QrColsW'(k) < cols) && (data[k*AW+:AW] != '0);
    end
    return nonzero;
  endfunction

  function automatic logic reads_land(input kc_qr_op_e op);
    return (op == QrMove) || (op == QrZeroRow);
  endfunction

  // move reads at the landing read stage of the issue pipe
  logic   port_read;
  place_t read_place;

  assign port_read = pipe_valid_i[QrLandReadAt] && reads_land(pipe_i[QrLandReadAt].op);
  assign read_place = '{slot: pipe_i[QrLandReadAt].slot, entry: pipe_i[QrLandReadAt].entry};
  assign move_valid_o = port_read;
  assign move_slot_o = read_place.slot;
  assign move_entry_o = read_place.entry;

  // slot widths for the nonzero flags
  logic [NumSlots-1:0][QrColsW-1:0] cols_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_q <= '0;
    end else if (bind_valid_i) begin
      cols_q[bind_i.slot] <= bind_i.cols;
    end
  end

  // skid buffer
  logic skid_valid_q;
  place_t skid_place_q;
  logic [DataW-1:0] skid_data_q;
  logic skid_load;
  logic skid_write;
  logic skid_valid_d;
  logic rready_q;

  assign skid_load = row_valid_i && port_read;
  assign skid_write = skid_valid_q && !port_read;
  assign skid_valid_d = skid_load || (skid_valid_q && port_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      rready_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      rready_q <= !skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_place_q <= '{slot: row_slot_i, entry: row_index_i[QrEntryW-1:0]};
      skid_data_q  <= row_data_i;
    end
  end

  assign rready_o = rready_q;
  assign skid_valid_o = skid_valid_q;
  assign skid_slot_o = skid_place_q.slot;

  // landing port, the move read first
  logic port_write;
  place_t write_place;
  logic [DataW-1:0] write_data;
  logic [DataW-1:0] read_data;

  assign port_write = skid_write || (row_valid_i && !port_read);
  assign write_place = skid_valid_q ? skid_place_q : '{
          slot: row_slot_i,
          entry: row_index_i[QrEntryW-1:0]
      };
  assign write_data = skid_valid_q ? skid_data_q : row_data_i;

  kc_ram_sp #(
      .Depth(QrLandDepth),
      .Width(DataW)
  ) u_landing (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (port_read || port_write),
      .we_i   (!port_read),
      .addr_i (port_read ? QrLandAddrW'(read_place) : QrLandAddrW'(write_place)),
      .wdata_i(write_data),
      .rdata_o(read_data)
  );

  assign land_data_o = read_data;

  // landed rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_valid_o <= 1'b0;
      landed_o <= '0;
    end else begin
      landed_valid_o <= port_write;
      landed_o <= '{
          slot: write_place.slot,
          entry: write_place.entry,
          nonzero: nonzero_of(write_data, cols_q[write_place.slot])
      };
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
      bind_i.tag,
      bind_i.client,
      bind_i.opcode,
      bind_i.rows,
      bind_i.epsilon,
      bind_i.a_addr,
      bind_i.r_addr,
      bind_i.x_addr,
      row_index_i[QrRowIdxW-1:QrEntryW]
  };

`ifndef SYNTHESIS
  // entries that hold a row not yet moved
  logic [QrLandDepth-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int a = 0; a < QrLandDepth; a++) begin
        if (bind_valid_i && bind_i.slot == SlotW'(a / QrLandEntries)) begin
          held_q[a] <= 1'b0;
        end else if (port_write && QrLandAddrW'(write_place) == QrLandAddrW'(a)) begin
          held_q[a] <= 1'b1;
        end else if (port_read && QrLandAddrW'(read_place) == QrLandAddrW'(a)) begin
          held_q[a] <= 1'b0;
        end
      end
    end
  end

  `KC_ASSERT_KNOWN(rready_known_a, rready_o)
  `KC_ASSERT_KNOWN(landed_valid_known_a, landed_valid_o)
  `KC_ASSERT_KNOWN(move_valid_known_a, move_valid_o)
  `KC_ASSERT(port_one_request_a, !(port_read && port_write))
  `KC_ASSERT(skid_not_overwritten_a, row_valid_i |-> !skid_valid_q)
  `KC_ASSERT(rready_skid_a, skid_valid_q |-> !rready_o)
  `KC_ASSERT(rready_low_only_skid_a, !rready_o && !skid_valid_q |-> $past(!rst_ni))
  `KC_ASSERT(write_entry_free_a, port_write |-> !held_q[QrLandAddrW'(write_place)])
  `KC_ASSERT(read_entry_held_a, port_read |-> held_q[QrLandAddrW'(read_place)])

  // entries written into the ram and not yet read by their move
  logic [QrLandDepth-1:0] landed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= '0;
    end else begin
      if (port_write) landed_q[QrLandAddrW'(write_place)] <= 1'b1;
      if (port_read) landed_q[QrLandAddrW'(read_place)] <= 1'b0;
    end
  end

  // A move is reserved from its issue to its read at I+20, and its row lands before the issue,
  // so the flag is checked at every stage of the reservation.
  logic [QrLandReadAt:1] reserved, reserved_landed;

  always_comb begin
    for (int stage = 1; stage <= QrLandReadAt; stage++) begin
      reserved[stage] = pipe_valid_i[stage] && reads_land(pipe_i[stage].op);
      reserved_landed[stage] = landed_q[QrLandAddrW'({pipe_i[stage].slot, pipe_i[stage].entry})];
    end
  end

  `KC_ASSERT(move_reads_landed_a, (reserved & ~reserved_landed) == '0)

  // beats that meet a move read, or wait in the skid behind one
  logic move_meets_beat;
  assign move_meets_beat = port_read && (row_valid_i || skid_valid_q);

  `KC_COVER(skid_loaded_c, skid_load)
  `KC_COVER(skid_waits_c, skid_valid_q && port_read)
  `KC_COVER(moves_back_to_back_c, port_read && reserved[QrLandReadAt-1])
  `KC_COVER(skid_four_moves_c,
            move_meets_beat ##1 move_meets_beat ##1 move_meets_beat ##1 move_meets_beat)
`endif

endmodule
