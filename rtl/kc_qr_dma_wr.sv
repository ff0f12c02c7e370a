`include "kc_assert.svh"

module kc_qr_dma_wr
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  kc_client_cfg_t [NumClients-1:0] cfg_i,
    input  logic                            bind_valid_i,
    input  kc_qr_bind_t                     bind_i,
    // data beats
    input  logic                            beat_valid_i,
    input  kc_qr_beat_t                     beat_i,
    output logic                            wb_credit_o,
    output logic                            wr_done_valid_o,
    output kc_qr_wr_done_t                  wr_done_o,
    // records
    input  logic                            rec_req_valid_i,
    input  kc_qr_rec_req_t                  rec_req_i,
    output logic                            rec_req_ready_o,
    output logic                            rec_ack_valid_o,
    output kc_rec_ack_t                     rec_ack_o,
    output logic           [NumClients-1:0] rec_pending_o,
    // axi write address
    output logic           [    AxiIdW-1:0] m_axi_awid_o,
    output logic           [     AddrW-1:0] m_axi_awaddr_o,
    output logic           [   AxiLenW-1:0] m_axi_awlen_o,
    output logic           [           2:0] m_axi_awsize_o,
    output logic           [           1:0] m_axi_awburst_o,
    output logic                            m_axi_awlock_o,
    output logic           [           3:0] m_axi_awcache_o,
    output logic           [           2:0] m_axi_awprot_o,
    output logic           [           3:0] m_axi_awqos_o,
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    // axi write data
    output logic           [     DataW-1:0] m_axi_wdata_o,
    output logic           [     StrbW-1:0] m_axi_wstrb_o,
    output logic                            m_axi_wlast_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    // axi write response
    input  logic           [    AxiIdW-1:0] m_axi_bid_i,
    input  logic           [           1:0] m_axi_bresp_i,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o
);

  localparam int unsigned BeatOffsetW = $clog2(BeatBytes);
  localparam int unsigned LineW = AddrW - BeatOffsetW;
  localparam int unsigned DataOutstanding = 32;
  localparam int unsigned RecCountW = $clog2(QrRecLimit + 1);
  localparam int unsigned BufCountW = $clog2(QrWbCredits + 1);
  localparam int unsigned RespCountW = $clog2(DataOutstanding + 1);
  localparam logic [RangeBytesW-1:0] BeatRange = RangeBytesW'(BeatBytes);

  typedef struct packed {
    logic [QrTagW-1:0]  tag;
    logic [ClientW-1:0] client;
    logic [LineW-1:0]   r_line;
    logic [LineW-1:0]   x_line;
  } job_t;

  typedef struct packed {
    logic [QrTagW-1:0] tag;
    logic [ClientW-1:0] client;
    logic [LineW-1:0] line;
    logic last;
    logic [StrbW-1:0] strb;
    logic [DataW-1:0] data;
  } entry_t;

  typedef struct packed {
    logic [QrTagW-1:0] tag;
    logic last;
  } resp_t;

  typedef struct packed {
    logic [AxiIdW-1:0]  id;
    logic [ClientW-1:0] client;
    logic [LineW-1:0]   line;
    logic [StrbW-1:0]   strb;
    logic [DataW-1:0]   data;
  } write_t;

  function automatic logic [DataW-1:0] strobe_mask(input logic [StrbW-1:0] strb);
    logic [DataW-1:0] mask;
    for (int b = 0; b < StrbW; b++) begin
      mask[b*8+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // per-slot job fields, so a slot can be bound again behind its last beat
  job_t [NumSlots-1:0] job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (bind_valid_i) begin
      job_q[bind_i.slot] <= '{
          tag: bind_i.tag,
          client: bind_i.client,
          r_line: bind_i.r_addr[AddrW-1:BeatOffsetW],
          x_line: bind_i.x_addr[AddrW-1:BeatOffsetW]
      };
    end
  end

  // beat buffer
  job_t beat_job;
  entry_t beat_entry;
  logic buf_valid;
  logic buf_pop;
  entry_t buf_head;
  logic buf_ready;
  logic [BufCountW-1:0] buf_count;

  assign beat_job = job_q[beat_i.slot];

  always_comb begin
    beat_entry.tag = beat_job.tag;
    beat_entry.client = beat_job.client;
    beat_entry.line = (beat_i.index == QrColsW'(QrMaxCols)) ? beat_job.x_line :
        beat_job.r_line + LineW'(beat_i.index);
    beat_entry.last = beat_i.last;
    beat_entry.strb = beat_i.strb;
    beat_entry.data = beat_i.data & strobe_mask(beat_i.strb);
  end

  kc_fifo #(
      .Width($bits(entry_t)),
      .Depth(QrWbCredits)
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(beat_valid_i),
      .push_ready_o(buf_ready),
      .push_data_i (beat_entry),
      .pop_valid_o (buf_valid),
      .pop_ready_i (buf_pop),
      .pop_data_o  (buf_head),
      .count_o     (buf_count)
  );

  // record stage, address formed on entry
  logic rec_valid_q;
  logic [ClientW-1:0] rec_client_q;
  logic [LineW-1:0] rec_line_q;
  kc_qr_rec_word_t rec_word0_q;
  kc_qr_rec_word1_t rec_word1_q;
  logic rec_grant;
  logic rec_stage_free;
  logic rec_take;
  logic [NumClients-1:0][RecCountW-1:0] rec_count_q;

  // The scheduler offers a record only while its client has fewer than QrRecLimit open, because a
  // subordinate may hold record responses for any time. The stage never refuses a record for the
  // count, which would leave the records of every other client waiting behind it.
  assign rec_stage_free = !rec_valid_q || rec_grant;
  assign rec_req_ready_o = rec_stage_free;
  assign rec_take = rec_req_valid_i && rec_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (rec_stage_free) begin
      rec_valid_q <= rec_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_take) begin
      rec_client_q <= rec_req_i.client;
      rec_line_q <= cfg_i[rec_req_i.client].ring_base[AddrW-1:BeatOffsetW] +
          LineW'(rec_req_i.ring_idx);
      rec_word0_q <= rec_req_i.word0;
      rec_word1_q <= rec_req_i.word1;
    end
  end

  // in-order queue of data responses
  logic resp_push;
  resp_t resp_entry;
  logic resp_room;
  logic resp_valid;
  logic resp_pop;
  resp_t resp_head;
  logic [RespCountW-1:0] resp_count;

  kc_fifo #(
      .Width($bits(resp_t)),
      .Depth(DataOutstanding)
  ) u_responses (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(resp_push),
      .push_ready_o(resp_room),
      .push_data_i (resp_entry),
      .pop_valid_o (resp_valid),
      .pop_ready_i (resp_pop),
      .pop_data_o  (resp_head),
      .count_o     (resp_count)
  );

  // write register
  // AW and W of a write are raised together and the write leaves once both are taken, because a
  // subordinate may hold AWREADY until it sees WVALID.
  logic   aw_owed_q;
  logic   w_owed_q;
  write_t write_q;
  logic   aw_take;
  logic   w_take;
  logic   write_free;
  logic   write_load;

  assign aw_take = m_axi_awvalid_o && m_axi_awready_i;
  assign w_take = m_axi_wvalid_o && m_axi_wready_i;
  assign write_free = (!aw_owed_q || aw_take) && (!w_owed_q || w_take);

  // pick between data and records
  logic data_want;
  logic data_grant;
  logic prefer_rec_q;

  assign data_want = buf_valid && resp_room;
  assign rec_grant = rec_valid_q && write_free && (prefer_rec_q || !data_want);
  assign data_grant = data_want && write_free && !rec_grant;
  assign write_load = data_grant || rec_grant;
  assign buf_pop = data_grant;
  assign resp_push = buf_pop;
  assign resp_entry = '{tag: buf_head.tag, last: buf_head.last};

  write_t data_write;
  write_t rec_write;

  assign data_write = '{
          id: DataWrId,
          client: buf_head.client,
          line: buf_head.line,
          strb: buf_head.strb,
          data: buf_head.data
      };
  assign rec_write = '{
          id: RecWrIdBase + AxiIdW'(rec_client_q),
          client: rec_client_q,
          line: rec_line_q,
          strb: '1,
          data: DataW'({rec_word1_q, rec_word0_q})
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_owed_q <= 1'b0;
      w_owed_q <= 1'b0;
      prefer_rec_q <= 1'b0;
    end else begin
      if (write_free) begin
        aw_owed_q <= write_load;
        w_owed_q  <= write_load;
      end else begin
        aw_owed_q <= aw_owed_q && !aw_take;
        w_owed_q  <= w_owed_q && !w_take;
      end
      if (data_grant) begin
        prefer_rec_q <= 1'b1;
      end else if (rec_grant) begin
        prefer_rec_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load) begin
      write_q <= rec_grant ? rec_write : data_write;
    end
  end

  assign m_axi_awvalid_o = aw_owed_q;
  assign m_axi_awid_o = write_q.id;
  assign m_axi_awaddr_o = {write_q.line, BeatOffsetW'(0)};
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = AxiSize32;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;
  assign m_axi_awqos_o = '0;

  assign m_axi_wvalid_o = w_owed_q;
  assign m_axi_wdata_o = write_q.data;
  assign m_axi_wstrb_o = write_q.strb;
  assign m_axi_wlast_o = 1'b1;

  // write responses
  logic bready_q;
  logic b_take;
  logic b_data;
  logic b_rec;
  logic b_failed;
  logic [ClientW-1:0] b_client;

  assign m_axi_bready_o = bready_q;
  assign b_take = m_axi_bvalid_i && m_axi_bready_o;
  assign b_data = b_take && (m_axi_bid_i == DataWrId);
  assign b_rec = b_take && (m_axi_bid_i != DataWrId);
  assign b_failed = m_axi_bresp_i == AxiRespSlverr || m_axi_bresp_i == AxiRespDecerr;
  assign b_client = ClientW'(m_axi_bid_i - RecWrIdBase);
  assign resp_pop = b_data;

  // errors per job tag
  logic [QrNumTags-1:0] err_q;
  logic [QrNumTags-1:0] err_d;
  logic head_err;

  assign head_err = err_q[resp_head.tag] || (b_data && b_failed);

  always_comb begin
    err_d = err_q;
    if (resp_pop && resp_head.last) begin
      err_d[resp_head.tag] = 1'b0;
    end else if (resp_pop && head_err) begin
      err_d[resp_head.tag] = 1'b1;
    end
  end

  // record accounting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      err_q <= '0;
      rec_count_q <= '0;
      wr_done_valid_o <= 1'b0;
      wr_done_o <= '0;
      rec_ack_valid_o <= 1'b0;
      rec_ack_o <= '0;
      wb_credit_o <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      err_q <= err_d;
      for (int c = 0; c < NumClients; c++) begin
        rec_count_q[c] <= rec_count_q[c] +
            RecCountW'(rec_take && rec_req_i.client == ClientW'(c)) -
            RecCountW'(rec_ack_valid_o && rec_ack_o.client == ClientW'(c));
      end
      wr_done_valid_o <= resp_pop && resp_head.last;
      wr_done_o <= '{tag: resp_head.tag, wr_err: head_err};
      rec_ack_valid_o <= b_rec;
      rec_ack_o <= '{client: b_client, err: b_failed};
      wb_credit_o <= buf_pop;
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      rec_pending_o[c] = rec_count_q[c] != '0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
      bind_i.opcode,
      bind_i.rows,
      bind_i.cols,
      bind_i.epsilon,
      bind_i.a_addr,
      bind_i.r_addr[BeatOffsetW-1:0],
      bind_i.x_addr[BeatOffsetW-1:0],
      beat_i.x_shift,
      beat_i.sat,
      buf_count,
      resp_count,
      write_q.client
  };

`ifndef SYNTHESIS
  logic [RespCountW:0] aw_count_q;
  logic [RespCountW:0] w_count_q;
  logic [RespCountW:0] data_open_q;
  logic [NumClients-1:0][RecCountW-1:0] rec_open_q;
  logic [NumClients-1:0][BufCountW-1:0] buf_held_q;
  logic [NumClients-1:0] client_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q  <= '0;
      w_count_q   <= '0;
      data_open_q <= '0;
      rec_open_q  <= '0;
      buf_held_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + (RespCountW + 1)'(aw_take);
      w_count_q <= w_count_q + (RespCountW + 1)'(w_take);
      data_open_q <= data_open_q + (RespCountW + 1)'(aw_take && m_axi_awid_o == DataWrId) -
          (RespCountW + 1)'(b_data);
      for (int c = 0; c < NumClients; c++) begin
        rec_open_q[c] <= rec_open_q[c] +
            RecCountW'(aw_take && m_axi_awid_o == RecWrIdBase + AxiIdW'(c)) -
            RecCountW'(b_rec && b_client == ClientW'(c));
        buf_held_q[c] <= buf_held_q[c] +
            BufCountW'(beat_valid_i && beat_job.client == ClientW'(c)) -
            BufCountW'(buf_pop && buf_head.client == ClientW'(c));
      end
    end
  end

  // the addresses were checked against the window and the ring before they reached this unit, and
  // that check holds at the bus only if both stay put while the client has a write here
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      client_held[c] = (beat_valid_i && beat_job.client == ClientW'(c)) ||
          (buf_held_q[c] != '0) || (aw_owed_q && write_q.client == ClientW'(c)) ||
          (rec_req_valid_i && rec_req_i.client == ClientW'(c)) ||
          (rec_valid_q && rec_client_q == ClientW'(c));
    end
  end

  `KC_ASSERT_KNOWN(awvalid_known_a, m_axi_awvalid_o)
  `KC_ASSERT_KNOWN(wvalid_known_a, m_axi_wvalid_o)
  `KC_ASSERT_KNOWN(bready_known_a, m_axi_bready_o)
  `KC_ASSERT_KNOWN(wr_done_valid_known_a, wr_done_valid_o)
  `KC_ASSERT_KNOWN(rec_ack_valid_known_a, rec_ack_valid_o)
  `KC_ASSERT_KNOWN(rec_req_ready_known_a, rec_req_ready_o)

  // handshakes
  `KC_ASSERT(aw_stable_a, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                          ({m_axi_awid_o, m_axi_awaddr_o}))
  `KC_ASSERT(w_stable_a, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                         ({m_axi_wdata_o, m_axi_wstrb_o}))
  `KC_ASSERT(rec_req_stable_a, rec_req_valid_i && !rec_req_ready_o |=> rec_req_valid_i && $stable
                               (rec_req_i))
  // with equal counts neither channel has taken the write on offer, so both must show it
  `KC_ASSERT(w_with_aw_a, m_axi_awvalid_o && aw_count_q == w_count_q |-> m_axi_wvalid_o)
  `KC_ASSERT(aw_with_w_a, m_axi_wvalid_o && aw_count_q == w_count_q |-> m_axi_awvalid_o)
  `KC_ASSERT(
      aw_w_apart_a,
      aw_count_q == w_count_q || aw_count_q == w_count_q + 1'b1 || w_count_q == aw_count_q + 1'b1)
  `KC_ASSERT(write_load_a, write_load |=> m_axi_awvalid_o && m_axi_wvalid_o)
  `KC_ASSERT(b_data_open_a, b_data |-> data_open_q != '0)
  `KC_ASSERT(b_rec_open_a, b_rec |-> rec_open_q[b_client] != '0)
  `KC_ASSERT(b_id_range_a, m_axi_bvalid_i |-> m_axi_bid_i < RecWrIdBase + AxiIdW'(NumClients))

  // owner's window
  `KC_ASSERT(aw_window_a, m_axi_awvalid_o |-> in_window(m_axi_awaddr_o, BeatRange,
                                                        cfg_i[write_q.client].win_base,
                                                        cfg_i[write_q.client].win_limit))
  `KC_ASSERT(
      aw_record_owner_a,
      m_axi_awvalid_o && m_axi_awid_o != DataWrId |-> m_axi_awid_o == RecWrIdBase + AxiIdW'(write_q.client))
  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    `KC_ASSERT(
        window_held_a,
        client_held[c] |=> $stable({cfg_i[c].win_base, cfg_i[c].win_limit, cfg_i[c].ring_base}))
  end

  // buffers and queues
  `KC_ASSERT(beat_buffer_room_a, beat_valid_i |-> buf_ready)
  `KC_ASSERT(resp_queue_room_a, resp_push |-> resp_room)
  `KC_ASSERT(b_data_matches_a, b_data |-> resp_valid)
  `KC_ASSERT(rec_count_room_a, rec_take |-> rec_count_q[rec_req_i.client] != RecCountW'(QrRecLimit))
  `KC_ASSERT(rec_ack_owed_a, rec_ack_valid_o |-> rec_count_q[rec_ack_o.client] != '0)
  `KC_ASSERT(beat_index_a, beat_valid_i |-> beat_i.index <= QrColsW'(QrMaxCols))

  `KC_COVER(data_error_c, b_data && b_failed)
  `KC_COVER(record_error_c, b_rec && b_failed)
  `KC_COVER(beat_buffer_full_c, buf_count == BufCountW'(QrWbCredits))
  `KC_COVER(both_wait_c, buf_valid && rec_valid_q)
  `KC_COVER(aw_ahead_of_w_c, aw_take && m_axi_wvalid_o && !w_take)
  `KC_COVER(w_ahead_of_aw_c, w_take && m_axi_awvalid_o && !aw_take)
  `KC_COVER(aw_and_w_c, aw_take && w_take)
  `KC_COVER(resp_queue_full_c, !resp_room)
  `KC_COVER(record_limit_c, rec_count_q[0] == RecCountW'(QrRecLimit))
  `KC_COVER(record_other_at_limit_c,
            rec_take && (rec_req_i.client != '0) && (rec_count_q[0] == RecCountW'(QrRecLimit)))
`endif

endmodule
