// Header editor checker

`include "mkb_defs.vh"

// The checker reads only a few fields of each record.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_edit_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    down,
    input logic                    s_pi_valid,
    input logic                    s_pi_ready,
    input logic [   `MKB_PI_W-1:0] s_pi_rec,
    input logic                    s_lr_valid,
    input logic                    s_lr_ready,
    input logic [   `MKB_LR_W-1:0] s_lr_rec,
    input logic                    m_pq_valid,
    input logic                    m_pq_ready,
    input logic [    `MKB_Q_W-1:0] m_pq_rec,
    input logic                    m_lq_valid,
    input logic                    m_lq_ready,
    input logic [    `MKB_Q_W-1:0] m_lq_rec,
    input logic                    s_ri_valid,
    input logic                    s_ri_ready,
    input logic [   `MKB_RI_W-1:0] s_ri_rec,
    input logic                    s_cp_valid,
    input logic                    s_cp_ready,
    input logic [   `MKB_CP_W-1:0] s_cp_rec,
    input logic                    m_nq_valid,
    input logic                    m_nq_ready,
    input logic [    `MKB_Q_W-1:0] m_nq_rec,
    input logic                    m_cq_valid,
    input logic                    m_cq_ready,
    input logic [    `MKB_Q_W-1:0] m_cq_rec,
    input logic                    m_log_valid,
    input logic                    m_log_local,
    input logic                    pi_bad,
    input logic                    ri_bad,
    input logic                    take_ri,
    input logic                    take_cp,
    input logic                    pi_report_reg,
    input logic                    ri_report_reg,
    input logic                    lr_report_reg,
    input logic                    pi_retire,
    input logic                    take_pi,
    input logic                    take_msg,
    input logic                    take_local,
    input logic                    msg_valid_reg,
    input logic                    pq_local_reg,
    input logic                    lq_spoil_reg,
    input logic                    nq_spoil_reg,
    input logic                    cq_spoil_reg,
    input logic                    irq_take,
    input logic [    `MKB_Q_W-1:0] irq_rec,
    input logic [`MKB_FENCE_W-1:0] retired_cnt,
    input logic                    s_msi_valid,
    input logic                    s_msi_ready,
    input logic [            63:0] s_msi_addr,
    input logic [            31:0] s_msi_data,
    input logic                    s_msi_fenced,
    input logic [`MKB_FENCE_W-1:0] s_msi_fence,
    input logic                    s_msg_valid,
    input logic                    s_msg_ready,
    input logic [             7:0] s_msg_code
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  function automatic logic parity_ok(input logic [`MKB_Q_W-1:0] rec);
    logic [127:0] hdr;
    logic [  3:0] hpar;
    hdr  = rec[`MKB_Q_HDR];
    hpar = rec[`MKB_Q_HPAR];
    return !(^{hdr[31:0], hpar[0]}) && !(^{hdr[63:32], hpar[1]}) &&
           !(^{hdr[95:64], hpar[2]}) && !(^{hdr[127:96], hpar[3]});
  endfunction

  // Count local records owed to each output
  wire lr_take = s_lr_valid && s_lr_ready;
  wire lr_message = s_lr_rec[`MKB_LR_KIND] == `MKB_LK_PME_TO_ACK;
  wire pq_message = (m_pq_rec[`MKB_Q_KIND] == `MKB_KIND_TLP) && pq_local_reg &&
      (m_pq_rec[`MKB_Q_SRC] == `MKB_SRC_NONE) &&
      (m_pq_rec[`MKB_H_MSGCODE] == `MKB_MSG_PME_TO_ACK);
  int lq_owed;
  int msg_owed;
  logic lq_bad_reg;
  logic pme_bad_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      lq_owed  <= 0;
      msg_owed <= 0;
    end else begin
      lq_owed <= lq_owed + int'(lr_take && !lr_message) - int'(m_lq_valid && m_lq_ready);
      msg_owed <= msg_owed + int'(lr_take && lr_message && !down) -
          int'(m_pq_valid && (m_pq_ready || down) && pq_message) - int'(msg_valid_reg && down);
    end
    if (lr_take && !lr_message) lq_bad_reg <= ^s_lr_rec;
    if (lr_take && lr_message) pme_bad_reg <= ^s_lr_rec;
  end

  // Every accepted local record makes exactly one entry, unless a down drops a message
  a_lr_one_lq_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lq_owed == int'(m_lq_valid));
  a_lr_one_message :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      msg_owed == int'(msg_valid_reg) + int'(m_pq_valid && pq_message));

  // Output header parity is bad exactly for a bad record or one caught by a down
  a_lq_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lr_take && !lr_message |=> parity_ok(
      m_lq_rec
  ) == !(lq_bad_reg || $past(
      down
  )));
  a_pq_local_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_local |=> parity_ok(
      m_pq_rec
  ) == !$past(
      take_msg && pme_bad_reg
  ));
  a_pq_item_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_pi && !pi_retire |=> parity_ok(
      m_pq_rec
  ) == !$past(
      pi_bad
  ));
  a_pq_item_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_pi_valid && s_pi_ready |=> m_pq_valid);

  // Handshake stability
  a_pq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pq_valid && !m_pq_ready && !down |=> m_pq_valid && $stable(
      m_pq_rec
  ));
  a_lq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_lq_valid && !m_lq_ready && !down |=> m_lq_valid && $stable(
      m_lq_rec
  ));
  a_pi_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_pi_valid && !s_pi_ready |=> s_pi_valid && $stable(
      s_pi_rec
  ));
  a_lr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_lr_valid && !s_lr_ready |=> s_lr_valid && $stable(
      s_lr_rec
  ));

  // Read items and completion pieces leave one cycle after they are taken
  a_nq_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_ri |=> m_nq_valid);
  a_cq_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_cp |=> m_cq_valid);
  a_nq_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_ri |=> parity_ok(
      m_nq_rec
  ) == !$past(
      ri_bad || down
  ));
  a_cq_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_cp |=> parity_ok(
      m_cq_rec
  ) == !$past(
      down
  ));
  a_cq_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_cq_valid |-> m_cq_rec[`MKB_Q_SRC] == `MKB_SRC_CPLBUF || m_cq_rec[`MKB_Q_SRC] == `MKB_SRC_NONE);
  a_nq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_nq_valid && !m_nq_ready && !down |=> m_nq_valid && $stable(
      m_nq_rec
  ));
  a_cq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_cq_valid && !m_cq_ready && !down |=> m_cq_valid && $stable(
      m_cq_rec
  ));
  a_ri_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_ri_valid && !s_ri_ready |=> s_ri_valid && $stable(
      s_ri_rec
  ));
  a_cp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_cp_valid && !s_cp_ready ##1 !down |-> s_cp_valid && $stable(
      s_cp_rec
  ));

  // Every bad record is reported exactly once, on the side that owns it
  int reports_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      reports_owed <= 0;
    end else begin
      reports_owed <= reports_owed + int'(take_pi && !pi_retire && pi_bad) +
          int'(take_ri && ri_bad) + int'(lr_take && ^s_lr_rec) - int'(m_log_valid);
    end
  end

  a_reports_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reports_owed == int'(pi_report_reg) + int'(ri_report_reg) + int'(lr_report_reg) +
      int'(m_log_valid));
  a_local_log_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_log_valid && m_log_local |-> $past(
      lr_report_reg
  ));

  // A record caught by a down leaves marked as a reported parity error
  a_lq_spoiled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_lq_valid && lq_spoil_reg |-> !parity_ok(
      m_lq_rec
  ) && m_lq_rec[`MKB_Q_REPORTED]);
  a_nq_spoiled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_nq_valid && nq_spoil_reg |-> !parity_ok(
      m_nq_rec
  ) && m_nq_rec[`MKB_Q_REPORTED]);
  a_cq_spoiled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_cq_valid && cq_spoil_reg |-> !parity_ok(
      m_cq_rec
  ) && m_cq_rec[`MKB_Q_REPORTED]);

  // Nothing made on this side enters or stays in the posted output while down
  a_no_local_while_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down |-> !take_local);
  a_local_dropped_at_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down |=> !(m_pq_valid && pq_local_reg));
  a_local_never_retires :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pq_valid && pq_local_reg |-> m_pq_rec[`MKB_Q_RCNT] == '0 &&
      m_pq_rec[`MKB_Q_KIND] == `MKB_KIND_TLP);

  // An MSI-X write leaves only once its fence has been reached
  logic msi_fenced_reg;
  logic msi_seen_reg;
  logic [`MKB_FENCE_W-1:0] msi_fence_reg;
  wire msi_take = irq_take && irq_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE;
  wire [`MKB_FENCE_W-1:0] msi_age = retired_cnt - msi_fence_reg;

  always_ff @(posedge clk) begin
    if (s_msi_valid && s_msi_ready) begin
      msi_fenced_reg <= s_msi_fenced;
      msi_fence_reg  <= s_msi_fence;
      msi_seen_reg   <= 1'b0;
    end else if (!msi_age[`MKB_FENCE_W-1]) begin
      msi_seen_reg <= 1'b1;
    end
  end

  a_msi_fence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      msi_take |-> !msi_fenced_reg || msi_seen_reg);

  // Handshakes of the interrupt and message ports
  a_msi_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_msi_valid && !s_msi_ready |=> s_msi_valid && $stable(
      {s_msi_addr, s_msi_data, s_msi_fenced, s_msi_fence}
  ));
  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_msg_valid && !s_msg_ready |=> s_msg_valid && $stable(
      s_msg_code
  ));
  a_ready_while_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down |-> s_msi_ready && s_msg_ready);

  // Local record kinds
  a_lr_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_lr_valid && !(^s_lr_rec) |-> s_lr_rec[`MKB_LR_KIND] != 2'd3);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mkb_edit mkb_edit_sva u_mkb_edit_sva (.*);
