module kc_ram_1r1w_formal #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 252,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             re_i,
    input logic [AddrW-1:0] raddr_i,
    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,
    input logic [AddrW-1:0] watch_i
);

  logic [Width-1:0] rdata;

  kc_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // one watched word, fixed for the run
  logic [AddrW-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_i;

  always_comb begin
    assume (int'(watch_i) < Depth);
    if (rst_ni) assume (watch_i == watch_q);
    if (re_i) assume (int'(raddr_i) < Depth);
    if (we_i) assume (int'(waddr_i) < Depth);
  end

  // last value written to the watched word
  logic written_q, expect_valid_q, read_q, same_word_q;
  logic [Width-1:0] shadow_q, expect_q, held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      expect_valid_q <= 1'b0;
    end else begin
      if (we_i && waddr_i == watch_i) written_q <= 1'b1;
      expect_valid_q <= re_i && raddr_i == watch_i && written_q;
    end
  end

  // a read in the cycle of a write to the same word gets the word as it was before
  always_ff @(posedge clk_i) begin
    if (we_i && waddr_i == watch_i) shadow_q <= wdata_i;
    expect_q <= shadow_q;
    held_q   <= rdata;
    read_q   <= re_i;
    same_word_q <= re_i && we_i && raddr_i == waddr_i;
  end

  ram_read_last_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !expect_valid_q || (rdata == expect_q));
  ram_read_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q || read_q || (rdata == held_q));

  logic [Width-1:0] stored;
  assign stored = dut.g_model.mem_q[watch_i];

  ram_inv_stored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !written_q || (stored == shadow_q));

  ram_same_word_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      expect_valid_q && same_word_q);

endmodule
