module kc_seq_formal
  import kc_pkg::*;
#(
    parameter int unsigned NumDotUnits  = NumDot,
    parameter int unsigned ActiveSlots  = 4,
    parameter int unsigned MaxJobOrder  = 3,
    parameter int unsigned ResLatency   = 2,
    parameter int unsigned ScaleLatency = 2,
    parameter int unsigned PivotLatency = 1,
    parameter int unsigned RootLatency  = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input kc_client_cfg_t [NumClients-1:0] cfg_i,
    input logic                            slot_start_valid_i,
    input kc_slot_start_t                  slot_start_i,
    input logic           [      AccW-1:0] pivot_value_i,
    input logic                            col_sat_i,
    input logic           [    RecipW-1:0] root_recip_i,
    input logic           [     SqrtW-1:0] root_value_i,
    input logic signed    [  HalfExpW-1:0] root_half_exp_i,
    input logic                            wb_ready_i
);

  typedef logic [MaxOrder-1:0] col_mask_t;

  typedef struct packed {
    logic valid;
    logic factor;
    logic [SlotW-1:0] slot;
    logic [IdxW-1:0] col;
    logic [OrderW-1:0] order;
  } flight_t;

  logic slot_start_ready;
  logic rd_valid;
  logic [SlotW-1:0] rd_slot;
  logic issue_valid;
  kc_issue_t issue;
  logic root_req_valid;
  kc_pivot_t root_req;
  logic scale_valid;
  kc_scale_cmd_t scale;
  logic recip_wr_valid;
  kc_recip_wr_t recip_wr;
  logic recip_rd_valid;
  logic [SlotW-1:0] recip_rd_slot;
  logic wb_valid;
  kc_wb_t wb;
  logic slot_done_valid;
  kc_slot_done_t slot_done;

  logic res_ready_valid, pivot_valid, root_valid, col_done_valid;
  logic issue_factor, scale_factor, res_factor, col_done_factor;
  kc_res_ready_t res_ready;
  kc_pivot_t pivot;
  kc_root_t root;
  kc_col_done_t col_done;

  kc_seq #(
      .NumDotUnits(NumDotUnits)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .slot_start_valid_i(slot_start_valid_i),
      .slot_start_i      (slot_start_i),
      .slot_start_ready_o(slot_start_ready),
      .rd_valid_o        (rd_valid),
      .rd_slot_o         (rd_slot),
      .rd_rows_i         ('0),
      .issue_valid_o     (issue_valid),
      .issue_o           (issue),
      .res_ready_valid_i (res_ready_valid),
      .res_ready_i       (res_ready),
      .pivot_valid_i     (pivot_valid),
      .pivot_i           (pivot),
      .root_req_valid_o  (root_req_valid),
      .root_req_o        (root_req),
      .root_valid_i      (root_valid),
      .root_i            (root),
      .scale_valid_o     (scale_valid),
      .scale_o           (scale),
      .col_done_valid_i  (col_done_valid),
      .col_done_i        (col_done),
      .recip_wr_valid_o  (recip_wr_valid),
      .recip_wr_o        (recip_wr),
      .recip_rd_valid_o  (recip_rd_valid),
      .recip_rd_slot_o   (recip_rd_slot),
      .recip_rd_i        ('0),
      .wb_valid_o        (wb_valid),
      .wb_o              (wb),
      .wb_ready_i        (wb_ready_i),
      .slot_done_valid_o (slot_done_valid),
      .slot_done_o       (slot_done)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // dot array and square root as fixed-latency pipes, residuals after the last pass of a column
  flight_t res_pipe_q  [  ResLatency];
  flight_t scale_pipe_q[ScaleLatency];
  flight_t pivot_pipe_q[PivotLatency];
  flight_t root_pipe_q [ RootLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ResLatency; i++) res_pipe_q[i] <= '0;
      for (int i = 0; i < ScaleLatency; i++) scale_pipe_q[i] <= '0;
      for (int i = 0; i < PivotLatency; i++) pivot_pipe_q[i] <= '0;
      for (int i = 0; i < RootLatency; i++) root_pipe_q[i] <= '0;
    end else begin
      res_pipe_q[0] <= '{issue_valid && issue.last, issue_factor, issue.slot, issue.col, issue.order};
      for (int i = 1; i < ResLatency; i++) res_pipe_q[i] <= res_pipe_q[i-1];
      scale_pipe_q[0] <= '{scale_valid, scale_factor, scale.slot, scale.col, scale.order};
      for (int i = 1; i < ScaleLatency; i++) scale_pipe_q[i] <= scale_pipe_q[i-1];
      pivot_pipe_q[0] <= scale_pipe_q[ScaleLatency-1];
      pivot_pipe_q[0].valid <= scale_pipe_q[ScaleLatency-1].valid &&
          scale_pipe_q[ScaleLatency-1].factor &&
          (OrderW'(scale_pipe_q[ScaleLatency-1].col) + OrderW'(1) < scale_pipe_q[ScaleLatency-1].order);
      for (int i = 1; i < PivotLatency; i++) pivot_pipe_q[i] <= pivot_pipe_q[i-1];
      root_pipe_q[0] <= '{root_req_valid, 1'b1, root_req.slot, root_req.col, '0};
      for (int i = 1; i < RootLatency; i++) root_pipe_q[i] <= root_pipe_q[i-1];
    end
  end

  // solve steps use the same pipes without a pivot
  assign issue_factor = issue_valid && (issue.step == StepFactor);
  assign scale_factor = scale_valid && (scale.step == StepFactor);
  assign res_factor = res_ready_valid && res_pipe_q[ResLatency-1].factor;
  assign col_done_factor = col_done_valid && scale_pipe_q[ScaleLatency-1].factor;

  assign res_ready_valid = res_pipe_q[ResLatency-1].valid;
  assign res_ready.slot = res_pipe_q[ResLatency-1].slot;
  assign res_ready.col = res_pipe_q[ResLatency-1].col;
  assign col_done_valid = scale_pipe_q[ScaleLatency-1].valid;
  assign col_done.slot = scale_pipe_q[ScaleLatency-1].slot;
  assign col_done.col = scale_pipe_q[ScaleLatency-1].col;
  assign col_done.sat = col_sat_i;
  assign pivot_valid = pivot_pipe_q[PivotLatency-1].valid;
  assign pivot.slot = pivot_pipe_q[PivotLatency-1].slot;
  assign pivot.col = pivot_pipe_q[PivotLatency-1].col + IdxW'(1);
  assign pivot.value = pivot_value_i;
  assign root_valid = root_pipe_q[RootLatency-1].valid;
  assign root.slot = root_pipe_q[RootLatency-1].slot;
  assign root.col = root_pipe_q[RootLatency-1].col;
  assign root.recip = root_recip_i;
  assign root.root = root_value_i;
  assign root.half_exp = root_half_exp_i;

  // slot start held until taken, into a free slot, small orders
  logic start_fire;
  logic start_wait_q;
  kc_slot_start_t start_held_q;
  logic [NumSlots-1:0] busy_q;
  logic [NumSlots-1:0][OrderW-1:0] order_q;
  logic [NumSlots-1:0][TagW-1:0] tag_q;

  assign start_fire = slot_start_valid_i && slot_start_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_wait_q <= 1'b0;
    else start_wait_q <= slot_start_valid_i && !slot_start_ready;
  end

  always_ff @(posedge clk_i) begin
    start_held_q <= slot_start_i;
    if (start_fire) begin
      order_q[slot_start_i.slot] <= slot_start_i.order;
      tag_q[slot_start_i.slot]   <= slot_start_i.tag;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (start_wait_q) assume (slot_start_valid_i && (slot_start_i == start_held_q));
      if (slot_start_valid_i) begin
        assume (!busy_q[slot_start_i.slot] && (slot_start_i.slot < SlotW'(ActiveSlots)));
        assume ((slot_start_i.order != '0) && (slot_start_i.order <= OrderW'(MaxJobOrder)));
      end
    end
  end

  // column history of every slot since its start
  col_mask_t passed_q[NumSlots];
  col_mask_t issued_q[NumSlots];
  col_mask_t res_q[NumSlots];
  col_mask_t scaled_q[NumSlots];
  col_mask_t written_q[NumSlots];
  col_mask_t pivot_q[NumSlots];
  logic [NumSlots-1:0] root_out_q;
  logic [NumSlots-1:0][IdxW-1:0] root_col_q;
  logic [NumSlots-1:0][RecipW-1:0] root_recip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      root_out_q <= '0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        passed_q[slot] <= '0;
        issued_q[slot] <= '0;
        res_q[slot] <= '0;
        scaled_q[slot] <= '0;
        written_q[slot] <= '0;
        pivot_q[slot] <= '0;
      end
    end else begin
      if (slot_done_valid) busy_q[slot_done.slot] <= 1'b0;
      if (root_req_valid) begin
        passed_q[root_req.slot][root_req.col] <= 1'b1;
        root_out_q[root_req.slot] <= 1'b1;
      end
      if (root_valid) root_out_q[root.slot] <= 1'b0;
      if (issue_factor && issue.last) issued_q[issue.slot][issue.col] <= 1'b1;
      if (res_factor) res_q[res_ready.slot][res_ready.col] <= 1'b1;
      if (scale_factor) scaled_q[scale.slot][scale.col] <= 1'b1;
      if (col_done_factor) written_q[col_done.slot][col_done.col] <= 1'b1;
      if (pivot_valid) pivot_q[pivot.slot][pivot.col] <= 1'b1;
      if (start_fire) begin
        busy_q[slot_start_i.slot] <= 1'b1;
        root_out_q[slot_start_i.slot] <= 1'b0;
        passed_q[slot_start_i.slot] <= '0;
        issued_q[slot_start_i.slot] <= '0;
        res_q[slot_start_i.slot] <= '0;
        scaled_q[slot_start_i.slot] <= '0;
        written_q[slot_start_i.slot] <= '0;
        pivot_q[slot_start_i.slot] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      root_col_q[root.slot]   <= root.col;
      root_recip_q[root.slot] <= root.recip;
    end
  end

  // anything of a slot still inside the pipes
  logic [NumSlots-1:0] in_flight;
  logic [NumSlots-1:0] quiet;

  function automatic col_mask_t below(input logic [OrderW-1:0] order);
    return col_mask_t'((MaxOrder + 1)'(1) << order) - col_mask_t'(1);
  endfunction

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < ResLatency; i++) begin
      if (res_pipe_q[i].valid) in_flight[res_pipe_q[i].slot] = 1'b1;
    end
    for (int i = 0; i < ScaleLatency; i++) begin
      if (scale_pipe_q[i].valid) in_flight[scale_pipe_q[i].slot] = 1'b1;
    end
    for (int i = 0; i < PivotLatency; i++) begin
      if (pivot_pipe_q[i].valid) in_flight[pivot_pipe_q[i].slot] = 1'b1;
    end
    for (int i = 0; i < RootLatency; i++) begin
      if (root_pipe_q[i].valid) in_flight[root_pipe_q[i].slot] = 1'b1;
    end
    if (issue_valid) in_flight[issue.slot] = 1'b1;
    if (scale_valid) in_flight[scale.slot] = 1'b1;
    if (root_req_valid) in_flight[root_req.slot] = 1'b1;
    for (int slot = 0; slot < NumSlots; slot++) begin
      quiet[slot] = !in_flight[slot] && !root_out_q[slot] &&
          ((issued_q[slot] & ~written_q[slot]) == '0) &&
          ((scaled_q[slot] & ~written_q[slot]) == '0) &&
          (((scaled_q[slot] << 1) & below(order_q[slot]) & ~pivot_q[slot]) == '0);
    end
  end

  logic scale_last_col;
  assign scale_last_col = OrderW'(scale.col) + OrderW'(1) == scale.order;

  seq_issue_after_prev_col_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_factor || (issue.col == '0) || written_q[issue.slot][issue.col-IdxW'(1)]);
  seq_issue_pivot_passed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_factor || passed_q[issue.slot][issue.col]);
  seq_issue_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_factor || (busy_q[issue.slot] && !issued_q[issue.slot][issue.col] &&
                       (OrderW'(issue.col) + OrderW'(1) < order_q[issue.slot])));
  seq_scale_after_res_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scale_factor || scale_last_col || res_q[scale.slot][scale.col]);
  seq_scale_root_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scale_factor || (!root_out_q[scale.slot] && passed_q[scale.slot][scale.col] &&
                       (root_col_q[scale.slot] == scale.col) &&
                       (root_recip_q[scale.slot] == scale.recip)));
  seq_scale_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !scale_factor || (busy_q[scale.slot] && !scaled_q[scale.slot][scale.col] &&
                       (scale.order == order_q[scale.slot])));
  seq_root_no_overlap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !root_req_valid || (busy_q[root_req.slot] && !root_out_q[root_req.slot]));
  seq_done_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !slot_done_valid || (busy_q[slot_done.slot] && quiet[slot_done.slot] &&
                           (slot_done.tag == tag_q[slot_done.slot])));

  seq_done_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_done_valid && !slot_done.not_pd && (order_q[slot_done.slot] == OrderW'(MaxJobOrder)));
  seq_npd_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_done_valid && slot_done.not_pd);

endmodule
