`include "kc_assert.svh"

module kc_qr_sched_drr
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [NumClients-1:0][  WeightW-1:0] weight_i,
    input  logic [NumClients-1:0]                work_i,
    input  logic [NumClients-1:0]                holding_i,
    input  logic [NumClients-1:0]                ready_i,
    input  logic [NumClients-1:0]                urgent_i,
    input  logic [NumClients-1:0]                within_share_i,
    input  logic [NumClients-1:0]                refused_i,
    input  logic                                 used_valid_i,
    input  logic [NumClients-1:0][QrIssuedW-1:0] used_i,
    output logic                                 grant_valid_o,
    output logic [   ClientW-1:0]                grant_client_o
);

  // A client's credit is capped at two quanta, so one that could not use its issue cycles
  // catches up by at most one round. Its debt is bounded by what its slots can still issue.
  localparam int unsigned MaxQuantum = ((1 << WeightW) - 1) << QrQuantumShift;
  localparam int unsigned CreditLimit = 2 * MaxQuantum;
  localparam int unsigned DebtBound = CreditLimit + NumSlots * QrMaxJobIssues;
  localparam int unsigned DeficitW = $clog2(DebtBound + 1) + 1;

  typedef logic signed [DeficitW-1:0] deficit_t;

  localparam deficit_t DebtLimit = -deficit_t'(DebtBound);

  deficit_t [NumClients-1:0] deficit_q;
  deficit_t [NumClients-1:0] deficit_d;

  logic [NumClients-1:0] active;
  logic [NumClients-1:0] in_credit;
  logic [NumClients-1:0] preferred;
  logic [NumClients-1:0] granted;
  logic [NumClients-1:0] pool;
  logic refill;

  // weights and quanta
  logic [NumClients-1:0][WeightW-1:0] weight;
  deficit_t [NumClients-1:0] quantum;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      // a weight of 0 is never written, and counts as 1 to keep every client moving
      weight[c]  = (weight_i[c] == '0) ? WeightW'(1) : weight_i[c];
      quantum[c] = deficit_t'({weight[c], QrQuantumShift'(0)});
    end
  end

  // clients in credit within their slot share go first, then the rest in credit
  always_comb begin
    for (int c = 0; c < NumClients; c++) in_credit[c] = ready_i[c] && (deficit_q[c] > 0);
    active = work_i | holding_i;
    preferred = in_credit & within_share_i;
    if (urgent_i != '0) pool = urgent_i;
    else if (preferred != '0) pool = preferred;
    else pool = in_credit;
    grant_valid_o = (pool != '0);
    refill = (ready_i != '0) && !grant_valid_o;
  end

  kc_qr_sched_rr u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pool),
      .advance_i(grant_valid_o),
      .pick_o   (grant_client_o)
  );

  always_comb begin
    granted = '0;
    granted[grant_client_o] = grant_valid_o;
  end

  // deficits
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      deficit_t used;
      deficit_t base;
      deficit_t topped;
      deficit_t cap;

      cap  = quantum[c] <<< 1;

      // issue cycles are charged as the sequencer reports them, before any refill or grant
      used = used_valid_i ? deficit_t'(used_i[c]) : '0;
      base = deficit_q[c] - used;
      if (base < DebtLimit) base = DebtLimit;
      topped = base + quantum[c];

      deficit_d[c] = base;
      if (refill) begin
        // a client that holds slots but has no queued job keeps its credit, because its slots
        // still take issue cycles
        if (active[c]) deficit_d[c] = (topped > cap) ? cap : topped;
        else if (base > 0) deficit_d[c] = '0;
      end else if (granted[c] && refused_i[c] && (base > DebtLimit)) begin
        // a refused descriptor takes no slot and no issue, and is charged one issue
        deficit_d[c] = base - deficit_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit_d;
    end
  end

  // grants
  `KC_ASSERT_KNOWN(drr_grant_valid_known_a, grant_valid_o)
  `KC_ASSERT(drr_grant_ready_a, grant_valid_o |-> ready_i[grant_client_o])
  `KC_ASSERT(drr_urgent_ready_a, (urgent_i & ~ready_i) == '0)
  `KC_ASSERT(drr_ready_work_a, (ready_i & ~work_i) == '0)
  `KC_ASSERT(drr_urgent_first_a, grant_valid_o && (urgent_i != '0) |-> urgent_i[grant_client_o])
  `KC_ASSERT(drr_paid_a, grant_valid_o && (urgent_i == '0) |-> deficit_q[grant_client_o] > 0)
  `KC_ASSERT(
      drr_share_first_a,
      grant_valid_o && (urgent_i == '0) && (preferred != '0) |-> within_share_i[grant_client_o])
  `KC_ASSERT(drr_progress_a, (ready_i != '0) |-> grant_valid_o || refill)
  `KC_ASSERT_KNOWN(drr_used_valid_known_a, used_valid_i)

  // every reported issue cycle is charged
  for (genvar c = 0; c < NumClients; c++) begin : g_charged
    `KC_ASSERT(drr_used_charged_a,
               used_valid_i && !refill && (deficit_q[c] - deficit_t'(used_i[c]) > DebtLimit)
               |=> deficit_q[c] == $past(
                   deficit_q[c] - deficit_t'(used_i[c]) - deficit_t'(granted[c] && refused_i[c])
               ))
  end

  // deficit range
  for (genvar c = 0; c < NumClients; c++) begin : g_range
    `KC_ASSERT(drr_deficit_range_a,
               deficit_q[c] >= DebtLimit && deficit_q[c] <= deficit_t'(CreditLimit))
  end

  // a refill puts every active client that is not in debt in credit, and keeps the credit of
  // one that holds slots with an empty queue
  for (genvar c = 0; c < NumClients; c++) begin : g_refill
    `KC_ASSERT(drr_refill_credit_a,
               refill && active[c] && (deficit_q[c] >= 0) && !(used_valid_i && (used_i[c] != '0))
               |=> deficit_q[c] > 0)
    `KC_ASSERT(drr_refill_idle_a, refill && !active[c] |=> deficit_q[c] <= 0)
    `KC_COVER(drr_holding_kept_c, refill && holding_i[c] && !work_i[c] && (deficit_q[c] > 0))
  end

  `KC_COVER(drr_refill_c, refill)
  `KC_COVER(drr_urgent_grant_c, grant_valid_o && (urgent_i != '0) && (in_credit != urgent_i))
  `KC_COVER(drr_share_first_c, grant_valid_o && (urgent_i == '0) && (preferred != in_credit))
  `KC_COVER(drr_over_share_c, grant_valid_o && (urgent_i == '0) && !within_share_i[grant_client_o])
  `KC_COVER(drr_debt_c, deficit_q[0] < -deficit_t'(MaxQuantum))
  `KC_COVER(drr_capped_c, deficit_q[0] == (quantum[0] <<< 1))
  `KC_COVER(drr_all_in_credit_c, in_credit == '1)

endmodule
