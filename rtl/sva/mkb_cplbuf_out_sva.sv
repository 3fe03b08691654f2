// Markab-NTB completion buffer output queue checker

`include "mkb_defs.vh"

module mkb_cplbuf_out_sva #(
    parameter int PL_DEPTH = 8,
    parameter int CP_DEPTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       ingress_down,
    input logic       s_push_valid,
    input logic       s_line_valid,
    input logic [1:0] s_push_lines,
    input logic [PL_DEPTH-1:0] pl_skip_reg,
    input logic [$clog2(PL_DEPTH)-1:0] pl_head_reg,
    input logic       head_skip_reg,
    input logic [4:0] pl_count_reg,
    input logic [4:0] pl_unsent_reg,
    input logic [4:0] pl_released_reg,
    input logic [4:0] cp_count,
    input logic [1:0] skid_count_reg,
    input logic       inflight_reg,
    input logic [6:0] wr_n_reg,
    input logic [6:0] issue_n_reg,
    input logic [6:0] pop_n_reg,
    input logic [6:0] left_n_reg,
    input logic       out_valid_reg,
    input logic       m_cp_valid
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Queues stay within their depths
  a_lines_fit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(pl_count_reg) <= PL_DEPTH)
  else $error("payload line queue past its depth");

  a_head_skip :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_skip_reg == pl_skip_reg[pl_head_reg])
  else $error("registered skip flag differs from the head line");

  a_lines_released :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pl_released_reg == 5'(pl_count_reg - pl_unsent_reg) && pl_unsent_reg <= pl_count_reg)
  else $error("released line count out of step with the queue");

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cp_count == 5'(wr_n_reg - left_n_reg))
  else $error("registered record count differs from the record counters");

  a_records_fit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(cp_count) <= CP_DEPTH)
  else $error("record store past its depth");

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      7'(issue_n_reg - pop_n_reg) <= 7'(cp_count) &&
      int'(skid_count_reg) + int'(inflight_reg) <= 2 &&
      7'(issue_n_reg - pop_n_reg) == 7'(skid_count_reg) + 7'(inflight_reg) &&
      7'(pop_n_reg - left_n_reg) == 7'(out_valid_reg))
  else $error("record read out of order");

  a_push_lines :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_push_valid |-> s_push_lines != 2'd3)
  else $error("piece pushed with three lines");

  // A link down drops every unreleased record and its lines
  a_down_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ingress_down |=> cp_count == 5'd0 && pl_unsent_reg == 5'd0 && !m_cp_valid)
  else $error("pieces of a link that went down kept");

  // The emitter may still push in the first cycle of down, and that push is dropped
  a_down_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ingress_down |=> !s_push_valid && !s_line_valid)
  else $error("piece pushed while the ingress side is down");

endmodule

bind mkb_cplbuf_out mkb_cplbuf_out_sva #(
    .PL_DEPTH(PL_DEPTH),
    .CP_DEPTH(CP_DEPTH)
) u_mkb_cplbuf_out_sva (.*);
