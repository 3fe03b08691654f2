// Receive parser unit testbench

`include "mkb_defs.vh"

module tb_mkb_rx;

  // Random source
  int unsigned rng_state;
  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction
  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'(rnd32() % n);
  endfunction
  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  // Scoreboard
  int passed = 0;
  int failed = 0;
  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 40) $display("FAIL %0t %s", $time, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_rx: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endtask

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic down = 1'b0;
  logic flush = 1'b0;
  wire req_busy;
  logic [`MKB_FCFG_W-1:0] fcfg = '0;
  logic [`MKB_FENCE_W-1:0] retired_cnt = '0;
  wire [`MKB_FENCE_W-1:0] posted_cnt;
  logic [`MKB_DATA_W-1:0] s_rx_data = '0;
  logic s_rx_valid = 1'b0;
  wire s_rx_ready;
  logic [1:0] s_rx_sop = '0;
  logic [1:0] s_rx_eop = '0;
  logic [7:0] s_rx_last_dw = '0;
  logic [1:0] s_rx_nullify = '0;
  wire m_req_valid;
  logic m_req_ready = 1'b0;
  wire [`MKB_REQ_W-1:0] m_req_rec;
  wire m_pw_valid;
  wire [`MKB_PB_DWP_W-1:0] m_pw_ptr;
  wire [5:0] m_pw_count;
  wire [`MKB_DATA_W-1:0] m_pw_data;
  wire [1:0] m_pa_valid;
  wire [11:0] m_pa_slot;
  wire [19:0] m_pa_unit;
  wire [11:0] m_pa_units;
  wire [1:0] m_pe_valid;
  wire [11:0] m_pe_slot;
  wire [3:0] m_pe_status;
  logic [6:0] pfree_slots = 7'd64;
  logic [10:0] pfree_units = 11'd1024;
  logic [1:0] pfc_ph_ret = '0;
  logic [6:0] pfc_pd_ret = '0;
  logic [7:0] pfc_load_ph = 8'd63;
  logic [11:0] pfc_load_pd = 12'd992;
  wire [1:0] m_cs_valid;
  wire [255:0] m_cs_hdr;
  wire [1:0] m_cd_valid;
  wire [7:0] m_cd_first;
  wire [7:0] m_cd_last;
  wire [`MKB_DATA_W-1:0] m_cd_data;
  wire [1:0] m_ce_valid;
  wire [1:0] m_ce_ok;
  wire [31:0] m_ce_fence;
  wire [1:0] m_ce_fdone;
  logic pbuf_hold = 1'b0;
  wire [`MKB_EVT_N-1:0] m_evt;
  wire [1:0] m_log_valid;
  wire [7:0] m_log_code;
  wire [255:0] m_log_hdr;
  wire [1:0] m_drop_valid;
  wire [1:0] m_drop_posted;
  wire [17:0] m_drop_units;

  always #1 clk = ~clk;

  mkb_rx dut (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .flush(flush),
      .req_busy(req_busy),
      .fcfg(fcfg),
      .retired_cnt(retired_cnt),
      .posted_cnt(posted_cnt),
      .s_rx_data(s_rx_data),
      .s_rx_valid(s_rx_valid),
      .s_rx_ready(s_rx_ready),
      .s_rx_sop(s_rx_sop),
      .s_rx_eop(s_rx_eop),
      .s_rx_last_dw(s_rx_last_dw),
      .s_rx_nullify(s_rx_nullify),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_rec(m_req_rec),
      .m_pw_valid(m_pw_valid),
      .m_pw_ptr(m_pw_ptr),
      .m_pw_count(m_pw_count),
      .m_pw_data(m_pw_data),
      .m_pa_valid(m_pa_valid),
      .m_pa_slot(m_pa_slot),
      .m_pa_unit(m_pa_unit),
      .m_pa_units(m_pa_units),
      .m_pe_valid(m_pe_valid),
      .m_pe_slot(m_pe_slot),
      .m_pe_status(m_pe_status),
      .pfree_slots(pfree_slots),
      .pfree_units(pfree_units),
      .pfc_ph_ret(pfc_ph_ret),
      .pfc_pd_ret(pfc_pd_ret),
      .pfc_load_ph(pfc_load_ph),
      .pfc_load_pd(pfc_load_pd),
      .m_drop_valid(m_drop_valid),
      .m_drop_posted(m_drop_posted),
      .m_drop_units(m_drop_units),
      .m_cs_valid(m_cs_valid),
      .m_cs_hdr(m_cs_hdr),
      .m_cd_valid(m_cd_valid),
      .m_cd_first(m_cd_first),
      .m_cd_last(m_cd_last),
      .m_cd_data(m_cd_data),
      .m_ce_valid(m_ce_valid),
      .m_ce_ok(m_ce_ok),
      .m_ce_fence(m_ce_fence),
      .m_ce_fdone(m_ce_fdone),
      .pbuf_hold(pbuf_hold),
      .m_evt(m_evt),
      .m_log_valid(m_log_valid),
      .m_log_code(m_log_code),
      .m_log_hdr(m_log_hdr)
  );

  // TLP as sent on the link
  class Tlp;
    int id;
    string kind;
    bit expect_malformed;
    logic [31:0] pre[$];
    logic [31:0] hdr[4];
    int hlen;
    bit td;
    bit nullify;
    bit abort;
    logic [31:0] pay[$];
    int hdr_beat;
    int hdr_half;
    bit end_in_hdr_beat;
    bit has_slot;
    int written;
    // completion end as the model sees it at the header
    int cpl_epoch;
    bit cpl_data_ok;
    bit cpl_ok;
    logic [15:0] cpl_fence;
    bit cpl_ido;
    int cpl_lookup;
    int cpl_bucket;
    function int total();
      return pre.size() + hlen + pay.size() + (td ? 1 : 0);
    endfunction
    function logic [31:0] word(int i);
      if (i < pre.size()) return pre[i];
      i -= pre.size();
      if (i < hlen) return hdr[i];
      if (i < hlen + pay.size()) return pay[i-hlen];
      return 32'hd1e57000 ^ id;
    endfunction
  endclass

  class Beat;
    bit marker_down;
    int down_cycles;
    logic [31:0] dw[32];
    bit [1:0] sop, eop, nul;
    bit [7:0] last;
    Tlp starts[$];
    Tlp cont;
    int cont_count;
    bit cont_ends;
    Tlp aborted;
    // TLP words held by each half
    Tlp htlp[2];
    int hw0[2];
    int hw1[2];
  endclass

  // Header fields

  function automatic logic [2:0] fmt_of(Tlp t);
    return t.hdr[0][31:29];
  endfunction
  function automatic logic [4:0] type_of(Tlp t);
    return t.hdr[0][28:24];
  endfunction
  function automatic int length_of(Tlp t);
    int l = int'(t.hdr[0][9:0]);
    return (l == 0) ? 1024 : l;
  endfunction

  // Reference rules: name the TLP from Fmt and Type, then apply the checks
  function automatic string tlp_name(Tlp t);
    logic [2:0] f = fmt_of(t);
    logic [4:0] y = type_of(t);
    if (t.pre.size() > 0) return "";
    if (y == 5'b00000 && (f == 3'b000 || f == 3'b001)) return "MRd";
    if (y == 5'b00000 && (f == 3'b010 || f == 3'b011)) return "MWr";
    if (y == 5'b00001 && (f == 3'b000 || f == 3'b001)) return "MRdLk";
    if (y == 5'b00010 && f == 3'b000) return "IORd";
    if (y == 5'b00010 && f == 3'b010) return "IOWr";
    if (y == 5'b00100 && f == 3'b000) return "CfgRd0";
    if (y == 5'b00100 && f == 3'b010) return "CfgWr0";
    if (y == 5'b00101 && f == 3'b000) return "CfgRd1";
    if (y == 5'b00101 && f == 3'b010) return "CfgWr1";
    if (y[4:3] == 2'b10 && y[2:0] < 3'd6 && f == 3'b001) return "Msg";
    if (y[4:3] == 2'b10 && y[2:0] < 3'd6 && f == 3'b011) return "MsgD";
    if ((y == 5'b01010 || y == 5'b01011) && f == 3'b000) return "Cpl";
    if ((y == 5'b01010 || y == 5'b01011) && f == 3'b010) return "CplD";
    if ((y == 5'b01100 || y == 5'b01101 || y == 5'b01110) && (f == 3'b010 || f == 3'b011))
      return "Atomic";
    return "";
  endfunction

  function automatic bit is_posted_name(string n);
    return n == "MWr" || n == "Msg" || n == "MsgD";
  endfunction
  function automatic bit is_cpl_name(string n);
    return n == "Cpl" || n == "CplD";
  endfunction

  function automatic int ref_class(Tlp t);
    string n = tlp_name(t);
    bit at = t.hdr[0][11:10] != 0;
    case (n)
      "MWr": return at ? `MKB_CLS_UNSUP_P : `MKB_CLS_MWR;
      "MRd": return at ? `MKB_CLS_UNSUP_NP : `MKB_CLS_MRD;
      "CfgRd0": return `MKB_CLS_CFGRD;
      "CfgWr0": return `MKB_CLS_CFGWR;
      "Msg": return `MKB_CLS_MSG;
      "MsgD": return `MKB_CLS_MSGD;
      default: return `MKB_CLS_UNSUP_NP;
    endcase
  endfunction

  function automatic int expected_size(Tlp t);
    return (fmt_of(t) [0] ? 4 : 3) + (fmt_of(t) [1] ? length_of(t) : 0) + (t.hdr[0][15] ? 1 : 0);
  endfunction

  function automatic bit header_rules_fail(Tlp t, int mps);
    string n = tlp_name(t);
    int len = length_of(t);
    logic [3:0] fbe = t.hdr[1][3:0];
    logic [3:0] lbe = t.hdr[1][7:4];
    logic [31:0] a = fmt_of(t) [0] ? t.word(3) : t.word(2);
    int limit = 32 << ((mps > 2) ? 2 : mps);
    bit memreq = n == "MRd" || n == "MWr" || n == "MRdLk";
    bit has_be = memreq || n == "IORd" || n == "IOWr" || n.substr(0, 2) == "Cfg";
    if (n == "") return 1;
    if (fmt_of(t) [1] && len > limit) return 1;
    if (memreq && int'(a[11:2]) + len > 1024) return 1;
    if (has_be) begin
      if (len == 1 && lbe != 0) return 1;
      if (len > 1 && (fbe == 0 || lbe == 0)) return 1;
      if (len > 2 || (len == 2 && !(memreq && !a[2]))) begin
        if (!(fbe inside {4'b1111, 4'b1110, 4'b1100, 4'b1000})) return 1;
        if (!(lbe inside {4'b1111, 4'b0111, 4'b0011, 4'b0001})) return 1;
      end
    end
    if (n.substr(0, 2) == "Cfg") begin
      if (len != 1 || lbe != 0 || t.hdr[0][22:20] != 0) return 1;
      if (t.hdr[0][18] || t.hdr[0][13] || t.hdr[0][12]) return 1;
    end
    return 0;
  endfunction

  function automatic logic [127:0] raw_header(Tlp t);
    logic [31:0] first = t.word(0);
    return {first[29] ? t.word(3) : 32'd0, t.word(2), t.word(1), t.word(0)};
  endfunction
  // Header words past the end of a short TLP are whatever the beat held there
  function automatic void push_log(Tlp t);
    logic [127:0] mask = '1;
    for (int i = 0; i < 4; i++) if (i >= t.total()) mask[32*i+:32] = '0;
    exp_log.push_back(raw_header(t) & mask);
    exp_log_mask.push_back(mask);
    log_exp_total++;
  endfunction

  // Find the header DW that names the credit class, the first one after any TLP prefixes among
  // the TLP's DWs in the half where it starts. Without one the TLP is charged as a non-posted
  // request without data.
  function automatic bit charge_header(Tlp t, output logic [31:0] dw);
    int n = (t.total() < 16) ? t.total() : 16;
    dw = '0;
    for (int i = 0; i < n; i++) begin
      logic [31:0] w = t.word(i);
      if (w[31:29] != 3'b100) begin
        dw = w;
        return 1;
      end
    end
    return 0;
  endfunction

  // Credits the sender charged for a TLP, as the receive side counts them
  function automatic bit charges_none(Tlp t);
    logic [31:0] dw;
    return charge_header(t, dw) && dw[28:25] == 4'b0101;
  endfunction
  function automatic bit charges_posted(Tlp t);
    logic [31:0] dw;
    if (!charge_header(t, dw)) return 0;
    return (dw[28:24] == 5'b00000 && dw[30]) || dw[28:27] == 2'b10;
  endfunction
  function automatic int data_credits(Tlp t);
    logic [31:0] dw;
    if (!charge_header(t, dw) || !dw[30]) return 0;
    return (dw[9:0] == 0) ? 256 : (int'(dw[9:0]) + 3) / 4;
  endfunction

  // A dropped TLP returns the credits the sender charged
  function automatic void push_drop(Tlp t);
    if (charges_none(t)) return;
    exp_drop_posted.push_back(charges_posted(t));
    exp_drop_units.push_back(data_credits(t));
  endfunction

  // Records carry the header as received, TD included
  function automatic logic [127:0] rec_header(Tlp t);
    return raw_header(t);
  endfunction
  function automatic logic [3:0] parity4(logic [127:0] h);
    return {^h[127:96], ^h[95:64], ^h[63:32], ^h[31:0]};
  endfunction
  function automatic logic [3:0] fold_hash(logic [15:0] id);
    return id[3:0] ^ id[7:4] ^ id[11:8] ^ id[15:12];
  endfunction

  // Expected outputs
  typedef struct {
    logic [127:0] hdr;
    logic [63:0] data;
    logic [15:0] fence;
    bit ido;
    int lookup_cycle;
    int bucket_cycle;
    int cls;
    int slot;
    int unit;
    bit end_known;
    int tlp_id;
    int due;
  } exp_req_t;
  typedef struct {
    int slot;
    int unit;
    int unit_count;
    int due;
  } exp_pa_t;
  typedef struct {
    int slot;
    int status;
    int tlp_id;
    int due;
  } exp_pe_t;
  // One completion lane event: kind 0 start, 1 payload, 2 end
  typedef struct {
    int kind;
    int half;
    int tlp_id;
    logic [127:0] hdr;
    int first;
    int last;
    int word0;
    bit ok;
    logic [15:0] fence;
    bit ido;
    int lookup_cycle;
    int bucket_cycle;
    int due;
  } exp_cpl_t;

  exp_req_t exp_req[$];
  exp_pa_t exp_pa[$];
  exp_pe_t exp_pe[$];
  exp_cpl_t exp_cpl[$];
  // Credits to return for TLPs dropped without a slot or record: {posted, units}
  int exp_drop_posted[$];
  int exp_drop_units[$];
  int cov_drop_posted = 0;
  int cov_drop_np = 0;
  int cov_drop_big = 0;
  // Record DW0 and drop returns as seen, {posted, units}, for the directed checks
  logic [31:0] seen_req_dw0[$];
  int seen_drop_posted[$];
  int seen_drop_units[$];
  // Logs expected and seen since the last reset, counted at the clock edge
  int log_exp_total = 0;
  int log_seen_total = 0;
  logic [127:0] exp_log[$];
  logic [127:0] exp_log_mask[$];
  logic [127:0] got_log[$];
  int exp_evt[3];
  int got_evt[3];
  Tlp tlp_by_id[int];

  // Model state
  int model_slots = 0;
  int model_units = 0;
  int model_posted = 0;
  logic [15:0] bucket[16];
  int bucket_cycle[16];
  int alloc_slots_of_cycle[int];
  int alloc_units_of_cycle[int];
  // Partner credits as the receive side counts them, and the return policy
  int credit_ph = 0;
  int credit_pd = 0;
  bit credit_down_prev = 1'b1;
  int credit_cap_ph = 63;
  int credit_cap_pd = 992;
  int credit_ret_pct = 100;
  int blackout_pct = 0;
  int blackout_left = 0;
  int cov_stall_half[2];
  int cov_stall_cycles = 0;
  int cov_stall_long = 0;
  int cov_skid = 0;
  int cov_credit_drop = 0;
  int pfree_slots_hist[int];
  int pfree_units_hist[int];
  int retired_hist[int];
  int cycle = 0;
  int cap_slots = 64;
  int cap_units = 1024;
  int free_hold = 0;
  int ready_stall = 0;
  int valid_gap = 0;
  int mps = 2;

  // Latency: a record two cycles after its beat was taken when nothing is queued ahead of it
  // and xlat never stalls, an end status known in the header beat five cycles after it
  function automatic int req_due();
    return (exp_req.size() == 0 && ready_stall == 0) ? cycle + 1 : -1;
  endfunction
  function automatic int end_due(Tlp t);
    return t.end_in_hdr_beat ? cycle + 4 : -1;
  endfunction

  function automatic bit model_tlp(Tlp t, ref int used_slots, ref int used_units);
    string n = tlp_name(t);
    bit hmalf = header_rules_fail(t, mps);
    int expect_dw = expected_size(t);
    bit size_bad = t.total() != expect_dw;
    bit np = !is_posted_name(n) && !is_cpl_name(n);
    bit malf_hdr;
    bit malf_end;
    int avail = 32 - 16 * t.hdr_half;
    logic [15:0] key = t.hdr[1][31:16];
    logic [3:0] h = fold_hash(key);
    bit ido = t.hdr[0][18];
    logic [15:0] fence = ido ? bucket[h] : 16'(model_posted);
    int room_slots, room_units, unit_count;
    bit in_credit;

    if (t.end_in_hdr_beat) malf_hdr = hmalf || size_bad;
    else malf_hdr = hmalf || expect_dw <= avail || (np && n != "");
    malf_end = malf_hdr || size_bad;
    if (n == "") malf_hdr = 1;

    // Completions go to the completion lanes at their end
    if (is_cpl_name(n)) begin
      t.cpl_epoch = lane_epoch;
      t.cpl_data_ok = !malf_hdr;
      t.cpl_ok = !t.nullify && !malf_end;
      t.cpl_fence = fence;
      t.cpl_ido = ido;
      t.cpl_lookup = cycle;
      t.cpl_bucket = bucket_cycle[h];
      if (t.abort) return 0;
      if (t.nullify) exp_evt[1]++;
      else if (malf_end) begin
        exp_evt[0]++;
        push_log(t);
      end
      return 0;
    end

    // Stall a posted request within credits that finds no room, else charge its credits
    in_credit = credit_ph >= 1 && credit_pd >= data_credits(t);
    if (charges_posted(t) && !(t.end_in_hdr_beat && t.nullify) && is_posted_name(n) && !malf_hdr) begin
      unit_count = fmt_of(t) [1] ? (length_of(t) + 3) / 4 : 0;
      room_slots = pfree_slots_hist[cycle];
      room_units = pfree_units_hist[cycle];
      if (alloc_slots_of_cycle.exists(cycle - 1)) begin
        room_slots -= alloc_slots_of_cycle[cycle-1];
        room_units -= alloc_units_of_cycle[cycle-1];
      end
      if (room_slots < 0) room_slots = 0;
      if (room_units < 0) room_units = 0;
      room_slots -= used_slots;
      room_units -= used_units;
      if (in_credit && (room_slots < 1 || room_units < unit_count)) begin
        cov_stall_half[t.hdr_half]++;
        return 1;
      end
    end
    if (charges_posted(t) && !(t.end_in_hdr_beat && t.nullify)) begin
      credit_ph -= 1;
      credit_pd -= data_credits(t);
    end

    // Requests dropped in their header beat
    if (t.end_in_hdr_beat && t.nullify) begin
      exp_evt[1]++;
      return 0;
    end
    if (malf_hdr) begin
      if (t.abort) return 0;
      if (t.nullify) exp_evt[1]++;
      else begin
        exp_evt[0]++;
        push_log(t);
        push_drop(t);
      end
      return 0;
    end

    // Non-posted requests
    if (!is_posted_name(n)) begin
      exp_req.push_back('{rec_header(t), data_of(t), fence, ido, cycle, bucket_cycle[h],
                        ref_class(t), 0, 0, 1'b1, t.id, req_due()});
      return 0;
    end

    // Drop posted requests beyond the partner credits
    if (!in_credit) begin
      cov_credit_drop++;
      if (t.abort) return 0;
      if (t.nullify) exp_evt[1]++;
      else if (size_bad) begin
        exp_evt[0]++;
        push_log(t);
        push_drop(t);
      end else begin
        exp_evt[2]++;
        push_drop(t);
      end
      return 0;
    end
    used_slots++;
    used_units += unit_count;
    exp_req.push_back('{rec_header(t), data_of(t), fence, ido, cycle, bucket_cycle[h], ref_class(t),
                      model_slots % 64, model_units % 1024, t.end_in_hdr_beat, t.id, req_due()});
    exp_pa.push_back('{model_slots % 64, model_units % 1024, unit_count, cycle + 1});
    t.has_slot = 1'b1;
    if (fmt_of(t) [1]) t.written = t.end_in_hdr_beat ? length_of(t) : 16 * (2 - t.hdr_half) - t.hlen;
    if (t.abort) begin
      exp_pe.push_back('{model_slots % 64, `MKB_END_NULL, t.id, -1});
      cov_aborts++;
    end else if (t.nullify) begin
      exp_pe.push_back('{model_slots % 64, `MKB_END_NULL, t.id, end_due(t)});
      exp_evt[1]++;
    end else if (size_bad) begin
      exp_pe.push_back('{model_slots % 64, `MKB_END_MALF, t.id, end_due(t)});
      exp_evt[0]++;
      push_log(t);
    end else exp_pe.push_back('{model_slots % 64, `MKB_END_OK, t.id, end_due(t)});
    model_slots++;
    model_units += unit_count;
    model_posted++;
    bucket[h] = 16'(model_posted);
    bucket_cycle[h] = cycle;
    return 0;
  endfunction

  function automatic logic [63:0] data_of(Tlp t);
    logic [63:0] d = '0;
    int first = fmt_of(t) [0] ? 4 : 3;
    if (fmt_of(t) [1]) d[31:0] = t.word(first);
    if (fmt_of(t) [1] && length_of(t) > 1) d[63:32] = t.word(first + 1);
    return d;
  endfunction

  typedef struct {
    int mwr;
    int mrd;
    int cfg;
    int msg;
    int cpl;
    int unsup;
    int malf;
    int nullify;
    int abort;
    int small_only;
  } mix_t;

  // Stimulus generator, kept in a class so that its methods are not inlined
  class Gen;
    int unsigned rng_state;
    int mps;
    int next_id;
    logic [15:0] rid_pool[8];

    function new(int unsigned seed);
      rng_state = seed;
      mps = 2;
      next_id = 0;
      for (int i = 0; i < 8; i++) rid_pool[i] = 16'(rnd32());
    endfunction

    function int unsigned rnd32();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction
    function int rnd(int n);
      return (n <= 1) ? 0 : int'(rnd32() % n);
    endfunction
    function bit chance(int percent);
      return rnd(100) < percent;
    endfunction

    function logic [31:0] make_dw0(logic [2:0] fmt, logic [4:0] typ, logic [2:0] tc, bit ido,
                                   bit td, bit ep, bit ro, bit ns, logic [1:0] at, int len);
      logic [9:0] l = 10'(len);
      return {fmt, typ, 1'b0, tc, 1'b0, ido, 1'b0, 1'b0, td, ep, ro, ns, at, l};
    endfunction


    function Tlp new_tlp();
      Tlp t = new();
      t.id = next_id++;
      t.hdr[3] = '0;
      return t;
    endfunction

    function void add_payload(Tlp t, int n);
      repeat (n) t.pay.push_back(rnd32());
    endfunction

    function void pick_be(int len, bit qw, output logic [3:0] fbe, output logic [3:0] lbe);
      logic [3:0] fl[4] = '{4'b1111, 4'b1110, 4'b1100, 4'b1000};
      logic [3:0] ll[4] = '{4'b1111, 4'b0111, 4'b0011, 4'b0001};
      if (len == 1) begin
        fbe = 4'(rnd(16));
        lbe = 4'd0;
      end else if (len == 2 && qw) begin
        fbe = 4'(1 + rnd(15));
        lbe = 4'(1 + rnd(15));
      end else begin
        fbe = fl[rnd(4)];
        lbe = ll[rnd(4)];
      end
    endfunction

    function int mps_dw();
      return 32 << mps;
    endfunction

    function int pick_len(int max_len);
      int r = rnd(10);
      if (r < 3) return 1 + rnd(4 < max_len ? 4 : max_len);
      if (r < 6) return 1 + rnd(32 < max_len ? 32 : max_len);
      return 1 + rnd(max_len);
    endfunction

    function Tlp gen_mem(bit write, int len, bit four, bit keep_page);
      Tlp t = new_tlp();
      logic [3:0] fbe, lbe;
      logic [63:0] addr;
      int off;
      bit ido = chance(25);
      off  = keep_page ? rnd(1024 - len + 1) : 1024 - len + 1 + rnd(len - 1);
      addr = {32'(rnd32()) | (four ? 32'h1 : 32'h0), 20'(rnd32()), 10'(off), 2'b00};
      if (!four) addr[63:32] = '0;
      pick_be(len, !addr[2], fbe, lbe);
      t.kind = write ? "MWr" : "MRd";
      t.td = chance(20);
      t.hlen = four ? 4 : 3;
      t.hdr[0] = make_dw0(
          {
            1'b0, write, four
          },
          5'b00000,
          3'(rnd(
              8
          )),
          ido,
          t.td,
          chance(
              5
          ),
          chance(
              20
          ),
          chance(
              20
          ),
          2'b00,
          len
      );
      t.hdr[1] = {gen.rid_pool[rnd(8)], 8'(rnd(256)), lbe, fbe};
      if (four) begin
        t.hdr[2] = addr[63:32];
        t.hdr[3] = addr[31:0];
      end else t.hdr[2] = addr[31:0];
      if (write) add_payload(t, len);
      return t;
    endfunction

    function Tlp gen_cfg(bit write, bit type1);
      Tlp t = new_tlp();
      t.kind = write ? "CfgWr" : "CfgRd";
      t.td = chance(20);
      t.hlen = 3;
      t.hdr[0] = make_dw0(
          {
            1'b0, write, 1'b0
          },
          type1 ? 5'b00101 : 5'b00100,
          3'd0,
          1'b0,
          t.td,
          1'b0,
          1'b0,
          1'b0,
          2'b00,
          1
      );
      t.hdr[1] = {gen.rid_pool[rnd(8)], 8'(rnd(256)), 4'd0, 4'(rnd(16))};
      t.hdr[2] = {8'(rnd(4)), 5'd0, 3'd0, 4'd0, 4'(rnd(16)), 6'(rnd(64)), 2'b00};
      if (write) add_payload(t, 1);
      return t;
    endfunction

    function Tlp gen_msg(bit with_data);
      Tlp t = new_tlp();
      logic [7:0] codes[5] = '{8'h19, 8'h50, 8'h7E, 8'h7F, 8'h30};
      int len = with_data ? 1 + rnd(8) : 0;
      t.kind = with_data ? "MsgD" : "Msg";
      t.td = chance(20);
      t.hlen = 4;
      t.hdr[0] = make_dw0(
          with_data ? 3'b011 : 3'b001,
          {
            2'b10, 3'(rnd(6))
          },
          3'd0,
          chance(
              25
          ),
          t.td,
          1'b0,
          1'b0,
          1'b0,
          2'b00,
          len
      );
      t.hdr[1] = {gen.rid_pool[rnd(8)], 8'(rnd(256)), codes[rnd(5)]};
      t.hdr[2] = rnd32();
      t.hdr[3] = rnd32();
      if (with_data) add_payload(t, len);
      return t;
    endfunction

    function Tlp gen_cpl(bit with_data, int len);
      Tlp t = new_tlp();
      t.kind = with_data ? "CplD" : "Cpl";
      t.td = chance(20);
      t.hlen = 3;
      t.hdr[0] = make_dw0(
          with_data ? 3'b010 : 3'b000,
          5'b01010,
          3'd0,
          chance(
              25
          ),
          t.td,
          chance(
              5
          ),
          chance(
              20
          ),
          1'b0,
          2'b00,
          with_data ? len : 0
      );
      t.hdr[1] = {gen.rid_pool[rnd(8)], 3'(rnd(2)), 1'b0, 12'(len * 4)};
      t.hdr[2] = {16'h0100, 8'(rnd(256)), 1'b0, 7'(rnd(128))};
      if (with_data) add_payload(t, len);
      return t;
    endfunction

    function Tlp gen_unsup();
      Tlp t;
      int r = rnd(6);
      case (r)
        0: begin
          t = new_tlp();
          t.kind = "IO";
          t.td = chance(20);
          t.hlen = 3;
          t.hdr[0] = make_dw0(chance(50) ? 3'b010 : 3'b000, 5'b00010, 3'd0, 1'b0, t.td, 1'b0, 1'b0,
                              1'b0, 2'b00, 1);
          t.hdr[1] = {gen.rid_pool[rnd(8)], 8'(rnd(256)), 4'd0, 4'hf};
          t.hdr[2] = rnd32() & 32'hffff_fffc;
          if (t.hdr[0][30]) add_payload(t, 1);
        end
        1: t = gen_cfg(chance(50), 1'b1);
        2: begin
          t = gen_mem(1'b0, 1 + rnd(8), chance(50), 1'b1);
          t.hdr[0][28:24] = 5'b00001;
          t.kind = "MRdLk";
        end
        3: begin
          t = new_tlp();
          t.kind = "Atomic";
          t.td = chance(20);
          t.hlen = 3;
          t.hdr[0] =
              make_dw0(3'b010, 5'b01100 + 5'(rnd(3)), 3'd0, 1'b0, t.td, 1'b0, 1'b0, 1'b0, 2'b00, 2);
          t.hdr[1] = {gen.rid_pool[rnd(8)], 8'(rnd(256)), 8'd0};
          t.hdr[2] = rnd32() & 32'hffff_fff8;
          add_payload(t, 2);
        end
        default: begin
          t = gen_mem(r == 4, pick_len(mps_dw()), chance(50), 1'b1);
          t.hdr[0][11:10] = 2'(1 + rnd(3));
          t.kind = "MemAT";
        end
      endcase
      return t;
    endfunction

    // Malformed variants, one fault each
    // Put TLP prefix DWs, Local or End-End, in front of a header
    function void add_prefixes(Tlp t, int count);
      repeat (count) t.pre.push_back({3'b100, chance(50) ? 1'b1 : 1'b0, 4'(rnd(16)), 24'(rnd32())});
    endfunction

    function Tlp gen_malformed();
      Tlp t;
      int r = rnd(13);
      logic [7:0] bad_types[8] = '{
          8'b000_11011,
          8'b010_00001,
          8'b001_00010,
          8'b011_01010,
          8'b001_10110,
          8'b101_00000,
          8'b110_00000,
          8'b111_10000
      };
      case (r)
        0: begin
          t = gen_mem(chance(50), 1 + rnd(8), 1'b0, 1'b1);
          {t.hdr[0][31:29], t.hdr[0][28:24]} = bad_types[rnd(8)];
        end
        1: begin
          t = gen_mem(1'b1, 1 + rnd(8), 1'b1, 1'b1);
          t.hdr[0][31:29] = 3'b100;
        end
        2: begin
          t = gen_mem(1'b1, pick_len(mps_dw()), chance(50), 1'b1);
          if (t.pay.size() > 1 && chance(50))
            repeat (1 + rnd(t.pay.size() - 1)) void'(t.pay.pop_back());
          else add_payload(t, 1 + rnd(40));
        end
        3: t = gen_mem(1'b1, mps_dw() + 1 + rnd(128 - mps_dw() + 8), chance(50), 1'b1);
        4: t = gen_mem(chance(50), 2 + rnd(60), chance(50), 1'b0);
        5: begin
          t = gen_mem(chance(50), 1, chance(50), 1'b1);
          t.hdr[1][7:4] = 4'(1 + rnd(15));
        end
        6: begin
          t = gen_mem(chance(50), 2 + rnd(30), chance(50), 1'b1);
          if (chance(50)) t.hdr[1][3:0] = 4'd0;
          else t.hdr[1][7:4] = 4'd0;
        end
        7: begin
          t = gen_mem(chance(50), 3 + rnd(30), chance(50), 1'b1);
          if (chance(50)) t.hdr[1][3:0] = chance(50) ? 4'b0101 : 4'b0111;
          else t.hdr[1][7:4] = chance(50) ? 4'b1010 : 4'b1110;
        end
        8: begin
          t = gen_cfg(chance(50), chance(30));
          case (rnd(
              4
          ))
            0: begin
              t.hdr[0][9:0] = 10'd2;
              if (t.pay.size() > 0) add_payload(t, 1);
            end
            1: t.hdr[1][7:4] = 4'(1 + rnd(15));
            2: t.hdr[0][22:20] = 3'(1 + rnd(7));
            default: t.hdr[0][18] = 1'b1;
          endcase
        end
        9: begin
          t = gen_cpl(1'b1, pick_len(mps_dw()));
          if (t.pay.size() > 1 && chance(50)) void'(t.pay.pop_back());
          else add_payload(t, 1 + rnd(20));
        end
        12: begin
          case (rnd(4))
            0: t = gen_mem(1'b1, pick_len(mps_dw()), chance(50), 1'b1);
            1: t = gen_mem(1'b0, pick_len(128), chance(50), 1'b1);
            2: t = gen_msg(chance(50));
            default: t = gen_cpl(chance(50), pick_len(mps_dw()));
          endcase
          add_prefixes(t, chance(80) ? 1 + rnd(4) : 12 + rnd(8));
          t.kind = {"prefix-", t.kind};
        end
        10: begin
          t = new_tlp();
          t.kind = "IOlong";
          t.td = 1'b0;
          t.hlen = 3;
          t.hdr[0] = make_dw0(3'b010, 5'b00010, 3'd0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 2'b00, 20);
          t.hdr[1] = {gen.rid_pool[rnd(8)], 8'(rnd(256)), 4'hf, 4'hf};
          t.hdr[2] = rnd32() & 32'hffff_f000;
          add_payload(t, 20);
        end
        default: begin
          t = gen_mem(1'b1, 2, chance(50), 1'b1);
          t.hdr[0][9:0] = 10'd2;
          if (t.hdr[0][29]) t.hdr[3][2] = 1'b1;
          else t.hdr[2][2] = 1'b1;
          t.hdr[1][3:0] = 4'b0101;
        end
      endcase
      t.kind = {"bad-", t.kind};
      return t;
    endfunction


    function Tlp gen_one(mix_t m);
      Tlp t;
      int total = m.mwr + m.mrd + m.cfg + m.msg + m.cpl + m.unsup + m.malf;
      int r = rnd(total);
      int max_len = m.small_only ? 4 : mps_dw();
      int edge1 = m.mwr;
      int edge2 = edge1 + m.mrd;
      int edge3 = edge2 + m.cfg;
      int edge4 = edge3 + m.msg;
      int edge5 = edge4 + m.cpl;
      int edge6 = edge5 + m.unsup;
      if (r < edge1) t = gen_mem(1'b1, pick_len(max_len), chance(50), 1'b1);
      else if (r < edge2) t = gen_mem(1'b0, pick_len(128), chance(50), 1'b1);
      else if (r < edge3) t = gen_cfg(chance(50), 1'b0);
      else if (r < edge4) t = gen_msg(chance(40));
      else if (r < edge5) t = gen_cpl(chance(80), pick_len(max_len));
      else if (r < edge6) t = gen_unsup();
      else t = gen_malformed();
      t.nullify = chance(m.nullify);
      t.abort   = chance(m.abort);
      return t;
    endfunction
  endclass

  Gen  gen;

  // Packing into beats
  Beat script[$];

  function automatic void pack(Tlp tlps[$], bit skip_halves);
    Beat b = new();
    int  pos = 0;
    int  beat_no = 0;
    foreach (tlps[k]) begin
      Tlp t = tlps[k];
      int n = t.total();
      int h;
      if (skip_halves && pos == 0 && chance(8)) pos = 16;
      else if (skip_halves && pos == 16 && chance(8)) begin
        script.push_back(b);
        b = new();
        beat_no++;
        pos = 0;
      end
      h = pos / 16;
      if (t.abort && n <= 32 - pos) t.abort = 1'b0;
      t.hdr_beat = beat_no;
      t.hdr_half = h;
      b.sop[h]   = 1'b1;
      b.starts.push_back(t);
      for (int i = 0; i < n; i++) begin
        b.dw[pos] = t.word(i);
        if (b.htlp[pos/16] == null) begin
          b.htlp[pos/16] = t;
          b.hw0[pos/16]  = i;
        end
        b.hw1[pos/16] = i;
        if (beat_no != t.hdr_beat) begin
          b.cont = t;
          b.cont_count++;
          if (i == n - 1) b.cont_ends = 1'b1;
        end
        if (i == n - 1) begin
          b.eop[pos/16] = 1'b1;
          b.nul[pos/16] = t.nullify;
          if (pos >= 16) b.last[7:4] = 4'(pos % 16);
          else b.last[3:0] = 4'(pos % 16);
          t.end_in_hdr_beat = beat_no == t.hdr_beat;
        end
        pos++;
        if (pos == 32) begin
          script.push_back(b);
          b = new();
          beat_no++;
          pos = 0;
          if (t.abort) begin
            if (i == n - 1) t.abort = 1'b0;
            else if (n - 1 - i <= 32 || chance(50)) break;
          end
        end
      end
      if (t.abort) begin
        Beat d = new();
        d.marker_down = 1'b1;
        d.aborted = t;
        d.down_cycles = 1 + rnd(6);
        script.push_back(d);
        continue;
      end
      if (pos > 16) begin
        script.push_back(b);
        b = new();
        beat_no++;
        pos = 0;
      end else if (pos > 0) pos = 16;
    end
    if (pos > 0 || b.starts.size() > 0) script.push_back(b);
  endfunction

  // Testbench side of pbuf: slots free in order after their end status
  typedef struct {
    int slot;
    int unit;
    int unit_count;
    bit ended;
    int age;
  } held_t;
  held_t held[$];
  int held_units = 0;
  int owner[4096];
  bit slot_open[64];
  bit [31:0] ring[4096];

  task automatic pbuf_step();
    if (held.size() > 0 && held[0].ended) begin
      held[0].age++;
      if (!chance(free_hold) && held[0].age > 2) begin
        held_units -= held[0].unit_count;
        void'(held.pop_front());
      end
    end
  endtask

  // Posted buffer hold, a register on the pbuf side
  int hold_pct = 0;
  int cov_hold = 0;
  always @(posedge clk) pbuf_hold <= rst_n && chance(hold_pct);

  // Coverage tallies
  int cov_status[4];
  int cov_evt[3];
  int cov_fdone = 0;
  int cov_ido = 0;
  int cov_split_writes = 0;
  int cov_aborts = 0;
  int cov_end_unknown = 0;

  // Monitors
  int pw_writes = 0;
  int two_start_beats = 0;

  task automatic mon_pa();
    for (int l = 0; l < 2; l++) begin
      if (m_pa_valid[l]) begin
        int slot = int'(m_pa_slot[6*l+:6]);
        int unit = int'(m_pa_unit[10*l+:10]);
        int unit_count = int'(m_pa_units[6*l+:6]);
        if (exp_pa.size() == 0) check(0, "unexpected allocation");
        else begin
          exp_pa_t e = exp_pa.pop_front();
          check(slot == e.slot, $sformatf("pa slot %0d exp %0d", slot, e.slot));
          check(unit == e.unit, $sformatf("pa unit %0d exp %0d", unit, e.unit));
          check(unit_count == e.unit_count, $sformatf(
                "pa unit_count %0d exp %0d", unit_count, e.unit_count));
          check(cycle == e.due, $sformatf("pa latency, cycle %0d exp %0d", cycle, e.due));
        end
        check(!slot_open[slot], "allocated slot still open");
        slot_open[slot] = 1'b1;
        for (int u = 0; u < 4 * unit_count; u++) owner[(4*unit+u)%4096] = slot;
        held.push_back('{slot, unit, unit_count, 1'b0, 0});
        held_units += unit_count;
      end
    end
    check(held.size() <= 64 && held_units <= 1024, "pbuf space exceeded");
  endtask

  task automatic mon_pw();
    if (!m_pw_valid) return;
    pw_writes++;
    check(m_pw_count >= 1 && m_pw_count <= 32, "pw count range");
    for (int d = 0; d < int'(m_pw_count) && d < 32; d++) begin
      int p = (int'(m_pw_ptr) + d) % 4096;
      ring[p] = m_pw_data[32*d+:32];
      if (owner[p] < 0 || !slot_open[owner[p]]) begin
        check(0, $sformatf("write to ring DW %0d outside an open slot", p));
      end
    end
  endtask

  task automatic mon_pe();
    for (int l = 0; l < 2; l++) begin
      if (m_pe_valid[l]) begin
        int slot = int'(m_pe_slot[6*l+:6]);
        int status = int'(m_pe_status[2*l+:2]);
        if (exp_pe.size() == 0) check(0, "unexpected end status");
        else begin
          exp_pe_t e = exp_pe.pop_front();
          check(slot == e.slot, $sformatf("pe slot %0d exp %0d", slot, e.slot));
          if (e.due >= 0)
            check(cycle == e.due, $sformatf("pe latency, cycle %0d exp %0d", cycle, e.due));
          check(status == e.status, $sformatf(
                "pe slot %0d status %0d exp %0d (tlp %0d %s)",
                slot,
                status,
                e.status,
                e.tlp_id,
                tlp_by_id[e.tlp_id].kind
                ));
          if (status == `MKB_END_OK && e.status == `MKB_END_OK) begin
            Tlp t = tlp_by_id[e.tlp_id];
            int base = -1;
            bit same = 1'b1;
            foreach (held[i]) if (held[i].slot == slot) base = 4 * held[i].unit;
            for (int i = 0; i < t.pay.size(); i++)
            if (ring[(base+i)%4096] !== t.pay[i]) same = 1'b0;
            check(base >= 0 && same, $sformatf(
                  "ring payload of slot %0d (tlp %0d len %0d)", slot, t.id, t.pay.size()));
          end
        end
        cov_status[status]++;
        check(slot_open[slot], "end status for a slot not open");
        slot_open[slot] = 1'b0;
        foreach (held[i]) if (held[i].slot == slot) held[i].ended = 1'b1;
      end
    end
  endtask

  function automatic bit reached(logic [15:0] retired, logic [15:0] fence);
    logic [15:0] age = retired - fence;
    return age < 16'h8000;
  endfunction

  task automatic check_fence(string what, logic [15:0] fence, bit fdone, logic [15:0] e_fence,
                             bit e_ido, int lookup_cycle, int write_cycle);
    check(fence == e_fence, $sformatf("%s fence %0d exp %0d", what, fence, e_fence));
    if (!e_ido) check(!fdone, {what, " fdone without IDO"});
    else if (fdone) check(reached(retired_cnt, fence), {what, " fdone before reached"});
    else if (write_cycle + 20 < lookup_cycle - 20 && retired_hist.exists(lookup_cycle - 20))
      check(!reached(16'(retired_hist[lookup_cycle-20]), fence), {what, " fdone missing"});
  endtask

  // The busy flag covers every record still queued and clears once the receive side is empty
  int flush_cycles = 0;
  int flush_queued = 0;
  int busy_idle = 0;

  int last_taken = 0;

  task automatic mon_busy();
    if (m_req_valid) check(req_busy, "req_busy low with a record queued");
    busy_idle = (!model_busy() && exp_req.size() == 0 && !m_req_valid && !s1_frozen &&
                 cycle - last_taken > 2) ? busy_idle + 1 : 0;
    if (busy_idle >= 3) check(!req_busy, "req_busy high with nothing held");
  endtask

  task automatic mon_req();
    exp_req_t e;
    logic [`MKB_REQ_W-1:0] r = m_req_rec;
    if (!(m_req_valid && m_req_ready)) return;
    if (exp_req.size() == 0) begin
      check(0, "unexpected request record");
      return;
    end
    e = exp_req.pop_front();
    seen_req_dw0.push_back(r[31:0]);
    check(
        r[`MKB_REQ_HDR] == e.hdr, $sformatf(
        "req hdr %h exp %h (tlp %0d %s)", r[`MKB_REQ_HDR], e.hdr, e.tlp_id, tlp_by_id[e.tlp_id].kind
        ));
    check(r[`MKB_REQ_HPAR] == parity4(e.hdr), "req hpar");
    // Records held back by a blocked request port leave later than the model's estimate
    if (e.due >= 0 && !req_block_seen)
      check(cycle == e.due, $sformatf("req latency, cycle %0d exp %0d", cycle, e.due));
    check(r[`MKB_REQ_DATA] == e.data, $sformatf("req data %h exp %h", r[`MKB_REQ_DATA], e.data));
    check(int'(r[`MKB_REQ_CLS]) == e.cls, $sformatf(
          "req cls %0d exp %0d (tlp %0d %s)",
          r[`MKB_REQ_CLS],
          e.cls,
          e.tlp_id,
          tlp_by_id[e.tlp_id].kind
          ));
    check(int'(r[`MKB_REQ_SLOT]) == e.slot, "req slot");
    check(int'(r[`MKB_REQ_UNIT]) == e.unit, "req unit");
    if (e.ido) cov_ido++;
    if (e.ido && r[`MKB_REQ_FDONE]) cov_fdone++;
    if (!e.end_known) cov_end_unknown++;
    check(r[`MKB_REQ_END_KNOWN] == e.end_known, $sformatf("req end_known (tlp %0d)", e.tlp_id));
    check(r[`MKB_REQ_END_OK] == e.end_known, "req end_ok");
    check_fence("req", r[`MKB_REQ_FENCE], r[`MKB_REQ_FDONE], e.fence, e.ido, e.lookup_cycle,
                e.bucket_cycle);
  endtask

  // Completion lanes of one beat: start at DW0 of the header half, payload up to Length and
  // never the digest, end in the half of the last DW
  int lane_epoch = 1;

  function automatic void expect_cpl_lanes(Beat b, bit [1:0] halves);
    for (int h = 0; h < 2; h++) begin
      Tlp t = b.htlp[h];
      int pay;
      int w_lo;
      int w_hi;
      if (!halves[h] || t == null || !is_cpl_name(tlp_name(t)) || t.cpl_epoch != lane_epoch) continue;
      if (b.hw0[h] == 0)
        exp_cpl.push_back('{0, h, t.id, raw_header(t), 0, 0, 0, 1'b0, '0, 1'b0, 0, 0, cycle + 1});
      pay  = fmt_of(t) [1] ? length_of(t) : 0;
      w_lo = (b.hw0[h] > t.hlen) ? b.hw0[h] : t.hlen;
      w_hi = (b.hw1[h] < t.hlen + pay - 1) ? b.hw1[h] : t.hlen + pay - 1;
      if (t.cpl_data_ok && w_hi >= w_lo)
        exp_cpl.push_back('{1, h, t.id, '0, w_lo - b.hw0[h], w_hi - b.hw0[h], w_lo, 1'b0, '0, 1'b0,
                          0, 0, cycle + 1});
      if (b.hw1[h] == t.total() - 1)
        exp_cpl.push_back('{2, h, t.id, '0, 0, 0, 0, t.cpl_ok, t.cpl_fence, t.cpl_ido, t.cpl_lookup,
                          t.cpl_bucket, cycle + 1});
    end
  endfunction

  int cov_cs_two = 0;
  int cov_cd_both = 0;
  int cov_cd_multi = 0;
  int cov_ce_null = 0;
  int cov_ce_malf = 0;
  int cov_ce_abort = 0;
  int cov_cpl_digest = 0;

  task automatic mon_cpl();
    bit [1:0] lane_valid[3];
    lane_valid[0] = m_cs_valid;
    lane_valid[1] = m_cd_valid;
    lane_valid[2] = m_ce_valid;
    if (m_cs_valid == 2'b11) cov_cs_two++;
    if (m_cd_valid == 2'b11) cov_cd_both++;
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < 3; k++) begin
        exp_cpl_t e;
        Tlp t;
        if (!lane_valid[k][h]) continue;
        if (exp_cpl.size() == 0) begin
          check(0, $sformatf("unexpected completion lane %0d in half %0d", k, h));
          continue;
        end
        e = exp_cpl.pop_front();
        check(e.kind == k && e.half == h, $sformatf(
              "completion lane %0d half %0d, expected lane %0d half %0d (tlp %0d)", k, h, e.kind,
              e.half, e.tlp_id));
        if (e.due >= 0)
          check(cycle == e.due, $sformatf("completion lane latency, cycle %0d exp %0d", cycle, e.due
                ));
        t = tlp_by_id.exists(e.tlp_id) ? tlp_by_id[e.tlp_id] : null;
        case (k)
          0:
          check(m_cs_hdr[128*h+:128] == e.hdr, $sformatf(
                "cs hdr %h exp %h", m_cs_hdr[128*h+:128], e.hdr));
          1: begin
            int first = int'(m_cd_first[4*h+:4]);
            int last = int'(m_cd_last[4*h+:4]);
            bit same = 1'b1;
            check(first == e.first && last == e.last, $sformatf(
                  "cd range %0d..%0d exp %0d..%0d (tlp %0d)", first, last, e.first, e.last,
                  e.tlp_id));
            for (int d = e.first; d <= e.last; d++)
            if (m_cd_data[32*(16*h+d)+:32] !== t.word(e.word0 + d - e.first)) same = 1'b0;
            check(same, $sformatf("cd payload (tlp %0d)", e.tlp_id));
            if (e.last > e.first) cov_cd_multi++;
          end
          default: begin
            check(m_ce_ok[h] == e.ok, $sformatf(
                  "ce ok %0d exp %0d (tlp %0d)", m_ce_ok[h], e.ok, e.tlp_id));
            if (e.due < 0) cov_ce_abort++;
            else
              check_fence("cpl", m_ce_fence[16*h+:16], m_ce_fdone[h], e.fence, e.ido,
                          e.lookup_cycle, e.bucket_cycle);
            if (!e.ok && e.due >= 0 && t != null && t.nullify) cov_ce_null++;
            else if (!e.ok && e.due >= 0) cov_ce_malf++;
            else if (t != null && t.td && t.pay.size() > 0) cov_cpl_digest++;
          end
        endcase
      end
    end
  endtask

  task automatic mon_drop();
    for (int l = 0; l < 2; l++) begin
      if (m_drop_valid[l]) begin
        int units = int'(m_drop_units[9*l+:9]);
        if (exp_drop_posted.size() == 0) begin
          check(0, "credit return for a drop with nothing expected");
          continue;
        end
        check(int'(m_drop_posted[l]) == exp_drop_posted[0], $sformatf(
              "drop class posted %0d exp %0d", m_drop_posted[l], exp_drop_posted[0]));
        check(units == exp_drop_units[0], $sformatf("drop units %0d exp %0d", units,
                                                    exp_drop_units[0]));
        seen_drop_posted.push_back(int'(m_drop_posted[l]));
        seen_drop_units.push_back(units);
        if (exp_drop_posted[0] != 0) cov_drop_posted++;
        else cov_drop_np++;
        if (units > 64) cov_drop_big++;
        void'(exp_drop_posted.pop_front());
        void'(exp_drop_units.pop_front());
      end
    end
  endtask

  // No log entry may leave unless a malformed TLP ended since reset
  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (rst_n && m_log_valid[l]) begin
        check(log_seen_total < log_exp_total, $sformatf(
              "log entry %0d with %0d malformed TLPs since reset", log_seen_total + 1, log_exp_total
              ));
        log_seen_total++;
      end
    end
  end

  int cov_log_two = 0;

  task automatic mon_evt();
    if (m_evt[`MKB_EVT_RX_MALFORMED]) got_evt[0]++;
    if (m_evt[`MKB_EVT_RX_NULLIFIED]) got_evt[1]++;
    if (m_evt[`MKB_EVT_RX_OVERFLOW]) got_evt[2]++;
    for (int e = 0; e < `MKB_EVT_N; e++)
      if (e > 2 && m_evt[e]) check(0, $sformatf("unexpected event %0d", e));
    check(m_log_valid != 2'b10, "log lanes packed toward lane 0");
    if (m_log_valid == 2'b11) cov_log_two++;
    for (int l = 0; l < 2; l++) begin
      if (m_log_valid[l]) begin
        check(m_log_code[4*l+:4] == 4'(`MKB_EVT_RX_MALFORMED), "log code");
        got_log.push_back(m_log_hdr[128*l+:128]);
      end
    end
  endtask

  // Write position model: a cut or discarded posted TLP makes the next write jump
  bit diverged = 1'b0;
  int last_jump_issue = -10;
  int cov_jumps = 0;
  int cov_parked = 0;

  // Driver state
  Beat cur;
  // Beats in s1 and in the skid register, and how far the one in s1 was taken
  Beat s1_beat;
  bit  s1_live = 1'b0;
  bit  s1_cont_done = 1'b0;
  int  s1_next = 0;
  int  s1_since = 0;
  Beat skid_beat;
  int  park_cycle = -10;
  int  down_left = 0;
  int  quiet = 0;
  bit  in_down_seq = 0;
  int  post_down = 0;
  int  flush_extra = 0;
  bit  req_block = 1'b0;
  bit  req_block_seen = 1'b0;

  function automatic void drive_idle();
    s_rx_valid = 1'b0;
    s_rx_sop = 2'b00;
    s_rx_eop = 2'b00;
    s_rx_nullify = 2'b00;
  endfunction

  // One cycle, at the falling edge
  // Reset in the middle of traffic: everything in flight is lost on both sides
  int reset_after = -1;
  int reset_left = 0;
  int resets_done = 0;

  task automatic reset_state();
    exp_req.delete();
    exp_pa.delete();
    exp_pe.delete();
    exp_cpl.delete();
    lane_epoch++;
    exp_drop_posted.delete();
    exp_drop_units.delete();
    log_exp_total = 0;
    log_seen_total = 0;
    exp_log.delete();
    exp_log_mask.delete();
    got_log.delete();
    for (int e = 0; e < 3; e++) begin
      exp_evt[e] = 0;
      got_evt[e] = 0;
    end
    model_slots  = 0;
    model_units  = 0;
    model_posted = 0;
    for (int i = 0; i < 16; i++) begin
      bucket[i] = '0;
      bucket_cycle[i] = -1000;
    end
    held.delete();
    held_units = 0;
    diverged = 1'b0;
    last_jump_issue = -10;
    for (int i = 0; i < 64; i++) slot_open[i] = 1'b0;
    for (int i = 0; i < 4096; i++) owner[i] = -1;
    alloc_slots_of_cycle.delete();
    alloc_units_of_cycle.delete();
    s1_beat = null;
    s1_live = 1'b0;
    skid_beat = null;
    park_cycle = -10;
    retired_cnt   = '0;
  endtask

  // Offer the next beat and return it when taken
  // A link-down waits until the beats already taken have been handled.
  function automatic Beat drive_stream();
    Beat taken = null;
    if (in_down_seq) begin
      drive_idle();
      if (quiet < 4) begin
        if (!model_busy()) quiet++;
      end else if (down_left > 0) begin
        down = 1'b1;
        flush = 1'b1;
        req_block = 1'b0;
        down_left--;
      end else if (flush && (exp_req.size() > 0 || flush_extra > 0)) begin
        // Keep the port closed as xlat does until the old link's records are taken
        down = 1'b0;
        if (exp_req.size() == 0) flush_extra--;
        flush_cycles++;
      end else if (post_down < 3) begin
        down  = 1'b0;
        flush = 1'b0;
        post_down++;
      end else begin
        in_down_seq = 0;
        cur = null;
      end
      return null;
    end
    if (cur == null && script.size() > 0) begin
      if (script[0].marker_down && model_busy()) begin
        drive_idle();
        return null;
      end
      cur = script.pop_front();
      if (cur.marker_down) begin
        if (cur.aborted != null && cur.aborted.has_slot) diverged = 1'b1;
        if (cur.aborted != null && is_cpl_name(tlp_name(cur.aborted)) &&
            cur.aborted.cpl_epoch == lane_epoch)
          exp_cpl.push_back('{2, 0, cur.aborted.id, '0, 0, 0, 0, 1'b0, '0, 1'b0, 0, 0, -1});
        in_down_seq = 1;
        quiet = 0;
        post_down = 0;
        down_left = cur.down_cycles;
        flush_extra = rnd(4);
        if (m_req_valid) flush_queued++;
        drive_idle();
        return null;
      end
    end
    if (cur == null || chance(valid_gap)) begin
      drive_idle();
      return null;
    end
    for (int d = 0; d < 32; d++) s_rx_data[32*d+:32] = cur.dw[d];
    s_rx_valid = 1'b1;
    s_rx_sop = cur.sop;
    s_rx_eop = cur.eop;
    s_rx_last_dw = cur.last;
    s_rx_nullify = cur.nul;
    if (s_rx_ready) begin
      if (cur.starts.size() == 2) two_start_beats++;
      if (reset_after > 0) reset_after--;
      taken = cur;
      cur = null;
    end
    return taken;
  endfunction

  task automatic step();
    step_cycle();
    update_credits();
  endtask

  // Credit counters follow the receive side: loaded while down and in the cycle after
  task automatic update_credits();
    if (!rst_n) begin
      credit_ph = 0;
      credit_pd = 0;
      credit_down_prev = 1'b1;
      return;
    end
    if (flush || credit_down_prev) begin
      credit_ph = int'(pfc_load_ph);
      credit_pd = int'(pfc_load_pd);
    end else begin
      credit_ph += int'(pfc_ph_ret);
      credit_pd += int'(pfc_pd_ret);
    end
    credit_down_prev = flush;
  endtask

  function automatic bit model_busy();
    return s1_live || skid_beat != null;
  endfunction

  // Move beats into s1 and the skid register as the receive side does
  task automatic move_beats(Beat taken);
    if (flush && !down) check(taken == null, "beat taken while the old link is flushed");
    if (taken != null) last_taken = cycle;
    if (down) begin
      check(taken == null, "beat taken while down");
      s1_beat = null;
      s1_live = 1'b0;
      skid_beat = null;
      return;
    end
    if (!s1_frozen) begin
      if (skid_beat != null) begin
        check(taken == null, "beat taken while the skid register is full");
        s1_beat = skid_beat;
        skid_beat = null;
      end else s1_beat = taken;
      s1_live = s1_beat != null;
      s1_cont_done = 1'b0;
      s1_next = 0;
      s1_since = 0;
    end else if (taken != null) begin
      check(skid_beat == null, "beat taken while the skid register is full");
      skid_beat = taken;
      cov_skid++;
    end
  endtask

  bit gap_now = 1'b0;
  bit park_now = 1'b0;
  bit s1_frozen = 1'b0;

  task automatic step_cycle();
    int used_slots = 0;
    int used_units = 0;
    @(negedge clk);
    cycle++;

    // Reset sequence
    if (reset_after == 0) begin
      $display("tb_mkb_rx: reset at cycle %0d", cycle);
      reset_after = -1;
      reset_left = 2 + rnd(4);
      rst_n = 1'b0;
      reset_state();
      drive_idle();
      return;
    end
    if (reset_left > 0) begin
      check(!s_rx_ready && !m_req_valid && m_pa_valid == 2'b00 && m_evt == '0 && m_drop_valid == 2'b00,
            "quiet outputs in reset");
      reset_left--;
      drive_idle();
      if (reset_left == 0) begin
        rst_n = 1'b1;
        resets_done++;
      end
      return;
    end

    // Environment inputs for this cycle
    pbuf_step();
    // Report less room than there is, varying from cycle to cycle, when space is short
    begin
      int slots_now = 64 - held.size();
      int units_now = 1024 - held_units;
      int slot_cap = (free_hold > 0) ? rnd(cap_slots + 1) : cap_slots;
      int unit_cap = (free_hold > 0) ? rnd(cap_units + 1) : cap_units;
      int busy_slots = 0;
      int busy_units = 0;
      // A real pbuf never reports less than what is being allocated in this cycle
      for (int l = 0; l < 2; l++) begin
        if (m_pa_valid[l]) begin
          busy_slots++;
          busy_units += int'(m_pa_units[6*l+:6]);
        end
      end
      // Report no room at all for a while
      if (blackout_left > 0) blackout_left--;
      else if (blackout_pct > 0 && chance(blackout_pct)) blackout_left = 5 + rnd(25);
      if (blackout_left > 0) begin
        slot_cap = 0;
        unit_cap = 0;
      end
      if (slot_cap < busy_slots) slot_cap = busy_slots;
      if (unit_cap < busy_units) unit_cap = busy_units;
      if (slot_cap < slots_now) slots_now = slot_cap;
      if (unit_cap < units_now) units_now = unit_cap;
      pfree_slots = 7'(slots_now);
      pfree_units = 11'(units_now);
      pfree_slots_hist[cycle] = slots_now;
      pfree_units_hist[cycle] = units_now;
    end
    // Return credits up to the cap, sometimes late
    if (credit_ph < credit_cap_ph && chance(credit_ret_pct))
      pfc_ph_ret = 2'((credit_cap_ph - credit_ph > 3) ? 3 : credit_cap_ph - credit_ph);
    else pfc_ph_ret = '0;
    if (credit_pd < credit_cap_pd && chance(credit_ret_pct))
      pfc_pd_ret = 7'((credit_cap_pd - credit_pd > 127) ? 127 : credit_cap_pd - credit_pd);
    else pfc_pd_ret = '0;
    pfc_load_ph = 8'(credit_cap_ph);
    pfc_load_pd = 12'(credit_cap_pd);
    if (retired_cnt != posted_cnt && chance(40)) retired_cnt = retired_cnt + 16'd1;
    retired_hist[cycle] = int'(retired_cnt);
    m_req_ready = !req_block && !chance(ready_stall);

    // Reference model for the beat in s1
    // It waits while a parked write issues, and a posted TLP within credits without room stalls
    // it. The TLPs before the stalled one are taken, the rest are tried again next cycle.
    gap_now = cycle == last_jump_issue + 1;
    park_now = 1'b0;
    if (s1_live && park_cycle == cycle - 1) begin
      s1_since++;
    end else if (s1_live) begin
      int pe_before = exp_pe.size();
      bit beat_writes = 1'b0;
      bit cut_now = 1'b0;
      bit parked;
      bit stalled = 1'b0;
      bit [1:0] halves = 2'b00;
      Tlp c = s1_beat.cont;
      // Payload of a TLP that runs on from an earlier beat
      if (!s1_cont_done && c != null) begin
        if (c.has_slot && fmt_of(c) [1]) begin
          int left = length_of(c) - c.written;
          if (s1_beat.cont_ends && c.total() != expected_size(c)) cut_now = 1'b1;
          else if (left > 0) begin
            beat_writes = 1'b1;
            c.written += (left > 32) ? 32 : left;
          end
        end
        if (s1_beat.cont_ends && c.nullify && charges_posted(c) && !c.abort) begin
          credit_ph += 1;
          credit_pd += data_credits(c);
        end
      end
      for (int h = 0; h < 2; h++)
      if (!s1_cont_done && s1_beat.htlp[h] != null && s1_beat.htlp[h] == c) halves[h] = 1'b1;
      s1_cont_done = 1'b1;
      while (s1_next < s1_beat.starts.size()) begin
        Tlp t = s1_beat.starts[s1_next];
        if (model_tlp(t, used_slots, used_units)) begin
          stalled = 1'b1;
          break;
        end
        if (t.has_slot && t.written > 0) beat_writes = 1'b1;
        for (int h = 0; h < 2; h++) if (s1_beat.htlp[h] == t) halves[h] = 1'b1;
        s1_next++;
      end
      alloc_slots_of_cycle[cycle] = used_slots;
      alloc_units_of_cycle[cycle] = used_units;
      expect_cpl_lanes(s1_beat, halves);
      // A write right after a jumping write waits one cycle, and its end statuses with it
      parked = beat_writes && gap_now;
      park_now = parked;
      if (beat_writes && (diverged || cut_now)) begin
        last_jump_issue = parked ? cycle + 1 : cycle;
        diverged = 1'b0;
        cov_jumps++;
      end else if (cut_now) diverged = 1'b1;
      if (parked) begin
        park_cycle = cycle;
        cov_parked++;
        for (int k = pe_before; k < exp_pe.size(); k++) if (exp_pe[k].due >= 0) exp_pe[k].due++;
      end
      if (stalled) begin
        cov_stall_cycles++;
        s1_since++;
        if (s1_since == 20) cov_stall_long++;
      end else s1_live = 1'b0;
    end
    s1_frozen = s1_live || park_now;

    // Outputs of this cycle
    if (pbuf_hold) begin
      check(!s_rx_ready, "ready low while pbuf holds the stream");
      cov_hold++;
    end
    mon_pa();
    mon_pw();
    mon_pe();
    mon_req();
    mon_busy();
    mon_cpl();
    mon_drop();
    mon_evt();

    // Receive stream
    move_beats(drive_stream());
  endtask

  // Drain and compare totals
  task automatic drain(string phase);
    int idle = 0;
    int guard = 0;
    bit sending = 1'b1;
    while (idle < 60) begin
      step();
      guard++;
      if (guard > 400000) $fatal(1, "tb_mkb_rx: watchdog in %s", phase);
      if (sending && script.size() == 0 && cur == null && !in_down_seq) begin
        sending = 1'b0;
        cap_slots = 64;
        cap_units = 1024;
        free_hold = 0;
        ready_stall = 0;
        blackout_pct = 0;
      end
      if (!sending && !model_busy() && exp_req.size() == 0 && exp_pe.size() == 0 && exp_cpl.size() == 0 &&
          exp_pa.size() == 0 && exp_drop_posted.size() == 0)
        idle++;
    end
    check(!model_busy(), $sformatf("%s: beats left in the receive side", phase));
    check(exp_req.size() == 0, $sformatf("%s: %0d records missing", phase, exp_req.size()));
    check(exp_pa.size() == 0, $sformatf("%s: %0d allocations missing", phase, exp_pa.size()));
    check(exp_pe.size() == 0, $sformatf("%s: %0d end statuses missing", phase, exp_pe.size()));
    check(exp_cpl.size() == 0, $sformatf("%s: %0d completions missing", phase, exp_cpl.size()));
    check(exp_drop_posted.size() == 0, $sformatf(
          "%s: %0d credit returns of dropped TLPs missing", phase, exp_drop_posted.size()));
    for (int e = 0; e < 3; e++) begin
      check(got_evt[e] == exp_evt[e], $sformatf(
            "%s: event %0d count %0d exp %0d", phase, e, got_evt[e], exp_evt[e]));
      cov_evt[e] += exp_evt[e];
      exp_evt[e] = 0;
      got_evt[e] = 0;
    end
    check(int'(posted_cnt) == model_posted % 65536, $sformatf(
          "%s: posted_cnt %0d exp %0d", phase, posted_cnt, model_posted));
    check_logs(phase);
    $display("tb_mkb_rx: %s done at cycle %0d, %0d TLPs so far, %0d passed, %0d failed", phase,
             cycle, gen.next_id, passed, failed);
  endtask

  // Logs: every malformed TLP once, in arrival order
  task automatic check_logs(string phase);
    bit order_ok = 1'b1;
    $display("tb_mkb_rx: %s logged %0d of %0d malformed", phase, got_log.size(), exp_log.size());
    check(got_log.size() == exp_log.size(), $sformatf(
          "%s: %0d logs for %0d malformed", phase, got_log.size(), exp_log.size()));
    foreach (got_log[i]) begin
      if (i < exp_log.size() && (got_log[i] & exp_log_mask[i]) != exp_log[i] && order_ok) begin
        order_ok = 1'b0;
        $display("log %0d of %0d not matched: %h exp %h", i, got_log.size(), got_log[i],
                 exp_log[i]);
      end
    end
    check(order_ok, $sformatf("%s: log entries in order", phase));
    exp_log.delete();
    exp_log_mask.delete();
    got_log.delete();
  endtask

  task automatic run_phase(string name, int count, mix_t m, bit skip_halves);
    Tlp tlps[$];
    for (int i = 0; i < count; i++) begin
      Tlp t = gen.gen_one(m);
      tlp_by_id[t.id] = t;
      tlps.push_back(t);
    end
    pack(tlps, skip_halves);
    $display("tb_mkb_rx: phase %s, %0d TLPs in %0d beats, MPS %0d, partner credits %0d/%0d",
             name, count, script.size(), 128 << mps, credit_cap_ph, credit_cap_pd);
    drain(name);
  endtask

  // Phase table
  typedef struct {
    string name;
    int count;
    mix_t mix;
    bit skip_halves;
    int mps;
    int valid_gap;
    int ready_stall;
    int cap_slots;
    int cap_units;
    int free_hold;
    int reset_after;
  } phase_t;

  phase_t phases[$];

  initial begin
    int seed = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9e3779b9 ^ (seed * 32'h85ebca6b);
    if (rng_state == 0) rng_state = 1;
    gen = new(rng_state ^ 32'h5bd1e995);
    for (int i = 0; i < 16; i++) begin
      bucket[i] = '0;
      bucket_cycle[i] = -1000;
    end
    for (int i = 0; i < 4096; i++) owner[i] = -1;
    $display("tb_mkb_rx: seed %0d", seed);

    // Clean posted and non-posted traffic
    phases.push_back('{"basic", 300, '{40, 15, 8, 8, 20, 0, 0, 0, 0, 0}, 0, 2, 0, 0, 64, 1024, 0, -1
                     });
    // Full mix with gaps, backpressure and nullify
    phases.push_back('{"mix", 800, '{35, 12, 6, 10, 15, 7, 15, 6, 0, 0}, 1, 2, 20, 30, 64, 1024, 0,
                     -1});
    // Smaller MPS
    phases.push_back('{"mps128", 500, '{35, 12, 6, 10, 15, 7, 15, 6, 0, 0}, 1, 0, 10, 10, 64, 1024,
                     0, -1});
    phases.push_back('{"mps256", 400, '{35, 12, 6, 10, 15, 7, 15, 6, 0, 0}, 1, 1, 10, 10, 64, 1024,
                     0, -1});
    // Malformed of every kind
    phases.push_back('{"malformed", 800, '{10, 5, 5, 5, 5, 5, 60, 5, 0, 0}, 1, 2, 5, 5, 64, 1024, 0,
                     -1});
    // Ring and slots short, so posted TLPs overflow
    phases.push_back('{"overflow", 600, '{50, 10, 5, 10, 10, 5, 10, 5, 0, 0}, 0, 2, 0, 0, 6, 60, 70,
                     -1});
    phases.push_back('{"overflow-small", 800, '{60, 5, 5, 10, 10, 0, 5, 5, 0, 1}, 0, 2, 0, 0, 4, 6,
                     60, -1});
    // Down in the middle of TLPs
    phases.push_back('{"down", 600, '{40, 10, 5, 10, 20, 5, 10, 5, 20, 0}, 1, 2, 15, 20, 64, 1024,
                     0, -1});
    // Resets in the middle of traffic, beats offered in the first cycle after each
    phases.push_back('{"reset1", 300, '{35, 12, 6, 10, 15, 7, 15, 6, 0, 0}, 1, 2, 0, 10, 64, 1024,
                     0, 150});
    phases.push_back('{"reset2", 300, '{40, 20, 10, 10, 20, 5, 10, 10, 0, 1}, 0, 2, 0, 30, 64, 1024,
                     0, 77});
    // Dense small TLPs, two starts per beat, xlat stalls
    phases.push_back('{"dense", 1200, '{40, 20, 10, 10, 20, 5, 10, 10, 0, 1}, 0, 2, 0, 60, 64, 1024,
                     0, -1});
    // Dense small TLPs with nullify and malformed bursts
    phases.push_back('{"bursts", 800, '{20, 10, 5, 5, 10, 0, 50, 40, 0, 1}, 0, 2, 0, 0, 64, 1024, 0,
                     -1});
    // Completions two per beat while xlat stalls, then long ones cut by link-downs
    phases.push_back('{"cpl-dense", 1000, '{10, 5, 0, 0, 75, 0, 10, 10, 0, 1}, 0, 2, 0, 60, 64, 1024,
                     0, -1});
    // Writes and completions two per beat while the posted buffer reports no room for a while
    phases.push_back('{"stall", 1200, '{45, 5, 0, 5, 35, 0, 5, 10, 0, 1}, 0, 2, 0, 20, 64, 1024, 0,
                     -1});
    phases.push_back('{"stall-long", 500, '{50, 5, 5, 5, 20, 5, 5, 10, 0, 0}, 1, 2, 10, 10, 64, 1024,
                     0, -1});
    // Partner beyond its credits with plenty of room
    phases.push_back('{"credit", 800, '{60, 5, 0, 10, 15, 0, 5, 10, 0, 1}, 0, 2, 0, 0, 64, 1024, 0,
                     -1});
    phases.push_back('{"cpl-long", 600, '{10, 5, 0, 0, 75, 0, 10, 10, 15, 0}, 1, 2, 10, 30, 64, 1024,
                     0, -1});

    // Reset
    fcfg[`MKB_FC_MPS] = 3'(mps);
    repeat (5) @(negedge clk);
    check(!s_rx_ready, "ready low in reset");
    rst_n = 1'b1;
    update_credits();
    @(negedge clk);

    foreach (phases[i]) begin
      mps = phases[i].mps;
      gen.mps = mps;
      fcfg[`MKB_FC_MPS] = 3'(mps);
      valid_gap = phases[i].valid_gap;
      ready_stall = phases[i].ready_stall;
      cap_slots = phases[i].cap_slots;
      cap_units = phases[i].cap_units;
      free_hold = phases[i].free_hold;
      reset_after = phases[i].reset_after;
      hold_pct = (phases[i].name == "mix" || phases[i].name == "dense" ||
                  phases[i].name == "cpl-dense") ? 10 : 0;
      // Pick the partner credits and the room blackouts
      credit_cap_ph = 63;
      credit_cap_pd = 992;
      credit_ret_pct = 100;
      blackout_pct = 0;
      case (phases[i].name)
        "overflow": begin
          credit_cap_ph = 6;
          credit_cap_pd = 60;
          credit_ret_pct = 20;
        end
        "overflow-small": begin
          credit_cap_ph = 3;
          credit_cap_pd = 6;
          credit_ret_pct = 20;
        end
        "stall", "stall-long": blackout_pct = 3;
        "credit": begin
          credit_cap_ph = 8;
          credit_cap_pd = 64;
          credit_ret_pct = 15;
        end
        default: ;
      endcase
      // Let the partner credits settle from the previous phase
      for (int w = 0; w < 100 && (credit_ph < credit_cap_ph || credit_pd < credit_cap_pd); w++)
        step();
      begin
        int ovf_before;
        int stall_before;
        ovf_before = cov_evt[2];
        stall_before = cov_stall_cycles;
        run_phase(phases[i].name, phases[i].count, phases[i].mix, phases[i].skip_halves);
        $display("tb_mkb_rx: %s had %0d overflow drops and %0d stalled cycles", phases[i].name,
                 cov_evt[2] - ovf_before, cov_stall_cycles - stall_before);
        if (credit_cap_ph == 63) check(cov_evt[2] == ovf_before, {phases[i].name, ": no overflow within credits"});
        if (phases[i].name == "credit") check(cov_evt[2] - ovf_before > 20, "credit: overflow drops exercised");
        if (blackout_pct > 0 || phases[i].name == "stall" || phases[i].name == "stall-long")
          check(cov_stall_cycles - stall_before > 100, {phases[i].name, ": stalls exercised"});
      end
    end

    // Configuration and BAR0 requests queued at a hot reset pulse and at a long link-down
    begin
      mix_t burst_mix;
      int queued_before;
      burst_mix = '{30, 20, 50, 0, 0, 0, 0, 0, 0, 1};
      queued_before = flush_queued;
      mps = 2;
      gen.mps = mps;
      fcfg[`MKB_FC_MPS] = 3'(mps);
      valid_gap = 0;
      ready_stall = 0;
      cap_slots = 64;
      cap_units = 1024;
      free_hold = 0;
      reset_after = -1;
      hold_pct = 0;
      blackout_pct = 0;
      credit_cap_ph = 63;
      credit_cap_pd = 992;
      credit_ret_pct = 100;
      for (int k = 0; k < 12; k++) begin
        Tlp tlps[$];
        Beat marker;
        tlps.delete();
        for (int i = 0; i < 4; i++) begin
          Tlp t;
          t = gen.gen_one(burst_mix);
          t.nullify = 1'b0;
          t.abort = 1'b0;
          tlp_by_id[t.id] = t;
          tlps.push_back(t);
        end
        pack(tlps, 1'b0);
        marker = new();
        marker.marker_down = 1'b1;
        marker.down_cycles = (k % 2 == 0) ? 1 : 40 + rnd(40);
        script.push_back(marker);
        req_block = 1'b1;
        req_block_seen = 1'b1;
        drain((k % 2 == 0) ? "flush-pulse" : "flush-long");
      end
      $display("tb_mkb_rx: %0d down events found records queued, port held %0d cycles by the flush",
               flush_queued - queued_before, flush_cycles);
      check(flush_queued - queued_before == 12, "records queued at every down event of the bursts");
    end

    // Directed: a digest kept in the record header, and the credits of TLPs with prefixes
    begin
      Tlp tlps[$];
      Tlp t;
      int want_posted[$];
      int want_units[$];
      mps = 2;
      gen.mps = mps;
      fcfg[`MKB_FC_MPS] = 3'(mps);
      valid_gap = 0;
      ready_stall = 0;
      reset_after = -1;
      hold_pct = 0;
      seen_req_dw0.delete();
      seen_drop_posted.delete();
      seen_drop_units.delete();

      // Send MWr of one DW with a digest, in half 0
      t = gen.new_tlp();
      t.kind = "MWr-digest";
      t.td = 1'b1;
      t.hlen = 3;
      t.hdr[0] = 32'h4000_8001;
      t.hdr[1] = {gen.rid_pool[0], 8'h11, 4'h0, 4'hf};
      t.hdr[2] = 32'h8765_4320;
      t.pay.push_back(32'hcafe_0001);
      tlps.push_back(t);

      // Put two prefixes and an MWr of four DWs in half 1
      t = gen.new_tlp();
      t.kind = "prefix2-MWr";
      t.pre.push_back(32'h9000_0001);
      t.pre.push_back(32'h8100_0002);
      t.hlen = 4;
      t.hdr[0] = 32'h6000_0004;
      t.hdr[1] = {gen.rid_pool[1], 8'h22, 4'hf, 4'hf};
      t.hdr[2] = 32'h0000_0001;
      t.hdr[3] = 32'h1234_5000;
      repeat (4) t.pay.push_back(gen.rnd32());
      tlps.push_back(t);
      want_posted.push_back(1);
      want_units.push_back(1);

      // Put an End-End prefix and an MWr of ten DWs in half 0
      t = gen.new_tlp();
      t.kind = "prefix1-MWr";
      t.pre.push_back(32'h9000_0000);
      t.hlen = 3;
      t.hdr[0] = 32'h4000_000a;
      t.hdr[1] = {gen.rid_pool[2], 8'h33, 4'hf, 4'hf};
      t.hdr[2] = 32'h2000_0100;
      repeat (10) t.pay.push_back(gen.rnd32());
      tlps.push_back(t);
      want_posted.push_back(1);
      want_units.push_back(3);

      // Let sixteen prefixes fill half 1, so the header is in the next beat
      t = gen.new_tlp();
      t.kind = "prefix16-MWr";
      repeat (16) t.pre.push_back(32'h9000_0000);
      t.hlen = 3;
      t.hdr[0] = 32'h4000_0002;
      t.hdr[1] = {gen.rid_pool[4], 8'h55, 4'hf, 4'hf};
      t.hdr[2] = 32'h4000_0000;
      repeat (2) t.pay.push_back(gen.rnd32());
      tlps.push_back(t);
      want_posted.push_back(0);
      want_units.push_back(0);

      // Put a Local prefix and an MRd in half 1
      t = gen.new_tlp();
      t.kind = "prefix1-MRd";
      t.pre.push_back(32'h8000_0000);
      t.hlen = 3;
      t.hdr[0] = 32'h0000_0010;
      t.hdr[1] = {gen.rid_pool[3], 8'h44, 4'hf, 4'hf};
      t.hdr[2] = 32'h3000_0000;
      tlps.push_back(t);
      want_posted.push_back(0);
      want_units.push_back(0);

      // Start fifteen prefixes in half 0, so the header crosses into half 1
      t = gen.new_tlp();
      t.kind = "prefix15-MWr";
      repeat (15) t.pre.push_back(32'h8f00_0000);
      t.hlen = 3;
      t.hdr[0] = 32'h4000_0008;
      t.hdr[1] = {gen.rid_pool[5], 8'h66, 4'hf, 4'hf};
      t.hdr[2] = 32'h5000_0000;
      repeat (8) t.pay.push_back(gen.rnd32());
      tlps.push_back(t);
      want_posted.push_back(1);
      want_units.push_back(2);

      foreach (tlps[i]) begin
        tlps[i].nullify = 1'b0;
        tlps[i].abort = 1'b0;
        tlp_by_id[tlps[i].id] = tlps[i];
      end
      pack(tlps, 1'b0);
      check(tlps[1].hdr_half == 1 && tlps[2].hdr_half == 0 && tlps[3].hdr_half == 1 &&
                tlps[4].hdr_half == 1 && tlps[5].hdr_half == 0, "directed TLPs placed in the intended halves");
      drain("directed");

      $display("tb_mkb_rx: directed records %0d, drop returns %0d", seen_req_dw0.size(),
               seen_drop_posted.size());
      check(seen_req_dw0.size() == 1 && seen_req_dw0[0] == 32'h4000_8001,
            "record of a TLP with a digest keeps TD set");
      check(seen_drop_posted.size() == want_posted.size(), "one credit return per prefixed TLP");
      foreach (want_posted[i]) begin
        if (i < seen_drop_posted.size())
          check(seen_drop_posted[i] == want_posted[i] && seen_drop_units[i] == want_units[i],
                $sformatf("prefixed TLP %0d returns posted %0d with %0d data credits, exp %0d with %0d",
                          i, seen_drop_posted[i], seen_drop_units[i], want_posted[i], want_units[i]));
      end
    end

    $display("tb_mkb_rx: %0d beats with two starts, %0d ring writes", two_start_beats, pw_writes);
    $display("tb_mkb_rx: events malformed %0d, nullified %0d, overflow %0d", cov_evt[0],
             cov_evt[1], cov_evt[2]);
    $display("tb_mkb_rx: end status OK %0d, NULL %0d, MALF %0d, posted aborted by down %0d",
             cov_status[`MKB_END_OK], cov_status[`MKB_END_NULL], cov_status[`MKB_END_MALF],
             cov_aborts);
    $display("tb_mkb_rx: IDO records %0d (fence done %0d), end unknown %0d", cov_ido, cov_fdone,
             cov_end_unknown);
    $display("tb_mkb_rx: credit returns of dropped TLPs: %0d posted, %0d non-posted, %0d above 64 units",
             cov_drop_posted, cov_drop_np, cov_drop_big);
    check(cov_drop_posted > 50 && cov_drop_np > 50, "credit returns of dropped TLPs exercised");
    $display("tb_mkb_rx: %0d jumping writes, %0d writes held back behind one", cov_jumps, cov_parked);
    check(cov_jumps > 20 && cov_parked > 5, "jumping writes exercised");
    check(two_start_beats > 100, "two-start beats exercised");
    $display("tb_mkb_rx: completion cycles with two starts %0d, payload in both halves %0d, multi-DW payload %0d",
             cov_cs_two, cov_cd_both, cov_cd_multi);
    $display("tb_mkb_rx: completion ends nullified %0d, malformed %0d, cut by link-down %0d, good with digest %0d",
             cov_ce_null, cov_ce_malf, cov_ce_abort, cov_cpl_digest);
    $display("tb_mkb_rx: cycles with two logs %0d, cycles held by pbuf %0d", cov_log_two, cov_hold);
    $display("tb_mkb_rx: stalls at half 0 %0d, at half 1 %0d, %0d cycles, %0d of 20 cycles or more, %0d beats in the skid, %0d drops beyond credits",
             cov_stall_half[0], cov_stall_half[1], cov_stall_cycles, cov_stall_long, cov_skid,
             cov_credit_drop);
    check(cov_stall_half[0] > 20 && cov_stall_half[1] > 20 && cov_stall_long > 5 && cov_skid > 20,
          "stalls at both halves exercised");
    check(cov_cs_two > 20 && cov_cd_both > 20 && cov_cd_multi > 100, "completion lanes exercised");
    check(cov_ce_null > 20 && cov_ce_malf > 20 && cov_ce_abort > 3 && cov_cpl_digest > 20,
          "completion ends exercised");
    check(cov_log_two > 5 && cov_hold > 100, "two logs in a cycle and pbuf hold exercised");
    check(resets_done == 2, "resets in traffic done");
    check(cov_evt[0] > 100 && cov_evt[1] > 100 && cov_evt[2] > 20, "events exercised");
    check(cov_status[`MKB_END_NULL] > 20 && cov_status[`MKB_END_MALF] > 20 && cov_aborts > 5,
          "end statuses exercised");
    check(cov_fdone > 20 && cov_ido - cov_fdone > 20 && cov_end_unknown > 100,
          "fences and completions exercised");
    $display("tb_mkb_rx: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_rx: FAILED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #4000000;
    $fatal(1, "tb_mkb_rx: watchdog timeout");
  end

endmodule
