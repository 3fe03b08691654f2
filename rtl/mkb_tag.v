// Markab-NTB completion tracker

`include "mkb_defs.vh"

module mkb_tag #(
    parameter TAGS = `MKB_TAGS,
    parameter US_CYCLES = 400,
    parameter TICK_CYCLES = `MKB_TICK_CYCLES
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Only the bus and device numbers of the egress function are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `MKB_FCFG_W-1:0] egress_fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        cpl_mode,
    input  wire                        ingress_down,
    input  wire                        egress_down,
    input  wire                        egress_usable,
    input  wire                        egress_rx_busy,
    input  wire [    `MKB_STAMP_W-1:0] timeout_ticks,
    input  wire [                31:0] quarantine_us,
    output wire                        flush_busy,
    output wire [                 8:0] busy_count,
    output wire [                 8:0] quarantine_count,
    output wire [    `MKB_STAMP_W-1:0] now_stamp,
    output wire [                 8:0] free_count,
    input  wire                        s_alloc_valid,
    output wire                        s_alloc_ready,
    input  wire [       `MKB_TA_W-1:0] s_alloc_rec,
    output wire [      `MKB_TAG_W-1:0] s_alloc_tag,
    input  wire [                 1:0] s_dep_valid,
    input  wire [    2*`MKB_TAG_W-1:0] s_dep_tag,
    output wire [            TAGS-1:0] cancel_vec,
    input  wire                        s_npdrop_valid,
    input  wire [      `MKB_TAG_W-1:0] s_npdrop_tag,
    input  wire [                 1:0] s_cs_valid,
    input  wire [    2*`MKB_HDR_W-1:0] s_cs_hdr,
    input  wire [                 1:0] s_ce_valid,
    input  wire [                 1:0] s_ce_ok,
    input  wire [  2*`MKB_FENCE_W-1:0] s_ce_fence,
    input  wire [                 1:0] s_ce_fdone,
    output wire [                 1:0] m_cv_valid,
    output wire [                 1:0] m_cv_accept,
    output wire [    2*`MKB_TAG_W-1:0] m_cv_slot,
    output wire [2*`MKB_SLOT_DW_W-1:0] m_cv_offset,
    output wire [                 1:0] m_cv_poison,
    output wire                        m_em_valid,
    input  wire                        m_em_ready,
    output wire [       `MKB_EM_W-1:0] m_em_rec,
    input  wire                        s_free_valid,
    input  wire [      `MKB_TAG_W-1:0] s_free_slot,
    output wire [      `MKB_EVT_N-1:0] m_evt,
    output wire                        m_log_valid,
    output wire [ `MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [      `MKB_HDR_W-1:0] m_log_hdr
);

  localparam N = TAGS;
  localparam IW = $clog2(TAGS);
  localparam BLOCKS = TAGS / 8;
  localparam [8:0] TAG_COUNT = TAGS;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_RESERVED = 4'd1;
  localparam [3:0] ST_PENDING = 4'd2;
  localparam [3:0] ST_COMPLETE = 4'd3;
  localparam [3:0] ST_FAILED = 4'd4;
  localparam [3:0] ST_ORPHAN = 4'd5;
  localparam [3:0] ST_CANCELLED = 4'd6;
  localparam [3:0] ST_FAILED_QUAR = 4'd7;
  localparam [3:0] ST_QUARANTINED = 4'd10;
  localparam [3:0] ST_FAIL_CANCEL = 4'd11;
  localparam [3:0] ST_ANSWER_CANCEL = 4'd12;
  localparam [3:0] ST_CANCEL_QUAR = 4'd13;

  localparam [1:0] HAND_NONE = 2'd0;
  localparam [1:0] HAND_ADVANCE = 2'd1;
  localparam [1:0] HAND_ABORT = 2'd2;
  localparam [1:0] HAND_ADVANCE_NOTED = 2'd3;

  localparam [1:0] SRC_ALLOC = 2'd0;
  localparam [1:0] SRC_LANE0 = 2'd1;
  localparam [1:0] SRC_LANE1 = 2'd2;

  localparam READY_DEPTH = 4;

  integer i;

  // Entry control in flops. The context fields sit in the RAM copies of the
  // completion lanes, the emitter and the sweep. src_reg names the copy that
  // holds the newest counts, status and fence, and forced_reg overrides
  // the status with a synthesized Completer Abort. late_reg marks an entry
  // that a sweep visit found past its timeout.
  reg [4*N-1:0] state_reg;
  reg [N-1:0] head_reg;
  reg [N-1:0] queued_reg;
  reg [N-1:0] next_valid_reg;
  reg [2*N-1:0] hand_reg;
  reg [N-1:0] cid_valid_reg;
  reg [N-1:0] flushed_reg;
  reg [N-1:0] drop_reg;
  reg [N-1:0] timed_reg;
  reg [N-1:0] noted_reg;
  reg [2*N-1:0] gen_reg;
  reg [N-1:0] last_reg;
  reg [2*N-1:0] src_reg;
  reg [N-1:0] forced_reg;
  reg [N-1:0] late_reg;

  // Register the link events
  reg ingress_down_reg;
  reg egress_down_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ingress_down_reg <= 1'b0;
      egress_down_reg  <= 1'b0;
    end else begin
      ingress_down_reg <= ingress_down;
      egress_down_reg  <= egress_down;
    end
  end

  // Register the second-port requests
  reg [1:0] dep_valid_reg;
  reg [15:0] dep_tag_reg;
  reg dep_usable_reg;
  reg npdrop_valid_reg;
  reg [7:0] npdrop_tag_reg;
  reg free_valid_reg;
  reg [7:0] free_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dep_valid_reg <= 2'b00;
      dep_usable_reg <= 1'b0;
      npdrop_valid_reg <= 1'b0;
      free_valid_reg <= 1'b0;
    end else begin
      dep_valid_reg <= s_dep_valid;
      dep_usable_reg <= egress_usable;
      npdrop_valid_reg <= s_npdrop_valid;
      free_valid_reg <= s_free_valid;
    end
    dep_tag_reg <= s_dep_tag;
    npdrop_tag_reg <= s_npdrop_tag;
    free_tag_reg <= s_free_slot;
  end

  // Allocation record fields
  wire notag = s_alloc_rec[`MKB_TA_NOTAG];
  wire first = s_alloc_rec[`MKB_TA_FIRST];
  wire [7:0] prev = s_alloc_rec[`MKB_TA_PREV];
  // Slot counts fit in 9 bits and the completion check needs 8 address bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] alloc_sbytes = s_alloc_rec[`MKB_TA_SBYTES];
  wire [11:0] alloc_faddr = s_alloc_rec[`MKB_TA_FADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] alloc_lack = s_alloc_rec[`MKB_TA_ZERO] ? 9'd1 : alloc_sbytes[8:0];

  // Ready-tag FIFO. It is kept in one vector rather than an array, because
  // synthesis maps an array as a memory and then moves the port register
  // ahead of the read multiplexer.
  reg [8*READY_DEPTH-1:0] ready_tag_reg;
  reg [1:0] ready_head_reg;
  reg [2:0] ready_count_reg;
  reg [7:0] port_tag_reg;
  wire [1:0] ready_tail = ready_head_reg + ready_count_reg[1:0];
  wire notag_busy;

  // Read one FIFO entry. The entries are selected by constant indices,
  // because a part-select at a signal offset leaves undefined bits out of
  // range that the bit-level proofs reject.
  function [7:0] ready_at;
    input [1:0] position;
    integer k;
    begin
      ready_at = 8'd0;
      for (k = 0; k < READY_DEPTH; k = k + 1) begin
        if (position == k[1:0]) ready_at = ready_tag_reg[8*k+:8];
      end
    end
  endfunction

  assign s_alloc_ready = rst_n && (notag ? !notag_busy : ready_count_reg != 3'd0);
  assign s_alloc_tag   = port_tag_reg;
  wire                  alloc_fire = s_alloc_valid && s_alloc_ready && !notag;
  wire                  notag_fire = s_alloc_valid && s_alloc_ready && notag;
  wire [           7:0] alloc_tag = ready_at(ready_head_reg);
  wire                  link_fire = alloc_fire && !first;

  // Completion port
  wire [           1:0] cm_valid;
  wire [          15:0] cm_tag;
  wire [           7:0] cm_state;
  wire [           5:0] cm_status;
  wire [          31:0] cm_fence;
  wire [           1:0] cm_fdone;
  wire [`MKB_EVT_N-1:0] cpl_evt;
  wire                  cpl_ecc_cor;
  wire                  cpl_ecc_uncor;

  mkb_tag_cpl #(
      .TAGS(TAGS)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .own_rid({egress_fcfg[`MKB_FC_BUS], egress_fcfg[`MKB_FC_DEV], 3'b000}),
      .s_cs_valid(s_cs_valid),
      .s_cs_hdr(s_cs_hdr),
      .s_ce_valid(s_ce_valid),
      .s_ce_ok(s_ce_ok),
      .s_ce_fence(s_ce_fence),
      .s_ce_fdone(s_ce_fdone),
      .ent_state(state_reg),
      .ent_src(src_reg),
      .ent_cid_valid(cid_valid_reg),
      .alloc_fire(alloc_fire),
      .alloc_tag(alloc_tag),
      .alloc_lack(alloc_lack),
      .alloc_addr(alloc_faddr[7:0]),
      .m_cv_valid(m_cv_valid),
      .m_cv_accept(m_cv_accept),
      .m_cv_slot(m_cv_slot),
      .m_cv_offset(m_cv_offset),
      .m_cv_poison(m_cv_poison),
      .cm_valid(cm_valid),
      .cm_tag(cm_tag),
      .cm_state(cm_state),
      .cm_status(cm_status),
      .cm_fence(cm_fence),
      .cm_fdone(cm_fdone),
      .m_evt(cpl_evt),
      .ecc_cor(cpl_ecc_cor),
      .ecc_uncor(cpl_ecc_uncor),
      .m_log_valid(m_log_valid),
      .m_log_code(m_log_code),
      .m_log_hdr(m_log_hdr)
  );

  // Sweep lane and timebase
  reg [N-1:0] quar_seen_reg;
  wire [N-1:0] gen_valid_vec;
  wire [N-1:0] stamped_vec;
  wire [1:0] gen_now;
  wire visit_valid;
  wire [7:0] visit_tag;
  wire visit_expired;
  wire visit_over;
  wire visit_cor;
  wire visit_uncor;

  mkb_tag_sweep #(
      .TAGS(TAGS),
      .US_CYCLES(US_CYCLES),
      .TICK_CYCLES(TICK_CYCLES)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .timeout_ticks(timeout_ticks),
      .quarantine_us(quarantine_us),
      .ent_quar(gen_valid_vec),
      .ent_stamped(stamped_vec),
      .ent_gen(gen_reg),
      .alloc_fire(alloc_fire),
      .alloc_tag(alloc_tag),
      .alloc_stamp(s_alloc_rec[`MKB_TA_STAMP]),
      .now_stamp(now_stamp),
      .gen_now(gen_now),
      .visit_valid(visit_valid),
      .visit_tag(visit_tag),
      .visit_expired(visit_expired),
      .visit_over(visit_over),
      .visit_cor(visit_cor),
      .visit_uncor(visit_uncor)
  );

  // Summarize the entries for the searches and counts
  wire [N-1:0] idle_vec;
  wire [N-1:0] ready_vec;
  wire [N-1:0] quarantine_vec;
  wire [N-1:0] flush_left_vec;
  wire [N-1:0] cancel_next;
  wire [4*N-1:0] state_next;
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_vec
      assign idle_vec[g] = state_reg[4*g+:4] == ST_IDLE;
      assign ready_vec[g] = (head_reg[g] || drop_reg[g]) &&
          (state_reg[4*g+:4] == ST_COMPLETE || state_reg[4*g+:4] == ST_FAILED ||
           state_reg[4*g+:4] == ST_FAILED_QUAR || state_reg[4*g+:4] == ST_FAIL_CANCEL);
      assign cancel_next[g] = state_next[4*g+:4] == ST_CANCELLED ||
          state_next[4*g+:4] == ST_FAIL_CANCEL || state_next[4*g+:4] == ST_ANSWER_CANCEL ||
          state_next[4*g+:4] == ST_CANCEL_QUAR;
      assign quarantine_vec[g] = state_reg[4*g+:4] == ST_QUARANTINED;
      assign gen_valid_vec[g] = quarantine_vec[g] && quar_seen_reg[g];
      assign stamped_vec[g] = state_reg[4*g+:4] == ST_RESERVED ||
          state_reg[4*g+:4] == ST_PENDING || state_reg[4*g+:4] == ST_ORPHAN;
      assign flush_left_vec[g] = flushed_reg[g] && !idle_vec[g];
    end
  endgenerate

  // Search the idle tags
  wire free_pick_valid;
  wire [7:0] free_pick_tag;

  mkb_tag_search #(
      .TAGS(TAGS)
  ) u_free_search (
      .clk(clk),
      .rst_n(rst_n),
      .candidates(idle_vec & ~queued_reg),
      .enable(ready_count_reg < READY_DEPTH),
      .pick_valid(free_pick_valid),
      .pick_index(free_pick_tag)
  );

  // Fill and drain the ready-tag FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_head_reg  <= 2'd0;
      ready_count_reg <= 3'd0;
    end else begin
      ready_head_reg  <= ready_head_reg + {1'b0, alloc_fire};
      ready_count_reg <= ready_count_reg + {2'd0, free_pick_valid} - {2'd0, alloc_fire};
    end
    for (i = 0; i < READY_DEPTH; i = i + 1) begin
      if (free_pick_valid && ready_tail == i[1:0]) ready_tag_reg[8*i+:8] <= free_pick_tag;
    end
  end

  // Keep a copy of the head tag for the port alone, because the FIFO head
  // also drives the allocation decodes and RAM ports of every entry. The copy
  // loads the next head, or the pick when it lands in an empty FIFO.
  wire [1:0] ready_head_next = ready_head_reg + {1'b0, alloc_fire};
  wire ready_empty_next = ready_count_reg == {2'd0, alloc_fire};

  always @(posedge clk) begin
    if (free_pick_valid && ready_empty_next) port_tag_reg <= free_pick_tag;
    else port_tag_reg <= ready_at(ready_head_next);
  end

  // Emitter feed and abort walker
  wire pick_fire;
  wire [7:0] pick_tag;
  wire read_hand;
  wire [7:0] read_tag;
  wire [1:0] read_hand_value;
  wire advance_fire;
  wire [7:0] read_next;
  wire carry_noted;
  wire walk_valid;
  wire [7:0] walk_tag;
  wire walk_hand;
  wire timeout_evt;
  wire emit_ecc_cor;
  wire emit_ecc_uncor;

  mkb_tag_emit #(
      .TAGS(TAGS)
  ) u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_mode(cpl_mode),
      .ingress_down(ingress_down),
      .ingress_down_reg(ingress_down_reg),
      .ent_ready(ready_vec),
      .ent_last(last_reg),
      .ent_next_valid(next_valid_reg),
      .ent_drop(drop_reg),
      .ent_timed(timed_reg),
      .ent_noted(noted_reg),
      .ent_src(src_reg),
      .ent_forced(forced_reg),
      .ent_late(late_reg),
      .alloc_fire(alloc_fire),
      .alloc_tag(alloc_tag),
      .link_fire(link_fire),
      .link_tag(prev),
      .notag_fire(notag_fire),
      .alloc_rec(s_alloc_rec),
      .cm_valid(cm_valid),
      .cm_tag(cm_tag),
      .cm_status(cm_status),
      .cm_fence(cm_fence),
      .cm_fdone(cm_fdone),
      .pick_fire(pick_fire),
      .pick_tag(pick_tag),
      .read_hand(read_hand),
      .read_tag(read_tag),
      .read_hand_value(read_hand_value),
      .advance_fire(advance_fire),
      .read_next(read_next),
      .carry_noted(carry_noted),
      .walk_valid(walk_valid),
      .walk_tag(walk_tag),
      .walk_hand(walk_hand),
      .notag_busy(notag_busy),
      .m_em_valid(m_em_valid),
      .m_em_ready(m_em_ready),
      .m_em_rec(m_em_rec),
      .timeout_evt(timeout_evt),
      .ecc_cor(emit_ecc_cor),
      .ecc_uncor(emit_ecc_uncor)
  );

  // Merge the context errors of every read port, one event of a kind per
  // cycle
  reg ecc_cor_reg;
  reg ecc_uncor_reg;
  reg [`MKB_EVT_N-1:0] evt_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_cor_reg   <= 1'b0;
      ecc_uncor_reg <= 1'b0;
    end else begin
      ecc_cor_reg   <= cpl_ecc_cor || emit_ecc_cor || (visit_valid && visit_cor);
      ecc_uncor_reg <= cpl_ecc_uncor || emit_ecc_uncor || (visit_valid && visit_uncor);
    end
  end

  always @(*) begin
    evt_out = cpl_evt;
    evt_out[`MKB_EVT_CPL_TIMEOUT] = timeout_evt;
    evt_out[`MKB_EVT_ECC_COR] = ecc_cor_reg;
    evt_out[`MKB_EVT_ECC_UNCOR] = ecc_uncor_reg;
  end

  assign m_evt = evt_out;

  // Allocation takes the hand-over left on its predecessor, also in this
  // cycle. Every allocation is cancelled while the originator is down and in
  // the cycle after, because the entries of the old link are only marked
  // then. An allocation is failed at once while the peer is down, and so is
  // every later step of a read whose chain was open when the peer went down,
  // because its earlier steps belong to the old link.
  wire originator_down = ingress_down || ingress_down_reg;
  reg flush_wait_reg;
  wire flush_mode = egress_down_reg || flush_wait_reg;
  reg chain_open_reg;
  reg chain_flush_reg;
  wire flush_now = flush_mode || (!first && chain_flush_reg);
  wire [IW-1:0] prev_index = prev[IW-1:0];
  wire [1:0] prev_hand = (read_hand && read_tag == prev) ? read_hand_value :
      (walk_hand && walk_tag == prev) ? HAND_ABORT : hand_reg[2*prev_index+:2];
  wire alloc_head = first || prev_hand == HAND_ADVANCE || prev_hand == HAND_ADVANCE_NOTED;
  wire alloc_noted = !first && prev_hand == HAND_ADVANCE_NOTED;
  wire alloc_cancel = (!first && prev_hand == HAND_ABORT) || originator_down;
  wire alloc_flush = !alloc_cancel && flush_now;
  wire [3:0] alloc_state = alloc_cancel ? ST_CANCELLED : alloc_flush ? ST_FAIL_CANCEL : ST_RESERVED;

  // One-hot decodes of the operated tags
  wire [N-1:0] cm0_hit;
  wire [N-1:0] cm1_hit;
  wire [N-1:0] alloc_hit;
  wire [N-1:0] link_hit;
  wire [N-1:0] advance_hit;
  wire [N-1:0] read_hand_hit;
  wire [N-1:0] walk_hand_hit;
  wire [N-1:0] late_hit;
  wire [N-1:0] free_pick_hit;

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_cm0_decode (
      .valid(cm_valid[0]),
      .tag  (cm_tag[7:0]),
      .hit  (cm0_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_cm1_decode (
      .valid(cm_valid[1]),
      .tag  (cm_tag[15:8]),
      .hit  (cm1_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_alloc_decode (
      .valid(alloc_fire),
      .tag  (alloc_tag),
      .hit  (alloc_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_link_decode (
      .valid(link_fire),
      .tag  (prev),
      .hit  (link_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_advance_decode (
      .valid(advance_fire),
      .tag  (read_next),
      .hit  (advance_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_read_hand_decode (
      .valid(read_hand),
      .tag  (read_tag),
      .hit  (read_hand_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_walk_hand_decode (
      .valid(walk_hand),
      .tag  (walk_tag),
      .hit  (walk_hand_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_late_decode (
      .valid(visit_valid && visit_expired),
      .tag  (visit_tag),
      .hit  (late_hit)
  );

  mkb_tag_decode #(
      .TAGS(TAGS)
  ) u_free_pick_decode (
      .valid(free_pick_valid),
      .tag  (free_pick_tag),
      .hit  (free_pick_hit)
  );

  // Next state of every entry. A departure counts as sent on a live link only
  // when the egress side was usable in the cycle of its report, and only such
  // a departure brings back the quarantine of a flushed entry.
  wire dep_live = dep_usable_reg;
  wire pass_start;
  wire [N-1:0] flushed_next;
  wire [N-1:0] forced_vec;
  wire [N-1:0] timed_vec;
  wire [N-1:0] freed_vec;

  mkb_tag_state #(
      .TAGS(TAGS)
  ) u_state (
      .state(state_reg),
      .flushed(flushed_reg),
      .cm_tag(cm_tag),
      .cm_state(cm_state),
      .pick_valid(pick_fire),
      .pick_tag(pick_tag),
      .walk_valid(walk_valid),
      .walk_tag(walk_tag),
      .ingress_down(ingress_down_reg),
      .flush(pass_start),
      .dep_valid(dep_valid_reg),
      .dep_live(dep_live),
      .dep_tag(dep_tag_reg),
      .npdrop_valid(npdrop_valid_reg),
      .npdrop_tag(npdrop_tag_reg),
      .free_valid(free_valid_reg),
      .free_tag(free_tag_reg),
      .visit_valid(visit_valid),
      .visit_tag(visit_tag),
      .visit_expired(visit_expired),
      .visit_over(visit_over),
      .flushing(flush_mode),
      .cm0_hit(cm0_hit),
      .cm1_hit(cm1_hit),
      .alloc_hit(alloc_hit),
      .alloc_state(alloc_state),
      .alloc_flushed(flush_now),
      .state_next(state_next),
      .flushed_next(flushed_next),
      .forced(forced_vec),
      .timed(timed_vec),
      .freed(freed_vec)
  );

  // Update the entry control state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= {4 * N{1'b0}};
      head_reg <= {N{1'b0}};
      queued_reg <= {N{1'b0}};
      next_valid_reg <= {N{1'b0}};
      hand_reg <= {2 * N{1'b0}};
      cid_valid_reg <= {N{1'b0}};
      flushed_reg <= {N{1'b0}};
      drop_reg <= {N{1'b0}};
      timed_reg <= {N{1'b0}};
      noted_reg <= {N{1'b0}};
      gen_reg <= {2 * N{1'b0}};
      quar_seen_reg <= {N{1'b0}};
      last_reg <= {N{1'b0}};
      src_reg <= {2 * N{1'b0}};
      forced_reg <= {N{1'b0}};
      late_reg <= {N{1'b0}};
    end else begin
      state_reg   <= state_next;
      flushed_reg <= flushed_next;

      // Stamp the generation in the cycle after the entry became
      // quarantined, from the registered state, to keep the entry update off
      // this path. The sweep ignores the entry until then.
      quar_seen_reg <= quarantine_vec;
      for (i = 0; i < N; i = i + 1) begin
        if (quarantine_vec[i] && !quar_seen_reg[i]) gen_reg[2*i+:2] <= gen_now;
        if (alloc_hit[i]) begin
          head_reg[i] <= alloc_head;
          queued_reg[i] <= 1'b0;
          next_valid_reg[i] <= 1'b0;
          hand_reg[2*i+:2] <= alloc_cancel ? HAND_ABORT : HAND_NONE;
          cid_valid_reg[i] <= 1'b0;
          drop_reg[i] <= originator_down;
          timed_reg[i] <= 1'b0;
          noted_reg[i] <= alloc_noted;
          last_reg[i] <= s_alloc_rec[`MKB_TA_LAST];
          src_reg[2*i+:2] <= SRC_ALLOC;
          forced_reg[i] <= alloc_flush;
          late_reg[i] <= 1'b0;
        end else begin
          if (advance_hit[i]) head_reg[i] <= 1'b1;
          if (free_pick_hit[i]) queued_reg[i] <= 1'b1;
          if (link_hit[i]) next_valid_reg[i] <= 1'b1;
          if (ingress_down_reg) begin
            hand_reg[2*i+:2] <= HAND_ABORT;
          end else if (read_hand_hit[i]) begin
            hand_reg[2*i+:2] <= read_hand_value;
          end else if (walk_hand_hit[i]) begin
            hand_reg[2*i+:2] <= HAND_ABORT;
          end
          if (cm0_hit[i] || cm1_hit[i]) cid_valid_reg[i] <= 1'b1;
          if (ingress_down_reg) drop_reg[i] <= 1'b1;
          if (timed_vec[i]) timed_reg[i] <= 1'b1;
          if (advance_hit[i]) noted_reg[i] <= carry_noted;
          if (cm1_hit[i]) src_reg[2*i+:2] <= SRC_LANE1;
          else if (cm0_hit[i]) src_reg[2*i+:2] <= SRC_LANE0;
          if (forced_vec[i]) forced_reg[i] <= 1'b1;
          else if (cm0_hit[i] || cm1_hit[i]) forced_reg[i] <= 1'b0;
          if (late_hit[i]) late_reg[i] <= 1'b1;
        end
      end
    end
  end

  // Decode the cancel flags from the next state, so that the registered port
  // still turns in the same cycle as the entry state
  reg [N-1:0] cancel_reg;

  always @(posedge clk) begin
    if (!rst_n) cancel_reg <= {N{1'b0}};
    else cancel_reg <= cancel_next;
  end

  assign cancel_vec = cancel_reg;

  // Count the idle tags. Frees reach the count three cycles late, which only
  // makes it smaller than the number of idle tags for that time.
  reg [N-1:0] freed_reg;
  reg [4*BLOCKS-1:0] freed_block_reg;
  reg [8:0] freed_sum_reg;
  reg [8:0] free_count_reg;
  reg [4*BLOCKS-1:0] block_sum;
  reg [8:0] total_sum;

  always @(*) begin
    for (i = 0; i < BLOCKS; i = i + 1) begin
      block_sum[4*i+:4] = {3'd0, freed_reg[8*i]} + {3'd0, freed_reg[8*i+1]} +
          {3'd0, freed_reg[8*i+2]} + {3'd0, freed_reg[8*i+3]} + {3'd0, freed_reg[8*i+4]} +
          {3'd0, freed_reg[8*i+5]} + {3'd0, freed_reg[8*i+6]} + {3'd0, freed_reg[8*i+7]};
    end
    total_sum = 9'd0;
    for (i = 0; i < BLOCKS; i = i + 1) begin
      total_sum = total_sum + {5'd0, freed_block_reg[4*i+:4]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      freed_reg <= {N{1'b0}};
      freed_block_reg <= {4 * BLOCKS{1'b0}};
      freed_sum_reg <= 9'd0;
      free_count_reg <= TAG_COUNT;
    end else begin
      freed_reg <= freed_vec;
      freed_block_reg <= block_sum;
      freed_sum_reg <= total_sum;
      free_count_reg <= free_count_reg + freed_sum_reg - {8'd0, alloc_fire};
    end
  end

  assign free_count = free_count_reg;

  // Count busy and quarantined entries
  mkb_tag_count #(
      .TAGS(TAGS)
  ) u_busy_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (~idle_vec),
      .count(busy_count)
  );

  mkb_tag_count #(
      .TAGS(TAGS)
  ) u_quarantine_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (quarantine_vec),
      .count(quarantine_count)
  );

  // Flush every entry once the old link's completions are in
  // The egress side's receive port still hands on the TLPs it took before the
  // down, and a completion among them must find its entry as it was. The last
  // one commits two cycles after the first cycle in which egress_rx_busy is
  // seen low, so the flush waits for that cycle and takes the next one.
  reg rx_busy_reg;
  reg drained_reg;
  reg [1:0] fail_done_reg;
  reg flush_busy_reg;
  reg [BLOCKS-1:0] flush_block_reg;
  reg [BLOCKS-1:0] flush_block;

  assign pass_start = flush_wait_reg && drained_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_busy_reg <= 1'b0;
      flush_wait_reg <= 1'b0;
      drained_reg <= 1'b0;
    end else begin
      rx_busy_reg <= egress_rx_busy;
      flush_wait_reg <= (egress_down && !egress_down_reg) || (flush_wait_reg && !pass_start);
      drained_reg <= flush_wait_reg && !pass_start && (drained_reg || !rx_busy_reg);
    end
  end

  always @(*) begin
    for (i = 0; i < BLOCKS; i = i + 1) begin
      flush_block[i] = |flush_left_vec[8*i+:8];
    end
  end

  // Follow the read chain through the splitter's allocations
  always @(posedge clk) begin
    if (!rst_n || originator_down) begin
      chain_open_reg  <= 1'b0;
      chain_flush_reg <= 1'b0;
    end else if (alloc_fire) begin
      chain_open_reg  <= !s_alloc_rec[`MKB_TA_LAST];
      chain_flush_reg <= !s_alloc_rec[`MKB_TA_LAST] && flush_now;
    end else if (flush_mode && chain_open_reg) begin
      chain_flush_reg <= 1'b1;
    end
  end

  // Hold flush_busy from the cycle after egress_down rises while allocations
  // are failed, for two cycles after, in which an entry failed last is not yet
  // seen by the block flags, and while a flushed entry is left
  always @(posedge clk) begin
    if (!rst_n) begin
      fail_done_reg <= 2'b11;
      flush_block_reg <= {BLOCKS{1'b0}};
      flush_busy_reg <= 1'b0;
    end else begin
      fail_done_reg <= {fail_done_reg[0], !(flush_mode || chain_flush_reg)};
      flush_block_reg <= flush_block;
      flush_busy_reg <= egress_down || flush_mode || chain_flush_reg || fail_done_reg != 2'b11 ||
          |flush_block_reg;
    end
  end

  assign flush_busy = flush_busy_reg;

endmodule
