module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  // read data is unknown after a cycle without a read and after a read of the word
  // being written, because the macro defines neither; both clocks are taken as one net,
  // as every instance in the block has them
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else begin
      rdata_out <= 'x;
    end
  end

  // write port, a set mask bit writes its data bit
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= mem[waddr_in] & ~wmask_in | wdata_in & wmask_in;
    end else if (wen_in !== 1'b0 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= 'x;
    end else if (wen_in !== 1'b0) begin
      for (int row = 0; row < 128; row++) begin
        mem[row] <= 'x;
      end
    end
  end

endmodule
