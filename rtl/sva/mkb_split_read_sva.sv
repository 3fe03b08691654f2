// Markab-NTB read queue checker

`include "mkb_defs.vh"

module mkb_split_read_sva (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 launch_notag,
    input logic [          2:0] mrrs,
    input logic                 ingress_down,
    input logic [          5:0] read_count,
    input logic                 s_rr_valid,
    input logic                 m_npret_valid,
    input logic [          8:0] tag_free_count,
    input logic                 m_alloc_valid,
    input logic                 m_alloc_ready,
    input logic [`MKB_TA_W-1:0] m_alloc_rec,
    input logic                 m_ri_valid,
    input logic                 m_ri_ready,
    input logic [`MKB_RI_W-1:0] m_ri_rec,
    input logic [          5:0] queue_level_reg,
    input logic                 queue_push,
    input logic                 launch,
    input logic                 discard,
    input logic                 setup_valid_reg,
    input logic                 setup_bad_reg,
    input logic                 setup_uncor_reg,
    input logic                 setup_expired_reg,
    input logic                 cut_free,
    input logic                 cut_valid_reg,
    input logic [          5:0] setup_last_k,
    input logic                 alloc_fire,
    input logic                 cut_notag_reg,
    input logic                 cut_last_reg,
    input logic                 cut_first_reg,
    input logic [          5:0] cut_k_reg,
    input logic [          5:0] cut_last_k_reg,
    input logic [          6:0] cut_len_reg,
    input logic [         12:0] cut_bytes_reg,
    input logic [         11:0] cut_bcrem_reg,
    input logic [          1:0] ri_count_reg
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Reads owed an NPH credit
  int outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen || ingress_down) outstanding <= 0;
    else outstanding <= outstanding + int'(s_rr_valid) - int'(m_npret_valid);
  end

  // The queue never overflows while the requester keeps to its 32 NPH credits
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_push |-> queue_level_reg < 6'd32)
  else $error("read queue overflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) outstanding >= 0 && outstanding <= 32)
  else $error("read credits out of range: %0d", outstanding);

  // A read starts only with enough free tags, one tag per sub-request
  a_tags_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch && !launch_notag |-> {1'b0, tag_free_count} > {4'd0, setup_last_k})
  else $error("read started without its tags");

  // A forwarded read takes the step of the MRRS in force at its launch
  a_cut_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      launch && !launch_notag |=> cut_len_reg <= (($past(mrrs) == 3'd0) ? 7'd32 : 7'd64))
  else $error("first sub-request of %0d DW longer than the MRRS at launch", cut_len_reg);

  a_discard_bad :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) discard |-> setup_bad_reg && !launch)
  else $error("discarded a good read");

  // A record with an uncorrectable error never starts
  a_uncor_discarded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      setup_valid_reg && setup_uncor_reg |-> setup_bad_reg && !launch)
  else $error("read with an uncorrectable record started");

  a_chain_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc_fire && !cut_notag_reg |-> (cut_last_reg == (cut_k_reg == cut_last_k_reg)) &&
      cut_k_reg <= cut_last_k_reg)
  else $error("sub-request count does not match the cut");

  a_notag_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_alloc_valid && cut_notag_reg |-> cut_first_reg && cut_last_reg)
  else $error("NOTAG record is not a whole read");

  // The last sub-request holds exactly the bytes that remain
  a_bytes_close :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc_fire && cut_last_reg |-> {cut_bcrem_reg == 12'd0, cut_bcrem_reg} == cut_bytes_reg)
  else $error("byte counts of the chain do not add up");

  a_sub_len :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc_fire && !cut_notag_reg |-> cut_len_reg >= 7'd1 && cut_len_reg <= 7'd64)
  else $error("sub-request length out of range");

  // Expired head answered without tags
  a_expired_notag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc_fire && m_alloc_rec[`MKB_TA_EXPIRED] |-> m_alloc_rec[`MKB_TA_NOTAG])
  else $error("expired flag on a tagged allocation");

  a_expired_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      setup_valid_reg && setup_expired_reg && !setup_bad_reg && cut_free && !ingress_down |->
      launch)
  else $error("expired head read still waits");

  // Link down of the ingress side
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_count <= 6'd32)
  else $error("read count %0d above 32", read_count);

  a_down_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ingress_down |=> read_count == 6'd0)
  else $error("read queue not empty after link down");

  a_down_no_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ingress_down |-> !launch && !discard)
  else $error("read started while the ingress side is down");

  // A read of the old link makes no allocation after the down cycle, also in mid-chain
  a_down_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ingress_down |=> !cut_valid_reg)
  else $error("read still cut after link down");

  a_down_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ingress_down |=> !m_alloc_valid)
  else $error("allocation offered in the cycle after link down");

  a_down_no_npret :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ingress_down |=> !m_npret_valid)
  else $error("NPH credit returned for a read of a link that went down");

  // Handshakes
  // A read is withdrawn at link down, also in mid-chain.
  a_alloc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_alloc_valid && !m_alloc_ready && !ingress_down |=> m_alloc_valid && $stable(
      m_alloc_rec
  ))
  else $error("allocation record changed while stalled");

  a_ri_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_ri_valid && !m_ri_ready |=> m_ri_valid && $stable(
      m_ri_rec
  ))
  else $error("read item changed while stalled");

  a_ri_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ri_count_reg <= 2'd2)
  else $error("read item FIFO overflow");

  a_npret_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_npret_valid |-> outstanding > 0)
  else $error("NPH credit returned without a read");

endmodule

bind mkb_split_read mkb_split_read_sva u_mkb_split_read_sva (.*);
