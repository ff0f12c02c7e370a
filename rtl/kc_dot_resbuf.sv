`include "kc_assert.svh"

module kc_dot_resbuf #(
    parameter  int unsigned Depth = 16,
    parameter  int unsigned Width = 192,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             wr_valid_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_valid_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rd_data_q;

  // a read sees the contents before a write in the same cycle
  always_ff @(posedge clk_i) begin
    if (wr_valid_i) mem_q[wr_addr_i] <= wr_data_i;
    if (rd_valid_i) rd_data_q <= mem_q[rd_addr_i];
  end

  assign rd_data_o = rd_data_q;

  `KC_ASSERT_KNOWN(resbuf_wr_valid_known_a, wr_valid_i)
  `KC_ASSERT_KNOWN(resbuf_rd_valid_known_a, rd_valid_i)
  `KC_ASSERT(resbuf_wr_addr_known_a, wr_valid_i |-> !$isunknown(wr_addr_i))
  `KC_ASSERT(resbuf_rd_addr_known_a, rd_valid_i |-> !$isunknown(rd_addr_i))

endmodule
