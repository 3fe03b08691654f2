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

  localparam POSTED_DEPTH = 8;
  localparam POSTED_PTR_W = 3;
  localparam LOCAL_DEPTH = 32;
  localparam LOCAL_PTR_W = 5;
  localparam INLINE_W = 64;
  localparam LOCAL_BODY_W = 1 + `MKB_HPAR_W + INLINE_W + `MKB_SRC_W + `MKB_HDR_W;

  // Queue depths of the read path
  // At link rate with 512-byte reads and 128 outstanding, a 256-byte
  // sub-request leaves about every three cycles. Eight entries absorb the
  // sub-requests of four reads while the other queues are served. Reads that
  // wait for NPH credits back up into the read queue of mkb_split, so more
  // entries would only hold them twice.
  // A completion piece reaches this queue only after its payload lines sit
  // in the output FIFO of the completion buffer, which holds a few pieces,
  // so four entries never throttle it.
  localparam NP_DEPTH = 8;
  localparam NP_PTR_W = 3;
  localparam CPL_DEPTH = 4;
  localparam CPL_PTR_W = 2;
  localparam BODY_W = 1 + `MKB_SRC_W + `MKB_HPAR_W + `MKB_HDR_W;

  // A posted entry accumulates the counts of RETIRE items behind it. Input
  // stalls while the tail count is above ROOM, so one more item always fits.
  localparam ACC_W = 10;
  localparam [ACC_W-1:0] ACC_ROOM = 10'd896;

  localparam NUM_QUEUES = 4;
  localparam QUEUE_POSTED = 0;
  localparam QUEUE_LOCAL = 1;
  localparam QUEUE_NP = 2;
  localparam QUEUE_CPL = 3;

  // Header checks
  function parity_bad;
    input [`MKB_HDR_W-1:0] hdr;
    input [`MKB_HPAR_W-1:0] hpar;
    input four_dw;
    begin
      parity_bad = (^{hdr[31:0], hpar[0]})
          | (^{hdr[63:32], hpar[1]})
          | (^{hdr[95:64], hpar[2]})
          | (four_dw & (^{hdr[127:96], hpar[3]}));
    end
  endfunction

  // Data credits are ceil(Length / 4), split as quotient and remainder flag
  function [`MKB_FC_DATA_W-1:0] need_quot;
    input has_data;
    input [9:0] length;
    begin
      if (has_data) begin
        need_quot = {3'b000, length == 10'd0, length[9:2]};
      end else begin
        need_quot = {`MKB_FC_DATA_W{1'b0}};
      end
    end
  endfunction

  // Link state
  reg                       drain_reg;
  wire                      flush;
  wire                      enq_block;
  wire                      flush_heads;

  // Ledger state
  wire [`MKB_FC_DATA_W-1:0] limit_cpld;
  wire                      inf_cpld;
  wire [`MKB_FC_DATA_W-1:0] consumed_cpld;
  // The checker reads the rest of the ledger state.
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
  reg                       refund_valid_reg;
  reg  [  `MKB_CLASS_W-1:0] refund_class_reg;
  reg  [ `MKB_FC_HDR_W-1:0] refund_hdr_reg;
  reg  [`MKB_FC_DATA_W-1:0] refund_data_reg;

  // Posted queue
  reg  [      `MKB_Q_W-1:0] posted_rec_reg     [0:POSTED_DEPTH-1];
  reg  [         ACC_W-1:0] posted_acc_reg     [0:POSTED_DEPTH-1];
  reg  [  POSTED_PTR_W-1:0] posted_head_reg;
  reg  [  POSTED_PTR_W-1:0] posted_tail_reg;
  reg  [    POSTED_PTR_W:0] posted_level_reg;
  wire [  POSTED_PTR_W-1:0] posted_last;
  wire [         ACC_W-1:0] posted_tail_acc;
  wire                      posted_empty;
  wire                      posted_full;
  wire                      pq_take;
  wire                      in_tlp;
  wire                      in_retire;
  wire [         ACC_W-1:0] in_rcnt;
  wire                      posted_head_valid;
  wire [      `MKB_Q_W-1:0] posted_head_rec;
  wire [         ACC_W-1:0] posted_head_acc;
  wire [    `MKB_HDR_W-1:0] posted_head_hdr;
  wire [               2:0] posted_head_fmt;
  wire                      posted_head_data;
  wire                      posted_head_4dw;
  wire [               9:0] posted_head_length;
  wire                      posted_head_pbuf;
  wire                      posted_head_last;
  wire                      posted_par_bad;
  wire                      posted_force;
  wire                      posted_take;
  wire                      posted_send;
  wire                      posted_leave;
  wire                      posted_write;
  wire                      posted_pop;
  wire                      retire_direct;
  wire                      retire_merge;
  wire [`MKB_FC_DATA_W-1:0] posted_quot;
  wire                      posted_rem;
  wire [`MKB_FC_DATA_W-1:0] posted_charge;
  wire                      ph_ok;
  wire                      pd_ok;

  // Local completion queue
  wire                      local_write;
  wire                      local_head_valid;
  wire [  LOCAL_BODY_W-1:0] local_head_body;
  wire [  `MKB_FENCE_W-1:0] local_head_fence;
  wire                      local_head_fdone;
  wire                      local_fence_ok;
  wire [    `MKB_HDR_W-1:0] local_head_hdr;
  wire [               2:0] local_head_fmt;
  wire                      local_head_data;
  wire                      local_head_4dw;
  wire [               9:0] local_head_length;
  wire [      `MKB_Q_W-1:0] local_head_rec;
  wire                      local_par_bad;
  wire                      local_reported;
  wire                      local_force;
  wire                      local_take;
  wire                      local_send;
  wire                      local_leave;
  wire [`MKB_FC_DATA_W-1:0] local_quot;
  wire                      local_rem;
  wire [`MKB_FC_DATA_W-1:0] local_charge;
  wire                      cplh_ok;
  wire                      cpld_ok;

  // Non-posted queue
  wire                      np_write;
  wire                      np_head_valid;
  wire [        BODY_W-1:0] np_head_body;
  wire [  `MKB_FENCE_W-1:0] np_head_fence;
  wire                      np_head_fdone;
  wire                      np_fence_ok;
  wire [    `MKB_HDR_W-1:0] np_head_hdr;
  wire [   `MKB_HPAR_W-1:0] np_head_hpar;
  wire [               2:0] np_head_fmt;
  wire                      np_head_data;
  wire                      np_head_4dw;
  wire [               9:0] np_head_length;
  wire [    `MKB_TAG_W-1:0] np_head_tag;
  wire                      np_tag_ok;
  wire                      np_cancel;
  wire                      np_par_bad;
  wire                      np_force;
  wire                      np_take;
  wire                      np_charged;
  wire                      np_leave;
  wire [`MKB_FC_DATA_W-1:0] np_quot;
  wire                      np_rem;
  wire [`MKB_FC_DATA_W-1:0] np_charge;
  wire                      nph_ok;
  wire                      npd_fits;
  wire                      npd_ok;
  wire [      `MKB_Q_W-1:0] np_head_rec;

  // Forwarded completion queue
  wire                      cpl_write;
  wire                      cpl_head_valid;
  wire [        BODY_W-1:0] cpl_head_body;
  wire [  `MKB_FENCE_W-1:0] cpl_head_fence;
  wire                      cpl_head_fdone;
  wire                      cpl_fence_ok;
  wire [    `MKB_HDR_W-1:0] cpl_head_hdr;
  wire [   `MKB_HPAR_W-1:0] cpl_head_hpar;
  wire [    `MKB_SRC_W-1:0] cpl_head_src;
  wire [               2:0] cpl_head_fmt;
  wire                      cpl_head_data;
  wire                      cpl_head_4dw;
  wire [               9:0] cpl_head_length;
  wire                      cpl_par_bad;
  wire                      cpl_force;
  wire                      cpl_take;
  wire                      cpl_charged;
  wire                      cpl_leave;
  wire [`MKB_FC_DATA_W-1:0] cpl_quot;
  wire                      cpl_rem;
  wire [`MKB_FC_DATA_W-1:0] cpl_charge;
  wire                      cpl_data_ok;
  wire [      `MKB_Q_W-1:0] cpl_head_rec;

  // Selection and output
  wire                      arb_go;
  wire [    NUM_QUEUES-1:0] arb_req;
  wire [    NUM_QUEUES-1:0] arb_grant;
  reg                       out_valid_reg;
  reg  [      `MKB_Q_W-1:0] out_rec_reg;
  reg  [      `MKB_Q_W-1:0] posted_out_rec;
  reg  [      `MKB_Q_W-1:0] local_out_rec;
  reg  [      `MKB_Q_W-1:0] np_out_rec;
  reg  [      `MKB_Q_W-1:0] cpl_out_rec;
  wire                      out_drop;
  wire                      out_drop_slot;
  wire [              31:0] out_dw1;
  wire                      out_drop_np;
  wire                      out_drop_lines;

  // Retirement and reports
  reg  [  `MKB_FENCE_W-1:0] retired_reg;
  wire [         ACC_W-1:0] retire_head;
  wire [         ACC_W-1:0] retire_item;
  reg                       odisc_valid_reg;
  reg  [`MKB_PB_SLOT_W-1:0] odisc_slot_reg;
  reg                       lcpl_done_reg;
  reg                       peer_drop_reg;
  reg                       parity_evt_reg;
  reg                       parity_local_reg;
  reg  [    `MKB_HDR_W-1:0] log_hdr_reg;
  reg                       npdrop_valid_reg;
  reg  [    `MKB_TAG_W-1:0] npdrop_tag_reg;
  reg                       skip_valid_reg;
  wire                      posted_drop_slot;
  wire                      posted_own_bad;

  // Flush while down and until the old queues are empty
  assign flush = down | drain_reg;
  assign enq_block = drain_reg & ~down;

  // Heads are flushed only once the output register is empty, because it
  // shares the drop reports with them
  assign flush_heads = flush & ~out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= 1'b0;
    end else begin
      drain_reg <= flush & (~posted_empty | posted_write | local_head_valid | local_write
          | np_head_valid | np_write | cpl_head_valid | cpl_write);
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

  // Posted input
  assign posted_empty = posted_level_reg == {(POSTED_PTR_W + 1) {1'b0}};
  assign posted_full = posted_level_reg == POSTED_DEPTH[POSTED_PTR_W:0];
  assign posted_last = posted_tail_reg - {{(POSTED_PTR_W - 1) {1'b0}}, 1'b1};
  assign posted_tail_acc = posted_acc_reg[posted_last];
  assign s_pq_ready = rst_n & ~enq_block & ~posted_full
      & (posted_empty | (posted_tail_acc < ACC_ROOM));
  assign pq_take = s_pq_valid & s_pq_ready;
  assign in_tlp = pq_take & (s_pq_rec[`MKB_Q_KIND] == `MKB_KIND_TLP);
  assign in_retire = pq_take & (s_pq_rec[`MKB_Q_KIND] == `MKB_KIND_RETIRE);
  assign in_rcnt = {{(ACC_W - `MKB_RCNT_W) {1'b0}}, s_pq_rec[`MKB_Q_RCNT]};

  // Posted head, bypassing an empty queue
  assign posted_head_valid = ~posted_empty | in_tlp;
  assign posted_head_rec = posted_empty ? s_pq_rec : posted_rec_reg[posted_head_reg];
  assign posted_head_acc = posted_empty ? in_rcnt : posted_acc_reg[posted_head_reg];
  assign posted_head_hdr = posted_head_rec[`MKB_Q_HDR];
  assign posted_head_fmt = posted_head_hdr[`MKB_H_FMT];
  assign posted_head_length = posted_head_hdr[`MKB_H_LEN];
  assign posted_head_data = (posted_head_fmt == `MKB_FMT_3DW_D) | (posted_head_fmt == `MKB_FMT_4DW_D);
  assign posted_head_4dw = (posted_head_fmt == `MKB_FMT_4DW) | (posted_head_fmt == `MKB_FMT_4DW_D);
  assign posted_head_pbuf = posted_head_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF;
  assign posted_head_last = posted_head_rec[`MKB_Q_LAST];
  assign posted_par_bad = parity_bad(
      posted_head_hdr, posted_head_rec[`MKB_Q_HPAR], posted_head_4dw
  );
  assign posted_quot = need_quot(posted_head_data, posted_head_length);
  assign posted_rem = posted_head_data & (|posted_head_length[1:0]);
  assign posted_charge = posted_quot + {{(`MKB_FC_DATA_W - 1) {1'b0}}, posted_rem};

  // Posted credits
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

  // Discard forwarded pieces toward an unusable peer, and everything while
  // flushing
  assign posted_force = posted_head_valid & (flush ? ~out_valid_reg : (~usable & posted_head_pbuf));

  // Local completion queue
  mkb_order_queue #(
      .DEPTH (LOCAL_DEPTH),
      .PTR_W (LOCAL_PTR_W),
      .BODY_W(LOCAL_BODY_W)
  ) u_local_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enable(rst_n & ~enq_block),
      .s_valid(s_lq_valid),
      .s_ready(s_lq_ready),
      .s_body({
        s_lq_rec[`MKB_Q_REPORTED],
        s_lq_rec[`MKB_Q_HPAR],
        s_lq_rec[`MKB_Q_DATA],
        s_lq_rec[`MKB_Q_SRC],
        s_lq_rec[`MKB_Q_HDR]
      }),
      .s_fence(s_lq_rec[`MKB_Q_FENCE]),
      .s_fdone(s_lq_rec[`MKB_Q_FDONE]),
      .retired(retired_reg),
      .head_valid(local_head_valid),
      .head_body(local_head_body),
      .head_fence(local_head_fence),
      .head_fdone(local_head_fdone),
      .head_reached(local_fence_ok),
      .pop(local_leave),
      .write(local_write)
  );

  assign local_head_hdr = local_head_body[`MKB_HDR_W-1:0];
  assign local_head_fmt = local_head_hdr[`MKB_H_FMT];
  assign local_head_length = local_head_hdr[`MKB_H_LEN];
  assign local_head_data = (local_head_fmt == `MKB_FMT_3DW_D) | (local_head_fmt == `MKB_FMT_4DW_D);
  assign local_head_4dw = (local_head_fmt == `MKB_FMT_4DW) | (local_head_fmt == `MKB_FMT_4DW_D);
  assign local_par_bad = parity_bad(
      local_head_hdr, local_head_body[LOCAL_BODY_W-2-:`MKB_HPAR_W], local_head_4dw
  );
  assign local_reported = local_head_body[LOCAL_BODY_W-1];
  assign local_quot = need_quot(local_head_data, local_head_length);
  assign local_rem = local_head_data & (|local_head_length[1:0]);
  assign local_charge = local_quot + {{(`MKB_FC_DATA_W - 1) {1'b0}}, local_rem};
  assign local_force = local_head_valid & flush;

  // Rebuild the full record
  assign local_head_rec[`MKB_Q_HDR] = local_head_hdr;
  assign local_head_rec[`MKB_Q_HPAR] = local_head_body[LOCAL_BODY_W-2-:`MKB_HPAR_W];
  assign local_head_rec[`MKB_Q_DATA] = local_head_body[`MKB_HDR_W+`MKB_SRC_W+:INLINE_W];
  assign local_head_rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
  assign local_head_rec[`MKB_Q_RCNT] = {`MKB_RCNT_W{1'b0}};
  assign local_head_rec[`MKB_Q_SRC] = local_head_body[`MKB_HDR_W+:`MKB_SRC_W];
  assign local_head_rec[`MKB_Q_SLOT] = {`MKB_PB_SLOT_W{1'b0}};
  assign local_head_rec[`MKB_Q_LAST] = 1'b0;
  assign local_head_rec[`MKB_Q_CUT] = 1'b0;
  assign local_head_rec[`MKB_Q_RDW] = {`MKB_PB_DWP_W{1'b0}};
  assign local_head_rec[`MKB_Q_FENCE] = local_head_fence;
  assign local_head_rec[`MKB_Q_FDONE] = local_head_fdone;
  assign local_head_rec[`MKB_Q_CHG_HDR:`MKB_Q_FDONE+1] = {(`MKB_Q_CHG_HDR - `MKB_Q_FDONE) {1'b0}};
  assign local_head_rec[`MKB_Q_REPORTED] = local_reported;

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
  mkb_order_queue #(
      .DEPTH (NP_DEPTH),
      .PTR_W (NP_PTR_W),
      .BODY_W(BODY_W)
  ) u_np_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enable(rst_n & ~enq_block),
      .s_valid(s_nq_valid),
      .s_ready(s_nq_ready),
      .s_body({
        s_nq_rec[`MKB_Q_REPORTED], s_nq_rec[`MKB_Q_SRC], s_nq_rec[`MKB_Q_HPAR], s_nq_rec[`MKB_Q_HDR]
      }),
      .s_fence(s_nq_rec[`MKB_Q_FENCE]),
      .s_fdone(s_nq_rec[`MKB_Q_FDONE]),
      .retired(retired_reg),
      .head_valid(np_head_valid),
      .head_body(np_head_body),
      .head_fence(np_head_fence),
      .head_fdone(np_head_fdone),
      .head_reached(np_fence_ok),
      .pop(np_leave),
      .write(np_write)
  );

  assign np_head_hdr = np_head_body[`MKB_HDR_W-1:0];
  assign np_head_hpar = np_head_body[`MKB_HDR_W+:`MKB_HPAR_W];
  assign np_head_fmt = np_head_hdr[`MKB_H_FMT];
  assign np_head_length = np_head_hdr[`MKB_H_LEN];
  assign np_head_data = (np_head_fmt == `MKB_FMT_3DW_D) | (np_head_fmt == `MKB_FMT_4DW_D);
  assign np_head_4dw = (np_head_fmt == `MKB_FMT_4DW) | (np_head_fmt == `MKB_FMT_4DW_D);
  assign np_par_bad = parity_bad(np_head_hdr, np_head_hpar, np_head_4dw);
  assign np_quot = need_quot(np_head_data, np_head_length);
  assign np_rem = np_head_data & (|np_head_length[1:0]);
  assign np_charge = np_quot + {{(`MKB_FC_DATA_W - 1) {1'b0}}, np_rem};

  // Drop a cancelled head
  // The tag is looked up only when its own DW passes parity, so a corrupt
  // tag byte never drops or reports another read.
  assign np_head_tag = np_head_hdr[`MKB_H_TAG];
  assign np_tag_ok = ~^{np_head_hdr[63:32], np_head_hpar[1]};
  assign np_cancel = np_tag_ok & cancel_vec[np_head_tag];
  assign np_force = np_head_valid & (flush ? ~out_valid_reg : np_cancel);

  // Non-posted credits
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

  assign npd_ok = ~np_head_data | npd_fits;

  assign np_head_rec[`MKB_Q_HDR] = np_head_hdr;
  assign np_head_rec[`MKB_Q_HPAR] = np_head_hpar;
  assign np_head_rec[`MKB_Q_DATA] = {INLINE_W{1'b0}};
  assign np_head_rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
  assign np_head_rec[`MKB_Q_RCNT] = {`MKB_RCNT_W{1'b0}};
  assign np_head_rec[`MKB_Q_SRC] = np_head_body[`MKB_HDR_W+`MKB_HPAR_W+:`MKB_SRC_W];
  assign np_head_rec[`MKB_Q_SLOT] = {`MKB_PB_SLOT_W{1'b0}};
  assign np_head_rec[`MKB_Q_LAST] = 1'b0;
  assign np_head_rec[`MKB_Q_CUT] = 1'b0;
  assign np_head_rec[`MKB_Q_RDW] = {`MKB_PB_DWP_W{1'b0}};
  assign np_head_rec[`MKB_Q_FENCE] = np_head_fence;
  assign np_head_rec[`MKB_Q_FDONE] = np_head_fdone;
  assign np_head_rec[`MKB_Q_CHG_HDR:`MKB_Q_FDONE+1] = {(`MKB_Q_CHG_HDR - `MKB_Q_FDONE) {1'b0}};
  assign np_head_rec[`MKB_Q_REPORTED] = np_head_body[BODY_W-1];

  // Forwarded completion queue
  mkb_order_queue #(
      .DEPTH (CPL_DEPTH),
      .PTR_W (CPL_PTR_W),
      .BODY_W(BODY_W)
  ) u_cpl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enable(rst_n & ~enq_block),
      .s_valid(s_cq_valid),
      .s_ready(s_cq_ready),
      .s_body({
        s_cq_rec[`MKB_Q_REPORTED], s_cq_rec[`MKB_Q_SRC], s_cq_rec[`MKB_Q_HPAR], s_cq_rec[`MKB_Q_HDR]
      }),
      .s_fence(s_cq_rec[`MKB_Q_FENCE]),
      .s_fdone(s_cq_rec[`MKB_Q_FDONE]),
      .retired(retired_reg),
      .head_valid(cpl_head_valid),
      .head_body(cpl_head_body),
      .head_fence(cpl_head_fence),
      .head_fdone(cpl_head_fdone),
      .head_reached(cpl_fence_ok),
      .pop(cpl_leave),
      .write(cpl_write)
  );

  assign cpl_head_hdr = cpl_head_body[`MKB_HDR_W-1:0];
  assign cpl_head_hpar = cpl_head_body[`MKB_HDR_W+:`MKB_HPAR_W];
  assign cpl_head_src = cpl_head_body[`MKB_HDR_W+`MKB_HPAR_W+:`MKB_SRC_W];
  assign cpl_head_fmt = cpl_head_hdr[`MKB_H_FMT];
  assign cpl_head_length = cpl_head_hdr[`MKB_H_LEN];
  assign cpl_head_data = (cpl_head_fmt == `MKB_FMT_3DW_D) | (cpl_head_fmt == `MKB_FMT_4DW_D);
  assign cpl_head_4dw = (cpl_head_fmt == `MKB_FMT_4DW) | (cpl_head_fmt == `MKB_FMT_4DW_D);
  assign cpl_par_bad = parity_bad(cpl_head_hdr, cpl_head_hpar, cpl_head_4dw);
  assign cpl_quot = need_quot(cpl_head_data, cpl_head_length);
  assign cpl_rem = cpl_head_data & (|cpl_head_length[1:0]);
  assign cpl_charge = cpl_quot + {{(`MKB_FC_DATA_W - 1) {1'b0}}, cpl_rem};
  assign cpl_force = cpl_head_valid & flush_heads;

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

  assign cpl_head_rec[`MKB_Q_HDR] = cpl_head_hdr;
  assign cpl_head_rec[`MKB_Q_HPAR] = cpl_head_hpar;
  assign cpl_head_rec[`MKB_Q_DATA] = {INLINE_W{1'b0}};
  assign cpl_head_rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
  assign cpl_head_rec[`MKB_Q_RCNT] = {`MKB_RCNT_W{1'b0}};
  assign cpl_head_rec[`MKB_Q_SRC] = cpl_head_src;
  assign cpl_head_rec[`MKB_Q_SLOT] = {`MKB_PB_SLOT_W{1'b0}};
  assign cpl_head_rec[`MKB_Q_LAST] = 1'b0;
  assign cpl_head_rec[`MKB_Q_CUT] = 1'b0;
  assign cpl_head_rec[`MKB_Q_RDW] = {`MKB_PB_DWP_W{1'b0}};
  assign cpl_head_rec[`MKB_Q_FENCE] = cpl_head_fence;
  assign cpl_head_rec[`MKB_Q_FDONE] = cpl_head_fdone;
  assign cpl_head_rec[`MKB_Q_CHG_HDR:`MKB_Q_FDONE+1] = {(`MKB_Q_CHG_HDR - `MKB_Q_FDONE) {1'b0}};
  assign cpl_head_rec[`MKB_Q_REPORTED] = cpl_head_body[BODY_W-1];

  // Select one head
  // A record that mkb_edit already counted and logged comes with its DW0
  // parity inverted and the reported flag set. It is discarded like any bad
  // header, without a second event.
  // Posted and local heads with bad parity compete without credits and are
  // dropped here when they win, so parity events never collide. Non-posted
  // and forwarded completion heads with bad parity go on to mkb_tx uncharged,
  // which discards them there, because only it can skip a piece's payload
  // lines and report a read as gone.
  assign arb_go = ~flush & (~out_valid_reg | m_tx_ready);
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
      .grant(arb_grant)
  );

  assign posted_take = arb_grant[QUEUE_POSTED];
  assign posted_send = posted_take & ~posted_par_bad;
  assign posted_leave = posted_take | posted_force;
  assign local_take = arb_grant[QUEUE_LOCAL];
  assign local_send = local_take & ~local_par_bad;
  assign local_leave = local_take | local_force;
  assign np_take = arb_grant[QUEUE_NP];
  assign np_charged = np_take & ~np_par_bad;
  assign np_leave = np_take | np_force;
  assign cpl_take = arb_grant[QUEUE_CPL];
  assign cpl_charged = cpl_take & ~cpl_par_bad;
  assign cpl_leave = cpl_take | cpl_force;

  // Posted queue update
  assign posted_write = in_tlp & ~(posted_empty & posted_leave);
  assign posted_pop = posted_leave & ~posted_empty;
  assign retire_direct = in_retire
      & (posted_empty | ((posted_level_reg == {{POSTED_PTR_W{1'b0}}, 1'b1}) & posted_leave));
  assign retire_merge = in_retire & ~retire_direct;

  always @(posedge clk) begin
    if (!rst_n) begin
      posted_head_reg  <= {POSTED_PTR_W{1'b0}};
      posted_tail_reg  <= {POSTED_PTR_W{1'b0}};
      posted_level_reg <= {(POSTED_PTR_W + 1) {1'b0}};
    end else begin
      if (posted_write) begin
        posted_tail_reg <= posted_tail_reg + {{(POSTED_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (posted_pop) begin
        posted_head_reg <= posted_head_reg + {{(POSTED_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (posted_write && !posted_pop) begin
        posted_level_reg <= posted_level_reg + {{POSTED_PTR_W{1'b0}}, 1'b1};
      end else if (!posted_write && posted_pop) begin
        posted_level_reg <= posted_level_reg - {{POSTED_PTR_W{1'b0}}, 1'b1};
      end
    end
  end

  // Store entries and merge retire items into the tail
  always @(posedge clk) begin
    if (posted_write) begin
      posted_rec_reg[posted_tail_reg] <= s_pq_rec;
      posted_acc_reg[posted_tail_reg] <= in_rcnt;
    end
    if (retire_merge) begin
      posted_acc_reg[posted_last] <= posted_tail_acc + in_rcnt;
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (flush) begin
      out_valid_reg <= 1'b0;
    end else if (arb_go) begin
      out_valid_reg <= posted_send | local_send | np_take | cpl_take;
    end
  end

  // Write the charge into the record
  // mkb_tx gives back exactly this charge if it drops the record, because a
  // header whose parity failed cannot be trusted to recompute it.
  always @(*) begin
    posted_out_rec = posted_head_rec;
    posted_out_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_P;
    posted_out_rec[`MKB_Q_CHG_HDR] = 1'b1;
    posted_out_rec[`MKB_Q_CHG_DATA] = posted_charge[`MKB_CHG_DATA_W-1:0];

    local_out_rec = local_head_rec;
    local_out_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_CPL;
    local_out_rec[`MKB_Q_CHG_HDR] = 1'b1;
    local_out_rec[`MKB_Q_CHG_DATA] = local_charge[`MKB_CHG_DATA_W-1:0];

    np_out_rec = np_head_rec;
    np_out_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_NP;
    np_out_rec[`MKB_Q_CHG_HDR] = ~np_par_bad;
    np_out_rec[`MKB_Q_CHG_DATA] = np_par_bad ? {`MKB_CHG_DATA_W{1'b0}}
        : np_charge[`MKB_CHG_DATA_W-1:0];

    cpl_out_rec = cpl_head_rec;
    cpl_out_rec[`MKB_Q_CHG_CLS] = `MKB_CLASS_CPL;
    cpl_out_rec[`MKB_Q_CHG_HDR] = ~cpl_par_bad;
    cpl_out_rec[`MKB_Q_CHG_DATA] = cpl_par_bad ? {`MKB_CHG_DATA_W{1'b0}}
        : cpl_charge[`MKB_CHG_DATA_W-1:0];
  end

  always @(posedge clk) begin
    if (arb_go) begin
      if (posted_take) begin
        out_rec_reg <= posted_out_rec;
      end else if (local_take) begin
        out_rec_reg <= local_out_rec;
      end else if (np_take) begin
        out_rec_reg <= np_out_rec;
      end else begin
        out_rec_reg <= cpl_out_rec;
      end
    end
  end

  assign m_tx_valid = rst_n & out_valid_reg & ~flush;
  assign m_tx_rec = out_rec_reg;

  // Retire counts of entries that leave
  assign retire_head = posted_leave ? posted_head_acc : {ACC_W{1'b0}};
  assign retire_item = retire_direct ? in_rcnt : {ACC_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      retired_reg <= {`MKB_FENCE_W{1'b0}};
    end else begin
      retired_reg <= retired_reg
          + {{(`MKB_FENCE_W - ACC_W) {1'b0}}, retire_head}
          + {{(`MKB_FENCE_W - ACC_W) {1'b0}}, retire_item};
    end
  end

  assign retired_cnt = retired_reg;

  // Classify a flushed output record
  assign out_drop = flush & out_valid_reg;
  assign out_dw1 = out_rec_reg[63:32];
  assign out_drop_slot = out_drop & (out_rec_reg[`MKB_Q_SRC] == `MKB_SRC_PBUF)
      & out_rec_reg[`MKB_Q_LAST];
  assign out_drop_np = out_drop & (out_rec_reg[`MKB_Q_CHG_CLS] == `MKB_CLASS_NP)
      & ~^{out_dw1, out_rec_reg[129]};
  assign out_drop_lines = out_drop & (out_rec_reg[`MKB_Q_SRC] == `MKB_SRC_CPLBUF);
  assign posted_drop_slot = posted_leave & ~posted_send & posted_head_pbuf & posted_head_last;

  // Count a posted parity discard on the side that owns the TLP
  // Forwarded writes belong to the other side. PME_TO_Ack, MSI-X writes and
  // error messages are made by this side's function.
  assign posted_own_bad = posted_take & posted_par_bad & ~posted_head_rec[`MKB_Q_REPORTED];

  // Report discards
  // Every dropped read whose tag DW passes parity is reported, flushed ones
  // too, so that the tracker can free its tag. A dropped piece with payload
  // lines is reported to mkb_tx, which skips those lines.
  always @(posedge clk) begin
    if (!rst_n) begin
      odisc_valid_reg  <= 1'b0;
      lcpl_done_reg    <= 1'b0;
      peer_drop_reg    <= 1'b0;
      parity_evt_reg   <= 1'b0;
      parity_local_reg <= 1'b0;
      npdrop_valid_reg <= 1'b0;
      skip_valid_reg   <= 1'b0;
    end else begin
      odisc_valid_reg <= out_drop_slot | posted_drop_slot;
      lcpl_done_reg <= local_leave;
      peer_drop_reg <= out_drop_slot | (posted_force & posted_head_pbuf & posted_head_last);
      parity_evt_reg <= posted_own_bad & posted_head_pbuf;
      parity_local_reg <= (local_take & local_par_bad & ~local_reported)
          | (posted_own_bad & ~posted_head_pbuf);
      npdrop_valid_reg <= out_drop_np | (np_force & np_tag_ok);
      skip_valid_reg <= out_drop_lines | (cpl_force & (cpl_head_src == `MKB_SRC_CPLBUF));
    end
    odisc_slot_reg <= out_drop_slot ? out_rec_reg[`MKB_Q_SLOT] : posted_head_rec[`MKB_Q_SLOT];
    npdrop_tag_reg <= out_drop_np ? out_dw1[15:8] : np_head_tag;
    if (local_take) begin
      log_hdr_reg <= {local_head_4dw ? local_head_hdr[127:96] : 32'd0, local_head_hdr[95:0]};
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
