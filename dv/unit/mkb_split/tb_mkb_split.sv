// Markab-NTB request splitter testbench

`timescale 1ns / 1ps
`include "mkb_defs.vh"

module tb_mkb_split;

  `include "read_model.svh"

  localparam WATCHDOG = 1500000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT ports
  logic                       peer_usable;
  logic                       ingress_down;
  logic [   `MKB_STAMP_W-1:0] timeout_ticks;
  logic [                5:0] read_count;
  logic [    `MKB_FCFG_W-1:0] egress_fcfg;
  logic                       s_slot_valid;
  logic [ `MKB_PB_SLOT_W-1:0] s_slot_idx;
  logic [      `MKB_PD_W-1:0] s_slot_desc;
  logic [ `MKB_PB_UNIT_W-1:0] s_slot_unit;
  logic [     `MKB_END_W-1:0] s_slot_end;
  logic                       s_slot_pop;
  logic                       m_disc_valid;
  logic [ `MKB_PB_SLOT_W-1:0] m_disc_slot;
  logic                       m_pi_valid;
  logic                       m_pi_ready;
  logic [      `MKB_PI_W-1:0] m_pi_rec;
  logic                       s_rr_valid;
  logic [      `MKB_RR_W-1:0] s_rr_rec;
  logic                       m_npret_valid;
  logic [                8:0] tag_free_count;
  logic                       m_alloc_valid;
  logic                       m_alloc_ready;
  logic [      `MKB_TA_W-1:0] m_alloc_rec;
  logic [     `MKB_TAG_W-1:0] m_alloc_tag;
  logic [   `MKB_STAMP_W-1:0] now_stamp;
  logic                       m_ri_valid;
  logic                       m_ri_ready;
  logic [      `MKB_RI_W-1:0] m_ri_rec;
  logic [     `MKB_EVT_N-1:0] m_evt;
  logic                       m_log_valid;
  logic [`MKB_LOG_CODE_W-1:0] m_log_code;
  logic [     `MKB_HDR_W-1:0] m_log_hdr;

  mkb_split dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .peer_usable (peer_usable),
      .ingress_down(ingress_down),
      .timeout_ticks(timeout_ticks),
      .read_count  (read_count),
      .egress_fcfg (egress_fcfg),
      .s_slot_valid(s_slot_valid),
      .s_slot_idx  (s_slot_idx),
      .s_slot_desc (s_slot_desc),
      .s_slot_unit (s_slot_unit),
      .s_slot_end  (s_slot_end),
      .s_slot_pop  (s_slot_pop),
      .m_disc_valid(m_disc_valid),
      .m_disc_slot (m_disc_slot),
      .m_pi_valid  (m_pi_valid),
      .m_pi_ready  (m_pi_ready),
      .m_pi_rec    (m_pi_rec),
      .s_rr_valid    (s_rr_valid),
      .s_rr_rec      (s_rr_rec),
      .m_npret_valid (m_npret_valid),
      .tag_free_count(tag_free_count),
      .m_alloc_valid (m_alloc_valid),
      .m_alloc_ready (m_alloc_ready),
      .m_alloc_rec   (m_alloc_rec),
      .m_alloc_tag   (m_alloc_tag),
      .now_stamp     (now_stamp),
      .m_ri_valid    (m_ri_valid),
      .m_ri_ready    (m_ri_ready),
      .m_ri_rec      (m_ri_rec),
      .m_evt       (m_evt),
      .m_log_valid (m_log_valid),
      .m_log_code  (m_log_code),
      .m_log_hdr   (m_log_hdr)
  );

  // Check counters
  int pass_count = 0;
  int fail_count = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      if (fail_count <= 30) $display("FAIL cycle %0d: %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_split: %0d passed, %0d failed", pass_count, fail_count);
        $finish;
      end
    end
  endtask

  int unsigned seed;

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Offered records
  typedef struct {
    int slot;
    logic [`MKB_PD_W-1:0] desc;
    int unit;
    int status;
    int reveal;  // cycle the end becomes visible
    int offered;  // first cycle offered
    bit taken;  // taken before its end, slot still held
    int kind;  // what a record taken before its end waits for
  } rec_t;

  // Kinds of record taken before its end
  localparam int KIND_GO = 0;  // single-piece write, popped in the next cycle
  localparam int KIND_HOLD = 1;  // poisoned single-piece write, popped at its end
  localparam int KIND_WAIT = 2;  // anything else, decided and popped at its end

  rec_t records[$];
  int next_slot = 0;

  // Expected outputs
  logic [`MKB_PI_W-1:0] exp_items[$];
  int exp_item_first[$];
  int exp_disc[$];
  logic [`MKB_EVT_N-1:0] exp_evt_mask[$];
  int exp_evt_code[$];
  logic [`MKB_HDR_W-1:0] exp_log_hdr[$];

  // Traffic controls
  int ready_pct = 80;
  int usable_pct = 97;
  int parity_pct = 5;
  int single_only = 0;
  int fixed_mps = -1;
  int poison_pct = 0;
  bit poison_late = 0;
  bit early_ends = 0;
  int saved_ready_pct;
  int saved_poison_pct;
  logic [2:0] saved_mps;

  // Counts for the report
  int n_records = 0;
  int n_pieces = 0;
  int n_discards = 0;
  int n_parity = 0;
  int n_cut = 0;
  int n_silent = 0;
  int n_silent_seen = 0;
  int n_poisoned = 0;
  int n_poisoned_seen = 0;
  int n_held = 0;
  int n_go = 0;
  int n_wait = 0;
  int worst_latency = 0;

  // Build a random posted record
  task automatic make_record();
    rec_t r;
    logic [127:0] hdr;
    logic [61:0] addr;
    logic [3:0] hpar;
    logic [1:0] apar;
    logic [1:0] dec;
    logic [3:0] reason;
    int len;
    int room;
    hdr = {$urandom, $urandom, $urandom, $urandom};
    len = chance(10) ? rnd(1, 2) : (chance(10) ? rnd(129, 1024) : rnd(1, 128));
    if (single_only) len = rnd(1, 8);
    addr = {$urandom, $urandom};
    room = 1024 - int'(addr[9:0]);
    if (len > room) addr[9:0] = 10'(1024 - len);
    if (single_only) addr[4:0] = 5'd0;
    hdr[`MKB_H_FMT] = chance(50) ? `MKB_FMT_3DW_D : `MKB_FMT_4DW_D;
    hdr[`MKB_H_TYPE] = `MKB_TYPE_MEM;
    hdr[`MKB_H_LEN] = 10'(len);
    hdr[`MKB_H_FBE] = 4'(rnd(1, 15));
    hdr[`MKB_H_LBE] = (len == 1) ? 4'h0 : 4'(rnd(1, 15));
    hdr[`MKB_H_EP] = chance(poison_pct);
    hpar = {^hdr[127:96], ^hdr[95:64], ^hdr[63:32], ^hdr[31:0]};
    apar = {^addr[61:30], ^addr[29:0]};
    if (chance(parity_pct)) begin
      case (rnd(
          0, 3
      ))
        0: hpar[0] = ~hpar[0];
        1: hpar[1] = ~hpar[1];
        2: apar[0] = ~apar[0];
        default: apar[1] = ~apar[1];
      endcase
    end
    case (rnd(
        0, 9
    ))
      0: dec = `MKB_DEC_DISCARD;
      1: dec = `MKB_DEC_LOCAL;
      default: dec = `MKB_DEC_FORWARD;
    endcase
    if (single_only) dec = `MKB_DEC_FORWARD;
    case (rnd(
        0, 2
    ))
      0: reason = 4'(`MKB_EVT_UR);
      1: reason = 4'(`MKB_EVT_CA);
      default: reason = 4'(`MKB_EVT_MSG_DROPPED);
    endcase
    r.desc = '0;
    r.desc[`MKB_PD_HDR] = hdr;
    r.desc[`MKB_PD_HPAR] = hpar;
    r.desc[`MKB_PD_ADDR] = addr;
    r.desc[`MKB_PD_APAR] = apar;
    r.desc[`MKB_PD_DEC] = dec;
    if (dec == `MKB_DEC_DISCARD) r.desc[`MKB_PD_REASON] = reason;
    else if (dec == `MKB_DEC_FORWARD && hdr[`MKB_H_EP])
      r.desc[`MKB_PD_REASON] = 4'(`MKB_EVT_RX_POISONED);
    else r.desc[`MKB_PD_REASON] = 4'd0;
    r.slot = next_slot;
    next_slot = (next_slot + 1) % 64;
    r.unit = rnd(0, 1023);
    case (rnd(
        0, 9
    ))
      0: r.status = `MKB_END_NULL;
      1: r.status = `MKB_END_MALF;
      default: r.status = `MKB_END_OK;
    endcase
    if (single_only && !poison_late) r.status = `MKB_END_OK;
    r.reveal = chance(40) ? 0 : cycle + rnd(0, 30);
    // Poisoned cut-through writes are checked in their own phase
    if (hdr[`MKB_H_EP] && !poison_late) r.reveal = 0;
    if (poison_late) r.reveal = cycle + rnd(3, 25);
    if (early_ends) r.reveal = cycle + rnd(1, 12);
    r.offered = -1;
    r.taken   = 0;
    r.kind    = KIND_WAIT;
    records.push_back(r);
    n_records++;
  endtask

  // Sort a record taken before its end
  // Only a forwarded write that leaves as one piece may go before its end, and a poisoned one
  // is counted only once its end is known good.
  function automatic int early_kind(input rec_t r, input bit usable, input int mps);
    logic [127:0] hdr;
    logic [61:0] addr;
    bit par_err;
    int len;
    int mps_dw;
    hdr = r.desc[`MKB_PD_HDR];
    addr = r.desc[`MKB_PD_ADDR];
    len = (hdr[`MKB_H_LEN] == 0) ? 1024 : int'(hdr[`MKB_H_LEN]);
    mps_dw = 32 << mps;
    par_err = (^hdr[31:0] != r.desc[`MKB_PD_HPAR][0]) || (^hdr[63:32] != r.desc[`MKB_PD_HPAR][1]) ||
        (^addr[61:30] != r.desc[`MKB_PD_APAR][1]) || (^addr[29:0] != r.desc[`MKB_PD_APAR][0]);
    if (r.desc[`MKB_PD_DEC] != `MKB_DEC_FORWARD || par_err || !usable) return KIND_WAIT;
    if (int'(addr[9:0]) % mps_dw + len > mps_dw) return KIND_WAIT;
    if (r.desc[`MKB_PD_REASON] == `MKB_EVT_RX_POISONED) return KIND_HOLD;
    return KIND_GO;
  endfunction

  // Cut a taken record with the rules of the specification
  task automatic model_take(input rec_t r, input int end_now, input bit usable, input int mps);
    logic [127:0] hdr;
    logic [3:0] hpar;
    logic [61:0] addr;
    logic [1:0] apar;
    logic [1:0] dec;
    bit par_err;
    bit forward;
    int len;
    int mps_dw;
    int rem;
    int pieces;
    int offset;
    logic [61:0] piece_addr;
    logic [11:0] rdw;
    bit first;
    hdr = r.desc[`MKB_PD_HDR];
    hpar = r.desc[`MKB_PD_HPAR];
    addr = r.desc[`MKB_PD_ADDR];
    apar = r.desc[`MKB_PD_APAR];
    dec = r.desc[`MKB_PD_DEC];
    len = (hdr[`MKB_H_LEN] == 0) ? 1024 : int'(hdr[`MKB_H_LEN]);
    mps_dw = 32 << mps;
    par_err = (^hdr[31:0] != hpar[0]) || (^hdr[63:32] != hpar[1]) || (^addr[61:30] != apar[1]) ||
        (^addr[29:0] != apar[0]);
    forward = dec == `MKB_DEC_FORWARD && usable && !par_err;
    pieces = (int'(addr[9:0]) % mps_dw + len + mps_dw - 1) / mps_dw;
    if (!forward || pieces > 1) begin
      check(end_now != `MKB_END_PENDING, "record taken before its end while the end is needed");
    end

    // Forwarded pieces
    if (forward && !(end_now == `MKB_END_NULL || end_now == `MKB_END_MALF)) begin
      rem = len;
      piece_addr = addr;
      rdw = 12'(r.unit * 4);
      first = 1;
      if (end_now == `MKB_END_PENDING) n_cut++;
      if (r.desc[`MKB_PD_REASON] == `MKB_EVT_RX_POISONED && end_now == `MKB_END_OK) begin
        logic [`MKB_EVT_N-1:0] mask;
        mask = '0;
        mask[`MKB_EVT_RX_POISONED] = 1'b1;
        exp_evt_mask.push_back(mask);
        exp_evt_code.push_back(-1);
        n_poisoned++;
      end
      while (rem > 0) begin
        logic [`MKB_PI_W-1:0] item;
        int plen;
        bit last;
        logic [3:0] fbe;
        logic [3:0] lbe;
        offset = int'(piece_addr[9:0]) % mps_dw;
        plen = (rem < mps_dw - offset) ? rem : mps_dw - offset;
        last = plen == rem;
        fbe = first ? hdr[`MKB_H_FBE] : 4'hF;
        lbe = last ? hdr[`MKB_H_LBE] : 4'hF;
        if (plen == 1) begin
          fbe = first ? hdr[`MKB_H_FBE] : (last ? hdr[`MKB_H_LBE] : 4'hF);
          lbe = 4'h0;
        end
        item = '0;
        item[`MKB_PI_HDR] = hdr;
        item[`MKB_PI_HPAR] = hpar;
        item[`MKB_PI_EADDR] = piece_addr;
        item[`MKB_PI_ELEN] = 10'(plen);
        item[`MKB_PI_EFBE] = fbe;
        item[`MKB_PI_ELBE] = lbe;
        item[`MKB_PI_EPAR] = {^{10'(plen), fbe, lbe}, ^piece_addr[61:30], ^piece_addr[29:0]};
        item[`MKB_PI_KIND] = `MKB_KIND_TLP;
        item[`MKB_PI_RCNT] = last ? 7'd1 : 7'd0;
        item[`MKB_PI_SLOT] = 6'(r.slot);
        item[`MKB_PI_LAST] = last;
        item[`MKB_PI_CUT] = end_now == `MKB_END_PENDING;
        item[`MKB_PI_RDW] = rdw;
        exp_items.push_back(item);
        exp_item_first.push_back(first ? r.offered : -1);
        n_pieces++;
        piece_addr[9:0] = piece_addr[9:0] + 10'(plen);
        rdw = rdw + 12'(plen);
        rem -= plen;
        first = 0;
      end
      return;
    end

    // Discarded or local: release, retire, and an event when the end is good
    begin
      logic [`MKB_PI_W-1:0] item;
      item = '0;
      item[`MKB_PI_KIND] = `MKB_KIND_RETIRE;
      item[`MKB_PI_RCNT] = 7'd1;
      item[`MKB_PI_SLOT] = 6'(r.slot);
      exp_items.push_back(item);
      exp_item_first.push_back(-1);
      exp_disc.push_back(r.slot);
      n_discards++;
      if (end_now == `MKB_END_OK && dec != `MKB_DEC_LOCAL) begin
        logic [`MKB_EVT_N-1:0] mask;
        if (dec == `MKB_DEC_FORWARD && par_err) begin
          exp_evt_code.push_back(`MKB_EVT_HDR_PARITY);
          n_parity++;
        end else if (dec == `MKB_DEC_FORWARD) begin
          exp_evt_code.push_back(`MKB_EVT_PEER_DROP);
        end else begin
          exp_evt_code.push_back(int'(r.desc[`MKB_PD_REASON]));
        end
        // A poisoned write dropped for the peer also counts as received poisoned
        mask = '0;
        mask[exp_evt_code[$]] = 1'b1;
        if (dec == `MKB_DEC_FORWARD && !par_err &&
            r.desc[`MKB_PD_REASON] == `MKB_EVT_RX_POISONED) begin
          mask[`MKB_EVT_RX_POISONED] = 1'b1;
          n_poisoned++;
        end
        exp_evt_mask.push_back(mask);
        // Vendor_Defined Type 1 drops are counted without a log entry
        if (exp_evt_code[$] == `MKB_EVT_MSG_DROPPED) n_silent++;
        else exp_log_hdr.push_back(hdr);
      end
    end
  endtask

  // Offer the head record
  task automatic drive_offer();
    s_slot_valid = 1'b0;
    s_slot_idx   = '0;
    s_slot_desc  = '0;
    s_slot_unit  = '0;
    s_slot_end   = `MKB_END_PENDING;
    if (records.size() == 0) return;
    s_slot_valid = 1'b1;
    if (records[0].offered < 0) records[0].offered = cycle;
    s_slot_idx  = 6'(records[0].slot);
    s_slot_desc = records[0].desc;
    s_slot_unit = 10'(records[0].unit);
    s_slot_end  = (cycle >= records[0].reveal) ? 2'(records[0].status) : `MKB_END_PENDING;
  endtask

  // Check the outputs of the previous edge. An item moved at that edge if it
  // was valid and ready in the cycle before.
  logic pi_valid_prev = 1'b0;
  logic pi_ready_prev = 1'b0;
  logic [`MKB_PI_W-1:0] pi_rec_prev;
  int pieces_taken = 0;

  task automatic check_outputs();
    logic [`MKB_EVT_N-1:0] evt;
    if (pi_valid_prev && pi_ready_prev) begin
      if (exp_items.size() == 0) begin
        check(0, "posted item with nothing expected");
      end else begin
        logic [`MKB_PI_W-1:0] item;
        int first;
        item  = exp_items.pop_front();
        first = exp_item_first.pop_front();
        check(pi_rec_prev == item, $sformatf(
              "posted item slot %0d: got %h expected %h", item[`MKB_PI_SLOT], pi_rec_prev, item));
        pieces_taken++;
        if (first >= 0 && cycle - 1 - first > worst_latency) worst_latency = cycle - 1 - first;
      end
    end
    if (m_disc_valid) begin
      if (exp_disc.size() == 0) check(0, "release with nothing expected");
      else check(int'(m_disc_slot) == exp_disc.pop_front(), "released slot");
    end
    evt = m_evt;
    if (evt[`MKB_EVT_ECC_COR]) begin
      n_ecc_cor_seen++;
      evt[`MKB_EVT_ECC_COR] = 1'b0;
    end
    if (evt[`MKB_EVT_ECC_UNCOR]) begin
      n_ecc_uncor_seen++;
      check(evt == (1 << `MKB_EVT_ECC_UNCOR) && !m_log_valid,
            "uncorrectable read record counted alone and not logged");
      evt = '0;
    end else if (evt == (1 << `MKB_EVT_HDR_PARITY) && m_log_valid &&
        m_log_code == `MKB_EVT_HDR_PARITY && read_parity_hdr.size() > 0 &&
        m_log_hdr == read_parity_hdr[0]) begin
      void'(read_parity_hdr.pop_front());
      n_read_parity_seen++;
    end else if (evt != 0) begin
      if (exp_evt_code.size() == 0) begin
        check(0, $sformatf("event %h with nothing expected", m_evt));
      end else begin
        int code;
        logic [`MKB_EVT_N-1:0] mask;
        code = exp_evt_code.pop_front();
        mask = exp_evt_mask.pop_front();
        check(evt == mask, $sformatf("event %h expected %h", m_evt, mask));
        if (m_evt[`MKB_EVT_RX_POISONED]) n_poisoned_seen++;
        if (code < 0) begin
          check(!m_log_valid, "log entry for a poisoned write");
        end else if (code == `MKB_EVT_MSG_DROPPED) begin
          check(!m_log_valid, "log entry for a silently dropped message");
          n_silent_seen++;
        end else begin
          check(m_log_valid && int'(m_log_code) == code, "log code");
          check(m_log_hdr == exp_log_hdr.pop_front(), "log header");
        end
      end
    end else if (!m_evt[`MKB_EVT_ECC_UNCOR]) begin
      check(!m_log_valid, "log without an event");
    end
  endtask

  // Read traffic controls
  int want_reads = 0;
  int rr_pct = 50;
  int alloc_ready_pct = 80;
  int ri_ready_pct = 80;
  int read_parity_pct = 0;
  int free_pct = 30;
  int read_mrrs = 2;
  int read_shape = 0;  // 0 random, 1 to the end of the 4 KiB page, 2 one 1 KiB read, 3 read_len DW
  int read_offset = 0;
  int read_len = 1;
  int stamp_pct = 40;
  bit hold_usable = 0;

  // Bit errors in the read queue RAM
  bit flips_on = 0;
  bit flip_next = 0;
  int n_flip_kind[3];
  int n_ecc_cor_due = 0;
  int n_ecc_cor_seen = 0;
  int n_ecc_uncor_due = 0;
  int n_ecc_uncor_seen = 0;

  // Read environment state
  read_t read_pending[$];
  read_t read_model[$];
  logic [`MKB_HDR_W-1:0] read_parity_hdr[$];
  logic [`MKB_RI_W-1:0] exp_ri[$];
  read_t read_now;
  bit read_active = 0;
  int read_index = 0;
  logic [`MKB_TAG_W-1:0] read_prev_tag;
  int read_credits = 0;
  int tags_free = 256;
  int tags_held = 0;
  logic [`MKB_TAG_W-1:0] next_tag = 0;
  bit npret_due = 0;
  bit usable_since = 0;
  bit usable_prev = 1;
  bit alloc_waiting = 0;

  // Timeout and link down state
  localparam int HIST = 65536;
  logic [`MKB_STAMP_W-1:0] stamp_hist[HIST];
  int wait_hist[HIST];
  int first_seen = 0;
  int prev_done = 0;
  int down_rise = -1;
  bit down_prev = 0;
  int n_expired = 0;
  int n_down = 0;
  int n_down_discards = 0;
  int n_down_arrivals = 0;
  int n_dead_reads = 0;
  int n_cut_short = 0;
  int n_alloc_fires = 0;
  int n_count_checks = 0;
  int max_read_count = 0;

  // Counts for the report
  int n_reads = 0;
  int n_reads_bad = 0;
  int n_reads_notag = 0;
  int n_subs = 0;
  int n_npret = 0;
  int n_npret_discard = 0;
  int n_read_parity_seen = 0;
  int n_tag_waits = 0;
  int max_subs = 0;
  int n_zero = 0;

  // Bit index of one position of a stored code word, data bits first and then check bits
  function automatic int word_bit(input int word, input int index);
    int data_bits;
    data_bits = (word == QUEUE_WORDS - 1) ? QUEUE_ENTRY_W - 64 * word : 64;
    if (index < data_bits) return 64 * word + index;
    return QUEUE_ENTRY_W + 8 * word + index - data_bits;
  endfunction

  function automatic int word_size(input int word);
    return ((word == QUEUE_WORDS - 1) ? QUEUE_ENTRY_W - 64 * word : 64) + 8;
  endfunction

  // Pick the bits to flip as the record is written: one bit, two in one code word, or one in
  // each of two code words
  task automatic choose_flip(ref read_t r);
    int kind;
    int word;
    int other;
    int a;
    int b;
    kind = rnd(0, 2);
    r.flip = '0;
    word = rnd(0, QUEUE_WORDS - 1);
    a = rnd(0, word_size(word) - 1);
    r.flip[word_bit(word, a)] = 1'b1;
    if (kind == 1) begin
      b = rnd(0, word_size(word) - 2);
      if (b >= a) b++;
      r.flip[word_bit(word, b)] = 1'b1;
      r.uncor = 1;
      r.bad = 1;
    end else if (kind == 2) begin
      other = (word + rnd(1, QUEUE_WORDS - 1)) % QUEUE_WORDS;
      r.flip[word_bit(other, rnd(0, word_size(other) - 1))] = 1'b1;
    end
    n_flip_kind[kind]++;
  endtask

  // Build a random read that keeps inside its 4 KiB page
  task automatic make_read();
    read_t r;
    logic [127:0] hdr;
    logic [63:0] addr;
    logic [3:0] hpar;
    logic [1:0] apar;
    logic [3:0] fbe;
    logic [3:0] lbe;
    int len;
    int page_dw;
    hdr  = {$urandom, $urandom, $urandom, $urandom};
    addr = {$urandom, $urandom};
    addr[1:0] = 2'b00;
    if (chance(30)) addr[63:32] = 32'd0;
    if (read_shape == 1) begin
      addr[11:2] = 10'(read_offset);
      len = 1024 - read_offset;
    end else if (read_shape == 2) begin
      addr[11:2] = 10'd0;
      len = 256;
    end else if (read_shape == 3) begin
      addr[11:2] = 10'(read_offset);
      len = read_len;
    end else begin
      case (rnd(0, 5))
        0: len = 1;
        1: len = rnd(2, 4);
        2: len = rnd(1, 64);
        3: len = rnd(60, 260);
        4: len = rnd(1, 1024);
        default: len = rnd(1, 40);
      endcase
      page_dw = int'(addr[11:2]);
      if (page_dw + len > 1024) addr[11:2] = 10'(1024 - len);
    end
    legal_bes(len, addr[2] == 1'b0, fbe, lbe);
    hdr[`MKB_H_FMT] = (addr[63:32] == 0) ? `MKB_FMT_3DW : `MKB_FMT_4DW;
    hdr[`MKB_H_TYPE] = `MKB_TYPE_MEM;
    hdr[`MKB_H_LEN] = 10'(len);
    hdr[`MKB_H_FBE] = fbe;
    hdr[`MKB_H_LBE] = lbe;
    hpar = {^hdr[127:96], ^hdr[95:64], ^hdr[63:32], ^hdr[31:0]};
    apar = {^addr[63:32], ^addr[31:2]};
    r.bad = 0;
    r.uncor = 0;
    r.flip = '0;
    if (chance(read_parity_pct)) begin
      r.bad = 1;
      case (rnd(0, 3))
        0: hpar[0] = ~hpar[0];
        1: hpar[1] = ~hpar[1];
        2: apar[0] = ~apar[0];
        default: apar[1] = ~apar[1];
      endcase
    end
    r.rec = '0;
    r.rec[`MKB_RR_HDR] = hdr;
    r.rec[`MKB_RR_HPAR] = hpar;
    r.rec[`MKB_RR_ADDR] = addr[63:2];
    r.rec[`MKB_RR_APAR] = apar;
    r.rec[`MKB_RR_FENCE] = 16'($urandom);
    r.rec[`MKB_RR_FDONE] = 1'($urandom);
    r.mrrs = read_mrrs;
    model_cut(r);
    if (flip_next) begin
      choose_flip(r);
      flip_next = 0;
    end
    read_pending.push_back(r);
    n_reads++;
    if (r.bad) n_reads_bad++;
  endtask

  // Drive the read inputs for the next edge
  task automatic drive_reads();
    s_rr_valid = 1'b0;
    s_rr_rec = '0;
    if (want_reads > 0 && read_pending.size() < 2) begin
      make_read();
      want_reads--;
    end
    if (read_pending.size() > 0 && read_credits < 32 && chance(rr_pct)) begin
      s_rr_valid = 1'b1;
      s_rr_rec = read_pending[0].rec;
      read_credits++;
`ifndef MKB_NETLIST
      if (read_pending[0].flip != 0 && !ingress_down) begin
        dut.u_read.u_queue.inj_addr  = {1'b0, dut.u_read.queue_wr_reg};
        dut.u_read.u_queue.inj_mask  = read_pending[0].flip;
        dut.u_read.u_queue.inj_valid = 1'b1;
      end
`endif
    end
    if (chance(stamp_pct)) now_stamp = now_stamp + 1'b1;
    m_alloc_ready = chance(alloc_ready_pct);
    m_alloc_tag = next_tag;
    m_ri_ready = chance(ri_ready_pct);
    if (tags_held > 0 && chance(free_pct)) begin
      int n;
      n = rnd(1, (tags_held < 4) ? tags_held : 4);
      tags_held -= n;
      tags_free += n;
    end
  endtask

  // Expected read item of one sub-request
  function automatic logic [`MKB_RI_W-1:0] expect_ri(input read_t r, input sub_t s,
                                                     input logic [`MKB_TAG_W-1:0] tag);
    logic [`MKB_RI_W-1:0] ri;
    ri = '0;
    ri[`MKB_RI_HDR] = r.rec[`MKB_RR_HDR];
    ri[`MKB_RI_HPAR] = r.rec[`MKB_RR_HPAR];
    ri[`MKB_RI_EADDR] = s.addr;
    ri[`MKB_RI_ELEN] = 10'(s.len);
    ri[`MKB_RI_EFBE] = s.fbe;
    ri[`MKB_RI_ELBE] = s.lbe;
    ri[`MKB_RI_EPAR] = {^{10'(s.len), s.fbe, s.lbe}, ^s.addr[61:30], ^s.addr[29:0]};
    ri[`MKB_RI_TAG] = tag;
    ri[`MKB_RI_FENCE] = r.rec[`MKB_RR_FENCE];
    ri[`MKB_RI_FDONE] = r.rec[`MKB_RR_FDONE];
    return ri;
  endfunction

  // A read is expired once more than timeout_ticks ticks have passed since its stamp
  function automatic bit expired_at(input int at, input logic [`MKB_STAMP_W-1:0] stamp);
    logic [`MKB_STAMP_W-1:0] age;
    age = stamp_hist[at%HIST] - stamp;
    return age > timeout_ticks;
  endfunction

  // Check the expired flag of a read's first record
  // The read launched no earlier than the cycle its predecessor closed and two cycles after its
  // entry, and no later than the cycle before its record showed. The flag is taken from the
  // stamp age of the cycle before the launch, so it must be set when the read had expired by the
  // earliest such cycle and clear when it had not expired by the latest.
  task automatic check_expiry(input logic [`MKB_TA_W-1:0] rec);
    int earliest;
    bit surely;
    bit maybe;
    earliest = (prev_done > read_now.entry + 2) ? prev_done : read_now.entry + 2;
    surely = expired_at(earliest - 1, read_now.stamp);
    maybe = expired_at(first_seen - 2, read_now.stamp);
    if (rec[`MKB_TA_EXPIRED]) begin
      check(maybe && rec[`MKB_TA_NOTAG], $sformatf(
            "read stamped %0h flagged expired, age %0d at the latest launch, timeout %0d",
            read_now.stamp, `MKB_STAMP_W'(stamp_hist[(first_seen-2)%HIST] - read_now.stamp),
            timeout_ticks));
      n_expired++;
    end else begin
      check(!surely, $sformatf(
            "read stamped %0h not flagged expired, age %0d at the earliest launch, timeout %0d",
            read_now.stamp, `MKB_STAMP_W'(stamp_hist[(earliest-1)%HIST] - read_now.stamp), timeout_ticks));
    end
  endtask

  // Owe the NPH credit of a read that has made its last allocation
  task automatic read_closed();
    prev_done = cycle;
    npret_due = 1;
  endtask

  // Check one allocation record against the model
  task automatic check_alloc(input logic [`MKB_TA_W-1:0] rec, input logic [`MKB_TAG_W-1:0] tag);
    logic [127:0] hdr;
    sub_t s;
    if (!read_active) begin
      while (read_model.size() > 0 && read_model[0].bad) void'(read_model.pop_front());
      if (read_model.size() == 0) begin
        check(0, "allocation with no read expected");
        return;
      end
      read_now = read_model.pop_front();
      read_active = 1;
      read_index = 0;
    end
    hdr = read_now.rec[`MKB_RR_HDR];
    check(rec[`MKB_TA_RID] == hdr[`MKB_H_RID], "TA_RID");
    check(rec[`MKB_TA_OTAG] == {hdr[`MKB_H_T9], hdr[`MKB_H_T8], hdr[`MKB_H_TAG]}, "TA_OTAG");
    check(rec[`MKB_TA_TC] == hdr[`MKB_H_TC], "TA_TC");
    check(rec[`MKB_TA_ATTR] == {hdr[`MKB_H_IDO], hdr[`MKB_H_RO], hdr[`MKB_H_NS]}, "TA_ATTR");
    check(rec[`MKB_TA_STAMP] == read_now.stamp, "TA_STAMP is the stamp at entry");
    check(rec[`MKB_TA_ZERO] == read_now.zero, "TA_ZERO");
    if (read_index == 0) check_expiry(rec);
    if (rec[`MKB_TA_NOTAG]) begin
      check(read_index == 0, "NOTAG in the middle of a read");
      check(rec[`MKB_TA_FADDR] == read_now.faddr, "NOTAG FADDR");
      check(int'(rec[`MKB_TA_SBYTES]) == read_now.total, $sformatf(
            "NOTAG SBYTES %0d expected %0d", rec[`MKB_TA_SBYTES], read_now.total));
      check(int'(rec[`MKB_TA_BCREM]) == read_now.total % 4096, "NOTAG BCREM");
      check(rec[`MKB_TA_FIRST] && rec[`MKB_TA_LAST], "NOTAG is first and last");
      n_reads_notag++;
      read_active = 0;
      read_closed();
      return;
    end
    if (read_index >= read_now.subs.size()) begin
      check(0, "more sub-requests than the cut");
      read_active = 0;
      return;
    end
    s = read_now.subs[read_index];
    if (read_index == 0) begin
      if (tags_free < read_now.subs.size()) begin
        check(0, $sformatf("read of %0d sub-requests started with %0d free tags",
                           read_now.subs.size(), tags_free));
      end
      if (read_now.subs.size() > max_subs) max_subs = read_now.subs.size();
    end
    check(rec[`MKB_TA_FADDR] == s.faddr, $sformatf(
          "TA_FADDR %h expected %h (sub %0d)", rec[`MKB_TA_FADDR], s.faddr, read_index));
    check(int'(rec[`MKB_TA_SBYTES]) == s.bytes, $sformatf(
          "TA_SBYTES %0d expected %0d (sub %0d of %0d, len %0d)", rec[`MKB_TA_SBYTES], s.bytes,
          read_index, read_now.subs.size(), s.len));
    check(int'(rec[`MKB_TA_BCREM]) == s.bcrem, $sformatf(
          "TA_BCREM %0d expected %0d (sub %0d)", rec[`MKB_TA_BCREM], s.bcrem, read_index));
    check(rec[`MKB_TA_FIRST] == s.first && rec[`MKB_TA_LAST] == s.last, "TA_FIRST and TA_LAST");
    if (read_index > 0) check(rec[`MKB_TA_PREV] == read_prev_tag, "TA_PREV is the previous tag");
    exp_ri.push_back(expect_ri(read_now, s, tag));
    read_prev_tag = tag;
    tags_free--;
    tags_held++;
    n_subs++;
    read_index++;
    if (read_now.zero) n_zero++;
    if (s.last) begin
      check(read_index == read_now.subs.size(), "last flag on the last sub-request");
      read_active = 0;
      read_closed();
    end
  endtask

  // Watch the read ports at every edge
  always @(posedge clk) begin
    if (rst_n) begin
      bit done_now;
      done_now = 0;

      stamp_hist[cycle%HIST] = now_stamp;

      // Queue entry and stamp
      if (s_rr_valid) begin
        read_t r;
        r = read_pending.pop_front();
        r.stamp = now_stamp;
        r.entry = cycle;
        if (ingress_down) begin
          read_credits--;
          n_down_arrivals++;
        end else begin
          read_model.push_back(r);
          if (r.uncor) n_ecc_uncor_due++;
          else if (r.bad) read_parity_hdr.push_back(r.rec[`MKB_RR_HDR]);
          if (r.flip != 0 && !r.uncor) n_ecc_cor_due++;
        end
      end

      // Reads waiting for tags in the cycle before this edge
      // The model keeps a read until its first allocation, and the splitter stops counting it
      // when it starts, so the model may count one more.
      if (read_count > max_read_count) max_read_count = read_count;
      check(read_count <= 6'd32, $sformatf("read count %0d above 32", read_count));
      if (down_rise >= 0 && cycle == down_rise + 1) begin
        check(read_count == 6'd0, $sformatf("read count %0d in the cycle after link down",
                                            read_count));
      end
      if (read_parity_pct == 0 && read_parity_hdr.size() == 0 && !flips_on && cycle >= 1) begin
        int was;
        was = wait_hist[(cycle-1)%HIST];
        check(int'(read_count) <= was && int'(read_count) + 1 >= was, $sformatf(
              "read count %0d with %0d reads waiting a cycle before", read_count, was));
        n_count_checks++;
      end

      // NPH returns: one cycle after the last allocation, or for a discarded read
      if (m_npret_valid) begin
        n_npret++;
        read_credits--;
        if (!npret_due) n_npret_discard++;
      end else if (npret_due) begin
        check(0, "NPH credit not returned after the last allocation");
      end
      npret_due = 0;

      // Peer state when a new read shows its first record
      if (m_alloc_valid && !alloc_waiting && !read_active) begin
        first_seen = cycle;
        if (m_alloc_rec[`MKB_TA_NOTAG] && !m_alloc_rec[`MKB_TA_EXPIRED]) begin
          check(!usable_prev, "NOTAG record for a usable peer");
        end else if (!m_alloc_rec[`MKB_TA_NOTAG]) begin
          check(usable_since, "tagged read started while the peer was not usable");
        end
      end
      if (!m_alloc_valid && !read_active && read_model.size() > 0 && !read_model[0].bad &&
          read_model[0].subs.size() > tags_free)
        n_tag_waits++;

      // Tag handshakes
      if (m_alloc_valid && m_alloc_ready) begin
        n_alloc_fires++;
        check_alloc(m_alloc_rec, m_alloc_tag);
        next_tag = next_tag + 8'd37;
        done_now = !read_active;
      end
      alloc_waiting = m_alloc_valid && !m_alloc_ready;

      // Link down drops every read without an allocation and the credits of the rest
      if (ingress_down) begin
        if (!down_prev) begin
          down_rise = cycle;
          n_down++;
        end
        read_credits -= read_model.size();
        n_down_discards += read_model.size();
        read_model.delete();
        if (npret_due) begin
          npret_due = 0;
          read_credits--;
          n_dead_reads++;
        end
        // A read in mid-chain is dropped too, with the allocation of this cycle as its last
        if (read_active) begin
          read_active = 0;
          read_credits--;
          n_dead_reads++;
          n_cut_short++;
        end
      end
      down_prev = ingress_down;
      wait_hist[cycle%HIST] = read_model.size();

      // Read items in address order with their tags
      if (m_ri_valid && m_ri_ready) begin
        if (exp_ri.size() == 0) begin
          check(0, "read item before its tag");
        end else begin
          logic [`MKB_RI_W-1:0] e;
          e = exp_ri.pop_front();
          check(m_ri_rec == e, $sformatf("read item got %h expected %h", m_ri_rec[239:132],
                                         e[239:132]));
        end
      end

      usable_since = done_now ? peer_usable : (usable_since || peer_usable);
      usable_prev = peer_usable;
      tag_free_count <= 9'(tags_free);
    end
  end

  task automatic run_reads_until_idle(input int limit);
    int waited;
    waited = 0;
    while ((want_reads > 0 || read_pending.size() > 0 || read_credits > 0 || exp_ri.size() > 0 ||
            records.size() > 0 || exp_items.size() > 0) && waited < limit) begin
      step();
      waited++;
    end
    repeat (5) step();
    check(read_credits == 0 && exp_ri.size() == 0 && !read_active,
          $sformatf("reads drained (%0d credits out, %0d items owed)", read_credits, exp_ri.size()));
    while (read_model.size() > 0 && read_model[0].bad) void'(read_model.pop_front());
    check(read_model.size() == 0, "every read started");
    check(read_parity_hdr.size() == 0, "every discarded read counted and logged");
  endtask


  // Send one read now and return its stamp
  task automatic send_one_read(output logic [`MKB_STAMP_W-1:0] stamp);
    want_reads = 1;
    while (want_reads > 0 || read_pending.size() > 0) step();
    stamp = read_model[$].stamp;
  endtask

  // Count allocation records that show up in the next cycles
  task automatic wait_quiet(input int cycles, input string what);
    int seen;
    seen = n_subs + n_reads_notag;
    repeat (cycles) step();
    check(n_subs + n_reads_notag == seen && !m_alloc_valid, what);
  endtask

  task automatic wait_expired(input int count, input int cycles, input string what);
    int waited;
    waited = 0;
    while (n_expired < count && waited < cycles) begin
      step();
      waited++;
    end
    check(n_expired == count, $sformatf("%s (%0d expired, %0d expected)", what, n_expired, count));
  endtask

  // Two reads wait for tags that never come, and each is answered once its age passes the timeout
  task automatic expiry_phase(input bit wrap);
    logic [`MKB_STAMP_W-1:0] first_stamp;
    logic [`MKB_STAMP_W-1:0] second_stamp;
    int base;
    int held;
    $display("tb_mkb_split: head reads expire while they wait for tags%0s",
             wrap ? ", stamps across the wrap" : "");
    run_reads_until_idle(50000);
    base = n_expired;
    held = tags_held;
    stamp_pct = 0;
    hold_usable = 1;
    rr_pct = 100;
    alloc_ready_pct = 100;
    ri_ready_pct = 100;
    free_pct = 0;
    read_mrrs = 2;
    egress_fcfg[`MKB_FC_MRRS] = 3'd2;
    timeout_ticks = `MKB_STAMP_W'(rnd(2, 40));
    if (wrap) now_stamp = `MKB_STAMP_W'((1 << `MKB_STAMP_W) - 2 - rnd(0, int'(timeout_ticks)));
    // Three tags are free and the first read needs four
    tags_held = tags_held + tags_free - 3;
    tags_free = 3;
    read_shape = 2;
    send_one_read(first_stamp);
    read_shape = 0;
    repeat (3) step();
    now_stamp = now_stamp + `MKB_STAMP_W'd2;
    read_shape = 2;
    send_one_read(second_stamp);
    read_shape = 0;
    wait_quiet(40, "a fresh read waits for its tags");

    // Exactly at the threshold nothing expires
    now_stamp = first_stamp + timeout_ticks;
    wait_quiet(40, "a read whose age equals the timeout still waits");
    now_stamp = first_stamp + timeout_ticks + `MKB_STAMP_W'd1;
    wait_expired(base + 1, 6, "head read answered within six cycles of its expiry");
    wait_quiet(40, "the second read waits until its own expiry");
    now_stamp = second_stamp + timeout_ticks;
    wait_quiet(40, "the second read still waits at the threshold");
    now_stamp = second_stamp + timeout_ticks + `MKB_STAMP_W'd1;
    wait_expired(base + 2, 6, "second read answered within six cycles of its expiry");
    repeat (5) step();
    check(read_credits == 0, "NPH credits of expired reads returned");
    check(tags_free == 3, "expired reads took no tags");

    // Give the tags back and stop the timeout
    tags_free = tags_free + tags_held - held;
    tags_held = held;
    timeout_ticks = '1;
    stamp_pct = 40;
    free_pct = 30;
    hold_usable = 0;
    run_reads_until_idle(50000);
  endtask

  // Scarce tags and a short timeout, so that heads often expire
  task automatic random_expiry_phase();
    int base;
    $display("tb_mkb_split: random reads with scarce tags and a short timeout");
    base = n_expired;
    timeout_ticks = `MKB_STAMP_W'(rnd(10, 60));
    tags_held = tags_held + tags_free - 6;
    tags_free = 6;
    free_pct = 5;
    read_mrrs = 0;
    egress_fcfg[`MKB_FC_MRRS] = 3'd0;
    rr_pct = 60;
    alloc_ready_pct = 70;
    ri_ready_pct = 70;
    want_reads = 500;
    run_reads_until_idle(300000);
    $display("tb_mkb_split: %0d of 500 reads expired at the head", n_expired - base);
    check(n_expired - base > 20, "reads expired at the head");
    timeout_ticks = '1;
    free_pct = 30;
  endtask

  // Reads wait behind a head read that has no tags, with bit errors put into their stored records
  task automatic ecc_phase(input int rounds);
    int held;
    int count;
    int cor_before;
    int uncor_before;
    int discards_before;
    $display("tb_mkb_split: single and double bit errors in queued read records, %0d rounds",
             rounds);
    run_reads_until_idle(50000);
    cor_before = n_ecc_cor_due;
    uncor_before = n_ecc_uncor_due;
    discards_before = n_npret_discard;
    hold_usable = 1;
    rr_pct = 100;
    alloc_ready_pct = 80;
    ri_ready_pct = 80;
    timeout_ticks = '1;
    flips_on = 1;
    for (int k = 0; k < rounds; k++) begin
      read_mrrs = rnd(0, 2);
      egress_fcfg[`MKB_FC_MRRS] = 3'(read_mrrs);

      // Take every tag, so the head read waits in the setup register
      held = tags_held;
      tags_held = tags_held + tags_free;
      tags_free = 0;
      free_pct = 0;
      want_reads = 1;
      while (want_reads > 0 || read_pending.size() > 0) step();
      repeat (3) step();

      // Queue reads behind it, each with its record corrupted in the RAM
      count = rnd(4, 30);
      for (int j = 0; j < count; j++) begin
        flip_next = 1;
        want_reads = 1;
        while (want_reads > 0 || read_pending.size() > 0) step();
      end
      repeat (rnd(1, 20)) step();

      // Give the tags back
      tags_free = tags_held - held;
      tags_held = held;
      free_pct = 30;
      run_reads_until_idle(100000);
    end

    // Let the count history pass the purge of the last uncorrectable reads before checking again
    step();
    flips_on = 0;
    hold_usable = 0;
    $display("tb_mkb_split: %0d single, %0d double and %0d split flips", n_flip_kind[0],
             n_flip_kind[1], n_flip_kind[2]);
    $display("tb_mkb_split: %0d corrected and %0d uncorrectable records reported",
             n_ecc_cor_seen, n_ecc_uncor_seen);
    check(n_ecc_cor_due - cor_before > 20 && n_ecc_uncor_due - uncor_before > 10,
          "both kinds of bit error were put in");
    check(n_ecc_cor_seen == n_ecc_cor_due, $sformatf(
          "ECC_COR counted %0d times for %0d corrected records", n_ecc_cor_seen, n_ecc_cor_due));
    check(n_ecc_uncor_seen == n_ecc_uncor_due, $sformatf(
          "ECC_UNCOR counted %0d times for %0d uncorrectable records", n_ecc_uncor_seen,
          n_ecc_uncor_due));
    check(n_npret_discard - discards_before == n_ecc_uncor_due - uncor_before, $sformatf(
          "%0d NPH credits returned for %0d discarded reads", n_npret_discard - discards_before,
          n_ecc_uncor_due - uncor_before));
  endtask

  // Take the ingress side down at random points of a read stream
  task automatic link_down_phase(input int downs);
    $display("tb_mkb_split: ingress link down in mid-stream, %0d times", downs);
    read_mrrs = 0;
    egress_fcfg[`MKB_FC_MRRS] = 3'd0;
    read_parity_pct = 0;
    usable_pct = 95;
    rr_pct = 70;
    alloc_ready_pct = 60;
    ri_ready_pct = 60;
    free_pct = 10;
    timeout_ticks = `MKB_STAMP_W'(rnd(20, 80));
    for (int k = 0; k < downs; k++) begin
      if (tags_free > 40) begin
        tags_held = tags_held + tags_free - 10;
        tags_free = 10;
      end
      want_reads = rnd(10, 60);
      repeat (rnd(10, 200)) step();
      ingress_down = 1'b1;
      repeat (rnd(1, 6)) step();
      ingress_down = 1'b0;
      repeat (rnd(0, 40)) step();
    end
    run_reads_until_idle(300000);
    $display("tb_mkb_split: %0d downs dropped %0d queued and %0d arriving reads, %0d cut across",
             n_down, n_down_discards, n_down_arrivals, n_dead_reads);
    check(n_down_discards > downs && n_dead_reads > 2, "link down met queued and started reads");
    timeout_ticks = '1;
    usable_pct = 97;
    free_pct = 30;
  endtask

  // Take the ingress side down in the middle of a read's chain, for one cycle up to a long down
  task automatic down_mid_chain_phase(input int rounds);
    int base;
    int target;
    int down_len;
    int seen;
    int sent;
    int alloc_at;
    int longest;
    int credits_due;
    $display("tb_mkb_split: ingress link down in the middle of a read's chain, %0d times", rounds);
    run_reads_until_idle(50000);
    hold_usable = 1;
    rr_pct = 100;
    ri_ready_pct = 100;
    free_pct = 30;
    timeout_ticks = '1;
    read_mrrs = 0;
    egress_fcfg[`MKB_FC_MRRS] = 3'd0;
    longest = 0;
    for (int k = 0; k < rounds; k++) begin
      alloc_ready_pct = (k % 2 == 0) ? 100 : 60;
      if (tags_free < 16) begin
        tags_free = tags_free + tags_held;
        tags_held = 0;
      end

      // One 1 KiB read of eight sub-requests, and reads queued behind it
      base = n_subs;
      read_shape = 2;
      want_reads = 1;
      while (want_reads > 0 || read_pending.size() > 0) step();
      read_shape = 0;
      want_reads = rnd(0, 4);
      target = rnd(1, 6);
      while (n_subs - base < target && cycle < WATCHDOG) step();
      check(read_active, "read still in mid-chain before the down");

      // Hold the side down and watch for allocations after the down cycle
      case (k % 4)
        0: down_len = 1;
        1: down_len = rnd(2, 8);
        2: down_len = rnd(9, 300);
        default: down_len = 2048;
      endcase
      n_reads -= read_pending.size();
      read_pending.delete();
      want_reads = 0;
      ingress_down = 1'b1;
      step();
      seen = n_alloc_fires;
      for (int j = 1; j < down_len; j++) begin
        step();
        check(!m_alloc_valid, $sformatf("allocation offered %0d cycles into a down", j));
      end
      ingress_down = 1'b0;
      credits_due = read_credits;
      repeat (20) step();
      check(n_alloc_fires == seen && !read_active, $sformatf(
            "%0d allocations after a down in mid-chain (down for %0d cycles)", n_alloc_fires - seen,
            down_len));
      check(read_credits == credits_due, "NPH credit returned for a read dropped at link down");

      // A new read starts at once
      alloc_ready_pct = 100;
      want_reads = 1;
      sent = -1;
      alloc_at = -1;
      for (int j = 0; j < 40; j++) begin
        step();
        #2;
        if (s_rr_valid && sent < 0) sent = cycle;
        if (m_alloc_valid && sent >= 0 && alloc_at < 0) alloc_at = cycle;
      end
      check(sent >= 0 && alloc_at >= 0 && alloc_at - sent <= 4, $sformatf(
            "read after a down in mid-chain took %0d cycles to its first allocation",
            alloc_at - sent));
      if (alloc_at - sent > longest) longest = alloc_at - sent;
      run_reads_until_idle(50000);
    end
    $display("tb_mkb_split: %0d reads dropped in mid-chain, next read allocates within %0d cycles",
             n_cut_short, longest);
    check(n_cut_short >= rounds, "every down met a read in mid-chain");
    hold_usable = 0;
    alloc_ready_pct = 80;
  endtask

  // A read enters the queue in the cycle before a one-cycle down, as at a hot reset pulse
  // The count must show the read in the cycle after it entered and nothing in the cycle after
  // the down, because credits are advertised on it.
  task automatic count_at_pulse_phase(input int rounds);
    $display("tb_mkb_split: read count around a one-cycle down, %0d times", rounds);
    run_reads_until_idle(50000);
    hold_usable = 1;
    rr_pct = 100;
    free_pct = 0;
    tags_held = tags_held + tags_free;
    tags_free = 0;
    for (int k = 0; k < rounds; k++) begin
      want_reads = 1;
      step();
      while (!s_rr_valid) step();
      step();
      check(read_count == 6'd1, $sformatf("read count %0d in the cycle after a read entered",
                                          read_count));
      ingress_down = 1'b1;
      step();
      ingress_down = 1'b0;
      check(read_count == 6'd0, $sformatf("read count %0d in the cycle after a one-cycle down",
                                          read_count));
      repeat (rnd(1, 5)) step();
    end
    free_pct = 30;
    run_reads_until_idle(50000);
    hold_usable = 0;
  endtask

  // The egress MRRS changes while a read waits to launch behind an answer without tags
  // The waiting read must be cut with the MRRS in force when its tags are reserved.
  task automatic mrrs_at_launch_phase(input int from_mrrs, input int to_mrrs);
    $display("tb_mkb_split: MRRS field %0d to %0d while a read waits to launch", from_mrrs,
             to_mrrs);
    run_reads_until_idle(50000);
    if (tags_free < 64) begin
      tags_free = tags_free + tags_held;
      tags_held = 0;
    end
    read_mrrs = from_mrrs;
    egress_fcfg[`MKB_FC_MRRS] = 3'(from_mrrs);
    usable_pct = 0;
    peer_usable = 1'b0;
    alloc_ready_pct = 0;
    rr_pct = 100;

    // A 1 KiB read answered without tags, then 300 bytes at 6Ch behind it
    read_shape = 2;
    want_reads = 1;
    while (want_reads > 0 || read_pending.size() > 0) step();
    read_shape = 3;
    read_offset = 27;
    read_len = 75;
    want_reads = 1;
    while (want_reads > 0 || read_pending.size() > 0) step();
    read_shape = 0;
    repeat (10) step();
    check(m_alloc_valid && m_alloc_rec[`MKB_TA_NOTAG], "answer without tags waits at the port");

    // Bring the peer back with the new MRRS before the waiting read launches
    read_mrrs = to_mrrs;
    egress_fcfg[`MKB_FC_MRRS] = 3'(to_mrrs);
    for (int i = 1; i < read_model.size(); i++) begin
      read_t r;
      r = read_model[i];
      r.mrrs = to_mrrs;
      model_cut(r);
      read_model[i] = r;
    end
    check(read_model.size() == 2, $sformatf("%0d reads waiting, expected 2", read_model.size()));
    hold_usable = 1;
    alloc_ready_pct = 100;
    run_reads_until_idle(50000);
    hold_usable = 0;
    usable_pct = 97;
    alloc_ready_pct = 80;
  endtask

  // One clock of the whole environment
  int want_records = 0;

  int stage_left = 0;
  int out_count = 0;

  task automatic step();
    rec_t r;
    bit stage_emit;
    bit stage_free;
    int items_before;
    int mps_now;
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("tb_mkb_split: %0d passed, %0d failed", pass_count, fail_count + 1);
      $fatal(1, "watchdog expired");
    end
    check_outputs();
    drive_reads();
    if (want_records > 0 && records.size() < 3 && chance(60)) begin
      make_record();
      want_records--;
    end
    if (chance(1)) peer_usable = chance(usable_pct);
    if (hold_usable) peer_usable = 1'b1;
    if (fixed_mps < 0 && chance(2)) egress_fcfg[`MKB_FC_MPS] = 3'(rnd(0, 7));
    m_pi_ready = chance(ready_pct);
    pi_valid_prev = m_pi_valid;
    pi_rec_prev = m_pi_rec;
    pi_ready_prev = m_pi_ready;
    drive_offer();
    #1;

    // Take the head when the piece stage is free
    // The stage sends a piece whenever the output register and its skid have room for two,
    // and it frees in the cycle it sends its last piece.
    check(m_pi_valid == (out_count != 0), $sformatf("output valid with %0d pieces in the output",
                                                     out_count));
    stage_emit = stage_left > 0 && out_count < 2;
    stage_free = stage_left == 0 || (stage_emit && stage_left == 1);
    items_before = exp_items.size();
    mps_now = (egress_fcfg[`MKB_FC_MPS] > 5) ? 5 : int'(egress_fcfg[`MKB_FC_MPS]);
    if (records.size() > 0 && !records[0].taken && stage_free) begin
      if (s_slot_end != `MKB_END_PENDING) begin
        check(s_slot_pop, "record with its end known popped when taken");
        r = records.pop_front();
        model_take(r, s_slot_end, peer_usable, mps_now);
      end else begin
        check(!s_slot_pop, "record taken before its end kept in the cycle it was taken");
        records[0].taken = 1;
        records[0].kind  = early_kind(records[0], peer_usable, mps_now);
        if (records[0].kind == KIND_GO) n_go++;
        if (records[0].kind == KIND_WAIT) n_wait++;
        if (records[0].kind != KIND_WAIT) begin
          model_take(records[0], `MKB_END_PENDING, peer_usable, mps_now);
        end
      end
    end else if (records.size() > 0 && records[0].taken) begin
      if (records[0].kind == KIND_GO) begin
        check(s_slot_pop, "cut-through slot popped in the cycle after it was taken");
      end else begin
        check(s_slot_pop == (s_slot_end != `MKB_END_PENDING),
              "slot taken before its end popped when its end arrives");
      end
      if (s_slot_pop) begin
        r = records.pop_front();
        if (r.kind == KIND_WAIT) begin
          model_take(r, s_slot_end, peer_usable, mps_now);
        end else if (r.kind == KIND_HOLD) begin
          n_held++;
          if (s_slot_end == `MKB_END_OK) begin
            logic [`MKB_EVT_N-1:0] mask;
            mask = '0;
            mask[`MKB_EVT_RX_POISONED] = 1'b1;
            exp_evt_mask.push_back(mask);
            exp_evt_code.push_back(-1);
            n_poisoned++;
          end
        end
      end
    end else begin
      check(!s_slot_pop, "slot popped while the piece stage is busy");
    end

    // Advance the stage and output model
    out_count = out_count + int'(stage_emit) - int'(out_count != 0 && m_pi_ready);
    stage_left = stage_left + exp_items.size() - items_before - int'(stage_emit);
  endtask

  task automatic run_until_idle(input int limit);
    int waited;
    waited = 0;
    while ((want_records > 0 || records.size() > 0 || exp_items.size() > 0) && waited < limit) begin
      step();
      waited++;
    end
    repeat (5) step();
    check(
        records.size() == 0 && exp_items.size() == 0 && exp_disc.size() == 0 &&
            exp_evt_code.size() == 0,
        "all records processed");
  endtask

  // Main sequence
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mkb_split: seed %0d", seed);
    rst_n = 1'b0;
    peer_usable = 1'b1;
    ingress_down = 1'b0;
    timeout_ticks = '1;
    egress_fcfg = '0;
    egress_fcfg[`MKB_FC_MRRS] = 3'(read_mrrs);
    m_pi_ready = 1'b0;
    s_rr_valid = 1'b0;
    s_rr_rec = '0;
    now_stamp = `MKB_STAMP_W'($urandom);
    tag_free_count = 9'd256;
    m_alloc_ready = 1'b0;
    m_alloc_tag = '0;
    m_ri_ready = 1'b0;
    drive_offer();
    repeat (4) @(negedge clk);
    check(!s_slot_pop && !m_pi_valid, "idle in reset");
    check(!m_alloc_valid && !m_ri_valid && !m_npret_valid, "read side idle in reset");
    rst_n = 1'b1;

    $display("tb_mkb_split: single-piece latency with reads alongside");
    want_reads = 300;
    single_only = 1;
    ready_pct = 100;
    usable_pct = 100;
    parity_pct = 0;
    fixed_mps = 2;
    egress_fcfg[`MKB_FC_MPS] = 3'd2;
    for (int k = 0; k < 50; k++) begin
      want_records = 1;
      run_until_idle(100);
    end
    check(worst_latency >= 1 && worst_latency <= 2, $sformatf(
          "single-piece latency %0d", worst_latency));

    $display("tb_mkb_split: poisoned cut-through writes counted at their end");
    poison_late = 1;
    poison_pct  = 60;
    for (int k = 0; k < 120; k++) begin
      want_records = 1;
      run_until_idle(100);
    end
    poison_late = 0;
    $display("tb_mkb_split: %0d poisoned cut-through slots held to their end", n_held);
    check(n_held > 30, "poisoned cut-through slots held");
    check(worst_latency >= 1 && worst_latency <= 2, $sformatf(
          "single-piece latency %0d with held slots", worst_latency));

    $display("tb_mkb_split: one piece per cycle");
    single_only = 0;
    begin
      int first_cycle;
      int last_cycle;
      int pieces_seen;
      rec_t r;
      logic [127:0] hdr;
      egress_fcfg[`MKB_FC_MPS] = 3'd0;
      hdr = '0;
      hdr[`MKB_H_FMT] = `MKB_FMT_4DW_D;
      hdr[`MKB_H_LEN] = 10'd256;
      hdr[`MKB_H_FBE] = 4'hF;
      hdr[`MKB_H_LBE] = 4'hF;
      r.desc = '0;
      r.desc[`MKB_PD_HDR] = hdr;
      r.desc[`MKB_PD_HPAR] = {^hdr[127:96], ^hdr[95:64], ^hdr[63:32], ^hdr[31:0]};
      r.desc[`MKB_PD_ADDR] = 62'h40;
      r.desc[`MKB_PD_APAR] = {1'b0, ^r.desc[`MKB_PD_ADDR]};
      r.desc[`MKB_PD_DEC] = `MKB_DEC_FORWARD;
      r.slot = next_slot;
      next_slot = (next_slot + 1) % 64;
      r.unit = 5;
      r.status = `MKB_END_OK;
      r.reveal = 0;
      r.offered = -1;
      records.push_back(r);
      first_cycle = -1;
      last_cycle  = -1;
      pieces_seen = 0;
      for (int k = 0; k < 40 && (records.size() > 0 || exp_items.size() > 0); k++) begin
        int taken_before;
        taken_before = pieces_taken;
        step();
        if (pieces_taken != taken_before) begin
          if (first_cycle < 0) first_cycle = cycle;
          last_cycle = cycle;
          pieces_seen++;
        end
      end
      check(pieces_seen == 8, $sformatf("256-DW record cut into %0d pieces at MPS 128", pieces_seen
            ));
      check(last_cycle - first_cycle == 7, "pieces leave one per cycle");
      run_until_idle(100);
    end
    // Single-piece records back to back, popped one per cycle with their ends known and at
    // least every other cycle while their ends are pending
    $display("tb_mkb_split: back-to-back single-piece records");
    saved_ready_pct = ready_pct;
    saved_poison_pct = poison_pct;
    saved_mps = egress_fcfg[`MKB_FC_MPS];
    single_only = 1;
    hold_usable = 1;
    poison_pct = 0;
    egress_fcfg[`MKB_FC_MPS] = 3'd2;
    for (int pending = 0; pending < 2; pending++) begin
      int first_pop;
      int last_pop;
      int pops;
      run_until_idle(200);
      for (int k = 0; k < 8; k++) begin
        make_record();
        records[k].status = `MKB_END_OK;
        records[k].reveal = pending ? cycle + 60 : 0;
      end
      first_pop = -1;
      last_pop  = -1;
      pops      = 0;
      for (int k = 0; k < 40 && records.size() > 0; k++) begin
        step();
        if (s_slot_pop) begin
          if (first_pop < 0) first_pop = cycle;
          last_pop = cycle;
          pops++;
        end
      end
      check(pops == 8, $sformatf("%0d of 8 back-to-back records popped", pops));
      if (pending) begin
        check(last_pop - first_pop <= 14, $sformatf(
              "8 records with pending ends popped over %0d cycles", last_pop - first_pop + 1));
      end else begin
        check(last_pop - first_pop == 7, $sformatf(
              "8 records with known ends popped over %0d cycles", last_pop - first_pop + 1));
      end
      run_until_idle(200);
    end
    hold_usable = 0;

    // Records whose ends arrive while they wait at the head, with the output stalled
    $display("tb_mkb_split: records taken before their ends under backpressure");
    begin
      int go_before;
      int wait_before;
      int held_before;
      go_before = n_go;
      wait_before = n_wait;
      held_before = n_held;
      single_only = 0;
      early_ends = 1;
      ready_pct = 30;
      poison_pct = 40;
      fixed_mps = -1;
      want_records = 600;
      run_until_idle(60000);
      early_ends = 0;
      $display("tb_mkb_split: %0d cut through, %0d held to their end, %0d waited for their end",
               n_go - go_before, n_held - held_before, n_wait - wait_before);
      check(n_go - go_before > 20 && n_held - held_before > 10 && n_wait - wait_before > 20,
            "every kind of record taken before its end seen");
    end
    fixed_mps = 2;
    single_only = 0;
    ready_pct = saved_ready_pct;
    poison_pct = saved_poison_pct;
    egress_fcfg[`MKB_FC_MPS] = saved_mps;

    run_reads_until_idle(50000);
    $display("tb_mkb_split: %0d reads alongside posted traffic, %0d sub-requests", n_reads, n_subs);

    // Latency of one read through an idle splitter
    begin
      int sent;
      int alloc_at;
      int item_at;
      alloc_ready_pct = 100;
      ri_ready_pct = 100;
      rr_pct = 100;
      want_reads = 1;
      sent = -1;
      alloc_at = -1;
      item_at = -1;
      for (int k = 0; k < 40; k++) begin
        step();
        #2;
        if (s_rr_valid && sent < 0) sent = cycle;
        if (m_alloc_valid && alloc_at < 0) alloc_at = cycle;
        if (m_ri_valid && item_at < 0) item_at = cycle;
      end
      $display("tb_mkb_split: read latency %0d cycles to the first allocation, %0d to its read item",
               alloc_at - sent, item_at - sent);
      check(sent >= 0 && alloc_at - sent >= 1 && alloc_at - sent <= 4 && item_at - sent <= 5,
            "read latency within 4 cycles to the allocation and 5 to the read item");
      run_reads_until_idle(1000);
    end

    // Reads alone over every MRRS
    for (int mrrs = 0; mrrs < 8; mrrs++) begin
      read_mrrs = mrrs;
      egress_fcfg[`MKB_FC_MRRS] = 3'(mrrs);
      want_reads = 400;
      rr_pct = 30 + rnd(0, 70);
      alloc_ready_pct = 30 + rnd(0, 70);
      ri_ready_pct = 30 + rnd(0, 70);
      $display("tb_mkb_split: random reads, MRRS field %0d, ready %0d%%/%0d%%", mrrs,
               alloc_ready_pct, ri_ready_pct);
      run_reads_until_idle(100000);
    end

    // Reads to the end of the page from every DW offset, 4 KiB at offset 0
    $display("tb_mkb_split: reads to the end of a 4 KiB page from every DW offset");
    read_shape = 1;
    alloc_ready_pct = 90;
    ri_ready_pct = 90;
    for (int mrrs = 0; mrrs < 3; mrrs++) begin
      read_mrrs = (mrrs == 2) ? 5 : mrrs;
      egress_fcfg[`MKB_FC_MRRS] = 3'(read_mrrs);
      for (int offset = 0; offset < 1024; offset++) begin
        read_offset = offset;
        want_reads  = 1;
        while (want_reads > 0) step();
      end
      run_reads_until_idle(200000);
    end
    read_shape = 0;
    check(max_subs == 32, $sformatf("a 4 KiB read at MRRS 128 bytes takes 32 tags (most seen %0d)",
                                    max_subs));

    // Tags scarce, peer state changing, parity errors on both paths
    $display("tb_mkb_split: scarce tags");
    tags_held = 250;
    tags_free = 6;
    free_pct = 4;
    read_mrrs = 0;
    egress_fcfg[`MKB_FC_MRRS] = 3'd0;
    want_reads = 300;
    run_reads_until_idle(200000);
    $display("tb_mkb_split: %0d cycles with the head read waiting for tags", n_tag_waits);
    check(n_tag_waits > 100, "reads waited for tags");
    free_pct = 30;

    $display("tb_mkb_split: reads with parity errors and an unusable peer");
    read_mrrs = 1;
    egress_fcfg[`MKB_FC_MRRS] = 3'd1;
    read_parity_pct = 8;
    usable_pct = 70;
    parity_pct = 6;
    want_reads = 1500;
    want_records = 1500;
    fixed_mps = -1;
    run_reads_until_idle(300000);
    read_parity_pct = 0;
    usable_pct = 97;
    $display("tb_mkb_split: %0d reads, %0d sub-requests, %0d NOTAG, %0d zero-length, %0d parity",
             n_reads, n_subs, n_reads_notag, n_zero, n_reads_bad);
    check(n_reads_notag > 20 && n_zero > 20 && n_reads_bad > 20, "every read case was reached");
    check(n_npret == n_reads && n_npret_discard == n_reads_bad, $sformatf(
          "NPH returns: %0d for %0d reads, %0d for %0d discarded", n_npret, n_reads,
          n_npret_discard, n_reads_bad));
    check(n_read_parity_seen == n_reads_bad, "every discarded read counted");

    // Skip the bit errors on a netlist, whose queue RAM has no injection port
`ifndef MKB_NETLIST
    ecc_phase(12);
`endif
    expiry_phase(0);
    expiry_phase(1);
    random_expiry_phase();
    link_down_phase(40);
    down_mid_chain_phase(16);
    count_at_pulse_phase(8);
    mrrs_at_launch_phase(2, 0);
    mrrs_at_launch_phase(0, 1);
    $display("tb_mkb_split: read count checked in %0d cycles, highest %0d", n_count_checks,
             max_read_count);
    check(max_read_count >= 16, "read queue filled past half");

    $display("tb_mkb_split: random records, MPS, ends, peer state and parity errors");
    poison_pct = 10;
    ready_pct = 70;
    usable_pct = 90;
    parity_pct = 6;
    fixed_mps = -1;
    want_records = 6000;
    run_until_idle(250000);

    $display(
        "tb_mkb_split: %0d records, %0d pieces, %0d released, %0d parity drops, %0d cut-through",
        n_records, n_pieces, n_discards, n_parity, n_cut);
    check(n_parity > 0 && n_cut > 0 && n_discards > 0, "every case was reached");
    $display("tb_mkb_split: %0d silent message drops expected, %0d seen without a log entry",
             n_silent, n_silent_seen);
    check(n_silent > 5 && n_silent_seen == n_silent, "silent message drops checked");
    $display("tb_mkb_split: %0d poisoned writes expected to count, %0d counted", n_poisoned,
             n_poisoned_seen);
    check(n_poisoned > 50 && n_poisoned_seen == n_poisoned, "poisoned writes counted");
    $display("tb_mkb_split: %0d passed, %0d failed", pass_count, fail_count);
    if (fail_count > 0) $fatal(1, "tb_mkb_split failed");
    $finish;
  end

endmodule
