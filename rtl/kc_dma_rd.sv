`include "kc_assert.svh"

module kc_dma_rd
  import kc_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  kc_client_cfg_t   [NumClients-1:0] cfg_i,
    input  logic                              desc_rd_req_valid_i,
    input  kc_desc_rd_req_t                   desc_rd_req_i,
    output logic                              desc_rd_req_ready_o,
    output logic             [NumClients-1:0] desc_rd_drop_o,
    output logic                              desc_rd_beat_valid_o,
    output kc_desc_rd_beat_t                  desc_rd_beat_o,
    input  logic                              load_req_valid_i,
    input  kc_load_req_t                      load_req_i,
    output logic                              load_req_ready_o,
    output logic                              load_done_valid_o,
    output kc_load_done_t                     load_done_o,
    output logic                              land_wr_valid_o,
    output logic             [    FrameW-1:0] land_wr_frame_o,
    output logic             [FrameBeatW-1:0] land_wr_beat_o,
    output logic             [     DataW-1:0] land_wr_data_o,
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
    input  logic             [    AxiIdW-1:0] m_axi_rid_i,
    input  logic             [     DataW-1:0] m_axi_rdata_i,
    input  logic             [           1:0] m_axi_rresp_i,
    input  logic                              m_axi_rlast_i,
    input  logic                              m_axi_rvalid_i,
    output logic                              m_axi_rready_o
);

  localparam int unsigned BurstLenW = $clog2(MaxBurst);
  localparam int unsigned BeatOffsetW = $clog2(BeatBytes);
  localparam int unsigned BoundaryW = $clog2(BurstBoundary);
  localparam int unsigned BoundaryBeatW = BoundaryW - BeatOffsetW;
  localparam int unsigned LoadBursts = 4;
  localparam int unsigned BurstIdxW = $clog2(LoadBursts);
  localparam int unsigned BurstCountW = $clog2(LoadBursts + 1);
  localparam int unsigned LoadQueueDepth = 2;
  localparam int unsigned DescCtx = 0;

  typedef logic [BurstLenW-1:0] burst_len_t;
  typedef logic [RdCtxW-1:0] ctx_t;

  typedef struct packed {
    logic [AddrW-1:0]      addr;
    burst_len_t            len;
    logic [FrameBeatW-1:0] start;
  } piece_t;

  // bursts of A and b
  typedef struct packed {
    logic [FrameW-1:0]       frame;
    logic [ClientW-1:0]      client;
    piece_t [LoadBursts-1:0] pieces;
    logic [BurstIdxW-1:0]    last;
  } load_entry_t;

  typedef struct packed {
    logic [FrameW-1:0]     frame;
    logic [ClientW-1:0]    client;
    logic [AddrW-1:0]      addr;
    burst_len_t            len;
    logic [FrameBeatW-1:0] start;
  } burst_t;

  function automatic logic resp_error(input logic [1:0] resp);
    return resp == AxiRespSlverr || resp == AxiRespDecerr;
  endfunction

  // read data enable
  logic rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = rready_q;

  // read data register
  logic              r_valid_q;
  logic [AxiIdW-1:0] r_id_q;
  logic [ DataW-1:0] r_data_q;
  logic [       1:0] r_resp_q;
  logic              r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && rready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) begin
      r_id_q   <= m_axi_rid_i;
      r_data_q <= m_axi_rdata_i;
      r_resp_q <= m_axi_rresp_i;
      r_last_q <= m_axi_rlast_i;
    end
  end

  // context table
  logic [  NumRdCtx-1:0]                 ctx_busy_q;
  logic [  NumRdCtx-1:0]                 ctx_desc_q;
  logic [  NumRdCtx-1:0][   ClientW-1:0] ctx_client_q;
  logic [  NumRdCtx-1:0][    FrameW-1:0] ctx_frame_q;
  logic [  NumRdCtx-1:0][FrameBeatW-1:0] ctx_start_q;
  logic [  NumRdCtx-1:0][ BurstLenW-1:0] ctx_len_q;
  logic [  NumRdCtx-1:0][ BurstLenW-1:0] ctx_count_q;

  // beat lookup
  ctx_t                                  r_ctx;
  logic                                  r_desc;
  logic [    FrameW-1:0]                 r_frame;
  logic [FrameBeatW-1:0]                 r_beat;
  logic                                  r_desc_beat;
  logic                                  r_data_beat;

  assign r_ctx           = ctx_t'(r_id_q);
  assign r_desc          = ctx_desc_q[r_ctx];
  assign r_frame         = ctx_frame_q[r_ctx];
  assign r_beat          = ctx_start_q[r_ctx] + FrameBeatW'(ctx_count_q[r_ctx]);
  assign r_desc_beat     = r_valid_q && r_desc;
  assign r_data_beat     = r_valid_q && !r_desc;

  // landing write
  assign land_wr_valid_o = r_data_beat;
  assign land_wr_frame_o = r_frame;
  assign land_wr_beat_o  = r_beat;
  assign land_wr_data_o  = r_data_q;

  // descriptor request
  logic            desc_valid_q;
  kc_desc_rd_req_t desc_q;
  logic            desc_accept;
  logic            desc_grant;
  logic            desc_drop;

  assign desc_rd_req_ready_o = !desc_valid_q;
  assign desc_accept         = desc_rd_req_valid_i && desc_rd_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_q       <= '0;
    end else begin
      if (desc_accept) begin
        desc_valid_q <= 1'b1;
        desc_q       <= desc_rd_req_i;
      end else if (desc_grant || desc_drop) begin
        desc_valid_q <= 1'b0;
      end
    end
  end

  // a read of a client that has stopped is dropped before it reaches the bus
  assign desc_drop = desc_valid_q && !cfg_i[desc_q.client].enable;

  for (genvar c = 0; c < NumClients; c++) begin : gen_drop
    assign desc_rd_drop_o[c] = desc_drop && (desc_q.client == ClientW'(c));
  end

  // descriptor beats
  always_comb begin
    desc_rd_beat_valid_o  = r_desc_beat;
    desc_rd_beat_o.client = ctx_client_q[r_ctx];
    desc_rd_beat_o.data   = r_data_q;
    desc_rd_beat_o.err    = resp_error(r_resp_q);
    desc_rd_beat_o.last   = r_last_q;
  end

  // load split
  logic        [AxiLenW-1:0] load_beats;
  logic        [BurstLenW:0] load_room;
  logic                      load_two;
  logic        [AxiLenW-1:0] rhs_beats;
  logic        [BurstLenW:0] rhs_room;
  logic                      rhs_two;
  logic                      load_solve;
  load_entry_t               load_entry;
  logic                      load_accept;
  logic                      load_push_ready;

  assign load_beats = beats_of_order(load_req_i.order);
  assign load_room = (BurstLenW + 1)'(MaxBurst) -
      (BurstLenW + 1)'(load_req_i.a_addr[BoundaryW-1:BeatOffsetW]);
  assign load_two = load_beats > AxiLenW'(load_room);
  assign load_solve = load_req_i.opcode == OpSolve;
  assign rhs_beats = AxiLenW'(load_req_i.nrhs);
  assign rhs_room = (BurstLenW + 1)'(MaxBurst) -
      (BurstLenW + 1)'(load_req_i.b_addr[BoundaryW-1:BeatOffsetW]);
  assign rhs_two = rhs_beats > AxiLenW'(rhs_room);

  always_comb begin
    piece_t a_first, a_second, b_first, b_second;
    logic [BurstCountW-1:0] count;

    a_first.addr = load_req_i.a_addr;
    a_first.len = load_two ? burst_len_t'(load_room - 1'b1) : burst_len_t'(load_beats - 1'b1);
    a_first.start = '0;
    a_second.addr = {load_req_i.a_addr[AddrW-1:BoundaryW] + (AddrW - BoundaryW)'(1), BoundaryW'(0)};
    a_second.len = burst_len_t'(load_beats - AxiLenW'(load_room) - 1'b1);
    a_second.start = FrameBeatW'(load_room);
    b_first.addr = load_req_i.b_addr;
    b_first.len = rhs_two ? burst_len_t'(rhs_room - 1'b1) : burst_len_t'(rhs_beats - 1'b1);
    b_first.start = FrameBeatW'(RhsFrameBeat);
    b_second.addr = {load_req_i.b_addr[AddrW-1:BoundaryW] + (AddrW - BoundaryW)'(1), BoundaryW'(0)};
    b_second.len = burst_len_t'(rhs_beats - AxiLenW'(rhs_room) - 1'b1);
    b_second.start = FrameBeatW'(RhsFrameBeat) + FrameBeatW'(rhs_room);

    load_entry.frame = load_req_i.frame;
    load_entry.client = load_req_i.client;
    load_entry.pieces = '0;
    load_entry.pieces[0] = a_first;
    count = BurstCountW'(1);
    if (load_two) begin
      load_entry.pieces[1] = a_second;
      count = BurstCountW'(2);
    end
    if (load_solve) begin
      load_entry.pieces[BurstIdxW'(count)] = b_first;
      count = count + BurstCountW'(1);
      if (rhs_two) begin
        load_entry.pieces[BurstIdxW'(count)] = b_second;
        count = count + BurstCountW'(1);
      end
    end
    load_entry.last = BurstIdxW'(count - BurstCountW'(1));
  end

  assign load_req_ready_o = load_push_ready;
  assign load_accept      = load_req_valid_i && load_req_ready_o;

  // load queue
  logic        load_head_valid;
  load_entry_t load_head;
  logic        load_pop;

  kc_fifo #(
      .Width($bits(load_entry_t)),
      .Depth(LoadQueueDepth)
  ) u_load_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(load_req_valid_i),
      .push_ready_o(load_push_ready),
      .push_data_i (load_entry),
      .pop_valid_o (load_head_valid),
      .pop_ready_i (load_pop),
      .pop_data_o  (load_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // burst generator
  logic [BurstIdxW-1:0] piece_q;
  burst_t next_burst;
  logic burst_valid_q;
  burst_t burst_q;
  logic burst_load;
  logic data_grant;

  always_comb begin
    next_burst.frame = load_head.frame;
    next_burst.client = load_head.client;
    next_burst.addr = load_head.pieces[piece_q].addr;
    next_burst.len = load_head.pieces[piece_q].len;
    next_burst.start = load_head.pieces[piece_q].start;
  end

  assign burst_load = load_head_valid && (!burst_valid_q || data_grant);
  assign load_pop   = burst_load && (piece_q == load_head.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_q       <= '0;
      burst_valid_q <= 1'b0;
      burst_q       <= '0;
    end else begin
      if (burst_load) begin
        piece_q <= load_pop ? '0 : piece_q + BurstIdxW'(1);
      end
      if (burst_load) begin
        burst_valid_q <= 1'b1;
        burst_q       <= next_burst;
      end else if (data_grant) begin
        burst_valid_q <= 1'b0;
      end
    end
  end

  // context pick
  logic [NumRdCtx-1:0] data_free;
  logic                data_free_any;
  ctx_t                data_ctx;
  logic                desc_want;
  ctx_t                grant_ctx;
  logic                ar_free;

  always_comb begin
    data_free = ~ctx_busy_q;
    data_free[DescCtx] = 1'b0;
    data_free_any = |data_free;
    data_ctx = '0;
    for (int c = NumRdCtx - 1; c >= 0; c--) begin
      if (data_free[c]) data_ctx = ctx_t'(c);
    end
  end

  assign ar_free = !m_axi_arvalid_o || m_axi_arready_i;
  assign desc_want = desc_valid_q && !desc_drop;
  assign desc_grant = desc_want && ar_free && (!ctx_busy_q[DescCtx] || data_free_any);
  assign data_grant = burst_valid_q && !desc_want && ar_free && data_free_any;
  assign grant_ctx = (desc_grant && !ctx_busy_q[DescCtx]) ? ctx_t'(DescCtx) : data_ctx;

  // read address register
  logic                     ar_valid_q;
  ctx_t                     ar_id_q;
  logic       [  AddrW-1:0] ar_addr_q;
  burst_len_t               ar_len_q;
  logic       [ClientW-1:0] ar_client_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q  <= 1'b0;
      ar_id_q     <= '0;
      ar_addr_q   <= '0;
      ar_len_q    <= '0;
      ar_client_q <= '0;
    end else begin
      if (desc_grant) begin
        ar_valid_q  <= 1'b1;
        ar_id_q     <= grant_ctx;
        ar_addr_q   <= desc_q.addr;
        ar_len_q    <= desc_q.len;
        ar_client_q <= desc_q.client;
      end else if (data_grant) begin
        ar_valid_q  <= 1'b1;
        ar_id_q     <= grant_ctx;
        ar_addr_q   <= burst_q.addr;
        ar_len_q    <= burst_q.len;
        ar_client_q <= burst_q.client;
      end else if (m_axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = AxiIdW'(ar_id_q);
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = AxiLenW'(ar_len_q);
  assign m_axi_arsize_o  = AxiSize32;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o  = '0;
  assign m_axi_arqos_o   = '0;

  // context update
  logic ar_grant;

  assign ar_grant = desc_grant || data_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_busy_q  <= '0;
      ctx_desc_q  <= '0;
      ctx_count_q <= '0;
    end else begin
      for (int c = 0; c < NumRdCtx; c++) begin
        if (ar_grant && grant_ctx == ctx_t'(c)) begin
          ctx_busy_q[c]  <= 1'b1;
          ctx_desc_q[c]  <= desc_grant;
          ctx_count_q[c] <= '0;
        end else if (r_valid_q && r_ctx == ctx_t'(c)) begin
          if (r_last_q) ctx_busy_q[c] <= 1'b0;
          ctx_count_q[c] <= ctx_count_q[c] + burst_len_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_grant) begin
      ctx_client_q[grant_ctx] <= desc_q.client;
      ctx_len_q[grant_ctx]    <= desc_q.len;
    end else if (data_grant) begin
      ctx_client_q[grant_ctx] <= burst_q.client;
      ctx_frame_q[grant_ctx]  <= burst_q.frame;
      ctx_start_q[grant_ctx]  <= burst_q.start;
      ctx_len_q[grant_ctx]    <= burst_q.len;
    end
  end

  // frame tracking
  logic [NumFrames-1:0]                  frame_busy_q;
  logic [NumFrames-1:0]                  frame_err_q;
  logic [NumFrames-1:0][BurstCountW-1:0] frame_left_q;
  logic [NumFrames-1:0][       TagW-1:0] frame_tag_q;
  logic                                  r_burst_end;
  logic                                  r_error;
  logic                                  frame_end;

  assign r_burst_end = r_data_beat && r_last_q;
  assign r_error     = r_data_beat && resp_error(r_resp_q);
  assign frame_end   = r_burst_end && frame_left_q[r_frame] == BurstCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_busy_q <= '0;
      frame_err_q  <= '0;
      frame_left_q <= '0;
    end else begin
      for (int f = 0; f < NumFrames; f++) begin
        if (load_accept && load_req_i.frame == FrameW'(f)) begin
          frame_busy_q[f] <= 1'b1;
          frame_err_q[f]  <= 1'b0;
          frame_left_q[f] <= BurstCountW'(load_entry.last) + BurstCountW'(1);
        end else if (frame_busy_q[f] && r_frame == FrameW'(f)) begin
          if (r_error) frame_err_q[f] <= 1'b1;
          if (r_burst_end) begin
            frame_left_q[f] <= frame_left_q[f] - BurstCountW'(1);
            if (frame_end) frame_busy_q[f] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_accept) begin
      frame_tag_q[load_req_i.frame] <= load_req_i.tag;
    end
  end

  // load completion, at most one frame ends per read beat
  logic              done_valid_q;
  logic [FrameW-1:0] done_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_frame_q <= '0;
    end else begin
      done_valid_q <= frame_end;
      if (frame_end) done_frame_q <= r_frame;
    end
  end

  assign load_done_valid_o  = done_valid_q;
  assign load_done_o.tag    = frame_tag_q[done_frame_q];
  assign load_done_o.frame  = done_frame_q;
  assign load_done_o.rd_err = frame_err_q[done_frame_q];

  // handshakes
  `KC_ASSERT_KNOWN(ar_valid_known_a, m_axi_arvalid_o)
  `KC_ASSERT_KNOWN(r_valid_known_a, r_valid_q)
  `KC_ASSERT_KNOWN(desc_beat_valid_known_a, desc_rd_beat_valid_o)
  `KC_ASSERT_KNOWN(load_done_valid_known_a, load_done_valid_o)
  `KC_ASSERT_KNOWN(land_wr_valid_known_a, land_wr_valid_o)
  `KC_ASSERT(ar_stable_a, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                          ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `KC_ASSERT(desc_req_stable_a, desc_rd_req_valid_i && !desc_rd_req_ready_o |=> !cfg_i[$past
                                (desc_rd_req_i.client)].enable || desc_rd_req_valid_i && $stable
                                (desc_rd_req_i))
  `KC_ASSERT(desc_req_enabled_a, desc_rd_req_valid_i |-> cfg_i[desc_rd_req_i.client].enable)
  `KC_ASSERT(desc_grant_enabled_a, desc_grant |-> cfg_i[desc_q.client].enable)
  `KC_ASSERT(load_req_stable_a,
             load_req_valid_i && !load_req_ready_o |=> load_req_valid_i && $stable(load_req_i))
  `KC_ASSERT(r_id_known_a, r_valid_q |-> !$isunknown({r_id_q, r_last_q, r_resp_q}))

  // requests
  `KC_ASSERT(
      desc_req_range_a,
      desc_rd_req_valid_i |-> 32'(desc_rd_req_i.addr[BoundaryW-1:BeatOffsetW]) + 32'(desc_rd_req_i.len) < 32'(MaxBurst))
  `KC_ASSERT(
      load_order_range_a,
      load_req_valid_i |-> load_req_i.order >= OrderW'(1) && load_req_i.order <= OrderW'(MaxOrder))
  `KC_ASSERT(load_addr_aligned_a, load_req_valid_i |-> load_req_i.a_addr[BeatOffsetW-1:0] == '0)
  `KC_ASSERT(
      load_rhs_shape_a,
      load_req_valid_i && load_req_i.opcode == OpSolve |-> load_req_i.nrhs != '0 && load_req_i.nrhs <= NrhsW'(MaxRhs) && load_req_i.b_addr[BeatOffsetW-1:0] == '0)
  `KC_ASSERT(
      load_frame_free_a,
      load_accept |-> !frame_busy_q[load_req_i.frame] && !(done_valid_q && done_frame_q == load_req_i.frame))

  // contexts
  `KC_ASSERT(r_id_busy_a, r_valid_q |-> ctx_busy_q[r_ctx])
  `KC_ASSERT(ctx_not_reused_a, ar_grant |-> !ctx_busy_q[grant_ctx])
  `KC_ASSERT(data_ctx_nonzero_a, data_grant |-> grant_ctx != ctx_t'(DescCtx))
  `KC_ASSERT(r_beats_in_burst_a, r_valid_q |-> ctx_count_q[r_ctx] <= ctx_len_q[r_ctx])
  `KC_ASSERT(r_last_at_len_a, r_valid_q && r_last_q |-> ctx_count_q[r_ctx] == ctx_len_q[r_ctx])
  `KC_ASSERT(one_grant_a, !(desc_grant && data_grant))

  // frames
  `KC_ASSERT(r_frame_busy_a, r_data_beat |-> frame_busy_q[r_frame])

`ifndef SYNTHESIS
  // window checks
  // every range was checked against the window before its request reached this unit, and that
  // check holds at the bus only if the window of the client stays put while it has a request here
  localparam int unsigned LoadHeldW = $clog2(LoadQueueDepth + 1);

  logic [NumClients-1:0][LoadHeldW-1:0] load_held_q;
  logic [NumClients-1:0] client_held;
  logic ar_in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_held_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        load_held_q[c] <= load_held_q[c]
            + LoadHeldW'(load_accept && load_req_i.client == ClientW'(c))
            - LoadHeldW'(load_pop && load_head.client == ClientW'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      client_held[c] = (desc_rd_req_valid_i && desc_rd_req_i.client == ClientW'(c)) ||
          (desc_valid_q && desc_q.client == ClientW'(c)) ||
          (load_req_valid_i && load_req_i.client == ClientW'(c)) || (load_held_q[c] != '0) ||
          (burst_valid_q && burst_q.client == ClientW'(c)) ||
          (ar_valid_q && ar_client_q == ClientW'(c));
    end
  end

  assign ar_in_window = in_window(
      m_axi_araddr_o,
      RangeBytesW'({ar_len_q, BeatOffsetW'(0)}) + RangeBytesW'(BeatBytes),
      cfg_i[ar_client_q].win_base,
      cfg_i[ar_client_q].win_limit
  );

  `KC_ASSERT(ar_window_a, m_axi_arvalid_o |-> ar_in_window)

  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    `KC_ASSERT(window_held_a, client_held[c] |=> $stable({cfg_i[c].win_base, cfg_i[c].win_limit}))
  end
`endif

  // addresses
  `KC_ASSERT(
      ar_boundary_a,
      m_axi_arvalid_o |-> 32'(m_axi_araddr_o[BoundaryW-1:BeatOffsetW]) + 32'(m_axi_arlen_o) < 32'(1 << BoundaryBeatW))
  `KC_ASSERT(ar_aligned_a, m_axi_arvalid_o |-> m_axi_araddr_o[BeatOffsetW-1:0] == '0)

  `KC_COVER(four_pieces_c, load_accept && load_entry.last == BurstIdxW'(LoadBursts - 1))
  `KC_COVER(all_ctx_busy_c, &ctx_busy_q)
  `KC_COVER(desc_on_data_ctx_c, desc_grant && grant_ctx != ctx_t'(DescCtx))
  `KC_COVER(ar_stalled_c, m_axi_arvalid_o && !m_axi_arready_i)
  `KC_COVER(desc_dropped_c, desc_drop)

endmodule
