`include "kc_assert.svh"

module kc_ram_sp #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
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

`ifdef KC_RAM_MACROS
  localparam bit UseMacro64 = Depth == 64 && Width == 256;
  localparam bit UseMacro256 = Depth == 256 && Width == 256;
`else
  localparam bit UseMacro64 = 1'b0;
  localparam bit UseMacro256 = 1'b0;
`endif

  // rd_out of either macro also changes on a write, which is harmless because
  // data is only taken in the cycle after a read
  if (UseMacro64) begin : g_macro
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (UseMacro256) begin : g_macro_256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_model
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
  end

  `KC_ASSERT_KNOWN(ram_req_known_a, req_i)
  `KC_ASSERT(ram_addr_known_a, req_i |-> !$isunknown(addr_i))

endmodule
