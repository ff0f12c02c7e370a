module kc_gls_ram_sp #(
    parameter int unsigned Words = 64,
    parameter int unsigned AddrBits = $clog2(Words)
) (
    output logic [       255:0] rd_out,
    input  logic [AddrBits-1:0] addr_in,
    input  logic                we_in,
    input  logic [       255:0] wd_in,
    input  logic                clk,
    input  logic                ce_in
);

  logic [255:0] mem[Words];

  // read data is left unknown on a write cycle, because the macro defines none
  // there, and an unknown control or write address spoils what it could reach
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b0) begin
        rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
      end else begin
        rd_out <= 'x;
      end

      if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
        mem[addr_in] <= wd_in;
      end else if (we_in !== 1'b0) begin
        for (int row = 0; row < Words; row++) begin
          mem[row] <= 'x;
        end
      end
    end
  end

endmodule
