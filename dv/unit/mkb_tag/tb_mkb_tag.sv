// Completion tracker unit testbench

`include "mkb_defs.vh"

module tb_mkb_tag;

  localparam longint WATCHDOG = 400000;
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int OWN_BUS = 'h5a;
  localparam int OWN_DEV = 'h0c;
  localparam int OWN_RID = (OWN_BUS << 8) | (OWN_DEV << 3);
  localparam int DEP_DELAY = 24;
  localparam int CPL_DELAY = 8;

  // Sub-request life in the model
  localparam int SUB_NEW = 0;
  localparam int SUB_ALLOC = 1;
  localparam int SUB_DEP = 2;
  localparam int SUB_DROP = 3;

  // Injected completion kinds
  localparam int INJ_NONE = -1;
  localparam int INJ_NO_ENTRY = 0;
  localparam int INJ_RESERVED = 1;
  localparam int INJ_ANSWERED = 2;
  localparam int INJ_REQUESTER = 3;
  localparam int INJ_COMPLETER = 4;
  localparam int INJ_BYTE_COUNT = 5;
  localparam int INJ_LOWER_ADDR = 6;
  localparam int INJ_TOO_LONG = 7;
  localparam int INJ_SHORT_END = 8;
  localparam int INJ_KINDS = 9;

  typedef struct {
    int first_sub;
    int nsub;
    bit notag;
    bit zero;
    int rid;
    int otag;
    int tc;
    int attr;
    int addr;
    int total;
    int fail_at;
    int expect_count;
    int seen;
    bit finished;
    bit abort_mode;
  } read_t;

  typedef struct {
    int     rd;
    int     idx;
    int     start;
    int     sbytes;
    int     bcrem;
    bit     first;
    bit     last;
    bit     zero;
    int     tag;
    int     st;
    int     lack;
    int     addr;
    bit     cid_known;
    int     cid;
    int     completer;
    bit     done;
    bit     failed;
    int     fail_status;
    int     fail_after;
    int     good_sent;
    int     rcb;
    bit     busy;
    longint ready_at;
    int     fence;
    bit     fdone;
    int     hold;
    bit     answered;
    bit     freed;
    longint end_cycle;
  } sub_t;

  typedef struct {
    int                    sub;
    int                    inject;
    logic [`MKB_HDR_W-1:0] hdr;
    int                    halves;
    bit                    ok;
    bit                    is_err;
    bit                    is_final;
    int                    bytes;
    int                    inj_tag;
    int                    held;
  } tlp_t;

  typedef struct {
    int tag;
    int accept;
    int offset;
    bit poison;
  } verdict_t;

  // Ports
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [     `MKB_FCFG_W-1:0] egress_fcfg = '0;
  logic                        cpl_mode = 1'b0;
  logic [                15:0] cpl_timeout_us = 16'd50;
  wire  [    `MKB_STAMP_W-1:0] now_stamp;
  wire  [                 8:0] free_count;
  logic                        s_alloc_valid = 1'b0;
  wire                         s_alloc_ready;
  logic [       `MKB_TA_W-1:0] s_alloc_rec = '0;
  wire  [      `MKB_TAG_W-1:0] s_alloc_tag;
  logic [                 1:0] s_dep_valid = '0;
  logic [    2*`MKB_TAG_W-1:0] s_dep_tag = '0;
  wire  [       `MKB_TAGS-1:0] cancel_vec;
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
  logic                        m_em_ready = 1'b0;
  wire  [       `MKB_EM_W-1:0] m_em_rec;
  logic                        s_free_valid = 1'b0;
  logic [      `MKB_TAG_W-1:0] s_free_slot = '0;
  wire  [      `MKB_EVT_N-1:0] m_evt;
  wire                         m_log_valid;
  wire  [ `MKB_LOG_CODE_W-1:0] m_log_code;
  wire  [      `MKB_HDR_W-1:0] m_log_hdr;

  always #5 clk = ~clk;

  mkb_tag u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .egress_fcfg(egress_fcfg),
      .cpl_mode(cpl_mode),
      .cpl_timeout_us(cpl_timeout_us),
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

  // Model state
  read_t reads[$];
  sub_t subs[$];
  int owner[256];
  int order_q[$];
  longint order_leave[$];
  longint order_ready[$];
  int free_q[$];
  longint free_ready[$];
  int live[$];
  verdict_t verdicts[longint];
  logic [`MKB_HDR_W-1:0] expect_log[$];

  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int expect_unexp = 0;
  int seen_unexp = 0;
  int inject_count[INJ_KINDS];
  int inject_bad_end = 0;
  int records_seen = 0;
  int retries = 0;
  int same_beat = 0;
  int hand_overs = 0;
  int race_deps = 0;
  int drops = 0;
  int orphan_ends = 0;
  int last_end_tag = -1;
  longint min_latency = 1000;
  longint min_head_latency = 1000;

  // Knobs
  int inject_pct;
  int nullify_pct;
  int fail_pct;
  int em_ready_pct;
  int idle_pct;
  int alloc_gap_pct;
  int long_gap_pct;
  int notag_pct;
  int zero_pct;
  int race_pct;

  bit force_notag = 1'b0;
  bit force_long = 1'b0;
  longint first_alloc;
  longint last_alloc;
  bit log_subset = 1'b0;
  int logs_skipped = 0;

  // Stream state
  bit tlp_active = 1'b0;
  tlp_t tlp_cur;
  int tlp_left = 0;

  // Split model state
  int split_read = -1;
  int split_next = 0;
  int split_gap = 0;
  int reads_made = 0;
  int reads_target = 0;

  // Checks
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_ERRORS_SHOWN) $display("tb_mkb_tag: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Check the time stamp against cycles counted since reset
  int stamp_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) stamp_cycles <= 0;
    else stamp_cycles <= stamp_cycles + 1;
  end

  always @(negedge clk) begin
    if (rst_n && (stamp_cycles % `MKB_TICK_CYCLES <= 1 ||
                  stamp_cycles % `MKB_TICK_CYCLES == `MKB_TICK_CYCLES - 1)) begin
      check(now_stamp == `MKB_STAMP_W'(stamp_cycles / `MKB_TICK_CYCLES),
            $sformatf("now_stamp %0d after %0d cycles", now_stamp, stamp_cycles));
    end
  end

  function automatic bit pct(int p);
    return ($urandom % 100) < p;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Build a read the way the splitter cuts it
  function automatic void make_read();
    read_t r;
    sub_t s;
    int step;
    int base;
    int a;
    int e;
    int k;
    int preceding;
    int kind;
    r.first_sub = subs.size();
    r.rid = int'($urandom % 65536);
    r.otag = reads.size() % 1024;
    r.tc = urange(0, 7);
    r.attr = urange(0, 7);
    r.notag = force_notag || pct(notag_pct);
    r.zero = pct(zero_pct);
    r.fail_at = -1;
    r.seen = 0;
    r.finished = 1'b0;
    r.abort_mode = !cpl_mode;
    kind = urange(0, 9);
    r.addr = urange(0, 8191);
    if (r.zero) begin
      r.addr  = r.addr & ~3;
      r.total = 1;
    end else if (kind < 5) begin
      r.total = urange(1, 128);
    end else if (kind < 8) begin
      r.total = urange(1, 1024);
    end else begin
      r.total = urange(1024, 4096);
    end
    step = pct(50) ? 128 : 256;
    if (force_long) begin
      r.notag = 1'b0;
      r.zero = 1'b0;
      r.addr = 64;
      r.total = 4096;
      step = 128;
    end
    base   = r.addr & ~127;
    r.nsub = 0;
    if (!r.notag) begin
      preceding = 0;
      for (k = 0; base + k * step < r.addr + r.total; k++) begin
        a = (base + k * step > r.addr) ? base + k * step : r.addr;
        e = (base + (k + 1) * step < r.addr + r.total) ? base + (k + 1) * step : r.addr + r.total;
        if (e <= a) continue;
        s = '{default: 0};
        s.rd = reads.size();
        s.idx = r.nsub;
        s.start = a;
        s.sbytes = e - a;
        s.bcrem = r.total - preceding;
        s.first = r.nsub == 0;
        s.zero = r.zero;
        s.tag = -1;
        s.st = SUB_NEW;
        s.lack = s.sbytes;
        s.addr = a;
        s.completer = int'($urandom % 65536);
        s.fail_status = -1;
        if (pct(fail_pct)) begin
          s.fail_status = (urange(0, 3) == 0) ? urange(0, 7) : (pct(50) ? 1 : 4);
          if (s.fail_status == 0) s.fail_status = 4;
          s.fail_after = urange(0, 2);
          if (r.fail_at < 0) r.fail_at = r.nsub;
        end
        s.rcb = pct(50) ? 64 : 128;
        preceding += e - a;
        subs.push_back(s);
        r.nsub++;
      end
      subs[subs.size()-1].last = 1'b1;
    end
    if (r.notag) begin
      r.expect_count = 1;
    end else if (!cpl_mode && r.fail_at >= 0) begin
      r.expect_count = r.fail_at + 1;
    end else begin
      r.expect_count = r.nsub;
    end
    reads.push_back(r);
  endfunction

  function automatic logic [`MKB_TA_W-1:0] alloc_record(int rd, int si);
    logic [`MKB_TA_W-1:0] rec;
    rec = '0;
    rec[`MKB_TA_RID] = 16'(reads[rd].rid);
    rec[`MKB_TA_OTAG] = 10'(reads[rd].otag);
    rec[`MKB_TA_TC] = 3'(reads[rd].tc);
    rec[`MKB_TA_ATTR] = 3'(reads[rd].attr);
    rec[`MKB_TA_STAMP] = now_stamp;
    if (si < 0) begin
      rec[`MKB_TA_NOTAG]  = 1'b1;
      rec[`MKB_TA_FADDR]  = 12'(reads[rd].addr);
      rec[`MKB_TA_SBYTES] = 13'(reads[rd].total);
      rec[`MKB_TA_BCREM]  = 12'(reads[rd].total);
      rec[`MKB_TA_ZERO]   = reads[rd].zero;
      rec[`MKB_TA_FIRST]  = 1'b1;
      rec[`MKB_TA_LAST]   = 1'b1;
    end else begin
      rec[`MKB_TA_FADDR]  = 12'(subs[si].start);
      rec[`MKB_TA_SBYTES] = 13'(subs[si].sbytes);
      rec[`MKB_TA_BCREM]  = 12'(subs[si].bcrem);
      rec[`MKB_TA_ZERO]   = subs[si].zero;
      rec[`MKB_TA_FIRST]  = subs[si].first;
      rec[`MKB_TA_LAST]   = subs[si].last;
      if (!subs[si].first) rec[`MKB_TA_PREV] = 8'(subs[si-1].tag);
    end
    return rec;
  endfunction

  // A sub-request whose read is aborted ahead of it may end as an orphan
  function automatic bit doomed(int si);
    int rd = subs[si].rd;
    return reads[rd].abort_mode && reads[rd].fail_at >= 0 && subs[si].idx > reads[rd].fail_at;
  endfunction

  // Completion header for the next piece of a sub-request
  function automatic tlp_t next_piece(int si);
    tlp_t t;
    int cur;
    int stop;
    int len;
    int bound;
    logic [`MKB_HDR_W-1:0] h;
    t.sub = si;
    t.inject = INJ_NONE;
    t.ok = !pct(nullify_pct);
    t.inj_tag = subs[si].tag;
    h = '0;
    h[`MKB_H_TYPE] = `MKB_TYPE_CPL;
    h[`MKB_H_TC] = 3'(urange(0, 7));
    h[`MKB_H_RO] = pct(30);
    h[`MKB_H_EP] = pct(3);
    h[`MKB_H_CID] = 16'(subs[si].completer);
    h[`MKB_H_CRID] = 16'(OWN_RID);
    h[`MKB_H_CTAG] = 8'(subs[si].tag);
    h[`MKB_H_BCNT] = 12'(subs[si].lack);
    h[`MKB_H_LADDR] = 7'(subs[si].addr);
    t.held = -1;

    // Cut the next piece at a completion boundary
    cur = subs[si].addr;
    bound = (cur / subs[si].rcb + urange(1, 3)) * subs[si].rcb;
    stop = subs[si].start + subs[si].sbytes;
    if (subs[si].zero) begin
      len = 1;
      t.is_final = 1'b1;
    end else begin
      if (bound < stop) stop = bound;
      len = (((stop + 3) & ~3) - (cur & ~3)) / 4;
      t.is_final = stop == subs[si].start + subs[si].sbytes;
    end

    // A failing sub-request gets its error ahead of its last byte
    if (subs[si].fail_status >= 0 && (subs[si].good_sent >= subs[si].fail_after || t.is_final)) begin
      h[`MKB_H_FMT] = `MKB_FMT_3DW;
      h[`MKB_H_CSTATUS] = 3'(subs[si].fail_status);
      t.is_err = 1'b1;
      t.is_final = 1'b0;
      t.bytes = 0;
      t.halves = 1;
    end else begin
      h[`MKB_H_FMT] = `MKB_FMT_3DW_D;
      h[`MKB_H_LEN] = 10'(len);
      t.is_err = 1'b0;
      t.bytes = t.is_final ? subs[si].lack : stop - cur;
      t.halves = (3 + len + 15) / 16;
    end
    t.hdr = h;
    return t;
  endfunction

  // Pick a live sub-request that can take a completion now
  function automatic int pick_live(bit need_cid);
    int tries;
    int k;
    int si;
    for (tries = 0; tries < 8 && live.size() > 0; tries++) begin
      k  = urange(0, live.size() - 1);
      si = live[k];
      if (subs[si].done || subs[si].failed) begin
        live.delete(k);
        continue;
      end
      if (subs[si].busy || subs[si].ready_at > cycle) continue;
      if (need_cid && !subs[si].cid_known) continue;
      return si;
    end
    return -1;
  endfunction

  // Build a completion that the tracker must reject
  function automatic tlp_t inject_piece(int kind);
    tlp_t t;
    int   si;
    int   tag;
    int   k;
    t.sub = -1;
    t.inject = INJ_NONE;
    case (kind)
      INJ_NO_ENTRY: begin
        tag = urange(0, 255);
        if (owner[tag] >= 0) return t;
        t = '{default: 0};
        t.hdr = '0;
        t.hdr[`MKB_H_FMT] = `MKB_FMT_3DW_D;
        t.hdr[`MKB_H_TYPE] = `MKB_TYPE_CPL;
        t.hdr[`MKB_H_LEN] = 10'(urange(1, 16));
        t.hdr[`MKB_H_CRID] = 16'(OWN_RID);
        t.hdr[`MKB_H_CTAG] = 8'(tag);
        t.hdr[`MKB_H_BCNT] = 12'(4 * t.hdr[`MKB_H_LEN]);
        t.halves = (3 + int'(t.hdr[`MKB_H_LEN]) + 15) / 16;
        t.sub = -1;
        t.held = -1;
        t.inj_tag = tag;
      end
      INJ_RESERVED, INJ_ANSWERED: begin
        si = -1;
        for (k = 0; k < 32; k++) begin
          int c = urange(0, subs.size() - 1);
          if (subs[c].tag < 0 || owner[subs[c].tag] != c) continue;
          if (kind == INJ_RESERVED && subs[c].st == SUB_ALLOC) begin
            si = c;
            break;
          end
          if (kind == INJ_ANSWERED && subs[c].st == SUB_DEP && (subs[c].done || subs[c].failed)) begin
            si = c;
            break;
          end
        end
        if (si < 0) return t;
        t = '{default: 0};
        t.hdr = '0;
        t.hdr[`MKB_H_FMT] = `MKB_FMT_3DW_D;
        t.hdr[`MKB_H_TYPE] = `MKB_TYPE_CPL;
        t.hdr[`MKB_H_LEN] = 10'd1;
        t.hdr[`MKB_H_CRID] = 16'(OWN_RID);
        t.hdr[`MKB_H_CTAG] = 8'(subs[si].tag);
        t.hdr[`MKB_H_BCNT] = 12'(subs[si].sbytes);
        t.hdr[`MKB_H_LADDR] = 7'(subs[si].start);
        t.halves = 1;
        t.sub = -1;
        t.held = -1;
        t.inj_tag = subs[si].tag;
        if (kind == INJ_RESERVED) begin
          subs[si].hold++;
          t.held = si;
        end
      end
      default: begin
        si = pick_live(kind == INJ_COMPLETER);
        if (si < 0) return t;
        subs[si].busy = 1'b1;
        t = next_piece(si);
        t.hdr[`MKB_H_FMT] = `MKB_FMT_3DW_D;
        t.hdr[`MKB_H_CSTATUS] = `MKB_CPL_SC;
        if (int'(t.hdr[`MKB_H_LEN]) == 0) t.hdr[`MKB_H_LEN] = 10'd1;
        case (kind)
          INJ_REQUESTER:  t.hdr[`MKB_H_CRID] = 16'(OWN_RID ^ 16'h0100);
          INJ_COMPLETER:  t.hdr[`MKB_H_CID] = 16'(subs[si].cid ^ 16'h0001);
          INJ_BYTE_COUNT: t.hdr[`MKB_H_BCNT] = 12'(subs[si].lack + 4);
          INJ_LOWER_ADDR: t.hdr[`MKB_H_LADDR] = 7'(subs[si].addr ^ 7'h10);
          INJ_SHORT_END: begin
            // One DW that ends neither the sub-request nor a 64-byte block
            int stop = (subs[si].addr & ~3) + 4;
            if (stop % 64 == 0 || stop >= subs[si].start + subs[si].sbytes) begin
              subs[si].busy = 1'b0;
              t.inject = INJ_NONE;
              return t;
            end
            t.hdr[`MKB_H_LEN] = 10'd1;
          end
          default: begin
            t.hdr[`MKB_H_LEN] = 10'((((subs[si].start + subs[si].sbytes + 3) & ~3) -
                                      (subs[si].addr & ~3)) / 4 + 1);
          end
        endcase
        t.halves = (3 + int'(t.hdr[`MKB_H_LEN]) + 15) / 16;
        t.held = -1;
        subs[si].busy = 1'b1;
      end
    endcase
    t.inject = kind;
    t.ok = !pct(20);
    return t;
  endfunction

  // Apply a completion start to the model and predict its verdict
  function automatic void model_start(int h, tlp_t t);
    verdict_t v;
    v.tag = int'(t.hdr[`MKB_H_CTAG]);
    v.poison = t.hdr[`MKB_H_EP];
    if (t.inject != INJ_NONE) begin
      v.accept = 0;
      v.offset = -1;
    end else begin
      v.accept = (t.is_err) ? 0 : doomed(t.sub) ? 2 : 1;
      v.offset = (subs[t.sub].addr >> 2) & 63;
      subs[t.sub].busy = 1'b1;
    end
    verdicts[(cycle+3)*2+longint'(h)] = v;
  endfunction

  // Apply a completion end to the model
  function automatic void model_end(tlp_t t, int fence, bit fdone);
    int si = t.sub;
    if (t.inject != INJ_NONE) begin
      if (t.held >= 0) subs[t.held].hold--;
      if (si >= 0) subs[si].busy = 1'b0;
      if (t.ok) begin
        expect_unexp++;
        expect_log.push_back(t.hdr);
      end else begin
        inject_bad_end++;
      end
      return;
    end
    subs[si].busy = 1'b0;
    subs[si].ready_at = cycle + longint'(urange(0, 6));
    if (!t.ok) begin
      retries++;
      return;
    end
    subs[si].cid_known = 1'b1;
    subs[si].cid = subs[si].completer;
    if (t.is_err) begin
      subs[si].failed = 1'b1;
      return;
    end
    subs[si].good_sent++;
    subs[si].lack -= t.bytes;
    subs[si].addr += t.bytes;
    if (t.is_final) begin
      subs[si].done = 1'b1;
      subs[si].lack = 0;
      subs[si].fence = fence;
      subs[si].end_cycle = cycle;
      subs[si].fdone = fdone || t.hdr[`MKB_H_RO];
    end
  endfunction

  // Drive one beat of completion lanes
  task automatic drive_stream();
    tlp_t t;
    int   si;
    s_cs_valid = '0;
    s_ce_valid = '0;
    s_ce_ok = '0;
    last_end_tag = -1;
    if (pct(idle_pct)) return;
    for (int h = 0; h < 2; h++) begin
      if (!tlp_active) begin
        if (h == 1 && pct(20)) continue;
        t.sub = -1;
        t.inject = INJ_NONE;
        if (pct(inject_pct)) begin
          int kind = urange(0, INJ_KINDS - 1);
          t = inject_piece(kind);
          if (t.inject != INJ_NONE) inject_count[kind]++;
        end
        if (t.inject == INJ_NONE) begin
          si = pick_live(1'b0);
          if (si < 0) continue;
          t = next_piece(si);
        end
        if (h == 1 && last_end_tag == int'(t.hdr[`MKB_H_CTAG])) same_beat++;
        tlp_cur = t;
        tlp_active = 1'b1;
        tlp_left = t.halves;
        s_cs_valid[h] = 1'b1;
        s_cs_hdr[`MKB_HDR_W*h+:`MKB_HDR_W] = t.hdr;
        model_start(h, t);
      end
      tlp_left--;
      if (tlp_left == 0) begin
        int fence = urange(0, 65535);
        bit fdone = pct(50);
        s_ce_valid[h] = 1'b1;
        s_ce_ok[h] = tlp_cur.ok;
        s_ce_fence[`MKB_FENCE_W*h+:`MKB_FENCE_W] = 16'(fence);
        s_ce_fdone[h] = fdone;
        model_end(tlp_cur, fence, fdone);
        if (h == 0 && tlp_cur.ok) last_end_tag = int'(tlp_cur.hdr[`MKB_H_CTAG]);
        if (tlp_cur.ok && tlp_cur.inject == INJ_NONE && doomed(tlp_cur.sub)) orphan_ends++;
        tlp_active = 1'b0;
      end
    end
  endtask

  // Splitter model: one read at a time, its tags in separate handshakes
  task automatic drive_split();
    int rd;
    int si;
    s_alloc_valid = 1'b0;
    if (split_read < 0) begin
      if (reads_made >= reads_target) return;
      make_read();
      reads_made++;
      split_read = reads.size() - 1;
      split_next = 0;
    end
    rd = split_read;
    if (split_gap > 0) begin
      split_gap--;
      return;
    end
    if (reads[rd].notag) begin
      s_alloc_rec = alloc_record(rd, -1);
    end else begin
      if (split_next == 0 && int'(free_count) < reads[rd].nsub) return;
      s_alloc_rec = alloc_record(rd, reads[rd].first_sub + split_next);
    end
    s_alloc_valid = 1'b1;
  endtask

  // Take the allocation handshake
  task automatic take_alloc();
    int rd = split_read;
    int si;
    int tag;
    if (!(s_alloc_valid && s_alloc_ready)) return;
    if (reads[rd].notag) begin
      split_read = -1;
      split_gap  = urange(0, 2);
      return;
    end
    si  = reads[rd].first_sub + split_next;
    tag = int'(s_alloc_tag);
    if (owner[tag] >= 0) begin
      int old = owner[tag];
      check(doomed(old) && (subs[old].done || subs[old].failed || subs[old].st == SUB_DROP),
            $sformatf("tag %0d handed out while sub %0d still holds it", tag, old));
    end
    if (!subs[si].first && subs[si-1].answered) hand_overs++;
    owner[tag]   = si;
    subs[si].tag = tag;
    subs[si].st  = SUB_ALLOC;
    order_q.push_back(si);
    order_leave.push_back(-1);
    order_ready.push_back(cycle + longint'(DEP_DELAY) + longint'(urange(0, 40)));
    if (split_next == 0) first_alloc = cycle;
    last_alloc = cycle;
    split_next++;
    if (split_next == reads[rd].nsub) begin
      split_read = -1;
      split_gap  = urange(0, 3);
    end else begin
      split_gap = pct(long_gap_pct) ? urange(50, 200) : pct(alloc_gap_pct) ? urange(1, 3) : 0;
    end
  endtask

  // Queue model of the egress side. A sub-request is sent or dropped at its
  // turn, and a sent one may take a while to leave, so it can be cancelled
  // on the way out.
  task automatic drive_order();
    int deps = 0;
    bit dropped = 1'b0;
    s_dep_valid = '0;
    s_npdrop_valid = 1'b0;
    for (int k = 0; k < order_q.size() && deps < 2; k++) begin
      int si = order_q[k];
      int tag = subs[si].tag;
      if (order_ready[k] > cycle) continue;
      if (order_leave[k] < 0) begin
        if (cancel_vec[tag]) begin
          if (dropped) continue;
          s_npdrop_valid = 1'b1;
          s_npdrop_tag   = 8'(tag);
          drops++;
          subs[si].st = SUB_DROP;
          owner[tag] = -1;
          dropped = 1'b1;
          order_q.delete(k);
          order_ready.delete(k);
          order_leave.delete(k);
          k--;
          continue;
        end
        order_leave[k] = pct(race_pct) ? cycle + longint'(urange(1, 30)) : cycle;
      end
      if (order_leave[k] > cycle || subs[si].hold > 0) continue;
      check(!cancel_vec[tag] || doomed(si), $sformatf("tag %0d of a healthy read is cancelled", tag
            ));
      if (cancel_vec[tag]) race_deps++;
      s_dep_valid[deps] = 1'b1;
      s_dep_tag[8*deps+:8] = 8'(tag);
      deps++;
      subs[si].st = SUB_DEP;
      subs[si].ready_at = cycle + longint'(CPL_DELAY) + longint'(urange(0, 30));
      live.push_back(si);
      order_q.delete(k);
      order_ready.delete(k);
      order_leave.delete(k);
      k--;
    end
  endtask

  // Emitter model: take records, check them, free their slots later
  task automatic take_em();
    logic [`MKB_EM_W-1:0] rec;
    int rd;
    int si;
    int kind;
    int status;
    if (!(m_em_valid && m_em_ready)) return;
    rec = m_em_rec;
    records_seen++;
    rd = -1;
    for (int k = reads.size() - 1; k >= 0; k--) begin
      if (reads[k].rid == int'(rec[`MKB_EM_RID]) && reads[k].otag == int'(rec[`MKB_EM_OTAG]) &&
          !reads[k].finished) begin
        rd = k;
        break;
      end
    end
    check(rd >= 0, $sformatf(
          "record for no open read (rid %h otag %0d)", rec[`MKB_EM_RID], rec[`MKB_EM_OTAG]));
    if (rd < 0) return;
    check(int'(rec[`MKB_EM_TC]) == reads[rd].tc && int'(rec[`MKB_EM_ATTR]) == reads[rd].attr,
          "record TC or attributes");
    if (reads[rd].notag) begin
      check(rec[`MKB_EM_NOSLOT] == 1'b1, "read without tags answered with a slot");
      check(rec[`MKB_EM_KIND] == (cpl_mode ? `MKB_EMK_ONES : `MKB_EMK_FAIL),
            "kind of an answer without tags");
      check(cpl_mode || rec[`MKB_EM_STATUS] == `MKB_CPL_CA, "status of an answer without tags");
      check(
          int'(rec[`MKB_EM_SBYTES]) == reads[rd].total &&
            int'(rec[`MKB_EM_BCREM]) == reads[rd].total % 4096 &&
            int'(rec[`MKB_EM_FADDR]) == reads[rd].addr % 4096 && rec[`MKB_EM_ZERO] == reads[rd].zero,
          "byte fields of an answer without tags");
      reads[rd].seen++;
      reads[rd].finished = 1'b1;
      return;
    end
    si = reads[rd].first_sub + reads[rd].seen;
    check(rec[`MKB_EM_NOSLOT] == 1'b0, "tagged read answered without a slot");
    check(int'(rec[`MKB_EM_SLOT]) == subs[si].tag, $sformatf(
          "read %0d record %0d names slot %0d, chain order expects %0d",
          rd,
          reads[rd].seen,
          rec[`MKB_EM_SLOT],
          subs[si].tag
          ));
    kind = subs[si].fail_status >= 0 ? (cpl_mode ? int'(`MKB_EMK_ONES) : int'(`MKB_EMK_FAIL)) :
        int'(`MKB_EMK_DATA);
    check(int'(rec[`MKB_EM_KIND]) == kind, $sformatf(
          "record kind %0d, expected %0d", rec[`MKB_EM_KIND], kind));
    if (kind == int'(`MKB_EMK_DATA)) begin
      check(subs[si].done, "data record ahead of the commit of the last byte");
      if (subs[si].first && cycle - subs[si].end_cycle < min_head_latency) begin
        min_head_latency = cycle - subs[si].end_cycle;
      end
      if (cycle - subs[si].end_cycle < min_latency) min_latency = cycle - subs[si].end_cycle;
      check(int'(rec[`MKB_EM_FENCE]) == subs[si].fence && rec[`MKB_EM_FDONE] == subs[si].fdone,
            "fence of the finishing completion");
    end else begin
      check(subs[si].failed, "failure record ahead of the commit of the error completion");
    end
    status = subs[si].fail_status == 1 ? 1 : 4;
    check(kind != int'(`MKB_EMK_FAIL) || int'(rec[`MKB_EM_STATUS]) == status, "failure status");
    check(kind == int'(`MKB_EMK_FAIL) || rec[`MKB_EM_STATUS] == `MKB_CPL_SC, "success status");
    check(
        int'(rec[`MKB_EM_SBYTES]) == subs[si].sbytes &&
          int'(rec[`MKB_EM_BCREM]) == subs[si].bcrem % 4096 &&
          int'(rec[`MKB_EM_FADDR]) == subs[si].start % 4096 && rec[`MKB_EM_ZERO] == subs[si].zero,
        "byte fields of a record");
    subs[si].answered = 1'b1;
    reads[rd].seen++;
    if (reads[rd].seen == reads[rd].expect_count) reads[rd].finished = 1'b1;
    free_q.push_back(si);
    free_ready.push_back(cycle + longint'(urange(1, 20)));
  endtask

  // Free answered slots, only once the successor holds its tag
  task automatic drive_free();
    s_free_valid = 1'b0;
    for (int k = 0; k < free_q.size(); k++) begin
      int si = free_q[k];
      if (free_ready[k] > cycle) continue;
      if (!subs[si].last && subs[si+1].st == SUB_NEW) continue;
      s_free_valid = 1'b1;
      s_free_slot = 8'(subs[si].tag);
      subs[si].freed = 1'b1;
      owner[subs[si].tag] = -1;
      free_q.delete(k);
      free_ready.delete(k);
      break;
    end
  endtask

  // Check the verdicts and the unexpected-completion reports
  task automatic observe();
    for (int h = 0; h < 2; h++) begin
      longint key = cycle * 2 + longint'(h);
      if (verdicts.exists(key)) begin
        verdict_t v = verdicts[key];
        check(m_cv_valid[h], $sformatf("no verdict in half %0d for tag %0d", h, v.tag));
        if (m_cv_valid[h]) begin
          check(int'(m_cv_slot[8*h+:8]) == v.tag, "verdict slot");
          check(m_cv_poison[h] == v.poison, "verdict poison");
          if (v.accept != 2) begin
            check(int'(m_cv_accept[h]) == v.accept, $sformatf(
                  "verdict accept %0d for tag %0d, expected %0d", m_cv_accept[h], v.tag, v.accept));
          end
          if (v.offset >= 0) begin
            check(int'(m_cv_offset[6*h+:6]) == v.offset, $sformatf(
                  "verdict offset %0d, expected %0d", m_cv_offset[6*h+:6], v.offset));
          end
        end
        verdicts.delete(key);
      end else begin
        check(!m_cv_valid[h], $sformatf("verdict in half %0d without a start", h));
      end
    end
    if (m_evt[`MKB_EVT_CPL_UNEXP]) seen_unexp++;
    if (m_log_valid) begin
      check(m_log_code == `MKB_EVT_CPL_UNEXP, "log code");
      // Headers that found the log queue full are skipped in a burst
      while (log_subset && expect_log.size() > 0 && m_log_hdr != expect_log[0]) begin
        void'(expect_log.pop_front());
        logs_skipped++;
      end
      if (expect_log.size() > 0) begin
        check(m_log_hdr == expect_log[0], $sformatf(
              "logged header %h, expected %h", m_log_hdr, expect_log[0]));
        void'(expect_log.pop_front());
      end else begin
        check(1'b0, "log of an unexpected completion that was not injected");
      end
    end
  endtask

  // One cycle of the environment
  task automatic step();
    @(negedge clk);
    cycle++;
    observe();
    m_em_ready = pct(em_ready_pct);
    drive_split();
    drive_order();
    drive_free();
    drive_stream();
    #1;
    take_alloc();
    take_em();
    if (cycle > WATCHDOG) begin
      $display("tb_mkb_tag: watchdog tripped at cycle %0d", cycle);
      $display("tb_mkb_tag: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_mkb_tag: watchdog");
    end
  endtask

  function automatic bit quiet();
    if (split_read >= 0 || reads_made < reads_target) return 1'b0;
    if (order_q.size() != 0 || free_q.size() != 0 || tlp_active) return 1'b0;
    foreach (reads[k]) if (!reads[k].finished) return 1'b0;
    foreach (live[k]) if (!subs[live[k]].done && !subs[live[k]].failed) return 1'b0;
    return 1'b1;
  endfunction

  // Run a batch of reads and wait until everything has returned
  task automatic run_phase(string name, int count, bit mode);
    longint start = cycle;
    longint limit;
    longint progress;
    int last_records;
    int stuck_shown = 0;
    cpl_mode = mode;
    reads_target = reads_made + count;
    $display("tb_mkb_tag: phase %s, %0d reads, %s mode", name, count,
             mode ? "all-ones" : "completer-abort");
    limit = cycle + 60000 + 200 * count;
    progress = cycle;
    last_records = records_seen;
    while (!quiet() && cycle < limit && cycle - progress < 5000) begin
      step();
      if (records_seen != last_records) begin
        progress = cycle;
        last_records = records_seen;
      end
      if ((cycle - start) % 10000 == 0) begin
        $display("tb_mkb_tag:   cycle %0d, %0d reads made, %0d records, free count %0d", cycle,
                 reads_made, records_seen, free_count);
        $fflush;
      end
    end
    check(quiet(), $sformatf("phase %s did not drain (%0d records seen)", name, records_seen));
    if (!quiet()) begin
      foreach (reads[k]) begin
        if (!reads[k].finished && stuck_shown < 5) begin
          $display("tb_mkb_tag: read %0d open, %0d of %0d records, first sub %0d of %0d", k,
                   reads[k].seen, reads[k].expect_count, reads[k].first_sub, reads[k].nsub);
          stuck_shown++;
        end
      end
      $display("tb_mkb_tag: %0d passed, %0d failed", passed, failed);
      $finish;
    end
    inject_pct = 0;
    repeat (40) step();
    check(free_count == 9'd256, $sformatf("free count %0d at quiescence", free_count));
    check(cancel_vec == '0, "cancelled tags left at quiescence");
    check(verdicts.size() == 0, "verdicts missing");
    check(expect_unexp == seen_unexp, $sformatf(
          "unexpected completions counted %0d, expected %0d", seen_unexp, expect_unexp));
    check(expect_log.size() == 0, $sformatf(
          "%0d unexpected completions not logged", expect_log.size()));
    for (int k = 0; k < 256; k++) begin
      if (owner[k] >= 0) begin
        int si = owner[k];
        check(doomed(si) || subs[si].freed, $sformatf("tag %0d still owned by sub %0d", k, si));
      end
    end
    $display("tb_mkb_tag: phase %s done at cycle %0d, %0d records, %0d unexpected, %0d retries",
             name, cycle, records_seen, seen_unexp, retries);
    $fflush;
  endtask

  // Reset in mid-traffic, then take a read in the first cycle after it
  task automatic reset_phase();
    $display("tb_mkb_tag: phase reset under traffic");
    cpl_mode = 1'b0;
    reads_target = reads_made + 100000;
    repeat (3000) step();

    // Hold reset and check that nothing is offered or accepted
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    s_alloc_valid = 1'b0;
    s_dep_valid = '0;
    s_npdrop_valid = 1'b0;
    s_free_valid = 1'b0;
    s_cs_valid = '0;
    s_ce_valid = '0;
    m_em_ready = 1'b1;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      check(!s_alloc_ready && !m_em_valid, "handshake offered in reset");
      check(m_cv_valid == 2'b00 && !m_log_valid, "verdict or log in reset");
    end

    // Forget everything in flight
    foreach (reads[k]) reads[k].finished = 1'b1;
    foreach (owner[k]) owner[k] = -1;
    order_q.delete();
    order_ready.delete();
    order_leave.delete();
    free_q.delete();
    free_ready.delete();
    live.delete();
    verdicts.delete();
    expect_log.delete();
    expect_unexp = seen_unexp;
    tlp_active = 1'b0;
    split_read = -1;
    split_gap = 0;
    reads_target = reads_made;

    // Offer a read without tags in the first cycle out of reset
    rst_n = 1'b1;
    check(free_count == 9'd256 && cancel_vec == '0, "tag state after reset");
    force_notag  = 1'b1;
    reads_target = reads_made + 1;
    drive_split();
    force_notag = 1'b0;
    #1;
    check(s_alloc_valid && s_alloc_ready, "read not taken in the first cycle after reset");
    take_alloc();
    run_phase("after reset", 150, 1'b0);
  endtask

  // Two unexpected completions in every beat, more than the log can take
  task automatic burst_phase();
    tlp_t t;
    $display("tb_mkb_tag: phase unexpected burst");
    log_subset = 1'b1;
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      cycle++;
      observe();
      for (int h = 0; h < 2; h++) begin
        t = '{default: 0};
        t.sub = -1;
        t.held = -1;
        t.inject = INJ_NO_ENTRY;
        t.ok = 1'b1;
        t.hdr = '0;
        t.hdr[`MKB_H_FMT] = `MKB_FMT_3DW_D;
        t.hdr[`MKB_H_TYPE] = `MKB_TYPE_CPL;
        t.hdr[`MKB_H_LEN] = 10'(urange(1, 13));
        t.hdr[`MKB_H_CRID] = 16'(OWN_RID);
        t.hdr[`MKB_H_CTAG] = 8'(urange(0, 255));
        t.hdr[`MKB_H_BCNT] = 12'(n);
        s_cs_valid[h] = 1'b1;
        s_cs_hdr[`MKB_HDR_W*h+:`MKB_HDR_W] = t.hdr;
        s_ce_valid[h] = 1'b1;
        s_ce_ok[h] = 1'b1;
        model_start(h, t);
        model_end(t, 0, 1'b0);
      end
    end
    @(negedge clk);
    cycle++;
    observe();
    s_cs_valid = '0;
    s_ce_valid = '0;
    repeat (200) begin
      @(negedge clk);
      cycle++;
      observe();
    end
    check(expect_unexp == seen_unexp, $sformatf(
          "burst counted %0d, expected %0d", seen_unexp, expect_unexp));
    check(logs_skipped + expect_log.size() > 0, "burst did not overflow the log");
    $display("tb_mkb_tag: burst of 80 taken, %0d headers not logged",
             logs_skipped + expect_log.size());
    expect_log.delete();
    log_subset = 1'b0;
  endtask

  // One read of 33 sub-requests allocated back to back on idle tags
  task automatic rate_phase();
    int nsub;
    alloc_gap_pct = 0;
    long_gap_pct = 0;
    force_long = 1'b1;
    run_phase("allocation rate", 1, 1'b1);
    force_long = 1'b0;
    nsub = reads[reads.size()-1].nsub;
    check(nsub == 33 && last_alloc - first_alloc == longint'(nsub - 1), $sformatf(
          "%0d tags took %0d cycles", nsub, last_alloc - first_alloc + 1));
    $display("tb_mkb_tag: %0d tags handed out in %0d cycles", nsub, last_alloc - first_alloc + 1);
  endtask

  // Phase knobs
  task automatic knobs(int traffic);
    inject_pct = traffic == 0 ? 4 : 8;
    nullify_pct = 5;
    fail_pct = traffic == 2 ? 12 : 4;
    em_ready_pct = traffic == 1 ? 35 : 85;
    idle_pct = 10;
    alloc_gap_pct = 30;
    long_gap_pct = traffic == 2 ? 10 : 2;
    notag_pct = 4;
    zero_pct = 3;
    race_pct = 20;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mkb_tag: seed %0d", seed);
    foreach (owner[k]) owner[k] = -1;
    foreach (inject_count[k]) inject_count[k] = 0;
    egress_fcfg[`MKB_FC_BUS] = 8'(OWN_BUS);
    egress_fcfg[`MKB_FC_DEV] = 5'(OWN_DEV);
    egress_fcfg[`MKB_FC_BUS_VALID] = 1'b1;
    knobs(0);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(free_count == 9'd256, "free count after reset");

    knobs(0);
    rate_phase();
    knobs(0);
    run_phase("completer-abort", 300, 1'b0);
    knobs(1);
    run_phase("backpressure", 200, 1'b0);
    knobs(2);
    run_phase("all-ones", 300, 1'b1);
    knobs(2);
    run_phase("failures", 200, 1'b0);
    knobs(0);
    reset_phase();
    burst_phase();

    $display("tb_mkb_tag: injected no-entry %0d, reserved %0d, answered %0d, requester %0d",
             inject_count[0], inject_count[1], inject_count[2], inject_count[3]);
    $display("tb_mkb_tag: injected completer %0d, byte count %0d, lower address %0d, too long %0d",
             inject_count[4], inject_count[5], inject_count[6], inject_count[7]);
    $display("tb_mkb_tag: injected short end %0d", inject_count[8]);
    $display("tb_mkb_tag: %0d same-tag starts after an end in one beat, %0d hand-overs", same_beat,
             hand_overs);
    $display("tb_mkb_tag: %0d drops, %0d departures of cancelled tags, %0d ends of doomed reads",
             drops, race_deps, orphan_ends);
    $display("tb_mkb_tag: %0d injected ends nullified, %0d records", inject_bad_end, records_seen);
    $display("tb_mkb_tag: shortest time from a final end to its data record %0d cycles",
             min_latency);
    $display("tb_mkb_tag: shortest time for the first sub-request of a read %0d cycles",
             min_head_latency);
    $display("tb_mkb_tag: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
