module kc_sched_formal
  import kc_pkg::*;
#(
    parameter bit Invariants = 1'b1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input kc_client_cfg_t [NumClients-1:0] cfg_i,
    input logic           [NumClients-1:0] desc_valid_i,
    input kc_job_desc_t   [NumClients-1:0] desc_i,
    input logic                            load_req_ready_i,
    input logic                            load_done_valid_i,
    input kc_load_done_t                   load_done_i,
    input logic                            xfer_req_ready_i,
    input logic                            xfer_done_valid_i,
    input logic           [    FrameW-1:0] xfer_done_frame_i,
    input logic                            slot_done_valid_i,
    input kc_slot_done_t                   slot_done_i,
    input logic                            wr_done_valid_i,
    input kc_wr_done_t                     wr_done_i,
    input logic                            rec_req_ready_i
);

  logic [NumClients-1:0] desc_pop;
  logic load_req_valid, xfer_req_valid, rec_req_valid;
  kc_load_req_t load_req;
  kc_xfer_req_t xfer_req;
  kc_rec_req_t rec_req;
  logic [NumClients-1:0] client_busy;

  kc_sched dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .desc_valid_i     (desc_valid_i),
      .desc_i           (desc_i),
      .desc_pop_o       (desc_pop),
      .load_req_valid_o (load_req_valid),
      .load_req_o       (load_req),
      .load_req_ready_i (load_req_ready_i),
      .load_done_valid_i(load_done_valid_i),
      .load_done_i      (load_done_i),
      .xfer_req_valid_o (xfer_req_valid),
      .xfer_req_o       (xfer_req),
      .xfer_req_ready_i (xfer_req_ready_i),
      .xfer_done_valid_i(xfer_done_valid_i),
      .xfer_done_frame_i(xfer_done_frame_i),
      .slot_done_valid_i(slot_done_valid_i),
      .slot_done_i      (slot_done_i),
      .wr_done_valid_i  (wr_done_valid_i),
      .wr_done_i        (wr_done_i),
      .rec_req_valid_o  (rec_req_valid),
      .rec_req_o        (rec_req),
      .rec_req_ready_i  (rec_req_ready_i),
      .client_busy_o    (client_busy)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  typedef enum logic [1:0] {
    Free,
    Loading,
    Loaded,
    Moving
  } frame_e;

  logic load_fire, xfer_fire, dispatch, release_tag;
  logic [TagW-1:0] release_tag_index;
  assign load_fire = load_req_valid && load_req_ready_i;
  assign xfer_fire = xfer_req_valid && xfer_req_ready_i;
  assign dispatch = dut.dispatch;
  assign release_tag = rec_req_valid && rec_req_ready_i;
  assign release_tag_index = dut.rec_tag_q;

  // ownership as seen from outside the scheduler
  frame_e [NumFrames-1:0] frame_q;
  logic [NumFrames-1:0][TagW-1:0] frame_tag_q;
  logic [NumSlots-1:0] slot_bound_q;
  logic [NumSlots-1:0][TagW-1:0] slot_tag_q;
  logic [NumTags-1:0] tag_held_q;
  logic [NumTags-1:0] tag_writing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= {NumFrames{Free}};
      slot_bound_q <= '0;
      tag_held_q <= '0;
      tag_writing_q <= '0;
    end else begin
      if (load_fire) frame_q[load_req.frame] <= Loading;
      if (load_done_valid_i) frame_q[load_done_i.frame] <= load_done_i.rd_err ? Free : Loaded;
      if (xfer_fire) frame_q[xfer_req.frame] <= Moving;
      if (xfer_done_valid_i) frame_q[xfer_done_frame_i] <= Free;

      if (slot_done_valid_i) slot_bound_q[slot_done_i.slot] <= 1'b0;
      if (xfer_fire) slot_bound_q[xfer_req.slot] <= 1'b1;

      if (release_tag) tag_held_q[release_tag_index] <= 1'b0;
      if (dispatch) tag_held_q[dut.alloc_tag] <= 1'b1;

      if (wr_done_valid_i) tag_writing_q[wr_done_i.tag] <= 1'b0;
      if (xfer_fire) tag_writing_q[xfer_req.tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_fire) frame_tag_q[load_req.frame] <= load_req.tag;
    if (xfer_fire) slot_tag_q[xfer_req.slot] <= xfer_req.tag;
  end

  // addresses and record fields play no part in ownership
  always_comb begin
    for (int client = 0; client < NumClients; client++) begin
      assume (desc_i[client].a_addr == '0 && desc_i[client].l_addr == '0 &&
              desc_i[client].b_addr == '0 && desc_i[client].user_tag == '0 &&
              desc_i[client].ring_idx == '0);
      assume (cfg_i[client].ring_base == '0 && cfg_i[client].win_base == '0 &&
              cfg_i[client].win_limit == '0 && cfg_i[client].epsilon == '0);
    end
  end

  // the DMA and the sequencer answer only what they were given
  always_comb begin
    if (rst_ni) begin
      if (load_done_valid_i) begin
        assume (frame_q[load_done_i.frame] == Loading);
        assume (frame_tag_q[load_done_i.frame] == load_done_i.tag);
      end
      if (xfer_done_valid_i) assume (frame_q[xfer_done_frame_i] == Moving);
      if (slot_done_valid_i) begin
        assume (slot_bound_q[slot_done_i.slot]);
        assume (slot_tag_q[slot_done_i.slot] == slot_done_i.tag);
      end
      if (wr_done_valid_i) assume (tag_writing_q[wr_done_i.tag]);
    end
  end

  // the scheduler's own books against the outside view
  logic [NumFrames-1:0] frame_books_ok;
  logic [ NumSlots-1:0] slot_books_ok;
  logic [  NumTags-1:0] tag_books_ok;

  always_comb begin
    for (int frame = 0; frame < NumFrames; frame++) begin
      frame_books_ok[frame] = (dut.frame_state_q[frame] != 2'(Free)) || (frame_q[frame] == Free);
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_books_ok[slot] = !dut.slot_free_q[slot] ||
          (!slot_bound_q[slot] && !(xfer_req_valid && (xfer_req.slot == SlotW'(slot))));
    end
    for (int tag = 0; tag < NumTags; tag++) begin
      tag_books_ok[tag] = !dut.tag_free_q[tag] || !tag_held_q[tag];
    end
  end

  sched_tag_alloc_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dispatch || !tag_held_q[dut.alloc_tag]);
  sched_tag_release_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_tag || tag_held_q[release_tag_index]);
  sched_tag_books_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_books_ok == '1);
  sched_load_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !load_fire || ((frame_q[load_req.frame] == Free) && tag_held_q[load_req.tag]));
  sched_frame_books_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_books_ok == '1);
  sched_xfer_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !xfer_fire || ((frame_q[xfer_req.frame] == Loaded) &&
                     (frame_tag_q[xfer_req.frame] == xfer_req.tag)));
  sched_xfer_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !xfer_fire || (!slot_bound_q[xfer_req.slot] && tag_held_q[xfer_req.tag]));
  sched_slot_books_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_books_ok == '1);

  // queue contents read from the scheduler
  localparam int unsigned LoadDepth = 2;
  localparam int unsigned OrderDepth = MaxTagsPerClient;
  localparam int unsigned FreeW = $clog2(NumTags + 1);

  kc_load_req_t [LoadDepth-1:0] load_entry;
  logic [LoadDepth-1:0] load_live;
  logic [NumClients-1:0][OrderDepth-1:0][TagW-1:0] order_entry;
  logic [NumClients-1:0][OrderDepth-1:0] order_live;
  logic [NumClients:0] queue_ptr_ok;

  for (genvar c = 0; c < NumClients; c++) begin : g_order_view
    always_comb begin
      int unsigned offset;
      for (int p = 0; p < OrderDepth; p++) begin
        order_entry[c][p] = dut.g_order[c].u_order.mem_q[p];
        offset = (p >= int'(dut.g_order[c].u_order.rd_ptr_q)) ?
            p - int'(dut.g_order[c].u_order.rd_ptr_q) :
            p + OrderDepth - int'(dut.g_order[c].u_order.rd_ptr_q);
        order_live[c][p] = offset < int'(dut.g_order[c].u_order.count_q);
      end
      queue_ptr_ok[c] = (dut.g_order[c].u_order.count_q <= 6'(OrderDepth)) &&
          (int'(dut.g_order[c].u_order.rd_ptr_q) < OrderDepth) &&
          (int'(dut.g_order[c].u_order.wr_ptr_q) < OrderDepth) &&
          (int'(dut.g_order[c].u_order.wr_ptr_q) ==
           ((int'(dut.g_order[c].u_order.rd_ptr_q) + int'(dut.g_order[c].u_order.count_q)) %
            OrderDepth));
    end
  end

  always_comb begin
    for (int p = 0; p < LoadDepth; p++) begin
      load_entry[p] = dut.u_load_queue.mem_q[p];
      load_live[p] = (p == int'(dut.u_load_queue.rd_ptr_q)) ? (dut.u_load_queue.count_q != '0) :
          (dut.u_load_queue.count_q == 2'(LoadDepth));
    end
    queue_ptr_ok[NumClients] = (dut.u_load_queue.count_q <= 2'(LoadDepth)) &&
        (int'(dut.u_load_queue.wr_ptr_q) ==
         ((int'(dut.u_load_queue.rd_ptr_q) + int'(dut.u_load_queue.count_q)) % LoadDepth));
  end

  // a tag waits in at most one order queue entry or the record register, and is held there
  logic [NumTags-1:0] tag_seen, tag_twice;
  logic [NumTags-1:0] tag_queue_ok;
  logic [FreeW-1:0] free_total;
  logic tag_range_ok;

  always_comb begin
    free_total = '0;
    for (int tag = 0; tag < NumTags; tag++) begin
      logic match;
      free_total = free_total + FreeW'(dut.tag_free_q[tag]);
      tag_seen[tag] = rec_req_valid && (dut.rec_tag_q == TagW'(tag));
      tag_twice[tag] = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        for (int p = 0; p < OrderDepth; p++) begin
          match = order_live[c][p] && (order_entry[c][p] == TagW'(tag));
          tag_twice[tag] = tag_twice[tag] || (tag_seen[tag] && match);
          tag_seen[tag] = tag_seen[tag] || match;
        end
      end
      tag_queue_ok[tag] = !tag_twice[tag] && !(tag_seen[tag] && dut.tag_free_q[tag]);
    end

    // tag numbers past the table never enter a queue, frame or slot
    tag_range_ok = !rec_req_valid || (dut.rec_tag_q < TagW'(NumTags));
    for (int c = 0; c < NumClients; c++) begin
      for (int p = 0; p < OrderDepth; p++) begin
        if (order_live[c][p] && (order_entry[c][p] >= TagW'(NumTags))) tag_range_ok = 1'b0;
      end
    end
    for (int frame = 0; frame < NumFrames; frame++) begin
      if ((dut.frame_state_q[frame] != 2'(Free)) && (dut.frame_job_q[frame].tag >= TagW'(NumTags)))
        tag_range_ok = 1'b0;
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (slot_bound_q[slot] && (slot_tag_q[slot] >= TagW'(NumTags))) tag_range_ok = 1'b0;
    end
  end

  // frames and slots that hold a tag before its slot is released
  logic [NumFrames-1:0] frame_early, frame_queued, frame_moving, frame_state_ok, frame_tag_ok;
  logic [NumSlots-1:0] slot_state_ok;
  logic [TagW-1:0] job_tag[NumFrames];
  logic xfer_ok, load_queue_ok, frame_order_ok;

  always_comb begin
    for (int frame = 0; frame < NumFrames; frame++) begin
      job_tag[frame] = dut.frame_job_q[frame].tag;
      frame_queued[frame] = 1'b0;
      for (int p = 0; p < LoadDepth; p++) begin
        if (load_live[p] && (load_entry[p].frame == FrameW'(frame))) frame_queued[frame] = 1'b1;
      end
      frame_moving[frame] = xfer_req_valid && (xfer_req.frame == FrameW'(frame));
      frame_early[frame] = (dut.frame_state_q[frame] == 2'(Loading)) ||
          (dut.frame_state_q[frame] == 2'(Loaded)) || frame_moving[frame];
      case (dut.frame_state_q[frame])
        2'(Free):
        frame_state_ok[frame] = (frame_q[frame] == Free) && !frame_queued[frame] &&
            !frame_moving[frame];
        2'(Loading):
        frame_state_ok[frame] = frame_queued[frame] ? (frame_q[frame] == Free) :
            ((frame_q[frame] == Loading) && (frame_tag_q[frame] == job_tag[frame]));
        2'(Loaded):
        frame_state_ok[frame] = (frame_q[frame] == Loaded) && !frame_queued[frame] &&
            !frame_moving[frame] && (frame_tag_q[frame] == job_tag[frame]);
        default:
        frame_state_ok[frame] = !frame_queued[frame] && (frame_moving[frame] ?
            ((frame_q[frame] == Loaded) && (frame_tag_q[frame] == job_tag[frame])) :
            (frame_q[frame] == Moving));
      endcase
      frame_tag_ok[frame] = !frame_early[frame] || (!dut.tag_free_q[job_tag[frame]] &&
          !dut.early_q[job_tag[frame]] && !dut.slot_seen_q[job_tag[frame]]);
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (frame_early[frame] && slot_bound_q[slot] && (slot_tag_q[slot] == job_tag[frame])) begin
          frame_tag_ok[frame] = 1'b0;
        end
      end
      for (int other = 0; other < NumFrames; other++) begin
        if (other != frame && frame_early[frame] && frame_early[other] &&
            (job_tag[other] == job_tag[frame])) begin
          frame_tag_ok[frame] = 1'b0;
        end
      end
    end

    load_queue_ok = !(load_live == '1 && (load_entry[0].frame == load_entry[1].frame));
    for (int p = 0; p < LoadDepth; p++) begin
      if (load_live[p] && ((dut.frame_state_q[load_entry[p].frame] != 2'(Loading)) ||
                           (job_tag[load_entry[p].frame] != load_entry[p].tag))) begin
        load_queue_ok = 1'b0;
      end
    end

    xfer_ok = !xfer_req_valid || ((dut.frame_state_q[xfer_req.frame] == 2'(Moving)) &&
        (job_tag[xfer_req.frame] == xfer_req.tag) && !dut.slot_free_q[xfer_req.slot] &&
        !slot_bound_q[xfer_req.slot]);

    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_state_ok[slot] = dut.slot_free_q[slot] ||
          (slot_bound_q[slot] != (xfer_req_valid && (xfer_req.slot == SlotW'(slot))));
      if (slot_bound_q[slot] && (dut.tag_free_q[slot_tag_q[slot]] ||
                                 dut.early_q[slot_tag_q[slot]] ||
                                 dut.slot_seen_q[slot_tag_q[slot]])) begin
        slot_state_ok[slot] = 1'b0;
      end
      for (int other = 0; other < NumSlots; other++) begin
        if (other != slot && slot_bound_q[slot] && slot_bound_q[other] &&
            (slot_tag_q[other] == slot_tag_q[slot])) begin
          slot_state_ok[slot] = 1'b0;
        end
      end
    end

    // loaded frames are ranked by their wait, so exactly one is the oldest
    frame_order_ok = 1'b1;
    for (int frame = 0; frame < NumFrames; frame++) begin
      if (dut.loaded[frame] && dut.older_q[frame][frame]) frame_order_ok = 1'b0;
      for (int other = 0; other < NumFrames; other++) begin
        if (other != frame && dut.loaded[frame] && dut.loaded[other]) begin
          if (dut.older_q[frame][other] == dut.older_q[other][frame]) frame_order_ok = 1'b0;
          for (int third = 0; third < NumFrames; third++) begin
            if (third != frame && third != other && dut.loaded[third] &&
                dut.older_q[frame][other] && dut.older_q[other][third] &&
                !dut.older_q[frame][third]) begin
              frame_order_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // the full-size bounded run leaves these to the unbounded proof
  if (Invariants) begin : g_invariants
    sched_queue_ptr_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ptr_ok == '1);
    sched_free_count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (free_total == dut.free_count_q) && (tag_held_q == ~dut.tag_free_q));
    sched_tag_queued_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (tag_queue_ok == '1) && tag_range_ok);
    sched_record_complete_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_req_valid || dut.complete[dut.rec_tag_q]);
    sched_load_queue_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) load_queue_ok);
    sched_frame_state_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) frame_state_ok == '1);
    sched_frame_tag_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) frame_tag_ok == '1);
    sched_xfer_pending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_ok);
    sched_slot_state_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_state_ok == '1);
    sched_frame_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) frame_order_ok);
  end

  sched_slot_reuse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_fire && slot_done_valid_i && (xfer_req.slot == slot_done_i.slot));
  sched_tag_reuse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dispatch && (dut.alloc_tag == '0) &&
      (dut.free_count_q != 6'(NumTags)));

endmodule
