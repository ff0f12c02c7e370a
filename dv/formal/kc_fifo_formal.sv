module kc_fifo_formal #(
    parameter  int unsigned Width  = 4,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic [Width-1:0] push_data_i,
    input logic             pop_ready_i,
    input logic             watch_i
);

  logic push_ready, pop_valid;
  logic [ Width-1:0] pop_data;
  logic [CountW-1:0] count;

  kc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // occupancy model
  logic push, pop;
  logic [CountW-1:0] occupancy_q;
  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) occupancy_q <= '0;
    else occupancy_q <= occupancy_q + CountW'(push) - CountW'(pop);
  end

  // one watched entry and the number of entries ahead of it
  logic watched_q;
  logic [CountW-1:0] ahead_q;
  logic [Width-1:0] watch_data_q;
  logic watch_push, watch_pop;
  assign watch_push = push && watch_i && !watched_q;
  assign watch_pop  = watched_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
      ahead_q   <= '0;
    end else if (watch_push) begin
      watched_q <= 1'b1;
      ahead_q   <= occupancy_q - CountW'(pop);
    end else if (watch_pop) begin
      watched_q <= 1'b0;
    end else if (watched_q && pop) begin
      ahead_q <= ahead_q - CountW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_push) watch_data_q <= push_data_i;
  end

  // head held while stalled
  logic stalled_q;
  logic [Width-1:0] stalled_data_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stalled_q <= 1'b0;
    else stalled_q <= pop_valid && !pop_ready_i;
  end
  always_ff @(posedge clk_i) stalled_data_q <= pop_data;

  fifo_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watch_pop || (pop_data == watch_data_q));
  fifo_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watched_q || (ahead_q < occupancy_q));
  fifo_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == occupancy_q);
  fifo_flags_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (push_ready == (occupancy_q != CountW'(Depth))) && (pop_valid == (occupancy_q != '0)));
  fifo_pop_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stalled_q || (pop_valid && (pop_data == stalled_data_q)));

  fifo_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_pop && (occupancy_q == CountW'(Depth)));

endmodule
