module tb_kc_seq_arb
  import kc_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [          NumSlots-1:0] cand_i,
    input  logic [  NumSlots*ClientW-1:0] client_i,
    input  logic [NumClients*WeightW-1:0] weight_i,
    output logic                          grant_valid_o,
    output logic [             SlotW-1:0] grant_slot_o
);

  kc_seq_arb u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (cand_i),
      .client_i     (client_i),
      .weight_i     (weight_i),
      .lone_i       ('0),
      .ahead_i      ('0),
      .grant_valid_o(grant_valid_o),
      .grant_slot_o (grant_slot_o)
  );

endmodule
