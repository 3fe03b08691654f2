// Tracker quarantine replay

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

  initial begin
    egress_fcfg[`MKB_FC_BUS] = 8'h5a;
    egress_fcfg[`MKB_FC_DEV] = 5'h0c;
    egress_fcfg[`MKB_FC_BUS_VALID] = 1'b1;
    $display("tb_mkb_tag_replay: all-ones mode, QUARANTINE 0, timeout 2 ticks, %0d tags", TAGS);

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
    $display("tb_mkb_tag_replay: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
