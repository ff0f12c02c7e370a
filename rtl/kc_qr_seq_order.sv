`include "kc_assert.svh"

module kc_qr_seq_order
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     bind_valid_i,
    // only the slot and client are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_qr_bind_t                              bind_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumSlots-1:0]               bound_i,
    input  logic        [NumSlots-1:0][ ClientW-1:0] client_i,
    output logic        [NumSlots-1:0]               lone_o,
    output logic        [NumSlots-1:0][NumSlots-1:0] ahead_o
);

  logic [NumSlots-1:0] bind_hit, held, lone_d, lone_q;
  logic [NumSlots-1:0][ClientW-1:0] held_client;
  logic [NumClients-1:0][NumSlots-1:0] client_held;
  logic [NumClients-1:0] shared;
  logic [NumSlots-1:0][NumSlots-1:0] ahead_d, ahead_q;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_bind
    assign bind_hit[slot] = bind_valid_i && (bind_i.slot == SlotW'(slot));
  end

  // Count this cycle's bind with the bound slots to avoid a lone grant to a client that has
  // just bound a second job. A job end still reaches lone_o one cycle late.
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      held[slot] = bound_i[slot] || bind_hit[slot];
      held_client[slot] = bind_hit[slot] ? bind_i.client : client_i[slot];
    end
    for (int client = 0; client < NumClients; client++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        client_held[client][slot] = held[slot] && (held_client[slot] == ClientW'(client));
      end
      shared[client] = (client_held[client] & (client_held[client] - NumSlots'(1))) != '0;
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      lone_d[slot] = held[slot] && !shared[held_client[slot]];
    end
  end

  // bind order, a new job behind every other slot
  always_comb begin
    for (int row = 0; row < NumSlots; row++) begin
      for (int col = 0; col < NumSlots; col++) begin
        ahead_d[row][col] = ahead_q[row][col];
        if (bind_hit[col]) ahead_d[row][col] = (row != col);
        if (bind_hit[row]) ahead_d[row][col] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lone_q  <= '0;
      ahead_q <= '0;
    end else begin
      lone_q  <= lone_d;
      ahead_q <= ahead_d;
    end
  end

  assign lone_o  = lone_q;
  assign ahead_o = ahead_q;

  // bound slots per client
  logic [NumSlots-1:0] alone;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_alone
    logic [NumSlots-1:0] same;

    for (genvar other = 0; other < NumSlots; other++) begin : g_other
      assign same[other] = bound_i[other] && (client_i[other] == client_i[slot]);
    end

    assign alone[slot] = bound_i[slot] && $onehot(same);
  end

  `KC_ASSERT_KNOWN(order_lone_known_a, lone_o)
  `KC_ASSERT(order_one_bind_a, $onehot0(bind_hit))

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_check
    `KC_ASSERT(order_lone_count_a, lone_o[slot] && bound_i[slot] |-> alone[slot])
    `KC_ASSERT(order_lone_held_a, alone[slot] && $past(alone[slot]) |-> lone_o[slot])
    `KC_ASSERT(order_bind_last_a, bind_hit[slot] |=> (ahead_o[slot] == '0))
    `KC_ASSERT(order_irreflexive_a, !ahead_o[slot][slot])
    for (genvar other = slot + 1; other < NumSlots; other++) begin : g_pair
      `KC_ASSERT(order_strict_a,
                 bound_i[slot] && bound_i[other] |-> ahead_o[slot][other] != ahead_o[other][slot])
    end
  end

  `KC_COVER(order_lone_c, lone_o != '0)
  `KC_COVER(order_lone_ends_c, $fell(lone_o[0]) && bound_i[0])
  `KC_COVER(order_later_first_c,
            bound_i[0] && bound_i[1] && (client_i[0] == client_i[1]) && ahead_o[1][0])

endmodule
