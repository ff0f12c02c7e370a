`include "kc_assert.svh"

module kc_qr_sched_rec
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          dispatch_valid_i,
    input  logic            [ClientW-1:0] dispatch_client_i,
    input  logic            [ QrTagW-1:0] dispatch_tag_i,
    input  kc_qr_job_desc_t               dispatch_desc_i,
    input  logic                          job_end_valid_i,
    // the issue count goes to the deficits
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_job_end_t                job_end_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [ QrTagW-1:0] job_end_tag_i,
    input  logic                          wr_done_valid_i,
    input  kc_qr_wr_done_t                wr_done_i,
    output logic                          rec_req_valid_o,
    output kc_qr_rec_req_t                rec_req_o,
    input  logic                          rec_req_ready_i,
    input  logic                          rec_ack_valid_i,
    input  kc_rec_ack_t                   rec_ack_i,
    output logic                          release_valid_o,
    output logic            [ QrTagW-1:0] release_tag_o
);

  localparam int unsigned OrderCountW = $clog2(QrMaxTagsPerClient + 1);
  localparam int unsigned RecOpenW = $clog2(QrRecLimit + 1);
  localparam int unsigned FailColW = $bits(job_end_i.fail_col);
  localparam int unsigned RecFailColW = $bits(rec_req_o.word0.fail_col);

  // what a finished job returns, zero for a read error
  typedef struct packed {
    kc_status_e status;
    logic [FailColW-1:0] fail_col;
    logic sat;
    logic signed [QrRecExpW-1:0] r_exp;
    logic signed [QrRecExpW-1:0] x_exp;
    logic [QrOutW-1:0] residual;
  } result_t;

  // progress of the job on each tag
  typedef struct packed {
    logic early;
    logic ended;
    logic needs_write;
    logic written;
    logic write_err;
  } progress_t;

  // what the record keeps from the descriptor
  typedef struct packed {
    logic [RingIdxW-1:0] ring_idx;
    logic phase;
    logic [UserTagW-1:0] user_tag;
    kc_status_e pre_status;
  } origin_t;

  progress_t [QrNumTags-1:0] progress_q;
  progress_t [QrNumTags-1:0] progress_d;
  origin_t [QrNumTags-1:0] origin_q;
  result_t [QrNumTags-1:0] result_q;
  logic [QrNumTags-1:0] complete;
  origin_t origin;

  result_t end_result;

  always_comb begin
    end_result = '0;
    if (!job_end_i.rd_err) begin
      end_result.status = job_end_i.rank_def ? StNotPd : StDone;
      end_result.fail_col = job_end_i.rank_def ? job_end_i.fail_col : '0;
      end_result.sat = job_end_i.sat;
      end_result.r_exp = job_end_i.r_exp;
      end_result.x_exp = job_end_i.x_exp;
      end_result.residual = job_end_i.residual;
    end else begin
      end_result.status = StReadErr;
    end
  end

  // a job is complete once it ended and, if it wrote data, its writes have finished
  always_comb begin
    for (int t = 0; t < QrNumTags; t++) begin
      progress_d[t] = progress_q[t];
      if (dispatch_valid_i && (dispatch_tag_i == QrTagW'(t))) begin
        progress_d[t] = '0;
        progress_d[t].early = (dispatch_desc_i.pre_status != StDone);
      end
      if (job_end_valid_i && (job_end_tag_i == QrTagW'(t))) begin
        progress_d[t].ended = 1'b1;
        progress_d[t].needs_write = !job_end_i.rd_err;
      end
      if (wr_done_valid_i && (wr_done_i.tag == QrTagW'(t))) begin
        progress_d[t].written   = 1'b1;
        progress_d[t].write_err = wr_done_i.wr_err;
      end
      complete[t] = progress_q[t].early ||
          (progress_q[t].ended && (!progress_q[t].needs_write || progress_q[t].written));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_q <= '0;
    end else begin
      progress_q <= progress_d;
    end
  end

  assign origin = '{
          ring_idx: dispatch_desc_i.ring_idx,
          phase: dispatch_desc_i.phase,
          user_tag: dispatch_desc_i.user_tag,
          pre_status: dispatch_desc_i.pre_status
      };

  always_ff @(posedge clk_i) begin
    if (dispatch_valid_i) origin_q[dispatch_tag_i] <= origin;
    if (job_end_valid_i) result_q[job_end_tag_i] <= end_result;
  end

  // ring order per client
  logic [NumClients-1:0] order_push;
  logic [NumClients-1:0] order_push_ready;
  logic [NumClients-1:0] order_valid;
  logic [NumClients-1:0] order_pop;
  logic [NumClients-1:0][QrTagW-1:0] order_head;
  logic [NumClients-1:0][OrderCountW-1:0] order_count;

  for (genvar c = 0; c < NumClients; c++) begin : g_order
    assign order_push[c] = dispatch_valid_i && (dispatch_client_i == ClientW'(c));

    kc_fifo #(
        .Width(QrTagW),
        .Depth(QrMaxTagsPerClient)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(order_push[c]),
        .push_ready_o(order_push_ready[c]),
        .push_data_i (dispatch_tag_i),
        .pop_valid_o (order_valid[c]),
        .pop_ready_i (order_pop[c]),
        .pop_data_o  (order_head[c]),
        .count_o     (order_count[c])
    );
  end

  // The record is built in two steps, a choice of head and then the table read, because
  // the head, completion and round-robin muxes and the field mux do not fit one cycle.
  logic chosen_valid_q;
  logic [ClientW-1:0] chosen_client_q;
  logic [QrTagW-1:0] chosen_tag_q;
  logic rec_valid_q;
  kc_qr_rec_req_t rec_q;
  logic [QrTagW-1:0] rec_tag_q;

  logic [NumClients-1:0] head_done;
  logic [NumClients-1:0] rec_room;
  logic [NumClients-1:0] head_ready;
  logic advance;
  logic choose;
  logic [ClientW-1:0] pick;
  kc_qr_rec_req_t record;

  logic [NumClients-1:0][RecOpenW-1:0] rec_open_q;
  logic [NumClients-1:0][RecOpenW:0] rec_load;

  // open records, as the write unit counts them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_open_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        rec_open_q[c] <= rec_open_q[c] +
            RecOpenW'(release_valid_o && (rec_q.client == ClientW'(c))) -
            RecOpenW'(rec_ack_valid_i && (rec_ack_i.client == ClientW'(c)));
      end
    end
  end

  // A head is taken only while its client's open records, with the ones in both stages here, stay
  // below the limit. The write unit then never refuses a record, and a client whose responses are
  // held cannot park a record in the stages and block the other clients.
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      rec_load[c] = (RecOpenW + 1)'(rec_open_q[c]) +
          (RecOpenW + 1)'(chosen_valid_q && (chosen_client_q == ClientW'(c))) +
          (RecOpenW + 1)'(rec_valid_q && (rec_q.client == ClientW'(c)));
      rec_room[c] = rec_load[c] < (RecOpenW + 1)'(QrRecLimit);
    end
  end

  // head choice
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      head_done[c] = order_valid[c] && complete[order_head[c]];
    end
    head_ready = head_done & rec_room;
    advance = chosen_valid_q && (!rec_valid_q || rec_req_ready_i);
    choose = (head_ready != '0) && (!chosen_valid_q || advance);
  end

  kc_qr_sched_rr u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(head_ready),
      .advance_i(choose),
      .pick_o   (pick)
  );

  always_comb begin
    order_pop = '0;
    order_pop[pick] = choose;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_valid_q <= 1'b0;
    end else if (choose) begin
      chosen_valid_q <= 1'b1;
    end else if (advance) begin
      chosen_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (choose) begin
      chosen_client_q <= pick;
      chosen_tag_q <= order_head[pick];
    end
  end

  // record words
  always_comb begin
    result_t result;
    logic ran;

    ran = !progress_q[chosen_tag_q].early;
    result = ran ? result_q[chosen_tag_q] : '0;

    record = '0;
    record.client = chosen_client_q;
    record.ring_idx = origin_q[chosen_tag_q].ring_idx;
    record.word0.phase = origin_q[chosen_tag_q].phase;
    record.word0.sat = result.sat;
    record.word0.fail_col = RecFailColW'(result.fail_col);
    record.word0.r_exp = result.r_exp;
    record.word0.x_exp = result.x_exp;
    record.word1.residual = result.residual;
    record.word1.user_tag = origin_q[chosen_tag_q].user_tag;
    if (!ran) begin
      record.word0.status = origin_q[chosen_tag_q].pre_status;
    end else if (progress_q[chosen_tag_q].write_err && (result.status != StReadErr)) begin
      record.word0.status = StWriteErr;
    end else begin
      record.word0.status = result.status;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (advance) begin
      rec_valid_q <= 1'b1;
    end else if (rec_req_ready_i) begin
      rec_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      rec_q <= record;
      rec_tag_q <= chosen_tag_q;
    end
  end

  assign rec_req_valid_o = rec_valid_q;
  assign rec_req_o = rec_q;
  assign release_valid_o = rec_valid_q && rec_req_ready_i;
  assign release_tag_o = rec_tag_q;

  // read only by assertions, or by the other units
  logic unused;
  assign unused = ^{
    order_push_ready,
    order_count,
    dispatch_desc_i.opcode,
    dispatch_desc_i.rows,
    dispatch_desc_i.cols,
    dispatch_desc_i.a_addr,
    dispatch_desc_i.r_addr,
    dispatch_desc_i.x_addr,
    job_end_i.slot
  };

`ifndef SYNTHESIS
  typedef enum logic [1:0] {
    TagIdle,
    TagQueued,
    TagChosen,
    TagRecording
  } tag_state_e;

  tag_state_e [QrNumTags-1:0] tag_state_q;
  logic [QrNumTags-1:0][ClientW-1:0] tag_client_q;
  logic [QrNumTags-1:0] tag_solve_q;
  logic [NumClients-1:0][OrderCountW-1:0] queued_count;

  // every job walks idle, queued, recording and back to idle exactly once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_state_q <= {QrNumTags{TagIdle}};
    end else begin
      if (release_valid_o) tag_state_q[rec_tag_q] <= TagIdle;
      if (advance) tag_state_q[chosen_tag_q] <= TagRecording;
      if (choose) tag_state_q[order_head[pick]] <= TagChosen;
      if (dispatch_valid_i) begin
        tag_state_q[dispatch_tag_i]  <= TagQueued;
        tag_client_q[dispatch_tag_i] <= dispatch_client_i;
        tag_solve_q[dispatch_tag_i]  <= (dispatch_desc_i.opcode == QrOpSolve);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      queued_count[c] = '0;
      for (int t = 0; t < QrNumTags; t++) begin
        if ((tag_state_q[t] == TagQueued) && (tag_client_q[t] == ClientW'(c))) begin
          queued_count[c] = queued_count[c] + OrderCountW'(1);
        end
      end
    end
  end

  // tag ownership
  `KC_ASSERT(rec_dispatch_idle_a, dispatch_valid_i |-> tag_state_q[dispatch_tag_i] == TagIdle)
  `KC_ASSERT(rec_choose_queued_a, choose |-> tag_state_q[order_head[pick]] == TagQueued)
  `KC_ASSERT(rec_advance_chosen_a, advance |-> tag_state_q[chosen_tag_q] == TagChosen)
  `KC_ASSERT(rec_release_recording_a, release_valid_o |-> tag_state_q[rec_tag_q] == TagRecording)
  `KC_ASSERT(rec_release_client_a, release_valid_o |-> tag_client_q[rec_tag_q] == rec_q.client)
  `KC_ASSERT(rec_order_room_a, dispatch_valid_i |-> order_push_ready[dispatch_client_i])
  for (genvar c = 0; c < NumClients; c++) begin : g_count
    `KC_ASSERT(rec_queue_count_a, queued_count[c] == order_count[c])
  end

  // events from other units
  `KC_ASSERT(
      rec_end_running_a,
      job_end_valid_i |-> tag_state_q[job_end_tag_i] == TagQueued && !progress_q[job_end_tag_i].early && !progress_q[job_end_tag_i].ended)
  `KC_ASSERT(rec_end_writes_a,
             job_end_valid_i && progress_q[job_end_tag_i].written |-> !job_end_i.rd_err)
  `KC_ASSERT(
      rec_end_x_exp_a,
      job_end_valid_i && (!tag_solve_q[job_end_tag_i] || job_end_i.rank_def) |-> job_end_i.x_exp == '0)
  `KC_ASSERT(
      rec_wr_done_running_a,
      wr_done_valid_i |-> tag_state_q[wr_done_i.tag] == TagQueued && !progress_q[wr_done_i.tag].early && !progress_q[wr_done_i.tag].written && (!progress_q[wr_done_i.tag].ended || progress_q[wr_done_i.tag].needs_write))

  // records
  `KC_ASSERT(rec_complete_a, rec_req_valid_o |-> complete[rec_tag_q])
  `KC_ASSERT(rec_chosen_complete_a, chosen_valid_q |-> complete[chosen_tag_q])
  `KC_ASSERT(rec_hold_a, rec_req_valid_o && !rec_req_ready_i |=> rec_req_valid_o && $stable
                         (rec_req_o))
  `KC_ASSERT_KNOWN(rec_valid_known_a, rec_req_valid_o)
  `KC_ASSERT_KNOWN(rec_ack_valid_known_a, rec_ack_valid_i)
  `KC_ASSERT(rec_ack_known_a, rec_ack_valid_i |-> !$isunknown(rec_ack_i))
  `KC_ASSERT(rec_known_a, rec_req_valid_o |-> !$isunknown(rec_req_o))
  `KC_ASSERT(rec_pop_onehot_a, $onehot0(order_pop))

  // open records
  `KC_ASSERT(rec_offer_room_a, rec_req_valid_o |-> rec_open_q[rec_q.client] < RecOpenW'(QrRecLimit))
  `KC_ASSERT(rec_ack_owed_a, rec_ack_valid_i |-> rec_open_q[rec_ack_i.client] != '0)
  for (genvar c = 0; c < NumClients; c++) begin : g_room
    `KC_ASSERT(rec_load_limit_a, rec_load[c] <= (RecOpenW + 1)'(QrRecLimit))
  end
`endif

  `KC_COVER(rec_write_before_end_c, job_end_valid_i && progress_q[job_end_tag_i].written)
  `KC_COVER(rec_write_with_end_c,
            job_end_valid_i && wr_done_valid_i && (wr_done_i.tag == job_end_tag_i))
  `KC_COVER(rec_wait_c, rec_req_valid_o && !rec_req_ready_i && chosen_valid_q && (head_done != '0))
  `KC_COVER(rec_back_to_back_c, release_valid_o && advance && choose)
  `KC_COVER(rec_write_err_c, advance && (record.word0.status == StWriteErr))
  `KC_COVER(rec_early_c, advance && progress_q[chosen_tag_q].early)
  `KC_COVER(rec_heads_race_c, $countones(head_done) > 1)
  `KC_COVER(rec_limit_c, rec_load[0] == (RecOpenW + 1)'(QrRecLimit))
  `KC_COVER(rec_other_at_limit_c, choose && ((head_done & ~rec_room) != '0))

endmodule
