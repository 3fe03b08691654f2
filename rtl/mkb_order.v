// Egress ordering queues

`include "mkb_defs.vh"

module mkb_order (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      down,
    input  wire                      usable,
    input  wire [ `MKB_FC_HDR_W-1:0] s_fc_ph,
    input  wire [`MKB_FC_DATA_W-1:0] s_fc_pd,
    // The non-posted queue is not built yet, so nothing charges NPH or NPD.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `MKB_FC_HDR_W-1:0] s_fc_nph,
    input  wire [`MKB_FC_DATA_W-1:0] s_fc_npd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `MKB_FC_HDR_W-1:0] s_fc_cplh,
    input  wire [`MKB_FC_DATA_W-1:0] s_fc_cpld,
    // Bits NPH and NPD are unused for the same reason.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               5:0] s_fc_inf,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      s_pq_valid,
    output wire                      s_pq_ready,
    input  wire [      `MKB_Q_W-1:0] s_pq_rec,
    input  wire                      s_lq_valid,
    output wire                      s_lq_ready,
    // Posted-only fields of a local completion are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `MKB_Q_W-1:0] s_lq_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      m_tx_valid,
    input  wire                      m_tx_ready,
    output wire [      `MKB_Q_W-1:0] m_tx_rec,
    input  wire                      s_unc_valid,
    input  wire [               1:0] s_unc_cls,
    input  wire [ `MKB_FC_HDR_W-1:0] s_unc_hdr,
    input  wire [`MKB_FC_DATA_W-1:0] s_unc_data,
    output wire                      m_odisc_valid,
    output wire [`MKB_PB_SLOT_W-1:0] m_odisc_slot,
    output wire [  `MKB_FENCE_W-1:0] retired_cnt,
    output wire                      lcpl_done,
    output wire [    `MKB_EVT_N-1:0] m_evt
);

  localparam POSTED_DEPTH = 8;
  localparam POSTED_PTR_W = 3;
  localparam LOCAL_DEPTH = 32;
  localparam LOCAL_PTR_W = 5;
  localparam INLINE_W = 64;
  localparam LOCAL_BODY_W = `MKB_HPAR_W + INLINE_W + `MKB_SRC_W;

  // A posted entry accumulates the counts of RETIRE items behind it. Input
  // stalls while the tail count is above ROOM, so one more item always fits.
  localparam ACC_W = 10;
  localparam [ACC_W-1:0] ACC_ROOM = 10'd896;

  localparam NUM_CLASSES = 2;
  localparam CLASS_POSTED = 0;
  localparam CLASS_LOCAL = 1;

  localparam [`MKB_FENCE_W-1:0] HALF_RANGE = 16'h8000;

  localparam [1:0] UNC_POSTED = 2'd0;
  localparam [1:0] UNC_CPL = 2'd2;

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
  reg                          drain_reg;
  wire                         flush;
  wire                         enq_block;

  // Credit limits and consumed counts
  reg     [ `MKB_FC_HDR_W-1:0] limit_ph_reg;
  reg     [`MKB_FC_DATA_W-1:0] limit_pd_reg;
  reg     [ `MKB_FC_HDR_W-1:0] limit_cplh_reg;
  reg     [`MKB_FC_DATA_W-1:0] limit_cpld_reg;
  reg                          inf_ph_reg;
  reg                          inf_pd_reg;
  reg                          inf_cplh_reg;
  reg                          inf_cpld_reg;
  reg     [ `MKB_FC_HDR_W-1:0] consumed_ph_reg;
  reg     [`MKB_FC_DATA_W-1:0] consumed_pd_reg;
  reg     [ `MKB_FC_HDR_W-1:0] consumed_cplh_reg;
  reg     [`MKB_FC_DATA_W-1:0] consumed_cpld_reg;
  reg                          unc_valid_reg;
  reg     [               1:0] unc_cls_reg;
  reg     [ `MKB_FC_HDR_W-1:0] unc_hdr_reg;
  reg     [`MKB_FC_DATA_W-1:0] unc_data_reg;
  wire    [ `MKB_FC_HDR_W-1:0] unc_ph;
  wire    [`MKB_FC_DATA_W-1:0] unc_pd;
  wire    [ `MKB_FC_HDR_W-1:0] unc_cplh;
  wire    [`MKB_FC_DATA_W-1:0] unc_cpld;

  // Posted queue
  reg     [      `MKB_Q_W-1:0] posted_rec_reg     [0:POSTED_DEPTH-1];
  reg     [         ACC_W-1:0] posted_acc_reg     [0:POSTED_DEPTH-1];
  reg     [  POSTED_PTR_W-1:0] posted_head_reg;
  reg     [  POSTED_PTR_W-1:0] posted_tail_reg;
  reg     [    POSTED_PTR_W:0] posted_level_reg;
  wire    [  POSTED_PTR_W-1:0] posted_last;
  wire    [         ACC_W-1:0] posted_tail_acc;
  wire                         posted_empty;
  wire                         posted_full;
  wire                         pq_take;
  wire                         in_tlp;
  wire                         in_retire;
  wire    [         ACC_W-1:0] in_rcnt;
  wire                         posted_head_valid;
  wire    [      `MKB_Q_W-1:0] posted_head_rec;
  wire    [         ACC_W-1:0] posted_head_acc;
  wire    [    `MKB_HDR_W-1:0] posted_head_hdr;
  wire    [               2:0] posted_head_fmt;
  wire                         posted_head_data;
  wire                         posted_head_4dw;
  wire    [               9:0] posted_head_length;
  wire                         posted_head_pbuf;
  wire                         posted_head_last;
  wire                         posted_par_bad;
  wire                         posted_force;
  wire                         posted_take;
  wire                         posted_send;
  wire                         posted_leave;
  wire                         posted_write;
  wire                         posted_pop;
  wire                         retire_direct;
  wire                         retire_merge;
  wire    [`MKB_FC_DATA_W-1:0] posted_quot;
  wire                         posted_rem;
  wire    [`MKB_FC_DATA_W-1:0] posted_charge;
  wire                         ph_ok;
  wire                         pd_ok;

  // Local completion queue
  reg     [    `MKB_HDR_W-1:0] local_hdr_reg      [ 0:LOCAL_DEPTH-1];
  reg     [  LOCAL_BODY_W-1:0] local_body_reg     [ 0:LOCAL_DEPTH-1];
  reg     [  `MKB_FENCE_W-1:0] local_fence_reg    [ 0:LOCAL_DEPTH-1];
  reg     [   LOCAL_DEPTH-1:0] local_fdone_reg;
  reg     [   LOCAL_PTR_W-1:0] local_head_reg;
  reg     [   LOCAL_PTR_W-1:0] local_tail_reg;
  reg     [     LOCAL_PTR_W:0] local_level_reg;
  reg     [   LOCAL_PTR_W-1:0] sweep_reg;
  wire                         local_write;
  wire                         local_head_valid;
  wire    [    `MKB_HDR_W-1:0] local_head_hdr;
  wire    [  LOCAL_BODY_W-1:0] local_head_body;
  wire    [  `MKB_FENCE_W-1:0] local_head_fence;
  wire    [               2:0] local_head_fmt;
  wire                         local_head_data;
  wire                         local_head_4dw;
  wire    [               9:0] local_head_length;
  wire    [      `MKB_Q_W-1:0] local_head_rec;
  wire    [  `MKB_FENCE_W-1:0] local_head_age;
  wire                         local_fence_ok;
  wire                         local_par_bad;
  wire                         local_force;
  wire                         local_take;
  wire                         local_send;
  wire                         local_leave;
  wire    [   LOCAL_PTR_W-1:0] sweep_offset;
  wire                         sweep_queued;
  wire    [  `MKB_FENCE_W-1:0] sweep_age;
  wire                         sweep_reached;
  wire    [`MKB_FC_DATA_W-1:0] local_quot;
  wire                         local_rem;
  wire    [`MKB_FC_DATA_W-1:0] local_charge;
  wire                         cplh_ok;
  wire                         cpld_ok;

  // Selection and output
  wire                         arb_go;
  wire    [   NUM_CLASSES-1:0] arb_req;
  wire    [   NUM_CLASSES-1:0] arb_grant;
  reg                          out_valid_reg;
  reg     [      `MKB_Q_W-1:0] out_rec_reg;
  reg     [      `MKB_Q_W-1:0] posted_out_rec;
  reg     [      `MKB_Q_W-1:0] local_out_rec;
  wire                         out_drop;
  wire                         out_drop_slot;

  // Retirement and reports
  reg     [  `MKB_FENCE_W-1:0] retired_reg;
  wire    [         ACC_W-1:0] retire_head;
  wire    [         ACC_W-1:0] retire_item;
  reg                          odisc_valid_reg;
  reg     [`MKB_PB_SLOT_W-1:0] odisc_slot_reg;
  reg                          lcpl_done_reg;
  reg                          peer_drop_reg;
  reg                          parity_evt_reg;
  wire                         posted_drop_slot;

  integer                      slot;

  // Flush while down and until the old queues are empty
  assign flush = down | drain_reg;
  assign enq_block = drain_reg & ~down;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= 1'b0;
    end else begin
      drain_reg <= flush & (~posted_empty | posted_write | local_head_valid | local_write);
    end
  end

  // Register the limits
  // Limits only grow while the link is up, so a one-cycle-old limit is safe
  // and keeps the port off the selection path.
  always @(posedge clk) begin
    limit_ph_reg <= s_fc_ph;
    limit_pd_reg <= s_fc_pd;
    limit_cplh_reg <= s_fc_cplh;
    limit_cpld_reg <= s_fc_cpld;
    inf_ph_reg <= s_fc_inf[`MKB_FC_INF_PH];
    inf_pd_reg <= s_fc_inf[`MKB_FC_INF_PD];
    inf_cplh_reg <= s_fc_inf[`MKB_FC_INF_CPLH];
    inf_cpld_reg <= s_fc_inf[`MKB_FC_INF_CPLD];
  end

  // Register take-back reports
  always @(posedge clk) begin
    if (!rst_n) begin
      unc_valid_reg <= 1'b0;
    end else begin
      unc_valid_reg <= s_unc_valid & ~flush;
    end
    unc_cls_reg  <= s_unc_cls;
    unc_hdr_reg  <= s_unc_hdr;
    unc_data_reg <= s_unc_data;
  end

  assign unc_ph = (unc_valid_reg && unc_cls_reg == UNC_POSTED) ? unc_hdr_reg
      : {`MKB_FC_HDR_W{1'b0}};
  assign unc_pd = (unc_valid_reg && unc_cls_reg == UNC_POSTED) ? unc_data_reg
      : {`MKB_FC_DATA_W{1'b0}};
  assign unc_cplh = (unc_valid_reg && unc_cls_reg == UNC_CPL) ? unc_hdr_reg : {`MKB_FC_HDR_W{1'b0}};
  assign unc_cpld = (unc_valid_reg && unc_cls_reg == UNC_CPL) ? unc_data_reg
      : {`MKB_FC_DATA_W{1'b0}};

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
  mkb_order_credit #(
      .WIDTH(`MKB_FC_HDR_W)
  ) u_credit_ph (
      .limit(limit_ph_reg),
      .consumed(consumed_ph_reg),
      .need_quot({`MKB_FC_HDR_W{1'b0}}),
      .need_rem(1'b1),
      .infinite(inf_ph_reg),
      .ok(ph_ok)
  );

  mkb_order_credit #(
      .WIDTH(`MKB_FC_DATA_W)
  ) u_credit_pd (
      .limit(limit_pd_reg),
      .consumed(consumed_pd_reg),
      .need_quot(posted_quot),
      .need_rem(posted_rem),
      .infinite(inf_pd_reg),
      .ok(pd_ok)
  );

  // Discard forwarded pieces toward an unusable peer, and everything while
  // flushing. The output register is emptied first because both use the
  // odisc port.
  assign posted_force = posted_head_valid & (flush ? ~out_valid_reg : (~usable & posted_head_pbuf));

  // Local completion head
  assign local_head_valid = local_level_reg != {(LOCAL_PTR_W + 1) {1'b0}};
  assign local_head_hdr = local_hdr_reg[local_head_reg];
  assign local_head_body = local_body_reg[local_head_reg];
  assign local_head_fence = local_fence_reg[local_head_reg];
  assign local_head_fmt = local_head_hdr[`MKB_H_FMT];
  assign local_head_length = local_head_hdr[`MKB_H_LEN];
  assign local_head_data = (local_head_fmt == `MKB_FMT_3DW_D) | (local_head_fmt == `MKB_FMT_4DW_D);
  assign local_head_4dw = (local_head_fmt == `MKB_FMT_4DW) | (local_head_fmt == `MKB_FMT_4DW_D);
  assign local_head_age = retired_reg - local_head_fence;
  assign local_fence_ok = local_fdone_reg[local_head_reg] | (local_head_age < HALF_RANGE);
  assign local_par_bad = parity_bad(
      local_head_hdr, local_head_body[LOCAL_BODY_W-1-:`MKB_HPAR_W], local_head_4dw
  );
  assign local_quot = need_quot(local_head_data, local_head_length);
  assign local_rem = local_head_data & (|local_head_length[1:0]);
  assign local_charge = local_quot + {{(`MKB_FC_DATA_W - 1) {1'b0}}, local_rem};
  assign local_force = local_head_valid & flush;

  // Rebuild the full record
  assign local_head_rec[`MKB_Q_HDR] = local_head_hdr;
  assign local_head_rec[`MKB_Q_HPAR] = local_head_body[LOCAL_BODY_W-1-:`MKB_HPAR_W];
  assign local_head_rec[`MKB_Q_DATA] = local_head_body[`MKB_SRC_W+:INLINE_W];
  assign local_head_rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
  assign local_head_rec[`MKB_Q_RCNT] = {`MKB_RCNT_W{1'b0}};
  assign local_head_rec[`MKB_Q_SRC] = local_head_body[`MKB_SRC_W-1:0];
  assign local_head_rec[`MKB_Q_SLOT] = {`MKB_PB_SLOT_W{1'b0}};
  assign local_head_rec[`MKB_Q_LAST] = 1'b0;
  assign local_head_rec[`MKB_Q_CUT] = 1'b0;
  assign local_head_rec[`MKB_Q_RDW] = {`MKB_PB_DWP_W{1'b0}};
  assign local_head_rec[`MKB_Q_FENCE] = local_head_fence;
  assign local_head_rec[`MKB_Q_FDONE] = local_fdone_reg[local_head_reg];

  // Completion credits
  mkb_order_credit #(
      .WIDTH(`MKB_FC_HDR_W)
  ) u_credit_cplh (
      .limit(limit_cplh_reg),
      .consumed(consumed_cplh_reg),
      .need_quot({`MKB_FC_HDR_W{1'b0}}),
      .need_rem(1'b1),
      .infinite(inf_cplh_reg),
      .ok(cplh_ok)
  );

  mkb_order_credit #(
      .WIDTH(`MKB_FC_DATA_W)
  ) u_credit_cpld (
      .limit(limit_cpld_reg),
      .consumed(consumed_cpld_reg),
      .need_quot(local_quot),
      .need_rem(local_rem),
      .infinite(inf_cpld_reg),
      .ok(cpld_ok)
  );

  // Select one head
  // A head with bad parity competes without credits and is dropped when it
  // wins, so parity events never collide.
  assign arb_go = ~flush & (~out_valid_reg | m_tx_ready);
  assign arb_req[CLASS_POSTED] = posted_head_valid & ~posted_force
      & (posted_par_bad | (ph_ok & pd_ok));
  assign arb_req[CLASS_LOCAL] = local_head_valid
      & (local_par_bad | (cplh_ok & cpld_ok & local_fence_ok));

  mkb_order_arb #(
      .NUM(NUM_CLASSES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .go(arb_go),
      .req(arb_req),
      .grant(arb_grant)
  );

  assign posted_take = arb_grant[CLASS_POSTED];
  assign posted_send = posted_take & ~posted_par_bad;
  assign posted_leave = posted_take | posted_force;
  assign local_take = arb_grant[CLASS_LOCAL];
  assign local_send = local_take & ~local_par_bad;
  assign local_leave = local_take | local_force;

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

  // Local queue update
  assign s_lq_ready  = rst_n & ~enq_block & (local_level_reg != LOCAL_DEPTH[LOCAL_PTR_W:0]);
  assign local_write = s_lq_valid & s_lq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      local_head_reg  <= {LOCAL_PTR_W{1'b0}};
      local_tail_reg  <= {LOCAL_PTR_W{1'b0}};
      local_level_reg <= {(LOCAL_PTR_W + 1) {1'b0}};
    end else begin
      if (local_write) begin
        local_tail_reg <= local_tail_reg + {{(LOCAL_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (local_leave) begin
        local_head_reg <= local_head_reg + {{(LOCAL_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (local_write && !local_leave) begin
        local_level_reg <= local_level_reg + {{LOCAL_PTR_W{1'b0}}, 1'b1};
      end else if (!local_write && local_leave) begin
        local_level_reg <= local_level_reg - {{LOCAL_PTR_W{1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (local_write) begin
      local_hdr_reg[local_tail_reg] <= s_lq_rec[`MKB_Q_HDR];
      local_body_reg[local_tail_reg] <= {
        s_lq_rec[`MKB_Q_HPAR], s_lq_rec[`MKB_Q_DATA], s_lq_rec[`MKB_Q_SRC]
      };
      local_fence_reg[local_tail_reg] <= s_lq_rec[`MKB_Q_FENCE];
    end
  end

  // Sweep one slot per cycle and mark reached fences
  // Each slot is seen every 32 cycles, far less than the time the retired
  // count needs to run half its range, so an old fence never looks new.
  assign sweep_offset = sweep_reg - local_head_reg;
  assign sweep_queued = {1'b0, sweep_offset} < local_level_reg;
  assign sweep_age = retired_reg - local_fence_reg[sweep_reg];
  assign sweep_reached = sweep_queued & (sweep_age < HALF_RANGE);

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= {LOCAL_PTR_W{1'b0}};
    end else begin
      sweep_reg <= sweep_reg + {{(LOCAL_PTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < LOCAL_DEPTH; slot = slot + 1) begin
      if (local_write && local_tail_reg == slot[LOCAL_PTR_W-1:0]) begin
        local_fdone_reg[slot] <= s_lq_rec[`MKB_Q_FDONE];
      end else if (sweep_reached && sweep_reg == slot[LOCAL_PTR_W-1:0]) begin
        local_fdone_reg[slot] <= 1'b1;
      end
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (flush) begin
      out_valid_reg <= 1'b0;
    end else if (arb_go) begin
      out_valid_reg <= posted_send | local_send;
    end
  end

  // Write the charge into the spent fence bits
  // mkb_tx gives back exactly this charge if it drops the record, because a header whose parity
  // failed cannot be trusted to recompute it.
  always @(*) begin
    posted_out_rec = posted_head_rec;
    posted_out_rec[`MKB_Q_CHG_CLS] = UNC_POSTED;
    posted_out_rec[`MKB_Q_CHG_HDR] = 1'b1;
    posted_out_rec[`MKB_Q_CHG_DATA] = posted_charge[`MKB_CHG_DATA_W-1:0];

    local_out_rec = local_head_rec;
    local_out_rec[`MKB_Q_CHG_CLS] = UNC_CPL;
    local_out_rec[`MKB_Q_CHG_HDR] = 1'b1;
    local_out_rec[`MKB_Q_CHG_DATA] = local_charge[`MKB_CHG_DATA_W-1:0];
  end

  always @(posedge clk) begin
    if (arb_go) begin
      if (posted_take) begin
        out_rec_reg <= posted_out_rec;
      end else begin
        out_rec_reg <= local_out_rec;
      end
    end
  end

  assign m_tx_valid = rst_n & out_valid_reg & ~flush;
  assign m_tx_rec   = out_rec_reg;

  // Charge at selection, take back reported charges
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      consumed_ph_reg   <= {`MKB_FC_HDR_W{1'b0}};
      consumed_pd_reg   <= {`MKB_FC_DATA_W{1'b0}};
      consumed_cplh_reg <= {`MKB_FC_HDR_W{1'b0}};
      consumed_cpld_reg <= {`MKB_FC_DATA_W{1'b0}};
    end else begin
      consumed_ph_reg <= consumed_ph_reg + {{(`MKB_FC_HDR_W - 1) {1'b0}}, posted_send} - unc_ph;
      consumed_pd_reg <= consumed_pd_reg
          + (posted_send ? posted_charge : {`MKB_FC_DATA_W{1'b0}})
          - unc_pd;
      consumed_cplh_reg <= consumed_cplh_reg
          + {{(`MKB_FC_HDR_W - 1) {1'b0}}, local_send} - unc_cplh;
      consumed_cpld_reg <= consumed_cpld_reg
          + (local_send ? local_charge : {`MKB_FC_DATA_W{1'b0}})
          - unc_cpld;
    end
  end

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

  // Report discards
  assign out_drop = flush & out_valid_reg;
  assign out_drop_slot = out_drop & (out_rec_reg[`MKB_Q_SRC] == `MKB_SRC_PBUF)
      & out_rec_reg[`MKB_Q_LAST];
  assign posted_drop_slot = posted_leave & ~posted_send & posted_head_pbuf & posted_head_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      odisc_valid_reg <= 1'b0;
      lcpl_done_reg   <= 1'b0;
      peer_drop_reg   <= 1'b0;
      parity_evt_reg  <= 1'b0;
    end else begin
      odisc_valid_reg <= out_drop_slot | posted_drop_slot;
      lcpl_done_reg   <= local_leave;
      peer_drop_reg   <= out_drop_slot | (posted_force & posted_head_pbuf & posted_head_last);
      parity_evt_reg  <= (posted_take & posted_par_bad) | (local_take & local_par_bad);
    end
    odisc_slot_reg <= out_drop_slot ? out_rec_reg[`MKB_Q_SLOT] : posted_head_rec[`MKB_Q_SLOT];
  end

  assign m_odisc_valid = odisc_valid_reg;
  assign m_odisc_slot = odisc_slot_reg;
  assign lcpl_done = lcpl_done_reg;

  // Event vector
  genvar event_index;
  generate
    for (event_index = 0; event_index < `MKB_EVT_N; event_index = event_index + 1) begin : g_evt
      if (event_index == `MKB_EVT_PEER_DROP) begin : g_peer_drop
        assign m_evt[event_index] = peer_drop_reg;
      end else if (event_index == `MKB_EVT_HDR_PARITY) begin : g_parity
        assign m_evt[event_index] = parity_evt_reg;
      end else begin : g_none
        assign m_evt[event_index] = 1'b0;
      end
    end
  endgenerate

endmodule
