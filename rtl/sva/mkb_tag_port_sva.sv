// Markab-NTB completion tracker port checker

`include "mkb_defs.vh"

// The checker sees the tracker only at its ports and keeps its own state per
// tag, so it does not read every field of the records it watches.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_tag_port_sva #(
    parameter TAGS = `MKB_TAGS,
    parameter US_CYCLES = 400,
    parameter TICK_CYCLES = `MKB_TICK_CYCLES
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [ `MKB_FCFG_W-1:0] egress_fcfg,
    input logic                    cpl_mode,
    input logic                    ingress_down,
    input logic                    egress_down,
    input logic                    egress_usable,
    input logic [`MKB_STAMP_W-1:0] timeout_ticks,
    input logic [            31:0] quarantine_us,
    input logic [`MKB_STAMP_W-1:0] now_stamp,
    input logic                    s_alloc_valid,
    input logic                    s_alloc_ready,
    input logic [   `MKB_TA_W-1:0] s_alloc_rec,
    input logic [  `MKB_TAG_W-1:0] s_alloc_tag,
    input logic [             1:0] s_dep_valid,
    input logic [2*`MKB_TAG_W-1:0] s_dep_tag,
    input logic                    s_npdrop_valid,
    input logic [  `MKB_TAG_W-1:0] s_npdrop_tag,
    input logic [             1:0] s_cs_valid,
    input logic [2*`MKB_HDR_W-1:0] s_cs_hdr,
    input logic [             1:0] s_ce_valid,
    input logic [             1:0] s_ce_ok,
    input logic [             1:0] m_cv_valid,
    input logic [             1:0] m_cv_accept,
    input logic [2*`MKB_TAG_W-1:0] m_cv_slot,
    input logic                    m_em_valid,
    input logic                    m_em_ready,
    input logic [   `MKB_EM_W-1:0] m_em_rec,
    input logic [  `MKB_EVT_N-1:0] m_evt,
    input logic                    s_free_valid,
    input logic [  `MKB_TAG_W-1:0] s_free_slot
);

  localparam int VLAT = `MKB_TAG_VLAT;
  localparam int CYCLES_PER_US = US_CYCLES;

  // A real completion comes at least this many cycles after its departure,
  // because the departure report is recorded before any completion can
  // arrive. Earlier ones decide nothing here.
  localparam int DEP_GAP = 4;

  // A record is overdue this many ticks after the timeout and after its
  // allocation. The specification allows 2 us (6.25 ticks at the default
  // timebase), rounded up here with one tick to spare.
  localparam int LATE_TICKS = (2 * US_CYCLES + TICK_CYCLES - 1) / TICK_CYCLES + 1;
  localparam int LATE_CYCLES = LATE_TICKS * TICK_CYCLES;

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  wire on = reset_seen && rst_n;

  // Port events
  wire alloc_fire = s_alloc_valid && s_alloc_ready;
  wire alloc_notag = s_alloc_rec[`MKB_TA_NOTAG];
  wire tag_fire = alloc_fire && !alloc_notag;
  wire alloc_in = 32'(s_alloc_tag) < TAGS;
  wire [25:0] alloc_key = {s_alloc_rec[`MKB_TA_RID], s_alloc_rec[`MKB_TA_OTAG]};
  wire [`MKB_TAG_W-1:0] prev_tag = s_alloc_rec[`MKB_TA_PREV];
  wire prev_in = !s_alloc_rec[`MKB_TA_FIRST] && 32'(prev_tag) < TAGS;
  wire em_fire = m_em_valid && m_em_ready;
  wire em_noslot = m_em_rec[`MKB_EM_NOSLOT];
  wire em_tagged = em_fire && !em_noslot;
  wire [`MKB_TAG_W-1:0] em_slot = m_em_rec[`MKB_EM_SLOT];
  wire [`MKB_EMK_W-1:0] em_kind = m_em_rec[`MKB_EM_KIND];
  wire em_in = 32'(em_slot) < TAGS;
  wire [25:0] em_key = {m_em_rec[`MKB_EM_RID], m_em_rec[`MKB_EM_OTAG]};
  wire [15:0] own_rid = {egress_fcfg[`MKB_FC_BUS], egress_fcfg[`MKB_FC_DEV], 3'b000};
  wire [31:0] quarantine_cycles = CYCLES_PER_US * (quarantine_us == 32'd0 ? 32'd1 : quarantine_us);

  // Shadow state per tag
  logic [TAGS-1:0] queued;
  logic [TAGS-1:0] sent;
  logic [TAGS-1:0] owed;
  logic [TAGS-1:0] exempt;
  logic [TAGS-1:0] slot_busy;
  logic [TAGS-1:0] touched;
  logic [TAGS-1:0] flushed;
  logic [TAGS-1:0] partial;
  logic [TAGS-1:0] won_data;
  logic [TAGS-1:0] won_fail;
  logic [TAGS-1:0] has_next;
  logic [TAGS-1:0] zero;
  logic [TAGS-1:0] clear;
  logic [TAGS-1:0] data_given;
  logic [`MKB_TAG_W-1:0] next_tag[TAGS];
  logic [25:0] key[TAGS];
  logic [`MKB_STAMP_W-1:0] stamp[TAGS];
  logic [`MKB_SBYTES_W-1:0] sub_bytes[TAGS];
  logic [6:0] sub_start[TAGS];
  logic [31:0] link_age[TAGS];
  logic [31:0] owed_age[TAGS];
  logic [1:0] ingress_recent;
  logic [7:0] link_epoch;
  logic [7:0] read_epoch[TAGS];
  logic [TAGS-1:0] read_old;
  logic [31:0] chain[TAGS];
  logic [31:0] chain_count;
  logic [TAGS-1:0] chain_aborted;
  int notag_open;
  logic notag_lossy;

  wire ingress_window = ingress_down || ingress_recent != 2'b00;

  // A read belongs to the link on which its first sub-request was allocated.
  // Later sub-requests of a read of an earlier link are cancelled and owe no
  // record, however long after the down event they are allocated.
  wire [7:0] alloc_epoch = prev_in ? read_epoch[prev_tag] : link_epoch;
  wire alloc_old_link = ingress_window || alloc_epoch != link_epoch || (prev_in && read_old[prev_tag]);

  // Every read gets its own chain number at its first allocation, and each
  // later tag takes the number of its predecessor. Tags handed to another
  // read keep apart from an aborted chain even before its record is offered.
  wire abort_offer = m_em_valid && !em_noslot && em_in && !cpl_mode && em_kind == `MKB_EMK_FAIL;
  wire [31:0] alloc_chain = prev_in ? chain[prev_tag] : chain_count;
  wire alloc_aborted = prev_in &&
      (chain_aborted[prev_tag] || (abort_offer && chain[prev_tag] == chain[em_slot]));

  // Stream position of the completion in progress
  logic in_tlp;
  logic [`MKB_TAG_W-1:0] tlp_tag;
  wire [`MKB_TAG_W-1:0] cs_tag0 = s_cs_hdr[`MKB_H_CTAG];
  wire [`MKB_TAG_W-1:0] cs_tag1 = s_cs_hdr[`MKB_HDR_W+72+:8];
  wire [`MKB_TAG_W-1:0] end_tag0 = s_cs_valid[0] ? cs_tag0 : tlp_tag;
  wire [`MKB_TAG_W-1:0] end_tag1 = s_cs_valid[1] ? cs_tag1 : (s_cs_valid[0] ? cs_tag0 : tlp_tag);
  wire half0_busy = (in_tlp || s_cs_valid[0]) && !s_ce_valid[0];
  wire half1_busy = (half0_busy || s_cs_valid[1]) && !s_ce_valid[1];

  // A completion names a tracker tag only with T9 and T8 clear and the egress
  // function as requester, because every sub-request leaves with an 8-bit
  // tag. Any other one is unexpected and leaves the entry as it was.
  function automatic logic names_tag(input logic [`MKB_HDR_W-1:0] hdr);
    return hdr[`MKB_H_TYPE] == `MKB_TYPE_CPL && !hdr[`MKB_H_T9] && !hdr[`MKB_H_T8] &&
        hdr[`MKB_H_CRID] == own_rid;
  endfunction

  // Whole sub-request answered by one completion in one half
  function automatic logic is_final(input logic [`MKB_HDR_W-1:0] hdr);
    logic [`MKB_TAG_W-1:0] t;
    logic [9:0] end_byte;
    logic [9:0] dws;
    t = hdr[`MKB_H_CTAG];
    if (32'(t) >= TAGS || !names_tag(hdr)) return 1'b0;
    end_byte = {3'd0, sub_start[t]} + sub_bytes[t][9:0];
    dws = {2'b00, end_byte[9:2]} + {9'd0, end_byte[1:0] != 2'b00} - {5'd0, sub_start[t][6:2]};
    return owed[t] && !exempt[t] && sent[t] && !flushed[t] && !partial[t] && !zero[t] &&
        link_age[t] >= DEP_GAP &&
        hdr[`MKB_H_FMT] == `MKB_FMT_3DW_D && hdr[`MKB_H_CSTATUS] == `MKB_CPL_SC &&
        hdr[`MKB_H_BCNT] == sub_bytes[t][11:0] &&
        hdr[`MKB_H_LADDR] == sub_start[t] && hdr[`MKB_H_LEN] == dws;
  endfunction

  // Half 1 is ignored only behind a half 0 that names the same tag, because
  // only then can half 0 be accepted first
  wire [1:0] final_lane = {
    s_cs_valid[1] && s_ce_valid[1] && s_ce_ok[1] && is_final(
        s_cs_hdr[`MKB_HDR_W+:`MKB_HDR_W]
    ) && !(s_cs_valid[0] && cs_tag0 == cs_tag1 && names_tag(
        s_cs_hdr[0+:`MKB_HDR_W]
    )),
    s_cs_valid[0] && s_ce_valid[0] && s_ce_ok[0] && is_final(s_cs_hdr[0+:`MKB_HDR_W])
  };

  // Carry each final completion to its verdict
  logic [VLAT-1:0] final_pipe[2];
  logic [`MKB_TAG_W-1:0] final_tag[2][VLAT];
  wire [1:0] verdict_final = {final_pipe[1][VLAT-1], final_pipe[0][VLAT-1]};

  // Overdue records. The age wraps with the stamp.
  logic overdue;
  int overdue_tag;
  always_comb begin
    logic [`MKB_STAMP_W-1:0] age;
    overdue = 1'b0;
    overdue_tag = 0;
    for (int t = 0; t < TAGS; t++) begin
      age = now_stamp - stamp[t];
      if (owed[t] && !exempt[t] && 32'(age) > 32'(timeout_ticks) + LATE_TICKS &&
          owed_age[t] > LATE_CYCLES) begin
        overdue = 1'b1;
        overdue_tag = t;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      sent <= '0;
      owed <= '0;
      exempt <= '0;
      link_epoch <= '0;
      read_old <= '0;
      slot_busy <= '0;
      touched <= '0;
      flushed <= '0;
      partial <= '0;
      won_data <= '0;
      won_fail <= '0;
      has_next <= '0;
      zero <= '0;
      clear <= '0;
      data_given <= '0;
      ingress_recent <= '0;
      chain_count <= 32'd1;
      chain_aborted <= '0;
      for (int t = 0; t < TAGS; t++) chain[t] <= '0;
      notag_open <= 0;
      notag_lossy <= 1'b0;
      in_tlp <= 1'b0;
      final_pipe[0] <= '0;
      final_pipe[1] <= '0;
    end else begin
      ingress_recent <= {ingress_recent[0], ingress_down};
      if (ingress_down && !ingress_recent[0]) link_epoch <= link_epoch + 8'd1;
      for (int t = 0; t < TAGS; t++) begin
        if (link_age[t] != '1) link_age[t] <= link_age[t] + 1;
        if (owed_age[t] != '1) owed_age[t] <= owed_age[t] + 1;
        if (egress_down) flushed[t] <= 1'b1;
        if (ingress_window && owed[t]) exempt[t] <= 1'b1;
      end

      // Allocation
      if (tag_fire && alloc_in) begin
        queued[s_alloc_tag] <= 1'b1;
        sent[s_alloc_tag] <= 1'b0;
        owed[s_alloc_tag] <= 1'b1;
        read_epoch[s_alloc_tag] <= alloc_epoch;
        read_old[s_alloc_tag] <= alloc_old_link;
        exempt[s_alloc_tag] <= alloc_old_link || alloc_aborted;
        chain[s_alloc_tag] <= alloc_chain;
        chain_aborted[s_alloc_tag] <= alloc_aborted;
        if (!prev_in) chain_count <= chain_count + 1;
        touched[s_alloc_tag] <= 1'b0;
        flushed[s_alloc_tag] <= egress_down;
        partial[s_alloc_tag] <= 1'b0;
        won_data[s_alloc_tag] <= 1'b0;
        won_fail[s_alloc_tag] <= 1'b0;
        has_next[s_alloc_tag] <= 1'b0;
        zero[s_alloc_tag] <= s_alloc_rec[`MKB_TA_ZERO];
        clear[s_alloc_tag] <= s_alloc_rec[`MKB_TA_FIRST] || (prev_in && clear[prev_tag] &&
            data_given[prev_tag] && key[prev_tag] == alloc_key);
        data_given[s_alloc_tag] <= 1'b0;
        key[s_alloc_tag] <= alloc_key;
        stamp[s_alloc_tag] <= s_alloc_rec[`MKB_TA_STAMP];
        owed_age[s_alloc_tag] <= '0;
        sub_bytes[s_alloc_tag] <= s_alloc_rec[`MKB_TA_SBYTES];
        sub_start[s_alloc_tag] <= s_alloc_rec[38:32];
        if (!s_alloc_rec[`MKB_TA_FIRST] && 32'(s_alloc_rec[`MKB_TA_PREV]) < TAGS) begin
          has_next[s_alloc_rec[`MKB_TA_PREV]] <= 1'b1;
          next_tag[s_alloc_rec[`MKB_TA_PREV]] <= s_alloc_tag;
        end
      end

      // Departure and drop
      for (int lane = 0; lane < 2; lane++) begin
        if (s_dep_valid[lane] && 32'(s_dep_tag[8*lane+:8]) < TAGS) begin
          queued[s_dep_tag[8*lane+:8]] <= 1'b0;
          sent[s_dep_tag[8*lane+:8]] <= 1'b1;
          touched[s_dep_tag[8*lane+:8]] <= 1'b0;
          flushed[s_dep_tag[8*lane+:8]] <= !egress_usable;
          partial[s_dep_tag[8*lane+:8]] <= 1'b0;
          link_age[s_dep_tag[8*lane+:8]] <= '0;
        end
      end
      if (s_npdrop_valid && 32'(s_npdrop_tag) < TAGS) queued[s_npdrop_tag] <= 1'b0;

      // Any start may bring bytes for its tag
      if (s_cs_valid[0] && 32'(cs_tag0) < TAGS) partial[cs_tag0] <= 1'b1;
      if (s_cs_valid[1] && 32'(cs_tag1) < TAGS) partial[cs_tag1] <= 1'b1;

      // Completion ends that may have closed their tag
      in_tlp <= half1_busy;
      if (s_cs_valid[1]) tlp_tag <= cs_tag1;
      else if (s_cs_valid[0]) tlp_tag <= cs_tag0;
      if (s_ce_valid[0] && s_ce_ok[0] && 32'(end_tag0) < TAGS) touched[end_tag0] <= 1'b1;
      if (s_ce_valid[1] && s_ce_ok[1] && 32'(end_tag1) < TAGS) touched[end_tag1] <= 1'b1;

      // Verdicts
      for (int lane = 0; lane < 2; lane++) begin
        final_pipe[lane]   <= {final_pipe[lane][VLAT-2:0], final_lane[lane]};
        final_tag[lane][0] <= lane == 0 ? cs_tag0 : cs_tag1;
        for (int p = 1; p < VLAT; p++) final_tag[lane][p] <= final_tag[lane][p-1];
        if (verdict_final[lane]) begin
          if (m_cv_valid[lane] && m_cv_accept[lane]) won_data[final_tag[lane][VLAT-1]] <= 1'b1;
          else won_fail[final_tag[lane][VLAT-1]] <= 1'b1;
        end
      end

      // Records and frees
      if (em_tagged && em_in) begin
        owed[em_slot] <= 1'b0;
        slot_busy[em_slot] <= 1'b1;
        data_given[em_slot] <= em_kind == `MKB_EMK_DATA;
        if (em_kind == `MKB_EMK_DATA && clear[em_slot] && has_next[em_slot] &&
            chain[next_tag[em_slot]] == chain[em_slot]) begin
          clear[next_tag[em_slot]] <= 1'b1;
        end
      end
      if (s_free_valid && 32'(s_free_slot) < TAGS) slot_busy[s_free_slot] <= 1'b0;

      // Exempt the rest of a chain ended by a failure in completer-abort mode
      // as soon as the record is offered, because the tracker may orphan or
      // free it before the emitter takes the record. The chain number leaves
      // out a tag that was freed by the abort and handed to a new read while
      // the record waited, and tags of the chain still to be allocated.
      if (abort_offer) begin
        for (int t = 0; t < TAGS; t++) begin
          if (chain[t] == chain[em_slot] && !(tag_fire && alloc_in && 32'(s_alloc_tag) == t)) begin
            if (t != 32'(em_slot) && owed[t]) exempt[t] <= 1'b1;
            chain_aborted[t] <= 1'b1;
          end
        end
      end

      // Reads answered without tags
      if (alloc_fire && alloc_notag && !(em_fire && em_noslot)) notag_open <= notag_open + 1;
      if (!(alloc_fire && alloc_notag) && em_fire && em_noslot && notag_open > 0) begin
        notag_open <= notag_open - 1;
      end
      if (ingress_window && notag_open > 0) notag_lossy <= 1'b1;
      if (notag_open == 0 && !(alloc_fire && alloc_notag)) notag_lossy <= 1'b0;
    end
  end

  wire em_owed = em_in && owed[em_slot];
  wire em_key_match = em_in && key[em_slot] == em_key;
  wire em_exempt = em_in && exempt[em_slot];
  wire em_won_data = em_in && won_data[em_slot];
  wire em_won_fail = em_in && won_fail[em_slot];
  wire alloc_queued = alloc_in && queued[s_alloc_tag];
  // In completer-abort mode a tag behind an unanswered step of its read may
  // become an orphan early, so only a tag whose earlier steps all carried data
  // is sure to owe a record
  wire alloc_owed = alloc_in && owed[s_alloc_tag] && !exempt[s_alloc_tag] &&
      (cpl_mode || clear[s_alloc_tag]);
  wire alloc_slot = alloc_in && slot_busy[s_alloc_tag];
  wire alloc_link = alloc_in && sent[s_alloc_tag] && !touched[s_alloc_tag] &&
      !flushed[s_alloc_tag] && link_age[s_alloc_tag] < quarantine_cycles;

  // A drop of a tag that owes a real answer is only allowed as the outcome of
  // an uncorrectable context word, which the tracker reports as an
  // ECC_UNCOR event within a few cycles of the record, before or after it
  localparam int LOST_WINDOW = 8;
  wire em_lost = em_tagged && em_kind == `MKB_EMK_DROP && !em_exempt;
  wire uncor_evt = m_evt[`MKB_EVT_ECC_UNCOR];
  int  lost_open;
  int  uncor_credit;
  int  lost_age;
  int  credit_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_open <= 0;
      uncor_credit <= 0;
      lost_age <= 0;
      credit_age <= 0;
    end else begin
      if (em_lost && uncor_evt) begin
        lost_open <= lost_open;
      end else if (em_lost && uncor_credit > 0) begin
        uncor_credit <= uncor_credit - 1;
      end else if (em_lost) begin
        lost_open <= lost_open + 1;
      end else if (uncor_evt && lost_open > 0) begin
        lost_open <= lost_open - 1;
      end else if (uncor_evt) begin
        uncor_credit <= 1;
      end
      lost_age   <= lost_open > 0 ? lost_age + 1 : 0;
      credit_age <= uncor_credit > 0 ? credit_age + 1 : 0;
      if (credit_age >= LOST_WINDOW) uncor_credit <= 0;
    end
  end

  // Exactly one record per allocation
  a_record_owed :
  assert property (@(posedge clk) disable iff (!on) em_tagged |-> em_owed)
  else $error("record for tag %0d, which owes none", em_slot);
  a_record_read :
  assert property (@(posedge clk) disable iff (!on) em_tagged && !em_lost |-> em_key_match);
  a_record_drop :
  assert property (@(posedge clk) disable iff (!on) lost_age <= LOST_WINDOW)
  else $error("drop record of a tag that owes an answer, with no uncorrectable context error");
  a_record_notag :
  assert property (@(posedge clk) disable iff (!on)
      em_fire && em_noslot |-> notag_open > 0 || notag_lossy);
  a_record_due :
  assert property (@(posedge clk) disable iff (!on) overdue |-> m_em_valid)
  else $error("record of tag %0d overdue and none offered", overdue_tag);

  // An overdue record belongs to a read past its timeout, which the tracker
  // answers ahead of data that is merely ready. Once the records picked
  // before it was overdue have been taken, a data record of a read still
  // inside its timeout may only continue the chain of the record before it.
  localparam int PICKED_AHEAD = 4;
  int overdue_takes;
  logic last_valid;
  logic [`MKB_TAG_W-1:0] last_slot;
  logic [`MKB_STAMP_W-1:0] em_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overdue_takes <= 0;
      last_valid <= 1'b0;
    end else begin
      if (!overdue) overdue_takes <= 0;
      else if (em_tagged && overdue_takes < PICKED_AHEAD) overdue_takes <= overdue_takes + 1;
      if (em_tagged && em_in) begin
        last_valid <= 1'b1;
        last_slot  <= em_slot;
      end
    end
  end

  always_comb em_age = em_in ? now_stamp - stamp[em_slot] : '0;
  wire em_early_data = em_tagged && em_in && em_kind == `MKB_EMK_DATA &&
      32'(em_age) <= 32'(timeout_ticks);
  wire em_follows = last_valid && has_next[last_slot] && next_tag[last_slot] == em_slot;

  a_record_order :
  assert property (@(posedge clk) disable iff (!on)
      overdue && overdue_takes >= PICKED_AHEAD && em_early_data |-> em_follows)
  else
    $error(
        "data record of tag %0d inside its timeout taken while tag %0d is overdue",
        em_slot,
        overdue_tag
    );

  // No tag handed out while it is live
  a_alloc_range :
  assert property (@(posedge clk) disable iff (!on) tag_fire |-> alloc_in);
  a_alloc_queued :
  assert property (@(posedge clk) disable iff (!on) tag_fire |-> !alloc_queued)
  else $error("tag %0d handed out while its sub-request is queued", s_alloc_tag);
  a_alloc_owed :
  assert property (@(posedge clk) disable iff (!on) tag_fire |-> !alloc_owed)
  else $error("tag %0d handed out while it owes a record", s_alloc_tag);
  a_alloc_slot :
  assert property (@(posedge clk) disable iff (!on) tag_fire |-> !alloc_slot)
  else $error("tag %0d handed out before its slot was freed", s_alloc_tag);
  a_alloc_link :
  assert property (@(posedge clk) disable iff (!on) tag_fire |-> !alloc_link)
  else
    $error(
        "tag %0d handed out %0d cycles after it left unanswered", s_alloc_tag, link_age[s_alloc_tag]
    );

  // A completion that finishes a tag before its timeout wins
  a_race_data :
  assert property (@(posedge clk) disable iff (!on)
      em_tagged && em_won_data && !em_exempt |-> em_kind == `MKB_EMK_DATA);
  a_race_fail :
  assert property (@(posedge clk) disable iff (!on)
      em_tagged && em_won_fail |-> em_kind != `MKB_EMK_DATA);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mkb_tag mkb_tag_port_sva #(
    .TAGS(TAGS),
    .US_CYCLES(US_CYCLES),
    .TICK_CYCLES(TICK_CYCLES)
) u_mkb_tag_port_sva (.*);
