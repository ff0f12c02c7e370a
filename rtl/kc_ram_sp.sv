`include "kc_assert.svh"

module kc_ram_sp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // behavioural model with one cycle read latency; a macro replaces it in layout
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  `KC_ASSERT_KNOWN(ram_req_known_a, req_i)
  `KC_ASSERT(ram_addr_known_a, req_i |-> !$isunknown(addr_i))

endmodule
