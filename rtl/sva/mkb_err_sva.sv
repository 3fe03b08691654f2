// Error unit checks

`include "mkb_defs.vh"

module mkb_err_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   down,
    input logic                   usable,
    input logic                   flush_busy,
    input logic                   func_reset,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the usability fields are checked
    input logic [`MKB_FCFG_W-1:0] fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   peer_event,
    input logic                   m_msg_valid,
    input logic                   m_msg_ready,
    input logic [            7:0] m_msg_code,
    input logic [ `MKB_EVT_N-1:0] s_evt,
    input logic [ `MKB_REJ_N-1:0] s_reject,
    input logic                   s_log_valid,
    input logic [ `MKB_HDR_W-1:0] s_log_hdr,
    input logic                   s_log_old,
    input logic [ `MKB_HDR_W-1:0] s_log_last_hdr,
    input logic                   s_log_last_old,
    input logic                   m_status_cor,
    input logic                   m_status_nonfatal,
    input logic                   m_status_fatal,
    input logic                   error_event,
    input logic [           31:0] uncor_status_reg,
    input logic [           31:0] corr_status_reg,
    input logic [            4:0] first_error_reg,
    input logic [          127:0] header_log_reg,
    input logic [            2:0] pending_reg
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Message held until taken, withdrawn only by a down side
  assert_msg_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_msg_valid && !m_msg_ready |=> down || (m_msg_valid && $stable(
      m_msg_code
  )));

  assert_no_msg_while_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down |-> !m_msg_valid);

  assert_msg_code_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_msg_valid |->
      m_msg_code == `MKB_MSG_ERR_COR || m_msg_code == `MKB_MSG_ERR_NONFATAL ||
      m_msg_code == `MKB_MSG_ERR_FATAL);

  // Silent from a down event through the cycle after its function reset
  logic commit_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) commit_quiet <= 1'b0;
    else if (down) commit_quiet <= 1'b1;
    else if (func_reset) commit_quiet <= 1'b0;
  end

  assert_no_msg_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_quiet || func_reset || $past(
      func_reset
  ) |-> !m_msg_valid);

  // Usable only while up, enabled and not flushing
  assert_usable_up :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) usable |-> !down);

  assert_usable_not_flushing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_busy |=> !usable);

  assert_usable_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(fcfg[`MKB_FC_BME] && fcfg[`MKB_FC_BUS_VALID] && !fcfg[`MKB_FC_D3HOT]) |=> !usable);

  // Every change of down is reported to the peer
  assert_down_change_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && (down != $past(
      down
  )) |-> peer_event);

  // Logs of a write from before the last function reset are flagged old by the counter unit, and
  // their events never arrive here. Such a log alone must leave the function's status, AER state,
  // messages and error vector untouched, and the header log never takes its header.
  logic old_logs_only;
  assign old_logs_only = s_log_valid && s_log_old && s_log_last_old && s_evt == '0 &&
      s_reject == '0;

  // Keep the state and the unflagged logs of the cycle before
  logic watching;
  logic [31:0] uncor_before;
  logic [31:0] corr_before;
  logic [4:0] pointer_before;
  logic [127:0] header_before;
  logic [2:0] pending_before;
  logic [3:0] candidate_valid;
  logic [`MKB_HDR_W-1:0] candidate_hdr[4];
  logic previous_valid;
  logic [`MKB_HDR_W-1:0] previous_hdr;
  logic previous_old;
  logic [`MKB_HDR_W-1:0] previous_last_hdr;
  logic previous_last_old;

  always_ff @(posedge clk) begin
    watching <= rst_n;
    uncor_before <= uncor_status_reg;
    corr_before <= corr_status_reg;
    pointer_before <= first_error_reg;
    header_before <= header_log_reg;
    pending_before <= pending_reg;
    previous_valid <= rst_n && s_log_valid;
    previous_hdr <= s_log_hdr;
    previous_old <= s_log_old;
    previous_last_hdr <= s_log_last_hdr;
    previous_last_old <= s_log_last_old;
    candidate_valid[0] <= s_log_valid && !s_log_old;
    candidate_valid[1] <= s_log_valid && !s_log_last_old;
    candidate_valid[2] <= previous_valid && !previous_old;
    candidate_valid[3] <= previous_valid && !previous_last_old;
    candidate_hdr[0] <= s_log_hdr;
    candidate_hdr[1] <= s_log_last_hdr;
    candidate_hdr[2] <= previous_hdr;
    candidate_hdr[3] <= previous_last_hdr;
  end

  assert_old_log_no_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      old_logs_only |-> !m_status_cor && !m_status_nonfatal && !m_status_fatal);

  assert_old_log_no_aer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      old_logs_only |=> (uncor_status_reg & ~uncor_before) == '0 &&
      (corr_status_reg & ~corr_before) == '0 && first_error_reg == pointer_before &&
      header_log_reg == header_before);

  assert_old_log_no_message :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      old_logs_only |=> !error_event && (pending_reg & ~pending_before) == '0);

  // A new header comes from a log of the cycle before or the one ahead of it, never a flagged one
  logic header_known;

  always_comb begin
    header_known = 1'b0;
    for (int index = 0; index < 4; index++) begin
      if (candidate_valid[index] && header_log_reg == candidate_hdr[index]) header_known = 1'b1;
    end
  end

  assert_header_not_old :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      watching && header_log_reg != header_before |-> header_known)
  else $error("header log took 0x%032h from no unflagged log", header_log_reg);

endmodule

bind mkb_err mkb_err_sva u_mkb_err_sva (.*);
