// Markab-NTB tracker emitter feed checker

`include "mkb_defs.vh"

module mkb_tag_emit_sva (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_em_valid,
    input logic [`MKB_EM_W-1:0] m_em_rec,
    input logic                 show_notag,
    input logic [`MKB_EM_W-1:0] notag_rec_reg,
    input logic [`MKB_EM_W-1:0] em_fifo_reg    [0:3],
    input logic [          3:0] em_drop_reg,
    input logic [          1:0] em_head_reg
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Rebuild the record from the FIFO head and the answer without tags
  logic [`MKB_EM_W-1:0] head_rec;

  always_comb begin
    head_rec = em_fifo_reg[em_head_reg];
    if (em_drop_reg[em_head_reg]) head_rec[`MKB_EM_KIND] = `MKB_EMK_DROP;
    if (show_notag) head_rec = notag_rec_reg;
  end

  a_em_out :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !m_em_valid || m_em_rec == head_rec)
  else $error("output record %h differs from the queued record %h", m_em_rec, head_rec);

endmodule

bind mkb_tag_emit mkb_tag_emit_sva u_mkb_tag_emit_sva (.*);
