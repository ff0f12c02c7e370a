module kc_sched_formal
  import kc_pkg::*;
(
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

  sched_slot_reuse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_fire && slot_done_valid_i && (xfer_req.slot == slot_done_i.slot));
  sched_tag_reuse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dispatch && (dut.alloc_tag == '0) &&
      (dut.free_count_q != 6'(NumTags)));

endmodule
