// The registers refuse a weight of 0 and reset it to 1, so the scheduler only sees weights 1 to 15.
module kc_qr_drr_env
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

  logic [NumClients-1:0][WeightW-1:0] weight;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      weight[c] = (weight_i[c] == '0) ? WeightW'(1) : weight_i[c];
    end
  end

  kc_qr_sched_drr u_drr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (weight),
      .work_i        (work_i),
      .holding_i     (holding_i),
      .ready_i       (ready_i),
      .urgent_i      (urgent_i),
      .within_share_i(within_share_i),
      .refused_i     (refused_i),
      .used_valid_i  (used_valid_i),
      .used_i        (used_i),
      .grant_valid_o (grant_valid_o),
      .grant_client_o(grant_client_o)
  );

endmodule
