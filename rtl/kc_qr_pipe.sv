`include "kc_assert.svh"

module kc_qr_pipe
  import kc_qr_pkg::*;
#(
    parameter int unsigned Depth = QrPipeDepth
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   issue_valid_i,
    input  kc_qr_issue_t           issue_i,
    output logic         [Depth:1] pipe_valid_o,
    output kc_qr_issue_t [Depth:1] pipe_o
);

  logic [Depth:1] valid_q;
  kc_qr_issue_t [Depth:1] issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-1:1], issue_valid_i};
    end
  end

  // The fields shift every cycle, valid or not, and are not reset. Every reader must gate them
  // with the valid bit of the same stage.
  always_ff @(posedge clk_i) begin
    issue_q <= {issue_q[Depth-1:1], issue_i};
  end

  assign pipe_valid_o = valid_q;
  assign pipe_o = issue_q;

  // checks
  `KC_ASSERT_KNOWN(pipe_valid_known_a, pipe_valid_o)
  `KC_ASSERT(pipe_issue_known_a, issue_valid_i |-> !$isunknown(issue_i))
  `KC_ASSERT(pipe_first_known_a, pipe_valid_o[1] |-> !$isunknown(pipe_o[1]))

endmodule
