// Completion tracker proof harness

`include "mkb_defs.vh"

module mkb_tag_harness #(
    parameter TAGS = 8,
    parameter BOUND = 40,
    parameter US_CYCLES = 8,
    parameter TICK_CYCLES = 2,
`ifdef MKB_LONG_CHAINS
    parameter CHAIN_MAX = TAGS
`else
    parameter CHAIN_MAX = 3
`endif
) (
    input wire clk,

    // Settings, held for the whole run
    input wire                    in_cpl_mode,
    input wire [`MKB_STAMP_W-1:0] in_timeout_ticks,
    input wire [            31:0] in_quarantine_us,
    input wire [ `MKB_FCFG_W-1:0] in_egress_fcfg,

    // Link events
    input wire in_ingress_down,
    input wire in_egress_down,
    input wire in_egress_usable,

    // Splitter
    input wire                    in_alloc_valid,
    input wire [   `MKB_TA_W-1:0] in_alloc_rec,
    input wire [             3:0] in_chain_len,
    input wire [`MKB_STAMP_W-1:0] in_stamp_age,
    input wire                    in_chain_drop,

    // Departures and drops at the egress queue head
    input wire [             1:0] in_dep_valid,
    input wire [2*`MKB_TAG_W-1:0] in_dep_tag,
    input wire                    in_npdrop_valid,
    input wire [  `MKB_TAG_W-1:0] in_npdrop_tag,

    // Completions from the peer
    input wire [               1:0] in_cs_valid,
    input wire [  2*`MKB_HDR_W-1:0] in_cs_hdr,
    input wire [               1:0] in_ce_valid,
    input wire [               1:0] in_ce_ok,
    input wire [2*`MKB_FENCE_W-1:0] in_ce_fence,
    input wire [               1:0] in_ce_fdone,

    // Emitter
    input wire                  in_em_ready,
    input wire                  in_free_valid,
    input wire [`MKB_TAG_W-1:0] in_free_slot
);

  localparam AGE_W = 12;
  localparam QAGE_W = 12;
  localparam VLAT = `MKB_TAG_VLAT;
  localparam IDX_W = $clog2(TAGS);
  localparam CHAIN_W = 4;
  localparam QUARANTINE_CYCLES = US_CYCLES;

  // Refuse a timebase below one sweep round per microsecond, because the
  // tracker's 2-bit quarantine generation could then wrap before the visit
  if (US_CYCLES < TAGS) begin : g_timebase
    $error("mkb_tag_harness: US_CYCLES (%0d) must be at least TAGS (%0d)", US_CYCLES, TAGS);
  end

  // A real completion comes at least this many cycles after its departure,
  // because the departure report is recorded before any completion can
  // arrive. Earlier ones are still driven but decide nothing.
  localparam DEP_GAP = 4;

  // Reset in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire                        rst_n = started_reg;

  // Tracker under proof
  wire                        flush_busy;
  wire [                 8:0] busy_count;
  wire [                 8:0] quarantine_count;
  wire [    `MKB_STAMP_W-1:0] now_stamp;
  wire [                 8:0] free_count;
  wire                        alloc_ready;
  wire [      `MKB_TAG_W-1:0] alloc_tag;
  wire [            TAGS-1:0] cancel_vec;
  wire [                 1:0] cv_valid;
  wire [                 1:0] cv_accept;
  wire [    2*`MKB_TAG_W-1:0] cv_slot;
  wire [2*`MKB_SLOT_DW_W-1:0] cv_offset;
  wire [                 1:0] cv_poison;
  wire                        em_valid;
  wire [       `MKB_EM_W-1:0] em_rec;
  wire [      `MKB_EVT_N-1:0] evt;
  wire                        log_valid;
  wire [ `MKB_LOG_CODE_W-1:0] log_code;
  wire [      `MKB_HDR_W-1:0] log_hdr;
  reg  [       `MKB_TA_W-1:0] alloc_rec;

  // The progress proofs and the deep walker run leave the completion lanes
  // idle, so that the model stays small enough to reach the timeout
`ifdef MKB_PROVE_ANSWER
  wire [1:0] cs_valid = 2'b00;
  wire [1:0] ce_valid = 2'b00;
`elsif MKB_LANES_IDLE
  wire [1:0] cs_valid = 2'b00;
  wire [1:0] ce_valid = 2'b00;
`else
  wire [1:0] cs_valid = in_cs_valid;
  wire [1:0] ce_valid = in_ce_valid;
`endif

  mkb_tag #(
      .TAGS(TAGS),
      .US_CYCLES(US_CYCLES),
      .TICK_CYCLES(TICK_CYCLES)
  ) u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .egress_fcfg(in_egress_fcfg),
      .cpl_mode(in_cpl_mode),
      .ingress_down(in_ingress_down),
      .egress_down(in_egress_down),
      .egress_usable(in_egress_usable),
      // The egress receive port is taken as empty at every down, so the flush pass comes two cycles
      // after egress_down rises. The wait for the port's old completions is checked in simulation.
      .egress_rx_busy(1'b0),
      .timeout_ticks(in_timeout_ticks),
      .quarantine_us(in_quarantine_us),
      .flush_busy(flush_busy),
      .busy_count(busy_count),
      .quarantine_count(quarantine_count),
      .now_stamp(now_stamp),
      .free_count(free_count),
      .s_alloc_valid(in_alloc_valid),
      .s_alloc_ready(alloc_ready),
      .s_alloc_rec(alloc_rec),
      .s_alloc_tag(alloc_tag),
      .s_dep_valid(in_dep_valid),
      .s_dep_tag(in_dep_tag),
      .cancel_vec(cancel_vec),
      .s_npdrop_valid(in_npdrop_valid),
      .s_npdrop_tag(in_npdrop_tag),
      .s_cs_valid(cs_valid),
      .s_cs_hdr(in_cs_hdr),
      .s_ce_valid(ce_valid),
      .s_ce_ok(in_ce_ok),
      .s_ce_fence(in_ce_fence),
      .s_ce_fdone(in_ce_fdone),
      .m_cv_valid(cv_valid),
      .m_cv_accept(cv_accept),
      .m_cv_slot(cv_slot),
      .m_cv_offset(cv_offset),
      .m_cv_poison(cv_poison),
      .m_em_valid(em_valid),
      .m_em_ready(in_em_ready),
      .m_em_rec(em_rec),
      .s_free_valid(in_free_valid),
      .s_free_slot(in_free_slot),
      .m_evt(evt),
      .m_log_valid(log_valid),
      .m_log_code(log_code),
      .m_log_hdr(log_hdr)
  );

  // Settings

  reg                    cpl_mode_reg;
  reg [`MKB_STAMP_W-1:0] timeout_reg;
  reg [            31:0] quarantine_reg;
  reg [ `MKB_FCFG_W-1:0] fcfg_reg;

  always @(posedge clk) begin
    cpl_mode_reg   <= in_cpl_mode;
    timeout_reg    <= in_timeout_ticks;
    quarantine_reg <= in_quarantine_us;
    fcfg_reg       <= in_egress_fcfg;
  end

  // Hold every setting and keep the quarantine at its shortest period
  always @* begin
    if (started_reg) begin
      assume (in_cpl_mode == cpl_mode_reg);
      assume (in_timeout_ticks == timeout_reg);
      assume (in_quarantine_us == quarantine_reg);
      assume (in_egress_fcfg == fcfg_reg);
    end
    assume (in_timeout_ticks != '0);
    assume (in_quarantine_us <= 32'd1);

    // A read may get its tags up to one tick after its timeout, because its
    // expiry is checked before it waits for the allocation handshake
    assume ({1'b0, in_stamp_age} <= {1'b0, in_timeout_ticks} + 1'b1);
`ifdef MKB_PROVE_ANSWER
    assume (in_timeout_ticks == `MKB_STAMP_W'd1);
`endif
`ifdef MKB_ALL_ONES
    assume (in_cpl_mode);
`endif
`ifdef MKB_ABORT_MODE
    assume (!in_cpl_mode);
`endif

`ifdef MKB_LINK_UP
    assume (!in_egress_down);
`endif
  end

  wire [15:0] own_rid = {in_egress_fcfg[`MKB_FC_BUS], in_egress_fcfg[`MKB_FC_DEV], 3'b000};

  // Link events

  reg         egress_down_reg;
  reg  [ 1:0] ingress_recent_reg;
  reg         flush_busy_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_down_reg     <= 1'b0;
      ingress_recent_reg  <= 2'b00;
      flush_busy_prev_reg <= 1'b0;
    end else begin
      egress_down_reg     <= in_egress_down;
      ingress_recent_reg  <= {ingress_recent_reg[0], in_ingress_down};
      flush_busy_prev_reg <= flush_busy;
    end
  end

  // An allocation near an originator link-down may be abandoned by the tracker
  wire ingress_window = in_ingress_down || ingress_recent_reg != 2'b00;

  // Emitter record fields
  wire em_fire = em_valid && in_em_ready;
  wire [`MKB_TAG_W-1:0] em_slot = em_rec[`MKB_EM_SLOT];
  wire [`MKB_EMK_W-1:0] em_kind = em_rec[`MKB_EM_KIND];
  wire em_noslot = em_rec[`MKB_EM_NOSLOT];
  wire [`MKB_OTAG_W-1:0] em_id = em_rec[`MKB_EM_OTAG];
  wire em_slot_in = em_slot < TAGS;
  wire [IDX_W-1:0] em_index = em_slot[IDX_W-1:0];
  wire em_tagged = em_fire && !em_noslot;

  // Chain abort in completer-abort mode. The rest of the chain is exempt as
  // soon as the failure record is offered, because the tracker may orphan it
  // before the emitter takes the record.
  wire em_abort = em_valid && !em_noslot && em_slot_in && !cpl_mode_reg && em_kind == `MKB_EMK_FAIL;

  // Splitter

  reg chain_open_reg;
  reg [`MKB_TAG_W-1:0] chain_prev_reg;
  reg [CHAIN_W-1:0] chain_left_reg;
  reg [CHAIN_W-1:0] chain_pos_reg;
  reg [`MKB_OTAG_W-1:0] chain_id_reg;
  reg [`MKB_STAMP_W-1:0] chain_stamp_reg;
  reg chain_abort_reg;
  reg chain_exempt_reg;
  reg [`MKB_OTAG_W-1:0] read_id_reg;
  reg chain_down_reg;
  wire abort_open = em_abort && chain_open_reg && em_id == chain_id_reg;

  // A chain that is open while the peer is down has its later allocations
  // failed, also after the peer is back
  wire chain_down = chain_open_reg && (chain_down_reg || egress_down_reg);

  wire alloc_notag = in_alloc_rec[`MKB_TA_NOTAG];
  wire [CHAIN_W-1:0] chain_len = chain_open_reg ? chain_left_reg : in_chain_len;
  wire [`MKB_STAMP_W-1:0] stamp = chain_open_reg ? chain_stamp_reg : now_stamp - in_stamp_age;
  wire [`MKB_OTAG_W-1:0] alloc_id = chain_open_reg ? chain_id_reg : read_id_reg;

  // Fill the chain fields the way the splitter does
  always @* begin
    alloc_rec                = in_alloc_rec;
    alloc_rec[`MKB_TA_OTAG]  = alloc_id;
    alloc_rec[`MKB_TA_STAMP] = stamp;
    if (!alloc_notag) begin
      alloc_rec[`MKB_TA_FIRST]   = !chain_open_reg;
      alloc_rec[`MKB_TA_LAST]    = chain_len == CHAIN_W'(1);
      alloc_rec[`MKB_TA_PREV]    = chain_open_reg ? chain_prev_reg : in_alloc_rec[`MKB_TA_PREV];
      alloc_rec[`MKB_TA_EXPIRED] = 1'b0;
    end
  end

  wire [6:0] sub_start = in_alloc_rec[38:32];
  wire [`MKB_SBYTES_W-1:0] sub_bytes = in_alloc_rec[`MKB_TA_SBYTES];
  // Add with a carry, or a sub-request of nearly 8 KiB wraps to a small end
  wire [`MKB_SBYTES_W:0] sub_end = {7'd0, sub_start} + {1'b0, sub_bytes};

  always @* begin
    if (in_alloc_valid) begin
      if (alloc_notag) begin
        // A read answered without tags comes between chains
        assume (!chain_open_reg && !in_ingress_down);
      end else begin
        // A chain starts only with enough free tags and a usable peer
        if (!chain_open_reg) begin
          assume (in_chain_len != '0 && in_chain_len <= CHAIN_W'(CHAIN_MAX));
          assume (free_count >= {5'd0, in_chain_len});
          assume (!flush_busy && !in_ingress_down);
        end

        // Each sub-request fits its 256-byte slot
        assume (sub_bytes != '0 && sub_end <= 14'd256);
        assume (!chain_open_reg || sub_start == 7'd0);
        assume (!in_alloc_rec[`MKB_TA_ZERO] ||
                (sub_bytes == `MKB_SBYTES_W'd1 && in_alloc_rec[33:32] == 2'b00 && chain_len == CHAIN_W'(1) &&
                 !chain_open_reg));
      end
    end
  end

  wire alloc_fire = in_alloc_valid && alloc_ready;
  wire tag_fire = alloc_fire && !alloc_notag;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_open_reg   <= 1'b0;
      chain_prev_reg   <= '0;
      chain_left_reg   <= '0;
      chain_pos_reg    <= '0;
      chain_id_reg     <= '0;
      chain_stamp_reg  <= '0;
      chain_abort_reg  <= 1'b0;
      chain_exempt_reg <= 1'b0;
      chain_down_reg   <= 1'b0;
      read_id_reg      <= '0;
    end else begin
      if (alloc_fire && (alloc_notag || !chain_open_reg)) begin
        read_id_reg <= read_id_reg + 1'b1;
      end
      if (tag_fire) begin
        chain_open_reg  <= chain_len != CHAIN_W'(1);
        chain_prev_reg  <= alloc_tag;
        chain_left_reg  <= chain_len - 1'b1;
        chain_pos_reg   <= chain_open_reg ? chain_pos_reg + 1'b1 : CHAIN_W'(1);
        chain_id_reg    <= alloc_id;
        chain_stamp_reg <= stamp;
        if (!chain_open_reg) begin
          chain_abort_reg  <= 1'b0;
          chain_exempt_reg <= 1'b0;
          chain_down_reg   <= 1'b0;
        end
      end
      if (chain_down) chain_down_reg <= 1'b1;
      if (abort_open) chain_abort_reg <= 1'b1;
      if (ingress_window && chain_open_reg) chain_exempt_reg <= 1'b1;

      // The splitter drops a read in mid-chain at an originator link-down,
      // after the allocation of that cycle, and never allocates the rest
      if (in_ingress_down && in_chain_drop) chain_open_reg <= 1'b0;
    end
  end

  // Shadow state per tag

  reg [TAGS-1:0] queued_reg;
  reg [TAGS-1:0] sent_reg;
  reg [TAGS-1:0] owed_reg;
  reg [TAGS-1:0] exempt_reg;
  reg [TAGS-1:0] slot_busy_reg;
  reg [TAGS-1:0] touched_reg;
  reg [TAGS-1:0] flushed_reg;
  reg [TAGS-1:0] partial_reg;
  reg [TAGS-1:0] won_data_reg;
  reg [TAGS-1:0] won_fail_reg;
  reg [`MKB_OTAG_W-1:0] id_reg[0:TAGS-1];
  reg [CHAIN_W-1:0] pos_reg[0:TAGS-1];
  reg [`MKB_SBYTES_W-1:0] bytes_reg[0:TAGS-1];
  reg [6:0] start_reg[0:TAGS-1];
  reg [TAGS-1:0] zero_reg;
  reg [TAGS-1:0] expired;
  reg [TAGS-1:0] flush_due_reg;
  reg [TAGS-1:0] clear_reg;
  reg [TAGS-1:0] data_given_reg;
  reg [TAGS-1:0] succ_valid_reg;
  reg [IDX_W-1:0] succ_reg[0:TAGS-1];
  reg [AGE_W-1:0] age_reg[0:TAGS-1];
  reg [`MKB_STAMP_W-1:0] stamp_reg[0:TAGS-1];
  reg [QAGE_W-1:0] qage_reg[0:TAGS-1];
  reg [AGE_W-1:0] notag_age_reg;
  reg [3:0] notag_open_reg;
  reg notag_lossy_reg;

  // Completion stream framing per half
  reg in_tlp_reg;
  reg [`MKB_TAG_W-1:0] tlp_tag_reg;
  wire half0_busy = (in_tlp_reg || in_cs_valid[0]) && !in_ce_valid[0];
  wire half1_busy = (half0_busy || in_cs_valid[1]) && !in_ce_valid[1];
  wire [`MKB_TAG_W-1:0] cs_tag0 = in_cs_hdr[`MKB_H_CTAG];
  wire [`MKB_TAG_W-1:0] cs_tag1 = in_cs_hdr[`MKB_HDR_W+72+:8];
  wire [`MKB_TAG_W-1:0] end_tag0 = in_cs_valid[0] ? cs_tag0 : tlp_tag_reg;
  wire [`MKB_TAG_W-1:0] end_tag1 = in_cs_valid[1] ? cs_tag1 : (in_cs_valid[0] ? cs_tag0 : tlp_tag_reg);

  // Delay the framing to the commit stage of the completion lanes
  reg [1:0] tlp_delay_reg;
  reg [`MKB_TAG_W-1:0] tlp_tag_delay_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      tlp_delay_reg <= 2'b00;
      tlp_tag_delay_reg[0] <= '0;
      tlp_tag_delay_reg[1] <= '0;
    end else begin
      tlp_delay_reg <= {tlp_delay_reg[0], in_tlp_reg};
      tlp_tag_delay_reg[0] <= tlp_tag_reg;
      tlp_tag_delay_reg[1] <= tlp_tag_delay_reg[0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_tlp_reg  <= 1'b0;
      tlp_tag_reg <= '0;
    end else begin
      in_tlp_reg <= half1_busy;
      if (in_cs_valid[1]) tlp_tag_reg <= cs_tag1;
      else if (in_cs_valid[0]) tlp_tag_reg <= cs_tag0;
    end
  end

  // Keep the stream, the queue head and the emitter within their protocols
  integer k;
  always @* begin
    assume (!in_cs_valid[0] || !in_tlp_reg);
    assume (!in_ce_valid[0] || in_tlp_reg || in_cs_valid[0]);
    assume (!in_cs_valid[1] || !half0_busy);
    assume (!in_ce_valid[1] || half0_busy || in_cs_valid[1]);
    for (k = 0; k < 2; k = k + 1) begin
      if (in_cs_valid[k]) begin
        assume (in_cs_hdr[`MKB_HDR_W*k+24+:5] == `MKB_TYPE_CPL);
        assume (in_cs_hdr[`MKB_HDR_W*k+29+:3] == `MKB_FMT_3DW ||
                in_cs_hdr[`MKB_HDR_W*k+29+:3] == `MKB_FMT_3DW_D);
      end
    end

    // No completion crosses a down link, the link drops between TLPs, and a
    // side is never usable while its link is down
    if (in_egress_down) begin
      assume (in_cs_valid == 2'b00 && in_ce_valid == 2'b00);
      assume (in_dep_valid == 2'b00);
      assume (!in_egress_usable);
    end
    if (in_egress_down && !egress_down_reg) assume (!in_tlp_reg);

    // The side becomes usable again only after the flush and never in the cycle after a down, as
    // mkb_err makes it (its re-arm flag and its check assert_usable_not_flushing)
    if (flush_busy_prev_reg || egress_down_reg) assume (!in_egress_usable);

    // Departures of queued tags, lane 0 first
    assume (in_dep_valid != 2'b10);
    if (in_dep_valid[0]) begin
      assume (in_dep_tag[7:0] < TAGS && queued_reg[in_dep_tag[IDX_W-1:0]]);
    end
    if (in_dep_valid[1]) begin
      assume (in_dep_tag[15:8] < TAGS && queued_reg[in_dep_tag[8+:IDX_W]]);
      assume (in_dep_tag[15:8] != in_dep_tag[7:0]);
    end

    // Drops of cancelled tags at the head
    if (in_npdrop_valid) begin
      assume (in_npdrop_tag < TAGS && queued_reg[in_npdrop_tag[IDX_W-1:0]] &&
              cancel_vec[in_npdrop_tag[IDX_W-1:0]]);
      assume (!(in_dep_valid[0] && in_dep_tag[7:0] == in_npdrop_tag));
      assume (!(in_dep_valid[1] && in_dep_tag[15:8] == in_npdrop_tag));
    end

    // A slot is freed after its record, and not while it is the link to an
    // allocation still to come
    if (in_free_valid) begin
      assume (in_free_slot < TAGS && slot_busy_reg[in_free_slot[IDX_W-1:0]]);
      assume (!(chain_open_reg && chain_prev_reg == in_free_slot));
    end
  end

`ifdef MKB_PROVE_ANSWER
  // The emitter never stalls for more than two cycles in a row
  reg [1:0] stall_reg;
  always @(posedge clk) begin
    if (!rst_n) stall_reg <= 2'd0;
    else if (in_em_ready) stall_reg <= 2'd0;
    else if (stall_reg != 2'd3) stall_reg <= stall_reg + 1'b1;
  end
  always @* assume (in_em_ready || stall_reg < 2'd2);
`endif

  // A completion names one of the tracker's tags only with T9 and T8 clear,
  // because every sub-request leaves with an 8-bit tag. One with a set bit
  // or another requester ID is unexpected and leaves the entry as it was.
  function automatic for_tracker(input [`MKB_HDR_W-1:0] hdr);
    for_tracker = hdr[`MKB_H_TYPE] == `MKB_TYPE_CPL && !hdr[`MKB_H_T9] && !hdr[`MKB_H_T8] &&
        hdr[`MKB_H_CRID] == own_rid;
  endfunction

  // Well-formed final completion of a whole sub-request in one half
  function automatic is_final(input [`MKB_HDR_W-1:0] hdr, input [IDX_W-1:0] t);
    reg [9:0] end_byte;
    reg [9:0] dws;
    begin
      end_byte = {3'd0, start_reg[t]} + bytes_reg[t][9:0];
      dws = {2'b00, end_byte[9:2]} + {9'd0, end_byte[1:0] != 2'b00} - {5'd0, start_reg[t][6:2]};
      is_final = for_tracker(hdr) && hdr[`MKB_H_FMT] == `MKB_FMT_3DW_D &&
          hdr[`MKB_H_CSTATUS] == `MKB_CPL_SC && hdr[`MKB_H_BCNT] == bytes_reg[t][11:0] &&
          hdr[`MKB_H_LADDR] == start_reg[t] && hdr[`MKB_H_LEN] == dws && !zero_reg[t];
    end
  endfunction

  wire first_for_tracker = for_tracker(in_cs_hdr[`MKB_HDR_W-1:0]);

  wire [1:0] final_lane;
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_final
      wire [`MKB_HDR_W-1:0] hdr = in_cs_hdr[`MKB_HDR_W*lane+:`MKB_HDR_W];
      wire [`MKB_TAG_W-1:0] tag = hdr[`MKB_H_CTAG];
      assign final_lane[lane] = in_cs_valid[lane] && in_ce_valid[lane] && in_ce_ok[lane] &&
          tag < TAGS && owed_reg[tag[IDX_W-1:0]] && !exempt_reg[tag[IDX_W-1:0]] && sent_reg[tag[IDX_W-1:0]] &&
          !flushed_reg[tag[IDX_W-1:0]] && !partial_reg[tag[IDX_W-1:0]] && is_final(
          hdr, tag[IDX_W-1:0]
      ) && !(lane == 1 && in_cs_valid[0] && cs_tag0 == tag && first_for_tracker) &&
          qage_reg[tag[IDX_W-1:0]] >= DEP_GAP;
    end
  endgenerate

  // Carry each final completion to its verdict
  reg [VLAT-1:0] final_pipe_reg[0:1];
  reg [`MKB_TAG_W-1:0] final_tag_reg[0:1][0:VLAT-1];
  integer p;
  always @(posedge clk) begin
    if (!rst_n) begin
      final_pipe_reg[0] <= '0;
      final_pipe_reg[1] <= '0;
    end else begin
      final_pipe_reg[0]   <= {final_pipe_reg[0][VLAT-2:0], final_lane[0]};
      final_pipe_reg[1]   <= {final_pipe_reg[1][VLAT-2:0], final_lane[1]};
      final_tag_reg[0][0] <= cs_tag0;
      final_tag_reg[1][0] <= cs_tag1;
      for (p = 1; p < VLAT; p = p + 1) begin
        final_tag_reg[0][p] <= final_tag_reg[0][p-1];
        final_tag_reg[1][p] <= final_tag_reg[1][p-1];
      end
    end
  end

  wire [1:0] verdict_final = {final_pipe_reg[1][VLAT-1], final_pipe_reg[0][VLAT-1]};
  wire [`MKB_TAG_W-1:0] verdict_tag0 = final_tag_reg[0][VLAT-1];
  wire [`MKB_TAG_W-1:0] verdict_tag1 = final_tag_reg[1][VLAT-1];

  // Per-tag bookkeeping
  integer t;

  // A tag is past its timeout once more than timeout_ticks have passed since
  // its stamp
  always @* begin
    for (t = 0; t < TAGS; t = t + 1) begin
      expired[t] = now_stamp - stamp_reg[t] > timeout_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg      <= '0;
      sent_reg        <= '0;
      owed_reg        <= '0;
      exempt_reg      <= '0;
      slot_busy_reg   <= '0;
      touched_reg     <= '0;
      flushed_reg     <= '0;
      partial_reg     <= '0;
      won_data_reg    <= '0;
      won_fail_reg    <= '0;
      zero_reg        <= '0;
      flush_due_reg   <= '0;
      clear_reg       <= '0;
      data_given_reg  <= '0;
      succ_valid_reg  <= '0;
      notag_open_reg  <= '0;
      notag_lossy_reg <= 1'b0;
      notag_age_reg   <= '0;
      for (t = 0; t < TAGS; t = t + 1) begin
        age_reg[t]  <= '0;
        qage_reg[t] <= '0;
      end
    end else begin
      for (t = 0; t < TAGS; t = t + 1) begin
        if (owed_reg[t] && !exempt_reg[t] && (expired[t] || flush_due_reg[t]) &&
            age_reg[t] != {AGE_W{1'b1}}) begin
          age_reg[t] <= age_reg[t] + 1'b1;
        end
        if (qage_reg[t] != {QAGE_W{1'b1}}) qage_reg[t] <= qage_reg[t] + 1'b1;
        if (in_egress_down) flushed_reg[t] <= 1'b1;
        if (in_egress_down && owed_reg[t]) flush_due_reg[t] <= 1'b1;
        if (ingress_window && owed_reg[t]) exempt_reg[t] <= 1'b1;
      end

      // Allocation
      if (tag_fire && alloc_tag < TAGS) begin
        queued_reg[alloc_tag[IDX_W-1:0]] <= 1'b1;
        sent_reg[alloc_tag[IDX_W-1:0]] <= 1'b0;
        owed_reg[alloc_tag[IDX_W-1:0]] <= 1'b1;
        exempt_reg[alloc_tag[IDX_W-1:0]]   <= ingress_window || chain_exempt_reg ||
            (chain_open_reg && (chain_abort_reg || abort_open));
        touched_reg[alloc_tag[IDX_W-1:0]] <= 1'b0;
        flushed_reg[alloc_tag[IDX_W-1:0]] <= in_egress_down || chain_down;
        partial_reg[alloc_tag[IDX_W-1:0]] <= 1'b0;
        won_data_reg[alloc_tag[IDX_W-1:0]] <= 1'b0;
        won_fail_reg[alloc_tag[IDX_W-1:0]] <= 1'b0;
        zero_reg[alloc_tag[IDX_W-1:0]] <= in_alloc_rec[`MKB_TA_ZERO];
        id_reg[alloc_tag[IDX_W-1:0]] <= alloc_id;
        pos_reg[alloc_tag[IDX_W-1:0]] <= chain_open_reg ? chain_pos_reg : '0;
        bytes_reg[alloc_tag[IDX_W-1:0]] <= sub_bytes;
        start_reg[alloc_tag[IDX_W-1:0]] <= in_alloc_rec[38:32];
        age_reg[alloc_tag[IDX_W-1:0]] <= '0;
        stamp_reg[alloc_tag[IDX_W-1:0]] <= stamp;
        flush_due_reg[alloc_tag[IDX_W-1:0]] <= in_egress_down || chain_down || flush_busy;
        clear_reg[alloc_tag[IDX_W-1:0]] <= !chain_open_reg ||
            (clear_reg[chain_prev_reg[IDX_W-1:0]] && data_given_reg[chain_prev_reg[IDX_W-1:0]]);
        data_given_reg[alloc_tag[IDX_W-1:0]] <= 1'b0;

        // Follow each read from tag to tag, and forget a link to a tag that
        // is handed out again
        for (t = 0; t < TAGS; t = t + 1) begin
          if (succ_reg[t] == alloc_tag[IDX_W-1:0]) succ_valid_reg[t] <= 1'b0;
        end
        succ_valid_reg[alloc_tag[IDX_W-1:0]] <= 1'b0;
        if (chain_open_reg) begin
          succ_valid_reg[chain_prev_reg[IDX_W-1:0]] <= 1'b1;
          succ_reg[chain_prev_reg[IDX_W-1:0]] <= alloc_tag[IDX_W-1:0];
        end
      end

      // Departure and drop
      if (in_dep_valid[0]) begin
        queued_reg[in_dep_tag[IDX_W-1:0]]  <= 1'b0;
        sent_reg[in_dep_tag[IDX_W-1:0]]    <= 1'b1;
        touched_reg[in_dep_tag[IDX_W-1:0]] <= 1'b0;
        flushed_reg[in_dep_tag[IDX_W-1:0]] <= !in_egress_usable;
        partial_reg[in_dep_tag[IDX_W-1:0]] <= 1'b0;
        qage_reg[in_dep_tag[IDX_W-1:0]]    <= '0;
      end
      if (in_dep_valid[1]) begin
        queued_reg[in_dep_tag[8+:IDX_W]]  <= 1'b0;
        sent_reg[in_dep_tag[8+:IDX_W]]    <= 1'b1;
        touched_reg[in_dep_tag[8+:IDX_W]] <= 1'b0;
        flushed_reg[in_dep_tag[8+:IDX_W]] <= !in_egress_usable;
        partial_reg[in_dep_tag[8+:IDX_W]] <= 1'b0;
        qage_reg[in_dep_tag[8+:IDX_W]]    <= '0;
      end
      if (in_npdrop_valid) queued_reg[in_npdrop_tag[IDX_W-1:0]] <= 1'b0;

      // A good end may have closed its tag
      if (in_ce_valid[0] && in_ce_ok[0] && end_tag0 < TAGS)
        touched_reg[end_tag0[IDX_W-1:0]] <= 1'b1;
      if (in_ce_valid[1] && in_ce_ok[1] && end_tag1 < TAGS)
        touched_reg[end_tag1[IDX_W-1:0]] <= 1'b1;

      // Any start may bring bytes for its tag
      if (in_cs_valid[0] && cs_tag0 < TAGS) partial_reg[cs_tag0[IDX_W-1:0]] <= 1'b1;
      if (in_cs_valid[1] && cs_tag1 < TAGS) partial_reg[cs_tag1[IDX_W-1:0]] <= 1'b1;

      // Verdicts of final completions decide the race with the timeout
      if (verdict_final[0]) begin
        if (cv_valid[0] && cv_accept[0]) won_data_reg[verdict_tag0[IDX_W-1:0]] <= 1'b1;
        else won_fail_reg[verdict_tag0[IDX_W-1:0]] <= 1'b1;
      end
      if (verdict_final[1]) begin
        if (cv_valid[1] && cv_accept[1]) won_data_reg[verdict_tag1[IDX_W-1:0]] <= 1'b1;
        else won_fail_reg[verdict_tag1[IDX_W-1:0]] <= 1'b1;
      end

      // Records and frees
      if (em_tagged && em_slot_in) begin
        owed_reg[em_index]       <= 1'b0;
        slot_busy_reg[em_index]  <= 1'b1;
        data_given_reg[em_index] <= em_kind == `MKB_EMK_DATA;
        if (em_kind == `MKB_EMK_DATA && clear_reg[em_index] && succ_valid_reg[em_index] &&
            !(tag_fire && alloc_tag == {5'd0, succ_reg[em_index]})) begin
          clear_reg[succ_reg[em_index]] <= 1'b1;
        end
      end
      if (em_abort) begin
        for (t = 0; t < TAGS; t = t + 1) begin
          if (owed_reg[t] && id_reg[t] == em_id && pos_reg[t] > pos_reg[em_index]) begin
            exempt_reg[t] <= 1'b1;
          end
        end
      end
      if (in_free_valid) slot_busy_reg[in_free_slot[IDX_W-1:0]] <= 1'b0;

      // Reads answered without tags
      if (alloc_fire && alloc_notag) begin
        // Saturate, so that a count left by lost answers never wraps to 0
        if (!(em_fire && em_noslot) && notag_open_reg != 4'hf) begin
          notag_open_reg <= notag_open_reg + 1'b1;
        end
        if (notag_open_reg == 4'd0) notag_age_reg <= '0;
      end else if (em_fire && em_noslot && notag_open_reg != 4'd0) begin
        notag_open_reg <= notag_open_reg - 1'b1;
        notag_age_reg  <= '0;
      end else if (notag_open_reg != 4'd0 && notag_age_reg != {AGE_W{1'b1}}) begin
        notag_age_reg <= notag_age_reg + 1'b1;
      end
      if (ingress_window && notag_open_reg != 4'd0) notag_lossy_reg <= 1'b1;
      if (notag_open_reg == 4'd0 && !(alloc_fire && alloc_notag)) notag_lossy_reg <= 1'b0;
    end
  end

`ifdef MKB_WALK_CASE
  // Replay the stale abort walk, step by step from reset. A read of eight
  // sub-requests times out while its tags 1 to 7 still wait in the queue.
  // The originator goes down for one cycle just as its failure record is
  // read, so tag 1 enters the abort queue. Tag 7 is dropped at the head and
  // handed to read B before the walker gets there, and read C gets it next.
  localparam [7:0] CASE_DOWN = 8'd30;
  localparam [7:0] CASE_READ_B = 8'd37;
  localparam [7:0] CASE_READ_C = 8'd45;
  localparam [`MKB_TAG_W-1:0] CASE_TAG = `MKB_TAG_W'd7;

  reg [7:0] case_step_reg;
  reg case_record_reg;
  reg [`MKB_TAG_W-1:0] case_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      case_step_reg   <= 8'd1;
      case_record_reg <= 1'b0;
    end else begin
      if (case_step_reg != 8'hff) case_step_reg <= case_step_reg + 1'b1;
      case_record_reg <= em_tagged;
    end
    case_slot_reg <= em_slot;
  end

  wire case_read_x = case_step_reg >= 8'd4 && case_step_reg <= 8'd25 && (case_step_reg - 8'd4) % 8'd3 == 8'd0;
  wire case_alloc = case_read_x || case_step_reg == CASE_READ_B || case_step_reg == CASE_READ_C;
  wire case_drop = case_step_reg == CASE_DOWN + 8'd2 || case_step_reg == CASE_READ_B + 8'd3;

  always @* begin
    if (rst_n) begin
      assume (in_timeout_ticks == `MKB_STAMP_W'd10 && in_quarantine_us == 32'd1 && !in_cpl_mode);
      assume (!in_egress_down && in_em_ready && !in_chain_drop);
      assume (in_ingress_down == (case_step_reg == CASE_DOWN));
      assume (in_alloc_valid == case_alloc);
      assume (!in_alloc_rec[`MKB_TA_NOTAG] && !in_alloc_rec[`MKB_TA_ZERO] && in_stamp_age == '0);
      assume (in_chain_len == (case_step_reg == 8'd4 ? CHAIN_W'(8) : CHAIN_W'(1)));
      assume (in_dep_valid == {1'b0, case_step_reg == 8'd5});
      assume (in_dep_tag[7:0] == '0);
      assume (in_npdrop_valid == case_drop && in_npdrop_tag == CASE_TAG);
      assume (in_free_valid == case_record_reg && in_free_slot == case_slot_reg);
    end
  end
`endif

  // Properties

  wire alloc_in = alloc_tag < TAGS;
  wire [IDX_W-1:0] alloc_index = alloc_tag[IDX_W-1:0];
  wire in_quarantine = sent_reg[alloc_index] && !touched_reg[alloc_index] &&
      !flushed_reg[alloc_index] && qage_reg[alloc_index] < QUARANTINE_CYCLES;

  wire [`MKB_OTAG_W-1:0] em_owner = id_reg[em_index];

  // Age of the oldest owed record
  reg [AGE_W-1:0] oldest;
  always @* begin
    oldest = '0;
    for (t = 0; t < TAGS; t = t + 1) begin
      if (owed_reg[t] && !exempt_reg[t] && age_reg[t] > oldest) oldest = age_reg[t];
    end
  end

`ifdef MKB_PROVE_ONCE
  // A record names a tag that owes one, for its own read
  once_slot :
  assert property (@(posedge clk) !(rst_n && em_tagged) || em_slot_in && owed_reg[em_index]);
  once_read :
  assert property (@(posedge clk) !(rst_n && em_tagged && em_slot_in) || em_id == em_owner);
  once_drop :
  assert property (@(posedge clk)
      !(rst_n && em_tagged && em_slot_in && em_kind == `MKB_EMK_DROP) || exempt_reg[em_index]);
  // No tag is handed out while it owes a record. In completer-abort mode a
  // tag behind an unanswered step of its read may become an orphan early, so
  // only a tag whose earlier steps all carried data is sure to owe a record.
  once_owed :
  assert property (@(posedge clk)
      !(rst_n && tag_fire && alloc_in) || !owed_reg[alloc_index] || exempt_reg[alloc_index] ||
      !(cpl_mode_reg || clear_reg[alloc_index]));
  once_notag :
  assert property (@(posedge clk)
      !(rst_n && em_fire && em_noslot) || notag_open_reg != 4'd0 || notag_lossy_reg);
`endif

`ifdef MKB_PROVE_REUSE
  // No tag is handed out while it is queued, holds its slot or is quarantined
  reuse_range :
  assert property (@(posedge clk) !(rst_n && tag_fire) || alloc_in);
  reuse_queued :
  assert property (@(posedge clk) !(rst_n && tag_fire && alloc_in) || !queued_reg[alloc_index]);
  reuse_slot :
  assert property (@(posedge clk) !(rst_n && tag_fire && alloc_in) || !slot_busy_reg[alloc_index]);
  reuse_link :
  assert property (@(posedge clk) !(rst_n && tag_fire && alloc_in) || !in_quarantine);
`endif

`ifdef MKB_REUSE_INDUCTION
  // Invariants that make the reuse proof inductive. They tie the tracker's
  // entry states, ready-tag FIFO, emitter records, sweep and framing to the
  // shadow state above. The RAM copies are left free, so a chain link may
  // name a tag past the table, and records for such tags are not checked.
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_ANSWERED = 4'd8;
  localparam [3:0] ST_QUARANTINED = 4'd10;

  function automatic is_pre(input [3:0] st);
    is_pre = st == 4'd1 || st == 4'd6 || st == 4'd11 || st == 4'd12 || st == 4'd13;
  endfunction

  function automatic is_post(input [3:0] st);
    is_post = st == 4'd2 || st == 4'd3 || st == 4'd4 || st == 4'd5 || st == 4'd7 || st == 4'd8 ||
        st == 4'd9 || st == 4'd10;
  endfunction

  function automatic is_answered(input [3:0] st);
    is_answered = st == 4'd8 || st == 4'd9 || st == 4'd12;
  endfunction

  function automatic is_closed(input [3:0] st);
    is_closed = st == 4'd3 || st == 4'd4 || st == 4'd8;
  endfunction

  wire [1:0] gen_now = u_tag.u_sweep.gen_reg;
  wire [2:0] ready_count = u_tag.ready_count_reg;
  wire [1:0] ready_head = u_tag.ready_head_reg;
  wire [2:0] em_count = u_tag.u_emit.em_count_reg;
  wire [1:0] em_head = u_tag.u_emit.em_head_reg;
  wire [TAGS-1:0] ready_bits = u_tag.queued_reg;

  // Count the tags in the ready FIFO
  reg [3:0] ready_bit_count;
  integer b;
  always @* begin
    ready_bit_count = '0;
    for (b = 0; b < TAGS; b = b + 1) ready_bit_count = ready_bit_count + {3'd0, ready_bits[b]};
  end

  inv_sweep :
  assert property (@(posedge clk)
      !rst_n || u_tag.u_sweep.us_count_reg == 32'd0 && u_tag.u_sweep.period_last_reg == 32'd0 &&
      u_tag.u_sweep.index_reg < TAGS);

  inv_ready_count :
  assert property (@(posedge clk) !rst_n || ready_count <= 3'd4 && {1'b0, ready_count} == ready_bit_count);
  inv_port_tag :
  assert property (@(posedge clk)
      !rst_n || ready_count == 3'd0 || u_tag.port_tag_reg == u_tag.ready_tag_reg[8*ready_head+:8]);

  // The output record of the emitter feed is the head it was loaded from
  reg [`MKB_EM_W-1:0] em_head_rec;
  always @* begin
    em_head_rec = u_tag.u_emit.em_fifo_reg[em_head];
    if (u_tag.u_emit.em_drop_reg[em_head]) em_head_rec[`MKB_EM_KIND] = `MKB_EMK_DROP;
    if (u_tag.u_emit.show_notag) em_head_rec = u_tag.u_emit.notag_rec_reg;
  end
  inv_em_out :
  assert property (@(posedge clk) !rst_n || !u_tag.m_em_valid || u_tag.m_em_rec == em_head_rec);
  // Rebuild the framing from the stages of the completion lanes
  function automatic frame_open(input open, input [1:0] starts, input [1:0] ends);
    reg half0;
    begin
      half0 = (open || starts[0]) && !ends[0];
      frame_open = (half0 || starts[1]) && !ends[1];
    end
  endfunction

  wire [`MKB_TAG_W-1:0] tlp_tag_delayed = tlp_tag_delay_reg[1];
  wire [`MKB_TAG_W-1:0] tlp_tag_delayed_once = tlp_tag_delay_reg[0];
  wire [2*`MKB_HDR_W-1:0] p1_hdr = u_tag.u_lanes.p1_hdr;
  wire [2*`MKB_HDR_W-1:0] p2_hdr = u_tag.u_lanes.p2_hdr;
  wire [1:0] p1_starts = u_tag.u_lanes.p1_cs_valid;
  wire [1:0] p2_starts = u_tag.u_lanes.p2_cs_valid;
  wire [`MKB_TAG_W-1:0] p1_last_tag = p1_starts[1] ? p1_hdr[`MKB_HDR_W+72+:8] :
      p1_starts[0] ? p1_hdr[72+:8] : tlp_tag_delayed_once;
  wire [`MKB_TAG_W-1:0] p2_last_tag = p2_starts[1] ? p2_hdr[`MKB_HDR_W+72+:8] :
      p2_starts[0] ? p2_hdr[72+:8] : tlp_tag_delayed;
  // Every end that may commit has marked its tag
  wire [1:0] p1_ends = u_tag.u_lanes.p1_ce_valid & u_tag.u_lanes.p1_ce_ok;
  wire [`MKB_TAG_W-1:0] p1_end_tag0 = p1_starts[0] ? p1_hdr[72+:8] : tlp_tag_delayed_once;
  wire [`MKB_TAG_W-1:0] p1_end_tag1 = p1_starts[1] ? p1_hdr[`MKB_HDR_W+72+:8] : p1_end_tag0;
  wire [`MKB_TAG_W-1:0] commit_tag0 = u_tag.u_lanes.e0_tag;
  wire [`MKB_TAG_W-1:0] commit_tag1 = u_tag.u_lanes.e1_tag;
  wire [TAGS-1:0] dep_pending_vec;
  wire [TAGS-1:0] pre_vec;

  function automatic end_marked(input valid, input [`MKB_TAG_W-1:0] tag, input [TAGS-1:0] touched,
                                input [TAGS-1:0] pre, input [TAGS-1:0] dep_pending);
    end_marked = !valid || tag >= TAGS || touched[tag[IDX_W-1:0]] ||
        pre[tag[IDX_W-1:0]] && !dep_pending[tag[IDX_W-1:0]];
  endfunction

  inv_touched :
  assert property (@(posedge clk) !rst_n || end_marked(
      p1_ends[0], p1_end_tag0, touched_reg, pre_vec, dep_pending_vec
  ) && end_marked(
      p1_ends[1], p1_end_tag1, touched_reg, pre_vec, dep_pending_vec
  ) && end_marked(
      u_tag.u_lanes.e0_commit, commit_tag0, touched_reg, '0, '0
  ) && end_marked(
      u_tag.u_lanes.e1_commit, commit_tag1, touched_reg, '0, '0
  ));

  inv_stages :
  assert property (@(posedge clk) !rst_n || in_tlp_reg == frame_open(
      tlp_delay_reg[0], p1_starts, u_tag.u_lanes.p1_ce_valid
  ) && tlp_delay_reg[0] == frame_open(
      tlp_delay_reg[1], p2_starts, u_tag.u_lanes.p2_ce_valid
  ) && tlp_tag_reg == p1_last_tag && tlp_tag_delayed_once == p2_last_tag);
  inv_framing :
  assert property (@(posedge clk)
      !rst_n || u_tag.u_lanes.ctx_valid_reg == tlp_delay_reg[1] &&
      (!tlp_delay_reg[1] || u_tag.u_lanes.ctx_tag_reg == tlp_tag_delayed));

  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_fifo_inv
      wire [1:0] ready_pos = ready_head + slot;
      wire [`MKB_TAG_W-1:0] ready_tag = u_tag.ready_tag_reg[8*ready_pos+:8];
      wire [1:0] em_pos = em_head + slot;
      wire [`MKB_TAG_W-1:0] record_slot = u_tag.u_emit.em_fifo_reg[em_pos][`MKB_EM_SLOT];

      inv_ready :
      assert property (@(posedge clk)
          !rst_n || slot >= ready_count || ready_tag < TAGS && ready_bits[ready_tag[IDX_W-1:0]]);
      inv_record :
      assert property (@(posedge clk)
          !rst_n || slot >= em_count || record_slot >= TAGS ||
          is_answered(
          u_tag.state_reg[4*record_slot[IDX_W-1:0]+:4]
      ));
    end
  endgenerate

  // The ready FIFO holds each tag at most once
  wire [`MKB_TAG_W-1:0] ready_tag0 = u_tag.ready_tag_reg[8*ready_head+:8];
  wire [`MKB_TAG_W-1:0] ready_tag1 = u_tag.ready_tag_reg[{ready_head + 2'd1, 3'b000}+:8];
  wire [`MKB_TAG_W-1:0] ready_tag2 = u_tag.ready_tag_reg[{ready_head + 2'd2, 3'b000}+:8];
  wire [`MKB_TAG_W-1:0] ready_tag3 = u_tag.ready_tag_reg[{ready_head + 2'd3, 3'b000}+:8];
  inv_ready_once :
  assert property (@(posedge clk)
      !rst_n || (ready_count < 3'd2 || ready_tag0 != ready_tag1) &&
      (ready_count < 3'd3 || ready_tag0 != ready_tag2 && ready_tag1 != ready_tag2) &&
      (ready_count < 3'd4 || ready_tag0 != ready_tag3 && ready_tag1 != ready_tag3 &&
       ready_tag2 != ready_tag3));

  // The sweep reads the state and generation one cycle ahead of its visit
  wire [`MKB_TAG_W-1:0] sweep_tag = u_tag.u_sweep.read_tag_reg;
  wire [3:0] sweep_state = u_tag.state_reg[4*sweep_tag[IDX_W-1:0]+:4];
  wire [1:0] sweep_gen = u_tag.gen_reg[2*sweep_tag[IDX_W-1:0]+:2];
  // The sweep pipeline holds entries read in reset for two cycles after it
  reg [1:0] settle_reg;
  always @(posedge clk) begin
    if (!rst_n) settle_reg <= 2'd0;
    else if (settle_reg != 2'd3) settle_reg <= settle_reg + 1'b1;
  end
  wire read_settled = settle_reg != 2'd0;

  // No tag can be handed out before the free search has run after reset
  inv_fresh :
  assert property (@(posedge clk)
      !rst_n || settle_reg == 2'd3 || u_tag.state_reg == '0 && sent_reg == '0 && queued_reg == '0 &&
      ready_count == 3'd0 && (settle_reg[1] || !u_tag.u_free_search.stage_valid_reg) &&
      (read_settled || u_tag.u_free_search.block_any_reg == '0));
  wire visit_settled = settle_reg[1];

  wire [IDX_W-1:0] sweep_index = u_tag.u_sweep.index_reg[IDX_W-1:0];
  wire [`MKB_TAG_W-1:0] visit_tag = u_tag.visit_tag;
  inv_sweep_order :
  assert property (@(posedge clk)
      !rst_n || (visit_settled || sweep_index == IDX_W'(0) - IDX_W'(settle_reg)) &&
      (!read_settled || sweep_tag < TAGS && sweep_tag[IDX_W-1:0] == sweep_index + 1'b1) &&
      (!visit_settled || visit_tag < TAGS && visit_tag[IDX_W-1:0] == sweep_index + 2'd2));
  // A flush in the cycle of the read may have freed the entry since
  reg flush_prev_reg;
  always @(posedge clk) flush_prev_reg <= u_tag.pass_start;
  inv_sweep_read :
  assert property (@(posedge clk)
      !rst_n || !read_settled || !u_tag.u_sweep.read_quar_reg || sweep_tag < TAGS &&
      (sweep_state == ST_QUARANTINED && u_tag.quar_seen_reg[sweep_tag[IDX_W-1:0]] &&
       sweep_gen == u_tag.u_sweep.read_gen_reg || sweep_state == ST_IDLE && flush_prev_reg));

  // Place the flush pass two cycles after the down, because the receive port is tied idle. No
  // departure in the wait is usable and no allocation in it can come from a new chain.
  inv_flush_wait :
  assert property (@(posedge clk)
      !rst_n || !u_tag.rx_busy_reg && u_tag.egress_down_reg == egress_down_reg &&
      (!u_tag.drained_reg || u_tag.flush_wait_reg && flush_busy_prev_reg) &&
      (!u_tag.flush_wait_reg || u_tag.flush_busy_reg && (u_tag.drained_reg || egress_down_reg)));
  inv_flush_chain :
  assert property (@(posedge clk) !rst_n || !u_tag.flush_mode || !chain_open_reg || chain_down);

  inv_em_count :
  assert property (@(posedge clk)
      !rst_n || {1'b0, em_count} + {3'd0, u_tag.u_emit.read_valid_reg} <= 4'd4);

  wire [`MKB_EM_W-1:0] notag_record = u_tag.u_emit.notag_rec_reg;
  inv_notag :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.notag_valid_reg || notag_record[`MKB_EM_NOSLOT]);

  wire [`MKB_TAG_W-1:0] read_slot = u_tag.u_emit.read_tag_reg;
  inv_read :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.read_valid_reg || read_slot >= TAGS ||
      is_answered(
      u_tag.state_reg[4*read_slot[IDX_W-1:0]+:4]
  ));

  // Count the records of each tag still inside the tracker
  reg [2:0] record_count[0:TAGS-1];
  integer r;
  always @* begin
    for (b = 0; b < TAGS; b = b + 1) begin
      record_count[b] = {2'd0, u_tag.u_emit.read_valid_reg && read_slot == b};
    end
    for (r = 0; r < 4; r = r + 1) begin
      for (b = 0; b < TAGS; b = b + 1) begin
        if (r < em_count && u_tag.u_emit.em_fifo_reg[em_head+r[1:0]][`MKB_EM_SLOT] == b) begin
          record_count[b] = record_count[b] + 3'd1;
        end
      end
    end
  end

  genvar tag;
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag_inv
      wire [3:0] st = u_tag.state_reg[4*tag+:4];
      wire [2:0] records = record_count[tag];
      wire tracker_flushed = u_tag.flushed_reg[tag];
      wire [1:0] gen_age = gen_now - u_tag.gen_reg[2*tag+:2];
      wire dep_pending = u_tag.dep_valid_reg[0] && u_tag.dep_tag_reg[7:0] == tag ||
          u_tag.dep_valid_reg[1] && u_tag.dep_tag_reg[15:8] == tag;
      wire [QAGE_W-1:0] qage = qage_reg[tag];
      wire live = sent_reg[tag] && !touched_reg[tag] && !flushed_reg[tag] && qage < QUARANTINE_CYCLES;
      assign dep_pending_vec[tag] = dep_pending;
      assign pre_vec[tag] = is_pre(st);

      inv_state :
      assert property (@(posedge clk) !rst_n || st <= 4'd13);
      inv_cancel :
      assert property (@(posedge clk)
          !rst_n || u_tag.cancel_reg[tag] == (st == 4'd6 || st == 4'd11 || st == 4'd12 || st == 4'd13));
      inv_idle :
      assert property (@(posedge clk)
          !rst_n || st != ST_IDLE || !queued_reg[tag] && !slot_busy_reg[tag] && !live);
      inv_ready_idle :
      assert property (@(posedge clk) !rst_n || !ready_bits[tag] || st == ST_IDLE);
      inv_queued :
      assert property (@(posedge clk) !rst_n || !queued_reg[tag] || is_pre(st));
      inv_unsent :
      assert property (@(posedge clk) !rst_n || !is_pre(st) || !sent_reg[tag] || dep_pending);
      inv_slot :
      assert property (@(posedge clk) !rst_n || !slot_busy_reg[tag] || is_answered(st));
      inv_records :
      assert property (@(posedge clk) !rst_n || records == 3'd0 || records == 3'd1 && !slot_busy_reg[tag]);
      inv_closed :
      assert property (@(posedge clk) !rst_n || !is_closed(st) || !live);
      inv_flushed_post :
      assert property (@(posedge clk) !rst_n || !(tracker_flushed && is_post(st)) || !live);
      inv_flushed_state :
      assert property (@(posedge clk)
          !rst_n || !tracker_flushed || !(st == 4'd1 || st == 4'd2 || st == 4'd5 || st == 4'd7 ||
                                          st == 4'd9 || st == 4'd10 || st == 4'd13));
      // The flush frees a sent entry without quarantine, so no entry it meets
      // may still take a completion
      inv_down_flushed :
      assert property (@(posedge clk) !rst_n || !u_tag.flush_mode || flushed_reg[tag]);
      inv_dep_usable :
      assert property (@(posedge clk) !rst_n || !dep_pending || flushed_reg[tag] == !u_tag.dep_usable_reg);
      inv_visit :
      assert property (@(posedge clk)
          !rst_n || !visit_settled || !(u_tag.visit_valid && u_tag.visit_over && u_tag.visit_tag == tag) ||
          !live);
      inv_quarantine :
      assert property (@(posedge clk)
          !rst_n || st != ST_QUARANTINED || !live || !u_tag.quar_seen_reg[tag] || gen_age == 2'd0 ||
          gen_age == 2'd1 && qage > QAGE_W'(u_tag.u_sweep.prescale_reg));
    end
  endgenerate
`endif

`ifdef MKB_ONCE_INDUCTION
  // Invariants that make the once proof inductive in all-ones mode, together
  // with those of the reuse proof. The abort walker stays idle in that mode.
  function automatic owes_record(input [3:0] st);
    owes_record = st == 4'd1 || st == 4'd2 || st == 4'd3 || st == 4'd4 || st == 4'd7 || st == 4'd11;
  endfunction

  function automatic gives_none(input [3:0] st);
    gives_none = st == 4'd0 || st == 4'd5 || st == 4'd6 || st == 4'd10 || st == 4'd13;
  endfunction

  wire [TAGS-1:0] owes_nothing = ~owed_reg | exempt_reg;
  wire [`MKB_EM_W-1:0] read_record = u_tag.u_emit.read_rec;
  wire [IDX_W-1:0] read_index = read_slot[IDX_W-1:0];
  wire [`MKB_OTAG_W-1:0] read_owner = id_reg[read_index];
  wire [1:0] prev_hand = u_tag.hand_reg[2*chain_prev_reg[IDX_W-1:0]+:2];

  // Settings, link events and the open chain
`ifdef MKB_ALL_ONES
  once_inv_mode :
  assert property (@(posedge clk) !rst_n || in_cpl_mode == cpl_mode_reg && cpl_mode_reg);
`else
  once_inv_mode :
  assert property (@(posedge clk) !rst_n || in_cpl_mode == cpl_mode_reg && !cpl_mode_reg);
`endif
  once_inv_link_events :
  assert property (@(posedge clk)
      !rst_n || u_tag.ingress_down_reg == ingress_recent_reg[0] && u_tag.egress_down_reg == egress_down_reg);
`ifdef MKB_ALL_ONES
  once_inv_walk_off :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.walk_valid_reg && u_tag.u_emit.abort_count_reg == 3'd0);
`endif
  once_inv_chain :
  assert property (@(posedge clk)
      !rst_n || !chain_open_reg || chain_prev_reg < TAGS &&
      (chain_exempt_reg || ingress_recent_reg != 2'b00 ||
       !u_tag.drop_reg[chain_prev_reg[IDX_W-1:0]] && (prev_hand != 2'd2 || !cpl_mode_reg &&
       !(clear_reg[chain_prev_reg[IDX_W-1:0]] && data_given_reg[chain_prev_reg[IDX_W-1:0]]))));

  // Records on their way to the emitter port
  once_inv_notag :
  assert property (@(posedge clk) !rst_n || !u_tag.u_emit.notag_valid_reg || notag_open_reg != 4'd0);
  once_inv_read :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.read_valid_reg || read_slot < TAGS && owed_reg[read_index] &&
      read_record[`MKB_EM_OTAG] == read_owner);
  once_inv_free :
  assert property (@(posedge clk)
      !rst_n || !u_tag.free_valid_reg || u_tag.free_tag_reg < TAGS &&
      !owed_reg[u_tag.free_tag_reg[IDX_W-1:0]]);

  // Chain links name tags of the table
  once_inv_follow :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.follow_valid_reg || u_tag.u_emit.follow_tag_reg < TAGS);
  once_inv_read_link :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.read_valid_reg || read_slot >= TAGS || !u_tag.next_valid_reg[read_index] ||
      u_tag.u_emit.link_rdata < TAGS);

  genvar entry;
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_once_fifo
      wire [1:0] em_pos = em_head + entry;
      wire [`MKB_EM_W-1:0] record = u_tag.u_emit.em_fifo_reg[em_pos];
      wire [`MKB_TAG_W-1:0] slot = record[`MKB_EM_SLOT];
      wire [`MKB_OTAG_W-1:0] owner = id_reg[slot[IDX_W-1:0]];
      wire dropped = record[`MKB_EM_KIND] == `MKB_EMK_DROP || u_tag.u_emit.em_drop_reg[em_pos];

      once_inv_record :
      assert property (@(posedge clk)
          !rst_n || entry >= em_count || slot < TAGS && !record[`MKB_EM_NOSLOT] &&
          owed_reg[slot[IDX_W-1:0]] && record[`MKB_EM_OTAG] == owner &&
          (!dropped || exempt_reg[slot[IDX_W-1:0]]));
    end

    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_once_tag
      wire [3:0] st = u_tag.state_reg[4*tag+:4];
      wire [2:0] records = record_count[tag];
      wire [`MKB_OTAG_W-1:0] owner = id_reg[tag];
      // Bits 49 to 40 of the context word hold the read's tag
      wire [65:0] stored = u_tag.u_emit.u_static.u_plain.mem[tag];
      wire [`MKB_TAG_W-1:0] link = u_tag.u_emit.u_link.u_plain.mem[tag];

      once_inv_owes :
      assert property (@(posedge clk) !rst_n || !owes_record(st) || owed_reg[tag]);
      once_inv_answered :
      assert property (@(posedge clk) !rst_n || !is_answered(st) || owed_reg[tag] == (records != 3'd0));
      once_inv_none :
      assert property (@(posedge clk)
          !rst_n || !gives_none(st) || owes_nothing[tag] || !cpl_mode_reg && !clear_reg[tag]);
      once_inv_drop :
      assert property (@(posedge clk) !rst_n || !u_tag.drop_reg[tag] || owes_nothing[tag]);
      once_inv_slot :
      assert property (@(posedge clk) !rst_n || !slot_busy_reg[tag] || !owed_reg[tag]);
      once_inv_link :
      assert property (@(posedge clk) !rst_n || !u_tag.next_valid_reg[tag] || link < TAGS);
      once_inv_static :
      assert property (@(posedge clk) !rst_n || !owed_reg[tag] || stored[49:40] == owner);
    end
  endgenerate

`ifndef MKB_ALL_ONES
  // Invariants of the abort walker in completer-abort mode. A walk reaches
  // only unanswered tags behind a failure of their read, and the chain links
  // of every unanswered tag lead to such tags.
  function automatic walkable(input [`MKB_TAG_W-1:0] t, input [4*TAGS-1:0] states,
                              input [TAGS-1:0] heads, input [TAGS-1:0] drops, input [TAGS-1:0] free_of,
                              input [TAGS-1:0] clear);
    walkable = t < TAGS && owes_record(states[4*t[IDX_W-1:0]+:4]) && !heads[t[IDX_W-1:0]] &&
        !drops[t[IDX_W-1:0]] && (free_of[t[IDX_W-1:0]] || !clear[t[IDX_W-1:0]]);
  endfunction

  // Flatten the link copies and the successors for indexing by tag
  wire [`MKB_TAG_W*TAGS-1:0] walk_links;
  wire [`MKB_TAG_W*TAGS-1:0] read_links;
  wire [IDX_W*TAGS-1:0] successors;

  for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_flat
    assign walk_links[`MKB_TAG_W*tag+:`MKB_TAG_W] = u_tag.u_emit.u_walk_link.u_plain.mem[tag];
    assign read_links[`MKB_TAG_W*tag+:`MKB_TAG_W] = u_tag.u_emit.u_link.u_plain.mem[tag];
    assign successors[IDX_W*tag+:IDX_W] = succ_reg[tag];
  end

  wire [2:0] abort_count = u_tag.u_emit.abort_count_reg;
  wire [1:0] abort_head = u_tag.u_emit.abort_head_reg;
  wire walk_on = u_tag.u_emit.walk_valid_reg;
  wire [`MKB_TAG_W-1:0] walk_at = u_tag.u_emit.walk_tag_reg;

  // Clear the walks around an originator link-down
  abort_inv_down :
  assert property (@(posedge clk) !rst_n || ingress_recent_reg == 2'b00 || abort_count == 3'd0 && !walk_on);
  abort_inv_count :
  assert property (@(posedge clk)
      !rst_n || {1'b0, abort_count} + {3'd0, u_tag.u_emit.read_valid_reg} <= 4'd4);
  abort_inv_walk :
  assert property (@(posedge clk)
      !rst_n || !walk_on || walkable(
      walk_at, u_tag.state_reg, u_tag.head_reg, u_tag.drop_reg, owes_nothing, clear_reg
  ));
  abort_inv_walk_link :
  assert property (@(posedge clk)
      !rst_n || !walk_on || walk_at >= TAGS || !u_tag.next_valid_reg[walk_at[IDX_W-1:0]] ||
      u_tag.u_emit.walk_rdata == walk_links[`MKB_TAG_W*walk_at[IDX_W-1:0]+:`MKB_TAG_W]);
  abort_inv_read_link :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.read_valid_reg || read_slot >= TAGS || !u_tag.next_valid_reg[read_index] ||
      u_tag.u_emit.link_rdata == read_links[`MKB_TAG_W*read_index+:`MKB_TAG_W]);

  for (entry = 0; entry < 4; entry = entry + 1) begin : g_abort_fifo
    wire [`MKB_TAG_W-1:0] queued_walk = u_tag.u_emit.abort_fifo_reg[abort_head+entry];
    abort_inv_queue :
    assert property (@(posedge clk)
        !rst_n || entry >= abort_count || walkable(
        queued_walk, u_tag.state_reg, u_tag.head_reg, u_tag.drop_reg, owes_nothing, clear_reg
    ));
  end

  wire [TAGS-1:0] chain_live;
  wire [4:0] root_on;
  wire [`MKB_TAG_W*5-1:0] roots;

  // Name the walks that are queued or in progress
  for (entry = 0; entry < 4; entry = entry + 1) begin : g_root
    assign root_on[entry] = entry < abort_count;
    assign roots[`MKB_TAG_W*entry+:`MKB_TAG_W] = u_tag.u_emit.abort_fifo_reg[abort_head+entry];
  end
  assign root_on[4] = walk_on;
  assign roots[`MKB_TAG_W*4+:`MKB_TAG_W] = walk_at;

  // Find the tags whose data record is still inside the tracker
  reg [TAGS-1:0] data_pending;
  integer pend;
  always @* begin
    data_pending = '0;
    if (u_tag.u_emit.read_valid_reg && read_slot < TAGS && u_tag.u_emit.read_kind == `MKB_EMK_DATA) begin
      data_pending[read_index] = 1'b1;
    end
    for (pend = 0; pend < 4; pend = pend + 1) begin
      if (pend < em_count && u_tag.u_emit.em_fifo_reg[em_head+pend[1:0]][`MKB_EM_SLOT] < TAGS &&
          u_tag.u_emit.em_fifo_reg[em_head+pend[1:0]][`MKB_EM_KIND] == `MKB_EMK_DATA &&
          !u_tag.u_emit.em_drop_reg[em_head+pend[1:0]]) begin
        data_pending[u_tag.u_emit.em_fifo_reg[em_head+pend[1:0]][IDX_W-1:0]] = 1'b1;
      end
    end
  end

  abort_inv_read_head :
  assert property (@(posedge clk)
      !rst_n || !u_tag.u_emit.read_valid_reg || read_slot >= TAGS || u_tag.head_reg[read_index] ||
      u_tag.drop_reg[read_index]);

  for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_abort_tag
    wire [3:0] st = u_tag.state_reg[4*tag+:4];
    wire reading = u_tag.u_emit.read_valid_reg && read_slot == tag;
    wire linked = u_tag.next_valid_reg[tag] && !u_tag.last_reg[tag];
    wire [`MKB_TAG_W-1:0] next = walk_links[`MKB_TAG_W*tag+:`MKB_TAG_W];
    wire [`MKB_TAG_W-1:0] next_copy = read_links[`MKB_TAG_W*tag+:`MKB_TAG_W];
    wire [IDX_W-1:0] succ = succ_reg[tag];
    // A link made in the down cycle may name a cancelled tag, but no walk is
    // queued until the entries are marked for a drop
    assign chain_live[tag] = (owes_record(st) || reading) && !u_tag.drop_reg[tag] && linked &&
        ingress_recent_reg == 2'b00;

    // Link the chain of an unanswered tag to its own read
    abort_inv_chain :
    assert property (@(posedge clk)
        !rst_n || !chain_live[tag] || next == next_copy && next < TAGS && succ_valid_reg[tag] &&
        next[IDX_W-1:0] == succ && walkable(
        next, u_tag.state_reg, u_tag.head_reg, u_tag.drop_reg, owes_nothing, clear_reg
    ));
    abort_inv_given :
    assert property (@(posedge clk) !rst_n || !owes_record(st) || !data_given_reg[tag]);
    abort_inv_hand :
    assert property (@(posedge clk)
        !rst_n || !(data_given_reg[tag] || data_pending[tag]) || u_tag.drop_reg[tag] ||
        u_tag.hand_reg[2*tag+:2] != 2'd2);
    // A step that ends its read without a record follows no data record
    abort_inv_dead :
    assert property (@(posedge clk)
        !rst_n || !succ_valid_reg[tag] || owes_nothing[succ] ||
        !gives_none(u_tag.state_reg[4*succ+:4]) ||
        !data_given_reg[tag] && !data_pending[tag] && !owes_record(st));
    abort_inv_hand_none :
    assert property (@(posedge clk)
        !rst_n || !owes_record(st) || u_tag.drop_reg[tag] || u_tag.hand_reg[2*tag+:2] == 2'd0);

    // The step ahead of a walk was answered without data
    for (entry = 0; entry < 5; entry = entry + 1) begin : g_root_prev
      abort_inv_before :
      assert property (@(posedge clk)
          !rst_n || !root_on[entry] || !succ_valid_reg[tag] ||
          {5'd0, succ} != roots[`MKB_TAG_W*entry+:`MKB_TAG_W] ||
          !data_given_reg[tag] && !owes_record(st) && !data_pending[tag]);
    end

    // Keep the links of live chains apart and off the walks
    for (entry = 0; entry < TAGS; entry = entry + 1) begin : g_pair
      if (entry > tag) begin : g_after
        abort_inv_apart :
        assert property (@(posedge clk)
            !rst_n || !(chain_live[tag] && chain_live[entry]) ||
            next != walk_links[`MKB_TAG_W*entry+:`MKB_TAG_W]);
        abort_inv_one_before :
        assert property (@(posedge clk)
            !rst_n || !(succ_valid_reg[tag] && succ_valid_reg[entry]) ||
            succ != successors[IDX_W*entry+:IDX_W]);
      end
    end
    for (entry = 0; entry < 5; entry = entry + 1) begin : g_root_link
      abort_inv_root :
      assert property (@(posedge clk)
          !rst_n || !(chain_live[tag] && root_on[entry]) || next != roots[`MKB_TAG_W*entry+:`MKB_TAG_W]);
    end
  end

  // Keep the walks on distinct tags
  for (tag = 0; tag < 5; tag = tag + 1) begin : g_root_pair
    for (entry = 0; entry < 5; entry = entry + 1) begin : g_other
      if (entry > tag) begin : g_after
        abort_inv_distinct :
        assert property (@(posedge clk)
            !rst_n || !(root_on[tag] && root_on[entry]) ||
            roots[`MKB_TAG_W*tag+:`MKB_TAG_W] != roots[`MKB_TAG_W*entry+:`MKB_TAG_W]);
      end
    end
  end
`endif
`endif

`ifdef MKB_PROVE_CHAIN
  // Find the state that each allocation of a chain open at a peer link-down
  // got, one cycle later. A chain of an originator that went down is left
  // out, because its allocations are cancelled by the originator rule.
  wire chain_kept = chain_down && !chain_exempt_reg && ingress_recent_reg == 2'b00;
  reg down_alloc_reg;
  reg [IDX_W-1:0] down_index_reg;
  always @(posedge clk) begin
    if (!rst_n) down_alloc_reg <= 1'b0;
    else down_alloc_reg <= tag_fire && alloc_in && chain_kept;
    down_index_reg <= alloc_index;
  end
  wire [3:0] down_state = u_tag.state_reg[4*down_index_reg+:4];

  // Such an allocation is cancelled, failed unless its read was aborted, and
  // flush_busy stays high until its chain has ended
  chain_failed :
  assert property (@(posedge clk)
      !rst_n || !down_alloc_reg || cancel_vec[down_index_reg] && (down_state == 4'd11 || down_state == 4'd6));
  chain_busy :
  assert property (@(posedge clk) !rst_n || !(egress_down_reg || chain_kept) || flush_busy);

  // Tie the tracker's chain to the splitter's
  chain_inv_down :
  assert property (@(posedge clk)
      !rst_n || u_tag.egress_down_reg == egress_down_reg && u_tag.ingress_down_reg == ingress_recent_reg[0]);
  chain_inv_window :
  assert property (@(posedge clk)
      !rst_n || ingress_recent_reg == 2'b00 || !u_tag.chain_open_reg && !u_tag.chain_flush_reg);
  chain_inv_open :
  assert property (@(posedge clk)
      !rst_n || chain_exempt_reg || ingress_recent_reg != 2'b00 || u_tag.chain_open_reg == chain_open_reg);
  chain_inv_flush :
  assert property (@(posedge clk)
      !rst_n || chain_exempt_reg || ingress_recent_reg != 2'b00 ||
      u_tag.chain_flush_reg == (chain_open_reg && chain_down_reg));
  chain_inv_flush_open :
  assert property (@(posedge clk) !rst_n || !u_tag.chain_flush_reg || u_tag.chain_open_reg);
`endif

`ifdef MKB_PROVE_RACE
  // Check in the cycle itself rather than at the next edge, so that the last
  // step of the bounded run is checked too
  always @* begin
    if (rst_n) begin
      // The record of a tag follows the verdict of its final completion
      race_data :
      assert (!(em_tagged && em_slot_in && won_data_reg[em_index] && !exempt_reg[em_index]) ||
              em_kind == `MKB_EMK_DATA);
      race_fail :
      assert (!(em_tagged && em_slot_in && won_fail_reg[em_index]) || em_kind != `MKB_EMK_DATA);
      race_verdict : assert (!verdict_final[0] || cv_valid[0]);
    end
  end
`endif

`ifdef MKB_PROVE_ANSWER
  // Every owed record leaves within the bound after its timeout or the
  // link-down that flushes it
  answer_tag :
  assert property (@(posedge clk) !rst_n || oldest < BOUND);
  answer_notag :
  assert property (@(posedge clk) !rst_n || notag_open_reg == 4'd0 || notag_lossy_reg ||
      notag_age_reg < BOUND);
`endif

`ifdef MKB_REACH
  // Reach every case the properties above depend on, one point per run. Each
  // point is stated as an assertion that it never happens, and its run
  // expects that assertion to fail, because abc bmc3 finds such a trace far
  // sooner than smtbmc does in cover mode.
  reg [TAGS-1:0] used_reg;
  always @(posedge clk) begin
    if (!rst_n) used_reg <= '0;
    else if (tag_fire && alloc_in) used_reg[alloc_index] <= 1'b1;
  end

`ifdef MKB_REACH_REUSE
  reach_reuse :
  assert property (@(posedge clk) !(rst_n && tag_fire && alloc_in && used_reg[alloc_index]));
`endif
`ifdef MKB_REACH_DATA
  reach_data :
  assert property (@(posedge clk) !(rst_n && em_tagged && em_slot_in && won_data_reg[em_index]));
`endif
`ifdef MKB_REACH_FAIL
  reach_fail :
  assert property (@(posedge clk) !(rst_n && em_tagged && em_slot_in && em_kind == `MKB_EMK_FAIL));
`endif
`ifdef MKB_REACH_FLUSH
  reach_flush :
  assert property (@(posedge clk) !(rst_n && em_tagged && em_slot_in && flushed_reg[em_index]));
`endif
`ifdef MKB_REACH_DROP
  reach_drop :
  assert property (@(posedge clk) !(rst_n && em_tagged && em_slot_in && em_kind == `MKB_EMK_DROP));
`endif
`ifdef MKB_REACH_NOTAG
  reach_notag :
  assert property (@(posedge clk) !(rst_n && em_fire && em_noslot));
`endif
`ifdef MKB_REACH_RACE
  reach_race :
  assert property (@(posedge clk) !(rst_n && em_tagged && em_slot_in && won_fail_reg[em_index]));
`endif
`ifdef MKB_REACH_TIMEOUT
  reach_timeout :
  assert property (@(posedge clk) !(rst_n && em_tagged && em_slot_in && em_kind == `MKB_EMK_FAIL &&
      !flushed_reg[em_index] && expired[em_index]));
`endif
`ifdef MKB_REACH_CHAIN
  reach_chain :
  assert property (@(posedge clk) !(rst_n && tag_fire && chain_down && !egress_down_reg && !in_egress_down &&
      !chain_exempt_reg && !ingress_window));
`endif
`ifdef MKB_REACH_CANCEL
  reach_cancel :
  assert property (@(posedge clk) !(rst_n && in_npdrop_valid));
`endif
`endif

endmodule
