`include "kc_assert.svh"

module kc_seq_arb
  import kc_pkg::*;
#(
    parameter bit LoneFirst = 1'b0,
    parameter bit OldestInClient = 1'b0,
    parameter int unsigned AgeLimit = IssueAgeLimit,
    parameter bit ChargeAll = 1'b0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [  NumSlots-1:0]               cand_i,
    input  logic [  NumSlots-1:0][ ClientW-1:0] client_i,
    input  logic [NumClients-1:0][ WeightW-1:0] weight_i,
    // read only by the qr rules
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  NumSlots-1:0]               lone_i,
    input  logic [  NumSlots-1:0][NumSlots-1:0] ahead_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                grant_valid_o,
    output logic [     SlotW-1:0]               grant_slot_o
);

  localparam int unsigned AgeW = $clog2(AgeLimit + 1);

  function automatic logic [NumSlots-1:0] pick_slot(input logic [NumSlots-1:0] request,
                                                    input logic [SlotW-1:0] last);
    logic [NumSlots-1:0] above;
    logic [NumSlots-1:0] pool;
    above = request & ~((NumSlots'(2) << last) - NumSlots'(1));
    pool  = (above != '0) ? above : request;
    return pool & (~pool + NumSlots'(1));
  endfunction

  function automatic logic [NumClients-1:0] pick_client(input logic [NumClients-1:0] request,
                                                        input logic [ClientW-1:0] last);
    logic [NumClients-1:0] above;
    logic [NumClients-1:0] pool;
    above = request & ~((NumClients'(2) << last) - NumClients'(1));
    pool  = (above != '0) ? above : request;
    return pool & (~pool + NumClients'(1));
  endfunction

  function automatic logic [SlotW-1:0] slot_index(input logic [NumSlots-1:0] onehot);
    logic [SlotW-1:0] index;
    index = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (onehot[slot]) index |= SlotW'(slot);
    end
    return index;
  endfunction

  function automatic logic [ClientW-1:0] client_index(input logic [NumClients-1:0] onehot);
    logic [ClientW-1:0] index;
    index = '0;
    for (int client = 0; client < NumClients; client++) begin
      if (onehot[client]) index |= ClientW'(client);
    end
    return index;
  endfunction

  logic [NumClients-1:0][WeightW-1:0] credit_q, credit_d;
  logic [ClientW-1:0] client_ptr_q;
  logic [NumSlots-1:0][AgeW-1:0] age_q;
  logic [NumSlots-1:0] waiting_q;
  logic [NumSlots-1:0][NumSlots-1:0] older_q, older_d;

  logic [NumClients-1:0][NumSlots-1:0] client_slots;
  logic [NumClients-1:0] client_request, client_credit, client_pool, client_onehot, round_pool;
  logic new_round;
  logic [ClientW-1:0] client_sel;
  logic [NumClients-1:0][NumSlots-1:0] client_pick;
  logic [NumSlots-1:0] weighted_onehot, oldest_onehot, grant_onehot, entry;
  logic aged_grant;
  logic [NumSlots-1:0] lone_cand, lone_onehot;
  logic lone_grant, weighted_grant;

  // requests per client
  always_comb begin
    for (int client = 0; client < NumClients; client++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        client_slots[client][slot] = cand_i[slot] && (client_i[slot] == ClientW'(client));
      end
      client_request[client] = client_slots[client] != '0;
      client_credit[client]  = client_request[client] && (credit_q[client] != '0);
    end
  end

  // slot within each client
  if (OldestInClient) begin : g_ring
    always_comb begin
      for (int client = 0; client < NumClients; client++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          logic [NumSlots-1:0] elder;
          for (int other = 0; other < NumSlots; other++) begin
            elder[other] = ahead_i[other][slot];
          end
          client_pick[client][slot] = client_slots[client][slot] &&
              ((elder & client_slots[client]) == '0);
        end
      end
    end
  end else begin : g_rotate
    logic [NumClients-1:0][SlotW-1:0] slot_ptr_q;

    always_comb begin
      for (int client = 0; client < NumClients; client++) begin
        client_pick[client] = pick_slot(client_slots[client], slot_ptr_q[client]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_ptr_q <= '0;
      end else if (weighted_grant) begin
        slot_ptr_q[client_sel] <= grant_slot_o;
      end
    end
  end

  // weighted pick over clients, a new round when no requester has credit left
  assign new_round = (client_credit == '0);
  assign client_pool = new_round ? round_pool : client_credit;
  assign client_onehot = pick_client(client_pool, client_ptr_q);
  assign client_sel = client_index(client_onehot);
  assign weighted_onehot = client_pick[client_sel];

  // oldest waiting slot; the order bits of a slot are valid from its second cycle of waiting
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [NumSlots-1:0] ahead;
      for (int other = 0; other < NumSlots; other++) begin
        ahead[other] = older_q[other][slot] && (other != slot);
      end
      oldest_onehot[slot] = cand_i[slot] && waiting_q[slot] && ((ahead & cand_i & waiting_q) == '0);
    end
  end

  assign aged_grant = ((oldest_onehot & cand_i) != '0) && (age_q[slot_index(
      oldest_onehot
  )] >= AgeW'(AgeLimit));

  // lone slots in turn, behind aged grants
  if (LoneFirst) begin : g_lone
    logic [SlotW-1:0] lone_ptr_q;

    assign lone_cand   = cand_i & lone_i;
    assign lone_onehot = pick_slot(lone_cand, lone_ptr_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lone_ptr_q <= '0;
      end else if (lone_grant) begin
        lone_ptr_q <= grant_slot_o;
      end
    end
  end else begin : g_no_lone
    assign lone_cand   = '0;
    assign lone_onehot = '0;
  end

  assign lone_grant = !aged_grant && (lone_cand != '0);
  assign weighted_grant = grant_valid_o && !aged_grant && !lone_grant;
  assign grant_onehot = aged_grant ? oldest_onehot : lone_grant ? lone_onehot : weighted_onehot;
  assign grant_valid_o = (cand_i != '0);
  assign grant_slot_o = slot_index(grant_onehot);

  // credits
  if (ChargeAll) begin : g_charge_all
    // Debt saturates at 127 grants, about twice the peak of the QR share runs at 8:4:2:1. Only a
    // client whose aged and lone grants outrun its weight for longer loses the excess.
    localparam int unsigned DebtW = WeightW + 3;
    localparam int unsigned TakenW = $clog2(NumClients * ((1 << DebtW) + (1 << WeightW)) + 1);

    logic [NumClients-1:0][DebtW-1:0] debt_q, debt_d, debt_base;
    logic [NumClients-1:0][WeightW-1:0] credit_base;
    logic [NumClients-1:0] charge, in_debt, debt_full, paid;
    logic reload;
    logic [TakenW-1:0] taken;

    assign reload = grant_valid_o && new_round;

    // A new round is opened by a client that comes out of the reload with credit, when there is
    // one. Otherwise the client after the last weighted grant would take a grant on debt in every
    // round and never pay it back.
    always_comb begin
      for (int client = 0; client < NumClients; client++) begin
        paid[client] = client_request[client] &&
            (((weight_i[client] == '0) ? DebtW'(1) : DebtW'(weight_i[client])) > debt_q[client]);
      end
    end

    assign round_pool = (paid != '0) ? paid : client_request;

    always_comb begin
      for (int client = 0; client < NumClients; client++) begin
        logic [DebtW-1:0] quota;
        quota = (weight_i[client] == '0) ? DebtW'(1) : DebtW'(weight_i[client]);
        charge[client] = (grant_onehot & client_slots[client]) != '0;
        credit_base[client] = credit_q[client];
        debt_base[client] = debt_q[client];
        if (reload) begin
          credit_base[client] = (quota > debt_q[client]) ? WeightW'(quota - debt_q[client]) : '0;
          debt_base[client]   = (debt_q[client] > quota) ? debt_q[client] - quota : '0;
        end
        in_debt[client] = charge[client] && (credit_base[client] == '0);
        debt_full[client] = in_debt[client] && (debt_base[client] == '1);

        credit_d[client] = credit_base[client];
        debt_d[client] = debt_base[client];
        if (charge[client] && !in_debt[client]) begin
          credit_d[client] = credit_base[client] - WeightW'(1);
        end else if (in_debt[client] && !debt_full[client]) begin
          debt_d[client] = debt_base[client] + DebtW'(1);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        debt_q <= '0;
      end else begin
        debt_q <= debt_d;
      end
    end

    // units taken from all balances in this cycle
    always_comb begin
      taken = '0;
      for (int client = 0; client < NumClients; client++) begin
        taken += TakenW'(credit_base[client] - credit_d[client]);
        taken += TakenW'(debt_d[client] - debt_base[client]);
      end
    end

    `KC_ASSERT(arb_charge_onehot_a, grant_valid_o |-> $onehot(charge))
    `KC_ASSERT(arb_charge_taken_a, taken == TakenW'(grant_valid_o && (debt_full == '0)))

    for (genvar client = 0; client < NumClients; client++) begin : g_debt_check
      `KC_ASSERT(arb_credit_no_wrap_a, credit_d[client] <= credit_base[client])
      `KC_ASSERT(arb_debt_no_wrap_a, debt_d[client] >= debt_base[client])
      `KC_ASSERT(arb_credit_or_debt_a, (credit_q[client] == '0) || (debt_q[client] == '0))
    end

    `KC_COVER(arb_charge_debt_c, in_debt != '0)
    `KC_COVER(arb_reload_pays_debt_c, reload && (debt_q != '0))
    `KC_COVER(arb_aged_charged_c, aged_grant && (in_debt == '0))
  end else begin : g_charge_weighted
    assign round_pool = client_request;

    always_comb begin
      credit_d = credit_q;
      if (weighted_grant) begin
        if (new_round) begin
          for (int client = 0; client < NumClients; client++) begin
            credit_d[client] = (weight_i[client] == '0) ? WeightW'(1) : weight_i[client];
          end
        end
        credit_d[client_sel] = credit_d[client_sel] - WeightW'(1);
      end
    end
  end

  // age order of waiting slots
  assign entry = cand_i & ~waiting_q;

  always_comb begin
    older_d = older_q;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (entry[slot]) begin
        for (int other = 0; other < NumSlots; other++) begin
          if (other != slot) begin
            older_d[slot][other] = !waiting_q[other] && !(entry[other] && (other < slot));
            older_d[other][slot] = !older_d[slot][other];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= '0;
      client_ptr_q <= '0;
      age_q        <= '0;
      waiting_q    <= '0;
      older_q      <= '0;
    end else begin
      credit_q  <= credit_d;
      older_q   <= older_d;
      waiting_q <= cand_i & ~grant_onehot;
      if (weighted_grant) begin
        client_ptr_q <= client_sel;
      end
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (!cand_i[slot] || grant_onehot[slot]) begin
          age_q[slot] <= '0;
        end else if (age_q[slot] != AgeW'(AgeLimit)) begin
          age_q[slot] <= age_q[slot] + AgeW'(1);
        end
      end
    end
  end

  `KC_ASSERT(arb_grant_onehot_a, grant_valid_o |-> $onehot(grant_onehot))
  `KC_ASSERT(arb_grant_requested_a, grant_valid_o |-> cand_i[grant_slot_o])
  `KC_ASSERT_KNOWN(arb_grant_known_a, grant_valid_o)

  // age order among slots that keep waiting
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_age_check
    `KC_ASSERT(arb_aged_first_a,
               cand_i[slot] && waiting_q[slot] && (age_q[slot] == AgeW'(AgeLimit)) |-> aged_grant)
    for (genvar other = 0; other < NumSlots; other++) begin : g_pair
      if (other != slot) begin : g_distinct
        `KC_ASSERT(arb_order_a,
                   cand_i[slot] && waiting_q[slot] && cand_i[other] && waiting_q[other] |->
                   older_q[slot][other] != older_q[other][slot])
      end
    end
  end

  // a slot waits exactly while its age runs
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_wait_check
    `KC_ASSERT(arb_age_waiting_a, waiting_q[slot] == (age_q[slot] != '0))
  end

  // qr rules
  if (LoneFirst) begin : g_lone_check
    `KC_ASSERT(arb_lone_kept_a,
               grant_valid_o && !aged_grant && (lone_cand != '0) |-> lone_i[grant_slot_o])
    `KC_COVER(arb_lone_over_weighted_c, lone_grant && ((cand_i & ~lone_i) != '0))
    `KC_COVER(arb_lone_several_c, lone_grant && !$onehot(lone_cand))
    `KC_COVER(arb_lone_behind_aged_c, aged_grant && (lone_cand != '0))
  end

  // jobs of one client bind in ring order, so their slots are strictly ordered
  if (OldestInClient) begin : g_ring_check
    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
      for (genvar other = 0; other < NumSlots; other++) begin : g_pair
        if (other != slot) begin : g_distinct
          `KC_ASSERT(arb_ahead_order_a,
                     cand_i[slot] && cand_i[other] && (client_i[slot] == client_i[other]) |->
                     ahead_i[slot][other] != ahead_i[other][slot])
        end
      end
    end
    `KC_COVER(arb_ring_not_lowest_c, weighted_grant && (weighted_onehot != pick_slot(
              client_slots[client_sel], SlotW'(NumSlots - 1))))
  end

  `KC_COVER(arb_aged_grant_c, grant_valid_o && aged_grant)
  `KC_COVER(arb_new_round_c, grant_valid_o && new_round && client_request != '0)

endmodule
