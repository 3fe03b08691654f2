// Markab-NTB posted write splitter checker

`include "mkb_defs.vh"

module mkb_split_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_slot_valid,
    input logic [`MKB_PB_SLOT_W-1:0] s_slot_idx,
    input logic                      s_slot_pop,
    input logic                      m_pi_valid,
    input logic                      m_pi_ready,
    input logic [     `MKB_PI_W-1:0] m_pi_rec,
    input logic                      take,
    input logic                      load,
    input logic                      send,
    input logic                      emit,
    input logic [              61:0] addr,
    input logic [              10:0] len_dw,
    input logic [              10:0] mps_dw,
    input logic [              61:0] st_addr_reg,
    input logic [              10:0] plen,
    input logic                      st_last,
    input logic                      st_retire_reg,
    input logic                      head_reg,
    input logic                      head_go_reg,
    input logic                      head_hold_reg,
    input logic                      head_wait_reg,
    input logic                      end_known,
    // Only the poisoned-write event is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    `MKB_EVT_N-1:0] m_evt
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Shadow of the record being cut
  logic [61:0] exp_addr;
  logic [11:0] exp_rem;
  logic [10:0] exp_mps;
  logic        cutting;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      cutting <= 1'b0;
      exp_rem <= '0;
    end else begin
      if (emit && !st_retire_reg) begin
        exp_addr[9:0] <= exp_addr[9:0] + plen[9:0];
        exp_rem       <= exp_rem - {1'b0, plen};
        if (st_last) cutting <= 1'b0;
      end
      if (load) begin
        exp_addr <= addr;
        exp_rem  <= {1'b0, len_dw};
        exp_mps  <= mps_dw;
        cutting  <= send;
      end
    end
  end

  // Pieces cover the record exactly and stay inside one MPS block
  a_piece_addr :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      emit && !st_retire_reg |-> cutting && st_addr_reg == exp_addr)
  else $error("piece does not start where the previous one ended");

  a_piece_len :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      emit && !st_retire_reg |-> plen != 0 && {1'b0, plen} <= exp_rem && (st_last == ({1'b0, plen} == exp_rem)))
  else $error("piece length does not cover the record");

  a_piece_mps :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      emit && !st_retire_reg |->
      ({1'b0, st_addr_reg[9:0] & (exp_mps[9:0] - 10'd1)} + {1'b0, plen}) <= {1'b0, exp_mps})
  else $error("piece crosses an MPS boundary");

  a_take_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take && send |-> !cutting || (emit && st_last))
  else $error("new record taken before the last piece");

  // Handshakes
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_slot_pop |-> s_slot_valid)
  else $error("pop without an offered slot");

  a_pi_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pi_valid && !m_pi_ready |=> m_pi_valid && $stable(
      m_pi_rec
  ))
  else $error("posted item changed while stalled");

  // A head slot taken before its end stays offered until its pop
  a_head_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_reg |-> s_slot_valid && !take)
  else $error("head slot no longer offered");

  a_head_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_reg |-> $onehot({head_go_reg, head_hold_reg, head_wait_reg}))
  else $error("head slot taken for more than one reason");

  a_head_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_reg |-> s_slot_pop == (end_known || head_go_reg))
  else $error("head slot popped before its end or kept after it");

  a_head_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take && !end_known |-> !s_slot_pop)
  else $error("slot popped in the cycle it was taken without its end");

  a_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_reg && head_wait_reg |-> !emit)
  else $error("piece sent before the end that its record waits for");

  a_poison_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_evt[`MKB_EVT_RX_POISONED] |-> $past(
      s_slot_pop
  ))
  else $error("poisoned write counted without a popped slot");

  a_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_slot_valid && !s_slot_pop |=> s_slot_valid && $stable(
      s_slot_idx
  ))
  else $error("offered slot changed before pop");

endmodule

bind mkb_split mkb_split_sva u_mkb_split_sva (.*);
