`include "kc_assert.svh"

module kc_qr_dma_rd
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kc_client_cfg_t   [NumClients-1:0] cfg_i,
    // descriptor fetch
    input  logic                              desc_rd_req_valid_i,
    input  kc_desc_rd_req_t                   desc_rd_req_i,
    output logic                              desc_rd_req_ready_o,
    output logic             [NumClients-1:0] desc_rd_drop_o,
    output logic                              desc_rd_beat_valid_o,
    output kc_desc_rd_beat_t                  desc_rd_beat_o,
    // jobs
    input  logic                              bind_valid_i,
    input  kc_qr_bind_t                       bind_i,
    input  logic                              scan_valid_i,
    input  logic             [     SlotW-1:0] scan_slot_i,
    input  logic                              move_valid_i,
    input  logic             [     SlotW-1:0] move_slot_i,
    input  logic             [  QrEntryW-1:0] move_entry_i,
    input  logic                              skid_valid_i,
    input  logic             [     SlotW-1:0] skid_slot_i,
    output logic                              rd_err_valid_o,
    output logic             [     SlotW-1:0] rd_err_slot_o,
    output logic                              rd_done_valid_o,
    output kc_qr_rd_done_t                    rd_done_o,
    // row beats to the landing buffer and the column sums
    output logic                              land_valid_o,
    output logic                              sum_valid_o,
    output logic             [     SlotW-1:0] row_slot_o,
    output logic             [ QrRowIdxW-1:0] row_index_o,
    // axi read address
    output logic             [    AxiIdW-1:0] m_axi_arid_o,
    output logic             [     AddrW-1:0] m_axi_araddr_o,
    output logic             [   AxiLenW-1:0] m_axi_arlen_o,
    output logic             [           2:0] m_axi_arsize_o,
    output logic             [           1:0] m_axi_arburst_o,
    output logic                              m_axi_arlock_o,
    output logic             [           3:0] m_axi_arcache_o,
    output logic             [           2:0] m_axi_arprot_o,
    output logic             [           3:0] m_axi_arqos_o,
    output logic                              m_axi_arvalid_o,
    input  logic                              m_axi_arready_i,
    // axi read data, rready comes from the landing buffer
    input  logic             [    AxiIdW-1:0] m_axi_rid_i,
    input  logic             [     DataW-1:0] m_axi_rdata_i,
    input  logic             [           1:0] m_axi_rresp_i,
    input  logic                              m_axi_rlast_i,
    input  logic                              m_axi_rvalid_i,
    input  logic                              rready_i
);

  localparam int unsigned BeatOffsetW = $clog2(BeatBytes);
  localparam int unsigned LineW = AddrW - BeatOffsetW;
  localparam int unsigned BoundaryW = $clog2(BurstBoundary);
  localparam int unsigned GroupW = BoundaryW - BeatOffsetW;
  localparam int unsigned BurstLenW = $clog2(MaxBurst);
  localparam int unsigned BurstCountW = BurstLenW + 1;
  localparam int unsigned OutstandingW = $clog2(NumRdCtx + 1);
  localparam int unsigned FreeW = QrRowsW + 1;
  localparam int unsigned DescCtx = NumRdCtx - 1;

  typedef logic [RdCtxW-1:0] ctx_index_t;

  typedef enum logic [1:0] {
    PhaseIdle   = 2'd0,
    PhaseScan   = 2'd1,
    PhaseStream = 2'd2
  } phase_e;

  typedef struct packed {
    phase_e phase;
    logic err;
    logic err_report;
    logic [ClientW-1:0] client;
    logic [QrRowsW-1:0] rows;
    logic [QrRowsW-1:0] next_row;
    logic [LineW-1:0] line;
    logic [QrRowsW-1:0] moved;
    logic [OutstandingW-1:0] outstanding;
  } slot_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [QrRowIdxW-1:0] row;
    logic stream;
    logic [BurstLenW-1:0] last_beat;
    logic [BurstLenW-1:0] count;
  } ctx_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [ClientW-1:0] client;
    ctx_index_t ctx;
    logic [LineW-1:0] line;
    logic [BurstLenW-1:0] last_beat;
  } burst_t;

  function automatic logic [RangeBytesW-1:0] burst_bytes(input logic [BurstLenW-1:0] last_beat);
    return RangeBytesW'({1'b0, last_beat} + BurstCountW'(1)) << BeatOffsetW;
  endfunction

  function automatic logic resp_failed(input logic [1:0] resp);
    return resp == AxiRespSlverr || resp == AxiRespDecerr;
  endfunction

  slot_t [NumSlots-1:0] slot_q;
  slot_t [NumSlots-1:0] slot_d;
  ctx_t [NumRdCtx-1:0] ctx_q;
  logic [NumRdCtx-1:0] ctx_busy_q;

  // read beats
  logic r_take;
  ctx_index_t r_ctx;
  ctx_t r_entry;
  logic r_data;
  logic r_desc;
  logic r_failed;
  logic r_keep;
  logic r_burst_end;

  assign r_take = m_axi_rvalid_i && rready_i;
  assign r_ctx = ctx_index_t'(m_axi_rid_i);
  assign r_entry = ctx_q[r_ctx];
  assign r_desc = r_take && (r_ctx == ctx_index_t'(DescCtx));
  assign r_data = r_take && !r_desc;
  assign r_failed = resp_failed(m_axi_rresp_i);
  assign r_keep = r_data && !r_failed && !slot_q[r_entry.slot].err;
  assign r_burst_end = r_data && m_axi_rlast_i;

  assign land_valid_o = r_keep && (r_entry.stream || r_entry.row < QrRowIdxW'(QrLandEntries));
  assign sum_valid_o = r_keep && !r_entry.stream;
  assign row_slot_o = r_entry.slot;
  assign row_index_o = r_entry.row;

  // next burst of every slot
  logic [NumSlots-1:0] want;
  logic [NumSlots-1:0][BurstCountW-1:0] slot_len;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic [BurstCountW-1:0] room;
      logic [QrRowsW-1:0] left;
      logic [FreeW-1:0] free;
      logic more;
      room = BurstCountW'(MaxBurst) - BurstCountW'(slot_q[s].line[GroupW-1:0]);
      left = slot_q[s].rows - slot_q[s].next_row;
      slot_len[s] = (left < QrRowsW'(room)) ? BurstCountW'(left) : room;
      free = FreeW'(slot_q[s].moved) + FreeW'(QrLandEntries) - FreeW'(slot_q[s].next_row);
      more = !slot_q[s].err && (left != '0);
      want[s] = more && ((slot_q[s].phase == PhaseScan) ||
                         (slot_q[s].phase == PhaseStream && free >= FreeW'(slot_len[s])));
    end
  end

  // the wants and lengths are registered to keep the pick off the slot table's update path. only
  // the slot picked in the cycle before is stale in them, so it is masked. any other change can
  // only delay a slot's next burst, and a burst of a job that has failed meanwhile is dropped.
  logic [NumSlots-1:0] want_q;
  logic [NumSlots-1:0][BurstCountW-1:0] len_q;

  // round robin over the slots, the wants rotated so that the slot after the last grant is first
  logic [SlotW-1:0] pointer_q;
  logic [NumSlots-1:0] rotated;
  logic [SlotW-1:0] rotated_first;
  logic [SlotW-1:0] pick_slot;
  logic pick_valid;

  assign rotated = NumSlots'({want_q, want_q} >> pointer_q);

  always_comb begin
    rotated_first = '0;
    for (int bit_index = NumSlots - 1; bit_index >= 0; bit_index--) begin
      if (rotated[bit_index]) rotated_first = SlotW'(bit_index);
    end
  end

  assign pick_valid = rotated != '0;
  assign pick_slot  = pointer_q + rotated_first;

  // lowest free data context
  ctx_index_t free_ctx;
  logic free_any;

  always_comb begin
    free_ctx = '0;
    free_any = 1'b0;
    for (int c = DescCtx - 1; c >= 0; c--) begin
      if (!ctx_busy_q[c]) begin
        free_ctx = ctx_index_t'(c);
        free_any = 1'b1;
      end
    end
  end

  // burst stage
  logic burst_valid_q;
  burst_t burst_q;
  logic burst_drop;
  logic burst_issue;
  logic burst_leave;
  logic pick_go;
  logic [BurstCountW-1:0] pick_len;
  logic ar_free;

  // a burst picked just before its job failed is dropped instead of issued
  assign burst_drop = burst_valid_q && slot_q[burst_q.slot].err;
  assign burst_leave = burst_drop || burst_issue;
  assign pick_go = pick_valid && free_any && (!burst_valid_q || burst_leave);
  assign pick_len = len_q[pick_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      pointer_q <= '0;
      want_q <= '0;
      len_q <= '0;
    end else begin
      want_q <= want;
      len_q  <= slot_len;
      if (pick_go) want_q[pick_slot] <= 1'b0;
      if (pick_go) begin
        burst_valid_q <= 1'b1;
        pointer_q <= pick_slot + SlotW'(1);
      end else if (burst_leave) begin
        burst_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_go) begin
      burst_q.slot <= pick_slot;
      burst_q.client <= slot_q[pick_slot].client;
      burst_q.ctx <= free_ctx;
      burst_q.line <= slot_q[pick_slot].line;
      burst_q.last_beat <= BurstLenW'(pick_len - BurstCountW'(1));
    end
  end

  // descriptor fetch
  logic desc_valid_q;
  kc_desc_rd_req_t desc_q;
  logic desc_issue;
  logic desc_drop;

  // a read of a client that has stopped is dropped before it reaches the bus
  assign desc_rd_req_ready_o = !desc_valid_q;
  assign desc_drop = desc_valid_q && !cfg_i[desc_q.client].enable;
  assign desc_issue = desc_valid_q && !desc_drop && !ctx_busy_q[DescCtx] && ar_free;

  for (genvar c = 0; c < NumClients; c++) begin : gen_drop
    assign desc_rd_drop_o[c] = desc_drop && (desc_q.client == ClientW'(c));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_q <= '0;
    end else begin
      if (desc_rd_req_valid_i && desc_rd_req_ready_o) begin
        desc_valid_q <= 1'b1;
        desc_q <= desc_rd_req_i;
      end else if (desc_issue || desc_drop) begin
        desc_valid_q <= 1'b0;
      end
    end
  end

  assign desc_rd_beat_valid_o = r_desc;
  assign desc_rd_beat_o.client = r_entry.slot[ClientW-1:0];
  assign desc_rd_beat_o.data = m_axi_rdata_i;
  assign desc_rd_beat_o.err = r_failed;
  assign desc_rd_beat_o.last = m_axi_rlast_i;

  // read address
  logic ar_valid_q;
  ctx_index_t ar_id_q;
  logic [AddrW-1:0] ar_addr_q;
  logic [BurstLenW-1:0] ar_len_q;
  logic [ClientW-1:0] ar_client_q;

  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign burst_issue = burst_valid_q && !burst_drop && !desc_issue && ar_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      ar_client_q <= '0;
    end else begin
      if (desc_issue) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= ctx_index_t'(DescCtx);
        ar_addr_q <= desc_q.addr;
        ar_len_q <= desc_q.len;
        ar_client_q <= desc_q.client;
      end else if (burst_issue) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= burst_q.ctx;
        ar_addr_q <= {burst_q.line, BeatOffsetW'(0)};
        ar_len_q <= burst_q.last_beat;
        ar_client_q <= burst_q.client;
      end else if (m_axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = AxiIdW'(ar_id_q);
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = AxiLenW'(ar_len_q);
  assign m_axi_arsize_o = AxiSize32;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arlock_o = 1'b0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = '0;
  assign m_axi_arqos_o = '0;

  // contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_busy_q <= '0;
      ctx_q <= '0;
    end else begin
      if (r_take) begin
        ctx_q[r_ctx].row   <= r_entry.row + QrRowIdxW'(1);
        ctx_q[r_ctx].count <= r_entry.count + BurstLenW'(1);
        if (m_axi_rlast_i) ctx_busy_q[r_ctx] <= 1'b0;
      end
      if (burst_drop) begin
        ctx_busy_q[burst_q.ctx] <= 1'b0;
      end
      if (pick_go) begin
        ctx_busy_q[free_ctx] <= 1'b1;
        ctx_q[free_ctx] <= '{
            slot: pick_slot,
            row: QrRowIdxW'(slot_q[pick_slot].next_row),
            stream: slot_q[pick_slot].phase == PhaseStream,
            last_beat: BurstLenW'(pick_len - BurstCountW'(1)),
            count: '0
        };
      end
      // the descriptor context keeps its client in the slot field
      if (desc_issue) begin
        ctx_busy_q[DescCtx] <= 1'b1;
        ctx_q[DescCtx] <= '{
            slot: SlotW'(desc_q.client),
            row: '0,
            stream: 1'b0,
            last_beat: desc_q.len,
            count: '0
        };
      end
    end
  end

  // reports
  logic [NumSlots-1:0] done_ready;
  logic [SlotW-1:0] err_pick;
  logic err_any;
  logic [SlotW-1:0] done_pick;
  logic done_any;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic skid_here;
      logic finished;
      skid_here = skid_valid_i && (skid_slot_i == SlotW'(s));
      finished = slot_q[s].err ||
          (slot_q[s].phase == PhaseStream && slot_q[s].next_row == slot_q[s].rows);
      done_ready[s] = (slot_q[s].phase != PhaseIdle) && finished && !slot_q[s].err_report &&
          (slot_q[s].outstanding == '0) && !skid_here;
    end
    err_pick  = '0;
    err_any   = 1'b0;
    done_pick = '0;
    done_any  = 1'b0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_q[s].err_report) begin
        err_pick = SlotW'(s);
        err_any  = 1'b1;
      end
      if (done_ready[s]) begin
        done_pick = SlotW'(s);
        done_any  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_valid_o <= 1'b0;
      rd_err_slot_o <= '0;
      rd_done_valid_o <= 1'b0;
      rd_done_o <= '0;
    end else begin
      rd_err_valid_o <= err_any;
      rd_err_slot_o <= err_pick;
      rd_done_valid_o <= done_any;
      rd_done_o <= '{slot: done_pick, err: slot_q[done_pick].err};
    end
  end

  // slot table
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic picked;
      logic ended;
      logic dropped;
      logic failed;
      picked = pick_go && (pick_slot == SlotW'(s));
      ended = r_burst_end && (r_entry.slot == SlotW'(s));
      dropped = burst_drop && (burst_q.slot == SlotW'(s));
      failed = r_data && r_failed && (r_entry.slot == SlotW'(s));
      slot_d[s] = slot_q[s];
      if (bind_valid_i && bind_i.slot == SlotW'(s)) begin
        slot_d[s] = '{
            phase: PhaseScan,
            err: 1'b0,
            err_report: 1'b0,
            client: bind_i.client,
            rows: bind_i.rows,
            next_row: '0,
            line: bind_i.a_addr[AddrW-1:BeatOffsetW],
            moved: '0,
            outstanding: '0
        };
      end else begin
        if (picked) begin
          slot_d[s].next_row = slot_q[s].next_row + QrRowsW'(pick_len);
          slot_d[s].line = slot_q[s].line + LineW'(pick_len);
        end
        slot_d[s].outstanding = slot_q[s].outstanding + OutstandingW'(picked) -
            OutstandingW'(ended) - OutstandingW'(dropped);
        if (failed && !slot_q[s].err) begin
          slot_d[s].err = 1'b1;
          slot_d[s].err_report = 1'b1;
        end
        if (err_any && err_pick == SlotW'(s)) begin
          slot_d[s].err_report = 1'b0;
        end
        if (move_valid_i && move_slot_i == SlotW'(s)) begin
          slot_d[s].moved = slot_q[s].moved + QrRowsW'(1);
        end
        // rows past the sixteenth are read again from row 16
        if (scan_valid_i && scan_slot_i == SlotW'(s)) begin
          slot_d[s].phase = PhaseStream;
          if (slot_q[s].rows > QrRowsW'(QrLandEntries)) begin
            slot_d[s].next_row = QrRowsW'(QrLandEntries);
            slot_d[s].line = slot_q[s].line - LineW'(slot_q[s].rows) + LineW'(QrLandEntries);
          end
        end
        if (done_any && done_pick == SlotW'(s)) begin
          slot_d[s].phase = PhaseIdle;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // fields this side does not use
  logic unused_bind;
  assign unused_bind = ^{
      bind_i.tag,
      bind_i.opcode,
      bind_i.cols,
      bind_i.epsilon,
      bind_i.a_addr[BeatOffsetW-1:0],
      bind_i.r_addr,
      bind_i.x_addr,
      move_entry_i
  };

`ifndef SYNTHESIS
  logic [NumSlots-1:0][QrEntryW-1:0] move_entry_expected;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      move_entry_expected[s] = slot_q[s].moved[QrEntryW-1:0];
    end
  end

  `KC_ASSERT_KNOWN(ar_valid_known_a, m_axi_arvalid_o)
  `KC_ASSERT_KNOWN(rd_err_valid_known_a, rd_err_valid_o)
  `KC_ASSERT_KNOWN(rd_done_valid_known_a, rd_done_valid_o)
  `KC_ASSERT_KNOWN(desc_beat_valid_known_a, desc_rd_beat_valid_o)
  `KC_ASSERT(r_id_known_a, m_axi_rvalid_i |-> !$isunknown
                           ({m_axi_rid_i, m_axi_rlast_i, m_axi_rresp_i}))

  // handshakes
  `KC_ASSERT(ar_stable_a, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                          ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `KC_ASSERT(desc_req_stable_a, desc_rd_req_valid_i && !desc_rd_req_ready_o |=> !cfg_i[$past
                                (desc_rd_req_i.client)].enable || desc_rd_req_valid_i && $stable
                                (desc_rd_req_i))
  `KC_ASSERT(desc_req_enabled_a, desc_rd_req_valid_i |-> cfg_i[desc_rd_req_i.client].enable)
  `KC_ASSERT(desc_issue_enabled_a, desc_issue |-> cfg_i[desc_q.client].enable)
  `KC_ASSERT(
      desc_req_boundary_a,
      desc_rd_req_valid_i |-> 32'(desc_rd_req_i.addr[BoundaryW-1:BeatOffsetW]) + 32'(desc_rd_req_i.len) < 32'(MaxBurst))

  // window of every request
  // every range was checked against the window before its request reached this unit, and that
  // check holds at the bus only if the window of the client stays put while it has a request here
  logic [NumClients-1:0] client_held;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      client_held[c] = (desc_rd_req_valid_i && desc_rd_req_i.client == ClientW'(c)) ||
          (desc_valid_q && desc_q.client == ClientW'(c)) ||
          (bind_valid_i && bind_i.client == ClientW'(c)) ||
          (burst_valid_q && burst_q.client == ClientW'(c)) ||
          (ar_valid_q && ar_client_q == ClientW'(c));
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_q[s].phase != PhaseIdle && slot_q[s].client == ClientW'(c)) client_held[c] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    `KC_ASSERT(window_held_a, client_held[c] |=> $stable({cfg_i[c].win_base, cfg_i[c].win_limit}))
  end

  // requests inside the owner's window and its 256-byte group
  `KC_ASSERT(ar_window_a, m_axi_arvalid_o |-> in_window(m_axi_araddr_o, burst_bytes(ar_len_q),
                                                        cfg_i[ar_client_q].win_base,
                                                        cfg_i[ar_client_q].win_limit))
  `KC_ASSERT(
      ar_boundary_a,
      m_axi_arvalid_o |-> 32'(m_axi_araddr_o[BoundaryW-1:BeatOffsetW]) + 32'(ar_len_q) < 32'(MaxBurst))
  `KC_ASSERT(ar_aligned_a, m_axi_arvalid_o |-> m_axi_araddr_o[BeatOffsetW-1:0] == '0)

  // contexts
  `KC_ASSERT(r_ctx_allocated_a, r_take |-> ctx_busy_q[r_ctx])
  `KC_ASSERT(r_beat_in_burst_a, r_take |-> r_entry.count <= r_entry.last_beat)
  `KC_ASSERT(r_last_at_end_a, r_take |-> m_axi_rlast_i == (r_entry.count == r_entry.last_beat))
  `KC_ASSERT(pick_ctx_free_a,
             pick_go |-> !ctx_busy_q[free_ctx] && free_ctx != ctx_index_t'(DescCtx))
  `KC_ASSERT(desc_ctx_free_a, desc_issue |-> !ctx_busy_q[DescCtx])
  `KC_ASSERT(one_issue_a, !(desc_issue && burst_issue))
  `KC_ASSERT(r_slot_active_a, r_data |-> slot_q[r_entry.slot].phase != PhaseIdle)

  // slots
  `KC_ASSERT(
      bind_slot_idle_a,
      bind_valid_i |-> slot_q[bind_i.slot].phase == PhaseIdle && slot_q[bind_i.slot].outstanding == '0)
  `KC_ASSERT(
      bind_shape_a,
      bind_valid_i |-> bind_i.rows != '0 && bind_i.rows <= QrRowsW'(QrMaxRows) && bind_i.a_addr[BeatOffsetW-1:0] == '0)
  `KC_ASSERT(pick_len_a, pick_go |-> pick_len != '0 && pick_len <= BurstCountW'(MaxBurst))
  `KC_ASSERT(pick_len_current_a, pick_go |-> pick_len == slot_len[pick_slot])
  `KC_ASSERT(pick_wants_a, pick_go |-> want[pick_slot] || slot_q[pick_slot].err)
  `KC_ASSERT(move_in_order_a, move_valid_i |-> move_entry_i == move_entry_expected[move_slot_i])
  `KC_ASSERT(move_landed_a, move_valid_i |-> slot_q[move_slot_i].phase != PhaseScan)
  `KC_ASSERT(scan_slot_scanning_a,
             scan_valid_i |-> slot_q[scan_slot_i].phase == PhaseScan && !slot_q[scan_slot_i].err)
  `KC_ASSERT(outstanding_no_wrap_a, r_burst_end |-> slot_q[r_entry.slot].outstanding != '0)
  `KC_ASSERT(
      stream_entries_free_a,
      r_data && r_entry.stream |-> FreeW'(slot_q[r_entry.slot].moved) + FreeW'(QrLandEntries) > FreeW'(r_entry.row))

  `KC_COVER(all_ctx_busy_c, &ctx_busy_q[DescCtx-1:0])
  `KC_COVER(burst_dropped_c, burst_drop)
  `KC_COVER(row_error_c, r_data && r_failed)
  `KC_COVER(beat_dropped_c, r_data && !r_failed && slot_q[r_entry.slot].err)
  `KC_COVER(
      stream_waits_c,
      slot_q[0].phase == PhaseStream && !want[0] && !slot_q[0].err && slot_q[0].next_row != slot_q[0].rows)
  `KC_COVER(
      scan_crosses_entry_sixteen_c,
      pick_go && slot_q[pick_slot].phase == PhaseScan && slot_q[pick_slot].next_row < QrRowsW'(QrLandEntries) && slot_q[pick_slot].next_row + QrRowsW'(pick_len) > QrRowsW'(QrLandEntries))
  `KC_COVER(interleaved_c, r_take && !m_axi_rlast_i ##1 r_take && m_axi_rid_i != $past(m_axi_rid_i))
  `KC_COVER(ar_stalled_c, m_axi_arvalid_o && !m_axi_arready_i)
  `KC_COVER(desc_dropped_c, desc_drop)
  `KC_COVER(done_and_err_c, rd_done_valid_o && rd_done_o.err)
`endif

endmodule
