`include "kc_assert.svh"

module kc_ring
  import kc_pkg::*;
#(
    parameter int unsigned PayloadW = CholPayloadW,
    localparam int unsigned EntryW = DescHeadW + PayloadW,
    localparam int unsigned OffsetW = $clog2(ClientStride),
    localparam int unsigned LenW = $clog2(MaxBurst)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                reg_valid_i,
    input  logic                reg_write_i,
    input  logic [ OffsetW-1:0] reg_offset_i,
    input  logic [ApbDataW-1:0] reg_wdata_i,
    input  logic                reg_priv_i,
    output logic [ApbDataW-1:0] reg_rdata_o,
    output logic                reg_error_o,

    output kc_client_cfg_t cfg_o,

    output logic             fetch_valid_o,
    output logic [AddrW-1:0] fetch_addr_o,
    output logic [ LenW-1:0] fetch_len_o,
    input  logic             fetch_take_i,
    input  logic             fetch_drop_i,

    input logic                          beat_valid_i,
    input kc_desc_check_t                beat_check_i,
    input logic           [PayloadW-1:0] beat_payload_i,
    input logic                          beat_err_i,
    input logic                          beat_last_i,

    output logic              desc_valid_o,
    output logic [EntryW-1:0] desc_o,
    input  logic              desc_pop_i,

    input logic rec_ack_valid_i,
    input logic rec_ack_err_i,
    input logic client_busy_i,
    input logic rec_pending_i,

    output logic irq_o
);

  localparam int unsigned EntryShift = $clog2(DescBytes);
  localparam int unsigned LineW = AddrW - EntryShift;
  localparam int unsigned BoundaryEntries = BurstBoundary / DescBytes;
  localparam int unsigned BoundaryW = $clog2(BoundaryEntries);
  localparam int unsigned BurstW = $clog2(MaxBurst + 1);
  localparam int unsigned QueuePtrW = $clog2(DescQueueDepth);
  localparam int unsigned QueueCountW = $clog2(DescQueueDepth + 1);
  localparam int unsigned MinRingSize = 2;
  localparam int unsigned MaxRingSize = 1 << RingIdxW;
  localparam int unsigned MaxWeight = (1 << WeightW) - 1;

  // register state
  logic enable_q, enable_d;
  logic halted_q, halted_d;
  kc_halt_e halt_cause_q, halt_cause_d;
  logic [RingIdxW-1:0] fail_index_q, fail_index_d;
  logic [LineW-1:0] ring_base_q, win_base_q, win_limit_q;
  logic [RingSizeW-1:0] ring_size_q;
  logic [RingIdxW-1:0] head_q, head_d;
  logic [RingIdxW-1:0] tail_q;
  logic [WeightW-1:0] weight_q;
  logic [EpsW-1:0] epsilon_q;
  logic [IrqW-1:0] irq_status_q, irq_enable_q;
  logic drained_q, drained_d;
  logic ring_fits_q;

  // ring positions
  logic [RingIdxW-1:0] fetch_q, fetch_d;
  logic fetch_phase_q, fetch_phase_d;
  logic [RingIdxW-1:0] disp_q, disp_d;
  logic disp_phase_q, disp_phase_d;

  // fetch bookkeeping
  logic pending_q, pending_d;
  logic inflight_q, inflight_d;
  logic [AddrW-1:0] req_addr_q;
  logic [ LenW-1:0] req_len_q;
  logic [RingIdxW-1:0] burst_start_q, burst_idx_q, burst_idx_d;
  logic burst_phase_q;
  logic [BurstW-1:0] reserved_q, reserved_d;

  // queue
  logic [EntryW-1:0] queue_q[DescQueueDepth];
  logic [EntryW-1:0] front_q, front_d;
  logic [QueuePtrW-1:0] rd_ptr_q, rd_ptr_d, wr_ptr_q, wr_ptr_d;
  logic [QueueCountW-1:0] count_q, count_d;
  logic [QueueCountW-1:0] spec_q, spec_d;

  // register access decode
  logic access_write;
  logic wr_ctrl, wr_ring_base, wr_ring_size, wr_tail, wr_win_base, wr_win_limit;
  logic wr_weight, wr_epsilon, wr_irq_status, wr_irq_enable;
  logic mapped, read_only, refused;

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    refused = 1'b0;
    reg_rdata_o = '0;
    unique case (reg_offset_i)
      RegCtrl: begin
        reg_rdata_o = ApbDataW'(enable_q);
        refused = reg_wdata_i[0] && (enable_q || !drained_q || !ring_fits_q);
      end
      RegStatus: begin
        reg_rdata_o = ApbDataW'({halt_cause_q, 1'b0, halted_q, drained_q, enable_q});
        read_only   = 1'b1;
      end
      RegRingBase: begin
        reg_rdata_o = {ring_base_q, EntryShift'(0)};
        refused = !drained_q;
      end
      RegRingSize: begin
        reg_rdata_o = ApbDataW'(ring_size_q);
        refused = !drained_q || (reg_wdata_i < ApbDataW'(MinRingSize)) ||
            (reg_wdata_i > ApbDataW'(MaxRingSize));
      end
      RegHead: begin
        reg_rdata_o = ApbDataW'(head_q);
        read_only   = 1'b1;
      end
      RegTail: begin
        reg_rdata_o = ApbDataW'(tail_q);
        refused = reg_wdata_i >= ApbDataW'(ring_size_q);
      end
      RegWinBase: begin
        reg_rdata_o = {win_base_q, EntryShift'(0)};
        refused = !reg_priv_i || !drained_q;
      end
      RegWinLimit: begin
        reg_rdata_o = {win_limit_q, EntryShift'(0)};
        refused = !reg_priv_i || !drained_q;
      end
      RegWeight: begin
        reg_rdata_o = ApbDataW'(weight_q);
        refused = !reg_priv_i || (reg_wdata_i == '0) || (reg_wdata_i > ApbDataW'(MaxWeight));
      end
      RegEpsilon: reg_rdata_o = ApbDataW'(epsilon_q);
      RegIrqStatus: reg_rdata_o = ApbDataW'(irq_status_q);
      RegIrqEnable: reg_rdata_o = ApbDataW'(irq_enable_q);
      RegFailIndex: begin
        reg_rdata_o = ApbDataW'(fail_index_q);
        read_only   = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
    reg_error_o = !mapped || (reg_write_i && (read_only || refused));
  end

  assign access_write = reg_valid_i && reg_write_i && !reg_error_o;
  assign wr_ctrl = access_write && (reg_offset_i == RegCtrl);
  assign wr_ring_base = access_write && (reg_offset_i == RegRingBase);
  assign wr_ring_size = access_write && (reg_offset_i == RegRingSize);
  assign wr_tail = access_write && (reg_offset_i == RegTail);
  assign wr_win_base = access_write && (reg_offset_i == RegWinBase);
  assign wr_win_limit = access_write && (reg_offset_i == RegWinLimit);
  assign wr_weight = access_write && (reg_offset_i == RegWeight);
  assign wr_epsilon = access_write && (reg_offset_i == RegEpsilon);
  assign wr_irq_status = access_write && (reg_offset_i == RegIrqStatus);
  assign wr_irq_enable = access_write && (reg_offset_i == RegIrqEnable);

  // events of this cycle
  logic ring_reset, enable_set, disable_write;
  logic check_valid, check_err, check_last;
  logic halt_fetch, halt_record, halt_now, stop;
  logic pop, push, commit, prepare;

  assign ring_reset = wr_ring_base || wr_ring_size;
  assign enable_set = wr_ctrl && reg_wdata_i[0];
  assign disable_write = wr_ctrl && !reg_wdata_i[0] && enable_q;
  assign halt_fetch = check_valid && check_err && enable_q;
  assign halt_record = rec_ack_valid_i && rec_ack_err_i && !halted_q && !halt_fetch;
  assign halt_now = halt_fetch || halt_record;
  assign stop = disable_write || (halt_now && enable_q);
  assign pop = desc_pop_i && desc_valid_o;

  // parse stage register
  logic parse_valid_q, parse_err_q, parse_last_q;
  kc_desc_check_t parse_check_q;
  logic [PayloadW-1:0] parse_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_valid_q <= 1'b0;
      parse_err_q   <= 1'b0;
      parse_last_q  <= 1'b0;
    end else begin
      parse_valid_q <= beat_valid_i;
      parse_err_q   <= beat_err_i;
      parse_last_q  <= beat_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      parse_check_q   <= beat_check_i;
      parse_payload_q <= beat_payload_i;
    end
  end

  // window check stage
  logic [AddrW-1:0] win_base_addr, win_limit_addr;
  logic [NumRanges-1:0] range_inside;
  kc_status_e check_status;
  logic [EntryW-1:0] check_entry;

  assign win_base_addr = {win_base_q, EntryShift'(0)};
  assign win_limit_addr = {win_limit_q, EntryShift'(0)};
  assign check_valid = parse_valid_q;
  assign check_err = parse_err_q;
  assign check_last = parse_last_q;

  for (genvar r = 0; r < NumRanges; r++) begin : gen_range
    assign range_inside[r] = !parse_check_q.range[r].check || in_window(
        parse_check_q.range[r].addr, parse_check_q.range[r].bytes, win_base_addr, win_limit_addr
    );
  end

  always_comb begin
    if (parse_check_q.bad) begin
      check_status = StBadDesc;
    end else if (!(&range_inside)) begin
      check_status = StWindowErr;
    end else begin
      check_status = StDone;
    end
  end

  assign check_entry = {check_status, burst_idx_q, burst_phase_q, parse_payload_q};

  assign push = check_valid && !check_err && enable_q && !stop;
  assign commit = check_valid && check_last && push;

  // fetch decision
  logic [RingSizeW-1:0] span;
  logic [BurstW-1:0] span_room, free_room, boundary_room, burst;
  logic [QueueCountW-1:0] queue_free;
  logic [BoundaryW-1:0] boundary_idx;
  logic [RingSizeW-1:0] fetch_end;
  logic fetch_wraps;

  always_comb begin
    if (tail_q > fetch_q) begin
      span = RingSizeW'(tail_q) - RingSizeW'(fetch_q);
    end else begin
      span = ring_size_q - RingSizeW'(fetch_q);
    end
    span_room = (span > RingSizeW'(MaxBurst)) ? BurstW'(MaxBurst) : BurstW'(span);
    queue_free = QueueCountW'(DescQueueDepth) - count_q;
    free_room = (queue_free > QueueCountW'(MaxBurst)) ? BurstW'(MaxBurst) : BurstW'(queue_free);
    boundary_idx = ring_base_q[BoundaryW-1:0] + fetch_q[BoundaryW-1:0];
    boundary_room = BurstW'(BoundaryEntries) - BurstW'(boundary_idx);
    burst = span_room;
    if (free_room < burst) burst = free_room;
    if (boundary_room < burst) burst = boundary_room;
    fetch_end   = RingSizeW'(fetch_q) + RingSizeW'(burst);
    fetch_wraps = (fetch_end == ring_size_q);
  end

  assign prepare = enable_q && !pending_q && !inflight_q && !stop && (tail_q != fetch_q) &&
      (queue_free >= QueueCountW'(DescRefillFree));

  // positions and fetch state
  always_comb begin
    fetch_d = fetch_q;
    fetch_phase_d = fetch_phase_q;
    disp_d = disp_q;
    disp_phase_d = disp_phase_q;
    head_d = head_q;
    pending_d = pending_q;
    inflight_d = inflight_q;
    burst_idx_d = burst_idx_q;
    reserved_d = reserved_q;

    if (prepare) begin
      pending_d = 1'b1;
      reserved_d = burst;
      fetch_d = fetch_wraps ? '0 : RingIdxW'(fetch_end);
      fetch_phase_d = fetch_phase_q ^ fetch_wraps;
      burst_idx_d = fetch_q;
    end

    if (fetch_take_i) begin
      pending_d  = 1'b0;
      inflight_d = 1'b1;
    end

    // a taken request that was withdrawn before it reached the bus returns no beats
    if (fetch_drop_i) inflight_d = 1'b0;

    if (check_valid) begin
      reserved_d  = reserved_q - BurstW'(1);
      burst_idx_d = burst_idx_q + RingIdxW'(1);
      if (check_last) inflight_d = 1'b0;
    end

    if (pop) begin
      if (RingSizeW'(disp_q) + RingSizeW'(1) == ring_size_q) begin
        disp_d = '0;
        disp_phase_d = !disp_phase_q;
      end else begin
        disp_d = disp_q + RingIdxW'(1);
      end
    end

    if (rec_ack_valid_i) begin
      head_d = (RingSizeW'(head_q) + RingSizeW'(1) == ring_size_q) ? '0 : head_q + RingIdxW'(1);
    end

    // a request not yet taken is withdrawn and fetching resumes at the first entry not dispatched
    if (stop) begin
      if (!fetch_take_i) pending_d = 1'b0;
      fetch_d = disp_d;
      fetch_phase_d = disp_phase_d;
    end

    if (ring_reset) begin
      fetch_d = '0;
      fetch_phase_d = 1'b1;
      disp_d = '0;
      disp_phase_d = 1'b1;
      head_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= '0;
      fetch_phase_q <= 1'b1;
      disp_q <= '0;
      disp_phase_q <= 1'b1;
      head_q <= '0;
      pending_q <= 1'b0;
      inflight_q <= 1'b0;
      burst_idx_q <= '0;
      burst_phase_q <= 1'b1;
      burst_start_q <= '0;
      reserved_q <= '0;
      req_addr_q <= '0;
      req_len_q <= '0;
    end else begin
      fetch_q <= fetch_d;
      fetch_phase_q <= fetch_phase_d;
      disp_q <= disp_d;
      disp_phase_q <= disp_phase_d;
      head_q <= head_d;
      pending_q <= pending_d;
      inflight_q <= inflight_d;
      burst_idx_q <= burst_idx_d;
      reserved_q <= reserved_d;
      if (prepare) begin
        burst_phase_q <= fetch_phase_q;
        burst_start_q <= fetch_q;
        req_addr_q <= {ring_base_q + LineW'(fetch_q), EntryShift'(0)};
        req_len_q <= LenW'(burst - BurstW'(1));
      end
    end
  end

  assign fetch_valid_o = pending_q;
  assign fetch_addr_o  = req_addr_q;
  assign fetch_len_o   = req_len_q;

  // prefetch queue, entries of a burst become visible on its last beat
  always_comb begin
    rd_ptr_d = pop ? rd_ptr_q + QueuePtrW'(1) : rd_ptr_q;
    wr_ptr_d = push ? wr_ptr_q + QueuePtrW'(1) : wr_ptr_q;
    count_d  = count_q - QueueCountW'(pop);
    spec_d   = spec_q + QueueCountW'(push);
    if (commit) begin
      count_d = count_d + spec_d;
      spec_d  = '0;
    end
    if (stop) begin
      wr_ptr_d = rd_ptr_d;
      count_d  = '0;
      spec_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      spec_q   <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
      spec_q   <= spec_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[wr_ptr_q] <= check_entry;
  end

  // registered head
  // The scheduler writes the head straight into its tag tables, so the head is taken
  // from a flop and not through the queue's read mux. A push to the new head slot is
  // forwarded.
  always_comb begin
    front_d = pop ? queue_q[rd_ptr_q+QueuePtrW'(1)] : queue_q[rd_ptr_q];
    if (push && (wr_ptr_q == rd_ptr_d)) front_d = check_entry;
  end

  always_ff @(posedge clk_i) begin
    front_q <= front_d;
  end

  assign desc_valid_o = (count_q != '0);
  assign desc_o = front_q;

  // control, halt and drain
  always_comb begin
    enable_d = enable_q;
    halted_d = halted_q;
    halt_cause_d = halt_cause_q;
    fail_index_d = fail_index_q;

    if (wr_ctrl) enable_d = reg_wdata_i[0];

    // enabling again after a halt resumes fetching, so the halt state is cleared with it
    if (enable_set) begin
      halted_d = 1'b0;
      halt_cause_d = HaltNone;
    end

    if (halt_fetch) begin
      enable_d = 1'b0;
      halted_d = 1'b1;
      halt_cause_d = HaltFetchErr;
      fail_index_d = burst_start_q;
    end else if (halt_record) begin
      enable_d = 1'b0;
      halted_d = 1'b1;
      halt_cause_d = HaltRecordErr;
      fail_index_d = head_q;
    end

    if (ring_reset) begin
      halted_d = 1'b0;
      halt_cause_d = HaltNone;
      fail_index_d = '0;
    end
  end

  // head equal to the dispatch position covers the gap before the scheduler reports the tag
  assign drained_d = !enable_d && !pending_d && !inflight_d && !client_busy_i &&
      !rec_pending_i && (head_d == disp_d);

  // interrupts, a hardware set wins over a clear in the same cycle
  logic [IrqW-1:0] irq_set, irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IrqDoneBit] = rec_ack_valid_i;
    irq_set[IrqErrorBit] = halt_now;
    irq_set[IrqDrainedBit] = drained_d && !drained_q;
    irq_clear = wr_irq_status ? reg_wdata_i[IrqW-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      halted_q <= 1'b0;
      halt_cause_q <= HaltNone;
      fail_index_q <= '0;
      drained_q <= 1'b1;
      ring_base_q <= '0;
      ring_size_q <= '0;
      tail_q <= '0;
      win_base_q <= '0;
      win_limit_q <= '0;
      weight_q <= WeightW'(1);
      epsilon_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      ring_fits_q <= 1'b0;
    end else begin
      enable_q <= enable_d;
      halted_q <= halted_d;
      halt_cause_q <= halt_cause_d;
      fail_index_q <= fail_index_d;
      drained_q <= drained_d;
      if (wr_ring_base) ring_base_q <= reg_wdata_i[AddrW-1:EntryShift];
      if (wr_ring_size) ring_size_q <= reg_wdata_i[RingSizeW-1:0];
      if (ring_reset) begin
        tail_q <= '0;
      end else if (wr_tail) begin
        tail_q <= reg_wdata_i[RingIdxW-1:0];
      end
      if (wr_win_base) win_base_q <= reg_wdata_i[AddrW-1:EntryShift];
      if (wr_win_limit) win_limit_q <= reg_wdata_i[AddrW-1:EntryShift];
      if (wr_weight) weight_q <= reg_wdata_i[WeightW-1:0];
      if (wr_epsilon) epsilon_q <= reg_wdata_i[EpsW-1:0];
      if (wr_irq_enable) irq_enable_q <= reg_wdata_i[IrqW-1:0];
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      // a registered check is enough because the ring and window change only while drained
      // and APB accesses are at least two cycles apart
      ring_fits_q <= (ring_base_q >= win_base_q) &&
          ({1'b0, ring_base_q} + (LineW + 1)'(ring_size_q) <= {1'b0, win_limit_q});
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // settings for the other units
  always_comb begin
    cfg_o.enable = enable_q;
    cfg_o.halted = halted_q;
    cfg_o.ring_base = {ring_base_q, EntryShift'(0)};
    cfg_o.win_base = win_base_addr;
    cfg_o.win_limit = win_limit_addr;
    cfg_o.weight = weight_q;
    cfg_o.epsilon = epsilon_q;
  end

  // assertions
  `KC_ASSERT(ring_queue_bound_a, (32'(count_q) + 32'(spec_q) + 32'(reserved_q)) <= DescQueueDepth)
  `KC_ASSERT(ring_beat_reserved_a, check_valid |-> (reserved_q != '0) && inflight_q)
  `KC_ASSERT(ring_beat_expected_a, beat_valid_i |-> inflight_q)
  `KC_ASSERT(ring_last_reserved_a, check_valid && check_last |-> reserved_q == BurstW'(1))
  `KC_ASSERT(ring_pop_valid_a, desc_pop_i |-> desc_valid_o)
  `KC_ASSERT(ring_front_a, desc_valid_o |-> desc_o == queue_q[rd_ptr_q])
  `KC_ASSERT(ring_head_behind_disp_a, rec_ack_valid_i |-> head_q != disp_q)
  `KC_ASSERT(ring_one_fetch_a, prepare |-> !pending_q && !inflight_q)
  `KC_ASSERT(ring_take_pending_a, fetch_take_i |-> pending_q)
  `KC_ASSERT(ring_drop_stopped_a, fetch_drop_i |-> inflight_q && !enable_q && !pending_q)
  `KC_ASSERT(ring_drop_no_beat_a, fetch_drop_i |-> !beat_valid_i && !check_valid)
  `KC_ASSERT(ring_fetch_held_a, pending_q && !fetch_take_i && !stop |=> pending_q)
  `KC_ASSERT(ring_fetch_addr_stable_a, pending_q |=> $stable(fetch_addr_o))
  `KC_ASSERT(ring_fetch_len_stable_a, pending_q |=> $stable(fetch_len_o))
  `KC_ASSERT(ring_weight_range_a, weight_q != '0)
  `KC_ASSERT(ring_enabled_not_halted_a, enable_q |-> !halted_q)
  `KC_ASSERT(ring_drained_idle_a, drained_q |-> !enable_q && !pending_q && !inflight_q)
  `KC_ASSERT_KNOWN(ring_desc_valid_known_a, desc_valid_o)
  `KC_ASSERT_KNOWN(ring_irq_known_a, irq_o)
  `KC_COVER(ring_queue_full_c, count_q == QueueCountW'(DescQueueDepth))
  `KC_COVER(ring_stop_inflight_c, stop && inflight_q)
  `KC_COVER(ring_fetch_dropped_c, fetch_drop_i)
  `KC_COVER(ring_halt_fetch_c, halt_fetch)
  `KC_COVER(ring_halt_record_c, halt_record)
  `KC_COVER(ring_pop_on_disable_c, pop && disable_write)

endmodule
