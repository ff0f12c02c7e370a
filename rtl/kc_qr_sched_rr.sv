`include "kc_assert.svh"

module kc_qr_sched_rr
  import kc_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NumClients-1:0] request_i,
    input  logic                  advance_i,
    output logic [   ClientW-1:0] pick_o
);

  logic [ClientW-1:0] last_q;

  // first requester after the last pick
  always_comb begin
    logic [2*NumClients-1:0] doubled;
    logic [NumClients-1:0] rotated;
    logic [ClientW-1:0] offset;
    logic found;

    doubled = {request_i, request_i};
    rotated = NumClients'(doubled >> (last_q + ClientW'(1)));
    offset  = '0;
    found   = 1'b0;
    for (int i = 0; i < NumClients; i++) begin
      if (rotated[i] && !found) begin
        offset = ClientW'(i);
        found  = 1'b1;
      end
    end
    pick_o = last_q + ClientW'(1) + offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= ClientW'(NumClients - 1);
    end else if (advance_i) begin
      last_q <= pick_o;
    end
  end

  `KC_ASSERT(rr_pick_requested_a, advance_i |-> request_i[pick_o])
  `KC_ASSERT_KNOWN(rr_pick_known_a, pick_o)

endmodule
