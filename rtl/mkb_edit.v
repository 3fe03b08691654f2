// Egress header editor

`include "mkb_defs.vh"

module mkb_edit (
    input wire clk,
    input wire rst_n,
    input wire down,
    input wire usable,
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
    input wire s_ri_valid,
    output wire s_ri_ready,
    input wire [`MKB_RI_W-1:0] s_ri_rec,
    input wire s_cp_valid,
    output wire s_cp_ready,
    input wire [`MKB_CP_W-1:0] s_cp_rec,
    output wire m_nq_valid,
    input wire m_nq_ready,
    output wire [`MKB_Q_W-1:0] m_nq_rec,
    output wire m_cq_valid,
    input wire m_cq_ready,
    output wire [`MKB_Q_W-1:0] m_cq_rec,
    input wire [`MKB_FENCE_W-1:0] retired_cnt,
    input wire s_msi_valid,
    output wire s_msi_ready,
    input wire [63:0] s_msi_addr,
    input wire [31:0] s_msi_data,
    input wire s_msi_fenced,
    input wire [`MKB_FENCE_W-1:0] s_msi_fence,
    input wire [4:0] s_msi_vector,
    input wire s_msg_valid,
    output wire s_msg_ready,
    input wire [7:0] s_msg_code,
    output wire [`MKB_EVT_N-1:0] m_evt,
    output wire [`MKB_EVT_N-1:0] m_evt_local,
    output wire m_log_valid,
    output wire m_log_local,
    output wire [`MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [`MKB_HDR_W-1:0] m_log_hdr
);

  // The rest of the function vector is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{fcfg[`MKB_FCFG_W-1:27], fcfg[22:13], s_pi_rec[131:129], s_ri_rec[131:129]};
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

  // A bad item keeps its slot and retire count and leaves with DW0 parity inverted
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
      pi_entry[`MKB_Q_HDR] = {pw_dw3, pw_dw2, pw_dw1, pw_dw0};
      pi_entry[`MKB_Q_HPAR] = pw_hpar;
      pi_entry[`MKB_Q_REPORTED] = pi_bad;
      pi_entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
      pi_entry[`MKB_Q_SRC] = `MKB_SRC_PBUF;
      pi_entry[`MKB_Q_SLOT] = s_pi_rec[`MKB_PI_SLOT];
      pi_entry[`MKB_Q_LAST] = s_pi_rec[`MKB_PI_LAST];
      pi_entry[`MKB_Q_CUT] = s_pi_rec[`MKB_PI_CUT];
      pi_entry[`MKB_Q_RDW] = s_pi_rec[`MKB_PI_RDW];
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
    msg_entry[`MKB_Q_REPORTED] = msg_bad_reg;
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
    cpl_entry[`MKB_Q_REPORTED] = lr_bad;
    cpl_entry[`MKB_Q_DATA] = s_lr_rec[`MKB_LR_DATA];
    cpl_entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
    cpl_entry[`MKB_Q_SRC] = lr_with_data ? `MKB_SRC_INLINE : `MKB_SRC_NONE;
    cpl_entry[`MKB_Q_FENCE] = s_lr_rec[`MKB_LR_FENCE];
    cpl_entry[`MKB_Q_FDONE] = s_lr_rec[`MKB_LR_FDONE];
  end

  // Read item fields
  wire [31:0] ri_hdr = s_ri_rec[31:0];
  wire ri_hpar0 = s_ri_rec[128];
  wire [61:0] ri_addr = s_ri_rec[`MKB_RI_EADDR];
  wire [9:0] ri_len = s_ri_rec[`MKB_RI_ELEN];
  wire [3:0] ri_fbe = s_ri_rec[`MKB_RI_EFBE];
  wire [3:0] ri_lbe = s_ri_rec[`MKB_RI_ELBE];
  wire [2:0] ri_epar = s_ri_rec[`MKB_RI_EPAR];

  // Check read item parity
  wire ri_bad = (^{ri_hdr, ri_hpar0}) |
                (^{ri_addr[29:0], ri_epar[0]}) |
                (^{ri_addr[61:30], ri_epar[1]}) |
                (^{ri_len, ri_fbe, ri_lbe, ri_epar[2]});

  // Build memory read header
  wire ri_wide = |ri_addr[61:30];
  reg [31:0] rd_dw0;
  always @(*) begin
    rd_dw0 = 32'd0;
    rd_dw0[`MKB_H_FMT] = ri_wide ? `MKB_FMT_4DW : `MKB_FMT_3DW;
    rd_dw0[`MKB_H_TYPE] = `MKB_TYPE_MEM;
    rd_dw0[`MKB_H_TC] = ri_hdr[`MKB_H_TC];
    rd_dw0[`MKB_H_IDO] = ri_hdr[`MKB_H_IDO] & fcfg[`MKB_FC_IDO_REQ_EN];
    rd_dw0[`MKB_H_RO] = ri_hdr[`MKB_H_RO] & fcfg[`MKB_FC_RO_EN];
    rd_dw0[`MKB_H_NS] = ri_hdr[`MKB_H_NS] & fcfg[`MKB_FC_NS_EN];
    rd_dw0[`MKB_H_LEN] = ri_len;
  end

  wire [31:0] rd_dw1 = {own_id, s_ri_rec[`MKB_RI_TAG], ri_lbe, ri_fbe};
  wire [31:0] rd_dw2 = ri_wide ? ri_addr[61:30] : {ri_addr[29:0], 2'b00};
  wire [31:0] rd_dw3 = ri_wide ? {ri_addr[29:0], 2'b00} : 32'd0;

  reg [`MKB_Q_W-1:0] ri_entry;
  always @(*) begin
    ri_entry = {`MKB_Q_W{1'b0}};
    ri_entry[`MKB_Q_HDR] = {rd_dw3, rd_dw2, rd_dw1, rd_dw0};
    ri_entry[`MKB_Q_HPAR] = {^rd_dw3, ^rd_dw2, ^rd_dw1, (^rd_dw0) ^ ri_bad};
    ri_entry[`MKB_Q_REPORTED] = ri_bad;
    ri_entry[`MKB_Q_ETAG] = s_ri_rec[`MKB_RI_TAG];
    ri_entry[`MKB_Q_ETPAR] = ^s_ri_rec[`MKB_RI_TAG];
    ri_entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
    ri_entry[`MKB_Q_SRC] = `MKB_SRC_NONE;
    ri_entry[`MKB_Q_FENCE] = s_ri_rec[`MKB_RI_FENCE];
    ri_entry[`MKB_Q_FDONE] = s_ri_rec[`MKB_RI_FDONE];
  end

  // Completion piece fields
  wire [9:0] cp_tag = s_cp_rec[`MKB_CP_OTAG];
  wire [2:0] cp_attr = s_cp_rec[`MKB_CP_ATTR];
  wire cp_with_data = s_cp_rec[`MKB_CP_DATA];

  // Build forwarded completion header
  reg [31:0] fc_dw0;
  always @(*) begin
    fc_dw0 = 32'd0;
    fc_dw0[`MKB_H_FMT] = cp_with_data ? `MKB_FMT_3DW_D : `MKB_FMT_3DW;
    fc_dw0[`MKB_H_TYPE] = `MKB_TYPE_CPL;
    fc_dw0[`MKB_H_T9] = cp_tag[9];
    fc_dw0[`MKB_H_TC] = s_cp_rec[`MKB_CP_TC];
    fc_dw0[`MKB_H_T8] = cp_tag[8];
    fc_dw0[`MKB_H_IDO] = cp_attr[`MKB_ATTR_IDO] & fcfg[`MKB_FC_IDO_CPL_EN];
    fc_dw0[`MKB_H_EP] = s_cp_rec[`MKB_CP_POISON];
    fc_dw0[`MKB_H_RO] = cp_attr[`MKB_ATTR_RO];
    fc_dw0[`MKB_H_NS] = cp_attr[`MKB_ATTR_NS];
    fc_dw0[`MKB_H_LEN] = cp_with_data ? s_cp_rec[`MKB_CP_LEN] : 10'd0;
  end

  wire [31:0] fc_dw1 = {own_id, s_cp_rec[`MKB_CP_STATUS], 1'b0, s_cp_rec[`MKB_CP_BCNT]};
  wire [31:0] fc_dw2 = {s_cp_rec[`MKB_CP_RID], cp_tag[7:0], 1'b0, s_cp_rec[`MKB_CP_LADDR]};

  reg [`MKB_Q_W-1:0] cp_entry;
  always @(*) begin
    cp_entry = {`MKB_Q_W{1'b0}};
    cp_entry[`MKB_Q_HDR] = {32'd0, fc_dw2, fc_dw1, fc_dw0};
    cp_entry[`MKB_Q_HPAR] = {1'b0, ^fc_dw2, ^fc_dw1, ^fc_dw0};
    cp_entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
    cp_entry[`MKB_Q_SRC] = cp_with_data ? `MKB_SRC_CPLBUF : `MKB_SRC_NONE;
    cp_entry[`MKB_Q_FENCE] = s_cp_rec[`MKB_CP_FENCE];
    cp_entry[`MKB_Q_FDONE] = s_cp_rec[`MKB_CP_FDONE];
  end

  // Output and message registers
  reg pq_valid_reg;
  reg pq_valid_next;
  reg [`MKB_Q_W-1:0] pq_rec_reg;
  reg pq_local_reg;
  reg lq_valid_reg;
  reg lq_valid_next;
  reg [`MKB_Q_W-1:0] lq_rec_reg;
  reg nq_valid_reg;
  reg [`MKB_Q_W-1:0] nq_rec_reg;
  reg cq_valid_reg;
  reg [`MKB_Q_W-1:0] cq_rec_reg;
  reg msg_valid_reg;
  reg msg_valid_next;
  reg local_wait_reg;
  reg local_wait_next;

  // Records caught by a down, one flag per output
  reg lq_spoil_reg;
  reg nq_spoil_reg;
  reg cq_spoil_reg;

  // Parity reports waiting for the log port, one per input
  reg pi_report_reg;
  reg ri_report_reg;
  reg lr_report_reg;
  reg [`MKB_HDR_W-1:0] pi_report_hdr_reg;
  reg [`MKB_HDR_W-1:0] ri_report_hdr_reg;
  reg [`MKB_HDR_W-1:0] lr_report_hdr_reg;

  // MSI-X writes and error messages
  wire irq_valid;
  wire irq_take;
  wire [`MKB_Q_W-1:0] irq_rec;

  mkb_edit_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .usable(usable),
      .own_id(own_id),
      .retired_cnt(retired_cnt),
      .s_msi_valid(s_msi_valid),
      .s_msi_ready(s_msi_ready),
      .s_msi_addr(s_msi_addr),
      .s_msi_data(s_msi_data),
      .s_msi_fenced(s_msi_fenced),
      .s_msi_fence(s_msi_fence),
      .s_msi_vector(s_msi_vector),
      .s_msg_valid(s_msg_valid),
      .s_msg_ready(s_msg_ready),
      .s_msg_code(s_msg_code),
      .m_valid(irq_valid),
      .m_take(irq_take),
      .m_rec(irq_rec)
  );

  // Arbitrate the posted output
  // Records made on this side take turns with forwarded items, so a waiting
  // MSI-X write never holds up the writes that its fence waits for. The down
  // input is kept out of s_pi_ready for timing. A down that catches a local
  // record in its turn therefore stalls the forwarded items for one cycle.
  wire pq_free = !pq_valid_reg || m_pq_ready;
  wire local_pending = msg_valid_reg || irq_valid;
  wire local_any = !down && local_pending;
  wire local_first = local_pending && local_wait_reg;
  wire pi_open = !pi_report_reg;
  wire take_pi = pq_free && s_pi_valid && !local_first && pi_open;
  wire take_local = pq_free && local_any && (local_first || !(s_pi_valid && pi_open));
  wire take_msg = take_local && msg_valid_reg;

  assign irq_take   = take_local && !msg_valid_reg;
  assign s_pi_ready = pq_free && !local_first && pi_open;

  // Accept local records
  wire lq_free = !lq_valid_reg || m_lq_ready;

  assign s_lr_ready = lq_free && !msg_valid_reg && !lr_report_reg;

  // Route every record by its kind, bad ones too. mkb_xlat queues a credit return for each
  // completion but none for PME_TO_Ack, so a bad message goes to the posted queue.
  wire lr_fire = s_lr_valid && s_lr_ready;
  wire take_cpl = lr_fire && !lr_msg;
  wire hold_msg = lr_fire && lr_msg;

  // Accept read items and completion pieces
  wire nq_free = !nq_valid_reg || m_nq_ready;
  wire cq_free = !cq_valid_reg || m_cq_ready;
  wire take_ri = s_ri_valid && nq_free && !ri_report_reg;
  wire take_cp = s_cp_valid && cq_free;

  assign s_ri_ready = nq_free && !ri_report_reg;
  assign s_cp_ready = cq_free;

  // Next state
  // A PME_TO_Ack, MSI-X write or error message that is held or arrives while
  // the side is down is dropped, in the posted output register too.
  always @(*) begin
    pq_valid_next = pq_valid_reg && !m_pq_ready && !(down && pq_local_reg);
    if (take_pi || take_local) pq_valid_next = 1'b1;

    lq_valid_next = lq_valid_reg && !m_lq_ready;
    if (take_cpl) lq_valid_next = 1'b1;

    msg_valid_next  = !down && ((msg_valid_reg && !take_msg) || hold_msg);

    local_wait_next = local_wait_reg;
    if (take_local || down) local_wait_next = 1'b0;
    else if (take_pi && local_any) local_wait_next = 1'b1;
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      pq_valid_reg   <= 1'b0;
      lq_valid_reg   <= 1'b0;
      nq_valid_reg   <= 1'b0;
      cq_valid_reg   <= 1'b0;
      msg_valid_reg  <= 1'b0;
      local_wait_reg <= 1'b0;
    end else begin
      pq_valid_reg   <= pq_valid_next;
      lq_valid_reg   <= lq_valid_next;
      nq_valid_reg   <= take_ri || (nq_valid_reg && !m_nq_ready);
      cq_valid_reg   <= take_cp || (cq_valid_reg && !m_cq_ready);
      msg_valid_reg  <= msg_valid_next;
      local_wait_reg <= local_wait_next;
    end
  end

  // Mark records caught by a down
  // mkb_order flushes only while the side is down and for as long as its own
  // queues drain, so a record still here after that would be sent. A local
  // completion, read or completion piece taken or held during a down leaves
  // with DW0 parity inverted and the reported flag set, so that order and tx
  // discard it quietly and still return its credit, free its tag or skip its
  // payload lines. A forwarded write is left alone, because order drops it
  // toward a side that is not usable and counts it as PEER_DROP, and usable
  // stays low until the tracker flush after the down is over.
  always @(posedge clk) begin
    if (!rst_n) begin
      lq_spoil_reg <= 1'b0;
      nq_spoil_reg <= 1'b0;
      cq_spoil_reg <= 1'b0;
    end else begin
      lq_spoil_reg <= take_cpl ? down : (lq_spoil_reg || down);
      nq_spoil_reg <= take_ri ? down : (nq_spoil_reg || down);
      cq_spoil_reg <= take_cp ? down : (cq_spoil_reg || down);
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
    else if (take_local) pq_rec_reg <= irq_rec;
    if (take_pi || take_local) pq_local_reg <= take_local;
    if (take_cpl) lq_rec_reg <= cpl_entry;
    if (take_ri) nq_rec_reg <= ri_entry;
    if (take_cp) cq_rec_reg <= cp_entry;
  end

  // Report header parity errors on the side that owns the TLP
  // A bad record still leaves with DW0 parity inverted, so that the queue behind drops it and
  // releases its slot, credit or tag. Forwarded writes and read sub-requests belong to the
  // other side, local completions and messages to this side.
  wire report_lr = lr_report_reg;
  wire report_pi = pi_report_reg && !lr_report_reg;
  wire report_ri = ri_report_reg && !lr_report_reg && !pi_report_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pi_report_reg <= 1'b0;
      ri_report_reg <= 1'b0;
      lr_report_reg <= 1'b0;
    end else begin
      pi_report_reg <= (take_pi && !pi_retire && pi_bad) || (pi_report_reg && !report_pi);
      ri_report_reg <= (take_ri && ri_bad) || (ri_report_reg && !report_ri);
      lr_report_reg <= (lr_fire && lr_bad) || (lr_report_reg && !report_lr);
    end
  end

  always @(posedge clk) begin
    if (take_pi) pi_report_hdr_reg <= s_pi_rec[`MKB_PI_HDR];
    if (take_ri) ri_report_hdr_reg <= s_ri_rec[`MKB_RI_HDR];
    if (take_cpl) lr_report_hdr_reg <= {32'd0, cpl_dw2, cpl_dw1, cpl_dw0};
    else if (hold_msg) lr_report_hdr_reg <= {64'd0, msg_dw1, msg_dw0};
  end

  // Log and event registers
  reg log_valid_reg;
  reg log_local_reg;
  reg [`MKB_HDR_W-1:0] log_hdr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg <= 1'b0;
      log_local_reg <= 1'b0;
    end else begin
      log_valid_reg <= report_lr || report_pi || report_ri;
      log_local_reg <= report_lr;
    end
  end

  always @(posedge clk) begin
    if (report_lr) log_hdr_reg <= lr_report_hdr_reg;
    else if (report_pi) log_hdr_reg <= pi_report_hdr_reg;
    else if (report_ri) log_hdr_reg <= ri_report_hdr_reg;
  end

  // Event vectors
  genvar event_index;
  generate
    for (event_index = 0; event_index < `MKB_EVT_N; event_index = event_index + 1) begin : g_evt
      if (event_index == `MKB_EVT_HDR_PARITY) begin : g_parity
        assign m_evt[event_index] = log_valid_reg && !log_local_reg;
        assign m_evt_local[event_index] = log_valid_reg && log_local_reg;
      end else begin : g_none
        assign m_evt[event_index] = 1'b0;
        assign m_evt_local[event_index] = 1'b0;
      end
    end
  endgenerate

  // Spoil a marked record
  // A record that is already reported keeps its inverted parity.
  function [`MKB_Q_W-1:0] spoiled;
    input [`MKB_Q_W-1:0] rec;
    input mark;
    reg [`MKB_HPAR_W-1:0] hpar;
    begin
      spoiled = rec;
      hpar = rec[`MKB_Q_HPAR];
      hpar[0] = hpar[0] ^ (mark & ~rec[`MKB_Q_REPORTED]);
      spoiled[`MKB_Q_HPAR] = hpar;
      spoiled[`MKB_Q_REPORTED] = rec[`MKB_Q_REPORTED] | mark;
    end
  endfunction

  assign m_pq_valid = pq_valid_reg;
  assign m_pq_rec = pq_rec_reg;
  assign m_lq_valid = lq_valid_reg;
  assign m_lq_rec = spoiled(lq_rec_reg, lq_spoil_reg);
  assign m_nq_valid = nq_valid_reg;
  assign m_nq_rec = spoiled(nq_rec_reg, nq_spoil_reg);
  assign m_cq_valid = cq_valid_reg;
  assign m_cq_rec = spoiled(cq_rec_reg, cq_spoil_reg);
  assign m_log_valid = log_valid_reg;
  assign m_log_local = log_local_reg;
  assign m_log_code = `MKB_EVT_HDR_PARITY;
  assign m_log_hdr = log_hdr_reg;

endmodule
