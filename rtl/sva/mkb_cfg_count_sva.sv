// Counter checks

`include "mkb_defs.vh"

module mkb_cfg_count_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     write,
    input logic [              5:0] s_acc_addr,
    input logic [`MKB_EVT_N*32-1:0] counter_reg
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Counters only move up, and stop at all ones, unless cleared
  logic [`MKB_EVT_N*32-1:0] previous_reg;
  logic [`MKB_EVT_N-1:0] cleared_reg;
  logic checking_reg;

  always_ff @(posedge clk) begin
    previous_reg <= counter_reg;
    checking_reg <= rst_n;
    for (int index = 0; index < `MKB_EVT_N; index++) begin
      cleared_reg[index] <= write && (s_acc_addr == 6'(6'h20 + index));
    end
  end

  genvar index;
  generate
    for (index = 0; index < `MKB_EVT_N; index = index + 1) begin : g_counter
      assert_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          checking_reg && !cleared_reg[index] |->
          counter_reg[index*32+:32] >= previous_reg[index*32+:32])
      else
        $error(
            "counter %0d went from %0d to %0d",
            index,
            previous_reg[index*32+:32],
            counter_reg[index*32+:32]
        );
    end
  endgenerate

endmodule

bind mkb_cfg_count mkb_cfg_count_sva u_mkb_cfg_count_sva (.*);
