module kc_seq_arb_formal
  import kc_pkg::*;
#(
    parameter bit LoneFirst = 1'b0,
    parameter bit OldestInClient = 1'b0,
    parameter int unsigned AgeLimit = IssueAgeLimit,
    parameter bit ChargeAll = 1'b0,
    parameter int unsigned ActiveSlots = NumSlots,
    parameter int unsigned Bound = AgeLimit + ActiveSlots,
    localparam int unsigned WaitW = $clog2(Bound + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [  NumSlots-1:0]              cand_i,
    input logic [  NumSlots-1:0][ClientW-1:0] client_i,
    input logic [NumClients-1:0][WeightW-1:0] weight_i,
    input logic [  NumSlots-1:0]              lone_i,
    input logic [  NumSlots-1:0][  SlotW-1:0] rank_i
);

  logic grant_valid;
  logic [SlotW-1:0] grant_slot;
  logic [NumSlots-1:0][NumSlots-1:0] ahead;

  // any strict order of the slots, free in every cycle, with ties in rank broken by slot
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int other = 0; other < NumSlots; other++) begin
        ahead[slot][other] = (rank_i[slot] < rank_i[other]) ||
            ((rank_i[slot] == rank_i[other]) && (slot < other));
      end
    end
  end

  kc_seq_arb #(
      .LoneFirst     (LoneFirst),
      .OldestInClient(OldestInClient),
      .AgeLimit      (AgeLimit),
      .ChargeAll     (ChargeAll)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (cand_i),
      .client_i     (client_i),
      .weight_i     (weight_i),
      .lone_i       (lone_i),
      .ahead_i      (ahead),
      .grant_valid_o(grant_valid),
      .grant_slot_o (grant_slot)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // a candidate stays one, with the same client, until it is granted
  logic [NumSlots-1:0] granted, pending_q;
  logic [NumSlots-1:0][ClientW-1:0] client_q;
  logic [NumSlots-1:0][  WaitW-1:0] wait_q;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      granted[slot] = grant_valid && (grant_slot == SlotW'(slot));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      wait_q <= '0;
    end else begin
      pending_q <= cand_i & ~granted;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (!cand_i[slot] || granted[slot]) wait_q[slot] <= '0;
        else if (wait_q[slot] != WaitW'(Bound)) wait_q[slot] <= wait_q[slot] + WaitW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) client_q <= client_i;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (slot >= ActiveSlots) assume (!cand_i[slot]);
      if (rst_ni && pending_q[slot]) begin
        assume (cand_i[slot]);
        assume (client_i[slot] == client_q[slot]);
      end
    end
  end

  // age order of the waiting slots, read from the arbiter
  localparam int unsigned Limit = AgeLimit;
  localparam int unsigned RankW = $clog2(NumSlots + 1);
  localparam int unsigned AgeW = $clog2(AgeLimit + 1);

  logic [NumSlots-1:0] waiting, aged, overdue, order_ok, rank_ok;
  logic [NumSlots-1:0][RankW-1:0] older_count;
  logic aged_any, grant_oldest;

  always_comb begin
    waiting = dut.waiting_q & cand_i;
    for (int slot = 0; slot < NumSlots; slot++) begin
      aged[slot] = waiting[slot] && (dut.age_q[slot] == AgeW'(Limit));
      overdue[slot] = (wait_q[slot] == WaitW'(Bound));
      older_count[slot] = '0;
      order_ok[slot] = (wait_q[slot] >= WaitW'(Limit)) ?
          (dut.age_q[slot] == AgeW'(Limit)) :
          (WaitW'(dut.age_q[slot]) == wait_q[slot]);
      for (int other = 0; other < NumSlots; other++) begin
        if (other != slot && waiting[slot] && waiting[other]) begin
          if (dut.older_q[slot][other] == dut.older_q[other][slot]) order_ok[slot] = 1'b0;
          if (dut.older_q[other][slot] && (dut.age_q[other] < dut.age_q[slot]))
            order_ok[slot] = 1'b0;
          for (int third = 0; third < NumSlots; third++) begin
            if (third != slot && third != other && waiting[third] && dut.older_q[slot][other] &&
                dut.older_q[other][third] && !dut.older_q[slot][third]) begin
              order_ok[slot] = 1'b0;
            end
          end
          older_count[slot] = older_count[slot] + RankW'(dut.older_q[other][slot]);
        end
      end
      rank_ok[slot] = !waiting[slot] || (wait_q[slot] < WaitW'(Limit)) ||
          ((wait_q[slot] - WaitW'(Limit)) + WaitW'(older_count[slot]) < WaitW'(ActiveSlots));
    end
    aged_any = aged != '0;
    grant_oldest = grant_valid && aged[grant_slot] && (older_count[grant_slot] == '0);
  end

  arb_grant_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid == (cand_i != '0));
  arb_grant_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_valid || cand_i[grant_slot]);
  arb_age_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok == '1);
  arb_aged_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aged_any || grant_oldest);
  arb_rank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_ok == '1);
  // the harness and the arbiter agree on who waits
  logic [NumSlots-1:0] wait_ok;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      wait_ok[slot] = (pending_q[slot] == dut.waiting_q[slot]) &&
          (pending_q[slot] == (wait_q[slot] != '0));
    end
  end

  arb_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_ok == '1);
  arb_grant_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overdue == '0);

  // qr rules below the age rule
  logic lone_ok, ring_ok;

  always_comb begin
    lone_ok = !LoneFirst || aged_any || ((cand_i & lone_i) == '0) || lone_i[grant_slot];
    ring_ok = 1'b1;
    if (OldestInClient && grant_valid && !aged_any && (!LoneFirst || ((cand_i & lone_i) == '0))) begin
      for (int other = 0; other < NumSlots; other++) begin
        if (cand_i[other] && (client_i[other] == client_i[grant_slot]) && ahead[other][grant_slot])
          ring_ok = 1'b0;
      end
    end
  end

  arb_lone_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lone_ok);
  arb_ring_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_ok);

endmodule
