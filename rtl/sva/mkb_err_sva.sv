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
    input logic [            7:0] m_msg_code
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
      commit_quiet || func_reset || $past(func_reset) |-> !m_msg_valid);

  // Usable only while up, enabled and not flushing
  assert_usable_up :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) usable |-> !down);

  assert_usable_not_flushing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_busy |=> !usable);

  assert_usable_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(fcfg[`MKB_FC_BME] && fcfg[`MKB_FC_BUS_VALID]) |=> !usable);

  // Every change of down is reported to the peer
  assert_down_change_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && (down != $past(
      down
  )) |-> peer_event);

endmodule

bind mkb_err mkb_err_sva u_mkb_err_sva (.*);
