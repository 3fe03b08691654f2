// Markab-NTB completion emitter checker

`include "mkb_defs.vh"

module mkb_cplbuf_emit_sva #(
    parameter int PL_DEPTH = 8,
    parameter int CP_DEPTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       ingress_down,
    input logic [2:0] rq_head_reg,
    input logic [3:0] rq_count_reg,
    input logic [7:0] rq_dead_reg,
    input logic       pg_valid_reg,
    input logic       pg_dead_reg,
    input logic       ip_valid_reg,
    input logic       ip_dead_reg,
    input logic [3:0] stg_valid_reg,
    input logic [3:0] stg_dead_reg,
    input logic [4:0] pl_count,
    input logic [4:0] cp_count,
    input logic [4:0] flight_lines_reg,
    input logic [3:0] flight_pieces_reg,
    input logic       push_valid,
    input logic       push_line_valid
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Records in the queue that are not marked
  function automatic logic live_queued();
    logic found;
    found = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (k < int'(rq_count_reg) && !rq_dead_reg[3'(int'(rq_head_reg)+k)]) found = 1'b1;
    end
    return found;
  endfunction

  // Everything in flight when the ingress side goes down is marked
  a_down_marks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ingress_down |=> !live_queued() && (!pg_valid_reg || pg_dead_reg) &&
      (!ip_valid_reg || ip_dead_reg) && (stg_valid_reg & ~stg_dead_reg) == 4'd0)
  else $error("record left unmarked by a link down");

  // The output stage stops a cycle after the down, and the output queues drop what it sends before
  a_down_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ingress_down |=> !push_valid && !push_line_valid)
  else $error("piece queued while the ingress side is down");

  // Queue space held never passes the queue depth
  a_line_claims :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(pl_count) + int'(flight_lines_reg) <= PL_DEPTH)
  else $error("payload lines claimed past the queue");

  a_piece_claims :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(cp_count) + int'(flight_pieces_reg) <= CP_DEPTH)
  else $error("piece records claimed past the queue");

endmodule

bind mkb_cplbuf_emit mkb_cplbuf_emit_sva #(
    .PL_DEPTH(PL_DEPTH),
    .CP_DEPTH(CP_DEPTH)
) u_mkb_cplbuf_emit_sva (.*);
