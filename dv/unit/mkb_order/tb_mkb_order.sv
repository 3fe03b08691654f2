// Ordering queue unit testbench

`include "mkb_defs.vh"

module tb_mkb_order;

  localparam int HDR_W = `MKB_FC_HDR_W;
  localparam int DATA_W = `MKB_FC_DATA_W;
  localparam int PH = 0;
  localparam int PD = 1;
  localparam int CPLH = 2;
  localparam int CPLD = 3;
  localparam longint WATCHDOG = 120000;
  localparam int LIVENESS_LIMIT = 16;
  localparam int MAX_ERRORS_SHOWN = 20;

  typedef logic [`MKB_Q_W-1:0] rec_t;

  typedef struct {
    rec_t   rec;
    bit     retire;
    longint rcnt;
    bit     bad_par;
    bit     pbuf;
    bit     last;
    bit     drop_ok;
    bit     flushed;
    bit     seen_down;
    longint taken_cycle;
    bit     check_latency;
  } posted_item_t;

  typedef struct {
    rec_t   rec;
    bit     bad_par;
    bit     drop_ok;
    bit     seen_down;
    longint fence_abs;
  } local_item_t;

  typedef struct {
    int   cls;
    int   hdr;
    int   data;
    rec_t rec;
  } charge_t;

  // Ports
  logic                      clk = 1'b0;
  logic                      rst_n;
  logic                      down = 1'b0;
  logic                      usable = 1'b1;
  logic [         HDR_W-1:0] s_fc_ph;
  logic [        DATA_W-1:0] s_fc_pd;
  logic [         HDR_W-1:0] s_fc_nph;
  logic [        DATA_W-1:0] s_fc_npd;
  logic [         HDR_W-1:0] s_fc_cplh;
  logic [        DATA_W-1:0] s_fc_cpld;
  logic [               5:0] s_fc_inf;
  logic                      s_pq_valid = 1'b0;
  wire                       s_pq_ready;
  rec_t                      s_pq_rec;
  logic                      s_lq_valid = 1'b0;
  wire                       s_lq_ready;
  rec_t                      s_lq_rec;
  wire                       m_tx_valid;
  logic                      m_tx_ready = 1'b1;
  wire  [      `MKB_Q_W-1:0] m_tx_rec;
  logic                      s_unc_valid = 1'b0;
  logic [               1:0] s_unc_cls;
  logic [         HDR_W-1:0] s_unc_hdr;
  logic [        DATA_W-1:0] s_unc_data;
  wire                       m_odisc_valid;
  wire  [`MKB_PB_SLOT_W-1:0] m_odisc_slot;
  wire  [  `MKB_FENCE_W-1:0] retired_cnt;
  wire                       lcpl_done;
  wire  [    `MKB_EVT_N-1:0] m_evt;

  always #5 clk = ~clk;

  mkb_order u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .usable(usable),
      .s_fc_ph(s_fc_ph),
      .s_fc_pd(s_fc_pd),
      .s_fc_nph(s_fc_nph),
      .s_fc_npd(s_fc_npd),
      .s_fc_cplh(s_fc_cplh),
      .s_fc_cpld(s_fc_cpld),
      .s_fc_inf(s_fc_inf),
      .s_pq_valid(s_pq_valid),
      .s_pq_ready(s_pq_ready),
      .s_pq_rec(s_pq_rec),
      .s_lq_valid(s_lq_valid),
      .s_lq_ready(s_lq_ready),
      .s_lq_rec(s_lq_rec),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .m_tx_rec(m_tx_rec),
      .s_unc_valid(s_unc_valid),
      .s_unc_cls(s_unc_cls),
      .s_unc_hdr(s_unc_hdr),
      .s_unc_data(s_unc_data),
      .m_odisc_valid(m_odisc_valid),
      .m_odisc_slot(m_odisc_slot),
      .retired_cnt(retired_cnt),
      .lcpl_done(lcpl_done),
      .m_evt(m_evt)
  );

  // Model state
  posted_item_t posted_model[$];
  local_item_t local_model[$];
  charge_t settling[$];
  posted_item_t posted_directed[$];
  local_item_t local_directed[$];
  posted_item_t posted_pending;
  local_item_t local_pending;

  longint cycle = 0;
  longint taken_total;
  longint model_retired;
  longint dut_retired_abs;
  longint dut_retired_hist[0:2];
  longint max_fence_abs;
  logic [`MKB_FENCE_W-1:0] retired_prev;
  int passed = 0;
  int failed = 0;

  // Receiver credit model, unwrapped
  int cap[4];
  int consumed[4];
  int settled[4];
  int returned[4];
  int return_pct[4];
  bit inf_flag[4];
  int limit_prev[4];
  int limit_now[4];
  int type_width[4] = '{HDR_W, DATA_W, HDR_W, DATA_W};

  // Knobs
  int pq_pct;
  int retire_pct;
  int retire_big_pct;
  int local_posted_pct;
  int lq_pct;
  int ready_pct;
  int parity_mode;
  int parity_pct;
  int usable_toggle_pct;
  int down_pct;
  int unc_pct;
  int fence_back;
  int fence_ahead;
  bit fence_from_retired;
  int down_left;
  bit usable_hold;
  int quiet_after_down;
  bit link_init_request;
  int next_cap[4];
  bit next_inf[4];

  // Observation state
  bit prev_valid;
  bit prev_ready;
  rec_t prev_rec;
  int posted_offers;
  int local_offers;
  int odisc_count;
  int silent_drops;
  int takebacks;
  int local_drops;
  int local_wait;
  int posted_wait;
  int next_slot;
  int pieces_left;
  int current_slot;
  longint seq;

  // Checks
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_ERRORS_SHOWN) $display("tb_mkb_order: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int wrap(int value, int width);
    return value & ((1 << width) - 1);
  endfunction

  function automatic bit fits(int limit, int used, int need, int width);
    return wrap(limit - used - need, width) <= (1 << (width - 1));
  endfunction

  function automatic int data_need(rec_t rec);
    logic [2:0] fmt;
    int length;
    fmt = rec[31:29];
    length = int'(rec[9:0]);
    if (length == 0) length = 1024;
    if (fmt == `MKB_FMT_3DW_D || fmt == `MKB_FMT_4DW_D) return (length + 3) / 4;
    return 0;
  endfunction

  // Compare records without the charge, which replaces spent fence bits
  function automatic rec_t no_charge(rec_t rec);
    rec[`MKB_Q_CHG_HDR:226] = '0;
    return rec;
  endfunction

  function automatic bit is_completion(rec_t rec);
    logic [127:0] hdr;
    hdr = rec[`MKB_Q_HDR];
    return hdr[`MKB_H_TYPE] == `MKB_TYPE_CPL;
  endfunction

  // Header parity, optionally corrupted in one checked DW
  function automatic rec_t set_parity(rec_t rec, bit corrupt);
    logic [127:0] hdr;
    logic [3:0] parity;
    logic [2:0] fmt;
    int dw_count;
    hdr = rec[`MKB_Q_HDR];
    fmt = hdr[`MKB_H_FMT];
    for (int dw = 0; dw < 4; dw++) parity[dw] = ^hdr[32*dw+:32];
    dw_count = (fmt == `MKB_FMT_4DW || fmt == `MKB_FMT_4DW_D) ? 4 : 3;
    if (dw_count == 3) parity[3] = 1'($urandom);
    if (corrupt) parity[$urandom_range(dw_count-1, 0)] ^= 1'b1;
    rec[`MKB_Q_HPAR] = parity;
    return rec;
  endfunction

  function automatic bit want_parity_error(bit pbuf);
    if (parity_mode == 0) return 0;
    if (parity_mode == 2 && pbuf) return 0;
    return ($urandom_range(99, 0) < parity_pct);
  endfunction

  // Item generators
  function automatic posted_item_t make_retire(int count);
    posted_item_t item;
    item = '{default: 0};
    item.rec = `MKB_Q_W'({8{$urandom}});
    item.rec[`MKB_Q_KIND] = `MKB_KIND_RETIRE;
    item.rec[`MKB_Q_RCNT] = 7'(count);
    item.retire = 1;
    item.rcnt = longint'(count);
    return item;
  endfunction

  function automatic posted_item_t make_posted();
    posted_item_t item;
    logic [127:0] hdr;
    int length;
    item = '{default: 0};
    hdr = {$urandom, $urandom, $urandom, $urandom};
    hdr[95:64] = 32'(seq);
    seq++;
    item.rec = `MKB_Q_W'({8{$urandom}});
    item.rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
    if (pieces_left == 0 && $urandom_range(99, 0) < local_posted_pct) begin
      // PME_TO_Ack or an interrupt write made on this side
      if ($urandom_range(1, 0) == 0) begin
        hdr[`MKB_H_FMT] = `MKB_FMT_4DW;
        hdr[`MKB_H_TYPE] = `MKB_TYPE_MSG_LOC;
        hdr[`MKB_H_LEN] = 10'd0;
        hdr[`MKB_H_MSGCODE] = `MKB_MSG_PME_TO_ACK;
        item.rec[`MKB_Q_SRC] = `MKB_SRC_NONE;
      end else begin
        hdr[`MKB_H_FMT] = `MKB_FMT_3DW_D;
        hdr[`MKB_H_TYPE] = `MKB_TYPE_MEM;
        hdr[`MKB_H_LEN] = 10'd1;
        item.rec[`MKB_Q_SRC] = `MKB_SRC_INLINE;
      end
      item.rec[`MKB_Q_LAST] = 1'b1;
      item.rec[`MKB_Q_RCNT] = 7'($urandom_range(1, 0));
      item.pbuf = 0;
      item.last = 1;
    end else begin
      if (pieces_left == 0) begin
        pieces_left = $urandom_range(3, 1);
        current_slot = next_slot;
        next_slot = (next_slot + 1) % 64;
      end
      pieces_left--;
      // Length 0 (1024 DW) only where the data window can ever hold it
      length = (cap[PD] >= 300 && $urandom_range(99, 0) < 2) ? 0 : $urandom_range(128, 1);
      hdr[`MKB_H_FMT] = ($urandom_range(1, 0) == 1) ? `MKB_FMT_4DW_D : `MKB_FMT_3DW_D;
      hdr[`MKB_H_TYPE] = `MKB_TYPE_MEM;
      hdr[`MKB_H_LEN] = 10'(length);
      item.rec[`MKB_Q_SRC] = `MKB_SRC_PBUF;
      item.rec[`MKB_Q_SLOT] = 6'(current_slot);
      item.rec[`MKB_Q_LAST] = (pieces_left == 0);
      item.rec[`MKB_Q_RCNT] = (pieces_left == 0) ? 7'd1 : 7'd0;
      item.pbuf = 1;
      item.last = (pieces_left == 0);
    end
    item.rec[`MKB_Q_HDR] = hdr;
    item.bad_par = want_parity_error(item.pbuf);
    item.rec = set_parity(item.rec, item.bad_par);
    item.rcnt = longint'(item.rec[`MKB_Q_RCNT]);
    return item;
  endfunction

  function automatic local_item_t make_local(longint fence_abs);
    local_item_t item;
    logic [127:0] hdr;
    item = '{default: 0};
    hdr = {$urandom, $urandom, $urandom, $urandom};
    hdr[95:64] = 32'(seq);
    seq++;
    item.rec = '0;
    if ($urandom_range(1, 0) == 0) begin
      hdr[`MKB_H_FMT] = `MKB_FMT_3DW_D;
      hdr[`MKB_H_LEN] = 10'($urandom_range(2, 1));
      item.rec[`MKB_Q_SRC] = `MKB_SRC_INLINE;
    end else begin
      hdr[`MKB_H_FMT] = `MKB_FMT_3DW;
      hdr[`MKB_H_LEN] = 10'd0;
      item.rec[`MKB_Q_SRC] = `MKB_SRC_NONE;
    end
    hdr[`MKB_H_TYPE] = `MKB_TYPE_CPL;
    item.rec[`MKB_Q_HDR] = hdr;
    item.rec[`MKB_Q_DATA] = {$urandom, $urandom};
    item.rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
    item.rec[`MKB_Q_FENCE] = 16'(fence_abs);
    item.fence_abs = fence_abs;
    item.bad_par = want_parity_error(0);
    item.rec = set_parity(item.rec, item.bad_par);
    if (fence_abs > max_fence_abs) max_fence_abs = fence_abs;
    return item;
  endfunction

  function automatic longint random_fence();
    longint fence_abs;
    fence_abs = (fence_from_retired ? model_retired : taken_total) -
        longint'($urandom_range(fence_back, 0)) + longint'($urandom_range(fence_ahead, 0));
    if (fence_abs < 0) fence_abs = 0;
    return fence_abs;
  endfunction

  // Posted resolution helpers
  function automatic bit silent(posted_item_t item);
    return !item.retire && item.drop_ok && !(item.pbuf && item.last);
  endfunction

  function automatic void free_retires();
    while (posted_model.size() > 0 && posted_model[0].retire) begin
      model_retired += posted_model[0].rcnt;
      void'(posted_model.pop_front());
    end
  endfunction

  function automatic void drop_silent_head();
    model_retired += posted_model[0].rcnt;
    silent_drops++;
    void'(posted_model.pop_front());
  endfunction

  function automatic bit tlp_queued();
    foreach (posted_model[index]) if (!posted_model[index].retire) return 1;
    return 0;
  endfunction

  // Link (re)initialization of the credit model
  function automatic void link_reset_credits();
    for (int kind = 0; kind < 4; kind++) begin
      consumed[kind] = 0;
      settled[kind] = 0;
      returned[kind] = 0;
      cap[kind] = next_cap[kind];
      inf_flag[kind] = next_inf[kind];
    end
    settling.delete();
  endfunction

  function automatic bit credits_ok(bit posted, rec_t rec, bit use_prev);
    int header = posted ? PH : CPLH;
    int data = posted ? PD : CPLD;
    int header_limit = use_prev ? limit_prev[header] : limit_now[header];
    int data_limit = use_prev ? limit_prev[data] : limit_now[data];
    bit header_fits = inf_flag[header] || fits(header_limit, consumed[header], 1, HDR_W);
    bit data_fits = inf_flag[data] || fits(data_limit, consumed[data], data_need(rec), DATA_W);
    return header_fits && data_fits;
  endfunction

  function automatic void charge(bit posted, rec_t rec);
    int header = posted ? PH : CPLH;
    int data = posted ? PD : CPLD;
    check(
        rec[`MKB_Q_CHG_CLS] == (posted ? 2'd0 : 2'd2) && rec[`MKB_Q_CHG_HDR] == 1'b1
          && int'(rec[`MKB_Q_CHG_DATA]) == data_need(
        rec), $sformatf(
        "record carries its charge, got class %0d header %0d data %0d, need %0d",
        rec[`MKB_Q_CHG_CLS],
        rec[`MKB_Q_CHG_HDR],
        rec[`MKB_Q_CHG_DATA],
        data_need(
            rec
        )
        ));
    check(credits_ok(posted, rec, 1),
          posted ? "posted TLP within PH/PD credits" : "local completion within CPLH/CPLD credits");
    consumed[header] += 1;
    consumed[data] += data_need(rec);
  endfunction

  function automatic void model_reset();
    posted_model.delete();
    local_model.delete();
    settling.delete();
    taken_total = 0;
    model_retired = 0;
    dut_retired_abs = 0;
    dut_retired_hist = '{0, 0, 0};
    max_fence_abs = 0;
    retired_prev = '0;
    prev_valid = 0;
    prev_ready = 0;
    local_wait = 0;
    posted_wait = 0;
    link_reset_credits();
  endfunction

  // Observe the cycle that ends at this edge
  task automatic observe();
    bit   offer;
    bit   offer_posted;
    bit   parity_done;
    bit   found;
    bit   parity_evt;
    bit   peer_drop_evt;
    rec_t masked;
    rec_t expected;

    parity_evt = m_evt[`MKB_EVT_HDR_PARITY];
    peer_drop_evt = m_evt[`MKB_EVT_PEER_DROP];
    parity_done = 0;

    // Track the retired count without wrapping
    dut_retired_abs += longint'(16'(retired_cnt - retired_prev));
    retired_prev = retired_cnt;
    check((m_evt & ~((16'd1 << `MKB_EVT_PEER_DROP) | (16'd1 << `MKB_EVT_HDR_PARITY))) == '0,
          "only PEER_DROP and HDR_PARITY are raised");

    // Entries the DUT may drop this cycle, and must drop once down was seen
    foreach (posted_model[index]) begin
      if (down || (!usable && posted_model[index].pbuf)) posted_model[index].drop_ok = 1;
      if (down) posted_model[index].seen_down = 1;
    end
    foreach (local_model[index]) begin
      if (down) local_model[index].drop_ok = 1;
      if (down) local_model[index].seen_down = 1;
    end

    // Withdrawn offer
    if (prev_valid && !prev_ready && (!m_tx_valid || m_tx_rec != prev_rec)) begin
      check(!m_tx_valid && down, "offer is withdrawn only when the link goes down");
      if (!is_completion(prev_rec)) begin
        posted_item_t item;
        item = '{default: 0};
        item.rec = prev_rec;
        item.pbuf = prev_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF;
        item.last = prev_rec[`MKB_Q_LAST];
        item.drop_ok = 1;
        item.flushed = 1;
        posted_model.push_front(item);
      end
    end

    // Accepted TLP: its charge settles later or is taken back
    if (prev_valid && prev_ready) begin
      charge_t done;
      done.cls  = is_completion(prev_rec) ? 2 : 0;
      done.hdr  = 1;
      done.data = data_need(prev_rec);
      done.rec  = prev_rec;
      settling.push_back(done);
    end

    offer = m_tx_valid && (!prev_valid || prev_ready);
    offer_posted = offer && !is_completion(m_tx_rec);

    // Posted offer
    free_retires();
    if (offer_posted) begin
      found = 0;
      while (posted_model.size() > 0) begin
        free_retires();
        if (posted_model.size() == 0) break;
        if (!posted_model[0].flushed && no_charge(posted_model[0].rec) == no_charge(m_tx_rec)) begin
          found = 1;
          break;
        end
        if (silent(posted_model[0])) drop_silent_head();
        else break;
      end
      check(found, "posted TLP is the next queued posted entry");
      if (found) begin
        check(!posted_model[0].bad_par, "posted TLP with bad header parity is never sent");
        check(!posted_model[0].seen_down, "posted entry queued across a link down is never sent");
        if (posted_model[0].check_latency) begin
          check(cycle == posted_model[0].taken_cycle + 1,
                "posted TLP offered one cycle after entry");
        end
        charge(1, m_tx_rec);
        model_retired += posted_model[0].rcnt;
        void'(posted_model.pop_front());
        posted_offers++;
        posted_wait = 0;
      end else begin
        $display("tb_mkb_order: unexpected posted record seq %0d", m_tx_rec[95:64]);
      end
    end

    // Local completion offer or drop
    if (offer && !offer_posted) begin
      check(lcpl_done, "lcpl_done pulses with each local completion sent");
      check(local_model.size() > 0, "local completion was queued");
      if (local_model.size() > 0) begin
        masked = no_charge(m_tx_rec);
        masked[`MKB_Q_FDONE] = 1'b0;
        expected = no_charge(local_model[0].rec);
        check(masked == expected, "local completion is the next queued one");
        check(!local_model[0].bad_par, "local completion with bad parity is never sent");
        check(!local_model[0].seen_down, "completion queued across a link down is never sent");
        check(local_model[0].fence_abs <= dut_retired_hist[0],
              "local completion leaves only after its fence is reached");
        charge(0, m_tx_rec);
        void'(local_model.pop_front());
        local_offers++;
      end
    end else if (lcpl_done) begin
      check(local_model.size() > 0, "lcpl_done has a queued local completion");
      if (local_model.size() > 0) begin
        if (parity_evt && local_model[0].bad_par) begin
          parity_done = 1;
        end else begin
          check(local_model[0].drop_ok, "local completion dropped only while down or for parity");
        end
        void'(local_model.pop_front());
        local_drops++;
      end
    end
    if (lcpl_done) local_wait = 0;

    // Discarded slot
    if (m_odisc_valid) begin
      found = 0;
      while (posted_model.size() > 0) begin
        free_retires();
        if (posted_model.size() == 0) break;
        if (posted_model[0].pbuf && posted_model[0].last
            && posted_model[0].rec[`MKB_Q_SLOT] == m_odisc_slot) begin
          found = 1;
          break;
        end
        if (silent(posted_model[0])) drop_silent_head();
        else break;
      end
      check(found, "odisc names the slot of the next discardable last piece");
      if (found) begin
        if (peer_drop_evt) begin
          check(posted_model[0].drop_ok, "PEER_DROP only toward an unusable or down side");
        end else begin
          check(parity_evt && !parity_done && posted_model[0].bad_par,
                "slot discarded for bad parity raises HDR_PARITY");
          parity_done = 1;
        end
        model_retired += posted_model[0].rcnt;
        void'(posted_model.pop_front());
        odisc_count++;
        posted_wait = 0;
      end
    end else begin
      check(!peer_drop_evt, "PEER_DROP comes with odisc");
    end

    // Posted parity drop without a slot
    if (parity_evt && !parity_done) begin
      found = 0;
      while (posted_model.size() > 0) begin
        free_retires();
        if (posted_model.size() == 0) break;
        if (!posted_model[0].retire && posted_model[0].bad_par
            && !(posted_model[0].pbuf && posted_model[0].last)) begin
          found = 1;
          break;
        end
        if (silent(posted_model[0])) drop_silent_head();
        else break;
      end
      check(found, "HDR_PARITY matches an entry with bad parity");
      if (found) begin
        model_retired += posted_model[0].rcnt;
        void'(posted_model.pop_front());
        posted_wait = 0;
      end
    end

    // Retired count bounds
    free_retires();
    check(dut_retired_abs >= model_retired, "retired count covers every entry seen leaving");
    check(dut_retired_abs <= taken_total, "retired count never passes the counts taken in");
    if (posted_model.size() == 0) begin
      check(dut_retired_abs == model_retired, "retired count equals the model when idle");
    end

    // Local completion liveness
    if (local_model.size() > 0 && !down && m_tx_ready && quiet_after_down == 0
        && (local_model[0].bad_par
            || (local_model[0].fence_abs <= dut_retired_hist[1]
                && credits_ok(
            0, local_model[0].rec, 1
        )))) begin
      local_wait++;
      check(local_wait <= LIVENESS_LIMIT, "ready local completion leaves without delay");
      if (local_wait > LIVENESS_LIMIT) local_wait = 0;
    end else begin
      local_wait = 0;
    end

    // Posted liveness
    begin
      int first;
      first = -1;
      foreach (posted_model[index]) begin
        if (first < 0 && !posted_model[index].retire) first = index;
      end
      if (first >= 0 && !posted_model[first].drop_ok && !down && usable && m_tx_ready
          && quiet_after_down == 0
          && (posted_model[first].bad_par || credits_ok(
              1, posted_model[first].rec, 1
          ))) begin
        posted_wait++;
        check(posted_wait <= LIVENESS_LIMIT, "ready posted entry leaves without delay");
        if (posted_wait > LIVENESS_LIMIT) posted_wait = 0;
      end else if (offer_posted == 0) begin
        posted_wait = 0;
      end
    end

    dut_retired_hist[1] = dut_retired_hist[0];
    dut_retired_hist[0] = dut_retired_abs;
    prev_valid = m_tx_valid;
    prev_ready = m_tx_ready;
    prev_rec = m_tx_rec;
  endtask

  // Record transfers taken this cycle and mark entries that may be dropped
  task automatic take_inputs();
    if (s_pq_valid && s_pq_ready) begin
      posted_pending.drop_ok = down || (!usable && posted_pending.pbuf);
      posted_pending.seen_down = down;
      posted_pending.taken_cycle = cycle;
      taken_total += posted_pending.rcnt;
      posted_model.push_back(posted_pending);
    end
    if (s_lq_valid && s_lq_ready) begin
      local_pending.drop_ok   = down;
      local_pending.seen_down = down;
      local_model.push_back(local_pending);
    end
    foreach (posted_model[index]) begin
      if (down || (!usable && posted_model[index].pbuf)) posted_model[index].drop_ok = 1;
    end
    foreach (local_model[index]) begin
      if (down) local_model[index].drop_ok = 1;
    end
  endtask

  // Drive the next cycle
  task automatic drive();
    bit pq_free;
    bit lq_free;

    // Link events
    if (down_left > 0) begin
      down_left--;
      down <= 1'b1;
      quiet_after_down = 64;
    end else if (link_init_request || $urandom_range(9999, 0) < down_pct) begin
      down_left = link_init_request ? 3 : $urandom_range(20, 1);
      link_init_request = 0;
      down <= 1'b1;
      quiet_after_down = 64;
    end else begin
      down <= 1'b0;
      if (quiet_after_down > 0) quiet_after_down--;
    end
    if (usable_hold) usable <= 1'b1;
    else if ($urandom_range(9999, 0) < usable_toggle_pct) usable <= !usable;

    // Credits: the receiver model, reset while down
    if (down) link_reset_credits();
    if (settling.size() > 0 && $urandom_range(99, 0) < 50) begin
      charge_t done;
      done = settling.pop_front();
      if (quiet_after_down == 0 && !down && $urandom_range(99, 0) < unc_pct) begin
        rec_t flipped;
        int   bit_index;
        // Stand in for mkb_tx dropping a record whose Length or Type was hit after order, and
        // give back what the record says was charged, never what its header now says
        flipped = done.rec;
        bit_index = ($urandom_range(1, 0) == 0) ? $urandom_range(9, 0) : $urandom_range(28, 24);
        flipped[bit_index] = ~flipped[bit_index];
        s_unc_valid <= 1'b1;
        s_unc_cls   <= flipped[`MKB_Q_CHG_CLS];
        s_unc_hdr   <= HDR_W'(flipped[`MKB_Q_CHG_HDR]);
        s_unc_data  <= DATA_W'(flipped[`MKB_Q_CHG_DATA]);
        takebacks++;
        consumed[done.cls==0?PH : CPLH] -= done.hdr;
        consumed[done.cls==0?PD : CPLD] -= done.data;
      end else begin
        s_unc_valid <= 1'b0;
        settled[done.cls==0?PH : CPLH] += done.hdr;
        settled[done.cls==0?PD : CPLD] += done.data;
      end
    end else begin
      s_unc_valid <= 1'b0;
    end
    for (int kind = 0; kind < 4; kind++) begin
      int owed;
      owed = settled[kind] - returned[kind];
      if (owed > 0 && $urandom_range(99, 0) < return_pct[kind]) begin
        returned[kind] += (return_pct[kind] >= 100) ? owed : $urandom_range(owed, 1);
      end
      limit_prev[kind] = limit_now[kind];
      limit_now[kind]  = wrap(cap[kind] + returned[kind], type_width[kind]);
    end
    s_fc_ph <= HDR_W'(limit_now[PH]);
    s_fc_pd <= DATA_W'(limit_now[PD]);
    s_fc_cplh <= HDR_W'(limit_now[CPLH]);
    s_fc_cpld <= DATA_W'(limit_now[CPLD]);
    s_fc_nph <= HDR_W'($urandom);
    s_fc_npd <= DATA_W'($urandom);
    s_fc_inf <= {
      inf_flag[CPLD], inf_flag[CPLH], 1'($urandom), 1'($urandom), inf_flag[PD], inf_flag[PH]
    };

    // Posted input
    // Upstream restarts with the reset, so a held item may be replaced
    pq_free = !s_pq_valid || s_pq_ready || !rst_n;
    if (pq_free) begin
      if (posted_directed.size() > 0) begin
        posted_pending = posted_directed.pop_front();
        s_pq_valid <= 1'b1;
      end else if ($urandom_range(99, 0) < pq_pct) begin
        if ($urandom_range(99, 0) < retire_pct) begin
          posted_pending = make_retire(
              ($urandom_range(
                  99, 0
              ) < retire_big_pct) ? $urandom_range(
                  127, 100
              ) : $urandom_range(
                  8, 1)
          );
        end else begin
          posted_pending = make_posted();
        end
        s_pq_valid <= 1'b1;
      end else begin
        s_pq_valid <= 1'b0;
      end
      s_pq_rec <= posted_pending.rec;
    end

    // Local completion input
    lq_free = !s_lq_valid || s_lq_ready || !rst_n;
    if (lq_free) begin
      if (local_directed.size() > 0) begin
        local_pending = local_directed.pop_front();
        s_lq_valid <= 1'b1;
      end else if ($urandom_range(99, 0) < lq_pct) begin
        local_pending = make_local(random_fence());
        s_lq_valid <= 1'b1;
      end else begin
        s_lq_valid <= 1'b0;
      end
      s_lq_rec <= local_pending.rec;
    end

    m_tx_ready <= ($urandom_range(99, 0) < ready_pct);
  endtask

  // One loop per edge: observe, then drive
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
    end else begin
      observe();
      take_inputs();
    end
    drive();
    if (cycle > WATCHDOG) begin
      $display("tb_mkb_order: watchdog tripped at cycle %0d", cycle);
      $fatal(1, "tb_mkb_order: watchdog");
    end
  end

  // Phase helpers
  task automatic set_returns(int posted_header, int posted_data, int cpl_header, int cpl_data);
    return_pct[PH]   = posted_header;
    return_pct[PD]   = posted_data;
    return_pct[CPLH] = cpl_header;
    return_pct[CPLD] = cpl_data;
  endtask

  task automatic relink(int cap_ph, int cap_pd, int cap_cplh, int cap_cpld, bit inf_ph, bit inf_pd,
                        bit inf_cplh, bit inf_cpld);
    next_cap = '{cap_ph, cap_pd, cap_cplh, cap_cpld};
    next_inf = '{inf_ph, inf_pd, inf_cplh, inf_cpld};
    link_init_request = 1;
    repeat (80) @(posedge clk);
  endtask

  task automatic traffic_off();
    pq_pct = 0;
    lq_pct = 0;
    down_pct = 0;
    usable_toggle_pct = 0;
    usable_hold = 0;
    unc_pct = 0;
    parity_mode = 0;
  endtask

  // Retire enough records to reach every fence handed out
  task automatic cover_fences();
    while (taken_total + 0 < max_fence_abs) begin
      longint gap;
      gap = max_fence_abs - taken_total;
      posted_directed.push_back(make_retire(gap > 127 ? 127 : int'(gap)));
      while (posted_directed.size() != 0) @(posedge clk);
      @(posedge clk);
      @(posedge clk);
    end
  endtask

  // Consumed counts must match the model once every take-back has landed
  task automatic check_consumed();
    check(u_dut.consumed_ph_reg == HDR_W'(consumed[PH]), $sformatf(
          "PH consumed %0d, model %0d", u_dut.consumed_ph_reg, wrap(consumed[PH], HDR_W)));
    check(u_dut.consumed_pd_reg == DATA_W'(consumed[PD]), $sformatf(
          "PD consumed %0d, model %0d", u_dut.consumed_pd_reg, wrap(consumed[PD], DATA_W)));
    check(u_dut.consumed_cplh_reg == HDR_W'(consumed[CPLH]), $sformatf(
          "CPLH consumed %0d, model %0d", u_dut.consumed_cplh_reg, wrap(consumed[CPLH], HDR_W)));
    check(u_dut.consumed_cpld_reg == DATA_W'(consumed[CPLD]), $sformatf(
          "CPLD consumed %0d, model %0d", u_dut.consumed_cpld_reg, wrap(consumed[CPLD], DATA_W)));
  endtask

  task automatic settle(int cycles);
    traffic_off();
    usable_hold = 1;
    ready_pct   = 100;
    set_returns(100, 100, 100, 100);
    cover_fences();
    repeat (cycles) @(posedge clk);
    check_consumed();
  endtask

  task automatic random_phase(string name, int cycles);
    $display("tb_mkb_order: phase %s, %0d cycles", name, cycles);
    for (int step = 0; step < cycles; step += 250) begin
      if (step % 1000 == 0) begin
        set_returns($urandom_range(100, 0), $urandom_range(100, 0), $urandom_range(100, 0),
                    $urandom_range(100, 0));
        if ($urandom_range(3, 0) == 0) return_pct[$urandom_range(3, 0)] = 0;
      end
      ready_pct = $urandom_range(100, 30);
      repeat (250) @(posedge clk);
    end
  endtask

  int mark_posted;
  int mark_local;
  int mark_lq_full;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mkb_order: seed %0d", seed);

    rst_n = 1'b0;
    posted_pending = '{default: 0};
    local_pending = '{default: 0};
    next_cap = '{32, 1024, 32, 1024};
    next_inf = '{0, 0, 0, 0};
    limit_now = '{0, 0, 0, 0};
    limit_prev = '{0, 0, 0, 0};
    seq = 0;
    next_slot = 0;
    pieces_left = 0;
    traffic_off();
    retire_pct = 15;
    retire_big_pct = 5;
    local_posted_pct = 10;
    parity_pct = 4;
    fence_back = 30;
    fence_ahead = 6;
    fence_from_retired = 0;
    ready_pct = 100;
    down_left = 0;
    quiet_after_down = 0;
    link_init_request = 0;
    set_returns(100, 100, 100, 100);
    model_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    relink(32, 1024, 32, 1024, 0, 0, 0, 0);

    // Latency with empty queues
    $display("tb_mkb_order: phase latency");
    begin
      posted_item_t item;
      item = make_posted();
      item.check_latency = 1;
      posted_directed.push_back(item);
      repeat (20) @(posedge clk);
      check(posted_offers == 1, "single posted write was sent");
    end

    // Random traffic with parity errors, take-backs and starved types
    pq_pct = 60;
    lq_pct = 25;
    parity_mode = 1;
    unc_pct = 20;
    random_phase("random", 8000);

    // Infinite flags
    settle(200);
    relink(8, 64, 4, 16, 1, 0, 0, 1);
    pq_pct = 70;
    lq_pct = 30;
    parity_mode = 1;
    unc_pct = 10;
    random_phase("infinite PH and CPLD", 3000);
    settle(200);
    relink(4, 40, 16, 256, 0, 1, 1, 0);
    pq_pct = 70;
    lq_pct = 30;
    parity_mode = 1;
    random_phase("infinite PD and CPLH", 3000);

    // Posted keeps flowing while completions wait for credits
    settle(200);
    relink(16, 512, 2, 8, 0, 0, 0, 0);
    $display("tb_mkb_order: phase completions starved");
    set_returns(100, 100, 0, 0);
    pq_pct = 80;
    lq_pct = 80;
    ready_pct = 90;
    repeat (300) @(posedge clk);
    mark_posted  = posted_offers;
    mark_local   = local_offers;
    mark_lq_full = 0;
    repeat (1000) begin
      @(posedge clk);
      if (!s_lq_ready) mark_lq_full++;
    end
    check(local_offers == mark_local, "no completion sent without completion credits");
    check(posted_offers - mark_posted > 300, "posted writes flow while completions are starved");
    check(mark_lq_full > 500, "local completion queue filled while starved");
    $display("tb_mkb_order: %0d posted sent while completions waited", posted_offers - mark_posted);

    // Completions keep flowing while posted waits for credits
    settle(300);
    relink(2, 64, 32, 1024, 0, 0, 0, 0);
    $display("tb_mkb_order: phase posted starved");
    set_returns(0, 0, 100, 100);
    fence_from_retired = 1;
    fence_ahead = 0;
    pq_pct = 80;
    lq_pct = 60;
    repeat (300) @(posedge clk);
    mark_local = local_offers;
    repeat (600) @(posedge clk);
    check(local_offers - mark_local > 100, "completions flow while posted is starved");
    fence_from_retired = 0;
    fence_ahead = 6;

    // Peer usable changes, parity errors only where no other drop applies
    settle(300);
    relink(32, 1024, 32, 1024, 0, 0, 0, 0);
    pq_pct = 70;
    lq_pct = 25;
    parity_mode = 2;
    usable_toggle_pct = 150;
    usable_hold = 0;
    unc_pct = 10;
    random_phase("usable changes", 5000);

    // Link down under traffic
    settle(300);
    pq_pct = 70;
    lq_pct = 30;
    usable_toggle_pct = 50;
    usable_hold = 0;
    down_pct = 40;
    unc_pct = 10;
    random_phase("link down", 6000);

    // Reset in mid traffic, then traffic in the first cycle after it
    settle(300);
    $display("tb_mkb_order: phase reset");
    pq_pct = 80;
    lq_pct = 40;
    parity_mode = 1;
    ready_pct = 50;
    repeat (400) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    posted_directed.push_back(make_posted());
    local_directed.push_back(make_local(0));
    rst_n <= 1'b1;
    @(posedge clk);
    check(s_pq_valid && s_lq_valid, "transfers offered in the first cycle after reset");
    @(posedge clk);
    check(posted_model.size() > 0 || posted_offers > 0, "posted entry taken after reset");
    relink(32, 1024, 32, 1024, 0, 0, 0, 0);
    random_phase("after reset", 2000);

    // Retired count wraps with old fences queued
    settle(400);
    $display("tb_mkb_order: phase fence wrap");
    relink(32, 1024, 0, 0, 0, 0, 0, 0);
    set_returns(100, 100, 0, 0);
    begin
      int offers_before;
      longint old_fence;
      old_fence = taken_total - 2;
      local_directed.push_back(make_local(old_fence));
      local_directed.push_back(make_local(taken_total + 20000));
      for (int item = 0; item < 600; item++) begin
        posted_directed.push_back(make_retire(127));
      end
      while (posted_directed.size() != 0) @(posedge clk);
      repeat (40) @(posedge clk);
      check(dut_retired_abs >= old_fence + 65536,
            "retired count ran a full wrap past the old fence");
      check(local_model.size() == 2, "completions held without credits");
      offers_before = local_offers;
      cap[CPLH] += 8;
      cap[CPLD] += 64;
      repeat (60) @(posedge clk);
      check(local_offers == offers_before + 2, "old fences leave once credits return");

      // A future fence waits for its records
      old_fence = taken_total + 300;
      local_directed.push_back(make_local(old_fence));
      repeat (60) @(posedge clk);
      check(local_model.size() == 1, "completion with a future fence waits");
      repeat (3) posted_directed.push_back(make_retire(100));
      repeat (60) @(posedge clk);
      check(local_model.size() == 0, "completion leaves once its fence is reached");
    end

    // Drain and final accounting
    settle(600);
    $display("tb_mkb_order: phase final drain");
    free_retires();
    while (posted_model.size() > 0) begin
      check(silent(posted_model[0]) || posted_model[0].retire,
            "left-over posted entry was droppable");
      model_retired += posted_model[0].rcnt;
      void'(posted_model.pop_front());
      free_retires();
    end
    check(local_model.size() == 0, "every local completion left");
    check(dut_retired_abs == model_retired, "final retired count equals the model");
    check(dut_retired_abs == taken_total, "every retire count taken in was retired");
    $display("tb_mkb_order: posted sent %0d, completions sent %0d, slots discarded %0d",
             posted_offers, local_offers, odisc_count);
    $display("tb_mkb_order: silent drops %0d, completion drops %0d, take-backs %0d", silent_drops,
             local_drops, takebacks);
    $display("tb_mkb_order: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_order: failed");
    $finish;
  end

endmodule
