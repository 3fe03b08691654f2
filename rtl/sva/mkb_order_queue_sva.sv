// Fenced queue checker

`include "mkb_defs.vh"

module mkb_order_queue_sva #(
    parameter int DEPTH = 8,
    parameter int PTR_W = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    write,
    input logic                    pop,
    input logic                    head_valid,
    input logic [`MKB_FENCE_W-1:0] retired,
    input logic [         PTR_W:0] level_reg,
    input logic [       PTR_W-1:0] tail_reg,
    input logic [       DEPTH-1:0] fdone_reg,
    input logic [`MKB_FENCE_W-1:0] fence_reg [0:DEPTH-1]
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Never overflow or underflow
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) level_reg <= (PTR_W + 1)'(DEPTH));
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write |-> level_reg < (PTR_W + 1)'(DEPTH) || pop);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> head_valid);

  // The sweep marks a fence only once it is reached
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_fdone
    a_fdone_reached :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (!fdone_reg[slot] && !(write && tail_reg == PTR_W'(slot)))
        |=> (!fdone_reg[slot]
            || `MKB_FENCE_W'($past(
        retired
    ) - fence_reg[slot]) < 16'h8000));
  end

  c_full :
  cover property (@(posedge clk) level_reg == (PTR_W + 1)'(DEPTH));

endmodule

bind mkb_order_queue mkb_order_queue_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_mkb_order_queue_sva (.*);
