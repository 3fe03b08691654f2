// Egress drop reports and parity logs

`include "mkb_defs.vh"

module mkb_order_report (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       out_valid,
    // Only a few fields of the records are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `MKB_Q_W-1:0] out_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       posted_take,
    input  wire                       posted_leave,
    input  wire                       posted_send,
    input  wire                       posted_force,
    input  wire                       posted_par_bad,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `MKB_Q_W-1:0] posted_head_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       posted_head_4dw,
    input  wire                       local_take,
    input  wire                       local_leave,
    input  wire                       local_par_bad,
    input  wire                       local_reported,
    input  wire [     `MKB_HDR_W-1:0] local_head_hdr,
    input  wire                       local_head_4dw,
    input  wire                       np_take,
    input  wire                       np_par_bad,
    input  wire                       np_reported,
    input  wire                       np_gone,
    input  wire                       np_tag_known,
    input  wire [     `MKB_TAG_W-1:0] np_head_tag,
    input  wire [     `MKB_HDR_W-1:0] np_head_hdr,
    input  wire                       np_head_4dw,
    input  wire                       cpl_force,
    input  wire [     `MKB_SRC_W-1:0] cpl_head_src,
    output wire                       m_odisc_valid,
    output wire [ `MKB_PB_SLOT_W-1:0] m_odisc_slot,
    output wire                       lcpl_done,
    output wire                       m_npdrop_valid,
    output wire [     `MKB_TAG_W-1:0] m_npdrop_tag,
    output wire                       m_skip_valid,
    output wire                       m_msi_return_valid,
    output wire [                4:0] m_msi_return_vector,
    output wire                       m_msi_return_fenced,
    output wire [     `MKB_EVT_N-1:0] m_evt,
    output wire [     `MKB_EVT_N-1:0] m_evt_local,
    output wire                       m_log_valid,
    output wire                       m_log_local,
    output wire [`MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [     `MKB_HDR_W-1:0] m_log_hdr
);

  reg odisc_valid_reg;
  reg [`MKB_PB_SLOT_W-1:0] odisc_slot_reg;
  reg lcpl_done_reg;
  reg peer_drop_reg;
  reg parity_evt_reg;
  reg parity_local_reg;
  reg [`MKB_HDR_W-1:0] log_hdr_reg;
  reg npdrop_valid_reg;
  reg [`MKB_TAG_W-1:0] npdrop_tag_reg;
  reg skip_valid_reg;
  reg msi_return_valid_reg;
  reg [4:0] msi_return_vector_reg;
  reg msi_return_fenced_reg;

  // Classify a flushed output record
  wire out_drop = flush & out_valid;
  wire out_dw1_ok = ~^{out_rec[63:32], out_rec[`MKB_HDR_W+1]};
  wire out_copy_ok = ~^{out_rec[`MKB_Q_ETAG], out_rec[`MKB_Q_ETPAR]};
  wire [`MKB_TAG_W-1:0] out_tag = out_dw1_ok ? out_rec[`MKB_H_TAG] : out_rec[`MKB_Q_ETAG];
  wire out_drop_slot = out_drop & (out_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF) & out_rec[`MKB_Q_LAST];
  wire out_drop_np = out_drop & (out_rec[`MKB_Q_CHG_CLS] == `MKB_CLASS_NP)
      & (out_dw1_ok | out_copy_ok);
  wire out_drop_lines = out_drop & (out_rec[`MKB_Q_SRC] == `MKB_SRC_CPLBUF);
  wire posted_head_pbuf = posted_head_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF;
  wire posted_head_last = posted_head_rec[`MKB_Q_LAST];
  wire [`MKB_HDR_W-1:0] posted_head_hdr = posted_head_rec[`MKB_Q_HDR];
  wire posted_drop_slot = posted_leave & ~posted_send & posted_head_pbuf & posted_head_last;

  // Hand back an MSI-X write discarded toward a side that is up but not usable
  // The function sets its pending bit again, so the write is sent once the side is usable. A
  // flush needs no report, because the function's MSI-X state is reset with the link.
  wire posted_head_msix = posted_head_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE;
  wire msi_return = posted_force & ~flush & posted_head_msix;

  // Count a parity discard on the side that owns the TLP
  // Forwarded writes and read sub-requests belong to the other side.
  // PME_TO_Ack, MSI-X writes and error messages are made by this side's
  // function.
  wire posted_own_bad = posted_take & posted_par_bad & ~posted_head_rec[`MKB_Q_REPORTED];
  wire np_own_bad = np_take & np_par_bad & ~np_reported;

  // Report discards
  // Every dropped read whose tag is known is reported, flushed ones too, so
  // that the tracker can free its tag. A dropped piece with payload lines is
  // reported to mkb_tx, which skips those lines.
  always @(posedge clk) begin
    if (!rst_n) begin
      odisc_valid_reg  <= 1'b0;
      lcpl_done_reg    <= 1'b0;
      peer_drop_reg    <= 1'b0;
      parity_evt_reg   <= 1'b0;
      parity_local_reg <= 1'b0;
      npdrop_valid_reg <= 1'b0;
      skip_valid_reg   <= 1'b0;
      msi_return_valid_reg <= 1'b0;
    end else begin
      odisc_valid_reg <= out_drop_slot | posted_drop_slot;
      lcpl_done_reg <= local_leave;
      peer_drop_reg <= out_drop_slot | (posted_force & posted_head_pbuf & posted_head_last);
      parity_evt_reg <= (posted_own_bad & posted_head_pbuf) | np_own_bad;
      parity_local_reg <= (local_take & local_par_bad & ~local_reported)
          | (posted_own_bad & ~posted_head_pbuf);
      npdrop_valid_reg <= out_drop_np | (np_gone & np_tag_known);
      skip_valid_reg <= out_drop_lines | (cpl_force & (cpl_head_src == `MKB_SRC_CPLBUF));
      msi_return_valid_reg <= msi_return;
    end
    msi_return_vector_reg <= posted_head_rec[`MKB_Q_MSI_VECTOR];
    msi_return_fenced_reg <= posted_head_rec[`MKB_Q_MSI_FENCED];
    odisc_slot_reg <= out_drop_slot ? out_rec[`MKB_Q_SLOT] : posted_head_rec[`MKB_Q_SLOT];
    npdrop_tag_reg <= out_drop ? out_tag : np_head_tag;
    if (local_take) begin
      log_hdr_reg <= {local_head_4dw ? local_head_hdr[127:96] : 32'd0, local_head_hdr[95:0]};
    end else if (np_take) begin
      log_hdr_reg <= {np_head_4dw ? np_head_hdr[127:96] : 32'd0, np_head_hdr[95:0]};
    end else begin
      log_hdr_reg <= {posted_head_4dw ? posted_head_hdr[127:96] : 32'd0, posted_head_hdr[95:0]};
    end
  end

  assign m_odisc_valid = odisc_valid_reg;
  assign m_odisc_slot = odisc_slot_reg;
  assign lcpl_done = lcpl_done_reg;
  assign m_npdrop_valid = npdrop_valid_reg;
  assign m_npdrop_tag = npdrop_tag_reg;
  assign m_skip_valid = skip_valid_reg;
  assign m_msi_return_valid = msi_return_valid_reg;
  assign m_msi_return_vector = msi_return_vector_reg;
  assign m_msi_return_fenced = msi_return_fenced_reg;

  // Log parity discards on the side the TLP entered, DW3 zero for a 3-DW header
  assign m_log_valid = parity_evt_reg | parity_local_reg;
  assign m_log_local = parity_local_reg;
  assign m_log_code = `MKB_EVT_HDR_PARITY;
  assign m_log_hdr = log_hdr_reg;

  // Event vectors
  genvar event_index;
  generate
    for (event_index = 0; event_index < `MKB_EVT_N; event_index = event_index + 1) begin : g_evt
      if (event_index == `MKB_EVT_PEER_DROP) begin : g_peer_drop
        assign m_evt[event_index] = peer_drop_reg;
        assign m_evt_local[event_index] = 1'b0;
      end else if (event_index == `MKB_EVT_HDR_PARITY) begin : g_parity
        assign m_evt[event_index] = parity_evt_reg;
        assign m_evt_local[event_index] = parity_local_reg;
      end else begin : g_none
        assign m_evt[event_index] = 1'b0;
        assign m_evt_local[event_index] = 1'b0;
      end
    end
  endgenerate

endmodule
