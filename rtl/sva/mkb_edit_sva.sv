// Header editor checker

`include "mkb_defs.vh"

// The checker reads only a few fields of each record.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_edit_sva (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_pi_valid,
    input logic                 s_pi_ready,
    input logic [`MKB_PI_W-1:0] s_pi_rec,
    input logic                 s_lr_valid,
    input logic                 s_lr_ready,
    input logic [`MKB_LR_W-1:0] s_lr_rec,
    input logic                 m_pq_valid,
    input logic                 m_pq_ready,
    input logic [ `MKB_Q_W-1:0] m_pq_rec,
    input logic                 m_lq_valid,
    input logic                 m_lq_ready,
    input logic [ `MKB_Q_W-1:0] m_lq_rec,
    input logic                 s_ri_valid,
    input logic                 s_ri_ready,
    input logic [`MKB_RI_W-1:0] s_ri_rec,
    input logic                 s_cp_valid,
    input logic                 s_cp_ready,
    input logic [`MKB_CP_W-1:0] s_cp_rec,
    input logic                 m_nq_valid,
    input logic                 m_nq_ready,
    input logic [ `MKB_Q_W-1:0] m_nq_rec,
    input logic                 m_cq_valid,
    input logic                 m_cq_ready,
    input logic [ `MKB_Q_W-1:0] m_cq_rec,
    input logic                 m_log_valid,
    input logic                 m_log_local,
    input logic                 pi_bad,
    input logic                 ri_bad,
    input logic                 take_ri,
    input logic                 take_cp,
    input logic                 pi_report_reg,
    input logic                 ri_report_reg,
    input logic                 lr_report_reg,
    input logic                 pi_retire,
    input logic                 take_pi,
    input logic                 take_msg,
    input logic                 msg_valid_reg
);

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
  wire pq_message = (m_pq_rec[`MKB_Q_KIND] == `MKB_KIND_TLP) &&
      (m_pq_rec[`MKB_Q_SRC] == `MKB_SRC_NONE);
  int lq_owed;
  int msg_owed;
  logic msg_bad_reg;
  logic lq_bad_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lq_owed  <= 0;
      msg_owed <= 0;
    end else begin
      lq_owed <= lq_owed + int'(lr_take && !lr_message) - int'(m_lq_valid && m_lq_ready);
      msg_owed <= msg_owed + int'(lr_take && lr_message) -
          int'(m_pq_valid && m_pq_ready && pq_message);
    end
    if (lr_take && lr_message) msg_bad_reg <= ^s_lr_rec;
    if (lr_take && !lr_message) lq_bad_reg <= ^s_lr_rec;
  end

  // Every accepted local record makes exactly one entry
  a_lr_one_lq_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lq_owed == int'(m_lq_valid));
  a_lr_one_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_owed == int'(msg_valid_reg) + int'(m_pq_valid && pq_message));

  // Output header parity is bad exactly for a bad record
  a_lq_parity :
  assert property (@(posedge clk) disable iff (!rst_n) lr_take && !lr_message |=> parity_ok(
      m_lq_rec
  ) == !lq_bad_reg);
  a_pq_message_parity :
  assert property (@(posedge clk) disable iff (!rst_n) take_msg |=> parity_ok(
      m_pq_rec
  ) == !$past(
      msg_bad_reg
  ));
  a_pq_item_parity :
  assert property (@(posedge clk) disable iff (!rst_n) take_pi && !pi_retire |=> parity_ok(
      m_pq_rec
  ) == !$past(
      pi_bad
  ));
  a_pq_item_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_pi_valid && s_pi_ready |=> m_pq_valid);

  // Handshake stability
  a_pq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pq_valid && !m_pq_ready |=> m_pq_valid && $stable(
      m_pq_rec
  ));
  a_lq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_lq_valid && !m_lq_ready |=> m_lq_valid && $stable(
      m_lq_rec
  ));
  a_pi_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_pi_valid && !s_pi_ready |=> s_pi_valid && $stable(
      s_pi_rec
  ));
  a_lr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_lr_valid && !s_lr_ready |=> s_lr_valid && $stable(
      s_lr_rec
  ));

  // Read items and completion pieces leave one cycle after they are taken
  a_nq_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) take_ri |=> m_nq_valid);
  a_cq_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) take_cp |=> m_cq_valid);
  a_nq_parity :
  assert property (@(posedge clk) disable iff (!rst_n) take_ri |=> parity_ok(
      m_nq_rec
  ) == !$past(
      ri_bad
  ));
  a_cq_parity :
  assert property (@(posedge clk) disable iff (!rst_n) take_cp |=> parity_ok(m_cq_rec));
  a_cq_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cq_valid |-> m_cq_rec[`MKB_Q_SRC] == `MKB_SRC_CPLBUF || m_cq_rec[`MKB_Q_SRC] == `MKB_SRC_NONE);
  a_nq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_nq_valid && !m_nq_ready |=> m_nq_valid && $stable(
      m_nq_rec
  ));
  a_cq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cq_valid && !m_cq_ready |=> m_cq_valid && $stable(
      m_cq_rec
  ));
  a_ri_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ri_valid && !s_ri_ready |=> s_ri_valid && $stable(
      s_ri_rec
  ));
  a_cp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cp_valid && !s_cp_ready |=> s_cp_valid && $stable(
      s_cp_rec
  ));

  // Every bad record is reported exactly once, on the side that owns it
  int reports_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reports_owed <= 0;
    end else begin
      reports_owed <= reports_owed + int'(take_pi && !pi_retire && pi_bad) +
          int'(take_ri && ri_bad) + int'(lr_take && ^s_lr_rec) - int'(m_log_valid);
    end
  end

  a_reports_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reports_owed == int'(pi_report_reg) + int'(ri_report_reg) + int'(lr_report_reg) +
      int'(m_log_valid));
  a_local_log_kind :
  assert property (@(posedge clk) disable iff (!rst_n) m_log_valid && m_log_local |-> $past(
      lr_report_reg
  ));

  // Local record kinds
  a_lr_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_lr_valid && !(^s_lr_rec) |-> s_lr_rec[`MKB_LR_KIND] != 2'd3);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mkb_edit mkb_edit_sva u_mkb_edit_sva (.*);
