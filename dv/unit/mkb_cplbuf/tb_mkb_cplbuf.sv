// Completion buffer unit testbench

`include "mkb_defs.vh"

module tb_mkb_cplbuf;

  localparam int SLOTS = 256;
  localparam int VLAT = `MKB_TAG_VLAT;
  localparam longint WATCHDOG = 400000;
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int ECC_W = 576;

  // Beats accepted by rx reach the lanes two cycles later unless rx stalls
  localparam int RX_LATENCY = 2;
  // Hold level and write queue depth of the design, and the link rate in bytes per cycle
  localparam int HOLD_LEVEL = 5;
  localparam int QUEUE_DEPTH = 10;
  localparam real LINK_RATE = 78.75;
  // Cycles from a piece record taken by edit to that record at tx
  localparam int EDIT_TO_TX = 3;

  localparam int KIND_DATA = 0;
  localparam int KIND_FAIL = 1;
  localparam int KIND_ONES = 2;
  localparam int KIND_DROP = 3;

  localparam int INJ_NONE = 0;
  localparam int INJ_ARMED = 1;
  localparam int INJ_WRITTEN = 2;
  localparam int INJ_DONE = 3;

  typedef struct {
    bit           idle;
    bit           start;
    bit           accept;
    int           slot;
    int           offset;
    bit           poison;
    bit           cd;
    int           first;
    int           last;
    bit           ce;
    logic [511:0] data;
    int           ends_slot;
    int           cost;
  } half_t;

  typedef struct {half_t h[2];} beat_t;

  typedef struct {
    longint arrive;
    int     lines;
    int     cost;
  } piece_t;

  typedef struct {
    logic [`MKB_EM_W-1:0] rec;
    longint               ready;
    int                   wait_slot;
  } em_item_t;

  typedef struct {
    logic [1023:0] data;
    int            dws;
    bit            last;
    bit            check_data;
    longint        id;
  } line_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT ports
  logic                        ingress_down;
  logic [     `MKB_FCFG_W-1:0] ingress_fcfg;
  logic [                 1:0] s_cd_valid;
  logic [ 2*`MKB_LASTDW_W-1:0] s_cd_first;
  logic [ 2*`MKB_LASTDW_W-1:0] s_cd_last;
  logic [     `MKB_DATA_W-1:0] s_cd_data;
  logic [                 1:0] s_ce_valid;
  logic [                 1:0] s_cv_valid;
  logic [                 1:0] s_cv_accept;
  logic [    2*`MKB_TAG_W-1:0] s_cv_slot;
  logic [2*`MKB_SLOT_DW_W-1:0] s_cv_offset;
  logic [                 1:0] s_cv_poison;
  logic                        s_em_valid;
  logic                        s_em_ready;
  logic [       `MKB_EM_W-1:0] s_em_rec;
  logic                        m_free_valid;
  logic [      `MKB_TAG_W-1:0] m_free_slot;
  logic                        m_cp_valid;
  logic                        m_cp_ready;
  logic [       `MKB_CP_W-1:0] m_cp_rec;
  logic                        m_pl_valid;
  logic                        m_pl_ready;
  logic [     `MKB_DATA_W-1:0] m_pl_data;
  logic                        m_pl_last;
  logic [      `MKB_EVT_N-1:0] m_evt;
  logic                        m_hold;

  mkb_cplbuf dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ingress_down(ingress_down),
      .ingress_fcfg(ingress_fcfg),
      .s_cd_valid  (s_cd_valid),
      .s_cd_first  (s_cd_first),
      .s_cd_last   (s_cd_last),
      .s_cd_data   (s_cd_data),
      .s_ce_valid  (s_ce_valid),
      .s_cv_valid  (s_cv_valid),
      .s_cv_accept (s_cv_accept),
      .s_cv_slot   (s_cv_slot),
      .s_cv_offset (s_cv_offset),
      .s_cv_poison (s_cv_poison),
      .s_em_valid  (s_em_valid),
      .s_em_ready  (s_em_ready),
      .s_em_rec    (s_em_rec),
      .m_free_valid(m_free_valid),
      .m_free_slot (m_free_slot),
      .m_cp_valid  (m_cp_valid),
      .m_cp_ready  (m_cp_ready),
      .m_cp_rec    (m_cp_rec),
      .m_pl_valid  (m_pl_valid),
      .m_pl_ready  (m_pl_ready),
      .m_pl_data   (m_pl_data),
      .m_pl_last   (m_pl_last),
      .m_evt       (m_evt),
      .m_hold      (m_hold)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_ERRORS_SHOWN) $display("tb_mkb_cplbuf: ERROR cycle %0d: %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_cplbuf: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Reference state of every slot
  logic [31:0] slot_mem[SLOTS][64];
  bit gran_poison[SLOTS][4];
  int gran_err[SLOTS][4];

  // Sub-request of each slot
  bit sr_busy[SLOTS];
  int sr_kind[SLOTS];
  bit sr_zero[SLOTS];
  int sr_addr[SLOTS];
  int sr_bytes[SLOTS];
  int sr_cpl_first[SLOTS][$];
  int sr_cpl_count[SLOTS][$];
  int sr_cpl_left[SLOTS];
  logic [`MKB_EM_W-1:0] sr_rec[SLOTS];
  int free_pool[$];

  // Injection plan of each slot
  int inj_state[SLOTS];
  int inj_gran[SLOTS];
  bit inj_at_write[SLOTS];
  logic [ECC_W-1:0] inj_mask[SLOTS];
  longint inj_cycle[SLOTS];

  // Traffic knobs of the running phase
  int mps_code = 1;
  int max_live = 64;
  int small_pct = 30;
  int reject_pct = 8;
  int poison_pct = 8;
  int inj_pct = 20;
  int cp_ready_pct = 70;
  int pl_ready_pct = 70;
  int idle_pct = 10;
  int noslot_pct = 5;
  int fail_pct = 5;
  int ones_pct = 5;
  int drop_pct = 0;
  bit em_fast = 0;
  bit tx_like = 0;
  int zero_pct = 4;
  int cut_pct = 45;
  int whole_pct = 0;
  int whole_align = 128;
  real in_rate = 0.0;
  bit downstream = 0;
  int records_left = 0;

  // Queues between generator, drivers and monitors
  half_t halfq[$];
  em_item_t emq[$];
  logic [`MKB_CP_W-1:0] exp_cp[$];
  longint exp_accept[$];
  longint exp_id[$];
  longint next_id = 0;
  line_t exp_line[$];
  int exp_free[$];
  longint exp_cor = 0;
  longint exp_uncor = 0;
  longint seen_cor = 0;
  longint seen_uncor = 0;
  int live = 0;
  bit em_taken = 0;

  // Statistics
  int n_records = 0;
  int n_pieces = 0;
  int n_lines = 0;
  int n_cpl = 0;
  int n_rejected = 0;
  int n_inj_single = 0;
  int n_inj_double = 0;
  int n_inj_write = 0;
  int n_inj_read = 0;
  int n_poison_pieces = 0;
  int n_kind[4];
  int n_drop_frees = 0;
  int n_quiet_checks = 0;
  int n_downs = 0;
  int n_down_pieces = 0;
  int n_down_lines = 0;
  int n_down_kept = 0;
  int n_down_records = 0;
  int n_down_frees = 0;
  int owed_lines = 0;
  bit down_prev = 0;

  // Slots freed and not yet given a new completion
  bit slot_quiet[SLOTS];
  int n_wrap = 0;
  longint pl_bytes = 0;
  longint min_latency = 1000;
  int max_queue = 0;
  int phase_queue = 0;
  longint held_cycles = 0;
  longint phase_cycles = 0;
  int held_run = 0;
  int longest_hold = 0;

  // Receive side model: skid, s1 and lane registers of rx, link credit
  beat_t rx_skid;
  beat_t rx_s1;
  beat_t rx_lanes;
  beat_t lanes_now;
  bit rx_skid_valid = 0;
  bit rx_s1_valid = 0;
  int stall_pct = 0;
  real in_credit = 0.0;

  // Downstream model: edit, order and tx taking lines at link rate
  piece_t ds_piece[$];
  int tx_lines_left = 0;
  real out_credit = 0.0;
  longint out_bytes = 0;
  longint cd_dws = 0;

  // Verdicts in flight for MKB_TAG_VLAT cycles
  logic [1:0] cv_valid_pipe[VLAT];
  logic [1:0] cv_accept_pipe[VLAT];
  logic [2*`MKB_TAG_W-1:0] cv_slot_pipe[VLAT];
  logic [2*`MKB_SLOT_DW_W-1:0] cv_offset_pipe[VLAT];
  logic [1:0] cv_poison_pipe[VLAT];

  // Build one completion of a sub-request as halves of the lane stream
  task automatic push_tlp(input int slot, input bit accept, input int first_dw, input int count,
                          input bit poison, input int ends_slot);
    int total;
    int halves;
    bit digest;
    logic [31:0] dws[$];
    digest = chance(15);
    dws.push_back(32'h4a00_0000 | 32'(count));
    dws.push_back($urandom);
    // Lower Address of the first byte, as the tracker requires for an accepted completion
    dws.push_back(accept ? {24'($urandom), 1'b0, 7'((4 * first_dw) % 128)} : $urandom);
    for (int i = 0; i < count; i++) begin
      logic [31:0] value = $urandom;
      dws.push_back(value);
      if (accept) slot_mem[slot][(first_dw+i)%64] = value;
    end
    if (digest) dws.push_back(32'hd16e_57ed);
    if (accept) begin
      for (int i = 0; i < count; i++) gran_poison[slot][((first_dw+i)%64)/16] = poison;
      slot_quiet[slot] = 0;
    end
    total  = dws.size();
    halves = (total + 15) / 16;
    for (int k = 0; k < halves; k++) begin
      half_t h;
      int lo;
      int hi;
      h.idle = 0;
      h.start = k == 0;
      h.accept = accept;
      h.slot = slot;
      h.offset = first_dw % 64;
      h.poison = poison;
      lo = 16 * k;
      hi = 16 * k + 15;
      h.first = lo < 3 ? 3 - lo : 0;
      h.last = 3 + count - 1 - lo;
      if (h.last > 15) h.last = 15;
      h.cd = h.last >= h.first;
      if (!h.cd) begin
        h.first = 0;
        h.last  = 0;
      end
      h.ce = k == halves - 1;
      for (int j = 0; j < 16; j++) h.data[32*j+:32] = (lo + j < total) ? dws[lo+j] : $urandom;
      h.ends_slot = h.ce ? ends_slot : -1;
      // Charge the whole TLP and its framing to the half that starts it
      h.cost = k == 0 ? 4 * total + 8 : 0;
      halfq.push_back(h);
    end
    cd_dws += longint'(count);
    n_cpl++;
  endtask

  // Cut the DW range of a sub-request at random 64- and 128-byte boundaries
  task automatic plan_completions(input int slot);
    int dw0;
    int dw1;
    int start;
    bit rcb128;
    dw0 = sr_addr[slot] / 4;
    dw1 = (sr_addr[slot] + sr_bytes[slot] - 1) / 4;
    if (sr_zero[slot]) dw1 = dw0;
    rcb128 = chance(40);
    sr_cpl_first[slot].delete();
    sr_cpl_count[slot].delete();
    start = dw0;
    for (int d = dw0 + 1; d <= dw1; d++) begin
      if ((rcb128 ? d % 32 : d % 16) == 0 && chance(cut_pct)) begin
        sr_cpl_first[slot].push_back(start);
        sr_cpl_count[slot].push_back(d - start);
        start = d;
      end
    end
    sr_cpl_first[slot].push_back(start);
    sr_cpl_count[slot].push_back(dw1 - start + 1);
  endtask

  // Every granule that the pieces of a slot record touch
  function automatic bit [3:0] touched_granules(input int slot);
    bit [3:0] g;
    int dw0;
    int dw1;
    dw0 = sr_addr[slot] / 4;
    dw1 = sr_zero[slot] ? dw0 : (sr_addr[slot] + sr_bytes[slot] - 1) / 4;
    g   = 4'd0;
    for (int d = dw0; d <= dw1; d++) g[(d%64)/16] = 1'b1;
    return g;
  endfunction

  // Pick an ECC error for one granule of the slot
  task automatic plan_injection(input int slot);
    bit [3:0] g;
    int pick;
    int word;
    int bit_a;
    int bit_b;
    g = touched_granules(slot);
    do pick = rnd(0, 3); while (!g[pick]);
    inj_gran[slot] = pick;
    inj_mask[slot] = '0;
    inj_at_write[slot] = chance(50);
    word = rnd(0, 7);
    bit_a = rnd(0, 71);
    if (chance(50)) begin
      inj_mask[slot][bit_a<64?64*word+bit_a : 512+8*word+bit_a-64] = 1'b1;
      gran_err[slot][pick] = 1;
      n_inj_single++;
    end else begin
      bit_b = (bit_a + rnd(1, 71)) % 72;
      inj_mask[slot][bit_a<64?64*word+bit_a : 512+8*word+bit_a-64] = 1'b1;
      inj_mask[slot][bit_b<64?64*word+bit_b : 512+8*word+bit_b-64] = 1'b1;
      gran_err[slot][pick] = 2;
      n_inj_double++;
    end
    inj_state[slot] = INJ_ARMED;
  endtask

  // Fill the emitter record of a slot or of a read without tags
  function automatic logic [`MKB_EM_W-1:0] make_rec(input int slot, input int kind, input bit zero,
                                                    input bit noslot, input int addr,
                                                    input int bytes);
    logic [`MKB_EM_W-1:0] rec;
    int bcrem;
    rec = '0;
    rec[`MKB_EM_SLOT] = noslot ? 8'($urandom) : 8'(slot);
    rec[`MKB_EM_KIND] = 2'(kind);
    rec[`MKB_EM_STATUS] = chance(50) ? `MKB_CPL_CA : `MKB_CPL_UR;
    rec[`MKB_EM_RID] = 16'($urandom);
    rec[`MKB_EM_OTAG] = 10'($urandom);
    rec[`MKB_EM_TC] = 3'($urandom);
    rec[`MKB_EM_ATTR] = 3'($urandom);
    rec[`MKB_EM_FADDR] = 12'(addr);
    rec[`MKB_EM_SBYTES] = 13'(bytes);
    bcrem = noslot ? bytes : bytes + (chance(50) ? 0 : rnd(0, 4096 - bytes));
    rec[`MKB_EM_BCREM] = 12'(bcrem);
    rec[`MKB_EM_ZERO] = zero;
    rec[`MKB_EM_NOSLOT] = noslot;
    rec[`MKB_EM_FENCE] = 16'($urandom);
    rec[`MKB_EM_FDONE] = 1'($urandom);
    return rec;
  endfunction

  // Start a new sub-request or a read without tags
  task automatic new_work();
    int slot;
    int kind;
    int addr;
    int bytes;
    bit zero;
    em_item_t item;
    if (records_left == 0) return;
    if (chance(noslot_pct)) begin
      kind = chance(50) ? KIND_FAIL : KIND_ONES;
      zero = chance(zero_pct * 3);
      addr = zero ? 4 * rnd(0, 1023) : rnd(0, 4095);
      bytes = zero ? 1 : rnd(1, 4096 - addr);
      item.rec = make_rec(0, kind, zero, 1, addr, bytes);
      item.ready = cycle;
      item.wait_slot = -1;
      emq.push_back(item);
      records_left--;
      n_kind[kind]++;
      return;
    end
    if (live >= max_live || free_pool.size() == 0) return;
    slot = free_pool[rnd(0, free_pool.size()-1)];
    foreach (free_pool[i]) begin
      if (free_pool[i] == slot) begin
        free_pool.delete(i);
        break;
      end
    end
    kind = chance(fail_pct) ? KIND_FAIL :
        chance(ones_pct) ? KIND_ONES : chance(drop_pct) ? KIND_DROP : KIND_DATA;
    zero = chance(zero_pct);
    if (zero) begin
      addr  = 4 * rnd(0, 1023);
      bytes = 1;
    end else if (chance(whole_pct)) begin
      addr  = whole_align * rnd(0, 4096 / whole_align - 2);
      bytes = 256;
    end else if (chance(small_pct)) begin
      addr  = chance(50) ? 128 * rnd(0, 31) : 4 * rnd(0, 1023) + rnd(0, 3);
      bytes = rnd(1, 32);
      if (addr % 128 + bytes > 256) bytes = 256 - addr % 128;
    end else if (chance(50)) begin
      addr  = 128 * rnd(0, 31);
      bytes = chance(50) ? 256 : rnd(1, 256);
    end else begin
      addr  = rnd(0, 4095);
      bytes = rnd(1, 256 - addr % 128);
    end
    if (addr + bytes > 4096) bytes = 4096 - addr;
    if (!zero && (addr % 256) + bytes > 256) n_wrap++;
    sr_busy[slot]  = 1;
    sr_kind[slot]  = kind;
    sr_zero[slot]  = zero;
    sr_addr[slot]  = addr;
    sr_bytes[slot] = bytes;
    sr_rec[slot]   = make_rec(slot, kind, zero, 0, addr, bytes);
    for (int g = 0; g < 4; g++) gran_err[slot][g] = 0;
    inj_state[slot] = INJ_NONE;
    plan_completions(slot);
    if (kind == KIND_DATA) begin
      sr_cpl_left[slot] = sr_cpl_first[slot].size();
`ifndef MKB_NETLIST
      if (chance(inj_pct)) plan_injection(slot);
`endif
    end else begin
      sr_cpl_left[slot] = rnd(0, sr_cpl_first[slot].size() - 1);
    end
    live++;
    records_left--;
    n_kind[kind]++;
    if (sr_cpl_left[slot] == 0) begin
      item.rec = sr_rec[slot];
      item.ready = cycle + longint'(rnd(0, 3));
      item.wait_slot = -1;
      emq.push_back(item);
    end
  endtask

  // Send the next completion of a random live sub-request, or a rejected one
  task automatic next_completion();
    int candidates[$];
    int slot;
    int first_dw;
    int count;
    bit last;
    if (halfq.size() > 8) return;
    if (chance(reject_pct)) begin
      push_tlp(rnd(0, SLOTS - 1), 0, rnd(0, 1023), rnd(1, 40), chance(50), -1);
      n_rejected++;
      return;
    end
    for (int s = 0; s < SLOTS; s++) if (sr_busy[s] && sr_cpl_left[s] > 0) candidates.push_back(s);
    if (candidates.size() == 0) return;
    slot = candidates[rnd(0, candidates.size()-1)];
    first_dw = sr_cpl_first[slot].pop_front();
    count = sr_cpl_count[slot].pop_front();
    sr_cpl_left[slot]--;
    last = sr_cpl_left[slot] == 0;
    push_tlp(slot, 1, first_dw, count, chance(poison_pct), last ? slot : -1);
  endtask

  // Offer one beat to rx, which takes it only while the hold is low
  // A stall keeps the beat in s1 and leaves the lanes idle. A beat taken in
  // the stall cycle waits in the skid register, and ready stays low while
  // the skid is full, as in rx.
  task automatic accept_beat();
    beat_t beat;
    beat_t idle;
    bit got;
    bit stall;
    for (int h = 0; h < 2; h++) begin
      beat.h[h].idle = 1;
      idle.h[h].idle = 1;
    end
    got = 0;
    if (in_rate > 0.0) in_credit = in_credit + in_rate > 128.0 ? 128.0 : in_credit + in_rate;
    else in_credit = 0.0;
    if (!m_hold && !rx_skid_valid && !chance(idle_pct)) begin
      for (int h = 0; h < 2; h++) begin
        if (halfq.size() == 0) break;
        if (halfq[0].start && chance(idle_pct)) continue;
        if (halfq[0].start && in_rate > 0.0 && in_credit <= 0.0) break;
        beat.h[h] = halfq.pop_front();
        got = 1;
        if (in_rate > 0.0) in_credit -= real'(beat.h[h].cost);
      end
    end
    stall = rx_s1_valid && stall_pct > 0 && chance(stall_pct);
    lanes_now = rx_lanes;
    rx_lanes = (rx_s1_valid && !stall) ? rx_s1 : idle;
    if (stall) begin
      if (got) begin
        rx_skid = beat;
        rx_skid_valid = 1;
      end
    end else if (rx_skid_valid) begin
      rx_s1 = rx_skid;
      rx_s1_valid = 1;
      rx_skid_valid = 0;
    end else begin
      rx_s1 = beat;
      rx_s1_valid = got;
    end
  endtask

  // Empty the receive registers
  task automatic clear_rx();
    for (int h = 0; h < 2; h++) rx_lanes.h[h].idle = 1;
    rx_skid_valid = 0;
    rx_s1_valid = 0;
    in_credit = 0.0;
  endtask

  // Drive the lanes from rx and the verdicts of three beats ago
  task automatic drive_lanes();
    half_t beat[2];
    int ended[2];
    for (int h = 0; h < 2; h++) begin
      beat[h]  = lanes_now.h[h];
      ended[h] = -1;
    end
    s_cv_valid  = cv_valid_pipe[VLAT-1];
    s_cv_accept = cv_accept_pipe[VLAT-1];
    s_cv_slot   = cv_slot_pipe[VLAT-1];
    s_cv_offset = cv_offset_pipe[VLAT-1];
    s_cv_poison = cv_poison_pipe[VLAT-1];
    for (int p = VLAT - 1; p > 0; p--) begin
      cv_valid_pipe[p]  = cv_valid_pipe[p-1];
      cv_accept_pipe[p] = cv_accept_pipe[p-1];
      cv_slot_pipe[p]   = cv_slot_pipe[p-1];
      cv_offset_pipe[p] = cv_offset_pipe[p-1];
      cv_poison_pipe[p] = cv_poison_pipe[p-1];
    end
    for (int h = 0; h < 2; h++) begin
      bit live_half = !beat[h].idle;
      s_cd_valid[h] = live_half && beat[h].cd;
      s_cd_first[4*h+:4] = live_half ? 4'(beat[h].first) : 4'($urandom);
      s_cd_last[4*h+:4] = live_half ? 4'(beat[h].last) : 4'($urandom);
      s_cd_data[512*h+:512] = live_half ? beat[h].data : {16{$urandom}};
      s_ce_valid[h] = live_half && beat[h].ce;
      cv_valid_pipe[0][h] = live_half && beat[h].start;
      cv_accept_pipe[0][h] = live_half ? beat[h].accept : 1'($urandom);
      cv_slot_pipe[0][8*h+:8] = live_half ? 8'(beat[h].slot) : 8'($urandom);
      cv_offset_pipe[0][6*h+:6] = live_half ? 6'(beat[h].offset) : 6'($urandom);
      cv_poison_pipe[0][h] = live_half ? beat[h].poison : 1'($urandom);
      if (live_half && beat[h].ce && beat[h].ends_slot >= 0) ended[h] = beat[h].ends_slot;
    end
    // Hand finished sub-requests to the record queue, as the tracker would
    for (int h = 0; h < 2; h++) begin
      if (ended[h] >= 0) begin
        em_item_t item;
        int s = ended[h];
        item.rec = sr_rec[s];
        item.ready = cycle + 1 + ((em_fast || chance(60)) ? 64'd0 : longint'(rnd(1, 12)));
        item.wait_slot = (inj_state[s] != INJ_NONE && !inj_at_write[s]) ? s : -1;
        emq.push_back(item);
      end
    end
  endtask

  // Column RAM access for injection
  // A netlist has no column internals or injection ports, so its build sees no column write
  // and plans no bit error.
  function automatic bit column_writes(input int col, input int row);
`ifdef MKB_NETLIST
    return 0;
`else
    case (col)
      0: return dut.g_col[0].u_col.wr_now && int'(dut.g_col[0].u_col.wr_row) == row;
      1: return dut.g_col[1].u_col.wr_now && int'(dut.g_col[1].u_col.wr_row) == row;
      2: return dut.g_col[2].u_col.wr_now && int'(dut.g_col[2].u_col.wr_row) == row;
      default: return dut.g_col[3].u_col.wr_now && int'(dut.g_col[3].u_col.wr_row) == row;
    endcase
`endif
  endfunction

  function automatic int column_write_row(input int col);
`ifdef MKB_NETLIST
    return -1;
`else
    case (col)
      0: return dut.g_col[0].u_col.wr_now ? int'(dut.g_col[0].u_col.wr_row) : -1;
      1: return dut.g_col[1].u_col.wr_now ? int'(dut.g_col[1].u_col.wr_row) : -1;
      2: return dut.g_col[2].u_col.wr_now ? int'(dut.g_col[2].u_col.wr_row) : -1;
      default: return dut.g_col[3].u_col.wr_now ? int'(dut.g_col[3].u_col.wr_row) : -1;
    endcase
`endif
  endfunction

  task automatic ram_inject(input int col, input int row, input logic [ECC_W-1:0] mask);
`ifndef MKB_NETLIST
    case (col)
      0: begin
        dut.g_col[0].u_col.u_ram.inj_addr  = 8'(row);
        dut.g_col[0].u_col.u_ram.inj_mask  = mask;
        dut.g_col[0].u_col.u_ram.inj_valid = 1'b1;
      end
      1: begin
        dut.g_col[1].u_col.u_ram.inj_addr  = 8'(row);
        dut.g_col[1].u_col.u_ram.inj_mask  = mask;
        dut.g_col[1].u_col.u_ram.inj_valid = 1'b1;
      end
      2: begin
        dut.g_col[2].u_col.u_ram.inj_addr  = 8'(row);
        dut.g_col[2].u_col.u_ram.inj_mask  = mask;
        dut.g_col[2].u_col.u_ram.inj_valid = 1'b1;
      end
      default: begin
        dut.g_col[3].u_col.u_ram.inj_addr  = 8'(row);
        dut.g_col[3].u_col.u_ram.inj_mask  = mask;
        dut.g_col[3].u_col.u_ram.inj_valid = 1'b1;
      end
    endcase
`endif
  endtask

  // Flip bits as a granule is written, or in the stored granule afterwards
  task automatic do_inject();
    bit used[4];
    for (int c = 0; c < 4; c++) used[c] = 0;
    for (int s = 0; s < SLOTS; s++) begin
      int col;
      if (inj_state[s] != INJ_ARMED) continue;
      col = (inj_gran[s] + s) % 4;
      if (column_writes(col, s)) begin
        if (inj_at_write[s]) begin
          ram_inject(col, s, inj_mask[s]);
          used[col] = 1;
          inj_state[s] = INJ_DONE;
          n_inj_write++;
        end else begin
          inj_state[s] = INJ_WRITTEN;
          inj_cycle[s] = cycle;
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      int col;
      if (inj_state[s] != INJ_WRITTEN) continue;
      col = (inj_gran[s] + s) % 4;
      if (!used[col] && cycle > inj_cycle[s] + 1) begin
        ram_inject(col, s, inj_mask[s]);
        used[col] = 1;
        inj_state[s] = INJ_DONE;
        inj_cycle[s] = cycle;
        n_inj_read++;
      end
    end
  endtask

  // Offer the head record once the tracker could have issued it
  task automatic drive_em();
    if (em_taken) begin
      s_em_valid = 1'b0;
      em_taken   = 0;
    end
    if (s_em_valid) return;
    if (emq.size() == 0 || emq[0].ready > cycle) return;
    if (emq[0].wait_slot >= 0) begin
      int s = emq[0].wait_slot;
      if (inj_state[s] != INJ_DONE || cycle <= inj_cycle[s] + 1) return;
    end
    s_em_valid = 1'b1;
    s_em_rec   = emq[0].rec;
  endtask

  // Expected pieces of an accepted record, cut as the specification says
  task automatic expect_record(input logic [`MKB_EM_W-1:0] rec);
    int kind;
    bit zero;
    bit noslot;
    int slot;
    int addr;
    int bytes;
    int bcrem;
    int cut;
    logic [`MKB_CP_W-1:0] cp;
    kind = int'(rec[`MKB_EM_KIND]);
    zero = rec[`MKB_EM_ZERO];
    noslot = rec[`MKB_EM_NOSLOT];
    slot = int'(rec[`MKB_EM_SLOT]);
    addr = int'(rec[`MKB_EM_FADDR]);
    bytes = int'(rec[`MKB_EM_SBYTES]);
    bcrem = int'(rec[`MKB_EM_BCREM]);
    cut = mps_code == 0 ? 128 : 256;
    n_records++;
    cp = '0;
    cp[`MKB_CP_RID] = rec[`MKB_EM_RID];
    cp[`MKB_CP_OTAG] = rec[`MKB_EM_OTAG];
    cp[`MKB_CP_TC] = rec[`MKB_EM_TC];
    cp[`MKB_CP_ATTR] = rec[`MKB_EM_ATTR];
    cp[`MKB_CP_FENCE] = rec[`MKB_EM_FENCE];
    cp[`MKB_CP_FDONE] = rec[`MKB_EM_FDONE];
    if (!noslot) exp_free.push_back(slot);
    if (kind == KIND_DROP || ingress_down) begin
      if (ingress_down) n_down_records++;
      return;
    end
    if (kind == KIND_FAIL) begin
      cp[`MKB_CP_STATUS] = rec[`MKB_EM_STATUS];
      cp[`MKB_CP_BCNT] = 12'(bcrem);
      cp[`MKB_CP_LADDR] = 7'(addr);
      cp[`MKB_CP_LEN] = 10'd0;
      cp[`MKB_CP_DATA] = 1'b0;
      exp_cp.push_back(cp);
      exp_accept.push_back(cycle);
      exp_id.push_back(next_id++);
      return;
    end
    if (kind == KIND_DATA && !noslot) begin
      bit [3:0] read_set = touched_granules(slot);
      for (int g = 0; g < 4; g++) begin
        // Errors in a poisoned granule are not counted
        if (read_set[g] && !gran_poison[slot][g]) begin
          if (gran_err[slot][g] == 1) exp_cor++;
          if (gran_err[slot][g] == 2) exp_uncor++;
        end
      end
    end
    cp[`MKB_CP_STATUS] = `MKB_CPL_SC;
    cp[`MKB_CP_DATA]   = 1'b1;
    begin
      int a = addr;
      int stop = zero ? addr + 1 : addr + bytes;
      while (a < stop) begin
        int next = (a / cut + 1) * cut;
        int nb = (next < stop ? next : stop) - a;
        int len = zero ? 1 : (a + nb - 1) / 4 - a / 4 + 1;
        bit bad = 0;
        bit corrupt = 0;
        logic [31:0] dws[64];
        cp[`MKB_CP_BCNT]  = zero ? 12'd1 : 12'(bcrem - (a - addr));
        cp[`MKB_CP_LADDR] = 7'(a);
        cp[`MKB_CP_LEN]   = 10'(len);
        for (int i = 0; i < len; i++) begin
          int sdw = (a / 4 + i) % 64;
          if (kind == KIND_ONES) begin
            dws[i] = 32'hffff_ffff;
          end else begin
            dws[i] = slot_mem[slot][sdw];
            if (gran_poison[slot][sdw/16]) bad = 1;
            if (gran_err[slot][sdw/16] == 2) begin
              bad = 1;
              corrupt = 1;
            end
            // A flip in a poisoned granule may be miscorrected, and its data is not checked
            if (gran_poison[slot][sdw/16] && gran_err[slot][sdw/16] != 0) corrupt = 1;
          end
        end
        cp[`MKB_CP_POISON] = bad;
        if (bad) n_poison_pieces++;
        exp_cp.push_back(cp);
        exp_accept.push_back(a == addr ? cycle : -1);
        exp_id.push_back(next_id);
        for (int l = 0; l < (len + 31) / 32; l++) begin
          line_t ln;
          ln.data = '0;
          ln.dws  = len - 32 * l > 32 ? 32 : len - 32 * l;
          for (int i = 0; i < ln.dws; i++) ln.data[32*i+:32] = dws[32*l+i];
          ln.last = (l == (len + 31) / 32 - 1);
          ln.check_data = !corrupt;
          ln.id = next_id;
          exp_line.push_back(ln);
        end
        next_id++;
        a += nb;
      end
    end
  endtask

  // Release a slot after its free pulse
  task automatic release_slot(input int slot);
    if (!sr_busy[slot]) return;
    sr_busy[slot] = 0;
    live--;
    free_pool.push_back(slot);
    slot_quiet[slot] = 1;
    if (sr_kind[slot] == KIND_DROP) n_drop_frees++;
  endtask

  // Watch the outputs at every rising edge
  logic [`MKB_CP_W-1:0] exp_rec;
  line_t exp_ln;
  bit same;
  int exp_slot;
  longint exp_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      // A freed slot takes no write until its next completion
      for (int c = 0; c < 4; c++) begin
        int row;
        row = column_write_row(c);
        if (row >= 0 && slot_quiet[row]) begin
          check(0, $sformatf("write to slot %0d in column %0d after its free", row, c));
        end
      end
      n_quiet_checks++;

      // Link down withdraws every piece not yet taken and the lines of those pieces
      if (ingress_down) begin
        check(!m_cp_valid, "piece offered while the ingress side is down");
        if (!down_prev) n_downs++;
        n_down_pieces += exp_cp.size();
        exp_cp.delete();
        exp_accept.delete();
        exp_id.delete();
        if (owed_lines <= 0) begin
          n_down_lines += exp_line.size();
          exp_line.delete();
        end else if (owed_lines < exp_line.size()) begin
          n_down_lines += exp_line.size() - owed_lines;
          exp_line = exp_line[0:owed_lines-1];
        end
        if (!down_prev) n_down_kept += owed_lines;
      end
      down_prev = ingress_down;

      if (s_em_valid && s_em_ready) begin
        expect_record(s_em_rec);
        void'(emq.pop_front());
        em_taken = 1;
      end
      if (m_cp_valid && m_cp_ready) begin
        n_pieces++;
        if (m_cp_rec[`MKB_CP_DATA]) owed_lines += m_cp_rec[`MKB_CP_LEN] > 10'd32 ? 2 : 1;
        if (downstream) begin
          piece_t piece;
          piece.arrive = cycle + EDIT_TO_TX;
          piece.lines  = !m_cp_rec[`MKB_CP_DATA] ? 0 : m_cp_rec[`MKB_CP_LEN] > 10'd32 ? 2 : 1;
          piece.cost   = 20 + (m_cp_rec[`MKB_CP_DATA] ? 4 * int'(m_cp_rec[`MKB_CP_LEN]) : 0);
          ds_piece.push_back(piece);
        end
        if (exp_cp.size() == 0) begin
          check(0, $sformatf("unexpected piece %h", m_cp_rec));
        end else begin
          exp_rec   = exp_cp.pop_front();
          exp_cycle = exp_accept.pop_front();
          void'(exp_id.pop_front());
          if (exp_cycle >= 0 && cycle - exp_cycle < min_latency) min_latency = cycle - exp_cycle;
          check(m_cp_rec == exp_rec, $sformatf(
                "piece %0d: got BCNT %0d LADDR %h LEN %0d ST %0d DATA %0d EP %0d, expected BCNT %0d LADDR %h LEN %0d ST %0d DATA %0d EP %0d (got %h exp %h)",
                n_pieces,
                m_cp_rec[`MKB_CP_BCNT],
                m_cp_rec[`MKB_CP_LADDR],
                m_cp_rec[`MKB_CP_LEN],
                m_cp_rec[`MKB_CP_STATUS],
                m_cp_rec[`MKB_CP_DATA],
                m_cp_rec[`MKB_CP_POISON],
                exp_rec[`MKB_CP_BCNT],
                exp_rec[`MKB_CP_LADDR],
                exp_rec[`MKB_CP_LEN],
                exp_rec[`MKB_CP_STATUS],
                exp_rec[`MKB_CP_DATA],
                exp_rec[`MKB_CP_POISON],
                m_cp_rec,
                exp_rec
                ));
        end
      end
      if (m_pl_valid && m_pl_ready) begin
        n_lines++;
        owed_lines--;
        if (downstream) tx_lines_left--;
        if (exp_line.size() == 0) begin
          check(0, "unexpected payload line");
        end else begin
          exp_ln = exp_line.pop_front();
          same   = 1;
          pl_bytes += 4 * exp_ln.dws;
          if (exp_ln.check_data) begin
            for (int i = 0; i < exp_ln.dws; i++) begin
              if (m_pl_data[32*i+:32] !== exp_ln.data[32*i+:32]) same = 0;
            end
          end
          check(same, $sformatf("payload line %0d differs in its first %0d DWs", n_lines, exp_ln.dws
                ));
          check(m_pl_last == exp_ln.last, $sformatf(
                "payload line %0d last %0d expected %0d", n_lines, m_pl_last, exp_ln.last));
        end
      end
      if (m_free_valid) begin
        if (exp_free.size() == 0) begin
          check(0, $sformatf("unexpected free of slot %0d", m_free_slot));
        end else begin
          exp_slot = exp_free.pop_front();
          check(int'(m_free_slot) == exp_slot, $sformatf(
                "free of slot %0d, expected %0d", m_free_slot, exp_slot));
          release_slot(exp_slot);
        end
      end
      if (m_evt[`MKB_EVT_ECC_COR]) seen_cor++;
      if (m_evt[`MKB_EVT_ECC_UNCOR]) seen_uncor++;
      check((m_evt & ~((1 << `MKB_EVT_ECC_COR) | (1 << `MKB_EVT_ECC_UNCOR))) == 0,
            "event other than ECC_COR or ECC_UNCOR");
    end
  end

  // Piece record store: two copies of two SECDED code words per word
  localparam int REC_W = 198;
  localparam int COPY_W = 99;

  int rec_inj_pct = 0;
  longint rec_written = 0;
  longint rec_base = 0;
  longint rec_id_base = 0;
  int n_rec_single = 0;
  int n_rec_double = 0;
  int n_rec_both = 0;
  int n_rec_poisoned = 0;
  int n_rec_discarded = 0;

  // Flip one bit, two bits of one code word of one copy, or two bits in each copy
  function automatic logic [REC_W-1:0] record_mask(input int how);
    logic [REC_W-1:0] mask;
    int first_copy;
    int last_copy;
    mask = '0;
    if (how == 1) begin
      mask[rnd(0, REC_W-1)] = 1'b1;
      return mask;
    end
    first_copy = how == 2 ? rnd(0, 1) : 0;
    last_copy  = how == 2 ? first_copy : 1;
    for (int c = first_copy; c <= last_copy; c++) begin
      int lo;
      int width;
      int a;
      int b;
      lo = chance(50) ? 0 : 72;
      width = lo == 0 ? 72 : 27;
      a = rnd(0, width - 1);
      b = (a + rnd(1, width - 1)) % width;
      mask[COPY_W*c+lo+a] = 1'b1;
      mask[COPY_W*c+lo+b] = 1'b1;
    end
    return mask;
  endfunction

  // Change the expectation of the piece whose record is being written
  task automatic expect_record_error(input int how);
    longint id;
    int at;
    id = rec_id_base + (rec_written - rec_base);
    at = -1;
    foreach (exp_id[i]) if (exp_id[i] == id) at = i;
    if (at < 0) begin
      check(0, $sformatf("record %0d written for no expected piece", id));
      return;
    end
    if (how == 1) begin
      exp_cor++;
      n_rec_single++;
    end else if (how == 2) begin
      exp_uncor++;
      n_rec_double++;
      if (exp_cp[at][`MKB_CP_DATA]) begin
        exp_cp[at][`MKB_CP_POISON] = 1'b1;
        n_rec_poisoned++;
      end
    end else begin
      exp_uncor++;
      n_rec_both++;
      n_rec_discarded++;
      exp_cp.delete(at);
      exp_accept.delete(at);
      exp_id.delete(at);
      for (int i = exp_line.size() - 1; i >= 0; i--) if (exp_line[i].id == id) exp_line.delete(i);
    end
  endtask

  // Corrupt records as they are written
  task automatic do_record_inject();
    int how;
    logic [REC_W-1:0] mask;
`ifndef MKB_NETLIST
    for (int bank = 0; bank < 2; bank++) begin
      bit writes;
      writes = bank == 0 ? dut.u_out.even_we : dut.u_out.odd_we;
      if (!writes) continue;
      if (rec_inj_pct > 0 && chance(rec_inj_pct)) begin
        how  = rnd(1, 3);
        mask = record_mask(how);
        if (bank == 0) begin
          dut.u_out.u_rec_even.inj_addr  = dut.u_out.even_addr;
          dut.u_out.u_rec_even.inj_mask  = mask;
          dut.u_out.u_rec_even.inj_valid = 1'b1;
        end else begin
          dut.u_out.u_rec_odd.inj_addr  = dut.u_out.odd_addr;
          dut.u_out.u_rec_odd.inj_mask  = mask;
          dut.u_out.u_rec_odd.inj_valid = 1'b1;
        end
        expect_record_error(how);
      end
      rec_written++;
    end
`endif
  endtask

  // Random traffic with errors in the stored piece records
  task automatic record_error_phase(input int records, input int mps);
    knobs(30, 96, 70);
    inj_pct = 0;
    rec_inj_pct = 25;
    rec_base = rec_written;
    rec_id_base = next_id;
    // Lines are taken only for released pieces, as tx does, because a
    // discarded piece's lines are found behind the released ones
    tx_like = 1;
    phase("record errors", records, mps);
    tx_like = 0;
    rec_inj_pct = 0;
    $display(
        "tb_mkb_cplbuf: record errors: %0d single, %0d double in one copy (%0d poisoned), %0d in both copies (%0d discarded)",
        n_rec_single, n_rec_double, n_rec_poisoned, n_rec_both, n_rec_discarded);
    check(n_rec_single > 5 && n_rec_poisoned > 5 && n_rec_discarded > 5,
          "too few record errors of each kind");
  endtask

  // One clock of the environment
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("tb_mkb_cplbuf: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
`ifndef MKB_NETLIST
    for (int c = 0; c < 4; c++) begin
      int depth;
      case (c)
        0: depth = int'(dut.g_col[0].u_col.q_count_reg);
        1: depth = int'(dut.g_col[1].u_col.q_count_reg);
        2: depth = int'(dut.g_col[2].u_col.q_count_reg);
        default: depth = int'(dut.g_col[3].u_col.q_count_reg);
      endcase
      if (depth > max_queue) max_queue = depth;
      if (depth > phase_queue) phase_queue = depth;
    end
`endif
    phase_cycles++;
    if (m_hold) held_cycles++;
    held_run = m_hold ? held_run + 1 : 0;
    if (held_run > longest_hold) longest_hold = held_run;
    if (downstream) begin
      drive_downstream();
    end else if (tx_like) begin
      m_cp_ready = chance(cp_ready_pct);
      m_pl_ready = owed_lines > 0 && chance(pl_ready_pct);
    end else begin
      m_cp_ready = chance(cp_ready_pct);
      m_pl_ready = chance(pl_ready_pct);
    end
    do_inject();
    do_record_inject();
    new_work();
    next_completion();
    next_completion();
    accept_beat();
    drive_lanes();
    drive_em();
  endtask

  // Pass piece records through edit and order to tx, which sends at link rate
  task automatic drive_downstream();
    piece_t piece;
    out_credit = out_credit + LINK_RATE > 128.0 ? 128.0 : out_credit + LINK_RATE;
    if (tx_lines_left == 0 && ds_piece.size() > 0 && ds_piece[0].arrive <= cycle &&
        out_credit > 0.0) begin
      piece = ds_piece.pop_front();
      out_credit -= real'(piece.cost);
      out_bytes += longint'(piece.cost);
      tx_lines_left = piece.lines;
    end
    m_cp_ready = 1'b1;
    m_pl_ready = tx_lines_left > 0;
  endtask

  // Restart the per-phase hold and queue figures
  task automatic start_measure();
    held_cycles  = 0;
    phase_cycles = 0;
    phase_queue  = 0;
    longest_hold = 0;
  endtask

  function automatic real held_share();
    return phase_cycles == 0 ? 0.0 : real'(held_cycles) / real'(phase_cycles);
  endfunction

  // Answer 32-byte reads whose granules all sit in column 0, two per beat
  // Every completion closes one granule in column 0, so the column takes two
  // writes per beat and retires one. Only the hold keeps its queue bounded.
  task automatic hot_column_phase(input int count, input bit paced, input int stalls);
    int picked[$];
    string how;
    knobs(0, 0, 100);
    inj_pct = 0;
    idle_pct = 0;
    stall_pct = stalls;
    in_rate = paced ? LINK_RATE : 0.0;
    records_left = count;
    how = paced ? "at link rate" : stalls > 0 ? "two per beat with rx stalls" : "two per beat";
    $display("tb_mkb_cplbuf: %0d completions of 32 bytes into one column, %s", count, how);
    foreach (free_pool[i]) if (picked.size() < count) picked.push_back(free_pool[i]);
    foreach (picked[i]) begin
      int slot = picked[i];
      foreach (free_pool[j]) begin
        if (free_pool[j] == slot) begin
          free_pool.delete(j);
          break;
        end
      end
      sr_busy[slot]  = 1;
      sr_kind[slot]  = KIND_DATA;
      sr_zero[slot]  = 0;
      sr_addr[slot]  = 256 * rnd(0, 15) + 64 * ((4 - slot % 4) % 4) + 4 * rnd(0, 8);
      sr_bytes[slot] = 32;
      sr_rec[slot]   = make_rec(slot, KIND_DATA, 0, 0, sr_addr[slot], 32);
      for (int g = 0; g < 4; g++) gran_err[slot][g] = 0;
      inj_state[slot]   = INJ_NONE;
      sr_cpl_left[slot] = 0;
      live++;
      records_left--;
      n_kind[KIND_DATA]++;
      push_tlp(slot, 1, sr_addr[slot] / 4, (sr_addr[slot] + 31) / 4 - sr_addr[slot] / 4 + 1, 0,
               slot);
    end
    start_measure();
    while (halfq.size() > 0) step();
    repeat (RX_LATENCY + 8) step();
    $display(
        "tb_mkb_cplbuf: hot column %s held %0d of %0d cycles (%0.1f%%, longest %0d), queue peaked at %0d",
        how, held_cycles, phase_cycles, 100.0 * held_share(), longest_hold, phase_queue);
    check(held_cycles > 0, "hot column never raised the hold");
`ifndef MKB_NETLIST
    check(phase_queue >= HOLD_LEVEL && phase_queue <= QUEUE_DEPTH, $sformatf(
          "hot column queue peaked at %0d entries, expected %0d to %0d",
          phase_queue,
          HOLD_LEVEL,
          QUEUE_DEPTH
          ));
    if (!paced && stalls == 0 && count >= 40) begin
      check(phase_queue == QUEUE_DEPTH, $sformatf(
            "hot column burst reached %0d entries, the hold bound is %0d", phase_queue, QUEUE_DEPTH
            ));
    end
`endif
    drain({"hot column ", how});
    in_rate   = 0.0;
    stall_pct = 0;
  endtask

  // Reset the DUT in mid-traffic and restart the reference state
  task automatic reset_phase();
    knobs(30, 96, 70);
    mps_code = 1;
    ingress_fcfg[`MKB_FC_MPS] = 3'd1;
    records_left = 400;
    $display("tb_mkb_cplbuf: reset in mid-traffic");
    start_measure();
    repeat (700) step();
    @(negedge clk);
    rst_n = 1'b0;
    s_em_valid = 1'b0;
    em_taken = 0;
    s_cd_valid = 2'b00;
    s_ce_valid = 2'b00;
    s_cv_valid = 2'b00;
    halfq.delete();
    clear_rx();
    emq.delete();
    exp_cp.delete();
    exp_accept.delete();
    exp_id.delete();
    exp_line.delete();
    exp_free.delete();
    free_pool.delete();
    for (int s = 0; s < SLOTS; s++) begin
      sr_busy[s]   = 0;
      inj_state[s] = INJ_NONE;
      free_pool.push_back(s);
    end
    for (int p = 0; p < VLAT; p++) cv_valid_pipe[p] = 2'b00;
    live = 0;
    owed_lines = 0;
    for (int s = 0; s < SLOTS; s++) slot_quiet[s] = 0;
    repeat (6) begin
      @(negedge clk);
      check(!s_em_ready, "record port ready in reset");
    end
    rst_n = 1'b1;
    exp_cor = seen_cor;
    exp_uncor = seen_uncor;
    // Offer a record and lanes in the first cycle after reset
    // The beat skips the receive pipeline so that it reaches the lanes at once.
    records_left = 300;
    new_work();
    next_completion();
    accept_beat();
    if (rx_s1_valid) begin
      lanes_now   = rx_s1;
      rx_s1_valid = 0;
    end
    drive_lanes();
    if (emq.size() > 0) emq[0].ready = cycle;
    drive_em();
    drain("reset");
  endtask

  // Run until every record has left and every slot is back
  task automatic drain(input string name);
    longint start = cycle;
    while ((records_left > 0 || live > 0 || emq.size() > 0 || halfq.size() > 0 ||
            exp_cp.size() > 0 || exp_line.size() > 0 || exp_free.size() > 0 || s_em_valid) &&
           cycle - start < 100000)
      step();
    repeat (40) step();
    check(
        records_left == 0 && live == 0 && emq.size() == 0 && exp_cp.size() == 0 &&
          exp_line.size() == 0 && exp_free.size() == 0,
        $sformatf(
        "%s: not drained (records %0d live %0d queued %0d pieces %0d lines %0d frees %0d)",
        name,
        records_left,
        live,
        emq.size(),
        exp_cp.size(),
        exp_line.size(),
        exp_free.size()
        ));
    check(seen_cor == exp_cor, $sformatf("%s: ECC_COR %0d expected %0d", name, seen_cor, exp_cor));
    check(seen_uncor == exp_uncor, $sformatf(
          "%s: ECC_UNCOR %0d expected %0d", name, seen_uncor, exp_uncor));
    $display(
        "tb_mkb_cplbuf: %s done at cycle %0d, %0d records, %0d pieces, %0d lines, %0d passed, %0d failed",
        name, cycle, n_records, n_pieces, n_lines, passed, failed);
    $display("tb_mkb_cplbuf: %s held %0d of %0d cycles (%0.2f%%), deepest write queue %0d", name,
             held_cycles, phase_cycles, 100.0 * held_share(), phase_queue);
  endtask

  // One phase of random traffic
  task automatic phase(input string name, input int records, input int mps);
    mps_code = mps;
    ingress_fcfg[`MKB_FC_MPS] = 3'(mps);
    records_left = records;
    $display("tb_mkb_cplbuf: %s, %0d records, MPS %0d bytes", name, records, 128 << mps);
    start_measure();
    drain(name);
  endtask

  // Completion data at link rate, no backpressure
  task automatic rate_phase();
    longint start_cycle;
    longint start_bytes;
    longint start_dws;
    real emit_rate;
    real fill_rate;
    mps_code = 1;
    ingress_fcfg[`MKB_FC_MPS] = 3'd1;
    small_pct = 0;
    reject_pct = 0;
    idle_pct = 0;
    inj_pct = 0;
    noslot_pct = 0;
    fail_pct = 0;
    ones_pct = 0;
    zero_pct = 0;
    poison_pct = 0;
    cut_pct = 0;
    whole_pct = 100;
    cp_ready_pct = 100;
    pl_ready_pct = 100;
    max_live = 128;
    records_left = 1200;
    start_measure();
    repeat (300) step();
    start_cycle = cycle;
    start_bytes = pl_bytes;
    start_dws   = cd_dws;
    repeat (2000) step();
    emit_rate = real'(pl_bytes - start_bytes) / real'(cycle - start_cycle);
    fill_rate = 4.0 * real'(cd_dws - start_dws) / real'(cycle - start_cycle);
    $display("tb_mkb_cplbuf: rate phase wrote %0.1f and emitted %0.1f bytes per cycle", fill_rate,
             emit_rate);
    check(fill_rate >= 78.75 && emit_rate >= 78.75, $sformatf(
          "completion data below link rate (write %0.1f, emit %0.1f bytes per cycle)",
          fill_rate,
          emit_rate
          ));
    drain("rate");
  endtask

  // Random traffic with the lanes paced at link rate, which must never be held
  task automatic link_phase(input string name, input int records, input int small_share,
                            input int mps);
    knobs(small_share, 128, 90);
    idle_pct = 0;
    in_rate  = LINK_RATE;
    phase(name, records, mps);
    check(held_cycles == 0, $sformatf(
          "%s: hold asserted in %0d of %0d cycles", name, held_cycles, phase_cycles));
    in_rate = 0.0;
  endtask

  // 512-byte reads with tx taking pieces at link rate behind edit and order
  // The lanes run a quarter above link rate so that the emitter never waits
  // for completions, and tx must find a piece whenever the link has room.
  task automatic read_rate_phase(input int mps);
    longint start_cycle;
    longint start_bytes;
    real used;
    knobs(0, 128, 100);
    mps_code = mps;
    ingress_fcfg[`MKB_FC_MPS] = 3'(mps);
    reject_pct = 0;
    idle_pct = 0;
    inj_pct = 0;
    noslot_pct = 0;
    fail_pct = 0;
    ones_pct = 0;
    zero_pct = 0;
    poison_pct = 0;
    cut_pct = 0;
    whole_pct = 100;
    whole_align = 256;
    in_rate = 1.25 * LINK_RATE;
    downstream = 1;
    ds_piece.delete();
    tx_lines_left = 0;
    out_credit = 0.0;
    records_left = 1200;
    $display("tb_mkb_cplbuf: 512-byte reads, MPS %0d bytes, tx at link rate", 128 << mps);
    start_measure();
    repeat (300) step();
    start_cycle = cycle;
    start_bytes = out_bytes;
    repeat (2000) step();
    used = real'(out_bytes - start_bytes) / (LINK_RATE * real'(cycle - start_cycle));
    $display("tb_mkb_cplbuf: tx used %0.1f%% of the link", 100.0 * used);
    check(used >= 0.98, $sformatf(
          "tx used only %0.1f%% of the link for 512-byte reads", 100.0 * used));
    drain("512-byte reads");
    downstream = 0;
    whole_align = 128;
    in_rate = 0.0;
  endtask


  // Records that drop their slot right after its last completion, behind a full write queue
  // Filler sub-requests put the first of their two completions into column 0 and issue no record
  // yet, so the column's queue is long when each dropped slot's only completion arrives, and its
  // record can be taken well before its write lands. The first completion of a filler is 13 DWs,
  // so it fits one half with its header and two of them reach the column in each beat.
  task automatic drop_burst_phase(input int fillers, input int count);
    int picked[$];
    int drops;
    knobs(0, 0, 100);
    reject_pct = 0;
    inj_pct = 0;
    idle_pct = 0;
    em_fast = 1;
    drops = n_drop_frees;
    records_left = fillers + count;
    $display("tb_mkb_cplbuf: %0d dropped slots behind %0d half-done sub-requests in one column",
             count, fillers);
    foreach (free_pool[i]) if (picked.size() < fillers + count) picked.push_back(free_pool[i]);
    foreach (picked[i]) begin
      int slot = picked[i];
      int gran = (4 - slot % 4) % 4;
      bit drop = i >= fillers;
      foreach (free_pool[j]) begin
        if (free_pool[j] == slot) begin
          free_pool.delete(j);
          break;
        end
      end
      sr_busy[slot]  = 1;
      sr_kind[slot]  = drop ? KIND_DROP : KIND_DATA;
      sr_zero[slot]  = 0;
      sr_addr[slot]  = 256 * rnd(0, 14) + 64 * gran + (drop ? 4 * rnd(0, 8) : 12);
      sr_bytes[slot] = drop ? 32 : 116;
      sr_rec[slot]   = make_rec(slot, sr_kind[slot], 0, 0, sr_addr[slot], sr_bytes[slot]);
      for (int g = 0; g < 4; g++) gran_err[slot][g] = 0;
      inj_state[slot] = INJ_NONE;
      live++;
      records_left--;
      n_kind[sr_kind[slot]]++;
      sr_cpl_first[slot].delete();
      sr_cpl_count[slot].delete();
      if (drop) begin
        sr_cpl_left[slot] = 0;
        push_tlp(slot, 1, sr_addr[slot] / 4, (sr_addr[slot] + 31) / 4 - sr_addr[slot] / 4 + 1, 0,
                 slot);
      end else begin
        sr_cpl_first[slot].push_back(sr_addr[slot] / 4 + 13);
        sr_cpl_count[slot].push_back(16);
        sr_cpl_left[slot] = 1;
        push_tlp(slot, 1, sr_addr[slot] / 4, 13, 0, -1);
      end
    end
    start_measure();
    while (halfq.size() > 0) step();
    drain("dropped slots");
    $display("tb_mkb_cplbuf: %0d dropped slots freed, deepest write queue %0d",
             n_drop_frees - drops, phase_queue);
    check(n_drop_frees - drops == count, "every dropped slot freed once");
`ifndef MKB_NETLIST
    check(phase_queue >= HOLD_LEVEL, "write queue filled ahead of the dropped slots");
`endif
    em_fast = 0;
  endtask

  // Take the ingress side down while pieces are being cut and emitted
  // The consumer takes lines only for released pieces, as tx does.
  task automatic link_down_phase(input int downs);
    int count;
    knobs(30, 96, 70);
    inj_pct = 0;
    tx_like = 1;
    mps_code = rnd(0, 2);
    ingress_fcfg[`MKB_FC_MPS] = 3'(mps_code);
    records_left = 400 * downs;
    count = n_downs;
    $display("tb_mkb_cplbuf: ingress link down %0d times in mid-traffic, MPS %0d bytes", downs,
             128 << mps_code);
    start_measure();
    for (int k = 0; k < downs; k++) begin
      repeat (rnd(20, 250)) step();
      ingress_down = 1'b1;
      repeat (rnd(1, 6)) step();
      ingress_down = 1'b0;
    end
    records_left = 0;
    drain("link down");
    $display(
        "tb_mkb_cplbuf: %0d downs withdrew %0d pieces and %0d lines, kept %0d released lines, %0d records taken while down",
        n_downs - count, n_down_pieces, n_down_lines, n_down_kept, n_down_records);
    check(n_downs - count == downs, "every link down seen");
    check(n_down_pieces > downs && n_down_lines > 0 && n_down_kept > 0 && n_down_records > 0,
          "link down met queued pieces, released lines and new records");
    tx_like = 0;
  endtask

  // Stall edit until the record store is full, then take every record at once
  // At MPS 128 every piece has at most one line, so the line queue cannot fill first, and the
  // store fills to its 8 records. Edit then takes one record per cycle. A record written while
  // they drain takes its RAM bank first and can delay one read by a cycle, so the 8 records
  // must leave within 8 cycles and one more per record written meanwhile.
  localparam int STORED_RECORDS = 8;

  // Count a record written into the store, or assume one per cycle on a netlist
  function automatic int record_written();
`ifdef MKB_NETLIST
    return 1;
`else
    return int'(dut.push_valid && !ingress_down);
`endif
  endfunction

  task automatic record_stall_phase(input int stalls);
    int checked;
    int taken;
    int cycles;
    int writes;
    knobs(60, 128, 100);
    inj_pct = 0;
    mps_code = 0;
    ingress_fcfg[`MKB_FC_MPS] = 3'd0;
    records_left = 1000000;
    checked = 0;
    $display("tb_mkb_cplbuf: edit stalled %0d times until the record store is full", stalls);
    start_measure();
    for (int k = 0; k < stalls; k++) begin
      cp_ready_pct = 100;
      repeat (rnd(20, 120)) step();
      cp_ready_pct = 0;
      repeat (64) step();
      if (exp_cp.size() < STORED_RECORDS + 4) continue;
      cp_ready_pct = 100;
      taken  = 0;
      cycles = 0;
      writes = 0;
      while (taken < STORED_RECORDS && cycles < 4 * STORED_RECORDS) begin
        step();
        cycles++;
        if (m_cp_valid) taken++;
        writes += record_written();
      end
      check(taken == STORED_RECORDS && cycles <= STORED_RECORDS + writes, $sformatf(
            "stall %0d: %0d stored records took %0d cycles with %0d records written", k, taken,
            cycles, writes));
      checked++;
    end
    records_left = 0;
    drain("record stalls");
    $display("tb_mkb_cplbuf: %0d of %0d stalls filled the record store", checked, stalls);
    check(checked >= stalls / 2, "too few stalls filled the record store");
  endtask

  // Reset the traffic knobs between phases
  task automatic knobs(input int small_share, input int live_max, input int ready);
    small_pct = small_share;
    cut_pct = small_share > 50 ? 90 : 45;
    max_live = live_max;
    reject_pct = 8;
    poison_pct = 8;
    inj_pct = 20;
    idle_pct = 10;
    noslot_pct = 5;
    fail_pct = 5;
    ones_pct = 5;
    drop_pct = 5;
    zero_pct = 4;
    cp_ready_pct = ready;
    pl_ready_pct = ready;
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mkb_cplbuf: seed %0d", seed);
    for (int s = 0; s < SLOTS; s++) begin
      sr_busy[s]   = 0;
      inj_state[s] = INJ_NONE;
      free_pool.push_back(s);
      for (int g = 0; g < 4; g++) begin
        gran_poison[s][g] = 0;
        gran_err[s][g] = 0;
      end
    end
    for (int k = 0; k < 4; k++) n_kind[k] = 0;
    for (int p = 0; p < VLAT; p++) begin
      cv_valid_pipe[p]  = 2'b00;
      cv_accept_pipe[p] = 2'b00;
      cv_slot_pipe[p]   = '0;
      cv_offset_pipe[p] = '0;
      cv_poison_pipe[p] = 2'b00;
    end
    ingress_fcfg = '0;
    ingress_down = 1'b0;
    clear_rx();
    s_cd_valid = 2'b00;
    s_cd_first = '0;
    s_cd_last = '0;
    s_cd_data = '0;
    s_ce_valid = 2'b00;
    s_cv_valid = 2'b00;
    s_cv_accept = 2'b00;
    s_cv_slot = '0;
    s_cv_offset = '0;
    s_cv_poison = 2'b00;
    s_em_valid = 1'b0;
    s_em_rec = '0;
    m_cp_ready = 1'b0;
    m_pl_ready = 1'b0;
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    knobs(30, 64, 70);
    phase("mixed traffic", 600, rnd(0, 2));
    knobs(80, 200, 60);
    phase("small completions", 800, rnd(0, 2));
    knobs(10, 48, 30);
    phase("heavy backpressure", 400, rnd(0, 2));
    knobs(30, 128, 90);
    phase("MPS 128", 500, 0);
    knobs(30, 128, 90);
    phase("MPS 512", 500, 2);
    link_phase("link rate", 600, 30, 1);
    link_phase("small completions at link rate", 800, 80, rnd(0, 2));
    hot_column_phase(14, 0, 0);
    hot_column_phase(200, 0, 0);
    hot_column_phase(200, 0, 20);
    hot_column_phase(200, 1, 0);
    drop_burst_phase(24, 16);
    record_stall_phase(20);
`ifndef MKB_NETLIST
    record_error_phase(600, rnd(0, 2));
`endif
    link_down_phase(30);
    reset_phase();
    rate_phase();
    read_rate_phase(2);
    read_rate_phase(0);

    $display(
        "tb_mkb_cplbuf: %0d completions (%0d rejected), records DATA %0d FAIL %0d ONES %0d, %0d wrapping",
        n_cpl, n_rejected, n_kind[KIND_DATA], n_kind[KIND_FAIL], n_kind[KIND_ONES], n_wrap);
    $display(
        "tb_mkb_cplbuf: injected %0d single and %0d double errors (%0d at write, %0d later), %0d poisoned pieces",
        n_inj_single, n_inj_double, n_inj_write, n_inj_read, n_poison_pieces);
    $display("tb_mkb_cplbuf: deepest column write queue %0d entries", max_queue);
    $display(
        "tb_mkb_cplbuf: shortest time from record accepted to its first piece taken %0d cycles",
        min_latency);
    $display("tb_mkb_cplbuf: %0d DROP records freed their slots, writes checked in %0d cycles",
             n_kind[KIND_DROP], n_quiet_checks);
    check(n_kind[KIND_DROP] > 50, "too few DROP records");
`ifndef MKB_NETLIST
    check(n_inj_write > 5 && n_inj_read > 5, "too few injections at write and read time");
`endif
    check(n_poison_pieces > 5 && n_wrap > 5 && n_rejected > 5,
          "too few poisoned, wrapping or rejected cases");
    $display("tb_mkb_cplbuf: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
