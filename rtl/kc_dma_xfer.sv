`include "kc_assert.svh"

module kc_dma_xfer
  import kc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            land_wr_valid_i,
    input  logic           [    FrameW-1:0] land_wr_frame_i,
    input  logic           [FrameBeatW-1:0] land_wr_beat_i,
    input  logic           [     DataW-1:0] land_wr_data_i,
    input  logic                            xfer_req_valid_i,
    input  kc_xfer_req_t                    xfer_req_i,
    output logic                            xfer_req_ready_o,
    output logic                            xfer_done_valid_o,
    output logic           [    FrameW-1:0] xfer_done_frame_o,
    output logic                            xfer_wr_valid_o,
    output kc_slot_wr_t                     xfer_wr_o,
    output logic                            slot_start_valid_o,
    output kc_slot_start_t                  slot_start_o,
    input  logic                            slot_start_ready_i
);

  localparam int unsigned NumRams = 2;
  localparam int unsigned RamDepth = NumFrames * FrameBeats / NumRams;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned RamSelW = $clog2(NumRams);
  localparam int unsigned Lanes = DataW / AW;
  localparam int unsigned MagW = AW - 1;
  localparam int unsigned NumPairs = (MagW + 1) / 2;
  localparam int unsigned HalfOrder = MaxOrder / 2;

  typedef enum logic [1:0] {
    Idle,
    Read,
    Drain,
    Start
  } state_e;

  state_e                                      state_q;
  kc_xfer_req_t                                req_q;
  logic         [   AxiLenW-1:0]               last_beat_q;
  logic         [FrameBeatW-1:0]               rd_beat_q;
  logic         [FrameBeatW-1:0]               rhs_last_q;
  logic                                        rhs_part_q;
  logic                                        a_last;
  logic                                        xfer_accept;
  logic                                        rd_issue;
  logic                                        rd_last;

  // landing buffer
  logic         [   NumRams-1:0]               ram_req;
  logic         [   NumRams-1:0]               ram_we;
  logic         [   NumRams-1:0][RamAddrW-1:0] ram_addr;
  logic         [   NumRams-1:0][   DataW-1:0] ram_rdata;
  logic         [   RamSelW-1:0]               land_ram;
  logic         [   RamSelW-1:0]               rd_ram;
  logic                                        rd_blocked;

  assign land_ram   = land_wr_beat_i[RamSelW-1:0];
  assign rd_ram     = rd_beat_q[RamSelW-1:0];

  // a landing write owns its ram for the cycle, so a read of the same ram slips
  assign rd_blocked = land_wr_valid_i && land_ram == rd_ram;
  assign rd_issue   = state_q == Read && !rd_blocked;
  // a solve jumps from the last beat of A to RhsFrameBeat
  assign a_last     = !rhs_part_q && AxiLenW'(rd_beat_q) == last_beat_q;
  assign rd_last    = rhs_part_q ? rd_beat_q == rhs_last_q : a_last && req_q.opcode != OpSolve;

  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    assign ram_we[r] = land_wr_valid_i && land_ram == RamSelW'(r);
    assign ram_req[r] = ram_we[r] || (rd_issue && rd_ram == RamSelW'(r));
    assign ram_addr[r] = ram_we[r] ?
        {land_wr_frame_i, land_wr_beat_i[FrameBeatW-1:RamSelW]} :
        {req_q.frame, rd_beat_q[FrameBeatW-1:RamSelW]};

    kc_ram_sp #(
        .Depth(RamDepth),
        .Width(DataW)
    ) u_land_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[r]),
        .we_i   (ram_we[r]),
        .addr_i (ram_addr[r]),
        .wdata_i(land_wr_data_i),
        .rdata_o(ram_rdata[r])
    );
  end

  // transfer control
  assign xfer_req_ready_o = state_q == Idle;
  assign xfer_accept      = xfer_req_valid_i && xfer_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= Idle;
      req_q       <= '0;
      last_beat_q <= '0;
      rd_beat_q   <= '0;
      rhs_last_q  <= '0;
      rhs_part_q  <= 1'b0;
    end else begin
      unique case (state_q)
        Idle: begin
          if (xfer_accept) begin
            state_q <= Read;
            req_q <= xfer_req_i;
            last_beat_q <= beats_of_order(xfer_req_i.order) - AxiLenW'(1);
            rd_beat_q <= '0;
            rhs_last_q <= FrameBeatW'(RhsFrameBeat) + FrameBeatW'(xfer_req_i.nrhs) - FrameBeatW'(1);
            rhs_part_q <= 1'b0;
          end
        end
        Read: begin
          if (rd_issue) begin
            rd_beat_q <= rd_beat_q + FrameBeatW'(1);
            if (rd_last) state_q <= Drain;
            if (a_last && req_q.opcode == OpSolve) begin
              rd_beat_q  <= FrameBeatW'(RhsFrameBeat);
              rhs_part_q <= 1'b1;
            end
          end
        end
        Drain:   state_q <= Start;
        Start: begin
          if (slot_start_ready_i) state_q <= Idle;
        end
        default: state_q <= Idle;
      endcase
    end
  end

  // read data stage
  logic                  out_valid_q;
  logic [FrameBeatW-1:0] out_beat_q;
  logic                  rhs_beat;
  logic                  done_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_beat_q   <= '0;
      done_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= rd_issue;
      done_valid_q <= rd_issue && rd_last;
      if (rd_issue) out_beat_q <= rd_beat_q;
    end
  end

  assign rhs_beat = out_beat_q >= FrameBeatW'(RhsFrameBeat);
  assign xfer_done_valid_o = done_valid_q;
  assign xfer_done_frame_o = req_q.frame;

  // triangle unpack
  logic [   Lanes-1:0][AW-1:0] lanes;
  logic [MaxOrder-1:0]         row_live;
  logic [MaxOrder-1:0]         diag_hit;

  assign lanes = ram_rdata[out_beat_q[RamSelW-1:0]];

  for (genvar i = 0; i < MaxOrder; i++) begin : g_row
    assign row_live[i] = req_q.order > OrderW'(i);

    for (genvar k = 0; k < MaxOrder; k++) begin : g_col
      if (k <= i) begin : g_lower
        localparam int unsigned Index = i * (i + 1) / 2 + k;
        localparam int unsigned Lane = Index % Lanes;
        localparam logic [FrameBeatW-1:0] Beat = FrameBeatW'(Index / Lanes);

        assign xfer_wr_o.mask[i][k] = out_beat_q == Beat && row_live[i];
        assign xfer_wr_o.data[i][k] = {{GuardW{lanes[Lane][AW-1]}}, lanes[Lane]};
      end else if (i < HalfOrder && k >= HalfOrder) begin : g_rhs
        // element e of right-hand side r sits in row 2r + e / 8, element 8 + e % 8
        localparam int unsigned Rhs = i / 2;
        localparam int unsigned Elem = (i % 2) * HalfOrder + k - HalfOrder;
        localparam logic [FrameBeatW-1:0] Beat = FrameBeatW'(RhsFrameBeat + Rhs);

        assign xfer_wr_o.mask[i][k] = rhs_beat && out_beat_q == Beat && req_q.order > OrderW'(Elem);
        assign xfer_wr_o.data[i][k] = {{GuardW{lanes[Elem][AW-1]}}, lanes[Elem]};
      end else begin : g_upper
        assign xfer_wr_o.mask[i][k] = 1'b0;
        assign xfer_wr_o.data[i][k] = '0;
      end
    end

    assign diag_hit[i] = xfer_wr_o.mask[i][i];
  end

  assign xfer_wr_valid_o = out_valid_q;
  assign xfer_wr_o.slot  = req_q.slot;

  // diagonal scale
  logic [MagW-1:0] diag_or_q;
  logic [MagW-1:0] beat_or;
  logic [AW-1:0] a00_q;
  logic [ShiftW-1:0] shift;

  // the shift needs only the bit length of the largest diagonal, which equals that of the
  // OR of the positive diagonals, and an OR register avoids a signed compare tree
  always_comb begin
    beat_or = '0;
    for (int i = 0; i < MaxOrder; i++) begin
      if (diag_hit[i] && !xfer_wr_o.data[i][i][AW-1]) begin
        beat_or = beat_or | xfer_wr_o.data[i][i][MagW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_or_q <= '0;
      a00_q     <= '0;
    end else begin
      if (xfer_accept) begin
        diag_or_q <= '0;
      end else if (out_valid_q) begin
        diag_or_q <= diag_or_q | beat_or;
      end
      if (out_valid_q && out_beat_q == '0) a00_q <= lanes[0];
    end
  end

  always_comb begin
    shift = ShiftW'(1);
    for (int p = 0; p < NumPairs; p++) begin
      if (|diag_or_q[2*p+:2]) shift = ShiftW'(p + 1);
    end
  end

  // slot start
  assign slot_start_valid_o  = state_q == Start;
  assign slot_start_o.slot   = req_q.slot;
  assign slot_start_o.tag    = req_q.tag;
  assign slot_start_o.client = req_q.client;
  assign slot_start_o.opcode = req_q.opcode;
  assign slot_start_o.order  = req_q.order;
  assign slot_start_o.afrac  = req_q.afrac;
  assign slot_start_o.nrhs   = req_q.nrhs;
  assign slot_start_o.bfrac  = req_q.bfrac;
  assign slot_start_o.shift  = shift;
  assign slot_start_o.a00    = a00_q;

  `KC_ASSERT_KNOWN(xfer_wr_valid_known_a, xfer_wr_valid_o)
  `KC_ASSERT_KNOWN(xfer_done_valid_known_a, xfer_done_valid_o)
  `KC_ASSERT_KNOWN(slot_start_valid_known_a, slot_start_valid_o)
  `KC_ASSERT(xfer_req_stable_a,
             xfer_req_valid_i && !xfer_req_ready_o |=> xfer_req_valid_i && $stable(xfer_req_i))
  `KC_ASSERT(xfer_req_idle_a, xfer_accept |-> !out_valid_q && !done_valid_q && state_q == Idle)
  `KC_ASSERT(
      xfer_order_range_a,
      xfer_req_valid_i |-> xfer_req_i.order >= OrderW'(1) && xfer_req_i.order <= OrderW'(MaxOrder))
  `KC_ASSERT(slot_start_stable_a,
             slot_start_valid_o && !slot_start_ready_i |=> slot_start_valid_o && $stable
             (slot_start_o))
  `KC_ASSERT(slot_start_after_wr_a, slot_start_valid_o |-> !xfer_wr_valid_o)
  `KC_ASSERT(land_frame_not_read_a,
             land_wr_valid_i && (state_q == Read || out_valid_q) |-> land_wr_frame_i != req_q.frame)
  `KC_ASSERT(ram_one_access_a, ram_we[rd_ram] |-> !rd_issue)

  `KC_ASSERT(
      xfer_rhs_shape_a,
      xfer_req_valid_i && xfer_req_i.opcode == OpSolve |-> xfer_req_i.nrhs != '0 && xfer_req_i.nrhs <= NrhsW'(MaxRhs))
  `KC_ASSERT(xfer_a_below_rhs_a,
             state_q == Read && !rhs_part_q |-> rd_beat_q < FrameBeatW'(RhsFrameBeat))
  `KC_COVER(read_blocked_c, state_q == Read && rd_blocked)
  `KC_COVER(rhs_beat_c, out_valid_q && rhs_beat)
  `KC_COVER(slot_start_stall_c, slot_start_valid_o && !slot_start_ready_i)
  `KC_COVER(shift_max_c, slot_start_valid_o && shift == ShiftW'(NumPairs))

endmodule
