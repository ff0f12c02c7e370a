module kc_seq_fifo2_formal #(
    parameter  int unsigned Width  = 4,
    parameter  int unsigned Depth  = 8,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [1:0]            push_valid_i,
    input logic [1:0][Width-1:0] push_data_i,
    input logic                  pop_ready_i,
    input logic                  watch_i,
    input logic                  watch_lane_i
);

  logic pop_valid;
  logic [Width-1:0] pop_data;

  kc_seq_fifo2 #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // occupancy model
  logic pop;
  logic [CountW-1:0] pushes;
  logic [CountW-1:0] occupancy_q;
  assign pop = pop_valid && pop_ready_i;
  assign pushes = CountW'(push_valid_i[0]) + CountW'(push_valid_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) occupancy_q <= '0;
    else occupancy_q <= occupancy_q + pushes - CountW'(pop);
  end

  // producer rules: lanes filled from lane 0, room reserved ahead of the push
  always_comb begin
    assume (!push_valid_i[1] || push_valid_i[0]);
    assume ((CountW + 1)'(occupancy_q) + (CountW + 1)'(pushes) <= (CountW + 1)'(Depth));
  end

  // one watched entry and the number of entries ahead of it
  logic watched_q;
  logic [CountW-1:0] ahead_q;
  logic [Width-1:0] watch_data_q;
  logic watch_push, watch_pop;
  assign watch_push = watch_i && !watched_q && push_valid_i[watch_lane_i];
  assign watch_pop  = watched_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
      ahead_q   <= '0;
    end else if (watch_push) begin
      watched_q <= 1'b1;
      ahead_q   <= occupancy_q - CountW'(pop) + CountW'(watch_lane_i);
    end else if (watch_pop) begin
      watched_q <= 1'b0;
    end else if (watched_q && pop) begin
      ahead_q <= ahead_q - CountW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_push) watch_data_q <= push_data_i[watch_lane_i];
  end

  logic stalled_q;
  logic [Width-1:0] stalled_data_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stalled_q <= 1'b0;
    else stalled_q <= pop_valid && !pop_ready_i;
  end
  always_ff @(posedge clk_i) stalled_data_q <= pop_data;

  fifo2_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watch_pop || (pop_data == watch_data_q));
  fifo2_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watched_q || (ahead_q < occupancy_q));
  fifo2_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid == (occupancy_q != '0));
  fifo2_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dut.bank_push_valid & ~dut.bank_push_ready) == '0);
  fifo2_bank_turn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((dut.bank_count[0] == dut.bank_count[1]) == (dut.wr_bank_q == dut.rd_bank_q)) &&
      (dut.bank_count[dut.rd_bank_q] >= dut.bank_count[!dut.rd_bank_q]));
  fifo2_pop_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stalled_q || (pop_valid && (pop_data == stalled_data_q)));

  fifo2_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_pop && (occupancy_q == CountW'(Depth)));

endmodule
