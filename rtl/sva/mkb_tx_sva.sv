// Egress formatter checker

`include "mkb_defs.vh"

// The checker reads only a few fields of each record.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_tx_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       down,
    input logic                       s_tx_valid,
    input logic                       s_tx_ready,
    input logic [       `MKB_Q_W-1:0] s_tx_rec,
    input logic                       m_rd_valid,
    input logic                       m_rd_ready,
    input logic [ `MKB_PB_LINE_W-1:0] m_rd_line,
    input logic [                4:0] m_rd_last_dw,
    input logic [ `MKB_PB_SLOT_W-1:0] m_rd_slot,
    input logic                       m_rd_hold,
    input logic                       s_rd_valid,
    input logic                       m_rel_valid,
    input logic                       m_tx_valid,
    input logic                       m_tx_ready,
    input logic [    `MKB_DATA_W-1:0] m_tx_data,
    input logic [                1:0] m_tx_sop,
    input logic [                1:0] m_tx_eop,
    input logic [2*`MKB_LASTDW_W-1:0] m_tx_last_dw,
    input logic [                1:0] m_tx_nullify,
    input logic                       held_busy_reg,
    input logic [                6:0] emitted_beat,
    input logic [                6:0] ahead
);

  // Track the TLP open on the wire
  logic open_reg;
  wire  mid_open = (open_reg || m_tx_sop[0]) && !m_tx_eop[0];
  wire  end_open = (mid_open || m_tx_sop[1]) && !m_tx_eop[1];

  always_ff @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else if (m_tx_valid && m_tx_ready) open_reg <= end_open;
  end

  // Count cycles since the posted buffer last held off a read
  logic [3:0] since_wait_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || (m_rd_valid && !m_rd_ready) || down) since_wait_reg <= 4'd0;
    else if (since_wait_reg != 4'd15) since_wait_reg <= since_wait_reg + 4'd1;
  end

  // Count release obligations
  logic [7:0] owed_reg;
  wire owes = s_tx_valid && s_tx_ready && (s_tx_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF) &&
              s_tx_rec[`MKB_Q_LAST] && (s_tx_rec[`MKB_Q_KIND] == `MKB_KIND_TLP);
  always_ff @(posedge clk) begin
    if (!rst_n) owed_reg <= 8'd0;
    else owed_reg <= owed_reg + {7'd0, owes} - {7'd0, m_rel_valid};
  end

  // Stream starts and ends
  a_sop_closed_h0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_tx_valid && m_tx_sop[0] |-> !open_reg);
  a_sop_closed_h1 :
  assert property (@(posedge clk) disable iff (!rst_n) m_tx_valid && m_tx_sop[1] |-> !mid_open);
  a_eop_open_h0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && m_tx_eop[0] |-> open_reg || m_tx_sop[0]);
  a_eop_open_h1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && m_tx_eop[1] |-> mid_open || m_tx_sop[1]);
  a_nullify_with_eop :
  assert property (@(posedge clk) disable iff (!rst_n) m_tx_valid |-> (m_tx_nullify & ~m_tx_eop) == 2'b00);
  a_eop_after_sop_h0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && m_tx_sop[0] && m_tx_eop[0] |-> m_tx_last_dw[3:0] >= 4'd2);
  a_eop_after_sop_h1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && m_tx_sop[1] && m_tx_eop[1] |-> m_tx_last_dw[7:4] >= 4'd2);
  a_half1_idle_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tx_valid && !mid_open && !m_tx_sop[1] |-> !m_tx_eop[1]);

  // Valid drops inside a TLP only while a read waits for the buffer
  a_no_gap_in_tlp :
  assert property (@(posedge clk) disable iff (!rst_n || down)
      open_reg && !m_tx_valid |-> since_wait_reg < 4'd8);

  // Read responses follow acceptance by two cycles
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_rd_valid == $past(
      m_rd_valid && m_rd_ready, 2
  ));
  a_no_read_when_down :
  assert property (@(posedge clk) disable iff (!rst_n) down |-> !m_rd_valid);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid |-> ahead < 7'd8);

  // Releases
  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_rel_valid |-> owed_reg != 8'd0 || owes);
  a_release_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) owed_reg <= 8'd6);

  // Handshake stability
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || down)
      m_tx_valid && !m_tx_ready |=> m_tx_valid && $stable(
      m_tx_data
  ) && $stable(
      m_tx_sop
  ) && $stable(
      m_tx_eop
  ) && $stable(
      m_tx_last_dw
  ) && $stable(
      m_tx_nullify
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || down) m_rd_valid && !m_rd_ready && !$rose(
      down
  ) |=> down || (m_rd_valid && $stable(
      m_rd_line
  ) && $stable(
      m_rd_last_dw
  ) && $stable(
      m_rd_slot
  ) && $stable(
      m_rd_hold
  )));
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tx_valid && !s_tx_ready |=> s_tx_valid && $stable(
      s_tx_rec
  ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mkb_tx mkb_tx_sva u_mkb_tx_sva (.*);
