// Ordering queue unit testbench

`include "mkb_defs.vh"

module tb_mkb_order;

  localparam int HDR_W = `MKB_FC_HDR_W;
  localparam int DATA_W = `MKB_FC_DATA_W;
  localparam int PH = 0;
  localparam int PD = 1;
  localparam int CPLH = 2;
  localparam int CPLD = 3;
  localparam int NPH = 4;
  localparam int NPD = 5;
  localparam int NUM_TYPES = 6;
  localparam int QUEUE_POSTED = 0;
  localparam int QUEUE_LOCAL = 1;
  localparam int QUEUE_NP = 2;
  localparam int QUEUE_CPL = 3;
  localparam longint WATCHDOG = 120000;
  localparam int LIVENESS_LIMIT = 16;
  localparam int MAX_ERRORS_SHOWN = 20;

  typedef logic [`MKB_Q_W-1:0] rec_t;

  typedef struct {
    rec_t   rec;
    bit     retire;
    longint rcnt;
    bit     bad_par;
    bit     reported;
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
    bit     reported;
    bit     drop_ok;
    bit     seen_down;
    longint fence_abs;
  } local_item_t;

  // Non-posted and forwarded completion entries
  typedef struct {
    rec_t   rec;
    bit     bad_par;
    bit     tag_ok;
    bit     lines;
    bit     drop_ok;
    bit     seen_down;
    bit     flushed;
    bit     copy_bad;
    longint fence_abs;
    int     tag;
  } fenced_item_t;

  typedef struct {
    int   cls;
    int   hdr;
    int   data;
    rec_t rec;
  } charge_t;

  // Ports
  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       down = 1'b0;
  logic                       usable = 1'b1;
  logic [          HDR_W-1:0] s_fc_ph;
  logic [         DATA_W-1:0] s_fc_pd;
  logic [          HDR_W-1:0] s_fc_nph;
  logic [         DATA_W-1:0] s_fc_npd;
  logic [          HDR_W-1:0] s_fc_cplh;
  logic [         DATA_W-1:0] s_fc_cpld;
  logic [                5:0] s_fc_inf;
  logic                       s_pq_valid = 1'b0;
  wire                        s_pq_ready;
  rec_t                       s_pq_rec;
  logic                       s_lq_valid = 1'b0;
  wire                        s_lq_ready;
  rec_t                       s_lq_rec;
  wire                        m_tx_valid;
  logic                       m_tx_ready = 1'b1;
  wire  [       `MKB_Q_W-1:0] m_tx_rec;
  logic                       s_nq_valid = 1'b0;
  wire                        s_nq_ready;
  rec_t                       s_nq_rec;
  logic                       s_cq_valid = 1'b0;
  wire                        s_cq_ready;
  rec_t                       s_cq_rec;
  logic [      `MKB_TAGS-1:0] cancel_vec = '0;
  wire                        m_npdrop_valid;
  wire  [     `MKB_TAG_W-1:0] m_npdrop_tag;
  wire                        m_skip_valid;
  wire                        m_msi_return_valid;
  wire  [                4:0] m_msi_return_vector;
  wire                        m_msi_return_fenced;
  logic                       s_unc_valid = 1'b0;
  logic [                1:0] s_unc_cls;
  logic [          HDR_W-1:0] s_unc_hdr;
  logic [         DATA_W-1:0] s_unc_data;
  wire  [     `MKB_EVT_N-1:0] m_evt_local;
  wire                        m_log_valid;
  wire                        m_log_local;
  wire  [`MKB_LOG_CODE_W-1:0] m_log_code;
  wire  [     `MKB_HDR_W-1:0] m_log_hdr;
  wire                        m_odisc_valid;
  wire  [ `MKB_PB_SLOT_W-1:0] m_odisc_slot;
  wire  [   `MKB_FENCE_W-1:0] retired_cnt;
  wire                        lcpl_done;
  wire  [     `MKB_EVT_N-1:0] m_evt;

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
      .s_nq_valid(s_nq_valid),
      .s_nq_ready(s_nq_ready),
      .s_nq_rec(s_nq_rec),
      .s_cq_valid(s_cq_valid),
      .s_cq_ready(s_cq_ready),
      .s_cq_rec(s_cq_rec),
      .cancel_vec(cancel_vec),
      .m_npdrop_valid(m_npdrop_valid),
      .m_npdrop_tag(m_npdrop_tag),
      .m_skip_valid(m_skip_valid),
      .m_msi_return_valid(m_msi_return_valid),
      .m_msi_return_vector(m_msi_return_vector),
      .m_msi_return_fenced(m_msi_return_fenced),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .m_tx_rec(m_tx_rec),
      .s_refund_valid(s_unc_valid),
      .s_refund_class(s_unc_cls),
      .s_refund_hdr(s_unc_hdr),
      .s_refund_data(s_unc_data),
      .m_odisc_valid(m_odisc_valid),
      .m_odisc_slot(m_odisc_slot),
      .retired_cnt(retired_cnt),
      .lcpl_done(lcpl_done),
      .m_evt(m_evt),
      .m_evt_local(m_evt_local),
      .m_log_valid(m_log_valid),
      .m_log_local(m_log_local),
      .m_log_code(m_log_code),
      .m_log_hdr(m_log_hdr)
  );

  // Model state
  posted_item_t posted_model[$];
  local_item_t local_model[$];
  charge_t settling[$];
  posted_item_t posted_directed[$];
  local_item_t local_directed[$];
  posted_item_t posted_pending;
  local_item_t local_pending;
  fenced_item_t np_model[$];
  fenced_item_t cpl_model[$];
  fenced_item_t np_directed[$];
  fenced_item_t cpl_directed[$];
  fenced_item_t np_pending;
  fenced_item_t cpl_pending;
  int queue_of_seq[longint];
  bit cancelled[256];
  bit [`MKB_TAGS-1:0] cancel_prev;
  int next_tag;
  int np_offers;
  int cpl_offers;
  int np_drops;
  int np_bad_drops;
  int np_copy_drops;
  int np_unknown_drops;
  int cpl_drops;
  int skips_seen;
  int np_wait;
  int cpl_wait;
  int nq_pct;
  int cq_pct;
  int cancel_pct;
  int lines_pct;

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
  int cap[NUM_TYPES];
  int consumed[NUM_TYPES];
  int settled[NUM_TYPES];
  int returned[NUM_TYPES];
  int return_pct[NUM_TYPES];
  bit inf_flag[NUM_TYPES];
  int limit_prev[NUM_TYPES];
  int limit_now[NUM_TYPES];
  int type_width[NUM_TYPES] = '{HDR_W, DATA_W, HDR_W, DATA_W, HDR_W, DATA_W};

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
  bit usable_off_at_down;
  int quiet_after_down;
  bit link_init_request;
  int next_cap[NUM_TYPES];
  bit next_inf[NUM_TYPES];

  // Observation state
  bit prev_valid;
  bit prev_ready;
  rec_t prev_rec;
  int posted_offers;
  int inline_offers[2];
  int own_posted_parity;
  int local_offers;
  int odisc_count;
  int silent_drops;
  int takebacks;
  int msi_returns;
  int msi_return_log[$];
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
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_order: %0d passed, %0d failed", passed, failed);
        $finish;
      end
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
    queue_of_seq[seq] = QUEUE_POSTED;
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
        hdr[`MKB_H_FMT] = ($urandom_range(1, 0) == 1) ? `MKB_FMT_4DW_D : `MKB_FMT_3DW_D;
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
    item.reported = item.bad_par && $urandom_range(2, 0) == 0;
    item.rec[`MKB_Q_REPORTED] = item.reported;
    item.rcnt = longint'(item.rec[`MKB_Q_RCNT]);
    return item;
  endfunction

  function automatic local_item_t make_local(longint fence_abs);
    local_item_t item;
    logic [127:0] hdr;
    item = '{default: 0};
    hdr = {$urandom, $urandom, $urandom, $urandom};
    hdr[95:64] = 32'(seq);
    queue_of_seq[seq] = QUEUE_LOCAL;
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
    item.reported = item.bad_par && $urandom_range(2, 0) == 0;
    item.rec[`MKB_Q_REPORTED] = item.reported;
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

  // A read sub-request or a forwarded completion piece
  function automatic fenced_item_t make_fenced(bit read, longint fence_abs);
    fenced_item_t item;
    logic [127:0] hdr;
    int length;
    item = '{default: 0};
    hdr = {$urandom, $urandom, $urandom, $urandom};
    hdr[95:64] = 32'(seq);
    queue_of_seq[seq] = read ? QUEUE_NP : QUEUE_CPL;
    seq++;
    item.rec = `MKB_Q_W'({8{$urandom}});
    item.rec[`MKB_Q_KIND] = `MKB_KIND_TLP;
    if (read) begin
      hdr[`MKB_H_FMT] = ($urandom_range(1, 0) == 1) ? `MKB_FMT_4DW : `MKB_FMT_3DW;
      hdr[`MKB_H_TYPE] = `MKB_TYPE_MEM;
      hdr[`MKB_H_LEN] = 10'($urandom_range(64, 1));
      hdr[`MKB_H_TAG] = 8'(next_tag);
      item.tag = next_tag;
      next_tag = (next_tag + 1) % 256;
      item.rec[`MKB_Q_SRC] = `MKB_SRC_NONE;
    end else begin
      item.lines = $urandom_range(99, 0) < lines_pct;
      length = $urandom_range(64, 1);
      hdr[`MKB_H_FMT] = item.lines ? `MKB_FMT_3DW_D : `MKB_FMT_3DW;
      hdr[`MKB_H_TYPE] = `MKB_TYPE_CPL;
      hdr[`MKB_H_LEN] = item.lines ? 10'(length) : 10'd0;
      item.rec[`MKB_Q_SRC] = item.lines ? `MKB_SRC_CPLBUF : `MKB_SRC_NONE;
    end
    item.rec[`MKB_Q_HDR] = hdr;
    item.rec[`MKB_Q_FENCE] = 16'(fence_abs);
    item.rec[`MKB_Q_FDONE] = 1'b0;
    item.fence_abs = fence_abs;
    item.bad_par = want_parity_error(0);
    item.rec = set_parity(item.rec, item.bad_par);
    item.rec[`MKB_Q_DATA] = '0;
    item.tag_ok = !(^{item.rec[63:32], item.rec[129]});
    if (read) begin
      // Give a read its tag copy. Half of the bad reads have the fault in
      // DW1, and half of those in the copy as well.
      item.rec[`MKB_Q_ETAG] = 8'(item.tag);
      item.rec[`MKB_Q_ETPAR] = ^8'(item.tag);
      if (item.bad_par && $urandom_range(1, 0) == 1) begin
        item.rec = set_parity(item.rec, 0);
        item.rec[129] ^= 1'b1;
        item.copy_bad = $urandom_range(1, 0) == 1;
      end else begin
        item.copy_bad = $urandom_range(19, 0) == 0;
      end
      if (item.copy_bad) item.rec[`MKB_Q_ETPAR] ^= 1'b1;
      item.tag_ok = !(^{item.rec[63:32], item.rec[129]}) || !item.copy_bad;
    end
    item.rec[`MKB_Q_REPORTED] = item.bad_par && $urandom_range(2, 0) == 0;
    if (fence_abs > max_fence_abs) max_fence_abs = fence_abs;
    return item;
  endfunction

  // Posted resolution helpers
  // An MSI-X write with a good header that is discarded outside a flush is handed back
  function automatic bit returnable(posted_item_t item);
    return !item.retire && item.rec[`MKB_Q_SRC] == `MKB_SRC_INLINE && !item.bad_par
        && !item.seen_down && !item.flushed;
  endfunction

  // A bad record that mkb_edit already reported is dropped without an event
  function automatic bit silent(posted_item_t item);
    return !item.retire && (item.drop_ok || item.reported) && !(item.pbuf && item.last)
        && !returnable(item);
  endfunction

  // Forwarded pieces and MSI-X writes are discarded toward an unusable side
  function automatic bit needs_usable(posted_item_t item);
    return item.pbuf || (item.rec[`MKB_Q_SRC] == `MKB_SRC_INLINE && !item.bad_par);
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
    for (int kind = 0; kind < NUM_TYPES; kind++) begin
      consumed[kind] = 0;
      settled[kind] = 0;
      returned[kind] = 0;
      cap[kind] = next_cap[kind];
      inf_flag[kind] = next_inf[kind];
    end
    settling.delete();
  endfunction

  function automatic int header_type(int cls);
    return (cls == 0) ? PH : ((cls == 1) ? NPH : CPLH);
  endfunction

  function automatic int data_type(int cls);
    return (cls == 0) ? PD : ((cls == 1) ? NPD : CPLD);
  endfunction

  // A TLP without data checks no data credit
  function automatic bit class_credits_ok(int cls, rec_t rec, bit use_prev);
    int header = header_type(cls);
    int data = data_type(cls);
    int header_limit = use_prev ? limit_prev[header] : limit_now[header];
    int data_limit = use_prev ? limit_prev[data] : limit_now[data];
    bit header_fits = inf_flag[header] || fits(header_limit, consumed[header], 1, HDR_W);
    bit data_fits = inf_flag[data] || fits(data_limit, consumed[data], data_need(rec), DATA_W);
    if (cls == 1 && data_need(rec) == 0) data_fits = 1;
    return header_fits && data_fits;
  endfunction

  function automatic bit credits_ok(bit posted, rec_t rec, bit use_prev);
    return class_credits_ok(posted ? 0 : 2, rec, use_prev);
  endfunction

  // Reads and forwarded completions with a bad header go on uncharged
  function automatic void class_charge(int cls, rec_t rec, bit bad_par);
    if (bad_par) begin
      check(
          rec[`MKB_Q_CHG_CLS] == 2'(cls) && rec[`MKB_Q_CHG_HDR] == 1'b0
            && rec[`MKB_Q_CHG_DATA] == '0,
          "record with a bad header carries no charge");
      return;
    end
    check(
        rec[`MKB_Q_CHG_CLS] == 2'(cls) && rec[`MKB_Q_CHG_HDR] == 1'b1
          && int'(rec[`MKB_Q_CHG_DATA]) == data_need(
        rec), $sformatf(
        "class %0d record carries its charge, got class %0d header %0d data %0d",
        cls,
        rec[`MKB_Q_CHG_CLS],
        rec[`MKB_Q_CHG_HDR],
        rec[`MKB_Q_CHG_DATA]
        ));
    check(class_credits_ok(cls, rec, 1), $sformatf("class %0d TLP within its credits", cls));
    consumed[header_type(cls)] += 1;
    consumed[data_type(cls)] += data_need(rec);
  endfunction

  // Header as logged, DW3 zero for a 3-DW header
  function automatic logic [127:0] logged(rec_t rec);
    logic [127:0] hdr;
    hdr = rec[`MKB_Q_HDR];
    if (!hdr[29]) hdr[127:96] = '0;
    return hdr;
  endfunction

  // Compare the fields a fenced queue keeps
  function automatic bit fenced_match(rec_t model, rec_t seen);
    return model[`MKB_Q_HDR] == seen[`MKB_Q_HDR] && model[`MKB_Q_HPAR] == seen[`MKB_Q_HPAR]
        && model[`MKB_Q_SRC] == seen[`MKB_Q_SRC] && model[`MKB_Q_FENCE] == seen[`MKB_Q_FENCE]
        && seen[`MKB_Q_KIND] == `MKB_KIND_TLP
        && seen[`MKB_Q_DATA] == (is_completion(model) ? 64'd0 :
                                 {55'd0, model[`MKB_Q_ETPAR], model[`MKB_Q_ETAG]});
  endfunction

  // A read that leaves no trace: dropped while down with an unknown tag, or
  // already reported by mkb_edit with both tag copies bad
  function automatic bit np_quiet(fenced_item_t item);
    return !item.tag_ok && (item.drop_ok || (item.bad_par && item.rec[`MKB_Q_REPORTED]));
  endfunction

  function automatic int queue_of(rec_t rec);
    longint key;
    key = longint'(rec[95:64]);
    if (queue_of_seq.exists(key)) return queue_of_seq[key];
    return -1;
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
    np_model.delete();
    cpl_model.delete();
    cancelled = '{default: 0};
    cancel_prev = '0;
    np_wait = 0;
    cpl_wait = 0;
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
    bit   offer_local;
    bit   offer_np;
    bit   offer_cpl;
    bit   parity_local;
    bit   parity_done;
    bit   found;
    bit   parity_evt;
    bit   peer_drop_evt;
    rec_t masked;
    rec_t expected;

    parity_evt = m_evt[`MKB_EVT_HDR_PARITY];
    peer_drop_evt = m_evt[`MKB_EVT_PEER_DROP];
    parity_done = 0;
    parity_local = m_evt_local[`MKB_EVT_HDR_PARITY];
    check(m_evt_local == (16'(parity_local) << `MKB_EVT_HDR_PARITY), "only HDR_PARITY is local");
    check(!(parity_evt && parity_local), "a parity discard is counted on one side");
    check(m_log_valid == (parity_evt || parity_local), "every parity discard is logged");
    if (m_log_valid) begin
      check(m_log_local == parity_local && m_log_code == 4'(`MKB_EVT_HDR_PARITY),
            "parity log side and code");
    end

    // Track the retired count without wrapping
    dut_retired_abs += longint'(16'(retired_cnt - retired_prev));
    retired_prev = retired_cnt;
    check((m_evt & ~((16'd1 << `MKB_EVT_PEER_DROP) | (16'd1 << `MKB_EVT_HDR_PARITY))) == '0,
          "only PEER_DROP and HDR_PARITY are raised");

    // MSI-X write handed back
    // The write left in the cycle before, so this cycle's down is not yet marked.
    if (m_msi_return_valid) begin
      found = 0;
      while (posted_model.size() > 0) begin
        free_retires();
        if (posted_model.size() == 0) break;
        if (returnable(posted_model[0])) begin
          found = 1;
          break;
        end
        if (silent(posted_model[0])) drop_silent_head();
        else break;
      end
      check(found, "a handed-back MSI-X write is the next queued one outside a flush");
      if (found) begin
        check(posted_model[0].drop_ok, "MSI-X write handed back only toward an unusable side");
        check(m_msi_return_vector == posted_model[0].rec[`MKB_Q_MSI_VECTOR]
              && m_msi_return_fenced == posted_model[0].rec[`MKB_Q_MSI_FENCED], $sformatf(
              "handed-back vector %0d fenced %0d, expected %0d fenced %0d",
              m_msi_return_vector,
              m_msi_return_fenced,
              posted_model[0].rec[`MKB_Q_MSI_VECTOR],
              posted_model[0].rec[`MKB_Q_MSI_FENCED]
              ));
        msi_return_log.push_back(int'({m_msi_return_fenced, m_msi_return_vector}));
        model_retired += posted_model[0].rcnt;
        void'(posted_model.pop_front());
        msi_returns++;
        posted_wait = 0;
      end
    end

    // Entries the DUT may drop this cycle, and must drop once down was seen
    foreach (posted_model[index]) begin
      if (down || (!usable && needs_usable(posted_model[index]))) posted_model[index].drop_ok = 1;
      if (down) posted_model[index].seen_down = 1;
    end
    foreach (local_model[index]) begin
      if (down) local_model[index].drop_ok = 1;
      if (down) local_model[index].seen_down = 1;
    end
    foreach (np_model[index]) begin
      if (down || (!usable && !np_model[index].bad_par)) np_model[index].drop_ok = 1;
      if (down) np_model[index].seen_down = 1;
    end
    foreach (cpl_model[index]) begin
      if (down) cpl_model[index].drop_ok = 1;
      if (down) cpl_model[index].seen_down = 1;
    end

    // Withdrawn offer
    if (prev_valid && !prev_ready && (!m_tx_valid || m_tx_rec != prev_rec)) begin
      check(!m_tx_valid && down, "offer is withdrawn only when the link goes down");
      if (queue_of(prev_rec) == QUEUE_NP || queue_of(prev_rec) == QUEUE_CPL) begin
        fenced_item_t item;
        item = '{default: 0};
        item.rec = prev_rec;
        item.tag = int'(prev_rec[47:40]);
        item.tag_ok = !(^{prev_rec[63:32], prev_rec[129]});
        item.lines = prev_rec[`MKB_Q_SRC] == `MKB_SRC_CPLBUF;
        item.drop_ok = 1;
        item.flushed = 1;
        if (queue_of(prev_rec) == QUEUE_NP) np_model.push_front(item);
        else cpl_model.push_front(item);
      end else if (!is_completion(prev_rec)) begin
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
      done.cls  = int'(prev_rec[`MKB_Q_CHG_CLS]);
      done.hdr  = int'(prev_rec[`MKB_Q_CHG_HDR]);
      done.data = int'(prev_rec[`MKB_Q_CHG_DATA]);
      done.rec  = prev_rec;
      settling.push_back(done);
    end

    offer = m_tx_valid && (!prev_valid || prev_ready);
    offer_posted = offer && queue_of(m_tx_rec) == QUEUE_POSTED;
    offer_local = offer && queue_of(m_tx_rec) == QUEUE_LOCAL;
    offer_np = offer && queue_of(m_tx_rec) == QUEUE_NP;
    offer_cpl = offer && queue_of(m_tx_rec) == QUEUE_CPL;
    check(!offer || offer_posted || offer_local || offer_np || offer_cpl,
          "offer of a known record");

    // Read with both tag copies bad, dropped with only a parity event
    if (parity_evt && !parity_done) begin
      int index;
      index = 0;
      while (index < np_model.size() && (np_model[index].flushed || np_quiet(np_model[index])))
        index++;
      if (index < np_model.size() && np_model[index].bad_par && !np_model[index].tag_ok
          && !np_model[index].rec[`MKB_Q_REPORTED] && m_log_hdr == logged(np_model[index].rec))
      begin
        parity_done = 1;
        np_model.delete(index);
        np_drops++;
        np_unknown_drops++;
        np_wait = 0;
      end
    end

    // Read offer
    if (offer_np) begin
      found = 0;
      while (np_model.size() > 0) begin
        if (!np_model[0].flushed && fenced_match(np_model[0].rec, m_tx_rec)) begin
          found = 1;
          break;
        end
        if (np_quiet(np_model[0])) begin
          void'(np_model.pop_front());
          np_drops++;
        end else break;
      end
      check(found, "read is the next queued read");
      if (found) begin
        check(!np_model[0].seen_down, "read queued across a link down is never sent");
        check(!(np_model[0].tag_ok && cancel_prev[np_model[0].tag]),
              "a cancelled read is never sent");
        if (!np_model[0].bad_par) begin
          check(np_model[0].fence_abs <= dut_retired_hist[0], "read leaves only after its fence");
        end
        check(!np_model[0].bad_par, "a read with a bad header is never sent");
        class_charge(1, m_tx_rec, 0);
        cancelled[np_model[0].tag] = 0;
        void'(np_model.pop_front());
        np_offers++;
        np_wait = 0;
      end
    end

    // Cancelled or flushed read
    // A withdrawn offer is reported a cycle after a cancel drop of the head behind it.
    if (m_npdrop_valid) begin
      int index;
      found = 0;
      index = 0;
      while (index < np_model.size()) begin
        if (np_model[index].tag_ok && np_model[index].tag == int'(m_npdrop_tag)) begin
          found = 1;
          break;
        end
        if (np_model[index].flushed) begin
          index++;
        end else if (np_quiet(np_model[index])) begin
          np_model.delete(index);
          np_drops++;
        end else break;
      end
      check(found, $sformatf("npdrop tag %0d names the next queued read", m_npdrop_tag));
      if (found) begin
        check(np_model[index].drop_ok || cancel_prev[np_model[index].tag] || np_model[index].bad_par,
              "a read is dropped only when cancelled, flushed or bad");
        // A bad read dropped at selection raises HDR_PARITY with its report
        if (np_model[index].bad_par && !np_model[index].rec[`MKB_Q_REPORTED]
            && parity_evt && !parity_done && m_log_hdr == logged(np_model[index].rec)) begin
          parity_done = 1;
          np_bad_drops++;
          if (^{np_model[index].rec[63:32], np_model[index].rec[129]}) np_copy_drops++;
        end else if (np_model[index].bad_par && np_model[index].rec[`MKB_Q_REPORTED]) begin
          np_bad_drops++;
        end else begin
          check(!np_model[index].bad_par || np_model[index].drop_ok,
                "a read dropped for a bad header raises HDR_PARITY");
        end
        cancelled[np_model[index].tag] = 0;
        np_model.delete(index);
        np_drops++;
        np_wait = 0;
      end
    end

    // Forwarded completion offer
    if (offer_cpl) begin
      found = 0;
      while (cpl_model.size() > 0) begin
        if (!cpl_model[0].flushed && fenced_match(cpl_model[0].rec, m_tx_rec)) begin
          found = 1;
          break;
        end
        if (cpl_model[0].drop_ok && !cpl_model[0].lines) begin
          void'(cpl_model.pop_front());
          cpl_drops++;
        end else break;
      end
      check(found, "forwarded completion is the next queued one");
      if (found) begin
        check(!cpl_model[0].seen_down, "completion queued across a link down is never sent");
        if (!cpl_model[0].bad_par) begin
          check(cpl_model[0].fence_abs <= dut_retired_hist[0],
                "forwarded completion leaves only after its fence");
        end
        class_charge(2, m_tx_rec, cpl_model[0].bad_par);
        void'(cpl_model.pop_front());
        cpl_offers++;
        cpl_wait = 0;
      end
    end

    // Flushed piece whose payload lines tx must skip
    if (m_skip_valid) begin
      found = 0;
      while (cpl_model.size() > 0) begin
        if (cpl_model[0].drop_ok && cpl_model[0].lines) begin
          found = 1;
          break;
        end
        if (cpl_model[0].drop_ok) begin
          void'(cpl_model.pop_front());
          cpl_drops++;
        end else break;
      end
      check(found, "skip names a flushed piece with payload lines");
      if (found) begin
        void'(cpl_model.pop_front());
        cpl_drops++;
        skips_seen++;
      end
    end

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
        if (m_tx_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE) begin
          check(m_tx_rec[`MKB_Q_CHG_HDR] == 1'b1 && m_tx_rec[`MKB_Q_CHG_DATA] == 9'd1,
                "one-DW posted write is charged PH 1 and PD 1");
          inline_offers[m_tx_rec[29]]++;
        end
        model_retired += posted_model[0].rcnt;
        void'(posted_model.pop_front());
        posted_offers++;
        posted_wait = 0;
      end else begin
        $display("tb_mkb_order: unexpected posted record seq %0d", m_tx_rec[95:64]);
      end
    end

    // Local completion offer or drop
    if (offer_local) begin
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
        if (parity_local && local_model[0].bad_par) begin
          check(m_log_hdr == logged(local_model[0].rec), "logged header of a local completion");
        end else if (local_model[0].reported) begin
          check(!parity_local, "reported bad completion dropped without a second event");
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
        end else if (posted_model[0].reported && !parity_evt) begin
          check(posted_model[0].bad_par, "slot of a reported bad record discarded quietly");
        end else begin
          check(parity_evt && !parity_done && posted_model[0].bad_par,
                "slot discarded for bad parity raises HDR_PARITY");
          check(m_log_hdr == logged(posted_model[0].rec), "logged header of a discarded slot");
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
    // Posted TLPs made on this side count here, forwarded writes on the other side.
    if ((parity_evt || (parity_local && !lcpl_done)) && !parity_done) begin
      found = 0;
      while (posted_model.size() > 0) begin
        free_retires();
        if (posted_model.size() == 0) break;
        if (!posted_model[0].retire && posted_model[0].bad_par && !posted_model[0].reported
            && !(posted_model[0].pbuf && posted_model[0].last)) begin
          found = 1;
          break;
        end
        if (silent(posted_model[0])) drop_silent_head();
        else break;
      end
      check(found, "HDR_PARITY matches an entry with bad parity");
      if (found) begin
        check(m_log_hdr == logged(posted_model[0].rec), "logged header of a posted entry");
        check(parity_local == !posted_model[0].pbuf, "posted parity discard counted by its owner");
        if (parity_local) own_posted_parity++;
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
      // A reported bad entry leaves without a trace, so the model only learns
      // of it at the next event. It is left out here and accounted for by the
      // retired count.
      foreach (posted_model[index]) begin
        if (first < 0 && !posted_model[index].retire && !silent(posted_model[index])) first = index;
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

    // Read and forwarded completion liveness
    begin
      int first;
      first = -1;
      foreach (np_model[index]) if (first < 0 && !np_model[index].drop_ok) first = index;
      if (first == 0 && !down && m_tx_ready && quiet_after_down == 0
          && !(np_model[0].tag_ok && (cancelled[np_model[0].tag] || cancel_prev[np_model[0].tag]))
          && (np_model[0].bad_par || (np_model[0].fence_abs <= dut_retired_hist[1]
              && class_credits_ok(
              1, np_model[0].rec, 1
          )))) begin
        np_wait++;
        check(np_wait <= LIVENESS_LIMIT, "ready read leaves without delay");
        if (np_wait > LIVENESS_LIMIT) np_wait = 0;
      end else if (!offer_np) begin
        np_wait = 0;
      end
      first = -1;
      foreach (cpl_model[index]) if (first < 0 && !cpl_model[index].drop_ok) first = index;
      if (first == 0 && !down && m_tx_ready && quiet_after_down == 0
          && (cpl_model[0].bad_par || (cpl_model[0].fence_abs <= dut_retired_hist[1]
              && class_credits_ok(
              2, cpl_model[0].rec, 1
          )))) begin
        cpl_wait++;
        check(cpl_wait <= LIVENESS_LIMIT, "ready forwarded completion leaves without delay");
        if (cpl_wait > LIVENESS_LIMIT) cpl_wait = 0;
      end else if (!offer_cpl) begin
        cpl_wait = 0;
      end
    end

    cancel_prev = cancel_vec;
    dut_retired_hist[1] = dut_retired_hist[0];
    dut_retired_hist[0] = dut_retired_abs;
    prev_valid = m_tx_valid;
    prev_ready = m_tx_ready;
    prev_rec = m_tx_rec;
  endtask

  // Record transfers taken this cycle and mark entries that may be dropped
  task automatic take_inputs();
    if (s_pq_valid && s_pq_ready) begin
      posted_pending.drop_ok = down || (!usable && needs_usable(posted_pending));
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
    if (s_nq_valid && s_nq_ready) begin
      np_pending.drop_ok   = down || (!usable && !np_pending.bad_par);
      np_pending.seen_down = down;
      np_model.push_back(np_pending);
    end
    if (s_cq_valid && s_cq_ready) begin
      cpl_pending.drop_ok   = down;
      cpl_pending.seen_down = down;
      cpl_model.push_back(cpl_pending);
    end
    foreach (np_model[index]) begin
      if (down || (!usable && !np_model[index].bad_par)) np_model[index].drop_ok = 1;
    end
    foreach (cpl_model[index]) if (down) cpl_model[index].drop_ok = 1;
    foreach (posted_model[index]) begin
      if (down || (!usable && needs_usable(posted_model[index]))) posted_model[index].drop_ok = 1;
    end
    foreach (local_model[index]) begin
      if (down) local_model[index].drop_ok = 1;
    end
  endtask

  // Drive the next cycle
  task automatic drive();
    bit pq_free;
    bit lq_free;
    bit nq_free;
    bit cq_free;

    // Link events
    if (down_left > 0) begin
      down_left--;
      down <= 1'b1;
      quiet_after_down = 64;
    end else if (link_init_request || $urandom_range(9999, 0) < down_pct) begin
      down_left = link_init_request ? 3 : $urandom_range(20, 1);
      link_init_request = 0;
      down <= 1'b1;
      if (usable_off_at_down) usable_hold = 0;
      quiet_after_down = 64;
    end else begin
      down <= 1'b0;
      if (quiet_after_down > 0) quiet_after_down--;
    end
    if (usable_hold) usable <= 1'b1;
    else if (usable_off_at_down) usable <= 1'b0;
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
        consumed[header_type(done.cls)] -= done.hdr;
        consumed[data_type(done.cls)] -= done.data;
      end else begin
        s_unc_valid <= 1'b0;
        settled[header_type(done.cls)] += done.hdr;
        settled[data_type(done.cls)] += done.data;
      end
    end else begin
      s_unc_valid <= 1'b0;
    end
    for (int kind = 0; kind < NUM_TYPES; kind++) begin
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
    s_fc_nph <= HDR_W'(limit_now[NPH]);
    s_fc_npd <= DATA_W'(limit_now[NPD]);
    s_fc_inf <= {
      inf_flag[CPLD], inf_flag[CPLH], inf_flag[NPD], inf_flag[NPH], inf_flag[PD], inf_flag[PH]
    };

    // Cancel queued reads now and then, as the tracker does for failed tags
    if (np_model.size() > 0 && $urandom_range(999, 0) < cancel_pct) begin
      cancelled[np_model[$urandom_range(np_model.size()-1, 0)].tag] = 1;
    end
    for (int tag = 0; tag < 256; tag++) cancel_vec[tag] <= cancelled[tag];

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

    // Read and forwarded completion inputs
    nq_free = !s_nq_valid || s_nq_ready || !rst_n;
    if (nq_free) begin
      if (np_directed.size() > 0) begin
        np_pending = np_directed.pop_front();
        s_nq_valid <= 1'b1;
      end else if ($urandom_range(99, 0) < nq_pct) begin
        np_pending = make_fenced(1, random_fence());
        s_nq_valid <= 1'b1;
      end else begin
        s_nq_valid <= 1'b0;
      end
      s_nq_rec <= np_pending.rec;
    end
    cq_free = !s_cq_valid || s_cq_ready || !rst_n;
    if (cq_free) begin
      if (cpl_directed.size() > 0) begin
        cpl_pending = cpl_directed.pop_front();
        s_cq_valid <= 1'b1;
      end else if ($urandom_range(99, 0) < cq_pct) begin
        cpl_pending = make_fenced(0, random_fence());
        s_cq_valid <= 1'b1;
      end else begin
        s_cq_valid <= 1'b0;
      end
      s_cq_rec <= cpl_pending.rec;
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
  task automatic set_returns(int posted_header, int posted_data, int cpl_header, int cpl_data,
                             int np_header = 100, int np_data = 100);
    return_pct[PH]   = posted_header;
    return_pct[PD]   = posted_data;
    return_pct[CPLH] = cpl_header;
    return_pct[CPLD] = cpl_data;
    return_pct[NPH]  = np_header;
    return_pct[NPD]  = np_data;
  endtask

  task automatic relink(int cap_ph, int cap_pd, int cap_cplh, int cap_cpld, bit inf_ph, bit inf_pd,
                        bit inf_cplh, bit inf_cpld, int cap_nph = 32, int cap_npd = 64,
                        bit inf_nph = 0, bit inf_npd = 0);
    next_cap = '{cap_ph, cap_pd, cap_cplh, cap_cpld, cap_nph, cap_npd};
    next_inf = '{inf_ph, inf_pd, inf_cplh, inf_cpld, inf_nph, inf_npd};
    link_init_request = 1;
    repeat (80) @(posedge clk);
  endtask

  task automatic traffic_off();
    pq_pct = 0;
    lq_pct = 0;
    nq_pct = 0;
    cq_pct = 0;
    cancel_pct = 0;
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
  // A netlist has no counters left to read, so its build checks the credits at the ports only.
  task automatic check_consumed();
`ifndef MKB_NETLIST
    check(u_dut.consumed_ph == HDR_W'(consumed[PH]), $sformatf(
          "PH consumed %0d, model %0d", u_dut.consumed_ph, wrap(consumed[PH], HDR_W)));
    check(u_dut.consumed_pd == DATA_W'(consumed[PD]), $sformatf(
          "PD consumed %0d, model %0d", u_dut.consumed_pd, wrap(consumed[PD], DATA_W)));
    check(u_dut.consumed_cplh == HDR_W'(consumed[CPLH]), $sformatf(
          "CPLH consumed %0d, model %0d", u_dut.consumed_cplh, wrap(consumed[CPLH], HDR_W)));
    check(u_dut.consumed_cpld == DATA_W'(consumed[CPLD]), $sformatf(
          "CPLD consumed %0d, model %0d", u_dut.consumed_cpld, wrap(consumed[CPLD], DATA_W)));
    check(u_dut.consumed_nph == HDR_W'(consumed[NPH]), $sformatf(
          "NPH consumed %0d, model %0d", u_dut.consumed_nph, wrap(consumed[NPH], HDR_W)));
    check(u_dut.consumed_npd == DATA_W'(consumed[NPD]), $sformatf(
          "NPD consumed %0d, model %0d", u_dut.consumed_npd, wrap(consumed[NPD], DATA_W)));
`endif
  endtask

  task automatic settle(int cycles);
    traffic_off();
    usable_hold = 1;
    ready_pct   = 100;
    set_returns(100, 100, 100, 100);
    cover_fences();
`ifdef MKB_NETLIST
    // Wait for 200 quiet cycles at the ports, because a netlist has no busy flags left
    begin
      int waited;
      int quiet;
      waited = 0;
      quiet = 0;
      while (waited < 5000 && quiet < 200) begin
        @(posedge clk);
        waited++;
        if (s_lq_valid || s_nq_valid || s_cq_valid || s_pq_valid || m_tx_valid || m_npdrop_valid
            || m_skip_valid || m_odisc_valid || m_log_valid)
          quiet = 0;
        else quiet++;
      end
      check(waited < 5000, "ports go quiet once credits return");
    end
`else
    begin
      int waited;
      waited = 0;
      while (waited < 5000 && (u_dut.local_busy || u_dut.np_busy
             || u_dut.cpl_head_valid || u_dut.posted_busy || u_dut.out_valid_reg
             || s_lq_valid || s_nq_valid || s_cq_valid || s_pq_valid)) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 5000, $sformatf(
            "queues drain once credits return, levels posted %0d local %0d np %0d cpl %0d out %0d",
            u_dut.u_posted.level_reg,
            u_dut.local_head_valid,
            u_dut.np_head_valid,
            u_dut.cpl_head_valid,
            u_dut.out_valid_reg
            ));
    end
`endif
    repeat (cycles) @(posedge clk);
    check_consumed();
  endtask

  task automatic random_phase(string name, int cycles);
    $display("tb_mkb_order: phase %s, %0d cycles", name, cycles);
    for (int step = 0; step < cycles; step += 250) begin
      if (step % 1000 == 0) begin
        set_returns($urandom_range(100, 0), $urandom_range(100, 0), $urandom_range(100, 0),
                    $urandom_range(100, 0), $urandom_range(100, 0), $urandom_range(100, 0));
        if ($urandom_range(3, 0) == 0) return_pct[$urandom_range(NUM_TYPES-1, 0)] = 0;
      end
      ready_pct = $urandom_range(100, 30);
      repeat (250) @(posedge clk);
    end
  endtask

  int mark_posted;
  int mark_local;
  int mark_lq_full;
  int mark_nq_full;
  int mark_cq_full;
  int mark_np;
  int mark_cpl;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mkb_order: seed %0d", seed);

    rst_n = 1'b0;
    posted_pending = '{default: 0};
    local_pending = '{default: 0};
    next_cap = '{32, 1024, 32, 1024, 32, 64};
    next_inf = '{0, 0, 0, 0, 0, 0};
    limit_now = '{0, 0, 0, 0, 0, 0};
    limit_prev = '{0, 0, 0, 0, 0, 0};
    np_pending = '{default: 0};
    cpl_pending = '{default: 0};
    next_tag = 0;
    lines_pct = 60;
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
    nq_pct = 25;
    cq_pct = 25;
    cancel_pct = 30;
    parity_mode = 1;
    unc_pct = 20;
    random_phase("random", 8000);

    // Infinite flags
    settle(200);
    relink(8, 64, 4, 16, 1, 0, 0, 1, 2, 4, 1, 0);
    pq_pct = 70;
    lq_pct = 30;
    nq_pct = 30;
    cq_pct = 30;
    cancel_pct = 10;
    parity_mode = 1;
    unc_pct = 10;
    random_phase("infinite PH, NPH and CPLD", 3000);
    settle(200);
    relink(4, 40, 16, 256, 0, 1, 1, 0, 4, 8, 0, 1);
    pq_pct = 70;
    lq_pct = 30;
    nq_pct = 30;
    cq_pct = 30;
    cancel_pct = 10;
    parity_mode = 1;
    random_phase("infinite PD, NPD and CPLH", 3000);

    // Posted keeps flowing while reads and completions wait for credits
    settle(200);
    relink(16, 512, 2, 64, 0, 0, 0, 0, 2, 64, 0, 0);
    $display("tb_mkb_order: phase reads and completions starved");
    set_returns(100, 100, 0, 0, 0, 0);
    pq_pct = 80;
    lq_pct = 80;
    nq_pct = 80;
    cq_pct = 80;
    ready_pct = 90;
    repeat (300) @(posedge clk);
    mark_posted  = posted_offers;
    mark_local   = local_offers;
    mark_np      = np_offers;
    mark_cpl     = cpl_offers;
    mark_lq_full = 0;
    mark_nq_full = 0;
    mark_cq_full = 0;
    repeat (1000) begin
      @(posedge clk);
      if (!s_lq_ready) mark_lq_full++;
      if (!s_nq_ready) mark_nq_full++;
      if (!s_cq_ready) mark_cq_full++;
    end
    check(local_offers == mark_local, "no completion sent without completion credits");
    check(np_offers == mark_np, "no read sent without NPH credits");
    check(cpl_offers == mark_cpl, "no forwarded completion sent without completion credits");
    check(posted_offers - mark_posted > 300, "posted writes flow while reads and completions wait");
    check(mark_lq_full > 500 && mark_nq_full > 500 && mark_cq_full > 500,
          "local completion, read and forwarded completion queues filled while starved");
    $display("tb_mkb_order: %0d posted sent while reads and completions waited",
             posted_offers - mark_posted);

    // Completions and posted keep flowing while reads wait for credits
    settle(200);
    relink(16, 512, 16, 256, 0, 0, 0, 0, 1, 64, 0, 0);
    $display("tb_mkb_order: phase reads starved");
    set_returns(100, 100, 100, 100, 0, 0);
    pq_pct = 60;
    lq_pct = 30;
    nq_pct = 80;
    cq_pct = 60;
    ready_pct = 100;
    repeat (300) @(posedge clk);
    mark_posted = posted_offers;
    mark_np     = np_offers;
    mark_cpl    = cpl_offers;
    repeat (1500) @(posedge clk);
    $display("tb_mkb_order: %0d posted and %0d forwarded completions sent while reads waited",
             posted_offers - mark_posted, cpl_offers - mark_cpl);
    check(np_offers == mark_np, "no read sent once NPH is spent");
    check(posted_offers - mark_posted > 250 && cpl_offers - mark_cpl > 60,
          "posted and completions flow while reads are starved");

    // Completions keep flowing while posted waits for credits
    settle(300);
    relink(2, 64, 32, 1024, 0, 0, 0, 0);
    $display("tb_mkb_order: phase posted starved");
    set_returns(0, 0, 100, 100);
    fence_from_retired = 1;
    fence_ahead = 0;
    pq_pct = 80;
    lq_pct = 60;
    nq_pct = 40;
    cq_pct = 40;
    repeat (300) @(posedge clk);
    mark_local = local_offers;
    mark_np    = np_offers;
    mark_cpl   = cpl_offers;
    repeat (1500) @(posedge clk);
    $display(
        "tb_mkb_order: %0d local, %0d forwarded completions and %0d reads sent while posted waited",
        local_offers - mark_local, cpl_offers - mark_cpl, np_offers - mark_np);
    check(local_offers - mark_local > 80, "completions flow while posted is starved");
    check(np_offers - mark_np > 150 && cpl_offers - mark_cpl > 120,
          "reads and forwarded completions flow while posted is starved");
    fence_from_retired = 0;
    fence_ahead = 6;

    // Peer usable changes, parity errors only where no other drop applies
    settle(300);
    relink(32, 1024, 32, 1024, 0, 0, 0, 0);
    pq_pct = 70;
    lq_pct = 25;
    nq_pct = 20;
    cq_pct = 20;
    cancel_pct = 20;
    parity_mode = 2;
    usable_toggle_pct = 150;
    usable_hold = 0;
    unc_pct = 10;
    random_phase("usable changes", 5000);

    // Link down under traffic
    settle(300);
    pq_pct = 70;
    lq_pct = 30;
    nq_pct = 30;
    cq_pct = 30;
    cancel_pct = 20;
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

    // Reads with a bad header: DW1 bad, DW0 bad and reported, both tags bad
    settle(200);
    $display("tb_mkb_order: phase bad read headers");
    relink(32, 1024, 32, 1024, 0, 0, 0, 0);
    parity_mode = 0;
    begin
      fenced_item_t item;
      int tags[4];
      int drops_seen[$];
      int events_seen;
      int sends_before;
      int copy_before;
      int unknown_before;
      sends_before = np_offers;
      copy_before = np_copy_drops;
      unknown_before = np_unknown_drops;
      for (int kind = 0; kind < 4; kind++) begin
        item = make_fenced(1, dut_retired_abs);
        tags[kind] = item.tag;
        item.bad_par = kind != 3;
        if (kind == 0 || kind == 2) item.rec[129] ^= 1'b1;
        if (kind == 1) item.rec[128] ^= 1'b1;
        if (kind == 1) item.rec[`MKB_Q_REPORTED] = 1'b1;
        if (kind == 2) item.rec[`MKB_Q_ETPAR] ^= 1'b1;
        item.copy_bad = kind == 2;
        item.tag_ok = kind != 2;
        np_directed.push_back(item);
      end
      events_seen = 0;
      for (int step = 0; step < 80; step++) begin
        @(posedge clk);
        if (m_npdrop_valid) drops_seen.push_back(int'(m_npdrop_tag));
        if (m_evt[`MKB_EVT_HDR_PARITY]) events_seen++;
      end
      check(drops_seen.size() == 2 && drops_seen[0] == tags[0] && drops_seen[1] == tags[1],
            "reads with DW1 bad and with DW0 bad report their tags, both bad reports none");
      check(events_seen == 2, "HDR_PARITY for the unreported bad reads only");
      check(np_offers == sends_before + 1, "only the good read is sent");
      check(np_copy_drops == copy_before + 1, "the DW1 fault is reported through the tag copy");
      check(np_unknown_drops == unknown_before + 1, "the read with both tags bad is dropped");
    end

    // Flip a DW1 bit in the queue RAM through the model's injection port
    // The netlist's RAM macros have no injection port, so its build leaves this phase out.
`ifndef MKB_NETLIST
    settle(200);
    $display("tb_mkb_order: phase read corrupted in the queue RAM");
    relink(32, 1024, 32, 1024, 0, 0, 0, 0, 0, 64);
    begin
      fenced_item_t item;
      int tags[4];
      int drops_seen[$];
      int events_seen;
      int sends_before;
      sends_before = np_offers;
      for (int index = 0; index < 4; index++) begin
        item = make_fenced(1, dut_retired_abs);
        tags[index] = item.tag;
        np_directed.push_back(item);
      end
      repeat (20) @(posedge clk);
      check(np_model.size() == 4 && u_dut.u_np.stored_reg == 2,
            "the third and fourth reads wait in the queue RAM");

      // Flip tag bit 0 of the oldest word in the RAM, the third read
      u_dut.u_np.u_ram.inj_addr <= {3'd0, u_dut.u_np.ram_rd_reg};
      u_dut.u_np.u_ram.inj_mask <= 192'd1 << 40;
      u_dut.u_np.u_ram.inj_valid <= 1'b1;
      np_model[2].rec[40] ^= 1'b1;
      np_model[2].bad_par = 1;
      @(posedge clk);
      events_seen = 0;
      cap[NPH] += 4;
      for (int step = 0; step < 80; step++) begin
        @(posedge clk);
        if (m_npdrop_valid) drops_seen.push_back(int'(m_npdrop_tag));
        if (m_evt[`MKB_EVT_HDR_PARITY]) events_seen++;
      end
      check(drops_seen.size() == 1 && drops_seen[0] == tags[2],
            "the corrupted read is reported with the tag of its copy");
      check(events_seen == 1, "the corrupted read raises HDR_PARITY");
      check(np_offers == sends_before + 3, "the other three reads are sent");
    end
`endif
    parity_mode = 1;

    // Reads and MSI-X writes queued toward a side that is up but not usable
    settle(200);
    $display("tb_mkb_order: phase requests toward an unusable side");
    relink(32, 1024, 32, 1024, 0, 0, 0, 0);
    parity_mode = 0;
    begin
      fenced_item_t item;
      posted_item_t msix;
      posted_item_t msix_other;
      int tags[4];
      int drops_seen[$];
      int reads_before;
      int posted_before;
      int saved_local_pct;

      // Build two MSI-X writes, one of them fenced
      saved_local_pct = local_posted_pct;
      local_posted_pct = 100;
      do msix = make_posted(); while (msix.rec[`MKB_Q_SRC] != `MKB_SRC_INLINE);
      do msix_other = make_posted(); while (msix_other.rec[`MKB_Q_SRC] != `MKB_SRC_INLINE);
      local_posted_pct = saved_local_pct;
      msix.rec[`MKB_Q_MSI_VECTOR] = 5'd21;
      msix.rec[`MKB_Q_MSI_FENCED] = 1'b1;
      msix_other.rec[`MKB_Q_MSI_VECTOR] = 5'd6;
      msix_other.rec[`MKB_Q_MSI_FENCED] = 1'b0;

      // Queue four reads and the writes while usable is low
      usable_hold = 0;
      usable <= 1'b0;
      @(posedge clk);
      reads_before = np_offers;
      posted_before = posted_offers;
      msi_return_log.delete();
      for (int index = 0; index < 4; index++) begin
        item = make_fenced(1, dut_retired_abs);
        tags[index] = item.tag;
        np_directed.push_back(item);
      end
      posted_directed.push_back(msix);
      posted_directed.push_back(msix_other);
      for (int step = 0; step < 80; step++) begin
        @(posedge clk);
        if (m_npdrop_valid) drops_seen.push_back(int'(m_npdrop_tag));
      end
      check(np_offers == reads_before, "no read leaves toward an unusable side");
      check(posted_offers == posted_before, "no MSI-X write leaves toward an unusable side");
      check(drops_seen.size() == 4 && drops_seen[0] == tags[0] && drops_seen[3] == tags[3],
            $sformatf("every read toward an unusable side is dropped and reported, %0d reports",
                      drops_seen.size()));
      check(msi_return_log.size() == 2 && msi_return_log[0] == 'h35 && msi_return_log[1] == 'h06,
            $sformatf("both discarded MSI-X writes are handed back with vector and fence, %0d",
                      msi_return_log.size()));

      // The side is usable again, so new requests leave
      usable_hold = 1;
      repeat (4) @(posedge clk);
      local_posted_pct = 100;
      do msix = make_posted(); while (msix.rec[`MKB_Q_SRC] != `MKB_SRC_INLINE);
      local_posted_pct = saved_local_pct;
      np_directed.push_back(make_fenced(1, dut_retired_abs));
      posted_directed.push_back(msix);
      repeat (40) @(posedge clk);
      check(np_offers == reads_before + 1, "a read leaves once the side is usable again");
      check(posted_offers == posted_before + 1, "an MSI-X write leaves once the side is usable again");
    end
    parity_mode = 1;

    // MSI-X writes discarded by a flush are not handed back
    settle(200);
    $display("tb_mkb_order: phase MSI-X writes flushed");
    relink(0, 1024, 32, 1024, 0, 0, 0, 0);
    set_returns(0, 100, 100, 100);
    parity_mode = 0;
    begin
      posted_item_t msix;
      int saved_local_pct;
      int posted_before;

      // Hold two writes for posted credits, then take the link down and usable with it
      saved_local_pct = local_posted_pct;
      local_posted_pct = 100;
      posted_before = posted_offers;
      msi_return_log.delete();
      repeat (2) begin
        do msix = make_posted(); while (msix.rec[`MKB_Q_SRC] != `MKB_SRC_INLINE);
        posted_directed.push_back(msix);
      end
      local_posted_pct = saved_local_pct;
      repeat (20) @(posedge clk);
      check(posted_model.size() == 2, "MSI-X writes wait for posted credits");
      usable_off_at_down = 1;
      link_init_request = 1;
      repeat (60) @(posedge clk);
      check(posted_offers == posted_before, "no flushed MSI-X write leaves");
      check(msi_return_log.size() == 0, "no MSI-X write is handed back from a flush");
`ifndef MKB_NETLIST
      check(!u_dut.posted_busy, "flushed MSI-X writes left the queue");
`endif
      usable_off_at_down = 0;
      usable_hold = 1;
    end
    relink(32, 1024, 32, 1024, 0, 0, 0, 0);
    parity_mode = 1;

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
    while (np_model.size() > 0 && np_model[0].drop_ok && !np_model[0].tag_ok)
    void'(np_model.pop_front());
    while (cpl_model.size() > 0 && cpl_model[0].drop_ok && !cpl_model[0].lines) begin
      void'(cpl_model.pop_front());
    end
    check(np_model.size() == 0, "every read left or was dropped");
    check(cpl_model.size() == 0, "every forwarded completion left or was dropped");
    check(np_offers > 500 && cpl_offers > 500 && np_drops > 20 && skips_seen > 5,
          "reads, completions, cancel drops and skipped pieces were all seen");
    check(dut_retired_abs == model_retired, "final retired count equals the model");
    check(dut_retired_abs == taken_total, "every retire count taken in was retired");
    $display("tb_mkb_order: posted sent %0d, completions sent %0d, slots discarded %0d",
             posted_offers, local_offers, odisc_count);
    $display("tb_mkb_order: one-DW inline posted writes sent %0d with 3-DW, %0d with 4-DW headers",
             inline_offers[0], inline_offers[1]);
    $display("tb_mkb_order: %0d parity discards of posted TLPs made on this side",
             own_posted_parity);
    check(own_posted_parity > 0, "parity discards of posted TLPs made on this side seen");
    check(inline_offers[0] > 20 && inline_offers[1] > 20,
          "inline posted writes of both sizes sent");
    $display("tb_mkb_order: silent drops %0d, completion drops %0d, take-backs %0d", silent_drops,
             local_drops, takebacks);
    $display("tb_mkb_order: reads sent %0d, reads dropped %0d, forwarded completions sent %0d",
             np_offers, np_drops, cpl_offers);
    $display("tb_mkb_order: bad reads dropped %0d, by the tag copy %0d, with both tags bad %0d",
             np_bad_drops, np_copy_drops, np_unknown_drops);
    check(np_copy_drops > 0, "a bad read was reported through its tag copy");
    $display("tb_mkb_order: MSI-X writes handed back %0d", msi_returns);
    check(msi_returns > 10, "MSI-X writes handed back under traffic");
    check(np_unknown_drops > 0, "a bad read with both tags bad was dropped");
    $display("tb_mkb_order: forwarded completions dropped %0d, pieces skipped %0d", cpl_drops,
             skips_seen);
    $display("tb_mkb_order: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_order: failed");
    $finish;
  end

endmodule
