// Markab-NTB completion tracker checker

`include "mkb_defs.vh"

// The checker reads only a few fields of the records and lanes it gets.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_tag_sva #(
    parameter int TAGS = `MKB_TAGS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            8:0] free_count,
    input logic [  TAGS-1:0] cancel_vec,
    input logic [            1:0] s_cs_valid,
    input logic [            1:0] m_cv_valid,
    input logic [            1:0] m_cv_accept,
    input logic                   m_em_valid,
    input logic                   m_em_ready,
    input logic [  `MKB_EM_W-1:0] m_em_rec,
    input logic                   s_alloc_valid,
    input logic                   s_alloc_ready,
    input logic [  `MKB_TA_W-1:0] s_alloc_rec,
    input logic [ `MKB_TAG_W-1:0] s_alloc_tag,
    input logic [4*TAGS-1:0] state_reg,
    input logic [  TAGS-1:0] head_reg,
    input logic [  TAGS-1:0] queued_reg,
    input logic [  TAGS-1:0] next_valid_reg,
    input logic [  TAGS-1:0] last_reg,
    input logic [  TAGS-1:0] drop_reg,
    input logic                   ingress_down_reg,
    input logic                   egress_down,
    input logic                   flush_busy,
    input logic [           31:0] ready_tag_reg,
    input logic [            1:0] ready_head_reg,
    input logic [            2:0] ready_count_reg,
    input logic                   alloc_fire,
    input logic [            7:0] alloc_tag,
    input logic [            1:0] dep_valid_reg,
    input logic [           15:0] dep_tag_reg,
    input logic                   npdrop_valid_reg,
    input logic [            7:0] npdrop_tag_reg,
    input logic                   free_valid_reg,
    input logic [            7:0] free_tag_reg,
    input logic                   pick_fire,
    input logic [            7:0] pick_tag,
    input logic [            1:0] cm_valid,
    input logic [           15:0] cm_tag,
    input logic [  TAGS-1:0] freed_reg,
    input logic [   4*TAGS/8-1:0] freed_block_reg,
    input logic [            8:0] freed_sum_reg,
    input logic [ `MKB_EVT_N-1:0] m_evt,
    input logic                   m_log_valid,
    input logic [     4*TAGS-1:0] state_next,
    input logic [       TAGS-1:0] forced_vec,
    input logic [       TAGS-1:0] timed_vec,
    input logic [            7:0] cm_state,
    input logic                   visit_valid,
    input logic [            7:0] visit_tag,
    input logic                   pass_start,
    input logic                   visit_expired,
    input logic                   walk_valid,
    input logic [            7:0] walk_tag,
    input logic                   alloc_cancel,
    input logic                   flush_now,
    input logic                   chain_flush_reg,
    input logic [       TAGS-1:0] flushed_reg
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int N = TAGS;
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_RESERVED = 4'd1;
  localparam logic [3:0] ST_PENDING = 4'd2;
  localparam logic [3:0] ST_COMPLETE = 4'd3;
  localparam logic [3:0] ST_FAILED = 4'd4;
  localparam logic [3:0] ST_ORPHAN = 4'd5;
  localparam logic [3:0] ST_CANCELLED = 4'd6;
  localparam logic [3:0] ST_FAILED_QUAR = 4'd7;
  localparam logic [3:0] ST_ANSWERED = 4'd8;
  localparam logic [3:0] ST_ANSWERED_QUAR = 4'd9;
  localparam logic [3:0] ST_QUARANTINED = 4'd10;
  localparam logic [3:0] ST_FAIL_CANCEL = 4'd11;
  localparam logic [3:0] ST_ANSWER_CANCEL = 4'd12;
  localparam logic [3:0] ST_CANCEL_QUAR = 4'd13;

  function automatic logic [3:0] state_of(input logic [7:0] tag);
    return state_reg[4*tag+:4];
  endfunction

  function automatic logic cancelled(input logic [3:0] st);
    return st == ST_CANCELLED || st == ST_FAIL_CANCEL || st == ST_ANSWER_CANCEL ||
        st == ST_CANCEL_QUAR;
  endfunction

  function automatic logic ready(input logic [3:0] st);
    return st == ST_COMPLETE || st == ST_FAILED || st == ST_FAILED_QUAR || st == ST_FAIL_CANCEL;
  endfunction

  function automatic logic [7:0] fifo_tag(input logic [1:0] position);
    return ready_tag_reg[8*position+:8];
  endfunction

  function automatic logic answered(input logic [3:0] st);
    return st == ST_ANSWERED || st == ST_ANSWERED_QUAR || st == ST_ANSWER_CANCEL;
  endfunction

  // Idle tags, the ready-tag FIFO and the free count, as one flag each
  logic [8:0] idle_total;
  logic [8:0] freed_pending;
  logic [8:0] queued_total;
  logic queued_idle_ok;
  logic fifo_ok;
  logic cancel_ok;

  always_comb begin
    idle_total = '0;
    queued_total = '0;
    queued_idle_ok = 1'b1;
    cancel_ok = 1'b1;
    freed_pending = freed_sum_reg;
    for (int i = 0; i < N; i++) begin
      idle_total += 9'(state_reg[4*i+:4] == ST_IDLE);
      queued_total += 9'(queued_reg[i]);
      freed_pending += 9'(freed_reg[i]);
      if (queued_reg[i] && state_reg[4*i+:4] != ST_IDLE) queued_idle_ok = 1'b0;
      if (cancel_vec[i] != cancelled(state_reg[4*i+:4])) cancel_ok = 1'b0;
    end
    for (int b = 0; b < N / 8; b++) freed_pending += 9'(freed_block_reg[4*b+:4]);
    fifo_ok = queued_total == 9'(ready_count_reg) && ready_count_reg <= 3'd4;
    for (int k = 0; k < 4; k++) begin
      if (k < int'(ready_count_reg)) begin
        if (!queued_reg[fifo_tag(2'(ready_head_reg+k))]) fifo_ok = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (fifo_tag(2'(ready_head_reg+j)) == fifo_tag(2'(ready_head_reg+k)))
            fifo_ok = 1'b0;
        end
      end
    end
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_count + freed_pending == idle_total)
  else
    $error(
        "free count %0d plus %0d frees in flight differs from %0d idle tags",
        free_count,
        freed_pending,
        idle_total
    );

  a_queued_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queued_idle_ok)
  else $error("a tag in the ready FIFO is in use");

  a_ready_fifo :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_ok)
  else $error("ready-tag FIFO holds a duplicate or an unmarked tag");

  a_cancel_vec :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cancel_ok)
  else $error("cancel vector differs from the cancelled entries");

  a_port_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready_count_reg == 3'd0 || s_alloc_tag == fifo_tag(ready_head_reg))
  else $error("port tag %0d differs from the FIFO head %0d", s_alloc_tag, fifo_tag(ready_head_reg));

  // No tag handed out unless idle
  a_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !alloc_fire || (state_of(
      alloc_tag
  ) == ST_IDLE && queued_reg[alloc_tag]))
  else $error("tag %0d handed out in state %0d", alloc_tag, state_of(alloc_tag));

  // Verdict exactly three cycles after each start
  logic [1:0] cs_delay[0:2];

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      cs_delay[0] <= '0;
      cs_delay[1] <= '0;
      cs_delay[2] <= '0;
    end else begin
      cs_delay[0] <= s_cs_valid;
      cs_delay[1] <= cs_delay[0];
      cs_delay[2] <= cs_delay[1];
    end
  end

  a_verdict_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_cv_valid == cs_delay[2])
  else $error("verdict lanes %b, starts three cycles ago %b", m_cv_valid, cs_delay[2]);

  a_accept_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (m_cv_accept & ~m_cv_valid) == 2'b00)
  else $error("accept without a verdict");

  // Second-port operations meet the states they are meant for
  a_dep0_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !dep_valid_reg[0] || state_of(
      dep_tag_reg[7:0]
  ) == ST_RESERVED || cancelled(
      state_of(dep_tag_reg[7:0])
  ))
  else $error("departure of tag %0d in state %0d", dep_tag_reg[7:0], state_of(dep_tag_reg[7:0]));

  a_dep1_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !dep_valid_reg[1] || state_of(
      dep_tag_reg[15:8]
  ) == ST_RESERVED || cancelled(
      state_of(dep_tag_reg[15:8])
  ))
  else $error("departure of tag %0d in state %0d", dep_tag_reg[15:8], state_of(dep_tag_reg[15:8]));

  // A reserved entry may be dropped before it was cancelled, at a header
  // parity drop or an egress flush
  a_npdrop_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !npdrop_valid_reg || cancelled(
      state_of(npdrop_tag_reg)
  ) || state_of(npdrop_tag_reg) == ST_RESERVED)
  else $error("drop report for tag %0d in state %0d", npdrop_tag_reg, state_of(npdrop_tag_reg));

  a_free_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !free_valid_reg || answered(
      state_of(free_tag_reg)
  ))
  else $error("slot %0d freed in state %0d", free_tag_reg, state_of(free_tag_reg));

  // The chain successor must be linked before the answered slot is freed,
  // because the link is lost with the entry. A read dropped at an originator
  // link-down allocates no successor after the down.
  a_free_linked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !free_valid_reg || last_reg[free_tag_reg] || next_valid_reg[free_tag_reg] ||
      drop_reg[free_tag_reg])
  else $error("slot %0d freed before its successor was allocated", free_tag_reg);

  // Records only for complete or failed chain heads, once each, except the
  // drops left by an originator link-down
  a_pick_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !pick_fire || ((head_reg[pick_tag] || drop_reg[pick_tag]) && ready(
      state_of(pick_tag)
  )))
  else
    $error(
        "record for tag %0d, head %0d, state %0d", pick_tag, head_reg[pick_tag], state_of(pick_tag)
    );

  // Commits only to live entries
  a_commit_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !cm_valid[0] || state_of(
      cm_tag[7:0]
  ) == ST_PENDING || state_of(
      cm_tag[7:0]
  ) == ST_ORPHAN)
  else $error("completion committed to tag %0d in state %0d", cm_tag[7:0], state_of(cm_tag[7:0]));

  // Handshakes. An originator link-down may turn a stalled record into a
  // drop or withdraw an answer without tags.
  a_em_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_em_valid && !m_em_ready && !ingress_down_reg |=> ingress_down_reg || (m_em_valid && $stable(
      m_em_rec
  )))
  else $error("emitter record changed while stalled");

  a_log_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !m_log_valid || m_evt[`MKB_EVT_CPL_UNEXP])
  else $error("log without its event");

  a_free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) free_count <= 9'(N))
  else $error("free count %0d out of range", free_count);

  // No tag handed out twice before it returns to idle
  logic [N-1:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      owned <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (alloc_fire && alloc_tag == 8'(i)) owned[i] <= 1'b1;
        else if (state_reg[4*i+:4] == ST_IDLE) owned[i] <= 1'b0;
      end
    end
  end

  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !alloc_fire || !owned[alloc_tag])
  else $error("tag %0d handed out twice", alloc_tag);

  // A cancelled tag stays allocated until its drop or departure report
  logic [N-1:0] report_due;
  logic report_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      report_due <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if ((dep_valid_reg[0] && dep_tag_reg[7:0] == 8'(i)) ||
            (dep_valid_reg[1] && dep_tag_reg[15:8] == 8'(i)) ||
            (npdrop_valid_reg && npdrop_tag_reg == 8'(i))) begin
          report_due[i] <= 1'b0;
        end else if (cancel_vec[i]) begin
          report_due[i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    report_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (report_due[i] && state_reg[4*i+:4] == ST_IDLE) report_ok = 1'b0;
    end
  end

  a_cancel_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) report_ok)
  else $error("cancelled tag freed before its drop or departure report");

  // The flush holds the peer back for the whole link-down. A side that is
  // already down when reset ends has nothing to flush, so only a down that
  // rises after reset is followed.
  logic down_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) down_seen <= 1'b1;
    else if (!egress_down) down_seen <= 1'b0;
  end

  logic flush_due;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) flush_due <= 1'b0;
    else flush_due <= egress_down && (flush_due || !down_seen);
  end

  a_flush_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(egress_down && flush_due) || flush_busy)
  else $error("flush_busy low while the peer is down");

  // Exactly one completion set per allocation. An entry owes a record until
  // it is picked, or until an abort ahead in its chain, a cancel at
  // allocation or an originator link-down answers for it. It must not go
  // idle while it owes one, and it is never picked twice.
  logic [N-1:0] picked;
  logic [N-1:0] covered;
  logic [N-1:0] covered_now;
  logic owe_ok;

  always_comb begin
    owe_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      covered_now[i] = covered[i] || ingress_down_reg || (pick_fire && pick_tag == 8'(i)) ||
          (walk_valid && walk_tag == 8'(i));
      if (state_reg[4*i+:4] != ST_IDLE && state_next[4*i+:4] == ST_IDLE && !covered_now[i])
        owe_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      picked  <= '0;
      covered <= '1;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (alloc_fire && alloc_tag == 8'(i)) begin
          picked[i]  <= 1'b0;
          covered[i] <= alloc_cancel;
        end else begin
          covered[i] <= covered_now[i];
          if (pick_fire && pick_tag == 8'(i)) picked[i] <= 1'b1;
        end
      end
    end
  end

  a_owed_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) owe_ok)
  else $error("an entry went idle without its completion set");

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !pick_fire || !picked[pick_tag])
  else $error("second record for tag %0d", pick_tag);

  // A flushed entry never waits in quarantine or as an orphan, so an entry
  // that no operation names needs no flush step
  logic flushed_ok;

  always_comb begin
    flushed_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (flushed_reg[i] && (state_reg[4*i+:4] == ST_QUARANTINED || state_reg[4*i+:4] == ST_ORPHAN ||
          state_reg[4*i+:4] == ST_FAILED_QUAR || state_reg[4*i+:4] == ST_ANSWERED_QUAR ||
          state_reg[4*i+:4] == ST_CANCEL_QUAR || state_reg[4*i+:4] == ST_RESERVED ||
          state_reg[4*i+:4] == ST_PENDING))
        flushed_ok = 1'b0;
    end
  end

  a_flushed_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flushed_ok)
  else $error("a flushed entry is left in a state the flush must clear");

  a_alloc_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !alloc_fire || int'(alloc_tag) < N)
  else $error("tag %0d handed out beyond the table", alloc_tag);

  // An allocation while the peer is down, or a later step of a read whose chain was open at the
  // down, is failed and never left reserved, and flush_busy holds while such a chain is open
  logic       flushed_alloc_reg;
  logic [7:0] flushed_tag_reg;

  always_ff @(posedge clk) begin
    flushed_alloc_reg <= rst_n && alloc_fire && flush_now;
    flushed_tag_reg   <= alloc_tag;
  end

  a_flushed_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !flushed_alloc_reg || state_reg[4*flushed_tag_reg[$clog2(TAGS)-1:0]+:4] != ST_RESERVED)
  else $error("tag %0d allocated during a flush left reserved", flushed_tag_reg);

  a_chain_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !chain_flush_reg || flush_busy)
  else $error("flush_busy low while a read open at a peer down still allocates");

  // A completion and a timeout sweep on one entry in one cycle. The
  // completion is applied first: one that ends the sub-request leaves no
  // synthesized answer, and one that leaves bytes owed is followed by it.
  logic meet0;
  logic meet1;
  logic [3:0] meet_state;
  logic [7:0] meet_tag;

  assign meet0 = cm_valid[0] && visit_valid && !pass_start && cm_tag[7:0] == visit_tag;
  assign meet1 = cm_valid[1] && visit_valid && !pass_start && cm_tag[15:8] == visit_tag;
  assign meet_state = meet1 ? cm_state[7:4] : cm_state[3:0];
  assign meet_tag = visit_tag;

  a_meet_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || ingress_down_reg)
      !(meet0 || meet1) || meet_state == ST_PENDING || (!forced_vec[meet_tag] && !timed_vec[meet_tag]))
  else $error("tag %0d completed and timed out in one cycle", meet_tag);

  a_meet_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || ingress_down_reg)
      !(meet0 || meet1) || meet_state != ST_PENDING || !visit_expired ||
      (forced_vec[meet_tag] && timed_vec[meet_tag]))
  else $error("tag %0d left owing bytes past its timeout", meet_tag);

  // Every abort walk stays on the read it was queued for. Each allocation
  // takes the read number of its chain, a queued walk keeps the number of
  // the read whose answer queued it, and a walked entry must still carry it.
  // A tag released and handed to another read gets a new number, so a walk
  // that lags behind an originator link-down cannot touch it unseen.
  int unsigned chain_of[N];
  int unsigned chain_total;
  int unsigned walk_queue[4];
  int unsigned walk_chain;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      chain_total <= 0;
    end else begin
      if (alloc_fire) begin
        chain_of[alloc_tag] <= s_alloc_rec[`MKB_TA_FIRST] ? chain_total + 1 :
            chain_of[s_alloc_rec[`MKB_TA_PREV]];
        if (s_alloc_rec[`MKB_TA_FIRST]) chain_total <= chain_total + 1;
      end
      if (u_emit.abort_push) begin
        walk_queue[2'(u_emit.abort_head_reg+u_emit.abort_count_reg[1:0])] <=
            chain_of[u_emit.read_tag_reg];
      end
      if (u_emit.abort_pop) walk_chain <= walk_queue[u_emit.abort_head_reg];
    end
  end

  a_walk_chain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !u_emit.walk_valid_reg || chain_of[u_emit.walk_tag_reg] == walk_chain)
  else
    $error(
        "abort walk of read %0d reached tag %0d, which belongs to read %0d",
        walk_chain,
        u_emit.walk_tag_reg,
        chain_of[u_emit.walk_tag_reg]
    );

  // Entries behind an aborted answer are held until the walk reaches them
  a_walk_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !u_emit.walk_valid_reg || state_of(
      u_emit.walk_tag_reg
  ) != ST_IDLE)
  else $error("abort walk reached idle tag %0d", u_emit.walk_tag_reg);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mkb_tag mkb_tag_sva #(.TAGS(TAGS)) u_mkb_tag_sva (.*);
