`include "kc_assert.svh"

module kc_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  localparam int unsigned MacroWidth = 64;
  localparam int unsigned NumMacros = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedW = NumMacros * MacroWidth;

`ifdef KC_RAM_MACROS
  localparam int unsigned MacroDepth = 128;
  localparam bit UseMacro = Depth == MacroDepth && Width <= 4 * MacroWidth;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    logic [PaddedW-1:0] wdata_pad;
    // padding bits of the last macro are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = PaddedW'(wdata_i);

    // The Liberty model times rdata_out from rclk as a rising-edge arc, so the read is taken as
    // registered inside the macro with data in the next cycle. The model defines no result for a
    // read and a write of one word in the same cycle, so that case is forbidden below.
    for (genvar macro = 0; macro < NumMacros; macro++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .wen_in   (we_i),
          .raddr_in (raddr_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_pad[macro*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rdata_out(rdata_pad[macro*MacroWidth+:MacroWidth])
      );
    end

    assign rdata_o = rdata_pad[Width-1:0];
  end else begin : g_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    // a read of the word being written returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

  `KC_ASSERT_KNOWN(ram_re_known_a, re_i)
  `KC_ASSERT_KNOWN(ram_we_known_a, we_i)
  `KC_ASSERT(ram_raddr_known_a, re_i |-> !$isunknown(raddr_i))
  `KC_ASSERT(ram_waddr_known_a, we_i |-> !$isunknown(waddr_i))
  `KC_ASSERT(ram_raddr_range_a, re_i |-> int'(raddr_i) < Depth)
  `KC_ASSERT(ram_waddr_range_a, we_i |-> int'(waddr_i) < Depth)
  `KC_ASSERT(ram_same_word_a, !(re_i && we_i && raddr_i == waddr_i))
  `KC_COVER(ram_read_write_c, re_i && we_i)

endmodule
