// Ordering queue checker

`include "mkb_defs.vh"

// The checker reads only a few fields of each record.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_order_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      s_pq_valid,
    input logic                      s_pq_ready,
    input logic [      `MKB_Q_W-1:0] s_pq_rec,
    input logic                      s_lq_valid,
    input logic [      `MKB_Q_W-1:0] s_lq_rec,
    input logic                      m_tx_valid,
    input logic                      m_tx_ready,
    input logic [      `MKB_Q_W-1:0] m_tx_rec,
    input logic                      m_odisc_valid,
    input logic [    `MKB_EVT_N-1:0] m_evt,
    input logic [  `MKB_FENCE_W-1:0] retired_cnt,
    input logic [               3:0] posted_level_reg,
    input logic [               2:0] posted_head_reg,
    input logic [               9:0] posted_acc_reg   [ 0:7],
    input logic                      posted_write,
    input logic                      posted_pop,
    input logic [               5:0] local_level_reg,
    input logic [               4:0] local_tail_reg,
    input logic [  `MKB_FENCE_W-1:0] local_fence_reg  [0:31],
    input logic [              31:0] local_fdone_reg,
    input logic                      local_write,
    input logic                      local_leave,
    input logic                      arb_go,
    input logic [               1:0] arb_req,
    input logic [               1:0] arb_grant,
    input logic                      posted_send,
    input logic                      local_send,
    input logic [      `MKB_Q_W-1:0] posted_head_rec,
    input logic [      `MKB_Q_W-1:0] local_head_rec,
    input logic [ `MKB_FC_HDR_W-1:0] limit_ph_reg,
    input logic [`MKB_FC_DATA_W-1:0] limit_pd_reg,
    input logic [ `MKB_FC_HDR_W-1:0] limit_cplh_reg,
    input logic [`MKB_FC_DATA_W-1:0] limit_cpld_reg,
    input logic                      inf_ph_reg,
    input logic                      inf_pd_reg,
    input logic                      inf_cplh_reg,
    input logic                      inf_cpld_reg,
    input logic [ `MKB_FC_HDR_W-1:0] consumed_ph_reg,
    input logic [`MKB_FC_DATA_W-1:0] consumed_pd_reg,
    input logic [ `MKB_FC_HDR_W-1:0] consumed_cplh_reg,
    input logic [`MKB_FC_DATA_W-1:0] consumed_cpld_reg
);

  localparam int POSTED = 0;
  localparam int NUM_CLASSES = 2;

  // Data credits of a header, computed apart from the design
  function automatic logic [`MKB_FC_DATA_W-1:0] data_need(input logic [`MKB_HDR_W-1:0] hdr);
    logic [2:0] fmt;
    int length;
    fmt = hdr[`MKB_H_FMT];
    length = int'(hdr[`MKB_H_LEN]);
    if (length == 0) length = 1024;
    if (fmt == `MKB_FMT_3DW_D || fmt == `MKB_FMT_4DW_D) begin
      return `MKB_FC_DATA_W'((length + 3) / 4);
    end
    return '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic hdr_fits(input logic [`MKB_FC_HDR_W-1:0] limit,
                                    input logic [`MKB_FC_HDR_W-1:0] consumed);
    logic [`MKB_FC_HDR_W-1:0] room;
    room = limit - consumed - 1'b1;
    return room <= (1 << (`MKB_FC_HDR_W - 1));
  endfunction

  function automatic logic data_fits(input logic [`MKB_FC_DATA_W-1:0] limit,
                                     input logic [`MKB_FC_DATA_W-1:0] consumed,
                                     input logic [`MKB_FC_DATA_W-1:0] need);
    logic [`MKB_FC_DATA_W-1:0] room;
    room = limit - consumed - need;
    return room <= (1 << (`MKB_FC_DATA_W - 1));
  endfunction

  // Queues never overflow
  a_posted_level :
  assert property (@(posedge clk) disable iff (!rst_n) posted_level_reg <= 4'd8);
  a_posted_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      posted_write |-> (posted_level_reg < 4'd8 || posted_pop));
  a_local_level :
  assert property (@(posedge clk) disable iff (!rst_n) local_level_reg <= 6'd32);
  a_local_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_write |-> (local_level_reg < 6'd32 || local_leave));

  // Output handshake holds until taken, except when the link goes down
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_tx_valid && !m_tx_ready) |=> (flush || (m_tx_valid && $stable(
      m_tx_rec
  ))));
  a_tx_quiet_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !m_tx_valid);

  // Local completion records carry no posted fields
  a_lq_record :
  assert property (@(posedge clk) disable iff (!rst_n) s_lq_valid |-> (s_lq_rec[`MKB_Q_KIND] ==
  `MKB_KIND_TLP
  && s_lq_rec[`MKB_Q_RCNT] == '0 && s_lq_rec[`MKB_Q_SRC] != `MKB_SRC_PBUF));

  // Select only a requesting head, only when the output can take it, in turn
  logic last_win_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) last_win_reg <= 1'b0;
    else if (arb_grant != '0) last_win_reg <= arb_grant[1];
  end

  a_grant_needs_go :
  assert property (@(posedge clk) disable iff (!rst_n) arb_grant != '0 |-> arb_go);
  a_grant_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_go && (arb_req == 2'b11) |-> !arb_grant[last_win_reg]);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & ~arb_req) == '0);
  a_grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_go && arb_req != '0) |-> arb_grant != '0);

  // Posted head with credits is passed over at most NUM_CLASSES - 1 times
  int unsigned posted_passes;
  logic posted_passed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_passes <= 0;
    end else if (arb_grant[POSTED] || !arb_req[POSTED]) begin
      posted_passes <= 0;
    end else if (arb_go) begin
      posted_passes <= posted_passes + 1;
    end
  end

  a_posted_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n) posted_passes < NUM_CLASSES);

  // Posted never waits twice in a row behind another class, same as the proof
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_passed_reg <= 1'b0;
    end else if (arb_go && arb_req[POSTED]) begin
      posted_passed_reg <= !arb_grant[POSTED];
    end else if (!arb_req[POSTED]) begin
      posted_passed_reg <= 1'b0;
    end
  end

  a_posted_not_passed_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      (posted_passed_reg && arb_go && arb_req[POSTED]) |-> arb_grant[POSTED]);

  // Credits never overrun the limit
  a_ph_fits :
  assert property (@(posedge clk) disable iff (!rst_n) posted_send |-> (inf_ph_reg || hdr_fits(
      limit_ph_reg, consumed_ph_reg
  )));
  a_pd_fits :
  assert property (@(posedge clk) disable iff (!rst_n) posted_send |-> (inf_pd_reg || data_fits(
      limit_pd_reg, consumed_pd_reg, data_need(posted_head_rec[`MKB_Q_HDR])
  )));
  a_cplh_fits :
  assert property (@(posedge clk) disable iff (!rst_n) local_send |-> (inf_cplh_reg || hdr_fits(
      limit_cplh_reg, consumed_cplh_reg
  )));
  a_cpld_fits :
  assert property (@(posedge clk) disable iff (!rst_n) local_send |-> (inf_cpld_reg || data_fits(
      limit_cpld_reg, consumed_cpld_reg, data_need(local_head_rec[`MKB_Q_HDR])
  )));

  // Fences are honored at selection
  a_fence_at_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_send |-> (local_head_rec[`MKB_Q_FDONE]
          || `MKB_FENCE_W'(retired_cnt - local_head_rec[`MKB_Q_FENCE]) < 16'h8000));

  // The sweep marks a fence only once it is reached
  for (genvar slot = 0; slot < 32; slot++) begin : g_fdone
    a_fdone_reached :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!local_fdone_reg[slot] && !(local_write && local_tail_reg == 5'(slot)))
        |=> (!local_fdone_reg[slot]
            || `MKB_FENCE_W'($past(
        retired_cnt
    ) - local_fence_reg[slot]) < 16'h8000));
  end

  // Retired count equals the counts taken in less the counts still queued
  logic [`MKB_FENCE_W-1:0] taken_total;
  logic [`MKB_FENCE_W-1:0] queued_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_total <= '0;
    end else if (s_pq_valid && s_pq_ready) begin
      taken_total <= taken_total + `MKB_FENCE_W'(s_pq_rec[`MKB_Q_RCNT]);
    end
  end

  always_comb begin
    queued_total = '0;
    for (int index = 0; index < 8; index++) begin
      if ({1'b0, 3'(index - int'(posted_head_reg))} < posted_level_reg) begin
        queued_total = queued_total + `MKB_FENCE_W'(posted_acc_reg[index]);
      end
    end
  end

  a_retire_sum :
  assert property (@(posedge clk) disable iff (!rst_n) retired_cnt + queued_total == taken_total);

  // Retired count advances by exactly the counts that left this cycle
  logic [`MKB_FENCE_W-1:0] left_total;
  logic in_take;
  logic in_retire_item;

  always_comb begin
    in_take = s_pq_valid && s_pq_ready;
    in_retire_item = s_pq_rec[`MKB_Q_KIND] == `MKB_KIND_RETIRE;
    left_total = '0;
    if (posted_pop) left_total = `MKB_FENCE_W'(posted_acc_reg[posted_head_reg]);
    if (in_take && !in_retire_item && !posted_write) begin
      left_total = left_total + `MKB_FENCE_W'(s_pq_rec[`MKB_Q_RCNT]);
    end
    if (in_take && in_retire_item
        && (posted_level_reg == 4'd0 || (posted_level_reg == 4'd1 && posted_pop))) begin
      left_total = left_total + `MKB_FENCE_W'(s_pq_rec[`MKB_Q_RCNT]);
    end
  end

  a_retire_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 retired_cnt == `MKB_FENCE_W'($past(
      retired_cnt
  ) + $past(
      left_total
  )));

  // The record handed on carries what was charged for it
  a_charge_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid |-> m_tx_rec[`MKB_Q_CHG_HDR] == 1'b1
          && m_tx_rec[`MKB_Q_CHG_CLS]
             == ((m_tx_rec[28:24] == `MKB_TYPE_CPL) ? 2'd2 : 2'd0)
          && `MKB_FC_DATA_W'(m_tx_rec[`MKB_Q_CHG_DATA]) == data_need(
      m_tx_rec[`MKB_Q_HDR]
  ));

  // Every discarded slot reports a reason
  a_odisc_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_odisc_valid |-> (m_evt[`MKB_EVT_PEER_DROP] || m_evt[`MKB_EVT_HDR_PARITY]));

  // Coverage of the interesting corners
  c_posted_passed :
  cover property (@(posedge clk) posted_passed_reg && arb_req[POSTED] && arb_grant[POSTED]);
  c_local_full :
  cover property (@(posedge clk) local_level_reg == 6'd32);
  c_posted_full :
  cover property (@(posedge clk) posted_level_reg == 4'd8);

endmodule

bind mkb_order mkb_order_sva u_mkb_order_sva (.*);
