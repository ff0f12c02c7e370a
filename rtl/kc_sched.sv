`include "kc_assert.svh"

module kc_sched
  import kc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  kc_client_cfg_t [NumClients-1:0] cfg_i,
    input  logic           [NumClients-1:0] desc_valid_i,
    input  kc_job_desc_t   [NumClients-1:0] desc_i,
    output logic           [NumClients-1:0] desc_pop_o,
    output logic                            load_req_valid_o,
    output kc_load_req_t                    load_req_o,
    input  logic                            load_req_ready_i,
    input  logic                            load_done_valid_i,
    input  kc_load_done_t                   load_done_i,
    output logic                            xfer_req_valid_o,
    output kc_xfer_req_t                    xfer_req_o,
    input  logic                            xfer_req_ready_i,
    input  logic                            xfer_done_valid_i,
    input  logic           [    FrameW-1:0] xfer_done_frame_i,
    input  logic                            slot_done_valid_i,
    input  kc_slot_done_t                   slot_done_i,
    input  logic                            wr_done_valid_i,
    input  kc_wr_done_t                     wr_done_i,
    output logic                            rec_req_valid_o,
    output kc_rec_req_t                     rec_req_o,
    input  logic                            rec_req_ready_i,
    output logic           [NumClients-1:0] client_busy_o
);

  localparam int unsigned HeldW = $clog2(MaxTagsPerClient + 1);
  localparam int unsigned FreeW = $clog2(NumTags + 1);
  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);
  localparam int unsigned FrameCountW = $clog2(NumFrames + 1);
  localparam int unsigned ShortW = $clog2(ReservedTags * NumClients + 1);
  localparam int unsigned MaxFactorCost = MaxOrder - 1;
  localparam int unsigned SolveSteps = 2;
  localparam int unsigned MaxCost = MaxFactorCost + SolveSteps * MaxOrder;
  localparam int unsigned CostW = $clog2(MaxCost + 1);
  localparam int unsigned QuantumShift = 4;
  localparam int unsigned DeficitW = 10;
  localparam int unsigned LoadQueueDepth = 2;
  localparam int unsigned LoadReqW = $bits(kc_load_req_t);
  localparam int unsigned OrderCountW = $clog2(MaxTagsPerClient + 1);
  localparam logic signed [DeficitW-1:0] DeficitMin = {1'b1, {(DeficitW - 1) {1'b0}}};
  localparam logic [LfracW-1:0] LfracBase = LfracW'(AW - 1);
  localparam int unsigned TagCodes = 2 ** TagW;

  typedef enum logic [1:0] {
    FrameFree,
    FrameLoading,
    FrameLoaded,
    FrameMoving
  } frame_state_e;

  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic [ClientW-1:0] client;
    kc_opcode_e         opcode;
    logic [OrderW-1:0]  order;
    logic [FracW-1:0]   afrac;
    logic [2:0]         nrhs;
    logic [FracW-1:0]   bfrac;
  } frame_job_t;

  typedef struct packed {
    logic                early;
    logic                wr_err;
    logic                not_pd;
    kc_status_e          status;
    logic [RingIdxW-1:0] ring_idx;
    logic                phase;
    logic [UserTagW-1:0] user_tag;
    logic [FracW-1:0]    afrac;
    logic [FracW-1:0]    bfrac;
    logic                solve_op;
    logic [IdxW-1:0]     fail_col;
    logic                sat;
    logic [ShiftW-1:0]   shift;
  } tag_entry_t;

  // job tag table
  logic [NumTags-1:0] tag_free_q;
  logic [NumTags-1:0] early_q;
  logic [NumTags-1:0] slot_seen_q;
  logic [NumTags-1:0] wr_seen_q;
  logic [NumTags-1:0] not_pd_q;
  logic [NumTags-1:0] wr_err_q;
  logic [NumTags-1:0] complete;
  logic [NumTags-1:0][ClientW-1:0] tag_client_q;
  logic [NumTags-1:0][RingIdxW-1:0] tag_ring_idx_q;
  logic [NumTags-1:0] tag_phase_q;
  logic [NumTags-1:0][UserTagW-1:0] tag_user_q;
  logic [NumTags-1:0][FracW-1:0] tag_afrac_q;
  logic [NumTags-1:0][FracW-1:0] tag_bfrac_q;
  logic [NumTags-1:0] tag_solve_q;
  kc_status_e [NumTags-1:0] tag_status_q;
  logic [NumTags-1:0][IdxW-1:0] tag_fail_col_q;
  logic [NumTags-1:0] tag_sat_q;
  logic [NumTags-1:0][ShiftW-1:0] tag_shift_q;

  // tag tables as read, padded to every tag code
  logic [TagCodes-1:0] complete_view;
  logic [TagCodes-1:0][ClientW-1:0] client_view;
  tag_entry_t [TagCodes-1:0] entry_view;

  // landing frames
  frame_state_e [NumFrames-1:0] frame_state_q;
  frame_job_t [NumFrames-1:0] frame_job_q;
  logic [NumFrames-1:0][NumFrames-1:0] older_q;

  // slots
  logic [NumSlots-1:0] slot_free_q;

  // per-client accounting
  logic [NumClients-1:0][HeldW-1:0] held_q;
  logic [FreeW-1:0] free_count_q;
  logic [NumClients-1:0][SlotCountW-1:0] slot_count_q;
  logic [NumClients-1:0][FrameCountW-1:0] frame_count_q;
  logic signed [DeficitW-1:0] deficit_q[NumClients];
  logic [ClientW-1:0] dispatch_last_q;
  logic [ClientW-1:0] record_last_q;

  // output registers
  logic xfer_valid_q;
  kc_xfer_req_t xfer_q;
  logic rec_valid_q;
  kc_rec_req_t rec_q;
  logic [TagW-1:0] rec_tag_q;

  // tag reservation
  logic [NumClients-1:0][ShortW-1:0] shortfall;
  logic [ShortW-1:0] short_total;
  logic [NumClients-1:0] tag_ok;

  always_comb begin
    short_total = '0;
    for (int c = 0; c < NumClients; c++) begin
      shortfall[c] = (held_q[c] < HeldW'(ReservedTags)) ?
          ShortW'(ReservedTags) - ShortW'(held_q[c]) : '0;
      short_total = short_total + shortfall[c];
    end
    for (int c = 0; c < NumClients; c++) begin
      tag_ok[c] = (held_q[c] < HeldW'(MaxTagsPerClient)) &&
          (FreeW'(short_total - shortfall[c]) < free_count_q);
    end
  end

  // free tag and frame
  logic [TagW-1:0] alloc_tag;
  logic [FrameW-1:0] alloc_frame;
  logic frame_avail;
  logic load_push_ready;

  always_comb begin
    alloc_tag = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (tag_free_q[t]) alloc_tag = TagW'(t);
    end
    alloc_frame = '0;
    frame_avail = 1'b0;
    for (int f = NumFrames - 1; f >= 0; f--) begin
      if (frame_state_q[f] == FrameFree) begin
        alloc_frame = FrameW'(f);
        frame_avail = 1'b1;
      end
    end
  end

  // eligibility and deficit round robin
  logic [NumClients-1:0] has_work;
  logic [NumClients-1:0] eligible;
  logic [NumClients-1:0] urgent;
  logic [NumClients-1:0] in_credit;
  logic [NumClients-1:0] candidates;
  logic [NumClients-1:0][CostW-1:0] cost;
  logic dispatch;
  logic refill;
  logic [ClientW-1:0] winner;
  logic needs_frame;
  kc_job_desc_t winner_desc;

  always_comb begin
    logic [ClientW-1:0] rotated;
    for (int c = 0; c < NumClients; c++) begin
      if (desc_i[c].pre_status != StDone || desc_i[c].order <= OrderW'(1)) begin
        cost[c] = CostW'(1);
      end else begin
        cost[c] = CostW'(desc_i[c].order - OrderW'(1));
      end
      if (desc_i[c].pre_status == StDone && desc_i[c].opcode == OpSolve) begin
        cost[c] = CostW'(desc_i[c].order - OrderW'(1)) + CostW'({desc_i[c].order, 1'b0});
      end
      has_work[c] = desc_valid_i[c] && cfg_i[c].enable && !cfg_i[c].halted;
      eligible[c] = has_work[c] && tag_ok[c] &&
          (desc_i[c].pre_status != StDone || (frame_avail && load_push_ready));
      urgent[c] = eligible[c] &&
          ((SlotCountW + 1)'(slot_count_q[c]) + (SlotCountW + 1)'(frame_count_q[c]) <
           (SlotCountW + 1)'(GuaranteedSlots));
      in_credit[c] = eligible[c] && (deficit_q[c] >= $signed(DeficitW'(cost[c])));
    end
    candidates = (|urgent) ? urgent : in_credit;
    dispatch = |candidates;
    refill = (|eligible) && !dispatch;

    winner = '0;
    for (int i = NumClients; i >= 1; i--) begin
      rotated = dispatch_last_q + ClientW'(i);
      if (candidates[rotated]) winner = rotated;
    end
    winner_desc = desc_i[winner];
    needs_frame = (winner_desc.pre_status == StDone);
    desc_pop_o = '0;
    desc_pop_o[winner] = dispatch;
  end

  logic signed [DeficitW-1:0] deficit_d[NumClients];

  always_comb begin
    logic signed [DeficitW:0] sum;
    logic signed [DeficitW:0] limit;
    sum = '0;
    for (int c = 0; c < NumClients; c++) begin
      deficit_d[c] = deficit_q[c];
      // credit is capped one job above the quantum so a client blocked on tags or
      // frames cannot bank a burst across rounds. a solve at the head raises the cap
      // to its own cost, so it can always be reached
      limit = $signed((DeficitW + 1)'({cfg_i[c].weight, QuantumShift'(0)})) + $signed(
          (DeficitW + 1)'((cost[c] > CostW'(MaxFactorCost)) ? cost[c] : CostW'(MaxFactorCost)));
      if (refill) begin
        if (has_work[c]) begin
          sum = (DeficitW + 1)'(deficit_q[c]) +
              $signed((DeficitW + 1)'({cfg_i[c].weight, QuantumShift'(0)}));
          deficit_d[c] = (sum > limit) ? DeficitW'(limit) : DeficitW'(sum);
        end else if (deficit_q[c] > 0) begin
          deficit_d[c] = '0;
        end
      end else if (dispatch && winner == ClientW'(c)) begin
        sum = (DeficitW + 1)'(deficit_q[c]) - $signed((DeficitW + 1)'(cost[c]));
        deficit_d[c] = (sum < (DeficitW + 1)'(DeficitMin)) ? DeficitMin : DeficitW'(sum);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClients; c++) deficit_q[c] <= '0;
      dispatch_last_q <= ClientW'(NumClients - 1);
    end else begin
      deficit_q <= deficit_d;
      if (dispatch) dispatch_last_q <= winner;
    end
  end

  // load request queue
  kc_load_req_t load_push_data;
  logic [$clog2(LoadQueueDepth+1)-1:0] load_count_unused;

  always_comb begin
    load_push_data.tag = alloc_tag;
    load_push_data.frame = alloc_frame;
    load_push_data.client = winner;
    load_push_data.opcode = winner_desc.opcode;
    load_push_data.order = winner_desc.order;
    load_push_data.nrhs = winner_desc.nrhs;
    load_push_data.a_addr = winner_desc.a_addr;
    load_push_data.l_addr = winner_desc.l_addr;
    load_push_data.b_addr = winner_desc.b_addr;
  end

  kc_fifo #(
      .Width(LoadReqW),
      .Depth(LoadQueueDepth)
  ) u_load_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dispatch && needs_frame),
      .push_ready_o(load_push_ready),
      .push_data_i (load_push_data),
      .pop_valid_o (load_req_valid_o),
      .pop_ready_i (load_req_ready_i),
      .pop_data_o  (load_req_o),
      .count_o     (load_count_unused)
  );

  // slot binding
  logic [NumFrames-1:0] loaded;
  logic [NumFrames-1:0] preferred;
  logic [NumFrames-1:0] bind_set;
  logic [FrameW-1:0] bind_frame;
  logic [NumSlots-1:0] slot_avail;
  logic [SlotW-1:0] bind_slot;
  logic bind_go;
  frame_job_t bind_job;

  always_comb begin
    for (int f = 0; f < NumFrames; f++) begin
      loaded[f] = (frame_state_q[f] == FrameLoaded);
      preferred[f] = loaded[f] &&
          (slot_count_q[frame_job_q[f].client] < SlotCountW'(GuaranteedSlots));
    end
    bind_set   = (|preferred) ? preferred : loaded;

    bind_frame = '0;
    for (int f = 0; f < NumFrames; f++) begin
      if (bind_set[f] && !(|(older_q[f] & bind_set))) bind_frame = FrameW'(f);
    end
    bind_job   = frame_job_q[bind_frame];

    // a slot released this cycle is offered again at once
    slot_avail = slot_free_q;
    if (slot_done_valid_i) slot_avail[slot_done_i.slot] = 1'b1;
    bind_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_avail[s]) bind_slot = SlotW'(s);
    end

    bind_go = (|loaded) && (|slot_avail) && (!xfer_valid_q || xfer_req_ready_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_valid_q <= 1'b0;
      xfer_q <= '0;
    end else if (bind_go) begin
      xfer_valid_q <= 1'b1;
      xfer_q.tag <= bind_job.tag;
      xfer_q.frame <= bind_frame;
      xfer_q.slot <= bind_slot;
      xfer_q.client <= bind_job.client;
      xfer_q.opcode <= bind_job.opcode;
      xfer_q.order <= bind_job.order;
      xfer_q.afrac <= bind_job.afrac;
      xfer_q.nrhs <= bind_job.nrhs;
      xfer_q.bfrac <= bind_job.bfrac;
    end else if (xfer_req_ready_i) begin
      xfer_valid_q <= 1'b0;
    end
  end

  assign xfer_req_valid_o = xfer_valid_q;
  assign xfer_req_o = xfer_q;

  // frame state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NumFrames; f++) frame_state_q[f] <= FrameFree;
      older_q <= '0;
    end else begin
      if (dispatch && needs_frame) frame_state_q[alloc_frame] <= FrameLoading;

      if (load_done_valid_i) begin
        if (load_done_i.rd_err) begin
          frame_state_q[load_done_i.frame] <= FrameFree;
        end else begin
          frame_state_q[load_done_i.frame] <= FrameLoaded;
          // older_q[f][g] is set while frame g has waited longer than frame f
          older_q[load_done_i.frame] <= loaded;
          for (int f = 0; f < NumFrames; f++) older_q[f][load_done_i.frame] <= 1'b0;
        end
      end

      if (bind_go) frame_state_q[bind_frame] <= FrameMoving;
      if (xfer_done_valid_i) frame_state_q[xfer_done_frame_i] <= FrameFree;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch && needs_frame) begin
      frame_job_q[alloc_frame].tag <= alloc_tag;
      frame_job_q[alloc_frame].client <= winner;
      frame_job_q[alloc_frame].opcode <= winner_desc.opcode;
      frame_job_q[alloc_frame].order <= winner_desc.order;
      frame_job_q[alloc_frame].afrac <= winner_desc.afrac;
      frame_job_q[alloc_frame].nrhs <= winner_desc.nrhs;
      frame_job_q[alloc_frame].bfrac <= winner_desc.bfrac;
    end
  end

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
    end else begin
      if (slot_done_valid_i) slot_free_q[slot_done_i.slot] <= 1'b1;
      if (bind_go) slot_free_q[bind_slot] <= 1'b0;
    end
  end

  // slot bound again the cycle after its release
  `KC_COVER(sched_slot_reuse_next_cycle_c, $past(slot_done_valid_i)
            && bind_go && bind_slot == $past(slot_done_i.slot))

  // client counters
  logic rec_accept;
  logic [ClientW-1:0] frame_drop_client;
  logic [ClientW-1:0] slot_done_client;

  assign rec_accept = rec_valid_q && rec_req_ready_i;
  assign frame_drop_client = frame_job_q[load_done_i.frame].client;
  assign slot_done_client = client_view[slot_done_i.tag];

  logic [NumClients-1:0] take;
  logic [NumClients-1:0] give;
  logic [NumClients-1:0] frame_in;
  logic [NumClients-1:0] frame_bound;
  logic [NumClients-1:0] frame_dropped;
  logic [NumClients-1:0] slot_out;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      take[c] = dispatch && winner == ClientW'(c);
      give[c] = rec_accept && rec_q.client == ClientW'(c);
      frame_in[c] = take[c] && needs_frame;
      frame_bound[c] = bind_go && bind_job.client == ClientW'(c);
      frame_dropped[c] = load_done_valid_i && load_done_i.rd_err &&
          frame_drop_client == ClientW'(c);
      slot_out[c] = slot_done_valid_i && slot_done_client == ClientW'(c);
      client_busy_o[c] = (held_q[c] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      free_count_q <= FreeW'(NumTags);
      slot_count_q <= '0;
      frame_count_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        held_q[c] <= held_q[c] + HeldW'(take[c]) - HeldW'(give[c]);
        frame_count_q[c] <= frame_count_q[c] + FrameCountW'(frame_in[c]) -
            FrameCountW'(frame_bound[c]) - FrameCountW'(frame_dropped[c]);
        slot_count_q[c] <= slot_count_q[c] + SlotCountW'(frame_bound[c]) - SlotCountW'(slot_out[c]);
      end
      free_count_q <= free_count_q - FreeW'(dispatch) + FreeW'(rec_accept);
    end
  end

  // tag flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_free_q <= '1;
      early_q <= '0;
      slot_seen_q <= '0;
      wr_seen_q <= '0;
      not_pd_q <= '0;
      wr_err_q <= '0;
      tag_client_q <= '0;
    end else begin
      if (dispatch) begin
        tag_free_q[alloc_tag] <= 1'b0;
        early_q[alloc_tag] <= !needs_frame;
        slot_seen_q[alloc_tag] <= 1'b0;
        wr_seen_q[alloc_tag] <= 1'b0;
        not_pd_q[alloc_tag] <= 1'b0;
        wr_err_q[alloc_tag] <= 1'b0;
        tag_client_q[alloc_tag] <= winner;
      end
      if (rec_accept) tag_free_q[rec_tag_q] <= 1'b1;
      if (load_done_valid_i && load_done_i.rd_err) early_q[load_done_i.tag] <= 1'b1;
      if (slot_done_valid_i) begin
        slot_seen_q[slot_done_i.tag] <= 1'b1;
        not_pd_q[slot_done_i.tag] <= slot_done_i.not_pd;
      end
      if (wr_done_valid_i) begin
        wr_seen_q[wr_done_i.tag] <= 1'b1;
        wr_err_q[wr_done_i.tag]  <= wr_done_i.wr_err;
      end
    end
  end

  // tag fields
  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      tag_ring_idx_q[alloc_tag] <= winner_desc.ring_idx;
      tag_phase_q[alloc_tag] <= winner_desc.phase;
      tag_user_q[alloc_tag] <= winner_desc.user_tag;
      tag_afrac_q[alloc_tag] <= winner_desc.afrac;
      tag_bfrac_q[alloc_tag] <= winner_desc.bfrac;
      tag_solve_q[alloc_tag] <= winner_desc.opcode == OpSolve;
      tag_status_q[alloc_tag] <= winner_desc.pre_status;
    end
    if (load_done_valid_i && load_done_i.rd_err) tag_status_q[load_done_i.tag] <= StReadErr;
    if (slot_done_valid_i) begin
      tag_fail_col_q[slot_done_i.tag] <= slot_done_i.fail_col;
      tag_sat_q[slot_done_i.tag] <= slot_done_i.sat;
      tag_shift_q[slot_done_i.tag] <= slot_done_i.shift;
    end
  end

  assign complete = early_q | (slot_seen_q & wr_seen_q);

  // codes from NumTags up are never allocated and read as zero. the padding keeps every
  // read by a tag inside its table
  always_comb begin
    complete_view = '0;
    client_view   = '0;
    entry_view    = '0;
    for (int t = 0; t < NumTags; t++) begin
      complete_view[t] = complete[t];
      client_view[t] = tag_client_q[t];
      entry_view[t].early = early_q[t];
      entry_view[t].wr_err = wr_err_q[t];
      entry_view[t].not_pd = not_pd_q[t];
      entry_view[t].status = tag_status_q[t];
      entry_view[t].ring_idx = tag_ring_idx_q[t];
      entry_view[t].phase = tag_phase_q[t];
      entry_view[t].user_tag = tag_user_q[t];
      entry_view[t].afrac = tag_afrac_q[t];
      entry_view[t].bfrac = tag_bfrac_q[t];
      entry_view[t].solve_op = tag_solve_q[t];
      entry_view[t].fail_col = tag_fail_col_q[t];
      entry_view[t].sat = tag_sat_q[t];
      entry_view[t].shift = tag_shift_q[t];
    end
  end

  // completion order per client
  logic [NumClients-1:0] order_pop;
  logic [NumClients-1:0] order_valid;
  logic [NumClients-1:0] order_push_ready;
  logic [NumClients-1:0][TagW-1:0] head_tag;
  logic [NumClients-1:0][OrderCountW-1:0] order_count_unused;

  for (genvar c = 0; c < NumClients; c++) begin : g_order
    kc_fifo #(
        .Width(TagW),
        .Depth(MaxTagsPerClient)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(dispatch && winner == ClientW'(c)),
        .push_ready_o(order_push_ready[c]),
        .push_data_i (alloc_tag),
        .pop_valid_o (order_valid[c]),
        .pop_ready_i (order_pop[c]),
        .pop_data_o  (head_tag[c]),
        .count_o     (order_count_unused[c])
    );
  end

  // record selection
  logic [NumClients-1:0] head_ready;
  logic record_load;
  logic [ClientW-1:0] record_client;
  logic [TagW-1:0] record_tag;
  tag_entry_t record_entry;
  kc_status_e record_status;
  logic record_ran;
  kc_rec_req_t record;

  always_comb begin
    logic [ClientW-1:0] rotated;
    for (int c = 0; c < NumClients; c++) begin
      head_ready[c] = order_valid[c] && complete_view[head_tag[c]];
    end
    record_load   = (|head_ready) && (!rec_valid_q || rec_req_ready_i);

    record_client = '0;
    for (int i = NumClients; i >= 1; i--) begin
      rotated = record_last_q + ClientW'(i);
      if (head_ready[rotated]) record_client = rotated;
    end
    order_pop = '0;
    order_pop[record_client] = record_load;
    record_tag = head_tag[record_client];
    record_entry = entry_view[record_tag];

    // jobs that never reached a slot report no shift, saturation or failing column
    record_ran = !record_entry.early;
    if (!record_ran) record_status = record_entry.status;
    else if (record_entry.wr_err) record_status = StWriteErr;
    else if (record_entry.not_pd) record_status = StNotPd;
    else record_status = StDone;

    record = '0;
    record.client = record_client;
    record.ring_idx = record_entry.ring_idx;
    record.word0.phase = record_entry.phase;
    record.word0.status = record_status;
    record.word0.sat = record_ran && record_entry.sat;
    record.word0.fail_col = (record_status == StNotPd) ? record_entry.fail_col : '0;
    record.word0.lfrac = record_ran ? LfracBase - LfracW'(record_entry.shift) +
        LfracW'(record_entry.afrac >> 1) : '0;
    record.word1.user_tag = record_entry.user_tag;
    record.word1.xfrac = (record_ran && record_entry.solve_op) ?
        XfracW'(record_entry.bfrac) + XfracW'({record_entry.shift, 1'b0}) -
        XfracW'(record_entry.afrac) - XfracW'(XfracBias) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
      rec_tag_q <= '0;
      record_last_q <= ClientW'(NumClients - 1);
    end else if (record_load) begin
      rec_valid_q <= 1'b1;
      rec_q <= record;
      rec_tag_q <= record_tag;
      record_last_q <= record_client;
    end else if (rec_req_ready_i) begin
      rec_valid_q <= 1'b0;
    end
  end

  assign rec_req_valid_o = rec_valid_q;
  assign rec_req_o = rec_q;

  // read only by other units or by assertions
  logic cfg_unused;
  assign cfg_unused = ^{cfg_i, order_push_ready};

`ifndef SYNTHESIS
  // dispatch sequence shadow for the record order check
  localparam int unsigned SeqW = 8;
  logic [NumTags-1:0][SeqW-1:0] tag_seq_q;
  logic [NumClients-1:0][SeqW-1:0] dispatch_seq_q;
  logic [NumClients-1:0][SeqW-1:0] record_seq_q;
  logic [NumSlots-1:0][TagW-1:0] slot_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_seq_q <= '0;
      record_seq_q   <= '0;
    end else begin
      if (dispatch) begin
        tag_seq_q[alloc_tag]   <= dispatch_seq_q[winner];
        dispatch_seq_q[winner] <= dispatch_seq_q[winner] + SeqW'(1);
      end
      if (rec_accept) record_seq_q[rec_q.client] <= record_seq_q[rec_q.client] + SeqW'(1);
      if (bind_go) slot_tag_q[bind_slot] <= bind_job.tag;
    end
  end

  logic load_req_wait;
  logic xfer_req_wait;
  logic rec_req_wait;
  logic load_done_expected;
  logic slot_done_expected;
  logic slot_done_fresh;
  logic wr_done_fresh;
  logic [HeldW+ClientW-1:0] issued_total;

  assign load_req_wait = load_req_valid_o && !load_req_ready_i;
  assign xfer_req_wait = xfer_req_valid_o && !xfer_req_ready_i;
  assign rec_req_wait = rec_req_valid_o && !rec_req_ready_i;
  assign load_done_expected = frame_state_q[load_done_i.frame] == FrameLoading &&
      frame_job_q[load_done_i.frame].tag == load_done_i.tag;
  assign slot_done_expected = !slot_free_q[slot_done_i.slot] &&
      slot_tag_q[slot_done_i.slot] == slot_done_i.tag;
  assign slot_done_fresh = !tag_free_q[slot_done_i.tag] && !early_q[slot_done_i.tag] &&
      !slot_seen_q[slot_done_i.tag];
  assign wr_done_fresh = !tag_free_q[wr_done_i.tag] && !early_q[wr_done_i.tag] &&
      !wr_seen_q[wr_done_i.tag];
  assign issued_total = (HeldW + ClientW)'(NumTags) - (HeldW + ClientW)'(free_count_q);

  logic [$clog2(NumTags+1)-1:0] free_tags;
  logic [HeldW+ClientW-1:0] held_total;
  always_comb begin
    free_tags = '0;
    for (int t = 0; t < NumTags; t++) free_tags = free_tags + FreeW'(tag_free_q[t]);
    held_total = '0;
    for (int c = 0; c < NumClients; c++) held_total = held_total + (HeldW + ClientW)'(held_q[c]);
  end
`endif

  // allocation
  `KC_ASSERT(tag_alloc_free_a, dispatch |-> tag_free_q[alloc_tag])
  `KC_ASSERT(tag_release_held_a, rec_accept |-> !tag_free_q[rec_tag_q])
  `KC_ASSERT(frame_alloc_free_a,
             dispatch && needs_frame |-> frame_state_q[alloc_frame] == FrameFree)
  `KC_ASSERT(bind_frame_loaded_a, bind_go |-> frame_state_q[bind_frame] == FrameLoaded)
  `KC_ASSERT(
      bind_slot_free_a,
      bind_go |-> slot_free_q[bind_slot] || (slot_done_valid_i && (slot_done_i.slot == bind_slot)))
  `KC_ASSERT(xfer_slot_held_a, xfer_req_valid_o |-> !slot_free_q[xfer_req_o.slot])
  `KC_ASSERT(order_push_room_a, dispatch |-> order_push_ready[winner])
  `KC_ASSERT(free_count_a, free_tags == free_count_q && issued_total == held_total)

  // tag limits
  for (genvar c = 0; c < NumClients; c++) begin : g_limit
    `KC_ASSERT(held_limit_a, held_q[c] <= HeldW'(MaxTagsPerClient))
  end
  `KC_ASSERT(reservation_a, FreeW'(short_total) <= free_count_q)

  // events from other units
  `KC_ASSERT(load_done_loading_a, load_done_valid_i |-> load_done_expected)
  `KC_ASSERT(xfer_done_moving_a,
             xfer_done_valid_i |-> frame_state_q[xfer_done_frame_i] == FrameMoving)
  `KC_ASSERT(slot_done_bound_a, slot_done_valid_i |-> slot_done_expected)
  `KC_ASSERT(slot_done_once_a, slot_done_valid_i |-> slot_done_fresh)
  `KC_ASSERT(wr_done_once_a, wr_done_valid_i |-> wr_done_fresh)
  `KC_ASSERT(desc_pop_valid_a, (desc_pop_o & ~desc_valid_i) == '0)
  `KC_ASSERT(desc_pop_onehot_a, $onehot0(desc_pop_o))

  // records leave in dispatch order
  `KC_ASSERT(record_order_a, rec_accept |-> tag_seq_q[rec_tag_q] == record_seq_q[rec_q.client])
  `KC_ASSERT(record_complete_a, rec_valid_q |-> complete[rec_tag_q])

  // handshakes
  `KC_ASSERT(load_req_hold_a, load_req_wait |=> load_req_valid_o && $stable(load_req_o))
  `KC_ASSERT(xfer_req_hold_a, xfer_req_wait |=> xfer_req_valid_o && $stable(xfer_req_o))
  `KC_ASSERT(rec_req_hold_a, rec_req_wait |=> rec_req_valid_o && $stable(rec_req_o))
  `KC_ASSERT_KNOWN(desc_pop_known_a, desc_pop_o)
  `KC_ASSERT_KNOWN(load_req_valid_known_a, load_req_valid_o)
  `KC_ASSERT_KNOWN(xfer_req_valid_known_a, xfer_req_valid_o)
  `KC_ASSERT_KNOWN(rec_req_valid_known_a, rec_req_valid_o)
  `KC_ASSERT_KNOWN(client_busy_known_a, client_busy_o)
  `KC_ASSERT(xfer_req_known_a, xfer_req_valid_o |-> !$isunknown(xfer_req_o))
  `KC_ASSERT(rec_req_known_a, rec_req_valid_o |-> !$isunknown(rec_req_o))

  `KC_COVER(refill_c, refill)
  `KC_COVER(urgent_dispatch_c, dispatch && (|urgent))
  `KC_COVER(slot_reuse_c, slot_done_valid_i && bind_go && bind_slot == slot_done_i.slot)
  `KC_COVER(tag_limit_c, held_q[0] == HeldW'(MaxTagsPerClient))
  `KC_COVER(done_same_cycle_c,
            slot_done_valid_i && wr_done_valid_i && slot_done_i.tag == wr_done_i.tag)

endmodule
