`include "kc_assert.svh"

module kc_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned Places = 2 ** PtrW,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  logic [ Width-1:0] push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output logic [ Width-1:0] pop_data_o,
    output logic [CountW-1:0] count_o
);

  logic [ Depth-1:0][Width-1:0] mem_q;
  logic [Places-1:0][Width-1:0] mem_view;
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push, pop;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o  = (count_q != '0);
  assign pop_data_o   = mem_view[rd_ptr_q];
  assign count_o      = count_q;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + PtrW'(1);
  endfunction

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= push_data_i;
  end

  // the pointers wrap at Depth, so the padding past it is never read. it keeps the read
  // inside the array when Depth is not a power of two
  assign mem_view = (Places * Width)'(mem_q);

  `KC_ASSERT(fifo_count_range_a, count_q <= CountW'(Depth))
  `KC_ASSERT(fifo_pop_data_stable_a, pop_valid_o && !pop_ready_i |=> $stable(pop_data_o))
  `KC_ASSERT(
      fifo_ptr_count_a,
      ((count_q == '0) || (count_q == CountW'(Depth))) ? (wr_ptr_q == rd_ptr_q) : (int'(count_q) == int'(wr_ptr_q) - int'(rd_ptr_q) + ((wr_ptr_q < rd_ptr_q) ? int'(Depth) : 0)))
  `KC_ASSERT(fifo_push_stored_a, push |=> mem_q[$past(wr_ptr_q)] === $past(push_data_i))

endmodule
