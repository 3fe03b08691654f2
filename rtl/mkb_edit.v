// Egress header editor

`include "mkb_defs.vh"

module mkb_edit (
    input wire clk,
    input wire rst_n,
    input wire down,
    input wire [`MKB_FCFG_W-1:0] fcfg,
    input wire s_pi_valid,
    output wire s_pi_ready,
    input wire [`MKB_PI_W-1:0] s_pi_rec,
    input wire s_lr_valid,
    output wire s_lr_ready,
    input wire [`MKB_LR_W-1:0] s_lr_rec,
    output wire m_pq_valid,
    input wire m_pq_ready,
    output wire [`MKB_Q_W-1:0] m_pq_rec,
    output wire m_lq_valid,
    input wire m_lq_ready,
    output wire [`MKB_Q_W-1:0] m_lq_rec,
    output wire [`MKB_EVT_N-1:0] m_evt
);

  // Order flushes its queues while the side is down, so edit keeps passing entries through.
  // The rest of the function vector and the original DW1-DW3 are replaced, never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{down, fcfg[`MKB_FCFG_W-1:27], fcfg[22:13], s_pi_rec[131:129], s_pi_rec[127:32]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Function identity
  wire [15:0] own_id = {fcfg[`MKB_FC_BUS], fcfg[`MKB_FC_DEV], 3'b000};

  // Posted item fields
  wire [31:0] pi_hdr = s_pi_rec[31:0];
  wire pi_hpar0 = s_pi_rec[128];
  wire [61:0] pi_addr = s_pi_rec[`MKB_PI_EADDR];
  wire [9:0] pi_len = s_pi_rec[`MKB_PI_ELEN];
  wire [3:0] pi_fbe = s_pi_rec[`MKB_PI_EFBE];
  wire [3:0] pi_lbe = s_pi_rec[`MKB_PI_ELBE];
  wire [2:0] pi_epar = s_pi_rec[`MKB_PI_EPAR];
  wire pi_retire = s_pi_rec[`MKB_PI_KIND] == `MKB_KIND_RETIRE;

  // Check source parity
  wire pi_dw0_bad = ^{pi_hdr, pi_hpar0};
  wire pi_desc_bad = (^{pi_addr[29:0], pi_epar[0]}) |
                     (^{pi_addr[61:30], pi_epar[1]}) |
                     (^{pi_len, pi_fbe, pi_lbe, pi_epar[2]});
  wire pi_bad = pi_dw0_bad | pi_desc_bad;

  // Build memory write header
  wire pi_wide = |pi_addr[61:30];
  reg [31:0] pw_dw0;
  always @(*) begin
    pw_dw0 = 32'd0;
    pw_dw0[`MKB_H_FMT] = pi_wide ? `MKB_FMT_4DW_D : `MKB_FMT_3DW_D;
    pw_dw0[`MKB_H_TYPE] = `MKB_TYPE_MEM;
    pw_dw0[`MKB_H_TC] = pi_hdr[`MKB_H_TC];
    pw_dw0[`MKB_H_IDO] = pi_hdr[`MKB_H_IDO] & fcfg[`MKB_FC_IDO_REQ_EN];
    pw_dw0[`MKB_H_EP] = pi_hdr[`MKB_H_EP];
    pw_dw0[`MKB_H_RO] = pi_hdr[`MKB_H_RO] & fcfg[`MKB_FC_RO_EN];
    pw_dw0[`MKB_H_NS] = pi_hdr[`MKB_H_NS] & fcfg[`MKB_FC_NS_EN];
    pw_dw0[`MKB_H_LEN] = pi_len;
  end

  wire [31:0] pw_dw1 = {own_id, 8'd0, pi_lbe, pi_fbe};
  wire [31:0] pw_dw2 = pi_wide ? pi_addr[61:30] : {pi_addr[29:0], 2'b00};
  wire [31:0] pw_dw3 = pi_wide ? {pi_addr[29:0], 2'b00} : 32'd0;

  // A bad item keeps its slot and retire count and leaves with DW0 parity inverted. The unit
  // that discards it downstream counts HDR_PARITY and releases the slot, so it is counted once.
  wire [3:0] pw_hpar = {^pw_dw3, ^pw_dw2, ^pw_dw1, (^pw_dw0) ^ pi_bad};

  // Assemble posted queue entry
  reg [`MKB_Q_W-1:0] pi_entry;
  always @(*) begin
    pi_entry = {`MKB_Q_W{1'b0}};
    pi_entry[`MKB_Q_RCNT] = s_pi_rec[`MKB_PI_RCNT];
    pi_entry[`MKB_Q_FDONE] = 1'b1;
    if (pi_retire) begin
      pi_entry[`MKB_Q_KIND] = `MKB_KIND_RETIRE;
      pi_entry[`MKB_Q_SRC]  = `MKB_SRC_NONE;
    end else begin
      pi_entry[`MKB_Q_HDR]  = {pw_dw3, pw_dw2, pw_dw1, pw_dw0};
      pi_entry[`MKB_Q_HPAR] = pw_hpar;
      pi_entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
      pi_entry[`MKB_Q_SRC]  = `MKB_SRC_PBUF;
      pi_entry[`MKB_Q_SLOT] = s_pi_rec[`MKB_PI_SLOT];
      pi_entry[`MKB_Q_LAST] = s_pi_rec[`MKB_PI_LAST];
      pi_entry[`MKB_Q_CUT]  = s_pi_rec[`MKB_PI_CUT];
      pi_entry[`MKB_Q_RDW]  = s_pi_rec[`MKB_PI_RDW];
    end
  end

  // Build PME_TO_Ack message
  reg msg_bad_reg;

  wire [31:0] msg_dw0 = {`MKB_FMT_4DW, `MKB_TYPE_MSG_GATH, 24'd0};

  wire [31:0] msg_dw1 = {own_id, 8'd0, `MKB_MSG_PME_TO_ACK};

  reg [`MKB_Q_W-1:0] msg_entry;
  always @(*) begin
    msg_entry = {`MKB_Q_W{1'b0}};
    msg_entry[`MKB_Q_HDR] = {64'd0, msg_dw1, msg_dw0};
    msg_entry[`MKB_Q_HPAR] = {2'b00, ^msg_dw1, (^msg_dw0) ^ msg_bad_reg};
    msg_entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
    msg_entry[`MKB_Q_SRC] = `MKB_SRC_NONE;
    msg_entry[`MKB_Q_FDONE] = 1'b1;
  end

  // Local record fields
  wire [`MKB_LK_W-1:0] lr_kind = s_lr_rec[`MKB_LR_KIND];
  wire [9:0] lr_tag = s_lr_rec[`MKB_LR_TAG];
  wire [2:0] lr_attr = s_lr_rec[`MKB_LR_ATTR];
  wire lr_bad = ^s_lr_rec;
  wire lr_with_data = lr_kind == `MKB_LK_CPLD;
  wire lr_msg = lr_kind == `MKB_LK_PME_TO_ACK;

  // Build completion header
  // A bad record still becomes an entry, with DW0 parity inverted, so that mkb_order discards it
  // and pulses lcpl_done. mkb_xlat has already queued its NP credit return and pops it then.
  reg [31:0] cpl_dw0;
  always @(*) begin
    cpl_dw0 = 32'd0;
    cpl_dw0[`MKB_H_FMT] = lr_with_data ? `MKB_FMT_3DW_D : `MKB_FMT_3DW;
    cpl_dw0[`MKB_H_TYPE] = `MKB_TYPE_CPL;
    cpl_dw0[`MKB_H_T9] = lr_tag[9];
    cpl_dw0[`MKB_H_TC] = s_lr_rec[`MKB_LR_TC];
    cpl_dw0[`MKB_H_T8] = lr_tag[8];
    cpl_dw0[`MKB_H_IDO] = lr_attr[`MKB_ATTR_IDO] & fcfg[`MKB_FC_IDO_CPL_EN];
    cpl_dw0[`MKB_H_RO] = lr_attr[`MKB_ATTR_RO];
    cpl_dw0[`MKB_H_NS] = lr_attr[`MKB_ATTR_NS];
    cpl_dw0[`MKB_H_LEN] = lr_with_data ? s_lr_rec[`MKB_LR_LEN] : 10'd0;
  end

  wire [31:0] cpl_dw1 = {own_id, s_lr_rec[`MKB_LR_STATUS], 1'b0, s_lr_rec[`MKB_LR_BCNT]};
  wire [31:0] cpl_dw2 = {s_lr_rec[`MKB_LR_RID], lr_tag[7:0], 1'b0, s_lr_rec[`MKB_LR_LADDR]};

  reg [`MKB_Q_W-1:0] cpl_entry;
  always @(*) begin
    cpl_entry = {`MKB_Q_W{1'b0}};
    cpl_entry[`MKB_Q_HDR] = {32'd0, cpl_dw2, cpl_dw1, cpl_dw0};
    cpl_entry[`MKB_Q_HPAR] = {1'b0, ^cpl_dw2, ^cpl_dw1, (^cpl_dw0) ^ lr_bad};
    cpl_entry[`MKB_Q_DATA] = s_lr_rec[`MKB_LR_DATA];
    cpl_entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
    cpl_entry[`MKB_Q_SRC] = lr_with_data ? `MKB_SRC_INLINE : `MKB_SRC_NONE;
    cpl_entry[`MKB_Q_FENCE] = s_lr_rec[`MKB_LR_FENCE];
    cpl_entry[`MKB_Q_FDONE] = s_lr_rec[`MKB_LR_FDONE];
  end

  // Output and message registers
  reg pq_valid_reg;
  reg pq_valid_next;
  reg [`MKB_Q_W-1:0] pq_rec_reg;
  reg lq_valid_reg;
  reg lq_valid_next;
  reg [`MKB_Q_W-1:0] lq_rec_reg;
  reg msg_valid_reg;
  reg msg_valid_next;
  reg msg_wait_reg;
  reg msg_wait_next;
  reg [`MKB_EVT_N-1:0] evt_vector;

  // Arbitrate the posted output
  wire pq_free = !pq_valid_reg || m_pq_ready;
  wire msg_first = msg_valid_reg && msg_wait_reg;
  wire take_pi = pq_free && s_pi_valid && !msg_first;
  wire take_msg = pq_free && msg_valid_reg && (msg_first || !s_pi_valid);

  assign s_pi_ready = pq_free && !msg_first;

  // Accept local records
  wire lq_free = !lq_valid_reg || m_lq_ready;

  assign s_lr_ready = lq_free && !msg_valid_reg;

  // Route every record by its kind, bad ones too. mkb_xlat queues a credit return for each
  // completion but none for PME_TO_Ack, so a bad message goes to the posted queue.
  wire lr_fire = s_lr_valid && s_lr_ready;
  wire take_cpl = lr_fire && !lr_msg;
  wire hold_msg = lr_fire && lr_msg;

  // Next state
  always @(*) begin
    pq_valid_next = pq_valid_reg && !m_pq_ready;
    if (take_pi || take_msg) pq_valid_next = 1'b1;

    lq_valid_next = lq_valid_reg && !m_lq_ready;
    if (take_cpl) lq_valid_next = 1'b1;

    msg_valid_next = msg_valid_reg && !take_msg;
    if (hold_msg) msg_valid_next = 1'b1;

    msg_wait_next = msg_wait_reg;
    if (take_msg) msg_wait_next = 1'b0;
    else if (take_pi && msg_valid_reg) msg_wait_next = 1'b1;

    // Raise no events
    // Edit drops nothing. A bad record leaves with bad parity, and the unit that discards it
    // counts HDR_PARITY, so each discard is counted once.
    evt_vector = {`MKB_EVT_N{1'b0}};
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      pq_valid_reg  <= 1'b0;
      lq_valid_reg  <= 1'b0;
      msg_valid_reg <= 1'b0;
      msg_wait_reg  <= 1'b0;
    end else begin
      pq_valid_reg  <= pq_valid_next;
      lq_valid_reg  <= lq_valid_next;
      msg_valid_reg <= msg_valid_next;
      msg_wait_reg  <= msg_wait_next;
    end
  end

  // Keep the parity of a held message record
  always @(posedge clk) begin
    if (hold_msg) msg_bad_reg <= lr_bad;
  end

  // Entry registers
  always @(posedge clk) begin
    if (take_pi) pq_rec_reg <= pi_entry;
    else if (take_msg) pq_rec_reg <= msg_entry;
    if (take_cpl) lq_rec_reg <= cpl_entry;
  end

  assign m_pq_valid = pq_valid_reg;
  assign m_pq_rec = pq_rec_reg;
  assign m_lq_valid = lq_valid_reg;
  assign m_lq_rec = lq_rec_reg;

  assign m_evt = evt_vector;

endmodule
