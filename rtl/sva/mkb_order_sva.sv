// Ordering queue checker

`include "mkb_defs.vh"

// The checker reads only a few fields of each record.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_order_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      usable,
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
    input logic                      arb_go,
    input logic [               3:0] arb_req,
    input logic [               3:0] arb_grant,
    input logic                      posted_send,
    input logic                      local_send,
    input logic                      np_take,
    input logic                      np_charged,
    input logic                      np_force,
    input logic                      np_par_bad,
    input logic                      np_head_valid,
    input logic                      np_gone,
    input logic                      cpl_take,
    input logic                      cpl_charged,
    input logic                      cpl_force,
    input logic                      cpl_par_bad,
    input logic                      cpl_head_valid,
    input logic [      `MKB_Q_W-1:0] posted_head_rec,
    input logic [      `MKB_Q_W-1:0] local_head_rec,
    input logic [      `MKB_Q_W-1:0] np_head_rec,
    input logic [      `MKB_Q_W-1:0] cpl_head_rec,
    input logic [     `MKB_TAGS-1:0] cancel_vec,
    input logic                      m_npdrop_valid,
    input logic [    `MKB_TAG_W-1:0] m_npdrop_tag,
    input logic                      m_skip_valid,
    input logic                      m_log_valid,
    input logic                      m_log_local,
    input logic [    `MKB_EVT_N-1:0] m_evt_local,
    input logic [ `MKB_FC_HDR_W-1:0] limit_ph,
    input logic [`MKB_FC_DATA_W-1:0] limit_pd,
    input logic [ `MKB_FC_HDR_W-1:0] limit_nph,
    input logic [`MKB_FC_DATA_W-1:0] limit_npd,
    input logic                      inf_nph,
    input logic                      inf_npd,
    input logic [ `MKB_FC_HDR_W-1:0] consumed_nph,
    input logic [`MKB_FC_DATA_W-1:0] consumed_npd,
    input logic [ `MKB_FC_HDR_W-1:0] limit_cplh,
    input logic [`MKB_FC_DATA_W-1:0] limit_cpld,
    input logic                      inf_ph,
    input logic                      inf_pd,
    input logic                      inf_cplh,
    input logic                      inf_cpld,
    input logic [ `MKB_FC_HDR_W-1:0] consumed_ph,
    input logic [`MKB_FC_DATA_W-1:0] consumed_pd,
    input logic [ `MKB_FC_HDR_W-1:0] consumed_cplh,
    input logic [`MKB_FC_DATA_W-1:0] consumed_cpld
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int POSTED = 0;
  localparam int NUM_QUEUES = 4;

  // Header parity, computed apart from the design
  function automatic logic parity_ok(input logic [`MKB_Q_W-1:0] rec);
    logic [127:0] hdr;
    logic [  3:0] hpar;
    hdr  = rec[`MKB_Q_HDR];
    hpar = rec[`MKB_Q_HPAR];
    return !(^{hdr[31:0], hpar[0]}) && !(^{hdr[63:32], hpar[1]}) && !(^{hdr[95:64], hpar[2]}) &&
           !(hdr[29] && ^{hdr[127:96], hpar[3]});
  endfunction

  // Credit class of a header
  function automatic logic [1:0] class_of(input logic [`MKB_HDR_W-1:0] hdr);
    if (hdr[`MKB_H_TYPE] == `MKB_TYPE_CPL) return `MKB_CLASS_CPL;
    if (hdr[`MKB_H_TYPE] == `MKB_TYPE_MEM && !hdr[30]) return `MKB_CLASS_NP;
    return `MKB_CLASS_P;
  endfunction

  // Round-robin winner after the last one
  function automatic logic [3:0] round_robin(input logic [1:0] last, input logic [3:0] req);
    for (int step = 1; step <= 4; step++) begin
      if (req[2'(int'(last)+step)]) return 4'd1 << 2'(int'(last) + step);
    end
    return 4'd0;
  endfunction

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

  // Output handshake holds until taken, except when the link goes down
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (m_tx_valid && !m_tx_ready) |=> (flush || (m_tx_valid && $stable(
      m_tx_rec
  ))));
  a_tx_quiet_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush |-> !m_tx_valid);

  // Local completion records carry no posted fields
  a_lq_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_lq_valid |-> (s_lq_rec[`MKB_Q_KIND] ==
  `MKB_KIND_TLP
  && s_lq_rec[`MKB_Q_RCNT] == '0 && s_lq_rec[`MKB_Q_SRC] != `MKB_SRC_PBUF));

  // Select only a requesting head, only when the output can take it, in turn
  logic [1:0] last_win_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) last_win_reg <= 2'd0;
    else if (arb_grant[0]) last_win_reg <= 2'd0;
    else if (arb_grant[1]) last_win_reg <= 2'd1;
    else if (arb_grant[2]) last_win_reg <= 2'd2;
    else if (arb_grant[3]) last_win_reg <= 2'd3;
  end

  a_grant_needs_go :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) arb_grant != '0 |-> arb_go);
  a_grant_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) arb_go |-> arb_grant == round_robin(
      last_win_reg, arb_req
  ));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (arb_grant & ~arb_req) == '0);
  a_grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (arb_go && arb_req != '0) |-> arb_grant != '0);

  // Posted is passed over at most three times in a row, each time by a head
  // that was sent, never by one waiting for credits or its fence. The bound
  // is one expression over registered state, as the formal proof takes it.
  logic [2:0] posted_passes_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      posted_passes_reg <= 3'd0;
    end else if (arb_grant[POSTED] || !arb_req[POSTED]) begin
      posted_passes_reg <= 3'd0;
    end else if (arb_go) begin
      posted_passes_reg <= posted_passes_reg + 3'd1;
    end
  end

  a_posted_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) posted_passes_reg < 3'(NUM_QUEUES));
  a_posted_passed_by_a_send :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arb_go && arb_req[POSTED] && !arb_grant[POSTED] |-> (arb_grant & ~4'b0001) != '0);

  // A stalled read or completion head never asks
  a_np_stall_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arb_req[2] && !np_par_bad |-> (inf_nph || hdr_fits(
      limit_nph, consumed_nph
  )));
  a_cpl_stall_silent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      arb_req[3] && !cpl_par_bad |-> (inf_cplh || hdr_fits(
      limit_cplh, consumed_cplh
  )));

  // Credits never overrun the limit
  a_ph_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) posted_send |-> (inf_ph || hdr_fits(
      limit_ph, consumed_ph
  )));
  a_pd_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) posted_send |-> (inf_pd || data_fits(
      limit_pd, consumed_pd, data_need(posted_head_rec[`MKB_Q_HDR])
  )));
  a_cplh_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) local_send |-> (inf_cplh || hdr_fits(
      limit_cplh, consumed_cplh
  )));
  a_cpld_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) local_send |-> (inf_cpld || data_fits(
      limit_cpld, consumed_cpld, data_need(local_head_rec[`MKB_Q_HDR])
  )));

  a_nph_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) np_charged |-> (inf_nph || hdr_fits(
      limit_nph, consumed_nph
  )));
  a_npd_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) np_charged && data_need(
      np_head_rec[`MKB_Q_HDR]
  ) != '0 |-> (inf_npd || data_fits(
      limit_npd, consumed_npd, data_need(np_head_rec[`MKB_Q_HDR])
  )));
  a_cplh_fits_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cpl_charged |-> (inf_cplh || hdr_fits(
      limit_cplh, consumed_cplh
  )));
  a_cpld_fits_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cpl_charged |-> (inf_cpld || data_fits(
      limit_cpld, consumed_cpld, data_need(cpl_head_rec[`MKB_Q_HDR])
  )));
  a_one_charge :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {posted_send, local_send, np_take, cpl_take}
  ));

  // Cancelled reads are dropped, never sent, and reported with their tag
  a_cancelled_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_charged |-> !cancel_vec[np_head_rec[47:40]]);

  // A read dropped for a bad header reports the tag of DW1 when DW1 passes
  // parity, else that of the copy, and nothing when both fail
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dw1_ok(input logic [`MKB_Q_W-1:0] rec);
    return !(^{rec[63:32], rec[129]});
  endfunction

  function automatic logic copy_ok(input logic [`MKB_Q_W-1:0] rec);
    return !(^{rec[`MKB_Q_ETAG], rec[`MKB_Q_ETPAR]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_bad_read_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) np_take && !parity_ok(
      np_head_rec
  ) |-> !np_charged && np_gone);
  a_bad_read_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) np_take && !parity_ok(
      np_head_rec
  ) && (dw1_ok(
      np_head_rec
  ) || copy_ok(
      np_head_rec
  )) |=> m_npdrop_valid && m_npdrop_tag == $past(
      dw1_ok(np_head_rec) ? np_head_rec[47:40] : np_head_rec[`MKB_Q_ETAG]
  ));
  a_bad_read_unknown :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) np_take && !dw1_ok(
      np_head_rec
  ) && !copy_ok(
      np_head_rec
  ) |=> !m_npdrop_valid);
  a_no_bad_read_out :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && m_tx_rec[`MKB_Q_CHG_CLS] == `MKB_CLASS_NP |-> parity_ok(
      m_tx_rec
  ));
  a_drop_only_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_force && !flush |-> cancel_vec[np_head_rec[47:40]] || !usable);
  a_npdrop_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_force && !flush |=> m_npdrop_valid && m_npdrop_tag == $past(
      np_head_rec[47:40]
  ));
  a_no_request_unusable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_charged || posted_send && posted_head_rec[`MKB_Q_SRC] inside {`MKB_SRC_PBUF, `MKB_SRC_INLINE}
      |-> usable)
  else $error("request selected toward a side that is not usable");
  a_forwarded_completion_flushed_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cpl_force |-> flush);
  a_skip_for_lines :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_force && cpl_head_rec[`MKB_Q_SRC] == `MKB_SRC_CPLBUF |=> m_skip_valid);

  // Fences are honored at selection
  a_fence_at_select :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      local_send |-> (local_head_rec[`MKB_Q_FDONE]
          || `MKB_FENCE_W'(retired_cnt - local_head_rec[`MKB_Q_FENCE]) < 16'h8000));
  a_np_fence_at_select :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      np_charged |-> (np_head_rec[`MKB_Q_FDONE]
          || `MKB_FENCE_W'(retired_cnt - np_head_rec[`MKB_Q_FENCE]) < 16'h8000));
  a_cpl_fence_at_select :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cpl_charged |-> (cpl_head_rec[`MKB_Q_FDONE]
          || `MKB_FENCE_W'(retired_cnt - cpl_head_rec[`MKB_Q_FENCE]) < 16'h8000));


  // The record handed on carries what was charged for it, nothing for a bad header
  a_charge_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tx_valid && parity_ok(
      m_tx_rec
  ) |-> m_tx_rec[`MKB_Q_CHG_HDR] == 1'b1 && m_tx_rec[`MKB_Q_CHG_CLS] == class_of(
      m_tx_rec[`MKB_Q_HDR]
  ) && `MKB_FC_DATA_W'(m_tx_rec[`MKB_Q_CHG_DATA]) == data_need(
      m_tx_rec[`MKB_Q_HDR]
  ));
  a_bad_header_uncharged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tx_valid && !parity_ok(
      m_tx_rec
  ) |-> m_tx_rec[`MKB_Q_CHG_HDR] == 1'b0 && m_tx_rec[`MKB_Q_CHG_DATA] == '0 &&
      m_tx_rec[`MKB_Q_CHG_CLS] != `MKB_CLASS_P);

  // Parity discards here are logged once, on one side
  a_log_with_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_log_valid == (m_evt[`MKB_EVT_HDR_PARITY] || m_evt_local[`MKB_EVT_HDR_PARITY]));
  a_log_side :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_log_valid |-> m_log_local == m_evt_local[`MKB_EVT_HDR_PARITY]);

  // Every discarded slot reports a reason
  a_odisc_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_odisc_valid |-> (m_evt[`MKB_EVT_PEER_DROP] || m_evt[`MKB_EVT_HDR_PARITY]
          || $past(
      posted_head_rec[`MKB_Q_REPORTED]
  )));

  // A posted record with inline data is one or two DWs, charged PH 1 and PD 1
  a_inline_posted_charge :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && m_tx_rec[`MKB_Q_CHG_CLS] == `MKB_CLASS_P &&
      m_tx_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE |-> m_tx_rec[`MKB_Q_CHG_HDR] &&
      m_tx_rec[`MKB_Q_CHG_DATA] == `MKB_CHG_DATA_W'(1));

  // Coverage of the interesting corners
  c_posted_passed_three :
  cover property (@(posedge clk) posted_passes_reg == 3'd3 && arb_grant[POSTED]);
  c_np_cancel :
  cover property (@(posedge clk) np_force && !flush);
  c_np_unusable :
  cover property (@(posedge clk) np_force && !flush && !usable && !cancel_vec[np_head_rec[47:40]]);
  c_np_bad_copy :
  cover property (@(posedge clk) np_take && !dw1_ok(np_head_rec) && copy_ok(np_head_rec));
  c_np_bad_both :
  cover property (@(posedge clk) np_take && !dw1_ok(np_head_rec) && !copy_ok(np_head_rec));
  c_inline_posted :
  cover property (@(posedge clk) m_tx_valid && m_tx_ready &&
      m_tx_rec[`MKB_Q_CHG_CLS] == `MKB_CLASS_P && m_tx_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE);

endmodule

bind mkb_order mkb_order_sva u_mkb_order_sva (.*);
