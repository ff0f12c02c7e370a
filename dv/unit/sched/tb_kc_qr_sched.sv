module tb_kc_qr_sched;
  import kc_pkg::*;
  import kc_qr_pkg::*;

  localparam int MaxJobCost = QrMaxRows * QrMaxCols;
  localparam int StallLimit = 40;
  localparam int RecordWaitLimit = 16;
  localparam int ShareTolerancePercent = 10;
  localparam int RingSizes[NumClients] = '{8, 4096, 37, 64};

  // one accepted descriptor as the testbench follows it
  typedef struct {
    kc_qr_job_desc_t desc;
    int client;
    bit good;
    longint popped;
    logic [EpsW-1:0] epsilon;
    bit bound;
    int slot;
    int tag;
    bit ended;
    longint ended_at;
    bit needs_write;
    bit write_sent;
    bit written;
    longint written_at;
    bit write_err;
    int issues;
    int issued;
    kc_qr_job_end_t result;
  } job_t;

  // knobs of one phase
  typedef struct {
    int pre_error_percent;
    int max_rows;
    int read_err_percent;
    int write_err_percent;
    int rank_def_percent;
    int duration_base;
    int duration_per_cost;
    int duration_spread;
    int write_lag;
    int ack_lag;
    int ready_percent;
    int gap_percent;
    int toggle_percent;
    int issue_percent;
    bit usage_by_client;
  } knobs_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  kc_client_cfg_t [NumClients-1:0] cfg;
  logic [NumClients-1:0] desc_valid;
  kc_qr_job_desc_t [NumClients-1:0] desc;
  logic [NumClients-1:0] desc_pop;
  logic bind_valid;
  kc_qr_bind_t bind_job;
  logic job_end_valid;
  kc_qr_job_end_t job_end;
  logic wr_done_valid;
  kc_qr_wr_done_t wr_done;
  logic rec_req_valid;
  kc_qr_rec_req_t rec_req;
  logic rec_req_ready;
  logic rec_ack_valid;
  kc_rec_ack_t rec_ack;
  logic [NumClients-1:0] client_busy;

  always #5 clk_i = ~clk_i;

  kc_qr_sched dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .desc_pop_o     (desc_pop),
      .bind_valid_o   (bind_valid),
      .bind_o         (bind_job),
      .job_end_valid_i(job_end_valid),
      .job_end_i      (job_end),
      .wr_done_valid_i(wr_done_valid),
      .wr_done_i      (wr_done),
      .rec_req_valid_o(rec_req_valid),
      .rec_req_o      (rec_req),
      .rec_req_ready_i(rec_req_ready),
      .rec_ack_valid_i(rec_ack_valid),
      .rec_ack_i      (rec_ack),
      .client_busy_o  (client_busy)
  );

  knobs_t knobs;
  longint cycle = 0;

  // rings
  kc_qr_job_desc_t ring[NumClients][$];
  int next_idx[NumClients];
  bit next_phase[NumClients];
  bit feeding[NumClients];
  bit gap[NumClients];
  logic [NumClients-1:0] enable;
  logic [NumClients-1:0] halted;
  logic [NumClients-1:0][WeightW-1:0] weight;

  // jobs and resources
  job_t jobs[$];
  int order[NumClients][$];
  int slot_job[NumSlots];
  int tag_job[QrNumTags];
  int tags_held[NumClients];
  int slots_held[NumClients];
  int pending_bind;

  // write unit model: open records, their responses, and a client whose responses are held
  typedef struct {
    longint due;
    int client;
  } ack_t;

  ack_t acks[$];
  int rec_open[NumClients];
  int held_client = -1;
  bit rec_stage_free;
  int record_wait[NumClients];
  int limit_cycles = 0;
  int records_past_limit = 0;

  // issue cycles handed out by the sequencer model since the last job end
  int issued_since_end[NumClients];

  // deficit round robin as the scheduler keeps it
  localparam int Quantum = 1 << QrQuantumShift;
  localparam int DebtLimit = -(2 * 15 * Quantum + NumSlots * QrMaxJobIssues);
  longint deficit[NumClients];
  int rr_last;
  logic [NumClients-1:0] share_in_last;
  logic [NumClients-1:0] share_over_last;
  bit used_valid;
  int used[NumClients];
  int refills = 0;
  int share_first = 0;
  int over_share_waits = 0;
  int kept_credit = 0;

  // results
  int dispatched[NumClients];
  int records[NumClients];
  longint issues_served[NumClients];
  int errors = 0;
  int early_jobs = 0;
  int write_first = 0;
  int write_with_end = 0;
  int quick_reuse = 0;
  int last_end_slot = -1;
  int tag_limit_hits = 0;
  int kept_slot_waits = 0;
  int stalled = 0;
  bit measuring = 1'b0;

  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // descriptors
  function automatic kc_qr_job_desc_t make_desc(int client);
    kc_qr_job_desc_t d;
    d = '0;
    d.ring_idx = RingIdxW'(next_idx[client]);
    d.phase = next_phase[client];
    d.user_tag = UserTagW'($urandom());
    d.a_addr = $urandom() & ~32'h1f;
    d.r_addr = $urandom() & ~32'h1f;
    d.x_addr = $urandom() & ~32'h1f;
    if ($urandom_range(99) < knobs.pre_error_percent) begin
      d.pre_status = ($urandom_range(1) == 0) ? StBadDesc : StWindowErr;
      d.opcode = kc_qr_opcode_e'($urandom_range(15));
      d.rows = QrRowsW'($urandom());
      d.cols = QrColsW'($urandom());
    end else begin
      d.pre_status = StDone;
      d.opcode = kc_qr_opcode_e'($urandom_range(1));
      d.rows = QrRowsW'($urandom_range(knobs.max_rows, 1));
      d.cols = QrColsW'($urandom_range(QrMaxCols, 1));
    end
    next_idx[client]++;
    if (next_idx[client] == RingSizes[client]) begin
      next_idx[client]   = 0;
      next_phase[client] = !next_phase[client];
    end
    return d;
  endfunction

  // the most issues an m x n job can take
  function automatic int cost_of(kc_qr_job_desc_t d);
    return (d.pre_status == StDone) ? (int'(d.rows) + 3) * (int'(d.cols) + 1) : 1;
  endfunction

  // Issues the job can take at most. In the share phase the jobs of client c are 4 - c quarters of
  // their size, so a share counted in jobs or in charges at dispatch would be wrong.
  function automatic int issues_of(kc_qr_job_desc_t d, int client);
    if (d.pre_status != StDone) return 0;
    if (knobs.usage_by_client) return cost_of(d) * (NumClients - client) / NumClients;
    return $urandom_range(cost_of(d));
  endfunction

  function automatic int weight_of(int client);
    return (cfg[client].weight == '0) ? 1 : int'(cfg[client].weight);
  endfunction

  // resource rules from the client's point of view
  function automatic int free_tags();
    int free = QrNumTags;
    for (int c = 0; c < NumClients; c++) free -= tags_held[c];
    return free;
  endfunction

  function automatic bit tag_allowed(int client);
    int kept = 0;
    for (int c = 0; c < NumClients; c++) begin
      if (c != client && tags_held[c] < 2) kept += 2 - tags_held[c];
    end
    return tags_held[client] < QrMaxTagsPerClient && free_tags() - 1 >= kept;
  endfunction

  function automatic bit slot_allowed(int client, int free_slots);
    bit keep = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      if (cfg[c].enable && slots_held[c] == 0) keep = 1'b1;
    end
    if (free_slots == 0) return 1'b0;
    if (keep && slots_held[client] > 0) return free_slots > 2;
    return 1'b1;
  endfunction

  function automatic bit can_dispatch(int client, int free_slots);
    if (!desc_valid[client] || !cfg[client].enable || cfg[client].halted) return 1'b0;
    if (!tag_allowed(client)) return 1'b0;
    if (desc[client].pre_status != StDone) return 1'b1;
    return slot_allowed(client, free_slots);
  endfunction

  // expected record of a complete job
  function automatic kc_qr_rec_req_t expected_record(job_t job);
    kc_qr_rec_req_t r;
    r = '0;
    r.client = ClientW'(job.client);
    r.ring_idx = job.desc.ring_idx;
    r.word0.phase = job.desc.phase;
    r.word1.user_tag = job.desc.user_tag;
    if (!job.good) begin
      r.word0.status = job.desc.pre_status;
    end else if (job.result.rd_err) begin
      r.word0.status = StReadErr;
    end else begin
      if (job.write_err) r.word0.status = StWriteErr;
      else if (job.result.rank_def) r.word0.status = StNotPd;
      else r.word0.status = StDone;
      r.word0.sat = job.result.sat;
      r.word0.fail_col = job.result.rank_def ? 4'(job.result.fail_col) : 4'd0;
      r.word0.r_exp = job.result.r_exp;
      r.word0.x_exp = job.result.x_exp;
      r.word1.residual = job.result.residual;
    end
    return r;
  endfunction

  function automatic bit job_complete(job_t job);
    if (!job.good) return 1'b1;
    return job.ended && (!job.needs_write || job.written);
  endfunction

  function automatic longint completed_at(job_t job);
    if (!job.good) return job.popped;
    if (job.needs_write && job.written_at > job.ended_at) return job.written_at;
    return job.ended_at;
  endfunction

  // job ends and write completions, one of each per cycle
  typedef struct {
    longint due;
    int job;
  } event_t;

  event_t end_events  [$];
  event_t write_events[$];

  function automatic int earliest_due(ref event_t events[$]);
    int pick = -1;
    for (int i = 0; i < events.size(); i++) begin
      if (events[i].due <= cycle + 1 && (pick < 0 || events[i].due < events[pick].due)) pick = i;
    end
    return pick;
  endfunction

  function automatic kc_qr_job_end_t make_result(int index);
    kc_qr_job_end_t r;
    r = '0;
    r.slot = SlotW'(jobs[index].slot);
    r.fail_col = QrColW'($urandom());
    r.sat = $urandom_range(1);
    r.r_exp = QrRecExpW'($urandom());
    r.residual = 16'($urandom());
    // a job whose writes have started cannot end with a read error
    r.rd_err = !jobs[index].write_sent && ($urandom_range(99) < knobs.read_err_percent);
    r.rank_def = !r.rd_err && ($urandom_range(99) < knobs.rank_def_percent);
    if (!r.rd_err && !r.rank_def && jobs[index].desc.opcode == QrOpSolve) begin
      r.x_exp = QrRecExpW'($urandom());
    end
    return r;
  endfunction

  // one clock edge of the model; observed values belong to the cycle that ends here
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle <= cycle + 1;
    end else begin
      int free_slots;
      int winner;
      bit any_ready;
      bit urgent_left;
      bit refill;
      bit active[NumClients];

      // state as the scheduler saw it in this cycle
      free_slots = NumSlots;
      for (int c = 0; c < NumClients; c++) free_slots -= slots_held[c];
      if (job_end_valid) free_slots++;

      // outputs known
      if ($isunknown(
              desc_pop
          ) || $isunknown(
              bind_valid
          ) || $isunknown(
              rec_req_valid
          ) || $isunknown(
              client_busy
          ))
        fail("unknown control output");

      // client busy follows the tags
      for (int c = 0; c < NumClients; c++) begin
        if (client_busy[c] !== (tags_held[c] != 0))
          fail($sformatf("client %0d busy %0b with %0d tags", c, client_busy[c], tags_held[c]));
      end

      // bind of the good head popped one cycle earlier
      if (bind_valid) begin
        if (pending_bind < 0) begin
          fail("bind without a dispatch");
        end else begin
          job_t job;
          job = jobs[pending_bind];
          if (bind_job.client != ClientW'(job.client) || bind_job.opcode != job.desc.opcode ||
              bind_job.rows != job.desc.rows || bind_job.cols != job.desc.cols ||
              bind_job.a_addr != job.desc.a_addr || bind_job.r_addr != job.desc.r_addr ||
              bind_job.x_addr != job.desc.x_addr || bind_job.epsilon != job.epsilon)
            fail($sformatf("bind %p does not match its descriptor", bind_job));
          if (slot_job[bind_job.slot] >= 0)
            fail($sformatf("bind to slot %0d held by another job", bind_job.slot));
          if (tag_job[bind_job.tag] >= 0)
            fail($sformatf("bind with tag %0d held by another job", bind_job.tag));
          if (int'(bind_job.slot) == last_end_slot) quick_reuse++;
          jobs[pending_bind].bound = 1'b1;
          jobs[pending_bind].slot = bind_job.slot;
          jobs[pending_bind].tag = bind_job.tag;
          slot_job[bind_job.slot] = pending_bind;
          tag_job[bind_job.tag] = pending_bind;
          end_events.push_back('{
                               due:
                               cycle
                               +
                               knobs.duration_base
                               +
                               knobs.duration_per_cost
                               *
                               job.issues / 64 + $urandom_range(
                                   knobs.duration_spread
                               ),
                               job: pending_bind});
        end
      end else if (pending_bind >= 0) begin
        fail("dispatch without a bind in the next cycle");
      end
      pending_bind = -1;

      // dispatch
      if (!$onehot0(desc_pop)) fail($sformatf("pops %b", desc_pop));
      if ((desc_pop & ~desc_valid) != '0) fail("pop of an empty queue");
      winner = -1;
      for (int c = 0; c < NumClients; c++) if (desc_pop[c]) winner = c;
      any_ready = 1'b0;
      for (int c = 0; c < NumClients; c++) if (can_dispatch(c, free_slots)) any_ready = 1'b1;

      // Urgent clients go first, then clients in credit that hold no more than their slot share, then
      // the rest in credit, in round robin. A client two slots above its share goes only when no other
      // can. The shares are those of the cycle before.
      begin
        bit fits[NumClients];
        bit good[NumClients];
        logic [NumClients-1:0] in_share;
        logic [NumClients-1:0] over;
        logic [NumClients-1:0] ready;
        bit others;
        int weight_sum;
        logic [NumClients-1:0] urgent, credit, pool;
        weight_sum = 0;
        for (int c = 0; c < NumClients; c++) begin
          fits[c] = can_dispatch(c, free_slots);
          good[c] = fits[c] && (desc[c].pre_status == StDone);
          active[c] = (desc_valid[c] && cfg[c].enable && !cfg[c].halted) || (slots_held[c] > 0);
          if (active[c]) weight_sum += weight_of(c);
        end
        // the scheduler compares the shares of the cycle before
        in_share = share_in_last;
        over = share_over_last;
        for (int c = 0; c < NumClients; c++) begin
          share_in_last[c] = slots_held[c] * weight_sum <= NumSlots * weight_of(c);
          share_over_last[c] = slots_held[c] * weight_sum >= NumSlots * weight_of(c) + 2 * weight_sum;
        end
        others = 1'b0;
        for (int c = 0; c < NumClients; c++) begin
          if (fits[c] && !(good[c] && over[c])) others = 1'b1;
        end
        for (int c = 0; c < NumClients; c++) begin
          ready[c] = fits[c] && (!good[c] || !over[c] || !others);
          urgent[c] = ready[c] && (slots_held[c] < GuaranteedSlots);
          credit[c] = ready[c] && (deficit[c] > 0);
          if (fits[c] && !ready[c]) over_share_waits++;
        end
        if (urgent != '0) pool = urgent;
        else if ((credit & in_share) != '0) pool = credit & in_share;
        else pool = credit;
        refill = (pool == '0) && (ready != '0);
        if (pool == '0) begin
          if (winner >= 0) fail($sformatf("client %0d dispatched with no client in credit", winner));
        end else begin
          int expected;
          expected = -1;
          for (int k = 1; k <= NumClients && expected < 0; k++) begin
            if (pool[(rr_last + k) % NumClients]) expected = (rr_last + k) % NumClients;
          end
          if (winner != expected)
            fail($sformatf("client %0d dispatched, the round robin gives %0d of %b, deficits %p",
                           winner, expected, pool, deficit));
          if (urgent == '0 && pool != credit) share_first++;
          rr_last = expected;
        end
        if (refill) begin
          refills++;
          for (int c = 0; c < NumClients; c++) begin
            if (slots_held[c] > 0 && !(desc_valid[c] && cfg[c].enable && !cfg[c].halted) &&
                deficit[c] > 0)
              kept_credit++;
          end
        end
      end
      if (winner >= 0) begin
        job_t job;
        if (!can_dispatch(winner, free_slots))
          fail($sformatf("client %0d dispatched against the rules", winner));
        urgent_left = 1'b0;
        for (int c = 0; c < NumClients; c++) begin
          if (can_dispatch(c, free_slots) && slots_held[c] < 2) urgent_left = 1'b1;
        end
        if (slots_held[winner] >= 2 && urgent_left)
          fail($sformatf("client %0d served before a client with fewer than two slots", winner));
        job = '{
            desc: desc[winner],
            client: winner,
            good: desc[winner].pre_status == StDone,
            popped: cycle,
            epsilon: cfg[winner].epsilon,
            bound: 0,
            slot: -1,
            tag: -1,
            ended: 0,
            ended_at: 0,
            needs_write: 0,
            write_sent: 0,
            written: 0,
            written_at: 0,
            write_err: 0,
            issues: issues_of(desc[winner], winner),
            issued: 0,
            result: '0
        };
        jobs.push_back(job);
        order[winner].push_back(jobs.size() - 1);
        void'(ring[winner].pop_front());
        tags_held[winner]++;
        if (tags_held[winner] == QrMaxTagsPerClient) tag_limit_hits++;
        dispatched[winner]++;
        if (job.good) begin
          slots_held[winner]++;
          pending_bind = jobs.size() - 1;
        end else begin
          early_jobs++;
        end
        stalled = 0;
      end else if (any_ready) begin
        stalled++;
        if (stalled > StallLimit) begin
          fail("a dispatchable head waits too long");
          stalled = 0;
        end
      end else begin
        stalled = 0;
      end
      for (int c = 0; c < NumClients; c++) begin
        if (desc_valid[c] && cfg[c].enable && !cfg[c].halted && tag_allowed(
                c
            ) && desc[c].pre_status == StDone && free_slots > 0 && !slot_allowed(
                c, free_slots
            ))
          kept_slot_waits++;
      end

      // job end seen this cycle
      if (job_end_valid && wr_done_valid && jobs[slot_job[job_end.slot]].tag == int'(wr_done.tag))
        write_with_end++;
      if (job_end_valid) begin
        int index;
        index = slot_job[job_end.slot];
        jobs[index].ended = 1'b1;
        jobs[index].ended_at = cycle;
        jobs[index].result = job_end;
        jobs[index].needs_write = !job_end.rd_err;
        if (jobs[index].written) write_first++;
        slot_job[job_end.slot] = -1;
        slots_held[jobs[index].client]--;
        if (!job_end.rd_err && !jobs[index].write_sent) begin
          jobs[index].write_sent = 1'b1;
          write_events.push_back('{due: cycle + 1 + $urandom_range(knobs.write_lag), job: index});
        end
      end

      if (wr_done_valid) begin
        int index;
        index = tag_job[wr_done.tag];
        jobs[index].written = 1'b1;
        jobs[index].written_at = cycle;
        jobs[index].write_err = wr_done.wr_err;
      end

      // records
      if (rec_req_valid) begin
        int client;
        client = int'(rec_req.client);
        if (rec_open[client] >= QrRecLimit)
          fail($sformatf("record of client %0d offered with %0d records open", client,
                         rec_open[client]));
        if (order[client].size() == 0) begin
          fail($sformatf("record for client %0d with no job", client));
        end else begin
          job_t job;
          job = jobs[order[client][0]];
          if (!job_complete(job)) fail("record of a job that is not complete");
          if (job.good && (job.ended_at >= cycle - 1 || (job.needs_write && job.written_at >= cycle - 1)))
            fail("record less than two cycles after its job completed");
          if (rec_req !== expected_record(job))
            fail($sformatf("record %p, expected %p", rec_req, expected_record(job)));
          if (rec_req_ready) begin
            void'(order[client].pop_front());
            tags_held[client]--;
            records[client]++;
            if (job.good) tag_job[job.tag] = -1;
          end
        end
      end

      // A complete head of a client with room must leave within a few cycles in which the write
      // unit could take a record, whatever the other clients hold.
      for (int c = 0; c < NumClients; c++) begin
        bit waiting;
        waiting = order[c].size() > 0 && rec_open[c] <= QrRecLimit - 3;
        if (waiting) begin
          waiting = job_complete(jobs[order[c][0]]) && completed_at(jobs[order[c][0]]) < cycle - 1;
        end
        if (!waiting || (rec_req_valid && rec_req_ready && int'(rec_req.client) == c)) begin
          record_wait[c] = 0;
        end else if (rec_stage_free) begin
          record_wait[c]++;
          if (record_wait[c] > RecordWaitLimit) begin
            fail($sformatf("client %0d: complete record waits, open records %p", c, rec_open));
            record_wait[c] = 0;
          end
        end
      end

      // open records after this cycle
      if (held_client >= 0 && rec_open[held_client] == QrRecLimit) begin
        limit_cycles++;
        if (rec_req_valid && rec_req_ready && int'(rec_req.client) != held_client)
          records_past_limit++;
      end
      if (rec_req_valid && rec_req_ready) begin
        rec_open[rec_req.client]++;
        acks.push_back('{due: cycle + 3 + $urandom_range(knobs.ack_lag), client: rec_req.client});
      end
      if (rec_ack_valid) begin
        if (rec_open[rec_ack.client] == 0) fail("record response without an open record");
        else rec_open[rec_ack.client]--;
      end

      // deficits after this cycle: the issue cycles reported one cycle earlier are charged, then a
      // refill tops up every client with work or slots, or a refused descriptor is charged one
      for (int c = 0; c < NumClients; c++) begin
        longint base;
        longint quantum;
        quantum = weight_of(c) * Quantum;
        base = deficit[c] - (used_valid ? used[c] : 0);
        if (base < DebtLimit) base = DebtLimit;
        if (refill) begin
          if (active[c]) base = (base + quantum > 2 * quantum) ? 2 * quantum : base + quantum;
          else if (base > 0) base = 0;
        end else if (winner == c && desc[c].pre_status != StDone && base > DebtLimit) begin
          base--;
        end
        deficit[c] = base;
      end
      used_valid = job_end_valid;
      for (int c = 0; c < NumClients; c++) used[c] = job_end_valid ? int'(job_end.issued[c]) : 0;

      last_end_slot = job_end_valid ? int'(job_end.slot) : -1;
      cycle <= cycle + 1;
    end
  end

  // inputs of the next cycle
  always @(posedge clk_i) begin
    int index;
    int end_job;
    for (int c = 0; c < NumClients; c++) begin
      if (feeding[c] && ring[c].size() < 4) ring[c].push_back(make_desc(c));
      if ($urandom_range(99) < knobs.gap_percent) gap[c] = 1'b1;
      else if ($urandom_range(3) == 0) gap[c] = 1'b0;
    end
    #1;
    for (int c = 0; c < NumClients; c++) begin
      desc_valid[c] = (ring[c].size() > 0) && !gap[c] && rst_ni;
      desc[c] = (ring[c].size() > 0) ? ring[c][0] : 'x;
      cfg[c].enable = enable[c];
      cfg[c].halted = halted[c];
      cfg[c].weight = weight[c];
      cfg[c].epsilon = EpsW'($urandom());
    end
    // A record offered at the limit is failed above and also refused here, so that the model's
    // count never passes the limit.
    rec_stage_free = ($urandom_range(99) < knobs.ready_percent);
    rec_req_ready = rec_stage_free && !(rec_req_valid && rec_open[rec_req.client] >= QrRecLimit);

    rec_ack_valid = 1'b0;
    rec_ack = 'x;
    if (rst_ni) begin
      for (int i = 0; i < acks.size(); i++) begin
        if (acks[i].due <= cycle && acks[i].client != held_client) begin
          rec_ack_valid = 1'b1;
          rec_ack.client = ClientW'(acks[i].client);
          rec_ack.err = 1'($urandom_range(1));
          acks.delete(i);
          break;
        end
      end
    end

    job_end_valid = 1'b0;
    job_end = 'x;
    end_job = -1;
    index = earliest_due(end_events);
    if (index >= 0 && rst_ni) begin
      end_job = end_events[index].job;
      job_end_valid = 1'b1;
      job_end = make_result(end_job);
      end_events.delete(index);
    end

    // the sequencer gives an issue cycle to a running job with issues left, and reports the count
    // of each client with the next job end
    if (rst_ni && $urandom_range(99) < knobs.issue_percent) begin
      int running[$];
      running.delete();
      foreach (slot_job[s]) begin
        if (slot_job[s] >= 0 && slot_job[s] != end_job &&
            jobs[slot_job[s]].issued < jobs[slot_job[s]].issues)
          running.push_back(slot_job[s]);
      end
      if (running.size() > 0) begin
        int pick;
        pick = running[$urandom_range(running.size() - 1)];
        jobs[pick].issued++;
        issued_since_end[jobs[pick].client]++;
        if (measuring) issues_served[jobs[pick].client]++;
      end
    end
    if (job_end_valid) begin
      for (int c = 0; c < NumClients; c++) begin
        job_end.issued[c] = QrIssuedW'(issued_since_end[c]);
        issued_since_end[c] = 0;
      end
    end

    // a write may finish before the end of its job
    wr_done_valid = 1'b0;
    wr_done = 'x;
    index = earliest_due(write_events);
    if (index >= 0 && rst_ni) begin
      wr_done_valid = 1'b1;
      wr_done.tag = QrTagW'(jobs[write_events[index].job].tag);
      wr_done.wr_err = ($urandom_range(99) < knobs.write_err_percent);
      write_events.delete(index);
    end else if (end_job >= 0 && !job_end.rd_err && !jobs[end_job].write_sent && $urandom_range(
            3
        ) == 0) begin
      wr_done_valid = 1'b1;
      wr_done.tag = QrTagW'(jobs[end_job].tag);
      wr_done.wr_err = ($urandom_range(99) < knobs.write_err_percent);
      jobs[end_job].write_sent = 1'b1;
    end else begin
      foreach (slot_job[s]) begin
        if (slot_job[s] >= 0 && !jobs[slot_job[s]].write_sent && !jobs[slot_job[s]].ended &&
            !(job_end_valid && job_end.slot == SlotW'(s)) && $urandom_range(
                499
            ) == 0 && rst_ni) begin
          wr_done_valid = 1'b1;
          wr_done.tag = QrTagW'(jobs[slot_job[s]].tag);
          wr_done.wr_err = ($urandom_range(99) < knobs.write_err_percent);
          jobs[slot_job[s]].write_sent = 1'b1;
          break;
        end
      end
    end
  end

  task automatic clear_model();
    jobs.delete();
    end_events.delete();
    write_events.delete();
    acks.delete();
    held_client = -1;
    for (int c = 0; c < NumClients; c++) begin
      order[c].delete();
      tags_held[c] = 0;
      slots_held[c] = 0;
      dispatched[c] = 0;
      records[c] = 0;
      rec_open[c] = 0;
      record_wait[c] = 0;
    end
    foreach (slot_job[s]) slot_job[s] = -1;
    foreach (tag_job[t]) tag_job[t] = -1;
    pending_bind = -1;
    for (int c = 0; c < NumClients; c++) begin
      deficit[c] = 0;
      used[c] = 0;
      issued_since_end[c] = 0;
    end
    used_valid = 1'b0;
    rr_last = NumClients - 1;
    share_in_last = '1;
    share_over_last = '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic wait_drained(int limit);
    int waited = 0;
    while (waited < limit) begin
      bit busy = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        if (order[c].size() != 0 || ring[c].size() != 0) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk_i);
      waited++;
    end
    if (waited == limit) fail("not drained");
  endtask

  task automatic random_phase(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk_i);
      if ($urandom_range(999) < knobs.toggle_percent) begin
        int c = $urandom_range(NumClients - 1);
        case ($urandom_range(
            3
        ))
          0: enable[c] <= !enable[c];
          1: halted[c] <= !halted[c];
          2: weight[c] <= WeightW'($urandom_range(15, 1));
          default: feeding[c] <= !feeding[c];
        endcase
      end
    end
    enable <= '1;
    halted <= '0;
    for (int c = 0; c < NumClients; c++) feeding[c] <= 1'b0;
  endtask

  initial begin
    knobs = '{
        pre_error_percent: 10,
        max_rows: QrMaxRows,
        read_err_percent: 5,
        write_err_percent: 5,
        rank_def_percent: 10,
        duration_base: 4,
        duration_per_cost: 16,
        duration_spread: 40,
        write_lag: 30,
        ack_lag: 40,
        ready_percent: 70,
        gap_percent: 5,
        toggle_percent: 8,
        issue_percent: 80,
        usage_by_client: 0
    };
    clear_model();
    for (int c = 0; c < NumClients; c++) begin
      next_idx[c] = 0;
      next_phase[c] = 1'b1;
      feeding[c] = 1'b1;
      gap[c] = 1'b0;
      issues_served[c] = 0;
    end
    enable = '1;
    halted = '0;
    weight = {4'd1, 4'd3, 4'd7, 4'd15};
    desc_valid = '0;
    job_end_valid = 1'b0;
    wr_done_valid = 1'b0;
    rec_req_ready = 1'b0;
    rec_ack_valid = 1'b0;
    idle(3);
    rst_ni <= 1'b1;

    // random traffic with toggles, errors and back pressure
    random_phase(20000);
    wait_drained(20000);
    $display("random phase: dispatched %p, records %p, early %0d, write first %0d", dispatched,
             records, early_jobs, write_first);

    // reset in the middle of traffic
    for (int c = 0; c < NumClients; c++) feeding[c] <= 1'b1;
    idle(500);
    rst_ni <= 1'b0;
    idle(1);
    clear_model();
    for (int c = 0; c < NumClients; c++) ring[c].delete();
    idle(2);
    rst_ni <= 1'b1;
    idle(1);
    if (rec_req_valid !== 1'b0 || bind_valid !== 1'b0 || client_busy !== '0)
      fail("state left over from before the reset");
    random_phase(3000);
    wait_drained(20000);

    // tag pressure: slow records and short jobs
    knobs.duration_base = 1;
    knobs.duration_per_cost = 1;
    knobs.duration_spread = 4;
    knobs.ready_percent = 3;
    knobs.max_rows = 4;
    knobs.toggle_percent = 2;
    for (int c = 0; c < NumClients; c++) feeding[c] <= 1'b1;
    random_phase(8000);
    knobs.ready_percent = 70;
    wait_drained(20000);
    if (tag_limit_hits == 0) fail("no client reached the tag limit");
    if (kept_slot_waits == 0) fail("the kept slots never held a job back");

    // responses of client 0 held while every client keeps finishing short jobs
    knobs.ready_percent = 60;
    knobs.toggle_percent = 0;
    held_client = 0;
    for (int c = 0; c < NumClients; c++) feeding[c] <= 1'b1;
    random_phase(6000);
    held_client = -1;
    wait_drained(20000);
    $display("client 0 at its record limit for %0d cycles, %0d other records taken meanwhile",
             limit_cycles, records_past_limit);
    if (limit_cycles == 0) fail("the held client never reached its record limit");
    if (records_past_limit == 0) fail("no record of another client taken at the limit");

    // shares by weight with every client saturating
    knobs = '{
        pre_error_percent: 0,
        max_rows: QrMaxRows,
        read_err_percent: 0,
        write_err_percent: 0,
        rank_def_percent: 0,
        duration_base: 40,
        duration_per_cost: 64,
        duration_spread: 0,
        write_lag: 4,
        ack_lag: 8,
        ready_percent: 100,
        gap_percent: 0,
        toggle_percent: 0,
        issue_percent: 100,
        usage_by_client: 1
    };
    weight <= {4'd1, 4'd1, 4'd2, 4'd4};
    for (int c = 0; c < NumClients; c++) feeding[c] <= 1'b1;
    idle(2000);
    measuring = 1'b1;
    idle(30000);
    measuring = 1'b0;
    begin
      longint total;
      total = 0;
      for (int c = 0; c < NumClients; c++) total += issues_served[c];
      for (int c = 0; c < NumClients; c++) begin
        int expected;
        int got;
        expected = 1000 * int'(weight[c]) / 8;
        got = int'(1000 * issues_served[c] / total);
        $display("client %0d weight %0d: issue share %0d per mille, weight share %0d", c,
                 weight[c], got, expected);
        if (got * 100 < expected * (100 - ShareTolerancePercent) ||
            got * 100 > expected * (100 + ShareTolerancePercent))
          fail($sformatf("client %0d share %0d per mille, weight gives %0d", c, got, expected));
      end
    end
    for (int c = 0; c < NumClients; c++) feeding[c] <= 1'b0;
    wait_drained(40000);

    idle(10);
    for (int c = 0; c < NumClients; c++) begin
      if (order[c].size() != 0)
        fail($sformatf("client %0d: %0d records missing", c, order[c].size()));
    end
    if (client_busy !== '0) fail("a client still busy at the end");
    if (dispatched != records) fail("dispatched and recorded jobs differ");
    $display("dispatched %p, records %p, early jobs %0d, writes before job end %0d", dispatched,
             records, early_jobs, write_first);
    $display("tag limit reached %0d times, kept slots held a job back in %0d cycles",
             tag_limit_hits, kept_slot_waits);
    $display("write ends with its job %0d times, slots bound the cycle after their job end %0d",
             write_with_end, quick_reuse);
    $display("refills %0d, within-share grants first %0d, over-share waits %0d, credit kept %0d",
             refills, share_first, over_share_waits, kept_credit);
    if (write_with_end == 0) fail("no write ended in the cycle of its job end");
    if (quick_reuse == 0) fail("no slot was bound in the cycle after its job end");
    if (share_first == 0) fail("no client within its share went ahead of one in credit above it");
    if (over_share_waits == 0) fail("no client two slots above its share was held back");
    if (kept_credit == 0) fail("no client kept its credit at a refill with an empty queue");
    $display("testbench checks failed: %0d", errors);
    $finish;
  end

endmodule
