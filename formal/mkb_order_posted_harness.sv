// Ordering proof harness for mkb_order

`include "mkb_defs.vh"

module mkb_order_posted_harness (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      down,
    input wire                      usable,
    input wire [ `MKB_FC_HDR_W-1:0] s_fc_ph,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_pd,
    input wire [ `MKB_FC_HDR_W-1:0] s_fc_nph,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_npd,
    input wire [ `MKB_FC_HDR_W-1:0] s_fc_cplh,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_cpld,
    input wire [               5:0] s_fc_inf,
    input wire                      s_pq_valid,
    input wire [      `MKB_Q_W-1:0] s_pq_rec,
    input wire                      s_lq_valid,
    input wire [      `MKB_Q_W-1:0] s_lq_rec,
    input wire                      s_nq_valid,
    input wire [      `MKB_Q_W-1:0] s_nq_rec,
    input wire                      s_cq_valid,
    input wire [      `MKB_Q_W-1:0] s_cq_rec,
    input wire [     `MKB_TAGS-1:0] cancel_vec,
    input wire                      m_tx_ready,
    input wire                      s_refund_valid,
    input wire [  `MKB_CLASS_W-1:0] s_refund_class,
    input wire [ `MKB_FC_HDR_W-1:0] s_refund_hdr,
    input wire [`MKB_FC_DATA_W-1:0] s_refund_data
);

  // Start in reset
  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @(*) begin
    if (init_reg) assume (!rst_n);
  end

  // Every other input is free in every cycle, so the non-posted and
  // completion queues can stall for ever or be cancelled at any time.
  mkb_order u_order (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .usable(usable),
      .s_fc_ph(s_fc_ph),
      .s_fc_pd(s_fc_pd),
      .s_fc_nph(s_fc_nph),
      .s_fc_npd(s_fc_npd),
      .s_fc_cplh(s_fc_cplh),
      .s_fc_cpld(s_fc_cpld),
      .s_fc_inf(s_fc_inf),
      .s_pq_valid(s_pq_valid),
      .s_pq_ready(),
      .s_pq_rec(s_pq_rec),
      .s_lq_valid(s_lq_valid),
      .s_lq_ready(),
      .s_lq_rec(s_lq_rec),
      .s_nq_valid(s_nq_valid),
      .s_nq_ready(),
      .s_nq_rec(s_nq_rec),
      .s_cq_valid(s_cq_valid),
      .s_cq_ready(),
      .s_cq_rec(s_cq_rec),
      .cancel_vec(cancel_vec),
      .m_npdrop_valid(),
      .m_npdrop_tag(),
      .m_skip_valid(),
      .m_msi_return_valid(),
      .m_msi_return_vector(),
      .m_msi_return_fenced(),
      .m_tx_valid(),
      .m_tx_ready(m_tx_ready),
      .m_tx_rec(),
      .s_refund_valid(s_refund_valid),
      .s_refund_class(s_refund_class),
      .s_refund_hdr(s_refund_hdr),
      .s_refund_data(s_refund_data),
      .m_odisc_valid(),
      .m_odisc_slot(),
      .retired_cnt(),
      .lcpl_done(),
      .m_evt(),
      .m_evt_local(),
      .m_log_valid(),
      .m_log_local(),
      .m_log_code(),
      .m_log_hdr()
  );

endmodule
