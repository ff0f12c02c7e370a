module kc_qr_sched_formal
  import kc_pkg::*;
  import kc_qr_pkg::*;
#(
    parameter bit Invariants = 1'b1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input kc_client_cfg_t  [NumClients-1:0] cfg_i,
    input logic            [NumClients-1:0] desc_valid_i,
    input kc_qr_job_desc_t [NumClients-1:0] desc_i,
    input logic                             job_end_valid_i,
    input kc_qr_job_end_t                   job_end_i,
    input logic                             wr_done_valid_i,
    input kc_qr_wr_done_t                   wr_done_i,
    input logic                             rec_req_ready_i,
    input logic                             rec_ack_valid_i,
    input kc_rec_ack_t                      rec_ack_i
);

  localparam int unsigned RingSize = 1 << RingIdxW;
  localparam int unsigned OpenW = RingIdxW + 1;
  localparam int unsigned RecOpenW = $clog2(QrRecLimit + 1);
  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);
  localparam int unsigned TagCountW = $clog2(QrNumTags + 1);
  localparam int unsigned WaitW = 4;
  // a due record waits for the other clients' records, one each, then two stages
  localparam int unsigned RecordWait = NumClients + 1;

  logic [NumClients-1:0] desc_pop;
  logic bind_valid;
  kc_qr_bind_t bind_job;
  logic rec_req_valid;
  kc_qr_rec_req_t rec_req;
  logic [NumClients-1:0] client_busy;

  kc_qr_sched dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .desc_valid_i   (desc_valid_i),
      .desc_i         (desc_i),
      .desc_pop_o     (desc_pop),
      .bind_valid_o   (bind_valid),
      .bind_o         (bind_job),
      .job_end_valid_i(job_end_valid_i),
      .job_end_i      (job_end_i),
      .wr_done_valid_i(wr_done_valid_i),
      .wr_done_i      (wr_done_i),
      .rec_req_valid_o(rec_req_valid),
      .rec_req_o      (rec_req),
      .rec_req_ready_i(rec_req_ready_i),
      .rec_ack_valid_i(rec_ack_valid_i),
      .rec_ack_i      (rec_ack_i),
      .client_busy_o  (client_busy)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // jobs as seen from outside, each named by its client and ring entry
  logic [NumClients-1:0][RingIdxW-1:0] next_idx_q, oldest_idx_q;
  logic [NumClients-1:0] next_phase_q, oldest_phase_q;
  logic [NumClients-1:0][OpenW-1:0] open_jobs_q;
  logic [NumClients-1:0][RecOpenW-1:0] open_recs_q;
  logic [NumClients-1:0][WaitW-1:0] wait_q;

  logic [QrNumTags-1:0] held_q;
  logic [QrNumTags-1:0][ClientW-1:0] tag_client_q;
  logic [QrNumTags-1:0][RingIdxW-1:0] tag_idx_q;
  logic [QrNumTags-1:0] tag_phase_q;
  logic [QrNumTags-1:0] refused_q, bound_q, ended_q, rd_err_q, rank_def_q, written_q, wr_err_q;
  kc_status_e [QrNumTags-1:0] pre_status_q;

  logic pend_valid_q;
  logic [ClientW-1:0] pend_client_q;
  logic [QrTagW-1:0] pend_tag_q;

  logic [NumSlots-1:0] slot_bound_q;
  logic [NumSlots-1:0][QrTagW-1:0] slot_tag_q;
  logic [NumSlots-1:0][ClientW-1:0] slot_client_q;

  // dispatch
  logic dispatch, take_slot;
  logic [ClientW-1:0] winner;
  logic [ QrTagW-1:0] new_tag;

  always_comb begin
    winner = '0;
    for (int c = 0; c < NumClients; c++) if (desc_pop[c]) winner = ClientW'(c);
  end

  assign dispatch  = (desc_pop != '0);
  assign take_slot = dispatch && (desc_i[winner].pre_status == StDone);
  assign new_tag   = dut.new_tag;

  // records
  logic release_rec;
  logic [ClientW-1:0] rec_client;
  logic [QrNumTags-1:0] rec_match;
  logic [QrTagW-1:0] rec_tag;
  logic one_match;
  logic [QrNumTags-1:0] complete;
  kc_status_e [QrNumTags-1:0] expected;

  assign release_rec = rec_req_valid && rec_req_ready_i;
  assign rec_client  = rec_req.client;

  always_comb begin
    rec_tag = '0;
    for (int t = 0; t < QrNumTags; t++) begin
      complete[t] = refused_q[t] || (ended_q[t] && (rd_err_q[t] || written_q[t]));
      if (refused_q[t]) expected[t] = pre_status_q[t];
      else if (rd_err_q[t]) expected[t] = StReadErr;
      else if (wr_err_q[t]) expected[t] = StWriteErr;
      else if (rank_def_q[t]) expected[t] = StNotPd;
      else expected[t] = StDone;
      rec_match[t] = held_q[t] && (tag_client_q[t] == rec_client) &&
          (tag_idx_q[t] == rec_req.ring_idx) && (tag_phase_q[t] == rec_req.word0.phase);
      if (rec_match[t]) rec_tag = QrTagW'(t);
    end
    one_match = (rec_match != '0) && ((rec_match & (rec_match - 1'b1)) == '0);
  end

  // the oldest open job of each client, and whether its record is due
  logic [NumClients-1:0] oldest_complete, younger_done, due;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      oldest_complete[c] = 1'b0;
      younger_done[c] = 1'b0;
      for (int t = 0; t < QrNumTags; t++) begin
        if (held_q[t] && (tag_client_q[t] == ClientW'(c)) && complete[t]) begin
          if ((tag_idx_q[t] == oldest_idx_q[c]) && (tag_phase_q[t] == oldest_phase_q[c])) begin
            oldest_complete[c] = 1'b1;
          end else begin
            younger_done[c] = 1'b1;
          end
        end
      end
      due[c] = rec_req_ready_i && oldest_complete[c] &&
          ((open_recs_q[c] + RecOpenW'(2)) < RecOpenW'(QrRecLimit)) &&
          !(release_rec && (rec_client == ClientW'(c)));
    end
  end

  // slots held, a bind of this cycle included
  logic [NumClients-1:0][SlotCountW-1:0] slots_of;
  logic [SlotCountW-1:0] slots_bound;
  logic some_slotless;

  always_comb begin
    slots_of = '0;
    slots_bound = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_bound_q[s]) slots_of[slot_client_q[s]] = slots_of[slot_client_q[s]] + 1'b1;
    end
    if (bind_valid) slots_of[bind_job.client] = slots_of[bind_job.client] + 1'b1;
    some_slotless = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      slots_bound = slots_bound + slots_of[c];
      if (cfg_i[c].enable && (slots_of[c] == '0)) some_slotless = 1'b1;
    end
  end

  // the ring offers its entries in order and an entry again only after its record was taken
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      assume (desc_i[c].ring_idx == next_idx_q[c] && desc_i[c].phase == next_phase_q[c]);
      assume (!desc_valid_i[c] || (open_jobs_q[c] < OpenW'(RingSize)));
      assume (desc_i[c].user_tag == '0 && desc_i[c].a_addr == '0 && desc_i[c].r_addr == '0 &&
              desc_i[c].x_addr == '0);
      assume (cfg_i[c].ring_base == '0 && cfg_i[c].win_base == '0 &&
              cfg_i[c].win_limit == '0 && cfg_i[c].epsilon == '0);
    end
  end

  // the sequencer ends each bound job once, and the DMA finishes its writes once unless its
  // reads failed, and returns a response only for an open record
  always_comb begin
    if (rst_ni) begin
      if (job_end_valid_i) begin
        assume (slot_bound_q[job_end_i.slot]);
        assume (!(job_end_i.rd_err && written_q[slot_tag_q[job_end_i.slot]]));
      end
      if (wr_done_valid_i) begin
        assume (int'(wr_done_i.tag) < QrNumTags);
        assume (held_q[wr_done_i.tag] && bound_q[wr_done_i.tag] && !written_q[wr_done_i.tag]);
        assume (!(ended_q[wr_done_i.tag] && rd_err_q[wr_done_i.tag]));
        assume (!(job_end_valid_i && job_end_i.rd_err &&
                  (slot_tag_q[job_end_i.slot] == wr_done_i.tag)));
      end
      if (rec_ack_valid_i) assume (open_recs_q[rec_ack_i.client] != '0);
    end
  end

  // harness books
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_idx_q <= '0;
      next_phase_q <= '0;
      oldest_idx_q <= '0;
      oldest_phase_q <= '0;
      open_jobs_q <= '0;
      open_recs_q <= '0;
      wait_q <= '0;
      held_q <= '0;
      pend_valid_q <= 1'b0;
      slot_bound_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        open_jobs_q[c] <= open_jobs_q[c] + OpenW'(dispatch && (winner == ClientW'(c))) -
            OpenW'(release_rec && (rec_client == ClientW'(c)));
        open_recs_q[c] <= open_recs_q[c] + RecOpenW'(release_rec && (rec_client == ClientW'(c))) -
            RecOpenW'(rec_ack_valid_i && (rec_ack_i.client == ClientW'(c)));
        wait_q[c] <= due[c] ? wait_q[c] + WaitW'(1) : '0;
      end

      if (dispatch) begin
        next_idx_q[winner] <= next_idx_q[winner] + RingIdxW'(1);
        if (next_idx_q[winner] == RingIdxW'(RingSize - 1))
          next_phase_q[winner] <= !next_phase_q[winner];
        held_q[new_tag] <= 1'b1;
      end
      pend_valid_q <= take_slot;
      if (bind_valid) slot_bound_q[bind_job.slot] <= 1'b1;
      if (job_end_valid_i) slot_bound_q[job_end_i.slot] <= 1'b0;

      if (release_rec) begin
        held_q[rec_tag] <= 1'b0;
        oldest_idx_q[rec_client] <= oldest_idx_q[rec_client] + RingIdxW'(1);
        if (oldest_idx_q[rec_client] == RingIdxW'(RingSize - 1)) begin
          oldest_phase_q[rec_client] <= !oldest_phase_q[rec_client];
        end
      end
    end
  end

  // job details, valid while the tag or slot is held
  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      tag_client_q[new_tag] <= winner;
      tag_idx_q[new_tag] <= next_idx_q[winner];
      tag_phase_q[new_tag] <= next_phase_q[winner];
      refused_q[new_tag] <= !take_slot;
      pre_status_q[new_tag] <= desc_i[winner].pre_status;
      bound_q[new_tag] <= 1'b0;
      ended_q[new_tag] <= 1'b0;
      written_q[new_tag] <= 1'b0;
    end
    pend_client_q <= winner;
    pend_tag_q <= new_tag;

    if (bind_valid) begin
      slot_tag_q[bind_job.slot] <= bind_job.tag;
      slot_client_q[bind_job.slot] <= bind_job.client;
      bound_q[bind_job.tag] <= 1'b1;
    end
    if (job_end_valid_i) begin
      ended_q[slot_tag_q[job_end_i.slot]] <= 1'b1;
      rd_err_q[slot_tag_q[job_end_i.slot]] <= job_end_i.rd_err;
      rank_def_q[slot_tag_q[job_end_i.slot]] <= job_end_i.rank_def;
    end
    if (wr_done_valid_i) begin
      written_q[wr_done_i.tag] <= 1'b1;
      wr_err_q[wr_done_i.tag]  <= wr_done_i.wr_err;
    end
  end

  // one record per accepted job, after its writes, with its own status
  qr_sched_record_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_rec || one_match);
  qr_sched_record_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_rec || complete[rec_tag]);
  qr_sched_record_status_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !release_rec || (rec_req.word0.status == expected[rec_tag]));
  qr_sched_record_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !release_rec || (open_recs_q[rec_client] < RecOpenW'(QrRecLimit)));
  for (genvar c = 0; c < NumClients; c++) begin : g_wait
    qr_sched_record_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[c] <= WaitW'(RecordWait));
  end

  // ring order per client
  qr_sched_ring_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !release_rec || ((rec_req.ring_idx == oldest_idx_q[rec_client]) &&
                       (rec_req.word0.phase == oldest_phase_q[rec_client])));

  // one job per tag and per slot
  qr_sched_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dispatch || ((int'(new_tag) < QrNumTags) && !held_q[new_tag]));
  qr_sched_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((desc_pop & (desc_pop - 1'b1)) == '0) && ((desc_pop & ~desc_valid_i) == '0));
  qr_sched_bind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bind_valid == pend_valid_q) && (!bind_valid ||
       ((bind_job.client == pend_client_q) && (bind_job.tag == pend_tag_q))));
  qr_sched_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bind_valid || ((int'(bind_job.slot) < NumSlots) && !slot_bound_q[bind_job.slot]));

  // slots kept for a client that holds none
  qr_sched_kept_slots_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(take_slot && some_slotless && (slots_of[winner] != '0)) ||
      (int'(slots_bound) + 1 + QrKeptSlots <= NumSlots + int'(job_end_valid_i)));

  // scheduler state against the harness books
  localparam int unsigned OrderDepth = QrMaxTagsPerClient;
  localparam int unsigned HeldW = $clog2(QrMaxTagsPerClient + 1);

  typedef logic [OpenW-1:0] seq_t;

  function automatic seq_t seq_of(input logic phase, input logic [RingIdxW-1:0] idx);
    return {phase, idx};
  endfunction

  localparam int unsigned OrderPtrW = $clog2(OrderDepth);

  logic [NumClients-1:0][HeldW-1:0] order_count;
  logic [NumClients-1:0][OrderPtrW-1:0] order_rd, order_wr;
  logic [NumClients-1:0][OrderDepth-1:0][QrTagW-1:0] order_mem;

  for (genvar c = 0; c < NumClients; c++) begin : g_order_view
    assign order_count[c] = dut.u_rec.g_order[c].u_order.count_q;
    assign order_rd[c] = dut.u_rec.g_order[c].u_order.rd_ptr_q;
    assign order_wr[c] = dut.u_rec.g_order[c].u_order.wr_ptr_q;
    assign order_mem[c] = dut.u_rec.g_order[c].u_order.mem_q;
  end

  seq_t [QrNumTags-1:0] tag_seq;
  seq_t [NumClients-1:0] oldest_seq;
  logic [NumClients-1:0][1:0] staged;
  logic [NumClients-1:0] ring_ok, order_ok, wait_ok;
  logic [QrNumTags-1:0] tag_ok;
  logic [ NumSlots-1:0] slot_ok;
  logic stage_ok, pend_ok, count_ok;

  always_comb begin
    logic [TagCountW-1:0] free_count;
    logic [NumClients-1:0][HeldW-1:0] held_count;
    logic [SlotCountW-1:0] free_slots;

    for (int t = 0; t < QrNumTags; t++) tag_seq[t] = seq_of(tag_phase_q[t], tag_idx_q[t]);
    for (int c = 0; c < NumClients; c++) begin
      oldest_seq[c] = seq_of(oldest_phase_q[c], oldest_idx_q[c]);
      staged[c] = 2'(dut.u_rec.rec_valid_q && (dut.u_rec.rec_q.client == ClientW'(c))) +
          2'(dut.u_rec.chosen_valid_q && (dut.u_rec.chosen_client_q == ClientW'(c)));
    end

    // ring books and tag counts
    free_count = '0;
    held_count = '0;
    for (int t = 0; t < QrNumTags; t++) begin
      free_count = free_count + TagCountW'(!held_q[t]);
      if (held_q[t]) held_count[tag_client_q[t]] = held_count[tag_client_q[t]] + 1'b1;
    end
    count_ok = (free_count == dut.free_tags_q);
    for (int c = 0; c < NumClients; c++) begin
      ring_ok[c] = (seq_of(next_phase_q[c], next_idx_q[c]) - oldest_seq[c] == open_jobs_q[c]) &&
          (open_jobs_q[c] <= OpenW'(OrderDepth)) && (OpenW'(held_count[c]) == open_jobs_q[c]) &&
          (dut.tags_held_q[c] == held_count[c]) && (dut.u_rec.rec_open_q[c] == open_recs_q[c]) &&
          (int'(open_recs_q[c]) + int'(staged[c]) <= QrRecLimit);
    end

    // every held tag is one open job of its client, with the scheduler's progress and origin
    for (int t = 0; t < QrNumTags; t++) begin
      tag_ok[t] = (dut.tag_free_q[t] == !held_q[t]);
      if (held_q[t]) begin
        if ((tag_seq[t] - oldest_seq[tag_client_q[t]]) >= open_jobs_q[tag_client_q[t]]) begin
          tag_ok[t] = 1'b0;
        end
        for (int o = 0; o < QrNumTags; o++) begin
          if ((o != t) && held_q[o] && (tag_client_q[o] == tag_client_q[t]) &&
              (tag_seq[o] == tag_seq[t])) begin
            tag_ok[t] = 1'b0;
          end
        end
        if ((dut.u_rec.progress_q[t].early != refused_q[t]) ||
            (dut.u_rec.origin_q[t].ring_idx != tag_idx_q[t]) ||
            (dut.u_rec.origin_q[t].phase != tag_phase_q[t])) begin
          tag_ok[t] = 1'b0;
        end
        if (refused_q[t] && (dut.u_rec.origin_q[t].pre_status != pre_status_q[t])) tag_ok[t] = 1'b0;
        if (!refused_q[t]) begin
          if ((dut.u_rec.progress_q[t].ended != ended_q[t]) ||
              (dut.u_rec.progress_q[t].written != written_q[t])) begin
            tag_ok[t] = 1'b0;
          end
          if (!bound_q[t] && (ended_q[t] || written_q[t])) tag_ok[t] = 1'b0;
          if (!bound_q[t] && !(pend_valid_q && (pend_tag_q == QrTagW'(t)))) tag_ok[t] = 1'b0;
          if (ended_q[t] && ((dut.u_rec.progress_q[t].needs_write == rd_err_q[t]) ||
                             (dut.u_rec.result_q[t].status !=
                              (rd_err_q[t] ? StReadErr : (rank_def_q[t] ? StNotPd : StDone))))) begin
            tag_ok[t] = 1'b0;
          end
          if (ended_q[t] && rd_err_q[t] && written_q[t]) tag_ok[t] = 1'b0;
          if (written_q[t] && (dut.u_rec.progress_q[t].write_err != wr_err_q[t])) tag_ok[t] = 1'b0;
        end
      end
    end

    // record stages hold the oldest open jobs, then the order queue the rest in ring order
    stage_ok = 1'b1;
    if (dut.u_rec.rec_valid_q) begin
      if (!held_q[dut.u_rec.rec_tag_q] || !complete[dut.u_rec.rec_tag_q] ||
          (tag_client_q[dut.u_rec.rec_tag_q] != dut.u_rec.rec_q.client) ||
          (tag_seq[dut.u_rec.rec_tag_q] != oldest_seq[dut.u_rec.rec_q.client]) ||
          (dut.u_rec.rec_q.ring_idx != tag_idx_q[dut.u_rec.rec_tag_q]) ||
          (dut.u_rec.rec_q.word0.phase != tag_phase_q[dut.u_rec.rec_tag_q]) ||
          (dut.u_rec.rec_q.word0.status != expected[dut.u_rec.rec_tag_q])) begin
        stage_ok = 1'b0;
      end
    end
    if (dut.u_rec.chosen_valid_q) begin
      if (!held_q[dut.u_rec.chosen_tag_q] || !complete[dut.u_rec.chosen_tag_q] ||
          (tag_client_q[dut.u_rec.chosen_tag_q] != dut.u_rec.chosen_client_q) ||
          (tag_seq[dut.u_rec.chosen_tag_q] != oldest_seq[dut.u_rec.chosen_client_q] +
           seq_t'(staged[dut.u_rec.chosen_client_q] == 2'd2))) begin
        stage_ok = 1'b0;
      end
    end
    if (dut.u_rec.rec_valid_q && (int'(dut.u_rec.rec_tag_q) >= QrNumTags)) stage_ok = 1'b0;
    if (dut.u_rec.chosen_valid_q && (int'(dut.u_rec.chosen_tag_q) >= QrNumTags)) stage_ok = 1'b0;

    for (int c = 0; c < NumClients; c++) begin
      logic [HeldW-1:0] count;
      logic [OrderPtrW-1:0] rd_ptr;
      logic [OrderPtrW-1:0] wr_ptr;
      count = order_count[c];
      rd_ptr = order_rd[c];
      wr_ptr = order_wr[c];
      order_ok[c] = (count <= HeldW'(OrderDepth)) && (int'(rd_ptr) < OrderDepth) &&
          (int'(wr_ptr) < OrderDepth) &&
          (int'(wr_ptr) == ((int'(rd_ptr) + int'(count)) % OrderDepth)) &&
          (OpenW'(count) + OpenW'(staged[c]) == open_jobs_q[c]);
      for (int p = 0; p < OrderDepth; p++) begin
        int unsigned offset;
        logic [QrTagW-1:0] entry;
        entry  = order_mem[c][p];
        offset = (p >= int'(rd_ptr)) ? p - int'(rd_ptr) : p + OrderDepth - int'(rd_ptr);
        if (offset < int'(count)) begin
          if ((int'(entry) >= QrNumTags) || !held_q[entry] ||
              (tag_client_q[entry] != ClientW'(c)) ||
              (tag_seq[entry] != oldest_seq[c] + seq_t'(staged[c]) + seq_t'(offset))) begin
            order_ok[c] = 1'b0;
          end
        end
      end
    end

    // slots, and the bind on its way
    free_slots = '0;
    for (int s = 0; s < NumSlots; s++) begin
      logic pending;
      pending = dut.bind_valid_q && (dut.bind_q.slot == SlotW'(s));
      free_slots = free_slots + SlotCountW'(dut.slot_free_q[s]);
      slot_ok[s] = (dut.slot_free_q[s] == !(slot_bound_q[s] || pending)) &&
          !(slot_bound_q[s] && pending);
      if (slot_bound_q[s]) begin
        if ((dut.slot_tag_q[s] != slot_tag_q[s]) || (dut.slot_client_q[s] != slot_client_q[s]) ||
            (int'(slot_tag_q[s]) >= QrNumTags) || !held_q[slot_tag_q[s]] ||
            refused_q[slot_tag_q[s]] || !bound_q[slot_tag_q[s]] || ended_q[slot_tag_q[s]] ||
            (tag_client_q[slot_tag_q[s]] != slot_client_q[s])) begin
          slot_ok[s] = 1'b0;
        end
        for (int o = 0; o < NumSlots; o++) begin
          if ((o != s) && slot_bound_q[o] && (slot_tag_q[o] == slot_tag_q[s])) slot_ok[s] = 1'b0;
        end
      end
    end
    for (int c = 0; c < NumClients; c++) begin
      if (dut.slots_held_q[c] != slots_of[c]) count_ok = 1'b0;
    end
    if (dut.free_slots_q != free_slots) count_ok = 1'b0;

    pend_ok = (dut.bind_valid_q == pend_valid_q);
    if (pend_valid_q) begin
      if ((dut.bind_q.tag != pend_tag_q) || (dut.bind_q.client != pend_client_q) ||
          (int'(pend_tag_q) >= QrNumTags) || !held_q[pend_tag_q] || refused_q[pend_tag_q] ||
          bound_q[pend_tag_q] || (tag_client_q[pend_tag_q] != pend_client_q) ||
          (int'(dut.bind_q.slot) >= NumSlots) ||
          (dut.slot_tag_q[dut.bind_q.slot] != pend_tag_q) ||
          (dut.slot_client_q[dut.bind_q.slot] != pend_client_q)) begin
        pend_ok = 1'b0;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_bound_q[s] && (slot_tag_q[s] == pend_tag_q)) pend_ok = 1'b0;
      end
    end

    // A waiting client comes one step nearer the round-robin pick with every choice, then takes
    // at most two cycles through the stages.
    for (int c = 0; c < NumClients; c++) begin
      logic [ClientW-1:0] ahead;
      ahead = ClientW'(c) - dut.u_rec.u_rr.last_q - ClientW'(1);
      if (staged[c] == '0)
        wait_ok[c] = (int'(wait_q[c]) + int'(ahead) <= NumClients - 1) || (wait_q[c] == '0);
      else if (dut.u_rec.rec_valid_q && (dut.u_rec.rec_q.client == ClientW'(c)))
        wait_ok[c] = (wait_q[c] <= WaitW'(NumClients + 1));
      else wait_ok[c] = (wait_q[c] <= WaitW'(NumClients));
    end
  end

  if (Invariants) begin : g_invariants
    qr_sched_ring_books_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (ring_ok == '1) && count_ok);
    qr_sched_tag_books_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tag_ok == '1);
    qr_sched_stages_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_ok);
    qr_sched_order_queue_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok == '1);
    qr_sched_slot_books_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_ok == '1) && pend_ok);
    qr_sched_wait_pick_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_ok == '1);
  end

  qr_sched_ring_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      release_rec && (rec_req.ring_idx == '0) && rec_req.word0.phase);
  qr_sched_younger_done_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) younger_done[1] && !oldest_complete[1]);
  qr_sched_written_record_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      release_rec && written_q[rec_tag] && !refused_q[rec_tag] && (rec_client == ClientW'(1)));
  qr_sched_record_limit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      release_rec && (open_recs_q[rec_client] == RecOpenW'(QrRecLimit - 1)));
  qr_sched_record_wait_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_q[2] == WaitW'(RecordWait));
  qr_sched_tag_reuse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_slot && (new_tag == '0) && (open_jobs_q[0] != '0));
  qr_sched_slot_reuse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bind_valid && $past(
      job_end_valid_i
  ) && (bind_job.slot == $past(
      job_end_i.slot
  )));
  qr_sched_kept_slots_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i[0] && (desc_i[0].pre_status == StDone) && (slots_of[0] != '0) &&
      some_slotless && (int'(slots_bound) < NumSlots + int'(job_end_valid_i)) && !dut.slot_ok[0]);
  qr_sched_kept_slot_taken_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_slot && (slots_of[winner] == '0) &&
      (int'(slots_bound) + QrKeptSlots == NumSlots + int'(job_end_valid_i)));

endmodule
