`include "kc_assert.svh"

module kc_regs
  import kc_pkg::*;
#(
    parameter int unsigned PayloadW = CholPayloadW,
    parameter logic [ApbDataW-1:0] BlockId = BlockIdValue,
    // only the default ConfigValue reads these two
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NumDotUnits = NumDot,
    localparam int unsigned ConfigFieldW = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter logic [ApbDataW-1:0] ConfigValue = {
      ConfigFieldW'(NumClients),
      ConfigFieldW'(NumTags),
      ConfigFieldW'(NumDotUnits),
      ConfigFieldW'(NumSlots)
    },
    localparam int unsigned EntryW = DescHeadW + PayloadW
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [7:0] inst_id_i,

    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    // only the privileged flag is decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output kc_client_cfg_t [NumClients-1:0] cfg_o,

    output logic                             desc_rd_req_valid_o,
    output kc_desc_rd_req_t                  desc_rd_req_o,
    input  logic                             desc_rd_req_ready_i,
    input  logic            [NumClients-1:0] desc_rd_drop_i,

    input logic             desc_rd_beat_valid_i,
    input kc_desc_rd_beat_t desc_rd_beat_i,

    output logic           [DescBeatW-1:0] parse_beat_o,
    input  kc_desc_check_t                 parse_check_i,
    input  logic           [ PayloadW-1:0] parse_payload_i,

    output logic [NumClients-1:0]             desc_valid_o,
    output logic [NumClients-1:0][EntryW-1:0] desc_o,
    input  logic [NumClients-1:0]             desc_pop_i,

    input logic        rec_ack_valid_i,
    input kc_rec_ack_t rec_ack_i,

    input logic [NumClients-1:0] client_busy_i,
    input logic [NumClients-1:0] rec_pending_i,

    output logic [NumClients-1:0] irq_o
);

  localparam int unsigned OffsetW = $clog2(ClientStride);
  localparam int unsigned LenW = $clog2(MaxBurst);
  localparam int unsigned ByteSelW = 2;
  localparam int unsigned GlobalSpan = 'h10;
  localparam int unsigned ClientSpan = NumClients * ClientStride;
  localparam logic [3:0] FullStrobe = 4'hf;

  // apb access
  logic ready_q;
  logic access;
  logic global_hit, client_hit, aligned, strobe_bad;
  logic [ClientW-1:0] client_sel;
  logic [OffsetW-1:0] offset;
  logic [ApbDataW-1:0] global_rdata;
  logic error;

  logic [NumClients-1:0] ring_valid, ring_error;
  logic [NumClients-1:0][ApbDataW-1:0] ring_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready_o = ready_q;
  assign access = psel_i && penable_i && ready_q;
  assign aligned = (paddr_i[ByteSelW-1:0] == '0);
  assign global_hit = aligned && (paddr_i < ApbAddrW'(GlobalSpan));
  assign client_hit = aligned && (paddr_i >= RegClientBase) &&
      (paddr_i < RegClientBase + ApbAddrW'(ClientSpan));
  assign client_sel = paddr_i[OffsetW+:ClientW];
  assign offset = paddr_i[OffsetW-1:0];
  assign strobe_bad = pwrite_i && (pstrb_i != FullStrobe);

  always_comb begin
    unique case (paddr_i[OffsetW-1:0])
      RegId[OffsetW-1:0]: global_rdata = BlockId;
      RegInstance[OffsetW-1:0]: global_rdata = ApbDataW'(inst_id_i);
      RegConfig[OffsetW-1:0]: global_rdata = ConfigValue;
      RegIrqSummary[OffsetW-1:0]: global_rdata = ApbDataW'(irq_o);
      default: global_rdata = '0;
    endcase
  end

  // global registers are read-only
  always_comb begin
    if (client_hit) begin
      error = strobe_bad || ring_error[client_sel];
    end else if (global_hit) begin
      error = pwrite_i;
    end else begin
      error = 1'b1;
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_ring_sel
    assign ring_valid[c] = access && client_hit && !strobe_bad && (client_sel == ClientW'(c));
  end

  always_comb begin
    prdata_o = '0;
    if (!pwrite_i && !error) begin
      prdata_o = client_hit ? ring_rdata[client_sel] : global_rdata;
    end
  end

  assign pslverr_o = access && error;

  // descriptor beats, registered before the parse
  logic beat_valid_q;
  logic [ClientW-1:0] beat_client_q;
  logic [DescBeatW-1:0] beat_data_q;
  logic beat_err_q, beat_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_client_q <= '0;
      beat_err_q <= 1'b0;
      beat_last_q <= 1'b0;
    end else begin
      beat_valid_q <= desc_rd_beat_valid_i;
      if (desc_rd_beat_valid_i) begin
        beat_client_q <= desc_rd_beat_i.client;
        beat_err_q <= desc_rd_beat_i.err;
        beat_last_q <= desc_rd_beat_i.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_rd_beat_valid_i) beat_data_q <= desc_rd_beat_i.data[DescBeatW-1:0];
  end

  // the block decodes the beat once for every ring
  assign parse_beat_o = beat_data_q;

  // client ring engines
  logic [NumClients-1:0] fetch_valid, fetch_take, fetch_drop;
  logic [NumClients-1:0][AddrW-1:0] fetch_addr;
  logic [NumClients-1:0][ LenW-1:0] fetch_len;

  for (genvar c = 0; c < NumClients; c++) begin : gen_ring
    kc_ring #(
        .PayloadW(PayloadW)
    ) u_ring (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .reg_valid_i    (ring_valid[c]),
        .reg_write_i    (pwrite_i),
        .reg_offset_i   (offset),
        .reg_wdata_i    (pwdata_i),
        .reg_priv_i     (pprot_i[0]),
        .reg_rdata_o    (ring_rdata[c]),
        .reg_error_o    (ring_error[c]),
        .cfg_o          (cfg_o[c]),
        .fetch_valid_o  (fetch_valid[c]),
        .fetch_addr_o   (fetch_addr[c]),
        .fetch_len_o    (fetch_len[c]),
        .fetch_take_i   (fetch_take[c]),
        .fetch_drop_i   (fetch_drop[c]),
        .beat_valid_i   (beat_valid_q && (beat_client_q == ClientW'(c))),
        .beat_check_i   (parse_check_i),
        .beat_payload_i (parse_payload_i),
        .beat_err_i     (beat_err_q),
        .beat_last_i    (beat_last_q),
        .desc_valid_o   (desc_valid_o[c]),
        .desc_o         (desc_o[c]),
        .desc_pop_i     (desc_pop_i[c]),
        .rec_ack_valid_i(rec_ack_valid_i && (rec_ack_i.client == ClientW'(c))),
        .rec_ack_err_i  (rec_ack_i.err),
        .client_busy_i  (client_busy_i[c]),
        .rec_pending_i  (rec_pending_i[c]),
        .irq_o          (irq_o[c])
    );
  end

  // round-robin onto the descriptor read port
  logic [ClientW-1:0] rr_q;
  logic [ClientW-1:0] pick;
  logic pick_valid, load;
  logic req_drop;
  logic req_valid_q;
  kc_desc_rd_req_t req_q;

  always_comb begin
    pick = rr_q;
    pick_valid = 1'b0;
    for (int step = NumClients - 1; step >= 0; step--) begin
      if (fetch_valid[rr_q+ClientW'(step)]) begin
        pick = rr_q + ClientW'(step);
        pick_valid = 1'b1;
      end
    end
  end

  // a request of a client that has stopped since it was taken is withdrawn here
  assign req_drop = req_valid_q && !cfg_o[req_q.client].enable;
  assign load = pick_valid && (!req_valid_q || desc_rd_req_ready_i || req_drop);

  for (genvar c = 0; c < NumClients; c++) begin : gen_take
    assign fetch_take[c] = load && (pick == ClientW'(c));
    assign fetch_drop[c] = (req_drop && (req_q.client == ClientW'(c))) || desc_rd_drop_i[c];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      if (load) begin
        rr_q <= pick + ClientW'(1);
        req_valid_q <= 1'b1;
        req_q.client <= pick;
        req_q.addr <= fetch_addr[pick];
        req_q.len <= fetch_len[pick];
      end else if (desc_rd_req_ready_i || req_drop) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign desc_rd_req_valid_o = req_valid_q && !req_drop;
  assign desc_rd_req_o = req_q;

  // assertions
  localparam int unsigned BoundaryMask = BurstBoundary - 1;

  `KC_ASSERT(
      regs_desc_req_hold_a,
      desc_rd_req_valid_o && !desc_rd_req_ready_i |=> req_drop || desc_rd_req_valid_o && $stable
      (desc_rd_req_o))
  `KC_ASSERT(regs_drop_once_a, req_drop |-> !desc_rd_drop_i[req_q.client])
  `KC_ASSERT(
      regs_desc_req_boundary_a,
      desc_rd_req_valid_o |-> (32'(desc_rd_req_o.addr) & BoundaryMask) + (32'(desc_rd_req_o.len) + 1) * DescBytes <= BurstBoundary)
  `KC_ASSERT(regs_take_onehot_a, $onehot0(fetch_take))
  `KC_ASSERT(regs_rec_ack_known_a, rec_ack_valid_i |-> !$isunknown(rec_ack_i))
  `KC_ASSERT(regs_beat_known_a, desc_rd_beat_valid_i |-> !$isunknown(desc_rd_beat_i.client))
  `KC_ASSERT_KNOWN(regs_pready_known_a, pready_o)
  `KC_ASSERT_KNOWN(regs_pslverr_known_a, pslverr_o)
  `KC_ASSERT_KNOWN(regs_desc_req_valid_known_a, desc_rd_req_valid_o)
  `KC_ASSERT_KNOWN(regs_irq_known_a, irq_o)
  `KC_COVER(regs_desc_req_stall_c, desc_rd_req_valid_o && !desc_rd_req_ready_i)
  `KC_COVER(regs_slverr_c, pslverr_o)
  `KC_COVER(regs_req_dropped_c, req_drop)

endmodule
