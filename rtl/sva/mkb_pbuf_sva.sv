// Markab-NTB posted buffer checker

`include "mkb_defs.vh"

module mkb_pbuf_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         down,
    input logic                         func_reset,
    input logic [                  1:0] s_pa_valid,
    input logic [ 2*`MKB_PB_SLOT_W-1:0] s_pa_slot,
    input logic [ 2*`MKB_PB_UNIT_W-1:0] s_pa_unit,
    input logic [2*`MKB_PB_UNITS_W-1:0] s_pa_units,
    input logic                         m_slot_valid,
    input logic [   `MKB_PB_SLOT_W-1:0] m_slot_idx,
    input logic [        `MKB_PD_W-1:0] m_slot_desc,
    input logic [       `MKB_END_W-1:0] m_slot_end,
    input logic [   `MKB_PB_UNIT_W-1:0] m_slot_unit,
    input logic                         take_valid,
    input logic [   `MKB_PB_UNIT_W-1:0] take_unit,
    input logic [       `MKB_END_W-1:0] take_end,
    input logic                         m_slot_pop,
    input logic                         m_popped_old,
    input logic [     `MKB_PB_SLOT_W:0] old_left_reg,
    input logic                         s_disc_valid,
    input logic [   `MKB_PB_SLOT_W-1:0] s_disc_slot,
    input logic                         s_odisc_valid,
    input logic [   `MKB_PB_SLOT_W-1:0] s_odisc_slot,
    input logic                         s_rel_valid,
    input logic [   `MKB_PB_SLOT_W-1:0] s_rel_slot,
    input logic                         s_rd_valid,
    input logic                         s_rd_ready,
    input logic [   `MKB_PB_LINE_W-1:0] s_rd_line,
    input logic [                  4:0] s_rd_last_dw,
    input logic [   `MKB_PB_SLOT_W-1:0] s_rd_slot,
    input logic                         s_rd_hold,
    input logic [                  1:0] s_rd_rotate,
    input logic                         m_rd_valid,
    input logic [   `MKB_FC_HRET_W-1:0] m_fc_ph_ret,
    input logic [   `MKB_FC_DRET_W-1:0] m_fc_pd_ret,
    input logic                         m_hold,
    input logic [     `MKB_PB_SLOT_W:0] null_held,
    input logic [     `MKB_PB_SLOT_W:0] room_slots,
    input logic [     `MKB_PB_SLOT_W:0] free_slots_reg,
    input logic [     `MKB_PB_UNIT_W:0] free_units_reg,
    input logic                         merge_valid,
    input logic [    `MKB_PB_DWP_W-1:0] merge_ptr,
    input logic [                  5:0] merge_count,
    input logic                         queue_overflow,
    input logic                         rd_accept,
    input logic [     `MKB_PB_SLOT_W:0] alloc_cnt,
    input logic [     `MKB_PB_SLOT_W:0] take_cnt,
    input logic [     `MKB_PB_SLOT_W:0] head_cnt,
    input logic [   `MKB_PB_UNIT_W+1:0] unit_tail,
    input logic [   `MKB_PB_UNIT_W+1:0] unit_head,
    input logic [    `MKB_PB_SLOTS-1:0] done_flags,
    input logic                         free_valid,
    input logic [                 13:0] owed_ph,
    input logic [                 13:0] owed_pd,
    input logic [                 13:0] allowed_ph,
    input logic [                 13:0] allowed_pd,
    input logic                         credit_init,
    input logic                         reopen,
    input logic                         port_init_valid,
    input logic [    `MKB_FC_HDR_W-1:0] m_fc_init_ph,
    input logic [   `MKB_FC_DATA_W-1:0] m_fc_init_pd,
    input logic [     `MKB_PB_SLOT_W:0] pending_slots_reg,
    input logic [     `MKB_PB_UNIT_W:0] pending_units_reg,
    input logic [   `MKB_PB_UNIT_W+1:0] rd_start,
    input logic                         rd_written,
    input logic [    `MKB_PB_DWP_W+1:0] write_pos
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam SLOT_W = `MKB_PB_SLOT_W;
  localparam UNIT_W = `MKB_PB_UNIT_W;
  localparam PTR_W = `MKB_PB_DWP_W;

  // Live window of the ring in DWs
  wire [UNIT_W+1:0] live_units = unit_tail - unit_head;
  wire [PTR_W:0] live_dw = {live_units[UNIT_W:0], 2'b00};
  wire [PTR_W-1:0] write_from_head = merge_ptr - {unit_head[UNIT_W-1:0], 2'b00};

  // Slot index relative to the free head
  function automatic logic in_taken(input logic [SLOT_W-1:0] slot);
    logic [SLOT_W:0] rel;
    logic [SLOT_W:0] taken;
    rel   = {1'b0, slot - head_cnt[SLOT_W-1:0]};
    taken = take_cnt - head_cnt;
    return rel < taken;
  endfunction

  // Ring writes stay inside allocated, unfreed units
  a_write_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_valid |-> ({1'b0, write_from_head} + {7'd0, merge_count}) <= live_dw)
  else $error("ring write outside the live window");

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !queue_overflow)
  else $error("spilled line not written in the next cycle, or a write while sweeping");

  a_live_units :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ({1'b0, free_units_reg} + live_units) == (`MKB_PB_UNITS + 0))
  else $error("free units disagree with the live window");

  a_live_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ({1'b0, free_slots_reg} + {1'b0, alloc_cnt - head_cnt}) == (`MKB_PB_SLOTS + 0))
  else $error("free slots disagree with the live slots");

  // Allocation follows the counters
  a_alloc_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_pa_valid[0] |-> s_pa_slot[SLOT_W-1:0] == alloc_cnt[SLOT_W-1:0])
  else $error("lane 0 allocation out of order");

  a_alloc_unit0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_pa_valid[0] && s_pa_units[`MKB_PB_UNITS_W-1:0] != 0 |-> s_pa_unit[UNIT_W-1:0] == unit_tail[UNIT_W-1:0])
  else $error("lane 0 start unit is not the ring tail");

  a_alloc_slot1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_pa_valid[1] |-> s_pa_slot[2*SLOT_W-1:SLOT_W] == alloc_cnt[SLOT_W-1:0] + {{(SLOT_W - 1) {1'b0}}, s_pa_valid[0]})
  else $error("lane 1 allocation out of order");

  a_alloc_unit1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_pa_valid[1] && s_pa_units[2*`MKB_PB_UNITS_W-1:`MKB_PB_UNITS_W] != 0 |->
      s_pa_unit[2*UNIT_W-1:UNIT_W] == unit_tail[UNIT_W-1:0] +
      (s_pa_valid[0] ? {{(UNIT_W - `MKB_PB_UNITS_W) {1'b0}}, s_pa_units[`MKB_PB_UNITS_W-1:0]} : {UNIT_W{1'b0}}))
  else $error("lane 1 start unit is not the ring tail");

  a_alloc_space :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_pa_valid[0] |-> room_slots != 0)
  else $error("allocation with no free slot");

  // Slots are taken and freed in order, each done once
  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (take_cnt - head_cnt) <= (alloc_cnt - head_cnt))
  else $error("take pointer passed the allocation pointer");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_slot_pop |-> m_slot_valid)
  else $error("pop without an offered slot");

  a_done_rel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_rel_valid |-> in_taken(
      s_rel_slot
  ) && !done_flags[s_rel_slot])
  else $error("release of a slot that is not taken or already done");

  a_done_disc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_disc_valid |-> in_taken(
      s_disc_slot
  ) && !done_flags[s_disc_slot])
  else $error("discard of a slot that is not taken or already done");

  a_done_odisc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_odisc_valid |-> in_taken(
      s_odisc_slot
  ) && !done_flags[s_odisc_slot])
  else $error("order discard of a slot that is not taken or already done");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(s_rel_valid && s_disc_valid && s_rel_slot == s_disc_slot) &&
      !(s_rel_valid && s_odisc_valid && s_rel_slot == s_odisc_slot) &&
      !(s_disc_valid && s_odisc_valid && s_disc_slot == s_odisc_slot))
  else $error("two done reports for one slot in one cycle");

  a_free_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      free_valid |-> done_flags[head_cnt[SLOT_W-1:0]] && head_cnt != take_cnt)
  else $error("slot freed out of order");

  // Offer is stable until popped
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_slot_valid && !m_slot_pop |=> m_slot_valid && $stable(
      m_slot_idx
  ) && $stable(
      m_slot_desc
  ))
  else $error("offered slot changed before pop");

  // The registered offer is the record at the take pointer
  a_offer_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_slot_valid == take_valid && m_slot_end == take_end && (!take_valid || m_slot_unit == take_unit))
  else $error("offer %0d/%0d/%0d, records %0d/%0d/%0d", m_slot_valid, m_slot_unit, m_slot_end,
              take_valid, take_unit, take_end);

  // Credits: owed never negative, returns within the cap. A nullified end
  // reaches owed a few cycles after the partner may reuse its credits, so
  // owed is allowed below zero by no more than the pending consumption.
  a_owed_ph :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) credit_init || ($signed(
      owed_ph
  ) + $signed(
      {7'd0, pending_slots_reg}
  )) >= 0)
  else $error("PH owed negative");

  a_owed_pd :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) credit_init || ($signed(
      owed_pd
  ) + $signed(
      {3'd0, pending_units_reg}
  )) >= 0)
  else $error("PD owed negative");

  a_ret_ph :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_fc_ph_ret != 0 |-> !(down && $past(down)) && !$past(
      credit_init
  ) && ($signed(
      $past(owed_ph)
  ) + $signed(
      {12'd0, m_fc_ph_ret}
  )) <= $signed(
      $past(allowed_ph)
  ))
  else $error("PH return above the formula");

  a_ret_pd :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_fc_pd_ret != 0 |-> !(down && $past(down)) && !$past(
      credit_init
  ) && ($signed(
      $past(owed_pd)
  ) + $signed(
      {7'd0, m_fc_pd_ret}
  )) <= $signed(
      $past(allowed_pd)
  ))
  else $error("PD return above the formula");

  // rx loads owed in the cycle after down without its own allocations, so it allocates none then
  a_no_alloc_after_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !down && $past(down) |-> s_pa_valid == 2'b00)
  else $error("allocation in the cycle after down");

  // The advertisement stays as the partner may have taken it until the side goes down again
  a_adv_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      port_init_valid && !reopen |=> $stable(m_fc_init_ph) && $stable(m_fc_init_pd))
  else $error("advertisement changed after init_valid was seen");

  // The stream is held exactly while a nullified slot is held and owed reaches into the reserve
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> m_hold == $past(
      !credit_init && null_held != 0 && ($signed(
          owed_ph
      ) + $signed(
          14'(`MKB_FC_PH_RES)
      ) > $signed(
          {7'd0, free_slots_reg}
      ) || $signed(
          owed_pd
      ) + $signed(
          14'(`MKB_FC_PD_RES)
      ) > $signed(
          {3'd0, free_units_reg}
      ))
  ))
  else $error("m_hold disagrees with owed, free space and nullified slots");

  // Read handshake and response timing
  // The reader withdraws a waiting request at a down of its own link, which this unit does not
  // see, so only a request that stays must keep its fields. mkb_tx_sva checks the withdrawal.
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_rd_valid && !s_rd_ready |=> !s_rd_valid || $stable(
      s_rd_line
  ) && $stable(
      s_rd_last_dw
  ) && $stable(
      s_rd_slot
  ) && $stable(
      s_rd_hold
  ) && $stable(
      s_rd_rotate
  ))
  else $error("read request changed while waiting");

  // The splitter leaves a poisoned write that cuts through unpopped until its end is known,
  // while the transmitter already reads it, so the offered slot counts as live too
  a_rd_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_rd_valid |-> in_taken(
      s_rd_slot
  ) || (m_slot_valid && s_rd_slot == m_slot_idx && (m_slot_end == `MKB_END_PENDING || m_slot_pop)))
  else $error("read of a slot that is not live");

  // Written test against the slot start
  // The request's DW is written when it lies below the write position, both counted from the
  // start of its own slot. A slot that starts ahead of the write position gives a negative
  // distance. The unit decides the same from the free head, so both must agree on every request.
  wire [PTR_W+1:0] rule_start_dw = {rd_start, 2'b00};
  wire [PTR_W-1:0] rule_need_dist = {s_rd_line, s_rd_last_dw} - rule_start_dw[PTR_W-1:0];
  wire [PTR_W+1:0] rule_written_dist = write_pos - rule_start_dw;
  wire rule_written = !rule_written_dist[PTR_W+1] && (rule_written_dist > {2'b00, rule_need_dist});

  a_rd_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_rd_valid |-> rd_written == rule_written)
  else $error("written test %0d from the head, %0d from the slot start", rd_written, rule_written);

  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_accept |-> ##2 m_rd_valid)
  else $error("read response not two cycles after acceptance");

  a_rd_spurious :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_rd_valid |-> $past(
      rd_accept, 2
  ))
  else $error("read response without an accepted read");

  // Old records are a prefix of those waiting to be taken
  a_old_within_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      old_left_reg <= alloc_cnt - take_cnt)
  else $error("%0d old records with %0d waiting", old_left_reg, alloc_cnt - take_cnt);

  a_old_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_popped_old |-> $past(m_slot_pop))
  else $error("old record flagged without a pop");

  a_all_old_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(func_reset) |-> old_left_reg == alloc_cnt - take_cnt)
  else $error("records waiting through a function reset not all marked old");

endmodule

bind mkb_pbuf mkb_pbuf_sva u_mkb_pbuf_sva (.*);
