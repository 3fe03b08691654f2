// Tracker replays at eight tags

`include "mkb_defs.vh"

module tb_mkb_tag_replay;

  localparam int TAGS = 8;
  localparam int US_CYCLES = 8;
  localparam int TICK_CYCLES = 2;
  localparam int LIMIT = 400;

  // QUARANTINE of 0 is taken as 1 us
  localparam int QUARANTINE_CYCLES = US_CYCLES;

  // Cycles of the counterexample, counted from the reset cycle. Read 0 has
  // one sub-request, read 1 has three.
  localparam int ALLOC_CYCLE = 4;
  localparam int EGRESS_DOWN_CYCLE = 5;
  localparam int DEPART_CYCLE = 8;
  localparam int CHAIN_CYCLE[3] = '{7, 10, 13};
  localparam int LAST_REPLAY_CYCLE = 13;

  // Ports
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [     `MKB_FCFG_W-1:0] egress_fcfg = '0;
  logic                        cpl_mode = 1'b1;
  logic                        ingress_down = 1'b0;
  logic                        egress_down = 1'b0;
  logic                        usable_held = 1'b0;
  wire                         egress_usable = !egress_down && !usable_held;
  logic                        egress_rx_busy = 1'b0;
  logic [    `MKB_STAMP_W-1:0] timeout_ticks = `MKB_STAMP_W'd2;
  logic [                31:0] quarantine_us = 32'd0;
  wire                         flush_busy;
  wire  [                 8:0] busy_count;
  wire  [                 8:0] quarantine_count;
  wire  [    `MKB_STAMP_W-1:0] now_stamp;
  wire  [                 8:0] free_count;
  logic                        s_alloc_valid = 1'b0;
  wire                         s_alloc_ready;
  logic [       `MKB_TA_W-1:0] s_alloc_rec = '0;
  wire  [      `MKB_TAG_W-1:0] s_alloc_tag;
  logic [                 1:0] s_dep_valid = '0;
  logic [    2*`MKB_TAG_W-1:0] s_dep_tag = '0;
  wire  [            TAGS-1:0] cancel_vec;
  logic                        s_npdrop_valid = 1'b0;
  logic [      `MKB_TAG_W-1:0] s_npdrop_tag = '0;
  logic [                 1:0] s_cs_valid = '0;
  logic [    2*`MKB_HDR_W-1:0] s_cs_hdr = '0;
  logic [                 1:0] s_ce_valid = '0;
  logic [                 1:0] s_ce_ok = '0;
  logic [  2*`MKB_FENCE_W-1:0] s_ce_fence = '0;
  logic [                 1:0] s_ce_fdone = '0;
  wire  [                 1:0] m_cv_valid;
  wire  [                 1:0] m_cv_accept;
  wire  [    2*`MKB_TAG_W-1:0] m_cv_slot;
  wire  [2*`MKB_SLOT_DW_W-1:0] m_cv_offset;
  wire  [                 1:0] m_cv_poison;
  wire                         m_em_valid;
  logic                        m_em_ready = 1'b1;
  wire  [       `MKB_EM_W-1:0] m_em_rec;
  logic                        s_free_valid = 1'b0;
  logic [      `MKB_TAG_W-1:0] s_free_slot = '0;
  wire  [      `MKB_EVT_N-1:0] m_evt;
  wire                         m_log_valid;
  wire  [ `MKB_LOG_CODE_W-1:0] m_log_code;
  wire  [      `MKB_HDR_W-1:0] m_log_hdr;

  always #5 clk = ~clk;

  mkb_tag #(
      .TAGS(TAGS),
      .US_CYCLES(US_CYCLES),
      .TICK_CYCLES(TICK_CYCLES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .egress_fcfg(egress_fcfg),
      .cpl_mode(cpl_mode),
      .ingress_down(ingress_down),
      .egress_down(egress_down),
      .egress_usable(egress_usable),
      .egress_rx_busy(egress_rx_busy),
      .timeout_ticks(timeout_ticks),
      .quarantine_us(quarantine_us),
      .flush_busy(flush_busy),
      .busy_count(busy_count),
      .quarantine_count(quarantine_count),
      .now_stamp(now_stamp),
      .free_count(free_count),
      .s_alloc_valid(s_alloc_valid),
      .s_alloc_ready(s_alloc_ready),
      .s_alloc_rec(s_alloc_rec),
      .s_alloc_tag(s_alloc_tag),
      .s_dep_valid(s_dep_valid),
      .s_dep_tag(s_dep_tag),
      .cancel_vec(cancel_vec),
      .s_npdrop_valid(s_npdrop_valid),
      .s_npdrop_tag(s_npdrop_tag),
      .s_cs_valid(s_cs_valid),
      .s_cs_hdr(s_cs_hdr),
      .s_ce_valid(s_ce_valid),
      .s_ce_ok(s_ce_ok),
      .s_ce_fence(s_ce_fence),
      .s_ce_fdone(s_ce_fdone),
      .m_cv_valid(m_cv_valid),
      .m_cv_accept(m_cv_accept),
      .m_cv_slot(m_cv_slot),
      .m_cv_offset(m_cv_offset),
      .m_cv_poison(m_cv_poison),
      .m_em_valid(m_em_valid),
      .m_em_ready(m_em_ready),
      .m_em_rec(m_em_rec),
      .s_free_valid(s_free_valid),
      .s_free_slot(s_free_slot),
      .m_evt(m_evt),
      .m_log_valid(m_log_valid),
      .m_log_code(m_log_code),
      .m_log_hdr(m_log_hdr)
  );

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int read_tag = -1;
  int back_cycle = -1;
  int handed = 0;
  int free_slot = -1;
  bit queued[TAGS];
  int chain_step = 0;
  int chain_prev = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_mkb_tag_replay: ERROR cycle %0d: %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_tag_replay: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endfunction

  // Build one 64-byte sub-request of a read, stamped now
  function automatic logic [`MKB_TA_W-1:0] read_step(int id, int step, int steps, int prev);
    logic [`MKB_TA_W-1:0] rec = '0;
    rec[`MKB_TA_RID]    = 16'h0100;
    rec[`MKB_TA_OTAG]   = 10'(id);
    rec[`MKB_TA_SBYTES] = `MKB_SBYTES_W'd64;
    rec[`MKB_TA_BCREM]  = 12'(64 * (steps - step));
    rec[`MKB_TA_FADDR]  = 12'(128 * step);
    rec[`MKB_TA_FIRST]  = step == 0;
    rec[`MKB_TA_LAST]   = step == steps - 1;
    rec[`MKB_TA_PREV]   = 8'(prev);
    rec[`MKB_TA_STAMP]  = now_stamp;
    return rec;
  endfunction

  // The originator link of the counterexample is down in these cycles
  function automatic bit ingress_down_in(int at);
    return at == 6 || (at >= 8 && at <= 11);
  endfunction

  // Replay of the quarantine counterexample
  task automatic replay_quarantine();
    $display("tb_mkb_tag_replay: all-ones mode, QUARANTINE 0, timeout 2 ticks, %0d tags", TAGS);
    cpl_mode = 1'b1;
    timeout_ticks = `MKB_STAMP_W'd2;
    quarantine_us = 32'd0;

    // Hold reset for the first cycle only
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 1;

    // Run the counterexample cycle by cycle
    while (cycle < LIMIT && back_cycle < 0) begin
      s_alloc_valid = 1'b0;
      s_dep_valid = 2'b00;
      s_npdrop_valid = 1'b0;
      s_free_valid = free_slot >= 0;
      s_free_slot = 8'(free_slot);
      free_slot = -1;
      egress_down = cycle == EGRESS_DOWN_CYCLE;
      ingress_down = ingress_down_in(cycle);

      // Replay the allocations, then keep asking for tags like the splitter
      if (cycle == ALLOC_CYCLE) begin
        s_alloc_valid = 1'b1;
        s_alloc_rec   = read_step(0, 0, 1, 0);
      end else if (chain_step < 3 && cycle == CHAIN_CYCLE[chain_step]) begin
        s_alloc_valid = 1'b1;
        s_alloc_rec   = read_step(1, chain_step, 3, chain_prev);
      end else if (cycle > LAST_REPLAY_CYCLE && free_count != 9'd0 && !flush_busy &&
                   !ingress_down) begin
        s_alloc_valid = 1'b1;
        s_alloc_rec   = read_step(cycle, 0, 1, 0);
      end

      // Send the cancelled sub-request that was already leaving
      if (cycle == DEPART_CYCLE) begin
        s_dep_valid = 2'b01;
        s_dep_tag = {8'd0, 8'(read_tag)};
        queued[read_tag] = 1'b0;
        $display("tb_mkb_tag_replay: tag %0d leaves in cycle %0d, egress link up", read_tag, cycle);
      end

      // Drop the other cancelled sub-requests at the queue head
      for (int t = 0; t < TAGS; t++) begin
        if (cancel_vec[t] && queued[t] && t != read_tag && !s_npdrop_valid) begin
          s_npdrop_valid = 1'b1;
          s_npdrop_tag   = 8'(t);
          queued[t]      = 1'b0;
        end
      end

      // Sample the handshakes once the inputs have settled
      #1;
      if (cycle == ALLOC_CYCLE) begin
        check(s_alloc_ready, "tracker not ready for read 0");
        read_tag = int'(s_alloc_tag);
        queued[read_tag] = 1'b1;
        $display("tb_mkb_tag_replay: read 0 gets tag %0d in cycle %0d", read_tag, cycle);
      end else if (s_alloc_valid && s_alloc_ready) begin
        handed++;
        queued[s_alloc_tag] = 1'b1;
        if (chain_step < 3 && cycle == CHAIN_CYCLE[chain_step]) begin
          chain_step++;
          chain_prev = int'(s_alloc_tag);
        end
        if (int'(s_alloc_tag) == read_tag) begin
          back_cycle = cycle;
          $display("tb_mkb_tag_replay: tag %0d handed out again in cycle %0d", read_tag, cycle);
          check(cycle > DEPART_CYCLE + QUARANTINE_CYCLES, $sformatf(
                "tag %0d handed out again %0d cycles after it left unanswered, within one quarantine period of %0d cycles",
                read_tag,
                cycle - DEPART_CYCLE,
                QUARANTINE_CYCLES
                ));
        end
      end
      if (m_em_valid && m_em_ready && !m_em_rec[`MKB_EM_NOSLOT]) begin
        check(
            !(int'(m_em_rec[`MKB_EM_SLOT]) == read_tag && m_em_rec[`MKB_EM_KIND] == `MKB_EMK_DATA),
            "data record for a read without completions");
        free_slot = int'(m_em_rec[`MKB_EM_SLOT]);
      end

      @(posedge clk);
      @(negedge clk);
      cycle++;
      if (cycle % 50 == 0) begin
        $display("tb_mkb_tag_replay:   cycle %0d, %0d tags handed out, %0d busy, %0d quarantined",
                 cycle, handed, busy_count, quarantine_count);
      end
    end

    // The quarantine must end
    check(back_cycle > 0, $sformatf(
          "tag %0d not handed out again within %0d cycles", read_tag, LIMIT));
  endtask

  // Records of the directed cases
  bit collect = 1'b0;
  logic [`MKB_EM_W-1:0] records[$];

  always @(posedge clk) begin
    if (rst_n && collect && m_em_valid && m_em_ready) records.push_back(m_em_rec);
  end

  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      cycle++;
    end
  endtask

  // Reset the tracker and start a case with every input idle
  task automatic restart(string name);
    $display("tb_mkb_tag_replay: %s", name);
    s_alloc_valid = 1'b0;
    s_dep_valid = 2'b00;
    s_npdrop_valid = 1'b0;
    s_free_valid = 1'b0;
    s_cs_valid = 2'b00;
    s_ce_valid = 2'b00;
    ingress_down = 1'b0;
    egress_down = 1'b0;
    usable_held = 1'b0;
    m_em_ready = 1'b1;
    rst_n = 1'b0;
    tick(2);
    rst_n = 1'b1;
    cycle = 0;
    records.delete();
    collect = 1'b1;
    tick(2);
  endtask

  task automatic give_alloc(logic [`MKB_TA_W-1:0] rec, output int tag);
    int waited = 0;
    s_alloc_rec   = rec;
    s_alloc_valid = 1'b1;
    #1;
    while (!s_alloc_ready && waited < 100) begin
      tick();
      #1;
      waited++;
    end
    check(s_alloc_ready, "no tag offered within 100 cycles");
    tag = int'(s_alloc_tag);
    tick();
    s_alloc_valid = 1'b0;
  endtask

  task automatic pulse_dep(int tag);
    s_dep_valid = 2'b01;
    s_dep_tag   = 16'(tag);
    tick();
    s_dep_valid = 2'b00;
  endtask

  task automatic pulse_free(int tag);
    s_free_valid = 1'b1;
    s_free_slot  = 8'(tag);
    tick();
    s_free_valid = 1'b0;
  endtask

  // One completion in half 0, with data for the whole 64-byte step or with an
  // error status and none
  task automatic send_cpl(int tag, logic [2:0] status);
    logic [`MKB_HDR_W-1:0] h = '0;
    h[`MKB_H_FMT] = status == `MKB_CPL_SC ? `MKB_FMT_3DW_D : `MKB_FMT_3DW;
    h[`MKB_H_TYPE] = `MKB_TYPE_CPL;
    h[`MKB_H_LEN] = status == `MKB_CPL_SC ? 10'd16 : 10'd0;
    h[`MKB_H_CID] = 16'h0b00;
    h[`MKB_H_CSTATUS] = status;
    h[`MKB_H_BCNT] = 12'd64;
    h[`MKB_H_CRID] = {egress_fcfg[`MKB_FC_BUS], egress_fcfg[`MKB_FC_DEV], 3'b000};
    h[`MKB_H_CTAG] = 8'(tag);
    s_cs_valid = 2'b01;
    s_cs_hdr = {`MKB_HDR_W'(0), h};
    s_ce_valid = 2'b01;
    s_ce_ok = 2'b01;
    tick();
    s_cs_valid = 2'b00;
    s_ce_valid = 2'b00;
    s_ce_ok = 2'b00;
  endtask

  // Take the record of a tag out of the collected ones and check its kind
  task automatic expect_record(string what, int tag, logic [1:0] kind);
    int found = -1;
    int waited = 0;
    while (found < 0 && waited < 200) begin
      foreach (records[k]) if (found < 0 && int'(records[k][`MKB_EM_SLOT]) == tag) found = k;
      if (found < 0) begin
        tick();
        waited++;
      end
    end
    check(found >= 0, $sformatf("%s: no record for tag %0d", what, tag));
    if (found < 0) return;
    check(records[found][`MKB_EM_KIND] == kind, $sformatf(
          "%s: record of tag %0d has kind %0d, expected %0d", what, tag,
          records[found][`MKB_EM_KIND], kind));
    records.delete(found);
  endtask

  // A sub-request whose departure report reaches the tracker in the first
  // cycle after a short egress link-down, while the side is not usable yet,
  // left on the old link. The flush must free its tag at once, in either
  // order of the pass and the abort walk, without an orphan or a quarantine.
  task automatic case_departure_before_usable(bit mode, int phase);
    int tag_0;
    int tag_1;
    int waited;
    string mode_name = mode ? "all-ones" : "completer-abort";
    restart($sformatf("departure before the side is usable, %s mode, phase %0d", mode_name,
                      phase));
    cpl_mode = mode;
    timeout_ticks = '1;
    quarantine_us = 32'd20;
    tick(phase);
    give_alloc(read_step(1, 0, 2, 0), tag_0);
    give_alloc(read_step(1, 1, 2, tag_0), tag_1);
    pulse_dep(tag_0);

    // Take the link down for three cycles, then report the second step
    egress_down = 1'b1;
    usable_held = 1'b1;
    tick(3);
    egress_down = 1'b0;
    pulse_dep(tag_1);

    // Answer the read in the completion mode and free its slots
    expect_record("first step", tag_0, mode ? `MKB_EMK_ONES : `MKB_EMK_FAIL);
    pulse_free(tag_0);
    if (mode) begin
      expect_record("second step", tag_1, `MKB_EMK_ONES);
      pulse_free(tag_1);
    end

    // The side becomes usable once the flush is over
    waited = 0;
    while (flush_busy && waited < 400) begin
      tick();
      waited++;
    end
    check(!flush_busy, "flush still busy 400 cycles after the answers");
    usable_held = 1'b0;
    tick(20);
    check(busy_count == 9'd0 && quarantine_count == 9'd0, $sformatf(
          "tags of the old link left busy %0d, quarantined %0d (tags %0d and %0d)", busy_count,
          quarantine_count, tag_0, tag_1));
    check(records.size() == 0, $sformatf("%0d records left over", records.size()));
  endtask

  // A read aborted by a completer abort in completer-abort mode while the
  // record queue is stalled. The abort frees a completed later step, whose
  // tag goes to a new read before the abort record is offered. The step after
  // it is an orphan that times out, and it owes no record.
  task automatic case_abort_reuse();
    int fillers[4];
    int steps[4];
    int fresh;
    restart("abort record stalled while a freed step goes to a new read");
    cpl_mode = 1'b0;
    timeout_ticks = `MKB_STAMP_W'd30;
    quarantine_us = 32'd0;

    // Hold four tags with answered reads whose slots stay busy
    for (int k = 0; k < 4; k++) begin
      give_alloc(read_step(10 + k, 0, 1, 0), fillers[k]);
      pulse_dep(fillers[k]);
      send_cpl(fillers[k], `MKB_CPL_SC);
      expect_record("filler", fillers[k], `MKB_EMK_DATA);
    end

    // Send a read of four steps over the last four tags
    for (int k = 0; k < 4; k++) begin
      give_alloc(read_step(20, k, 4, k == 0 ? 0 : steps[k-1]), steps[k]);
    end
    for (int k = 0; k < 4; k++) pulse_dep(steps[k]);

    // Complete steps 2 and 0, abort step 1, with the records stalled
    m_em_ready = 1'b0;
    send_cpl(steps[2], `MKB_CPL_SC);
    send_cpl(steps[0], `MKB_CPL_SC);
    send_cpl(steps[1], `MKB_CPL_CA);
    tick(12);
    check(m_em_valid && int'(m_em_rec[`MKB_EM_SLOT]) == steps[0],
          "record of the first step offered while the queue is stalled");

    // The freed third step is the only idle tag
    give_alloc(read_step(30, 0, 1, 0), fresh);
    check(fresh == steps[2], $sformatf("new read got tag %0d, not the freed step %0d", fresh,
                                       steps[2]));
    tick(4);
    m_em_ready = 1'b1;
    expect_record("first step", steps[0], `MKB_EMK_DATA);
    expect_record("aborted step", steps[1], `MKB_EMK_FAIL);
    pulse_dep(fresh);
    send_cpl(fresh, `MKB_CPL_SC);
    expect_record("new read", fresh, `MKB_EMK_DATA);
    pulse_free(fresh);

    // Let the orphaned last step time out and leave its quarantine
    tick(300);
    check(records.size() == 0, $sformatf("%0d records left over", records.size()));
    pulse_free(steps[0]);
    pulse_free(steps[1]);
    for (int k = 0; k < 4; k++) pulse_free(fillers[k]);
    tick(20);
    check(busy_count == 9'd0 && quarantine_count == 9'd0, $sformatf(
          "busy %0d, quarantined %0d at the end", busy_count, quarantine_count));
  endtask
  initial begin
    egress_fcfg[`MKB_FC_BUS] = 8'h5a;
    egress_fcfg[`MKB_FC_DEV] = 5'h0c;
    egress_fcfg[`MKB_FC_BUS_VALID] = 1'b1;
    replay_quarantine();
    for (int mode = 0; mode < 2; mode++) begin
      for (int phase = 0; phase < TAGS; phase++) case_departure_before_usable(mode[0], phase);
    end
    case_abort_reuse();
    $display("tb_mkb_tag_replay: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
