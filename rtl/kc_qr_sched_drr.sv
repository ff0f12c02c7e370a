`include "kc_assert.svh"

module kc_qr_sched_drr
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [NumClients-1:0][WeightW-1:0] weight_i,
    input  logic [NumClients-1:0]              work_i,
    input  logic [NumClients-1:0]              ready_i,
    input  logic [NumClients-1:0]              urgent_i,
    input  logic [NumClients-1:0][QrCostW-1:0] cost_i,
    input  logic [NumClients-1:0]              refund_valid_i,
    input  logic [   QrCostW-1:0]              refund_i,
    output logic                               grant_valid_o,
    output logic [   ClientW-1:0]              grant_client_o
);

  // A quantum is 512 issues per unit of weight, so a weight-1 client pays a job of over 512
  // issues from two refills.
  localparam int unsigned MaxJobCost = QrMaxJobIssues;
  localparam int unsigned QuantumShift = 9;
  localparam int unsigned MaxQuantum = ((1 << WeightW) - 1) << QuantumShift;
  localparam int unsigned CreditLimit = MaxQuantum + MaxJobCost;
  localparam int unsigned DeficitW = $clog2(CreditLimit) + 2;

  typedef logic signed [DeficitW-1:0] deficit_t;

  localparam deficit_t DebtLimit = -deficit_t'(CreditLimit);

  deficit_t [NumClients-1:0] deficit_q;
  deficit_t [NumClients-1:0] deficit_d;

  // The head's cost is compared from a register to keep the multiply off the dispatch path.
  // A head seen for the first time counts as paid only when its client could pay any job.
  logic [NumClients-1:0][QrCostW-1:0] cost_q;
  logic [NumClients-1:0] cost_known_q;
  logic [NumClients-1:0] rich;
  logic [NumClients-1:0] in_credit;
  logic [NumClients-1:0] settling;
  logic [NumClients-1:0] granted;
  logic [NumClients-1:0] pool;
  logic refill;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      rich[c] = (deficit_q[c] >= deficit_t'(MaxJobCost));
      if (cost_known_q[c]) in_credit[c] = ready_i[c] && (deficit_q[c] >= deficit_t'(cost_q[c]));
      else in_credit[c] = ready_i[c] && rich[c];
    end
    settling = ready_i & ~cost_known_q & ~rich;
    pool = (urgent_i != '0) ? urgent_i : in_credit;
    grant_valid_o = (pool != '0);
    // a refill waits one cycle for a new head's cost, which may already be paid
    refill = (ready_i != '0) && !grant_valid_o && (settling == '0);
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

  // the head stays the same while it is not popped, so its cost is known from its second cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_known_q <= '0;
    end else begin
      cost_known_q <= work_i & ~granted;
    end
  end

  always_ff @(posedge clk_i) begin
    cost_q <= cost_i;
  end

  // deficits
  deficit_t [NumClients-1:0] quantum;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      logic [WeightW-1:0] weight;
      deficit_t returned;
      deficit_t base;
      deficit_t topped;
      deficit_t charged;

      // a weight of 0 is never written, and counts as 1 to keep every client moving
      weight = (weight_i[c] == '0) ? WeightW'(1) : weight_i[c];
      quantum[c] = deficit_t'({weight, QuantumShift'(0)});

      // the refund is added ahead of the grant select to keep its adder off the grant path
      returned = deficit_q[c] + deficit_t'(refund_i);
      base = !refund_valid_i[c] ? deficit_q[c] :
          (returned > deficit_t'(CreditLimit)) ? deficit_t'(CreditLimit) : returned;
      topped = base + quantum[c];
      charged = base - deficit_t'(cost_i[c]);

      deficit_d[c] = base;
      if (refill) begin
        if (work_i[c]) begin
          deficit_d[c] = (topped > quantum[c] + deficit_t'(MaxJobCost)) ?
              quantum[c] + deficit_t'(MaxJobCost) : topped;
        end else if (base > 0) begin
          deficit_d[c] = '0;
        end
      end else if (grant_valid_o && (grant_client_o == ClientW'(c))) begin
        deficit_d[c] = (charged < DebtLimit) ? DebtLimit : charged;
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
  `KC_ASSERT(
      drr_paid_a,
      grant_valid_o && (urgent_i == '0) |-> deficit_q[grant_client_o] >= deficit_t'(cost_i[grant_client_o]))
  `KC_ASSERT(drr_progress_a, (ready_i != '0) |-> grant_valid_o || refill || (settling != '0))

  // head costs
  for (genvar c = 0; c < NumClients; c++) begin : g_known
    `KC_ASSERT(drr_cost_known_a, cost_known_q[c] && work_i[c] |-> cost_q[c] == cost_i[c])
    `KC_ASSERT(drr_settle_once_a, settling[c] && !granted[c] |=> cost_known_q[c])
  end

  // every grant is charged, served-first ones too
  for (genvar c = 0; c < NumClients; c++) begin : g_charged
    `KC_ASSERT(drr_grant_charged_a,
               granted[c] && !refund_valid_i[c] && (deficit_q[c] > DebtLimit)
               |=> deficit_q[c] < $past(
                   deficit_q[c]
               ))
  end

  // deficit range
  for (genvar c = 0; c < NumClients; c++) begin : g_range
    `KC_ASSERT(drr_deficit_range_a,
               deficit_q[c] >= DebtLimit && deficit_q[c] <= deficit_t'(CreditLimit))
  end

  // a refill lets a client out of debt pay a next job of up to its quantum
  for (genvar c = 0; c < NumClients; c++) begin : g_refill
    `KC_ASSERT(drr_refill_pays_a,
               refill && work_i[c] && (deficit_q[c] >= 0) && (deficit_t'(cost_i[c]) <= quantum[c])
               |=> deficit_q[c] >= deficit_t'($past(
                   cost_i[c]
               )))
  end

  `KC_COVER(drr_refill_c, refill)
  `KC_COVER(drr_settling_c, (settling != '0) && !grant_valid_o)
  `KC_COVER(drr_urgent_grant_c, grant_valid_o && (urgent_i != '0) && (in_credit != urgent_i))
  `KC_COVER(drr_debt_c, deficit_q[0] < 0)
  `KC_COVER(drr_all_in_credit_c, in_credit == '1)

endmodule
