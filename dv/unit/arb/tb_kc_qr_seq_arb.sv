module tb_kc_qr_seq_arb
  import kc_pkg::*;
  import kc_qr_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [          NumSlots-1:0] cand_i,
    input  logic [  NumSlots*ClientW-1:0] client_i,
    input  logic [NumClients*WeightW-1:0] weight_i,
    input  logic [          NumSlots-1:0] lone_i,
    input  logic [ NumSlots*NumSlots-1:0] ahead_i,
    output logic                          grant_valid_o,
    output logic [             SlotW-1:0] grant_slot_o
);

  kc_seq_arb #(
      .LoneFirst     (1'b1),
      .OldestInClient(1'b1),
      .AgeLimit      (QrIssueAgeLimit),
      .ChargeAll     (1'b1)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_i       (cand_i),
      .client_i     (client_i),
      .weight_i     (weight_i),
      .lone_i       (lone_i),
      .ahead_i      (ahead_i),
      .grant_valid_o(grant_valid_o),
      .grant_slot_o (grant_slot_o)
  );

endmodule
