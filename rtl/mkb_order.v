// Egress ordering queues

`include "mkb_defs.vh"

module mkb_order (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       down,
    input  wire                       usable,
    input  wire [  `MKB_FC_HDR_W-1:0] s_fc_ph,
    input  wire [ `MKB_FC_DATA_W-1:0] s_fc_pd,
    input  wire [  `MKB_FC_HDR_W-1:0] s_fc_nph,
    input  wire [ `MKB_FC_DATA_W-1:0] s_fc_npd,
    input  wire [  `MKB_FC_HDR_W-1:0] s_fc_cplh,
    input  wire [ `MKB_FC_DATA_W-1:0] s_fc_cpld,
    input  wire [                5:0] s_fc_inf,
    input  wire                       s_pq_valid,
    output wire                       s_pq_ready,
    input  wire [       `MKB_Q_W-1:0] s_pq_rec,
    input  wire                       s_lq_valid,
    output wire                       s_lq_ready,
    // Posted-only fields of a local completion are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `MKB_Q_W-1:0] s_lq_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_nq_valid,
    output wire                       s_nq_ready,
    // Only the header, its parity, the source, the fence and the reported flag are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `MKB_Q_W-1:0] s_nq_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_cq_valid,
    output wire                       s_cq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `MKB_Q_W-1:0] s_cq_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `MKB_TAGS-1:0] cancel_vec,
    output wire                       m_npdrop_valid,
    output wire [     `MKB_TAG_W-1:0] m_npdrop_tag,
    output wire                       m_skip_valid,
    output wire                       m_msi_return_valid,
    output wire [                4:0] m_msi_return_vector,
    output wire                       m_msi_return_fenced,
    output wire                       m_tx_valid,
    input  wire                       m_tx_ready,
    output wire [       `MKB_Q_W-1:0] m_tx_rec,
    input  wire                       s_refund_valid,
    input  wire [   `MKB_CLASS_W-1:0] s_refund_class,
    input  wire [  `MKB_FC_HDR_W-1:0] s_refund_hdr,
    input  wire [ `MKB_FC_DATA_W-1:0] s_refund_data,
    output wire                       m_odisc_valid,
    output wire [ `MKB_PB_SLOT_W-1:0] m_odisc_slot,
    output wire [   `MKB_FENCE_W-1:0] retired_cnt,
    output wire                       lcpl_done,
    output wire [     `MKB_EVT_N-1:0] m_evt,
    output wire [     `MKB_EVT_N-1:0] m_evt_local,
    output wire                       m_log_valid,
    output wire                       m_log_local,
    output wire [`MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [     `MKB_HDR_W-1:0] m_log_hdr
);

  localparam INLINE_W = 64;
  localparam NUM_QUEUES = 4;
  localparam QUEUE_POSTED = 0;
  localparam QUEUE_LOCAL = 1;
  localparam QUEUE_NP = 2;
  localparam QUEUE_CPL = 3;

  // Stored bodies, header and parity first
  localparam LOCAL_BODY_W = `MKB_HDR_W + `MKB_HPAR_W + INLINE_W + 1 + `MKB_SRC_W;
  localparam NP_BODY_W = `MKB_HDR_W + `MKB_HPAR_W + `MKB_TAG_W + 1 + 1 + `MKB_SRC_W;
  localparam CPL_BODY_W = `MKB_HDR_W + `MKB_HPAR_W + `MKB_SRC_W + 1;

  // Queue depths, derived in the specification
  localparam LOCAL_DEPTH = 32;
  localparam LOCAL_PTR_W = 5;
  localparam NP_DEPTH = 8;
  localparam NP_PTR_W = 3;
  localparam CPL_DEPTH = 4;
  localparam CPL_PTR_W = 2;

  // Link state
  reg                       drain_reg;

  // Ledger state
  // The checker and the testbench read the ledger state.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `MKB_FC_HDR_W-1:0] limit_ph;
  wire [`MKB_FC_DATA_W-1:0] limit_pd;
  wire [ `MKB_FC_HDR_W-1:0] limit_nph;
  wire [`MKB_FC_DATA_W-1:0] limit_npd;
  wire [ `MKB_FC_HDR_W-1:0] limit_cplh;
  wire                      inf_ph;
  wire                      inf_pd;
  wire                      inf_nph;
  wire                      inf_npd;
  wire                      inf_cplh;
  wire [ `MKB_FC_HDR_W-1:0] consumed_ph;
  wire [`MKB_FC_DATA_W-1:0] consumed_pd;
  wire [ `MKB_FC_HDR_W-1:0] consumed_nph;
  wire [`MKB_FC_DATA_W-1:0] consumed_npd;
  wire [ `MKB_FC_HDR_W-1:0] consumed_cplh;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MKB_FC_DATA_W-1:0] limit_cpld;
  wire                      inf_cpld;
  wire [`MKB_FC_DATA_W-1:0] consumed_cpld;
  reg                       refund_valid_reg;
  reg  [  `MKB_CLASS_W-1:0] refund_class_reg;
  reg  [ `MKB_FC_HDR_W-1:0] refund_hdr_reg;
  reg  [`MKB_FC_DATA_W-1:0] refund_data_reg;

  // Posted queue
  wire                      posted_busy;
  wire                      posted_head_valid;
  wire [      `MKB_Q_W-1:0] posted_head_rec;
  wire                      posted_head_4dw;
  wire                      posted_par_bad;
  wire [`MKB_FC_DATA_W-1:0] posted_quot;
  wire                      posted_rem;
  wire [`MKB_FC_DATA_W-1:0] posted_charge;
  wire                      posted_send;
  wire                      posted_leave;
  wire                      ph_ok;
  wire                      pd_ok;
  reg  [      `MKB_Q_W-1:0] posted_out_rec;

  // Local completion queue
  wire                      local_busy;
  wire                      local_head_valid;
  wire [  LOCAL_BODY_W-1:0] local_head_body;
  wire [  `MKB_FENCE_W-1:0] local_head_fence;
  wire                      local_head_fdone;
  wire                      local_fence_ok;
  wire                      local_head_4dw;
  wire                      local_par_bad;
  wire [`MKB_FC_DATA_W-1:0] local_quot;
  wire                      local_rem;
  wire [`MKB_FC_DATA_W-1:0] local_charge;
  wire                      local_send;
  wire                      local_leave;
  wire                      cplh_ok;
  wire                      cpld_ok;
  reg  [      `MKB_Q_W-1:0] local_head_rec;

  // Non-posted queue
  wire                      np_busy;
  wire                      np_head_valid;
  wire [     NP_BODY_W-1:0] np_head_body;
  wire [  `MKB_FENCE_W-1:0] np_head_fence;
  wire                      np_head_fdone;
  wire                      np_fence_ok;
  wire                      np_head_data;
  wire                      np_head_4dw;
  wire                      np_par_bad;
  wire [`MKB_FC_DATA_W-1:0] np_quot;
  wire                      np_rem;
  wire [`MKB_FC_DATA_W-1:0] np_charge;
  wire                      np_charged;
  wire                      np_leave;
  wire                      nph_ok;
  wire                      npd_fits;
  reg  [      `MKB_Q_W-1:0] np_head_rec;

  // Forwarded completion queue
  wire                      cpl_write;
  wire                      cpl_head_valid;
  wire [    CPL_BODY_W-1:0] cpl_head_body;
  wire [  `MKB_FENCE_W-1:0] cpl_head_fence;
  wire                      cpl_head_fdone;
  wire                      cpl_fence_ok;
  wire                      cpl_par_bad;
  wire [`MKB_FC_DATA_W-1:0] cpl_quot;
  wire                      cpl_rem;
  wire [`MKB_FC_DATA_W-1:0] cpl_charge;
  wire                      cpl_charged;
  wire                      cpl_leave;
  wire                      cpl_data_ok;
  reg  [      `MKB_Q_W-1:0] cpl_head_rec;

  // Head decode outputs that these queues do not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      posted_head_data;
  wire                      local_head_data;
  wire                      cpl_head_4dw;
  wire                      cpl_head_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Selection and output
  wire [    NUM_QUEUES-1:0] arb_req;
  wire [    NUM_QUEUES-1:0] arb_grant;
  // The progress checker reads the last winner.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               1:0] arb_last;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       out_valid_reg;
  reg  [      `MKB_Q_W-1:0] out_rec_reg;

  // Flush while down and until the old queues are empty
  // Heads are flushed only once the output register is empty, because it
  // shares the drop reports with them.
  wire                      flush = down | drain_reg;
  wire                      enq_block = drain_reg & ~down;
  wire                      enq_enable = rst_n & ~enq_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= 1'b0;
    end else begin
      drain_reg <= flush & (posted_busy | local_busy | np_busy | cpl_head_valid | cpl_write);
    end
  end

  // Register refunds
  always @(posedge clk) begin
    if (!rst_n) begin
      refund_valid_reg <= 1'b0;
    end else begin
      refund_valid_reg <= s_refund_valid & ~flush;
    end
    refund_class_reg <= s_refund_class;
    refund_hdr_reg   <= s_refund_hdr;
    refund_data_reg  <= s_refund_data;
  end

  // Posted queue
  mkb_order_posted u_posted (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enq_enable),
      .s_valid(s_pq_valid),
      .s_ready(s_pq_ready),
      .s_rec(s_pq_rec),
      .head_valid(posted_head_valid),
      .head_rec(posted_head_rec),
      .leave(posted_leave),
      .busy(posted_busy),
      .retired(retired_cnt)
  );

  wire [`MKB_HDR_W-1:0] posted_head_hdr = posted_head_rec[`MKB_Q_HDR];
  wire                  posted_head_pbuf = posted_head_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF;

  mkb_order_head u_posted_head (
      .hdr(posted_head_hdr),
      .hpar(posted_head_rec[`MKB_Q_HPAR]),
      .four_dw(posted_head_4dw),
      .has_data(posted_head_data),
      .par_bad(posted_par_bad),
      .need_quot(posted_quot),
      .need_rem(posted_rem),
      .charge(posted_charge)
  );

  mkb_order_ledger #(
      .CLASS(`MKB_CLASS_P)
  ) u_ledger_posted (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .s_limit_hdr(s_fc_ph),
      .s_limit_data(s_fc_pd),
      .s_inf_hdr(s_fc_inf[`MKB_FC_INF_PH]),
      .s_inf_data(s_fc_inf[`MKB_FC_INF_PD]),
      .refund_valid(refund_valid_reg),
      .refund_class(refund_class_reg),
      .refund_hdr(refund_hdr_reg),
      .refund_data(refund_data_reg),
      .need_quot(posted_quot),
      .need_rem(posted_rem),
      .charge(posted_send),
      .charge_data(posted_charge),
      .hdr_ok(ph_ok),
      .data_ok(pd_ok),
      .limit_hdr(limit_ph),
      .limit_data(limit_pd),
      .inf_hdr(inf_ph),
      .inf_data(inf_pd),
      .consumed_hdr(consumed_ph),
      .consumed_data(consumed_pd)
  );

  // Discard forwarded pieces and MSI-X writes toward an unusable side, and
  // everything while flushing
  wire posted_head_msix = posted_head_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE;
  wire posted_request = posted_head_pbuf | (posted_head_msix & ~posted_par_bad);
  wire posted_force = posted_head_valid & (flush ? ~out_valid_reg : (~usable & posted_request));

  // Local completion queue
  mkb_order_ramq #(
      .DEPTH (LOCAL_DEPTH),
      .PTR_W (LOCAL_PTR_W),
      .BODY_W(LOCAL_BODY_W),
      .RAM_W (256)
  ) u_local (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enq_enable),
      .s_valid(s_lq_valid),
      .s_ready(s_lq_ready),
      .s_body({
        s_lq_rec[`MKB_Q_SRC],
        s_lq_rec[`MKB_Q_REPORTED],
        s_lq_rec[`MKB_Q_DATA],
        s_lq_rec[`MKB_Q_HPAR],
        s_lq_rec[`MKB_Q_HDR]
      }),
      .s_fence(s_lq_rec[`MKB_Q_FENCE]),
      .s_fdone(s_lq_rec[`MKB_Q_FDONE]),
      .retired(retired_cnt),
      .head_valid(local_head_valid),
      .head_body(local_head_body),
      .head_fence(local_head_fence),
      .head_fdone(local_head_fdone),
      .head_reached(local_fence_ok),
      .pop(local_leave),
      .busy(local_busy)
  );

  wire [ `MKB_HDR_W-1:0] local_head_hdr = local_head_body[`MKB_HDR_W-1:0];
  wire [`MKB_HPAR_W-1:0] local_head_hpar = local_head_body[`MKB_HDR_W+:`MKB_HPAR_W];
  wire                   local_reported = local_head_body[LOCAL_BODY_W-`MKB_SRC_W-1];

  mkb_order_head u_local_head (
      .hdr(local_head_hdr),
      .hpar(local_head_hpar),
      .four_dw(local_head_4dw),
      .has_data(local_head_data),
      .par_bad(local_par_bad),
      .need_quot(local_quot),
      .need_rem(local_rem),
      .charge(local_charge)
  );

  wire local_force = local_head_valid & flush;

  // Completion credits, shared by local and forwarded completions
  mkb_order_ledger #(
      .CLASS(`MKB_CLASS_CPL)
  ) u_ledger_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .s_limit_hdr(s_fc_cplh),
      .s_limit_data(s_fc_cpld),
      .s_inf_hdr(s_fc_inf[`MKB_FC_INF_CPLH]),
      .s_inf_data(s_fc_inf[`MKB_FC_INF_CPLD]),
      .refund_valid(refund_valid_reg),
      .refund_class(refund_class_reg),
      .refund_hdr(refund_hdr_reg),
      .refund_data(refund_data_reg),
      .need_quot(local_quot),
      .need_rem(local_rem),
      .charge(local_send | cpl_charged),
      .charge_data(local_send ? local_charge : cpl_charge),
      .hdr_ok(cplh_ok),
      .data_ok(cpld_ok),
      .limit_hdr(limit_cplh),
      .limit_data(limit_cpld),
      .inf_hdr(inf_cplh),
      .inf_data(inf_cpld),
      .consumed_hdr(consumed_cplh),
      .consumed_data(consumed_cpld)
  );

  // Non-posted queue
  mkb_order_ramq #(
      .DEPTH (NP_DEPTH),
      .PTR_W (NP_PTR_W),
      .BODY_W(NP_BODY_W),
      .RAM_W (192)
  ) u_np (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enq_enable),
      .s_valid(s_nq_valid),
      .s_ready(s_nq_ready),
      .s_body({
        s_nq_rec[`MKB_Q_SRC],
        s_nq_rec[`MKB_Q_REPORTED],
        s_nq_rec[`MKB_Q_ETPAR],
        s_nq_rec[`MKB_Q_ETAG],
        s_nq_rec[`MKB_Q_HPAR],
        s_nq_rec[`MKB_Q_HDR]
      }),
      .s_fence(s_nq_rec[`MKB_Q_FENCE]),
      .s_fdone(s_nq_rec[`MKB_Q_FDONE]),
      .retired(retired_cnt),
      .head_valid(np_head_valid),
      .head_body(np_head_body),
      .head_fence(np_head_fence),
      .head_fdone(np_head_fdone),
      .head_reached(np_fence_ok),
      .pop(np_leave),
      .busy(np_busy)
  );

  wire [ `MKB_HDR_W-1:0] np_head_hdr = np_head_body[`MKB_HDR_W-1:0];
  wire [`MKB_HPAR_W-1:0] np_head_hpar = np_head_body[`MKB_HDR_W+:`MKB_HPAR_W];
  wire [ `MKB_TAG_W-1:0] np_head_etag = np_head_body[`MKB_HDR_W+`MKB_HPAR_W+:`MKB_TAG_W];
  wire                   np_head_etpar = np_head_body[`MKB_HDR_W+`MKB_HPAR_W+`MKB_TAG_W];
  wire                   np_reported = np_head_body[NP_BODY_W-`MKB_SRC_W-1];

  mkb_order_head u_np_head (
      .hdr(np_head_hdr),
      .hpar(np_head_hpar),
      .four_dw(np_head_4dw),
      .has_data(np_head_data),
      .par_bad(np_par_bad),
      .need_quot(np_quot),
      .need_rem(np_rem),
      .charge(np_charge)
  );

  // Pick the tag of the head
  // DW1 gives the tag when it passes parity, else the protected copy. With
  // both bad the tag is unknown, so nothing is looked up or reported.
  wire                  np_dw1_ok = ~^{np_head_hdr[63:32], np_head_hpar[1]};
  wire                  np_copy_ok = ~^{np_head_etag, np_head_etpar};
  wire                  np_tag_known = np_dw1_ok | np_copy_ok;
  wire [`MKB_TAG_W-1:0] np_head_tag = np_dw1_ok ? np_head_hdr[`MKB_H_TAG] : np_head_etag;

  // Drop a cancelled head and any head toward an unusable side
  // A head with a bad header is dropped only when it wins selection, so that
  // its parity event never meets another one.
  wire                  np_cancel = ~np_par_bad & (cancel_vec[np_head_hdr[`MKB_H_TAG]] | ~usable);
  wire                  np_force = np_head_valid & (flush ? ~out_valid_reg : np_cancel);

  mkb_order_ledger #(
      .CLASS(`MKB_CLASS_NP)
  ) u_ledger_np (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .s_limit_hdr(s_fc_nph),
      .s_limit_data(s_fc_npd),
      .s_inf_hdr(s_fc_inf[`MKB_FC_INF_NPH]),
      .s_inf_data(s_fc_inf[`MKB_FC_INF_NPD]),
      .refund_valid(refund_valid_reg),
      .refund_class(refund_class_reg),
      .refund_hdr(refund_hdr_reg),
      .refund_data(refund_data_reg),
      .need_quot(np_quot),
      .need_rem(np_rem),
      .charge(np_charged),
      .charge_data(np_charge),
      .hdr_ok(nph_ok),
      .data_ok(npd_fits),
      .limit_hdr(limit_nph),
      .limit_data(limit_npd),
      .inf_hdr(inf_nph),
      .inf_data(inf_npd),
      .consumed_hdr(consumed_nph),
      .consumed_data(consumed_npd)
  );

  wire npd_ok = ~np_head_data | npd_fits;

  // Forwarded completion queue
  mkb_order_queue #(
      .DEPTH (CPL_DEPTH),
      .PTR_W (CPL_PTR_W),
      .BODY_W(CPL_BODY_W)
  ) u_cpl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enq_enable),
      .s_valid(s_cq_valid),
      .s_ready(s_cq_ready),
      .s_body({
        s_cq_rec[`MKB_Q_REPORTED], s_cq_rec[`MKB_Q_SRC], s_cq_rec[`MKB_Q_HPAR], s_cq_rec[`MKB_Q_HDR]
      }),
      .s_fence(s_cq_rec[`MKB_Q_FENCE]),
      .s_fdone(s_cq_rec[`MKB_Q_FDONE]),
      .retired(retired_cnt),
      .head_valid(cpl_head_valid),
      .head_body(cpl_head_body),
      .head_fence(cpl_head_fence),
      .head_fdone(cpl_head_fdone),
      .head_reached(cpl_fence_ok),
      .pop(cpl_leave),
      .write(cpl_write)
  );

  wire [ `MKB_HDR_W-1:0] cpl_head_hdr = cpl_head_body[`MKB_HDR_W-1:0];
  wire [`MKB_HPAR_W-1:0] cpl_head_hpar = cpl_head_body[`MKB_HDR_W+:`MKB_HPAR_W];
  wire [ `MKB_SRC_W-1:0] cpl_head_src = cpl_head_body[`MKB_HDR_W+`MKB_HPAR_W+:`MKB_SRC_W];

  mkb_order_head u_cpl_head (
      .hdr(cpl_head_hdr),
      .hpar(cpl_head_hpar),
      .four_dw(cpl_head_4dw),
      .has_data(cpl_head_data),
      .par_bad(cpl_par_bad),
      .need_quot(cpl_quot),
      .need_rem(cpl_rem),
      .charge(cpl_charge)
  );

  wire cpl_force = cpl_head_valid & flush & ~out_valid_reg;

  mkb_order_credit #(
      .WIDTH(`MKB_FC_DATA_W)
  ) u_credit_cpl_data (
      .limit(limit_cpld),
      .consumed(consumed_cpld),
      .need_quot(cpl_quot),
      .need_rem(cpl_rem),
      .infinite(inf_cpld),
      .ok(cpl_data_ok)
  );

  // Select one head
  // A record that mkb_edit already counted and logged comes with its DW0
  // parity inverted and the reported flag set. It is discarded like any bad
  // header, without a second event.
  // Posted, local and non-posted heads with bad parity compete without
  // credits and are dropped here when they win, so parity events never
  // collide. Forwarded completion heads with bad parity go on to mkb_tx
  // uncharged, which discards them there, because only it can skip a
  // piece's payload lines.
  wire arb_go = ~flush & (~out_valid_reg | m_tx_ready);
  assign arb_req[QUEUE_POSTED] = posted_head_valid & ~posted_force
      & (posted_par_bad | (ph_ok & pd_ok));
  assign arb_req[QUEUE_LOCAL] = local_head_valid
      & (local_par_bad | (cplh_ok & cpld_ok & local_fence_ok));
  assign arb_req[QUEUE_NP] = np_head_valid & ~np_force
      & (np_par_bad | (nph_ok & npd_ok & np_fence_ok));
  assign arb_req[QUEUE_CPL] = cpl_head_valid & ~cpl_force
      & (cpl_par_bad | (cplh_ok & cpl_data_ok & cpl_fence_ok));

  mkb_order_arb #(
      .NUM(NUM_QUEUES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .go(arb_go),
      .req(arb_req),
      .grant(arb_grant),
      .last(arb_last)
  );

  wire posted_take = arb_grant[QUEUE_POSTED];
  assign posted_send  = posted_take & ~posted_par_bad;
  assign posted_leave = posted_take | posted_force;
  wire local_take = arb_grant[QUEUE_LOCAL];
  assign local_send  = local_take & ~local_par_bad;
  assign local_leave = local_take | local_force;
  wire np_take = arb_grant[QUEUE_NP];
  assign np_charged = np_take & ~np_par_bad;
  wire np_gone = np_force | (np_take & np_par_bad);
  assign np_leave = np_take | np_force;
  wire cpl_take = arb_grant[QUEUE_CPL];
  assign cpl_charged = cpl_take & ~cpl_par_bad;
  assign cpl_leave   = cpl_take | cpl_force;

  // Rebuild records and write the charge into them
  // mkb_tx gives back exactly this charge if it drops the record, because a
  // header whose parity failed cannot be trusted to recompute it.
  always @(*) begin
    posted_out_rec = posted_head_rec;
    posted_out_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_P;
    posted_out_rec[`MKB_Q_CHG_HDR] = 1'b1;
    posted_out_rec[`MKB_Q_CHG_DATA] = posted_charge[`MKB_CHG_DATA_W-1:0];

    local_head_rec = {`MKB_Q_W{1'b0}};
    local_head_rec[`MKB_Q_HDR] = local_head_hdr;
    local_head_rec[`MKB_Q_HPAR] = local_head_hpar;
    local_head_rec[`MKB_Q_DATA] = local_head_body[`MKB_HDR_W+`MKB_HPAR_W+:INLINE_W];
    local_head_rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
    local_head_rec[`MKB_Q_SRC] = local_head_body[LOCAL_BODY_W-1-:`MKB_SRC_W];
    local_head_rec[`MKB_Q_FENCE] = local_head_fence;
    local_head_rec[`MKB_Q_FDONE] = local_head_fdone;
    local_head_rec[`MKB_Q_REPORTED] = local_reported;
    local_head_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_CPL;
    local_head_rec[`MKB_Q_CHG_HDR] = 1'b1;
    local_head_rec[`MKB_Q_CHG_DATA] = local_charge[`MKB_CHG_DATA_W-1:0];

    np_head_rec = {`MKB_Q_W{1'b0}};
    np_head_rec[`MKB_Q_HDR] = np_head_hdr;
    np_head_rec[`MKB_Q_HPAR] = np_head_hpar;
    np_head_rec[`MKB_Q_ETAG] = np_head_etag;
    np_head_rec[`MKB_Q_ETPAR] = np_head_etpar;
    np_head_rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
    np_head_rec[`MKB_Q_SRC] = np_head_body[NP_BODY_W-1-:`MKB_SRC_W];
    np_head_rec[`MKB_Q_FENCE] = np_head_fence;
    np_head_rec[`MKB_Q_FDONE] = np_head_fdone;
    np_head_rec[`MKB_Q_REPORTED] = np_reported;
    np_head_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_NP;
    np_head_rec[`MKB_Q_CHG_HDR] = 1'b1;
    np_head_rec[`MKB_Q_CHG_DATA] = np_charge[`MKB_CHG_DATA_W-1:0];

    cpl_head_rec = {`MKB_Q_W{1'b0}};
    cpl_head_rec[`MKB_Q_HDR] = cpl_head_hdr;
    cpl_head_rec[`MKB_Q_HPAR] = cpl_head_hpar;
    cpl_head_rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
    cpl_head_rec[`MKB_Q_SRC] = cpl_head_src;
    cpl_head_rec[`MKB_Q_FENCE] = cpl_head_fence;
    cpl_head_rec[`MKB_Q_FDONE] = cpl_head_fdone;
    cpl_head_rec[`MKB_Q_REPORTED] = cpl_head_body[CPL_BODY_W-1];
    cpl_head_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_CPL;
    cpl_head_rec[`MKB_Q_CHG_HDR] = ~cpl_par_bad;
    cpl_head_rec[`MKB_Q_CHG_DATA] = cpl_par_bad ? {`MKB_CHG_DATA_W{1'b0}}
        : cpl_charge[`MKB_CHG_DATA_W-1:0];
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (flush) begin
      out_valid_reg <= 1'b0;
    end else if (arb_go) begin
      out_valid_reg <= posted_send | local_send | np_charged | cpl_take;
    end
  end

  always @(posedge clk) begin
    if (arb_go) begin
      if (posted_take) begin
        out_rec_reg <= posted_out_rec;
      end else if (local_take) begin
        out_rec_reg <= local_head_rec;
      end else if (np_take) begin
        out_rec_reg <= np_head_rec;
      end else begin
        out_rec_reg <= cpl_head_rec;
      end
    end
  end

  assign m_tx_valid = rst_n & out_valid_reg & ~flush;
  assign m_tx_rec   = out_rec_reg;


  // Drop reports, counts and logs
  mkb_order_report u_report (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .out_valid(out_valid_reg),
      .out_rec(out_rec_reg),
      .posted_take(posted_take),
      .posted_leave(posted_leave),
      .posted_send(posted_send),
      .posted_force(posted_force),
      .posted_par_bad(posted_par_bad),
      .posted_head_rec(posted_head_rec),
      .posted_head_4dw(posted_head_4dw),
      .local_take(local_take),
      .local_leave(local_leave),
      .local_par_bad(local_par_bad),
      .local_reported(local_reported),
      .local_head_hdr(local_head_hdr),
      .local_head_4dw(local_head_4dw),
      .np_take(np_take),
      .np_par_bad(np_par_bad),
      .np_reported(np_reported),
      .np_gone(np_gone),
      .np_tag_known(np_tag_known),
      .np_head_tag(np_head_tag),
      .np_head_hdr(np_head_hdr),
      .np_head_4dw(np_head_4dw),
      .cpl_force(cpl_force),
      .cpl_head_src(cpl_head_src),
      .m_odisc_valid(m_odisc_valid),
      .m_odisc_slot(m_odisc_slot),
      .lcpl_done(lcpl_done),
      .m_npdrop_valid(m_npdrop_valid),
      .m_npdrop_tag(m_npdrop_tag),
      .m_skip_valid(m_skip_valid),
      .m_msi_return_valid(m_msi_return_valid),
      .m_msi_return_vector(m_msi_return_vector),
      .m_msi_return_fenced(m_msi_return_fenced),
      .m_evt(m_evt),
      .m_evt_local(m_evt_local),
      .m_log_valid(m_log_valid),
      .m_log_local(m_log_local),
      .m_log_code(m_log_code),
      .m_log_hdr(m_log_hdr)
  );

endmodule
