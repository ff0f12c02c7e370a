`include "kc_assert.svh"

module kc_qr_sched
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  kc_client_cfg_t  [NumClients-1:0] cfg_i,
    input  logic            [NumClients-1:0] desc_valid_i,
    input  kc_qr_job_desc_t [NumClients-1:0] desc_i,
    output logic            [NumClients-1:0] desc_pop_o,
    output logic                             bind_valid_o,
    output kc_qr_bind_t                      bind_o,
    input  logic                             job_end_valid_i,
    input  kc_qr_job_end_t                   job_end_i,
    input  logic                             wr_done_valid_i,
    input  kc_qr_wr_done_t                   wr_done_i,
    output logic                             rec_req_valid_o,
    output kc_qr_rec_req_t                   rec_req_o,
    input  logic                             rec_req_ready_i,
    input  logic                             rec_ack_valid_i,
    input  kc_rec_ack_t                      rec_ack_i,
    output logic            [NumClients-1:0] client_busy_o
);

  localparam int unsigned HeldW = $clog2(QrMaxTagsPerClient + 1);
  localparam int unsigned FreeTagsW = $clog2(QrNumTags + 1);
  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);
  localparam int unsigned KeptW = $clog2(ReservedTags + 1);
  localparam int unsigned KeptTotalW = $clog2(ReservedTags * NumClients + 1);

  // tags
  logic [QrNumTags-1:0] tag_free_q;
  logic [FreeTagsW-1:0] free_tags_q;
  logic [NumClients-1:0][HeldW-1:0] tags_held_q;

  // slots
  logic [NumSlots-1:0] slot_free_q;
  logic [SlotCountW-1:0] free_slots_q;
  logic [NumClients-1:0][SlotCountW-1:0] slots_held_q;
  logic [NumSlots-1:0][QrTagW-1:0] slot_tag_q;
  logic [NumSlots-1:0][ClientW-1:0] slot_client_q;

  // slot released this cycle, offered again at once
  logic [NumSlots-1:0] slot_open;
  logic [SlotCountW-1:0] open_count;

  always_comb begin
    slot_open = slot_free_q;
    if (job_end_valid_i) slot_open[job_end_i.slot] = 1'b1;
    open_count = free_slots_q + SlotCountW'(job_end_valid_i);
  end

  // kept tags
  function automatic logic [KeptW-1:0] kept_for(input logic [HeldW-1:0] held);
    logic [HeldW:0] missing;
    missing = (HeldW + 1)'(ReservedTags) - (HeldW + 1)'(held);
    return missing[HeldW] ? '0 : KeptW'(missing);
  endfunction

  logic [KeptTotalW-1:0] kept_total;
  logic [NumClients-1:0] tag_ok;

  // taking a tag must leave the others' kept tags free, so the client's own share counts as free
  always_comb begin
    kept_total = '0;
    for (int c = 0; c < NumClients; c++)
    kept_total = kept_total + KeptTotalW'(kept_for(tags_held_q[c]));
    for (int c = 0; c < NumClients; c++) begin
      logic [FreeTagsW:0] reach;
      reach = (FreeTagsW + 1)'(free_tags_q) + (FreeTagsW + 1)'(kept_for(tags_held_q[c]));
      tag_ok[c] = (reach > (FreeTagsW + 1)'(kept_total)) &&
          (tags_held_q[c] < HeldW'(QrMaxTagsPerClient));
    end
  end

  // kept slots
  logic [NumClients-1:0] slotless;
  logic [NumClients-1:0] enabled;
  logic keep_slots;
  logic [NumClients-1:0] slot_ok;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      slotless[c] = (slots_held_q[c] == '0);
      enabled[c]  = cfg_i[c].enable;
    end
    keep_slots = (slotless & enabled) != '0;
    // both counts are ready before the job end arrives, which only picks one
    for (int c = 0; c < NumClients; c++) begin
      logic fits_now;
      logic fits_freed;
      if (slotless[c] || !keep_slots) begin
        fits_now   = (free_slots_q != '0);
        fits_freed = 1'b1;
      end else begin
        fits_now   = (free_slots_q > SlotCountW'(QrKeptSlots));
        fits_freed = (free_slots_q >= SlotCountW'(QrKeptSlots));
      end
      slot_ok[c] = job_end_valid_i ? fits_freed : fits_now;
    end
  end

  // queue heads
  logic [NumClients-1:0] good;
  logic [NumClients-1:0] work;
  logic [NumClients-1:0] fits;
  logic [NumClients-1:0] ready;
  logic [NumClients-1:0] urgent;
  logic [NumClients-1:0] refused;
  logic [NumClients-1:0][WeightW-1:0] weight;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      good[c] = (desc_i[c].pre_status == StDone);
      work[c] = desc_valid_i[c] && cfg_i[c].enable && !cfg_i[c].halted;
      fits[c] = work[c] && tag_ok[c] && (!good[c] || slot_ok[c]);
      refused[c] = !good[c];
      weight[c] = (cfg_i[c].weight == '0) ? WeightW'(1) : cfg_i[c].weight;
    end
  end

  // slot shares by weight among the clients with work or slots
  localparam int unsigned WeightSumW = $clog2(NumClients * ((1 << WeightW) - 1) + 1);
  localparam int unsigned ShareW = SlotCountW + WeightSumW;

  logic [NumClients-1:0] holding;
  logic [NumClients-1:0] within_share_d, within_share_q;
  logic [NumClients-1:0] over_share_d, over_share_q;
  logic [WeightSumW-1:0] active_weight;

  // The shares are compared from registered counts, a cycle late, to keep the multiplies off the
  // dispatch path. A client can then take one slot more than the rule allows in back-to-back
  // dispatches.
  always_comb begin
    active_weight = '0;
    for (int c = 0; c < NumClients; c++) begin
      holding[c] = !slotless[c];
      if (work[c] || holding[c]) active_weight = active_weight + WeightSumW'(weight[c]);
    end
    for (int c = 0; c < NumClients; c++) begin
      logic [ShareW-1:0] held;
      logic [ShareW-1:0] share;
      held = ShareW'(slots_held_q[c]) * ShareW'(active_weight);
      share = ShareW'(NumSlots) * ShareW'(weight[c]);
      within_share_d[c] = (held <= share);
      over_share_d[c] = (held >= share + ShareW'(2 * active_weight));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      within_share_q <= '1;
      over_share_q   <= '0;
    end else begin
      within_share_q <= within_share_d;
      over_share_q   <= over_share_d;
    end
  end

  // a client two slots above its share takes another only when no other client can
  always_comb begin
    logic [NumClients-1:0] others;
    others = fits & ~(good & over_share_q);
    for (int c = 0; c < NumClients; c++) begin
      ready[c]  = fits[c] && (!good[c] || !over_share_q[c] || (others == '0));
      urgent[c] = ready[c] && (slots_held_q[c] < SlotCountW'(GuaranteedSlots));
    end
  end

  // dispatch
  logic dispatch;
  logic [ClientW-1:0] winner;
  kc_qr_job_desc_t winner_desc;
  logic winner_good;
  logic take_slot;
  logic used_valid_q;
  logic [NumClients-1:0][QrIssuedW-1:0] used_q;

  kc_qr_sched_drr u_drr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (weight),
      .work_i        (work),
      .holding_i     (holding),
      .ready_i       (ready),
      .urgent_i      (urgent),
      .within_share_i(within_share_q),
      .refused_i     (refused),
      .used_valid_i  (used_valid_q),
      .used_i        (used_q),
      .grant_valid_o (dispatch),
      .grant_client_o(winner)
  );

  assign winner_desc = desc_i[winner];
  assign winner_good = good[winner];
  assign take_slot   = dispatch && winner_good;

  always_comb begin
    desc_pop_o = '0;
    desc_pop_o[winner] = dispatch;
  end

  // lowest free tag and slot
  localparam int unsigned PickW = (QrNumTags > NumSlots) ? QrNumTags : NumSlots;

  function automatic logic [$clog2(PickW)-1:0] lowest_set(input logic [PickW-1:0] bits);
    logic [PickW-1:0] first;
    logic [$clog2(PickW)-1:0] index;
    first = bits & (~bits + PickW'(1));
    index = '0;
    for (int i = 0; i < PickW; i++) index |= first[i] ? $clog2(PickW)'(i) : '0;
    return index;
  endfunction

  logic [QrTagW-1:0] new_tag;
  logic [ SlotW-1:0] new_slot;

  assign new_tag  = QrTagW'(lowest_set(PickW'(tag_free_q)));
  assign new_slot = SlotW'(lowest_set(PickW'(slot_open)));

  // bind register
  logic bind_valid_q;
  kc_qr_bind_t bind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_valid_q <= 1'b0;
    end else begin
      bind_valid_q <= take_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_slot) begin
      bind_q.slot <= new_slot;
      bind_q.tag <= new_tag;
      bind_q.client <= winner;
      bind_q.opcode <= winner_desc.opcode;
      bind_q.rows <= winner_desc.rows;
      bind_q.cols <= winner_desc.cols;
      bind_q.epsilon <= cfg_i[winner].epsilon;
      bind_q.a_addr <= winner_desc.a_addr;
      bind_q.r_addr <= winner_desc.r_addr;
      bind_q.x_addr <= winner_desc.x_addr;
    end
  end

  assign bind_valid_o = bind_valid_q;
  assign bind_o = bind_q;

  // records
  logic [QrTagW-1:0] end_tag;
  logic release_valid;
  logic [QrTagW-1:0] release_tag;

  assign end_tag = slot_tag_q[job_end_i.slot];

  kc_qr_sched_rec u_rec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dispatch_valid_i (dispatch),
      .dispatch_client_i(winner),
      .dispatch_tag_i   (new_tag),
      .dispatch_desc_i  (winner_desc),
      .job_end_valid_i  (job_end_valid_i),
      .job_end_i        (job_end_i),
      .job_end_tag_i    (end_tag),
      .wr_done_valid_i  (wr_done_valid_i),
      .wr_done_i        (wr_done_i),
      .rec_req_valid_o  (rec_req_valid_o),
      .rec_req_o        (rec_req_o),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_ack_valid_i  (rec_ack_valid_i),
      .rec_ack_i        (rec_ack_i),
      .release_valid_o  (release_valid),
      .release_tag_o    (release_tag)
  );

  // tag and slot tables
  logic [ClientW-1:0] end_client;

  assign end_client = slot_client_q[job_end_i.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_free_q <= '1;
      free_tags_q <= FreeTagsW'(QrNumTags);
      slot_free_q <= '1;
      free_slots_q <= SlotCountW'(NumSlots);
      slot_tag_q <= '0;
      slot_client_q <= '0;
    end else begin
      if (release_valid) tag_free_q[release_tag] <= 1'b1;
      if (dispatch) tag_free_q[new_tag] <= 1'b0;
      free_tags_q <= free_tags_q - FreeTagsW'(dispatch) + FreeTagsW'(release_valid);

      if (job_end_valid_i) slot_free_q[job_end_i.slot] <= 1'b1;
      if (take_slot) begin
        slot_free_q[new_slot] <= 1'b0;
        slot_tag_q[new_slot] <= new_tag;
        slot_client_q[new_slot] <= winner;
      end
      free_slots_q <= open_count - SlotCountW'(take_slot);
    end
  end

  // per-client counts
  logic [NumClients-1:0] tag_taken;
  logic [NumClients-1:0] tag_returned;
  logic [NumClients-1:0] slot_taken;
  logic [NumClients-1:0] slot_returned;

  always_comb begin
    tag_taken = '0;
    tag_returned = '0;
    slot_taken = '0;
    slot_returned = '0;
    tag_taken[winner] = dispatch;
    slot_taken[winner] = take_slot;
    tag_returned[rec_req_o.client] = release_valid;
    slot_returned[end_client] = job_end_valid_i;
  end

  // issue cycles reported with a job end, charged in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_valid_q <= 1'b0;
      used_q <= '0;
    end else begin
      used_valid_q <= job_end_valid_i;
      if (job_end_valid_i) used_q <= job_end_i.issued;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_held_q  <= '0;
      slots_held_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        case ({
          tag_taken[c], tag_returned[c]
        })
          2'b10:   tags_held_q[c] <= tags_held_q[c] + HeldW'(1);
          2'b01:   tags_held_q[c] <= tags_held_q[c] - HeldW'(1);
          default: ;
        endcase
        case ({
          slot_taken[c], slot_returned[c]
        })
          2'b10:   slots_held_q[c] <= slots_held_q[c] + SlotCountW'(1);
          2'b01:   slots_held_q[c] <= slots_held_q[c] - SlotCountW'(1);
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) client_busy_o[c] = (tags_held_q[c] != '0);
  end

  // read only by other units
  logic cfg_unused;
  assign cfg_unused = ^cfg_i;

`ifndef SYNTHESIS
  logic [QrNumTags-1:0][ClientW-1:0] chk_tag_client_q;
  logic chk_some_slotless;
  logic [NumClients-1:0][HeldW-1:0] chk_held;
  logic [FreeTagsW-1:0] chk_free_tags;
  logic chk_bound_tags_ok;
  logic [NumClients-1:0][SlotCountW-1:0] chk_slots;
  logic [SlotCountW-1:0] chk_free_slots;
  logic [FreeTagsW:0] chk_others_short;
  logic [NumClients-1:0] chk_alias_ok;
  logic [NumClients-1:0][RingIdxW-1:0] chk_last_idx_q;
  logic [NumClients-1:0] chk_last_phase_q;
  logic [NumClients-1:0] chk_last_known_q;
  logic chk_ring_next;

  always_ff @(posedge clk_i) begin
    if (dispatch) chk_tag_client_q[new_tag] <= winner;
  end

  // tables counted again
  always_comb begin
    chk_free_tags  = '0;
    chk_free_slots = '0;
    chk_held       = '0;
    chk_slots      = '0;
    for (int t = 0; t < QrNumTags; t++) begin
      if (tag_free_q[t]) chk_free_tags = chk_free_tags + 1'b1;
      else chk_held[chk_tag_client_q[t]] = chk_held[chk_tag_client_q[t]] + 1'b1;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_free_q[s]) chk_free_slots = chk_free_slots + 1'b1;
      else chk_slots[slot_client_q[s]] = chk_slots[slot_client_q[s]] + 1'b1;
    end

    // a bound slot holds a live tag of its own client, which no other bound slot shares
    chk_bound_tags_ok = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      if (!slot_free_q[s]) begin
        if (tag_free_q[slot_tag_q[s]] || (chk_tag_client_q[slot_tag_q[s]] != slot_client_q[s])) begin
          chk_bound_tags_ok = 1'b0;
        end
        for (int o = s + 1; o < NumSlots; o++) begin
          if (!slot_free_q[o] && (slot_tag_q[o] == slot_tag_q[s])) chk_bound_tags_ok = 1'b0;
        end
      end
    end

    // the kept-tag sum over the other clients, and a client that holds no slot
    chk_others_short  = '0;
    chk_some_slotless = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      if ((ClientW'(c) != winner) && (tags_held_q[c] < HeldW'(ReservedTags))) begin
        chk_others_short = chk_others_short + (FreeTagsW + 1)'(ReservedTags - int'(tags_held_q[c]));
      end
      if (cfg_i[c].enable && (slots_held_q[c] == '0)) chk_some_slotless = 1'b1;
    end
    for (int c = 0; c < NumClients; c++) begin
      chk_alias_ok[c] = (tags_held_q[c] == chk_held[c]) && (slots_held_q[c] == chk_slots[c]);
    end
  end

  // ring order, restarted once a client is drained because its ring can then move
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_last_known_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (!cfg_i[c].enable && (tags_held_q[c] == '0)) chk_last_known_q[c] <= 1'b0;
      end
      if (release_valid) begin
        chk_last_known_q[rec_req_o.client] <= 1'b1;
        chk_last_idx_q[rec_req_o.client]   <= rec_req_o.ring_idx;
        chk_last_phase_q[rec_req_o.client] <= rec_req_o.word0.phase;
      end
    end
  end

  assign chk_ring_next =
      ((rec_req_o.ring_idx == chk_last_idx_q[rec_req_o.client] + RingIdxW'(1)) &&
       (rec_req_o.word0.phase == chk_last_phase_q[rec_req_o.client])) ||
      ((rec_req_o.ring_idx == '0) && (rec_req_o.word0.phase != chk_last_phase_q[rec_req_o.client]));

  // cycles since the last job end, which bound the issue cycles its successor reports
  localparam int unsigned ChkCycleW = 16;
  logic [ChkCycleW-1:0] chk_since_end_q;
  logic [ChkCycleW+1:0] chk_reported;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_since_end_q <= '0;
    end else if (job_end_valid_i) begin
      chk_since_end_q <= ChkCycleW'(1);
    end else if (chk_since_end_q != '1) begin
      chk_since_end_q <= chk_since_end_q + ChkCycleW'(1);
    end
  end

  always_comb begin
    chk_reported = '0;
    for (int c = 0; c < NumClients; c++)
    chk_reported = chk_reported + (ChkCycleW + 2)'(job_end_i.issued[c]);
  end
`endif

  // dispatch
  `KC_ASSERT(desc_pop_valid_a, (desc_pop_o & ~desc_valid_i) == '0)
  `KC_ASSERT(desc_pop_onehot_a, $onehot0(desc_pop_o))
  `KC_ASSERT(dispatch_enabled_a, dispatch |-> cfg_i[winner].enable && !cfg_i[winner].halted)
  `KC_ASSERT(dispatch_tag_free_a, dispatch |-> tag_free_q[new_tag])
  `KC_ASSERT(dispatch_slot_open_a, take_slot |-> slot_open[new_slot])
  `KC_ASSERT(bind_slot_held_a, bind_valid_o |-> !slot_free_q[bind_o.slot])
  `KC_ASSERT(bind_tag_held_a, bind_valid_o |-> !tag_free_q[bind_o.tag])

  // tag limits
  for (genvar c = 0; c < NumClients; c++) begin : g_limit
    `KC_ASSERT(held_limit_a, tags_held_q[c] <= HeldW'(QrMaxTagsPerClient))
    `KC_ASSERT(busy_held_a, client_busy_o[c] == (tags_held_q[c] != '0))
  end

  // events from other units
  `KC_ASSERT(job_end_bound_a, job_end_valid_i |-> !slot_free_q[job_end_i.slot])
  `KC_ASSERT(release_held_a, release_valid |-> !tag_free_q[release_tag])
  `KC_ASSERT_KNOWN(job_end_valid_known_a, job_end_valid_i)
  `KC_ASSERT_KNOWN(wr_done_valid_known_a, wr_done_valid_i)
  `KC_ASSERT_KNOWN(rec_req_ready_known_a, rec_req_ready_i)
  `KC_ASSERT(job_end_known_a, job_end_valid_i |-> !$isunknown(job_end_i))
  `KC_ASSERT(wr_done_known_a, wr_done_valid_i |-> !$isunknown(wr_done_i))

  // outputs
  `KC_ASSERT_KNOWN(desc_pop_known_a, desc_pop_o)
  `KC_ASSERT_KNOWN(bind_valid_known_a, bind_valid_o)
  `KC_ASSERT_KNOWN(client_busy_known_a, client_busy_o)
  `KC_ASSERT(bind_known_a, bind_valid_o |-> !$isunknown(bind_o))

`ifndef SYNTHESIS
  // counts match the tables
  `KC_ASSERT(free_tags_count_a, free_tags_q == chk_free_tags)
  `KC_ASSERT(free_slots_count_a, free_slots_q == chk_free_slots)
  `KC_ASSERT(client_counts_a, chk_alias_ok == '1)
  `KC_ASSERT(slot_ownership_a, chk_bound_tags_ok)

  // kept tags and slots at each dispatch
  `KC_ASSERT(kept_tags_a,
             dispatch |-> (FreeTagsW + 1)'(free_tags_q) >= chk_others_short + (FreeTagsW + 1)'(1))
  `KC_ASSERT(
      kept_slots_a,
      take_slot && chk_some_slotless && (slots_held_q[winner] != '0) |-> open_count >= SlotCountW'(QrKeptSlots + 1))
  `KC_ASSERT(guarantee_first_a,
             dispatch && (slots_held_q[winner] >= SlotCountW'(GuaranteedSlots)) |-> (urgent == '0))

  // records in ring order per client
  `KC_ASSERT(ring_order_a, release_valid && chk_last_known_q[rec_req_o.client] |-> chk_ring_next)

  // at most one issue cycle per cycle is reported
  `KC_ASSERT(
      issued_per_cycle_a,
      job_end_valid_i && (chk_since_end_q != '1) |-> chk_reported <= (ChkCycleW + 2)'(chk_since_end_q))
`endif

  // slot shares
  `KC_ASSERT(over_share_last_a,
             take_slot && over_share_q[winner] |-> (fits & ~(good & over_share_q)) == '0)
  `KC_ASSERT(share_counts_a, (within_share_q & over_share_q) == '0)

  `KC_COVER(slot_reuse_next_cycle_c, bind_valid_o && $past(job_end_valid_i)
            && (bind_o.slot == $past(job_end_i.slot)))
  `KC_COVER(slot_reuse_same_cycle_c, take_slot && job_end_valid_i && (new_slot == job_end_i.slot))
  `KC_COVER(slots_full_c, free_slots_q == '0)
  `KC_COVER(kept_slots_hold_c, (work & good & tag_ok & ~slot_ok) != '0 && (open_count != '0))
  `KC_COVER(kept_tags_hold_c, (work & ~tag_ok) != '0 && (free_tags_q != '0))
  `KC_COVER(tag_limit_c, tags_held_q[0] == HeldW'(QrMaxTagsPerClient))
  `KC_COVER(early_dispatch_c, dispatch && !winner_good)
  `KC_COVER(urgent_dispatch_c, dispatch && (urgent != '0))
  `KC_COVER(dispatch_then_disable_c, $past(dispatch) && !cfg_i[$past(winner)].enable)
  `KC_COVER(over_share_wait_c, (fits & good & over_share_q & ~ready) != '0)
  `KC_COVER(over_share_dispatch_c, take_slot && over_share_q[winner])
  `KC_COVER(holding_without_work_c, (holding & ~work & enabled) != '0)

endmodule
