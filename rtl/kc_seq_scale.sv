`include "kc_assert.svh"

module kc_seq_scale
  import kc_pkg::*;
  import kc_seq_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // slot state
    input  logic          [NumSlots-1:0]             slot_solve_i,
    input  logic          [NumSlots-1:0]             slot_back_i,
    input  logic          [NumSlots-1:0][  IdxW-1:0] slot_step_i,
    input  logic          [NumSlots-1:0][OrderW-1:0] slot_order_i,
    input  logic          [NumSlots-1:0][ NrhsW-1:0] slot_nrhs_i,
    input  logic                                     start_valid_i,
    input  logic          [   SlotW-1:0]             start_slot_i,
    // residuals and roots
    input  logic                                     res_ready_valid_i,
    input  logic          [   SlotW-1:0]             res_ready_slot_i,
    input  logic                                     root_valid_i,
    input  kc_root_t                                 root_i,
    // scaling
    output logic                                     scale_valid_o,
    output kc_scale_cmd_t                            scale_o,
    // reciprocal store
    output logic                                     recip_wr_valid_o,
    output kc_recip_wr_t                             recip_wr_o,
    output logic                                     step_rd_valid_o,
    output logic          [   SlotW-1:0]             step_rd_slot_o,
    output logic          [    IdxW-1:0]             step_rd_idx_o,
    input  kc_recip_t                                step_rd_i
);

  // root and residual halves
  logic [NumSlots-1:0] root_held_q, root_held_d;
  logic [NumSlots-1:0] res_held_q, res_held_d;
  kc_root_hold_t [NumSlots-1:0] root_q;

  logic root_go, res_go;
  logic [1:0] scale_push_valid;
  logic [1:0][SlotW-1:0] scale_push_slot;
  logic [1:0] queue_push_valid;
  logic [1:0][SlotW-1:0] queue_push_slot;
  logic queue_pop;
  logic [SlotW-1:0] queue_slot;
  logic scale_bypass;
  logic scale_pop;
  logic [SlotW-1:0] scale_slot;
  kc_root_hold_t scale_root;
  logic scale_valid_q;
  kc_scale_cmd_t scale_q;
  logic recip_wr_valid_q;
  kc_recip_wr_t recip_wr_q;

  assign root_go = root_valid_i &&
      ((root_i.col == IdxW'(slot_order_i[root_i.slot] - OrderW'(1))) || res_held_q[root_i.slot] ||
       (res_ready_valid_i && (res_ready_slot_i == root_i.slot)));
  // residuals of a solve step need no root, the reciprocal is looked up when the scale leaves
  assign res_go = res_ready_valid_i && (slot_solve_i[res_ready_slot_i] ||
      (root_held_q[res_ready_slot_i] && !(root_valid_i && (root_i.slot == res_ready_slot_i))));

  always_comb begin
    scale_push_valid   = '0;
    scale_push_slot[0] = root_i.slot;
    scale_push_slot[1] = res_ready_slot_i;
    if (root_go) begin
      scale_push_valid[0] = 1'b1;
      scale_push_valid[1] = res_go;
    end else if (res_go) begin
      scale_push_valid[0] = 1'b1;
      scale_push_slot[0]  = res_ready_slot_i;
    end
  end

  // an empty queue is bypassed, and a second push of the cycle moves to lane 0
  assign scale_bypass = !queue_pop && scale_push_valid[0];

  always_comb begin
    queue_push_valid = scale_push_valid;
    queue_push_slot  = scale_push_slot;
    if (scale_bypass) begin
      queue_push_valid   = {1'b0, scale_push_valid[1]};
      queue_push_slot[0] = scale_push_slot[1];
    end
  end

  kc_seq_fifo2 #(
      .Width(SlotW),
      .Depth(NumSlots)
  ) u_scale_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queue_push_valid),
      .push_data_i (queue_push_slot),
      .pop_valid_o (queue_pop),
      .pop_ready_i (1'b1),
      .pop_data_o  (queue_slot)
  );

  assign scale_pop  = queue_pop || scale_bypass;
  assign scale_slot = queue_pop ? queue_slot : scale_push_slot[0];

  // held halves
  always_comb begin
    root_held_d = root_held_q;
    res_held_d  = res_held_q;
    if (scale_pop) begin
      root_held_d[scale_slot] = 1'b0;
      res_held_d[scale_slot]  = 1'b0;
    end
    if (root_valid_i && !root_go) root_held_d[root_i.slot] = 1'b1;
    if (res_ready_valid_i && !res_go && !root_go) res_held_d[res_ready_slot_i] = 1'b1;
    if (res_ready_valid_i && !res_go && root_go && (root_i.slot != res_ready_slot_i)) begin
      res_held_d[res_ready_slot_i] = 1'b1;
    end
    if (start_valid_i) begin
      root_held_d[start_slot_i] = 1'b0;
      res_held_d[start_slot_i]  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_held_q <= '0;
      res_held_q  <= '0;
    end else begin
      root_held_q <= root_held_d;
      res_held_q  <= res_held_d;
    end
  end

  // a root that arrives in this cycle is not in root_q yet
  always_comb begin
    scale_root = root_q[scale_slot];
    if (scale_bypass && root_go) begin
      scale_root.col = root_i.col;
      scale_root.recip = root_i.recip;
      scale_root.root = root_i.root;
      scale_root.half_exp = root_i.half_exp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
      recip_wr_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= scale_pop;
      recip_wr_valid_q <= root_valid_i;
    end
  end

  logic scale_solve;

  assign scale_solve = slot_solve_i[scale_slot];
  assign step_rd_valid_o = scale_pop && scale_solve;
  assign step_rd_slot_o = scale_slot;
  assign step_rd_idx_o = slot_step_i[scale_slot];

  always_ff @(posedge clk_i) begin
    scale_q.slot <= scale_slot;
    scale_q.step <= !scale_solve ? StepFactor : slot_back_i[scale_slot] ? StepBack : StepForward;
    scale_q.nrhs <= slot_nrhs_i[scale_slot];
    scale_q.col <= scale_solve ? slot_step_i[scale_slot] : scale_root.col;
    scale_q.order <= slot_order_i[scale_slot];
    scale_q.recip <= scale_root.recip;
    scale_q.root <= scale_root.root;
    scale_q.half_exp <= scale_root.half_exp;
    recip_wr_q.slot <= root_i.slot;
    recip_wr_q.idx <= root_i.col;
    recip_wr_q.value.half_exp <= root_i.half_exp;
    recip_wr_q.value.recip <= root_i.recip;
    if (root_valid_i) begin
      root_q[root_i.slot].col <= root_i.col;
      root_q[root_i.slot].recip <= root_i.recip;
      root_q[root_i.slot].root <= root_i.root;
      root_q[root_i.slot].half_exp <= root_i.half_exp;
    end
  end

  assign scale_valid_o = scale_valid_q;

  // the looked-up reciprocal arrives with the registered command
  always_comb begin
    scale_o = scale_q;
    if (scale_q.step != StepFactor) begin
      scale_o.recip = step_rd_i.recip;
      scale_o.half_exp = step_rd_i.half_exp;
    end
  end
  assign recip_wr_valid_o = recip_wr_valid_q;
  assign recip_wr_o = recip_wr_q;

  `KC_COVER(seq_step_with_root_c, res_go && root_go)
  `KC_COVER(seq_two_scale_push_c, scale_push_valid == 2'b11)
  `KC_COVER(seq_scale_bypass_root_c, scale_bypass && root_go)
  `KC_COVER(seq_scale_bypass_res_c, scale_bypass && !root_go)

endmodule
