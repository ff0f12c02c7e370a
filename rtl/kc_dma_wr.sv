`include "kc_assert.svh"

module kc_dma_wr
  import kc_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input kc_client_cfg_t [NumClients-1:0] cfg_i,

    input logic         load_req_valid_i,
    input logic         load_req_ready_i,
    input kc_load_req_t load_req_i,

    input  logic   wb_valid_i,
    input  kc_wb_t wb_i,
    output logic   wb_ready_o,

    output logic        wr_done_valid_o,
    output kc_wr_done_t wr_done_o,

    input  logic        rec_req_valid_i,
    input  kc_rec_req_t rec_req_i,
    output logic        rec_req_ready_o,

    output logic        rec_ack_valid_o,
    output kc_rec_ack_t rec_ack_o,

    output logic [NumClients-1:0] rec_pending_o,

    output logic [ AxiIdW-1:0] m_axi_awid_o,
    output logic [  AddrW-1:0] m_axi_awaddr_o,
    output logic [AxiLenW-1:0] m_axi_awlen_o,
    output logic [        2:0] m_axi_awsize_o,
    output logic [        1:0] m_axi_awburst_o,
    output logic               m_axi_awlock_o,
    output logic [        3:0] m_axi_awcache_o,
    output logic [        2:0] m_axi_awprot_o,
    output logic [        3:0] m_axi_awqos_o,
    output logic               m_axi_awvalid_o,
    input  logic               m_axi_awready_i,

    output logic [DataW-1:0] m_axi_wdata_o,
    output logic [StrbW-1:0] m_axi_wstrb_o,
    output logic             m_axi_wlast_o,
    output logic             m_axi_wvalid_o,
    input  logic             m_axi_wready_i,

    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o
);

  localparam int unsigned ByteOffW = $clog2(BeatBytes);
  localparam int unsigned LineW = AddrW - ByteOffW;
  localparam int unsigned ByteCountW = ByteOffW + 1;
  localparam int unsigned WordBytes = 4;
  localparam int unsigned AreaBytes = MaxOrder * (MaxOrder + 1) + WordBytes * MaxOrder;
  localparam int unsigned AreaLines = (AreaBytes + BeatBytes - 1) / BeatBytes;
  localparam int unsigned LineIdxW = $clog2(AreaLines);
  localparam int unsigned WordsPerBeat = BeatBytes / WordBytes;
  localparam int unsigned RespCountW = $clog2(WrOutstanding + 1);
  localparam int unsigned RecCountW = RespCountW + 1;
  localparam int unsigned WriteQueueDepth = 4;

  typedef struct packed {
    logic [ClientW-1:0]  client;
    logic [OrderW-1:0]   order;
    logic [LineW-1:0]    l_line;
    logic [LineIdxW-1:0] recip_line;
    logic [LineW-1:0]    b_line;
    logic [NrhsW-1:0]    nrhs;
  } job_entry_t;

  typedef struct packed {
    logic [AxiIdW-1:0]  id;
    logic [ClientW-1:0] client;
    logic [TagW-1:0]    tag;
    logic [AddrW-1:0]   addr;
    logic [StrbW-1:0]   strb;
    logic [DataW-1:0]   data;
  } write_t;

  typedef struct packed {
    logic   is_end;
    write_t write;
  } data_op_t;

  typedef struct packed {
    logic            is_end;
    logic [TagW-1:0] tag;
  } resp_entry_t;

  // job table
  job_entry_t [NumTags-1:0] job_q;

  always_ff @(posedge clk_i) begin
    if (load_req_valid_i && load_req_ready_i) begin
      job_q[load_req_i.tag] <= '{
          client: load_req_i.client,
          order: load_req_i.order,
          l_line: load_req_i.l_addr[AddrW-1:ByteOffW],
          recip_line: LineIdxW'(recip_offset(load_req_i.order) >> ByteOffW),
          b_line: load_req_i.b_addr[AddrW-1:ByteOffW],
          nrhs: (load_req_i.opcode == OpSolve) ? load_req_i.nrhs : '0
      };
    end
  end

  // beat stage
  kc_wb_t beat_q;
  logic beat_valid_q;
  logic beat_valid_d;
  job_entry_t beat_job;
  logic [StrbW-1:0] beat_strb;
  logic [LineIdxW-1:0] beat_line;
  data_op_t beat_op;
  logic beat_move;

  // tags past NumTags never arrive, the guard gives those reads a defined value
  assign beat_job = (beat_q.tag < TagW'(NumTags)) ? job_q[beat_q.tag] : '0;

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      beat_strb[b] = ByteCountW'(b) < beat_q.bytes;
    end
  end

  always_comb begin
    beat_op = '0;
    beat_op.write.id = DataWrId;
    beat_op.write.client = beat_job.client;
    beat_op.write.tag = beat_q.tag;
    beat_op.write.data = beat_q.data;
    beat_op.write.strb = beat_strb;
    beat_line = '0;
    unique case (beat_q.kind)
      WbLine: begin
        beat_line = LineIdxW'(beat_q.index);
      end
      WbRecipLo: begin
        beat_line = beat_job.recip_line;
      end
      WbRecipHi: begin
        beat_line = beat_job.recip_line + LineIdxW'(1);
      end
      WbSolution: begin
        beat_line = '0;
      end
      default: begin
        beat_op.is_end = 1'b1;
      end
    endcase
    beat_op.write.addr = {beat_job.l_line + LineW'(beat_line), ByteOffW'(0)};
    if (beat_q.kind == WbSolution) begin
      beat_op.write.addr = {beat_job.b_line + LineW'(beat_q.index), ByteOffW'(0)};
    end
  end

  // issue stage
  data_op_t issue_q;
  logic issue_valid_q;
  logic issue_take;
  logic issue_done;
  logic issue_write;
  logic issue_end;

  assign beat_move = beat_valid_q && issue_take;
  assign wb_ready_o = !beat_valid_q || beat_move;
  assign beat_valid_d = wb_ready_o ? wb_valid_i : beat_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_valid_i && wb_ready_o) beat_q <= wb_i;
  end

  assign issue_write = issue_valid_q && !issue_q.is_end;
  assign issue_end   = issue_valid_q && issue_q.is_end;

  // record stages
  kc_rec_req_t rec_q;
  logic rec_valid_q;
  logic [LineW-1:0] rec_line;
  write_t rec_write;
  logic rec_move;

  write_t rec_issue_q;
  logic rec_issue_valid_q;
  logic rec_issue_take;

  assign rec_line = cfg_i[rec_q.client].ring_base[AddrW-1:ByteOffW] + LineW'(rec_q.ring_idx);

  always_comb begin
    rec_write = '0;
    rec_write.id = RecWrIdBase + AxiIdW'(rec_q.client);
    rec_write.client = rec_q.client;
    rec_write.addr = {rec_line, ByteOffW'(0)};
    rec_write.strb = '1;
    rec_write.data = DataW'({rec_q.word1, rec_q.word0});
  end

  assign rec_move = rec_valid_q && rec_issue_take;
  assign rec_req_ready_o = !rec_valid_q || rec_issue_take;

  // write queue arbitration
  logic wq_push;
  logic wq_push_ready;
  write_t wq_push_data;
  logic wq_valid;
  logic wq_pop;
  write_t wq_head;
  logic [$clog2(WriteQueueDepth+1)-1:0] wq_count;

  logic resp_push;
  logic resp_push_ready;
  resp_entry_t resp_push_data;
  logic resp_valid;
  logic resp_pop;
  resp_entry_t resp_head;
  logic [RespCountW-1:0] resp_count;

  logic [RespCountW-1:0] inflight_q;
  logic [RespCountW-1:0] inflight_d;
  logic write_room;
  logic data_request;
  logic rec_request;
  logic grant_data;
  logic grant_rec;
  logic prefer_rec_q;
  logic prefer_rec_d;

  logic b_handshake;
  logic b_data;
  logic b_rec;
  logic [ClientW-1:0] b_client;

  assign write_room = wq_push_ready && (inflight_q < RespCountW'(WrOutstanding));
  assign data_request = issue_write && resp_push_ready && write_room;
  assign rec_request = rec_issue_valid_q && write_room;
  assign grant_rec = rec_request && (!data_request || prefer_rec_q);
  assign grant_data = data_request && !grant_rec;
  assign prefer_rec_d = grant_data ? 1'b1 : (grant_rec ? 1'b0 : prefer_rec_q);

  assign issue_done = grant_data || (issue_end && resp_push_ready);
  assign issue_take = !issue_valid_q || issue_done;
  assign rec_issue_take = !rec_issue_valid_q || grant_rec;

  assign wq_push = grant_data || grant_rec;
  assign wq_push_data = grant_rec ? rec_issue_q : issue_q.write;
  assign resp_push = grant_data || (issue_end && resp_push_ready);
  assign resp_push_data = '{is_end: issue_q.is_end, tag: issue_q.write.tag};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      rec_valid_q <= 1'b0;
      rec_issue_valid_q <= 1'b0;
      prefer_rec_q <= 1'b0;
    end else begin
      if (issue_take) issue_valid_q <= beat_valid_q;
      if (rec_req_ready_o) rec_valid_q <= rec_req_valid_i;
      if (rec_issue_take) rec_issue_valid_q <= rec_valid_q;
      prefer_rec_q <= prefer_rec_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_move) issue_q <= beat_op;
    if (rec_req_valid_i && rec_req_ready_o) rec_q <= rec_req_i;
    if (rec_move) rec_issue_q <= rec_write;
  end

  kc_fifo #(
      .Width($bits(write_t)),
      .Depth(WriteQueueDepth)
  ) u_write_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wq_push),
      .push_ready_o(wq_push_ready),
      .push_data_i (wq_push_data),
      .pop_valid_o (wq_valid),
      .pop_ready_i (wq_pop),
      .pop_data_o  (wq_head),
      .count_o     (wq_count)
  );

  // address and data channels
  logic aw_sent_q;
  logic w_sent_q;
  logic aw_handshake;
  logic w_handshake;

  assign m_axi_awid_o = wq_head.id;
  assign m_axi_awaddr_o = wq_head.addr;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = AxiSize32;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;
  assign m_axi_awqos_o = '0;
  assign m_axi_awvalid_o = wq_valid && !aw_sent_q;

  assign m_axi_wdata_o = wq_head.data;
  assign m_axi_wstrb_o = wq_head.strb;
  assign m_axi_wlast_o = 1'b1;
  assign m_axi_wvalid_o = wq_valid && !w_sent_q;

  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;
  assign w_handshake = m_axi_wvalid_o && m_axi_wready_i;
  assign wq_pop = wq_valid && (aw_sent_q || aw_handshake) && (w_sent_q || w_handshake);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      aw_sent_q <= !wq_pop && (aw_sent_q || aw_handshake);
      w_sent_q  <= !wq_pop && (w_sent_q || w_handshake);
    end
  end

  // in-order data responses
  kc_fifo #(
      .Width($bits(resp_entry_t)),
      .Depth(WrOutstanding)
  ) u_resp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(resp_push),
      .push_ready_o(resp_push_ready),
      .push_data_i (resp_push_data),
      .pop_valid_o (resp_valid),
      .pop_ready_i (resp_pop),
      .pop_data_o  (resp_head),
      .count_o     (resp_count)
  );

  // bready is low for the cycle an end marker leaves the head, because a data response then
  // would belong to the entry behind it
  logic bready_q;
  logic head_end;
  logic end_pop;
  logic head_err;

  assign head_end = resp_valid && resp_head.is_end;
  assign m_axi_bready_o = bready_q && !head_end;
  assign b_handshake = m_axi_bvalid_i && m_axi_bready_o;
  assign b_data = b_handshake && (m_axi_bid_i == DataWrId);
  assign b_rec = b_handshake && (m_axi_bid_i != DataWrId);
  assign b_client = ClientW'(m_axi_bid_i - RecWrIdBase);
  assign end_pop = bready_q && head_end;
  assign resp_pop = b_data || end_pop;

  assign inflight_d = inflight_q + RespCountW'(wq_push) - RespCountW'(b_handshake);

  // write error per tag
  logic [NumTags-1:0] err_q;
  logic [NumTags-1:0] err_d;

  assign head_err = (resp_head.tag < TagW'(NumTags)) ? err_q[resp_head.tag] : 1'b0;

  always_comb begin
    err_d = err_q;
    if (end_pop) err_d[resp_head.tag] = 1'b0;
    if (b_data && m_axi_bresp_i[1]) err_d[resp_head.tag] = 1'b1;
  end

  // record accounting
  logic [NumClients-1:0][RecCountW-1:0] rec_count_q;
  logic [NumClients-1:0][RecCountW-1:0] rec_count_d;
  logic rec_ack_valid_d;
  kc_rec_ack_t rec_ack_d;

  always_comb begin
    rec_ack_valid_d = 1'b0;
    rec_ack_d = '0;
    if (b_rec) begin
      rec_ack_valid_d = 1'b1;
      rec_ack_d = '{client: b_client, err: m_axi_bresp_i[1]};
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      rec_count_d[c] = rec_count_q[c]
          + RecCountW'(rec_req_valid_i && rec_req_ready_o && (rec_req_i.client == ClientW'(c)))
          - RecCountW'(rec_ack_valid_o && (rec_ack_o.client == ClientW'(c)));
      rec_pending_o[c] = (rec_count_q[c] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      inflight_q <= '0;
      err_q <= '0;
      rec_count_q <= '0;
      wr_done_valid_o <= 1'b0;
      wr_done_o <= '0;
      rec_ack_valid_o <= 1'b0;
      rec_ack_o <= '0;
    end else begin
      bready_q <= 1'b1;
      inflight_q <= inflight_d;
      err_q <= err_d;
      rec_count_q <= rec_count_d;
      wr_done_valid_o <= end_pop;
      wr_done_o <= '{tag: resp_head.tag, wr_err: head_err};
      rec_ack_valid_o <= rec_ack_valid_d;
      rec_ack_o <= rec_ack_d;
    end
  end

  // fields this side never reads
  logic unused_inputs;
  assign unused_inputs = ^{
      cfg_i,
      load_req_i.frame,
      load_req_i.a_addr,
      load_req_i.b_addr[ByteOffW-1:0],
      beat_job.nrhs,
      beat_job.order,
      load_req_i.l_addr[ByteOffW-1:0],
      wb_i.order,
      beat_q.order,
      m_axi_bresp_i[0],
      wq_count,
      resp_count
  };

`ifndef SYNTHESIS
  // write side checks
  localparam int unsigned QueueHeldW = $clog2(WriteQueueDepth + 1);

  logic [RespCountW-1:0] data_aw_out_q;
  logic [NumClients-1:0][RecCountW-1:0] rec_aw_out_q;
  logic [NumClients-1:0][QueueHeldW-1:0] queue_held_q;
  logic [NumClients-1:0] client_held;
  logic aw_data;
  logic [ClientW-1:0] aw_client;
  job_entry_t head_job;
  logic unused_head_recip_line;
  logic aw_window_ok;
  logic aw_owner_ok;
  logic strobes_ok;
  logic [OrderW-1:0] wb_order;
  logic wb_stall;
  logic rec_req_stall;
  logic aw_stall;
  logic w_stall;

  assign aw_data = aw_handshake && (m_axi_awid_o == DataWrId);
  assign aw_client = ClientW'(m_axi_awid_o - RecWrIdBase);
  assign head_job = job_q[wq_head.tag];
  assign unused_head_recip_line = ^head_job.recip_line;
  assign aw_window_ok = in_window(
      m_axi_awaddr_o,
      RangeBytesW'(BeatBytes),
      cfg_i[wq_head.client].win_base,
      cfg_i[wq_head.client].win_limit
  );
  assign aw_owner_ok = wq_head.client == head_job.client;
  assign wb_order = job_q[wb_i.tag].order;
  assign wb_stall = wb_valid_i && !wb_ready_o;
  assign rec_req_stall = rec_req_valid_i && !rec_req_ready_o;
  assign aw_stall = m_axi_awvalid_o && !m_axi_awready_i;
  assign w_stall = m_axi_wvalid_o && !m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_aw_out_q <= '0;
      rec_aw_out_q  <= '0;
      queue_held_q  <= '0;
    end else begin
      data_aw_out_q <= data_aw_out_q + RespCountW'(aw_data) - RespCountW'(b_data);
      for (int c = 0; c < NumClients; c++) begin
        rec_aw_out_q[c] <= rec_aw_out_q[c]
            + RecCountW'(aw_handshake && !aw_data && (aw_client == ClientW'(c)))
            - RecCountW'(b_rec && (b_client == ClientW'(c)));
        queue_held_q[c] <= queue_held_q[c]
            + QueueHeldW'(wq_push && (wq_push_data.client == ClientW'(c)))
            - QueueHeldW'(wq_pop && (wq_head.client == ClientW'(c)));
      end
    end
  end

  // the addresses were checked against the window and the ring before they reached this unit, and
  // that check holds at the bus only if both stay put while the client has a write here
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      client_held[c] = (beat_valid_q && beat_job.client == ClientW'(c)) ||
          (issue_valid_q && issue_q.write.client == ClientW'(c)) ||
          (rec_req_valid_i && rec_req_i.client == ClientW'(c)) ||
          (rec_valid_q && rec_q.client == ClientW'(c)) ||
          (rec_issue_valid_q && rec_issue_q.client == ClientW'(c)) || (queue_held_q[c] != '0);
    end
  end

  function automatic logic strobes_in_job(
      input logic [AddrW-1:0] addr, input logic [StrbW-1:0] strb, input logic [LineW-1:0] l_line,
      input logic [OrderW-1:0] order, input logic [LineW-1:0] b_line, input logic [NrhsW-1:0] nrhs);
    logic [AddrW:0] l_start;
    logic [AddrW:0] l_end;
    logic [AddrW:0] recip_start;
    logic [AddrW:0] recip_end;
    logic [AddrW:0] byte_addr;
    logic [AddrW:0] b_start;
    logic [AddrW:0] b_end;
    b_start = {1'b0, b_line, ByteOffW'(0)};
    b_end = b_start + ((AddrW + 1)'(nrhs) << ByteOffW);
    l_start = {1'b0, l_line, ByteOffW'(0)};
    l_end = l_start + (AddrW + 1)'(order) * ((AddrW + 1)'(order) + 1);
    recip_start = l_start + (AddrW + 1)'(recip_offset(order));
    recip_end = recip_start + (AddrW + 1)'(WordBytes) * (AddrW + 1)'(order);
    for (int b = 0; b < StrbW; b++) begin
      byte_addr = {1'b0, addr} + (AddrW + 1)'(b);
      if (strb[b] && !((byte_addr >= l_start && byte_addr < l_end)
          || (byte_addr >= recip_start && byte_addr < recip_end)
          || (byte_addr >= b_start && byte_addr < b_end))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  assign strobes_ok = strobes_in_job(
      wq_head.addr, wq_head.strb, head_job.l_line, head_job.order, head_job.b_line, head_job.nrhs
  );

  `KC_ASSERT_KNOWN(wb_ready_known_a, wb_ready_o)
  `KC_ASSERT_KNOWN(rec_req_ready_known_a, rec_req_ready_o)
  `KC_ASSERT_KNOWN(awvalid_known_a, m_axi_awvalid_o)
  `KC_ASSERT_KNOWN(wvalid_known_a, m_axi_wvalid_o)
  `KC_ASSERT_KNOWN(bready_known_a, m_axi_bready_o)
  `KC_ASSERT_KNOWN(wr_done_valid_known_a, wr_done_valid_o)
  `KC_ASSERT_KNOWN(rec_ack_valid_known_a, rec_ack_valid_o)

  `KC_ASSERT(wb_hold_a, wb_stall |=> wb_valid_i && $stable(wb_i))
  `KC_ASSERT(rec_req_hold_a, rec_req_stall |=> rec_req_valid_i && $stable(rec_req_i))
  `KC_ASSERT(aw_hold_a, aw_stall |=> m_axi_awvalid_o && $stable({m_axi_awid_o, m_axi_awaddr_o}))
  `KC_ASSERT(w_hold_a, w_stall |=> m_axi_wvalid_o && $stable({m_axi_wdata_o, m_axi_wstrb_o}))

  `KC_ASSERT(load_tag_range_a,
             load_req_valid_i && load_req_ready_i |-> load_req_i.tag < TagW'(NumTags))
  `KC_ASSERT(load_l_addr_aligned_a,
             load_req_valid_i && load_req_ready_i |-> load_req_i.l_addr[ByteOffW-1:0] == '0)
  `KC_ASSERT(wb_tag_range_a, wb_valid_i |-> wb_i.tag < TagW'(NumTags))
  `KC_ASSERT(
      wb_line_range_a,
      wb_valid_i && wb_i.kind == WbLine |-> (11'(wb_i.index) << ByteOffW) + 11'(wb_i.bytes) <= 11'(wb_order) * (11'(wb_order) + 11'd1))
  `KC_ASSERT(
      wb_bytes_range_a,
      wb_valid_i && wb_i.kind != WbEnd |-> wb_i.bytes != '0 && wb_i.bytes <= ByteCountW'(BeatBytes))
  `KC_ASSERT(wb_order_match_a, wb_valid_i && wb_i.kind != WbEnd |-> wb_i.order == wb_order)
  `KC_ASSERT(wb_solution_rhs_a,
             wb_valid_i && wb_i.kind == WbSolution |-> NrhsW'(wb_i.index) < job_q[wb_i.tag].nrhs)
  `KC_ASSERT(wb_recip_hi_order_a,
             wb_valid_i && wb_i.kind == WbRecipHi |-> wb_order > OrderW'(WordsPerBeat))

  `KC_ASSERT(write_queue_overflow_a, wq_push |-> wq_push_ready)
  `KC_ASSERT(resp_queue_overflow_a, resp_push |-> resp_push_ready)
  `KC_ASSERT(inflight_range_a, inflight_q <= RespCountW'(WrOutstanding))
  `KC_ASSERT(resp_pop_data_a, b_data |-> resp_valid && !resp_head.is_end)

  `KC_ASSERT(b_id_range_a, m_axi_bvalid_i |-> m_axi_bid_i < RecWrIdBase + AxiIdW'(NumClients))
  `KC_ASSERT(b_data_outstanding_a, b_data |-> data_aw_out_q != '0)
  `KC_ASSERT(b_rec_outstanding_a, b_rec |-> rec_aw_out_q[b_client] != '0)
  `KC_ASSERT(rec_count_range_a, rec_ack_valid_o |-> rec_count_q[rec_ack_o.client] != '0)

  `KC_ASSERT(aw_in_window_a, m_axi_awvalid_o |-> aw_window_ok)
  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    `KC_ASSERT(
        window_held_a,
        client_held[c] |=> $stable({cfg_i[c].win_base, cfg_i[c].win_limit, cfg_i[c].ring_base}))
  end
  `KC_ASSERT(aw_owner_a, m_axi_awvalid_o && m_axi_awid_o == DataWrId |-> aw_owner_ok)
  `KC_ASSERT(w_strobes_in_job_a, m_axi_wvalid_o && wq_head.id == DataWrId |-> strobes_ok)

  `KC_COVER(partial_line_c, beat_move && beat_q.kind == WbLine && !beat_strb[StrbW-1])
  `KC_COVER(solution_write_c, beat_move && beat_q.kind == WbSolution)
  `KC_COVER(data_error_c, b_data && m_axi_bresp_i[1])
  `KC_COVER(record_error_c, b_rec && m_axi_bresp_i[1])
  `KC_COVER(end_marker_c, end_pop)
  `KC_COVER(both_granted_c, data_request && rec_request)
  `KC_COVER(w_before_aw_c, w_sent_q && !aw_sent_q)
  `KC_COVER(aw_before_w_c, aw_sent_q && !w_sent_q)
  `KC_COVER(resp_queue_full_c, !resp_push_ready)
`endif

endmodule
