// mkb_tx unit testbench

`include "mkb_defs.vh"

module tb_mkb_tx;

  localparam int WATCHDOG = 400000;

  typedef struct {
    bit [127:0] hdr;
    bit [3:0] hpar;
    bit [63:0] data;
    bit retire;
    bit [1:0] src;
    bit [5:0] slot;
    bit last;
    bit cut;
    bit [11:0] rdw;
    int len;
    int hlen;
    bit bad_par;
    bit reported;
    int chg_cls;
    int chg_hdr;
    int chg_data;
    longint accept_cycle;
    bit maybe_lost;
    bit bad_seen;
    longint err_first;
    longint err_last;
    longint final_resp;
    int stream_base;
    bit skip_marker;
    bit owes_drop;
  } rec_t;

  typedef struct {
    bit [1023:0] data;
    bit last;
    bit first;
  } line_t;

  typedef struct {
    int id;
    int line;
    int last_dw;
    int slot;
    bit hold;
    bit first;
    bit [15:0] used;
  } rd_t;

  typedef struct {
    bit valid;
    int id;
    bit [1023:0] data;
    bit [15:0] uncorrectable;
    bit bad;
  } resp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic down = 1'b0;
  logic s_tx_valid = 1'b0;
  logic s_tx_ready;
  logic [`MKB_Q_W-1:0] s_tx_rec = '0;
  logic s_skip_valid = 1'b0;
  logic s_pl_valid = 1'b0;
  logic s_pl_ready;
  logic [`MKB_DATA_W-1:0] s_pl_data = '0;
  logic s_pl_last = 1'b0;
  logic [1:0] m_dep_valid;
  logic [2*`MKB_TAG_W-1:0] m_dep_tag;
  logic [`MKB_EVT_N-1:0] m_evt_local;
  logic m_log_valid;
  logic m_log_local;
  logic [`MKB_LOG_CODE_W-1:0] m_log_code;
  logic [`MKB_HDR_W-1:0] m_log_hdr;
  logic m_rd_valid;
  logic m_rd_ready = 1'b0;
  logic [`MKB_PB_LINE_W-1:0] m_rd_line;
  logic [4:0] m_rd_last_dw;
  logic [`MKB_PB_SLOT_W-1:0] m_rd_slot;
  logic m_rd_hold;
  logic [1:0] m_rd_rotate;
  logic s_rd_valid = 1'b0;
  logic [`MKB_DATA_W-1:0] s_rd_data = '0;
  logic [15:0] s_rd_uncorrectable = '0;
  logic s_rd_bad = 1'b0;
  logic m_release_valid;
  logic [`MKB_PB_SLOT_W-1:0] m_release_slot;
  logic m_refund_valid;
  logic [1:0] m_refund_class;
  logic [`MKB_FC_HDR_W-1:0] m_refund_hdr;
  logic [`MKB_FC_DATA_W-1:0] m_refund_data;
  logic [`MKB_DATA_W-1:0] m_tx_data;
  logic m_tx_valid;
  logic m_tx_ready = 1'b0;
  logic [1:0] m_tx_sop;
  logic [1:0] m_tx_eop;
  logic [2*`MKB_LASTDW_W-1:0] m_tx_last_dw;
  logic [1:0] m_tx_nullify;
  logic [`MKB_EVT_N-1:0] m_evt;

  mkb_tx dut (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .s_tx_valid(s_tx_valid),
      .s_tx_ready(s_tx_ready),
      .s_tx_rec(s_tx_rec),
      .s_skip_valid(s_skip_valid),
      .s_pl_valid(s_pl_valid),
      .s_pl_ready(s_pl_ready),
      .s_pl_data(s_pl_data),
      .s_pl_last(s_pl_last),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_line(m_rd_line),
      .m_rd_last_dw(m_rd_last_dw),
      .m_rd_slot(m_rd_slot),
      .m_rd_hold(m_rd_hold),
      .m_rd_rotate(m_rd_rotate),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_uncorrectable(s_rd_uncorrectable),
      .s_rd_bad(s_rd_bad),
      .m_release_valid(m_release_valid),
      .m_release_slot(m_release_slot),
      .m_refund_valid(m_refund_valid),
      .m_refund_class(m_refund_class),
      .m_refund_hdr(m_refund_hdr),
      .m_refund_data(m_refund_data),
      .m_tx_data(m_tx_data),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .m_tx_sop(m_tx_sop),
      .m_tx_eop(m_tx_eop),
      .m_tx_last_dw(m_tx_last_dw),
      .m_tx_nullify(m_tx_nullify),
      .m_dep_valid(m_dep_valid),
      .m_dep_tag(m_dep_tag),
      .m_evt(m_evt),
      .m_evt_local(m_evt_local),
      .m_log_valid(m_log_valid),
      .m_log_local(m_log_local),
      .m_log_code(m_log_code),
      .m_log_hdr(m_log_hdr)
  );

  always #1 clk = ~clk;

  // Completion payload lines, offered as the completion buffer does
  bit [31:0] stream_dw[int];
  int stream_ptr = 0;
  line_t pl_q[$];
  int line_gap_pct = 0;
  int lines_taken = 0;
  int lines_skipped_exp = 0;
  int parity_q[$];
  int dep_hold_q[$];
  int reads_owed[int];
  int reads_gone = 0;
  int deps_seen = 0;
  int dep_holds_seen = 0;
  int local_parity_seen = 0;

  // Scoreboard state
  bit [31:0] ring[4096];
  rec_t recs[$];
  int send_q[$];
  int tlp_q[$];
  rd_t rd_q[$];
  int rel_q[$];
  int refund_expected[$];
  int refund_seen[$];
  resp_t pipe1;
  resp_t pipe0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int parity_evts = 0;
  int null_evts = 0;
  int drop_evts = 0;
  int drops_owed = 0;
  int drops_seen = 0;
  int parity_exp = 0;
  int null_exp = 0;
  int grant_pct = 70;
  int ready_pct = 80;
  int uncorrectable_pct = 5;
  int bad_pct = 20;
  bit quiet_errors = 1'b0;
  int late_rest_id = -1;
  longint last_nogrant = -100;
  longint first_beat_cycle = -1;
  longint last_beat_cycle = -1;
  int beats_seen = 0;
  int tlps_seen = 0;
  int inline_posted_seen[2];
  int own_posted_parity_seen = 0;
  int poisoned_seen = 0;
  int nullified_seen = 0;
  bit in_tlp = 1'b0;
  bit [31:0] cur_dw[$];
  longint cur_hdr_cycle;
  bit cur_null;
  int cur_id = -1;
  int gaps_seen = 0;
  bit after_down = 1'b0;
  int offered_at_down = 0;
  int abandoned_seen = 0;

  // Readies held around a reset in mid-traffic, -1 leaving them to the models
  int tx_ready_force = -1;
  int rd_ready_force = -1;
  bit offer_at_release = 1'b0;
  int resets_with_beat = 0;
  int resets_with_read = 0;
  int reset_cycles_seen = 0;
  int first_cycle_takes = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("[%0d] FAIL %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_tx: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endtask

  function automatic bit [3:0] hpar_of(input bit [127:0] hdr);
    for (int k = 0; k < 4; k++) hpar_of[k] = ^hdr[32*k+:32];
  endfunction

  // One number per take-back, so reports compare as a sorted list
  function automatic int take_back_key(input int cls, input int hdr, input int data);
    return cls * 1048576 + hdr * 4096 + data;
  endfunction

  // Charge as mkb_order makes it
  function automatic int refund_class_of(input rec_t r);
    bit [4:0] t;
    t = r.hdr[28:24];
    if (t[4:3] == 2'b10) return 0;
    if (t == `MKB_TYPE_CPL || t == `MKB_TYPE_CPLLK) return 2;
    if (t == `MKB_TYPE_MEM && r.hdr[30]) return 0;
    return 1;
  endfunction

  function automatic int refund_data_of(input rec_t r);
    int l;
    if (!r.hdr[30]) return 0;
    l = (r.hdr[9:0] == 0) ? 1024 : int'(r.hdr[9:0]);
    return (l + 3) / 4;
  endfunction

  // Build a random record
  function automatic rec_t make_rec(input int src, input int len, input int rdw, input bit wide);
    rec_t r;
    bit [31:0] dw0;
    r = '{default: 0};
    r.hdr = {$urandom, $urandom, $urandom, $urandom};
    dw0 = r.hdr[31:0];
    dw0[14] = 1'b0;
    r.src = src[1:0];
    r.len = len;
    case (src)
      `MKB_SRC_PBUF: begin
        dw0[31:24] = {wide ? `MKB_FMT_4DW_D : `MKB_FMT_3DW_D, `MKB_TYPE_MEM};
      end
      `MKB_SRC_CPLBUF: begin
        dw0[31:24] = {`MKB_FMT_3DW_D, `MKB_TYPE_CPL};
      end
      `MKB_SRC_INLINE: begin
        if ($urandom_range(1)) dw0[31:24] = {`MKB_FMT_3DW_D, `MKB_TYPE_CPL};
        else dw0[31:24] = {wide ? `MKB_FMT_4DW_D : `MKB_FMT_3DW_D, `MKB_TYPE_MEM};
      end
      default: begin
        case ($urandom_range(
            2
        ))
          0: dw0[31:24] = {`MKB_FMT_3DW, `MKB_TYPE_CPL};
          1: dw0[31:24] = {wide ? `MKB_FMT_4DW : `MKB_FMT_3DW, `MKB_TYPE_MEM};
          default: dw0[31:24] = {`MKB_FMT_4DW, `MKB_TYPE_MSG_GATH};
        endcase
        r.len = 0;
      end
    endcase
    dw0[9:0] = (src == `MKB_SRC_NONE) ? 10'($urandom) : 10'(len);
    r.hdr[31:0] = dw0;
    r.hlen = dw0[29] ? 4 : 3;
    if (r.hlen == 3) r.hdr[127:96] = 32'd0;
    r.hpar = hpar_of(r.hdr);
    r.chg_cls = refund_class_of(r);
    r.chg_hdr = ($urandom_range(9) != 0);
    r.chg_data = refund_data_of(r);
    r.data = {$urandom, $urandom};
    r.slot = 6'($urandom);
    r.last = (src == `MKB_SRC_PBUF) ? ($urandom_range(3) != 0) : 1'b0;
    r.cut = (src == `MKB_SRC_PBUF) && ($urandom_range(3) == 0);
    r.rdw = (src == `MKB_SRC_PBUF) ? 12'(rdw) : 12'd0;
    r.err_first = -1;
    r.err_last = -1;
    r.final_resp = -1;
    return r;
  endfunction

  function automatic bit [`MKB_Q_W-1:0] pack_rec(input rec_t r);
    bit [`MKB_Q_W-1:0] q;
    q = '0;
    q[`MKB_Q_HDR] = r.hdr;
    q[`MKB_Q_HPAR] = r.hpar;
    q[`MKB_Q_DATA] = r.data;
    q[`MKB_Q_KIND] = r.retire;
    q[`MKB_Q_SRC] = r.src;
    q[`MKB_Q_SLOT] = r.slot;
    q[`MKB_Q_LAST] = r.last;
    q[`MKB_Q_CUT] = r.cut;
    q[`MKB_Q_RDW] = r.rdw;
    // Fields of the posted buffer mean nothing for a completion piece
    if (r.src == `MKB_SRC_CPLBUF) begin
      q[`MKB_Q_SLOT] = 6'($urandom);
      q[`MKB_Q_LAST] = 1'($urandom);
      q[`MKB_Q_CUT]  = 1'($urandom);
      q[`MKB_Q_RDW]  = 12'($urandom);
    end
    q[`MKB_Q_RCNT] = 7'($urandom);
    q[`MKB_Q_FENCE] = 16'($urandom);
    q[`MKB_Q_CHG_CLS] = 2'(r.chg_cls);
    q[`MKB_Q_CHG_HDR] = r.chg_hdr[0];
    q[`MKB_Q_CHG_DATA] = `MKB_CHG_DATA_W'(r.chg_data);
    q[`MKB_Q_REPORTED] = r.reported;
    return q;
  endfunction

  // Make a piece's payload and queue its lines, which are ready before its record
  function automatic int add_lines(input int len);
    int base;
    base = stream_ptr;
    for (int k = 0; k < len; k++) stream_dw[base+k] = $urandom;
    stream_ptr += len;
    for (int ln = 0; ln < (len + 31) / 32; ln++) begin
      line_t l;
      for (int k = 0; k < 32; k++) begin
        l.data[32*k+:32] = (32 * ln + k < len) ? stream_dw[base+32*ln+k] : $urandom;
      end
      l.first = ln == 0;
      l.last  = ln == (len + 31) / 32 - 1;
      pl_q.push_back(l);
    end
    return base;
  endfunction

  // Queue a record for the driver
  task automatic add_rec(input rec_t r);
    if (r.src == `MKB_SRC_CPLBUF) r.stream_base = add_lines(r.len);
    recs.push_back(r);
    send_q.push_back(recs.size() - 1);
  endtask

  // Stand in for a piece dropped in mkb_order, whose lines are still queued
  task automatic add_skip(input int len);
    rec_t r;
    r = '{default: 0};
    r.skip_marker = 1'b1;
    r.retire = 1'b1;
    r.len = len;
    void'(add_lines(len));
    recs.push_back(r);
    send_q.push_back(recs.size() - 1);
  endtask

  // Expect the reads and outputs of an accepted record
  task automatic on_accept(input int id);
    rec_t r;
    r = recs[id];
    recs[id].accept_cycle = cycle;
    if (r.retire) return;

    // Every read that tx takes is reported once, as it leaves or as it is thrown away
    if (r.chg_cls == 1 && !(^{r.hdr[63:32], r.hpar[1]}) && (down || !r.bad_par)) begin
      reads_owed[int'(r.hdr[47:40])]++;
    end
    // The last piece of a forwarded write counts as PEER_DROP unless its first beat leaves
    if (r.src == `MKB_SRC_PBUF && r.last && (down || !r.bad_par)) begin
      recs[id].owes_drop = 1'b1;
      drops_owed++;
    end
    if (down) begin
      return;
    end
    if (r.bad_par) begin
      refund_expected.push_back(id);
      if (!r.reported) begin
        parity_exp++;
        parity_q.push_back(id);
      end
      if (r.chg_cls == 1 && !(^{r.hdr[63:32], r.hpar[1]})) dep_hold_q.push_back(int'(r.hdr[47:40]));
      return;
    end
    tlp_q.push_back(id);
    if (r.src == `MKB_SRC_PBUF) begin
      int first;
      int lastdw;
      first  = r.rdw;
      lastdw = r.rdw + r.len - 1;
      for (int ln = first / 32; ln <= lastdw / 32; ln++) begin
        rd_t rd;
        int  fl;
        int  ll;
        fl = (ln == first / 32) ? first % 32 : 0;
        ll = (ln == lastdw / 32) ? lastdw % 32 : 31;
        rd.id = id;
        rd.line = ln % 128;
        rd.last_dw = ll;
        rd.slot = r.slot;
        rd.hold = r.cut && (ln == lastdw / 32);
        rd.first = ln == first / 32;
        rd.used = '0;
        for (int w = fl / 2; w <= ll / 2; w++) rd.used[w] = 1'b1;
        rd_q.push_back(rd);
      end
    end
  endtask

  // Drive records
  task automatic drive_step();
    begin
      bit busy;
      busy = s_tx_valid;
      s_skip_valid <= 1'b0;
      if (s_tx_valid && s_tx_ready) begin
        int id;
        id = send_q.pop_front();
        on_accept(id);
        if (recs[id].src == `MKB_SRC_PBUF && recs[id].last && !recs[id].retire) rel_q.push_back(id);
        busy = 1'b0;
      end
      if (!busy && send_q.size() > 0 && recs[send_q[0]].skip_marker) begin
        void'(send_q.pop_front());
        s_skip_valid <= 1'b1;
        s_tx_valid   <= 1'b0;
      end else if (!busy) begin
        if (send_q.size() > 0 && $urandom_range(99) < ready_pct + 15) begin
          s_tx_valid <= 1'b1;
          s_tx_rec   <= pack_rec(recs[send_q[0]]);
        end else begin
          s_tx_valid <= 1'b0;
        end
      end
    end
  endtask

  // Behave as the posted buffer
  always @(posedge clk) begin
    resp_t nr;
    if (rst_n) drive_step();
    nr = '{default: 0};
    if (!rst_n) begin
      pipe0 <= nr;
      pipe1 <= nr;
      m_rd_ready <= rd_ready_force == 1;

      // Drop the record on offer, or offer the first new one in the cycle rst_n rises
      s_skip_valid <= 1'b0;
      s_tx_valid <= offer_at_release && send_q.size() > 0;
      if (offer_at_release && send_q.size() > 0) s_tx_rec <= pack_rec(recs[send_q[0]]);

      // Offer and take no read in reset, its first cycle included
      check(!m_rd_valid, "read offered while rst_n is low");
      check(!(m_rd_valid && m_rd_ready), "read taken while rst_n is low");
    end else begin
      if (m_rd_valid && !m_rd_ready) last_nogrant = cycle;
      if (down) rd_q.delete();
      if (m_rd_valid && m_rd_ready) begin
        rd_t rd;
        if (rd_q.size() == 0) check(0, "unexpected read");
        else begin
          rd = rd_q.pop_front();
          check(
              m_rd_line == rd.line[6:0] && m_rd_last_dw == rd.last_dw[4:0] &&
                m_rd_slot == rd.slot[5:0] && m_rd_hold == rd.hold,
              $sformatf(
              "read line %0d/%0d last %0d/%0d hold %0d/%0d",
              m_rd_line,
              rd.line,
              m_rd_last_dw,
              rd.last_dw,
              m_rd_hold,
              rd.hold
              ));
          nr.valid = 1'b1;
          nr.id = rd.id;
          // The posted buffer returns the line rotated up by four DWs per step of m_rd_rotate
          for (int k = 0; k < 32; k++) begin
            nr.data[32*((k+4*int'(m_rd_rotate))%32)+:32] = ring[m_rd_line*32+k];
          end
          if (!quiet_errors && $urandom_range(99) < uncorrectable_pct)
            nr.uncorrectable[$urandom_range(15)] = 1'b1;
          nr.bad = rd.hold && !quiet_errors && ($urandom_range(99) < bad_pct);
          if (nr.bad || |(nr.uncorrectable & rd.used)) begin
            if (nr.bad) recs[rd.id].bad_seen = 1'b1;
            else begin
              if (recs[rd.id].err_first < 0) recs[rd.id].err_first = cycle + 2;
              recs[rd.id].err_last = cycle + 2;
            end
          end
          if (rd_q.size() == 0 || rd_q[0].id != rd.id) recs[rd.id].final_resp = cycle + 2;
        end
      end
      pipe0 <= nr;
      pipe1 <= pipe0;

      // Hold off only reads of cut-through records, whose payload may still be arriving
      begin
        int next_id;
        next_id = (rd_q.size() > 0) ? rd_q[0].id : ((send_q.size() > 0) ? send_q[0] : -1);
        if (next_id >= 0 && next_id == late_rest_id && rd_q.size() > 0 && !rd_q[0].first)
          m_rd_ready <= 1'b0;
        else if (next_id >= 0 && recs[next_id].cut) m_rd_ready <= ($urandom_range(99) < grant_pct);
        else m_rd_ready <= 1'b1;
      end
      if (m_rd_valid && m_rd_hold && !(m_rd_valid && m_rd_ready) && $urandom_range(1))
        m_rd_ready <= 1'b0;
      if (rd_ready_force >= 0) m_rd_ready <= rd_ready_force[0];
    end
  end

  // Offer completion lines, pausing only before a piece's first line
  always @(posedge clk) begin
    if (!rst_n) begin
      s_pl_valid <= 1'b0;
    end else begin
      bit keep;
      keep = s_pl_valid && !s_pl_ready;
      if (s_pl_valid && s_pl_ready) begin
        void'(pl_q.pop_front());
        lines_taken++;
      end
      if (!keep) begin
        if (pl_q.size() > 0 && !(pl_q[0].first && $urandom_range(99) < line_gap_pct)) begin
          s_pl_valid <= 1'b1;
          s_pl_data  <= pl_q[0].data;
          s_pl_last  <= pl_q[0].last;
        end else begin
          s_pl_valid <= 1'b0;
          s_pl_data  <= {32{32'hbadc0de5}};
          s_pl_last  <= 1'($urandom);
        end
      end
    end
  end

  always @(*) begin
    s_rd_valid = pipe1.valid;
    s_rd_data = pipe1.valid ? pipe1.data : {32{32'hdeadbeef}};
    s_rd_uncorrectable = pipe1.valid ? pipe1.uncorrectable : 16'hffff;
    s_rd_bad = pipe1.valid ? pipe1.bad : 1'b1;
  end

  // Sink the stream
  always @(posedge clk) begin
    if (tx_ready_force >= 0) m_tx_ready <= tx_ready_force[0];
    else if (rst_n) m_tx_ready <= ($urandom_range(99) < ready_pct);
  end

  task automatic finish_tlp();
    int   id;
    rec_t r;
    bit   lost_ok;
    tlps_seen++;
    forever begin
      if (tlp_q.size() == 0) begin
        check(0, "TLP with no expected record");
        return;
      end
      id = tlp_q.pop_front();
      r = recs[id];
      lost_ok = r.maybe_lost;
      if (cur_dw.size() >= 3 && cur_dw[0][31:15] == r.hdr[31:15] && cur_dw[0][13:0] == r.hdr[13:0] &&
          cur_dw[1] == r.hdr[63:32] && cur_dw[2] == r.hdr[95:64])
        break;
      if (!lost_ok) begin
        check(0, $sformatf("header mismatch id %0d got %h exp %h", id, cur_dw[0], r.hdr[31:0]));
        return;
      end
    end
    if (r.maybe_lost && cur_null) begin
      passed++;
      return;
    end
    begin
      bit exp_null;
      bit may_null;
      bit exp_ep;
      exp_null = r.bad_seen || (r.err_last >= 0 && cur_hdr_cycle < r.err_last);
      may_null = exp_null || (r.err_last >= 0 && cur_hdr_cycle <= r.err_last + 2);
      exp_ep   = (r.err_first >= 0) && !exp_null;
      if (cur_null) nullified_seen++;
      else if (cur_dw[0][14]) poisoned_seen++;
      if (cur_null) begin
        check(may_null, $sformatf(
              "unexpected nullify id %0d size %0d acc %0d hdr %0d err %0d bad %0d",
              id,
              cur_dw.size(),
              r.accept_cycle,
              cur_hdr_cycle,
              r.err_first,
              r.bad_seen
              ));
        refund_expected.push_back(id);
        null_exp++;
      end else begin
        check(!exp_null, $sformatf("missing nullify id %0d", id));
        check(cur_dw[0][14] == exp_ep, $sformatf(
              "EP %0d expected %0d id %0d", cur_dw[0][14], exp_ep, id));
        check(cur_dw.size() == r.hlen + r.len, $sformatf(
              "length %0d expected %0d id %0d", cur_dw.size(), r.hlen + r.len, id));
        if (r.hlen == 4) check(cur_dw[3] == r.hdr[127:96], "header DW3");
        if (cur_dw.size() == r.hlen + r.len) begin
          bit ok;
          ok = 1'b1;
          for (int k = 0; k < r.len; k++) begin
            bit [31:0] exp;
            if (r.src == `MKB_SRC_PBUF) exp = ring[(r.rdw+k)%4096];
            else if (r.src == `MKB_SRC_CPLBUF) exp = stream_dw[r.stream_base+k];
            else exp = r.data[32*k+:32];
            if (cur_dw[r.hlen+k] != exp) ok = 1'b0;
          end
          check(ok, $sformatf("payload id %0d len %0d rdw %0d", id, r.len, r.rdw));
          if (ok && r.src == `MKB_SRC_INLINE && r.chg_cls == 0 && r.len == 1)
            inline_posted_seen[r.hlen==4]++;
        end
      end
    end
  endtask

  // Find the record of a TLP from its header half
  function automatic int find_rec(input bit [511:0] half);
    foreach (tlp_q[k]) begin
      rec_t r;
      r = recs[tlp_q[k]];
      if (half[31:15] == r.hdr[31:15] && half[13:0] == r.hdr[13:0] && half[95:32] == r.hdr[95:32])
        return tlp_q[k];
    end
    return -1;
  endfunction

  // Tell whether the beat on the wire starts the TLP of a record
  function automatic bit starts_rec(input int id);
    for (int h = 0; h < 2; h++) begin
      if (m_tx_sop[h] && m_tx_data[512*h+32+:64] == recs[id].hdr[95:32]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A beat counts as sent from the first cycle it is presented, because it may not change after
  longint shown_since = 0;
  bit shown_reg = 1'b0;
  bit valid_seen_reg = 1'b0;
  bit [1:0] read_left_reg = 2'b00;
  bit [15:0] read_left_tag_reg = 16'd0;
  always @(posedge clk) begin
    if (m_tx_valid && !shown_reg) shown_since = cycle;
    shown_reg = m_tx_valid && !m_tx_ready;
    // Valid may drop inside a TLP only while cut-through payload has not arrived
    if (rst_n && in_tlp && !m_tx_valid && !down) begin
      bit waiting;
      waiting = cur_id >= 0 && recs[cur_id].cut &&
          (recs[cur_id].final_resp < 0 || cycle <= recs[cur_id].final_resp + 3);
      gaps_seen++;
      check(waiting, $sformatf(
            "valid dropped inside TLP id %0d cut %0d len %0d last response %0d",
            cur_id,
            (cur_id >= 0) ? recs[cur_id].cut : 1'b0,
            (cur_id >= 0) ? recs[cur_id].len : 0,
            (cur_id >= 0) ? recs[cur_id].final_resp : 0
            ));
    end
    // Read departures on the link, and parity discards of reads in free lanes
    // A read is reported in the lane of its header half in the cycle after its beat is taken.
    if (rst_n) begin
      for (int h = 0; h < 2; h++) begin
        bit [511:0] half;
        bit link_read;
        half = m_tx_data[512*h+:512];
        link_read = m_tx_valid && m_tx_ready && m_tx_sop[h] && !half[30] && half[28:24] == 5'd0;
        if (link_read) begin
          check(reads_owed.exists(int'(half[47:40])) && reads_owed[int'(half[47:40])] > 0,
                "a read leaves once");
          if (reads_owed.exists(int'(half[47:40]))) reads_owed[int'(half[47:40])]--;
        end
        if (read_left_reg[h]) begin
          check(m_dep_valid[h] && m_dep_tag[8*h+:8] == read_left_tag_reg[8*h+:8], $sformatf(
                "read departure in lane %0d, valid %0d tag %h expected %h",
                h,
                m_dep_valid[h],
                m_dep_tag[8*h+:8],
                read_left_tag_reg[8*h+:8]
                ));
          deps_seen++;
        end else if (m_dep_valid[h]) begin
          if (dep_hold_q.size() > 0 && m_dep_tag[8*h+:8] == 8'(dep_hold_q[0])) begin
            void'(dep_hold_q.pop_front());
            dep_holds_seen++;
          end else if (reads_owed.exists(
                  int'(m_dep_tag[8*h+:8])
              ) && reads_owed[int'(m_dep_tag[8*h+:8])] > 0) begin
            check(after_down, "a read is reported gone only after a link down");
            reads_owed[int'(m_dep_tag[8*h+:8])]--;
            reads_gone++;
          end else begin
            check(0, $sformatf("report in lane %0d of tag %h with no read", h, m_dep_tag[8*h+:8]));
          end
        end
        read_left_reg[h] = link_read;
        read_left_tag_reg[8*h+:8] = half[47:40];
      end
    end else begin
      read_left_reg = 2'b00;
    end

    // The down input rises a cycle after the link drops, so its cycle may already belong to the
    // next link after a one-cycle link-down. No beat may be offered in it.
    if (rst_n && down) begin
      check(!m_tx_valid, "beat offered in a cycle of link down");
      if (valid_seen_reg && m_tx_sop != 2'b00) offered_at_down++;
    end

    // Offer and take no beat in reset, its first cycle included
    if (!rst_n) begin
      reset_cycles_seen++;
      check(!m_tx_valid, "beat offered while rst_n is low");
      check(!(m_tx_valid && m_tx_ready), "beat taken while rst_n is low");
    end

    // Count a start at the head as on offer when the stream was flowing in the cycle before
    valid_seen_reg = rst_n && m_tx_valid;

    if (rst_n && m_tx_valid && m_tx_ready) begin
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      beats_seen++;

      // A beat taken with no TLP open starts one in its first half
      check(in_tlp || m_tx_sop[0], "beat with no TLP open on the wire");
      for (int h = 0; h < 2; h++) begin
        int lim;
        if (m_tx_sop[h]) begin
          check(!in_tlp, "sop inside a TLP");
          in_tlp = 1'b1;
          cur_dw.delete();
          cur_hdr_cycle = shown_since;
          cur_id = find_rec(m_tx_data[512*h+:512]);
          if (cur_id >= 0 && recs[cur_id].owes_drop) begin
            recs[cur_id].owes_drop = 1'b0;
            drops_owed--;
          end
          check(!(after_down && cur_id >= 0 && recs[cur_id].maybe_lost),
                "queued TLP started after link down");
        end
        if (in_tlp) begin
          lim = m_tx_eop[h] ? m_tx_last_dw[4*h+:4] : 15;
          for (int k = 0; k <= lim; k++) cur_dw.push_back(m_tx_data[512*h+32*k+:32]);
        end
        check(!m_tx_nullify[h] || m_tx_eop[h], "nullify without eop");
        if (m_tx_eop[h]) begin
          check(in_tlp, "eop outside a TLP");
          cur_null = m_tx_nullify[h];
          if (in_tlp) finish_tlp();
          in_tlp = 1'b0;
          cur_id = -1;
        end
      end
    end

    // Abandon the TLP open on the wire, which the data link layer drops with the link. It is
    // counted as nullified.
    if (rst_n && down) begin
      after_down = 1'b1;
      if (in_tlp) begin
        abandoned_seen++;
        null_exp++;
      end
      in_tlp = 1'b0;
      cur_id = -1;
    end
  end

  // Check releases, take-backs and events
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_release_valid) begin
        if (rel_q.size() == 0) check(0, "unexpected release");
        else begin
          int id;
          id = rel_q.pop_front();
          check(m_release_slot == recs[id].slot, "release slot");
          check(recs[id].final_resp < 0 || recs[id].final_resp <= cycle,
                "release before last line");
        end
      end
      if (m_refund_valid)
        refund_seen.push_back(take_back_key(m_refund_class, m_refund_hdr, m_refund_data));
      check((m_evt_local & ~(16'd1 << `MKB_EVT_HDR_PARITY)) == '0, "only HDR_PARITY is local");
      check(!(m_evt[`MKB_EVT_HDR_PARITY] && m_evt_local[`MKB_EVT_HDR_PARITY]),
            "one side counts a parity discard");
      check(m_log_valid == (m_evt[`MKB_EVT_HDR_PARITY] || m_evt_local[`MKB_EVT_HDR_PARITY]),
            "every parity discard is logged");
      if (m_evt[`MKB_EVT_HDR_PARITY] || m_evt_local[`MKB_EVT_HDR_PARITY]) begin
        parity_evts++;
        if (parity_q.size() == 0) check(0, "parity discard with no bad record");
        else begin
          int id;
          id = parity_q.pop_front();
          // Completions and posted TLPs made on this side count here
          begin
            bit own;
            own = recs[id].chg_cls == 2 || (recs[id].chg_cls == 0 && recs[id].src != `MKB_SRC_PBUF);
            check(m_evt_local[`MKB_EVT_HDR_PARITY] == own && m_log_local == own, $sformatf(
                  "parity discard of class %0d source %0d counted on the wrong side",
                  recs[id].chg_cls,
                  recs[id].src
                  ));
            if (own) local_parity_seen++;
            if (own && recs[id].chg_cls == 0) own_posted_parity_seen++;
          end
          check(m_log_code == 4'd3 && m_log_hdr == recs[id].hdr, "parity log code and header");
        end
      end
      if (m_evt[`MKB_EVT_TX_NULLIFIED]) null_evts++;
      if (m_evt[`MKB_EVT_PEER_DROP]) begin
        check(after_down, "PEER_DROP only after a link down");
        drop_evts++;
      end
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) begin
        $display("tb_mkb_tx: watchdog at cycle %0d", cycle);
        $fatal(1, "tb_mkb_tx: watchdog");
      end
    end
  end

  function automatic int live_tlps();
    int n;
    n = 0;
    foreach (tlp_q[k]) if (!recs[tlp_q[k]].maybe_lost) n++;
    return n;
  endfunction

  task automatic wait_drain(input int limit);
    int n;
    n = 0;
    while ((send_q.size() > 0 || live_tlps() > 0 || rel_q.size() > 0 || s_tx_valid ||
            pl_q.size() > 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    tlp_q = tlp_q.find(x) with (!recs[x].maybe_lost);
    check(n < limit, $sformatf(
          "drain timeout, %0d TLPs and %0d lines left", tlp_q.size(), pl_q.size()));
    repeat (20) @(posedge clk);
  endtask

  task automatic check_takebacks(input string phase, input bit exact);
    if (exact) begin
      foreach (refund_expected[k])
      refund_expected[k] = take_back_key(
          recs[refund_expected[k]].chg_cls,
          recs[refund_expected[k]].chg_hdr,
          recs[refund_expected[k]].chg_data
      );
      refund_expected.sort();
      refund_seen.sort();
      check(refund_seen.size() == refund_expected.size(), $sformatf(
            "%s take-back count %0d expected %0d", phase, refund_seen.size(), refund_expected.size()
            ));
      for (int k = 0; k < refund_seen.size() && k < refund_expected.size(); k++)
      check(refund_seen[k] == refund_expected[k], $sformatf("%s take-back %0d", phase, k));
      check(parity_evts == parity_exp, $sformatf(
            "%s HDR_PARITY %0d expected %0d", phase, parity_evts, parity_exp));
    end

    // Every forwarded write thrown away before its first beat left is counted once
    repeat (64) @(posedge clk);
    check(drop_evts == drops_owed, $sformatf(
          "%s PEER_DROP %0d expected %0d", phase, drop_evts, drops_owed));
    drops_seen += drop_evts;
    drop_evts = 0;
    drops_owed = 0;

    // A nullified TLP still queued at link down is counted but never reaches the link
    if (exact) begin
      check(null_evts == null_exp, $sformatf(
            "%s TX_NULLIFIED %0d expected %0d", phase, null_evts, null_exp));
    end else begin
      check(null_evts >= null_exp, $sformatf(
            "%s TX_NULLIFIED %0d, at least %0d expected", phase, null_evts, null_exp));
    end
    refund_seen.delete();
    refund_expected.delete();
    parity_evts = 0;
    parity_exp = 0;
    null_evts = 0;
    null_exp = 0;
  endtask

  // Corrupt a header after its parity was made, in Length, Type or a parity bit
  function automatic void corrupt(inout rec_t r);
    int bit_index;
    case ($urandom_range(
        2
    ))
      0: begin
        bit_index = $urandom_range(9, 0);
        r.hdr[bit_index] = ~r.hdr[bit_index];
      end
      1: begin
        bit_index = $urandom_range(28, 24);
        r.hdr[bit_index] = ~r.hdr[bit_index];
      end
      default: begin
        bit_index = $urandom_range(r.hlen - 1);
        r.hpar[bit_index] = ~r.hpar[bit_index];
      end
    endcase
    r.bad_par  = 1'b1;
    r.reported = $urandom_range(2) == 0;
  endfunction

  // Forget the traffic in flight, as a reset of the whole bridge does
  task automatic forget_traffic();
    send_q.delete();
    tlp_q.delete();
    rd_q.delete();
    rel_q.delete();
    pl_q.delete();
    parity_q.delete();
    dep_hold_q.delete();
    reads_owed.delete();
    refund_expected.delete();
    refund_seen.delete();
    parity_evts = 0;
    parity_exp = 0;
    null_evts = 0;
    null_exp = 0;
    drop_evts = 0;
    drops_owed = 0;
    in_tlp = 1'b0;
    cur_dw.delete();
    cur_id = -1;
    late_rest_id = -1;
  endtask

  // Random record mix with the ring written sequentially
  int ring_ptr = 0;
  task automatic random_recs(input int n);
    for (int k = 0; k < n; k++) begin
      rec_t r;
      int   kind;
      int   len;
      kind = $urandom_range(11);
      if (kind >= 10) begin
        if ($urandom_range(9) == 0) add_skip($urandom_range(64, 1));
        len = ($urandom_range(7) == 0) ? $urandom_range(128, 1) : $urandom_range(64, 1);
        r   = make_rec(`MKB_SRC_CPLBUF, len, 0, 1'b0);
      end else if (kind < 6) begin
        len = ($urandom_range(3) == 0) ? $urandom_range(128, 1) : $urandom_range(20, 1);
        if ($urandom_range(4) == 0) ring_ptr = ring_ptr + $urandom_range(40);
        r = make_rec(`MKB_SRC_PBUF, len, ring_ptr % 4096, $urandom_range(1));
        ring_ptr = ring_ptr + len;
      end else if (kind < 8) begin
        r = make_rec(`MKB_SRC_INLINE, $urandom_range(2, 1), 0, $urandom_range(1));
      end else begin
        r = make_rec(`MKB_SRC_NONE, 0, 0, $urandom_range(1));
      end
      if ($urandom_range(99) < 3) corrupt(r);
      add_rec(r);
    end
  endtask

  initial begin
    int tlps_before;
    longint t0;
    longint t_accept;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_mkb_tx: seed %0d", seed);
    for (int k = 0; k < 4096; k++) ring[k] = $urandom;

    // Reset
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Latency of a 64-byte write on an idle unit
    $display("tb_mkb_tx: latency");
    grant_pct = 100;
    ready_pct = 100;
    quiet_errors = 1'b1;
    for (int w = 0; w < 2; w++) begin
      rec_t r;
      r = make_rec(`MKB_SRC_PBUF, 16, 512 + 64 * w, w[0]);
      r.cut = 1'b0;
      add_rec(r);
      @(posedge clk iff (s_tx_valid && s_tx_ready));
      t_accept = cycle;
      @(posedge clk iff m_tx_valid);
      $display("tb_mkb_tx: %0d-DW header, %0d cycles from accept to first beat", r.hlen,
               cycle - t_accept);
      check(cycle - t_accept <= 5, "64-byte write latency over budget");
      wait_drain(200);
    end

    // Throughput of back-to-back 256-byte writes
    for (int off = 0; off < 2; off++) begin
      $display("tb_mkb_tx: throughput, payload offset %0d DW", off * 4);
      first_beat_cycle = -1;
      beats_seen = 0;
      tlps_before = tlps_seen;
      for (int k = 0; k < 200; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_PBUF, 64, (off * 4 + 64 * k) % 4096, k[0]);
        r.cut = 1'b0;
        add_rec(r);
      end
      wait_drain(5000);
      $display("tb_mkb_tx: %0d TLPs in %0d cycles, %0.2f beats per TLP", tlps_seen - tlps_before,
               last_beat_cycle - first_beat_cycle + 1,
               real'(last_beat_cycle - first_beat_cycle + 1) / real'(tlps_seen - tlps_before));
      if (off == 0)
        check(
            real'(last_beat_cycle - first_beat_cycle + 1) / real'(tlps_seen - tlps_before) <= 2.55,
            "aligned 256-byte throughput");
      else
        check(
            real'(last_beat_cycle - first_beat_cycle + 1) / real'(tlps_seen - tlps_before) <= 3.05,
            "unaligned 256-byte throughput");
    end
    check_takebacks("throughput", 1'b1);

    // Throughput of 256-byte completion pieces, alone and between 256-byte writes
    for (int mix = 0; mix < 2; mix++) begin
      if (mix) $display("tb_mkb_tx: throughput, 256-byte completions between writes");
      else $display("tb_mkb_tx: throughput, 256-byte completions");
      first_beat_cycle = -1;
      tlps_before = tlps_seen;
      for (int k = 0; k < 200; k++) begin
        rec_t r;
        if (mix && k[0]) begin
          r = make_rec(`MKB_SRC_PBUF, 64, (64 * k) % 4096, 1'b0);
          r.cut = 1'b0;
        end else begin
          r = make_rec(`MKB_SRC_CPLBUF, 64, 0, 1'b0);
        end
        add_rec(r);
      end
      wait_drain(5000);
      $display("tb_mkb_tx: %0d TLPs in %0d cycles, %0.2f beats per TLP", tlps_seen - tlps_before,
               last_beat_cycle - first_beat_cycle + 1,
               real'(last_beat_cycle - first_beat_cycle + 1) / real'(tlps_seen - tlps_before));
      check(real'(last_beat_cycle - first_beat_cycle + 1) / real'(tlps_seen - tlps_before) <= 2.55,
            "256-byte completion throughput");
    end
    check_takebacks("completion throughput", 1'b1);

    // Pieces dropped ahead of tx, and a piece discarded here for parity
    $display("tb_mkb_tx: skipped completion pieces");
    for (int round = 0; round < 20; round++) begin
      rec_t r;
      ready_pct = 40 + $urandom_range(60);
      line_gap_pct = $urandom_range(50);
      r = make_rec(`MKB_SRC_CPLBUF, $urandom_range(64, 1), 0, 1'b0);
      add_rec(r);
      repeat ($urandom_range(2)) add_skip($urandom_range(96, 1));
      r = make_rec(`MKB_SRC_CPLBUF, $urandom_range(64, 1), 0, 1'b0);
      if (round % 3 == 0) corrupt(r);
      add_rec(r);
      r = make_rec(`MKB_SRC_PBUF, $urandom_range(40, 1), ring_ptr % 4096, 1'b0);
      ring_ptr = ring_ptr + r.len;
      add_rec(r);
      r = make_rec(`MKB_SRC_CPLBUF, $urandom_range(64, 33), 0, 1'b0);
      add_rec(r);
      if (round % 4 == 1) add_skip($urandom_range(64, 1));
    end
    wait_drain(20000);
    check_takebacks("skipped pieces", 1'b1);
    line_gap_pct = 0;

    // Reset in mid-traffic for 1 to 8 cycles with a beat on offer and the link ready throughout
    // The readies are held low until a beat, and where one comes a read, waits, so that both are
    // still on offer as rst_n falls. Both readies are then held high through the reset. The forces
    // are set with nonblocking assignments, so the models see them from the next edge on.
    quiet_errors = 1'b0;
    for (int round = 0; round < 8; round++) begin
      int   waited;
      bit   read_held;
      rec_t r;
      grant_pct = 60 + $urandom_range(40);
      ready_pct = 50 + $urandom_range(50);
      $display("tb_mkb_tx: %0d-cycle reset in mid-traffic", round + 1);
      random_recs(16);
      repeat ($urandom_range(25, 5)) @(posedge clk);

      // Stall both ports until a beat and a read wait, or else a beat alone
      tx_ready_force <= 0;
      rd_ready_force <= 0;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        read_held = m_rd_valid && !m_rd_ready && rd_ready_force == 0;
      end while (!(m_tx_valid && !m_tx_ready && read_held) && waited < 32);
      // Release the read port where no beat came, because a held read can keep the next beat back
      if (!(m_tx_valid && !m_tx_ready)) begin
        rd_ready_force <= -1;
        read_held = 1'b0;
        while (!(m_tx_valid && !m_tx_ready) && waited < 400) begin
          @(posedge clk);
          waited++;
        end
      end
      check(m_tx_valid && !m_tx_ready, "a beat waits on the link as rst_n falls");
      if (m_tx_valid) resets_with_beat++;
      if (read_held) resets_with_read++;

      // Drop rst_n with both readies high
      tx_ready_force <= 1;
      rd_ready_force <= 1;
      @(posedge clk);
      rst_n <= 1'b0;

      // Forget the old traffic half a cycle later, once the last cycle before the reset is checked
      #1;
      forget_traffic();

      // Queue new traffic, the first record offered in the first cycle after the reset
      r = make_rec(`MKB_SRC_PBUF, $urandom_range(40, 1), ring_ptr % 4096, $urandom_range(1));
      ring_ptr = ring_ptr + r.len;
      add_rec(r);
      random_recs(24);
      repeat (round) @(posedge clk);
      offer_at_release <= 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      offer_at_release <= 1'b0;
      tx_ready_force <= -1;
      rd_ready_force <= -1;
      @(posedge clk);
      if (s_tx_valid && s_tx_ready) first_cycle_takes++;

      // Check the new traffic from a clean state
      wait_drain(20000);
      check_takebacks("reset in mid-traffic", 1'b1);
    end
    $display("tb_mkb_tx: %0d resets with a beat and %0d with a read on offer, %0d cycles in reset",
             resets_with_beat, resets_with_read, reset_cycles_seen);
    $display("tb_mkb_tx: %0d of 8 records offered in the first cycle after a reset taken in it",
             first_cycle_takes);
    check(resets_with_read >= 2, "a read was on offer at two resets or more");

    // Random traffic with errors and backpressure
    quiet_errors = 1'b0;
    for (int round = 0; round < 6; round++) begin
      grant_pct = (round % 3 == 0) ? 100 : 40 + $urandom_range(50);
      ready_pct = (round % 2 == 0) ? 100 : 30 + $urandom_range(60);
      line_gap_pct = (round % 3 == 1) ? 30 : 0;
      $display("tb_mkb_tx: random round %0d, grant %0d%%, ready %0d%%, line gaps %0d%%", round,
               grant_pct, ready_pct, line_gap_pct);
      random_recs(300);
      wait_drain(60000);
      check_takebacks("random", 1'b1);
    end

    // Length and Type hit between order and tx, mixed with good records
    $display("tb_mkb_tx: header flips in Length and Type");
    quiet_errors = 1'b1;
    grant_pct = 100;
    ready_pct = 100;
    for (int k = 0; k < 60; k++) begin
      rec_t r;
      int   src;
      src = (k % 3 == 0) ? `MKB_SRC_PBUF : ((k % 3 == 1) ? `MKB_SRC_INLINE : `MKB_SRC_NONE);
      r = make_rec(
          src,
          (src == `MKB_SRC_PBUF) ? $urandom_range(
              64, 1
          ) : $urandom_range(
              2, 1
          ),
          ring_ptr % 4096,
          $urandom_range(
              1)
      );
      ring_ptr = ring_ptr + r.len;
      if (k % 2 == 0) begin
        int bit_index;
        bit_index = ((k / 2) % 2 == 0) ? $urandom_range(9, 0) : $urandom_range(28, 24);
        r.hdr[bit_index] = ~r.hdr[bit_index];
        r.bad_par = 1'b1;
      end
      add_rec(r);
    end
    wait_drain(5000);
    check_takebacks("header flips", 1'b1);
    quiet_errors = 1'b0;

    // A TLP ending mid-beat must leave alone even when a discarded record follows it
    $display("tb_mkb_tx: half-beat tail behind a discarded record");
    grant_pct = 100;
    quiet_errors = 1'b1;
    for (int v = 0; v < 2; v++) begin
      rec_t r;
      ready_pct = 0;
      repeat (4) @(posedge clk);
      r = make_rec(`MKB_SRC_PBUF, 61 - 16 * v, 1024, 1'b0);
      r.cut = 1'b0;
      add_rec(r);
      r = make_rec(`MKB_SRC_PBUF, 13, 1100, 1'b0);
      r.cut = 1'b0;
      add_rec(r);
      r = make_rec(`MKB_SRC_NONE, 0, 0, 1'b0);
      r.hpar[0] = ~r.hpar[0];
      r.bad_par = 1'b1;
      add_rec(r);
      while (send_q.size() > 0) @(posedge clk);
      repeat (20) @(posedge clk);
      ready_pct = 100;
      wait_drain(200);
    end
    check_takebacks("half tail", 1'b1);

    // A cut-through TLP whose first line only partly fills the tail beat of the TLP before it
    $display("tb_mkb_tx: cut-through TLP behind a half-beat tail");
    for (int v = 0; v < 2; v++) begin
      rec_t r;
      ready_pct = 0;
      repeat (4) @(posedge clk);
      r = make_rec(`MKB_SRC_PBUF, 45 - 16 * v, 1024, 1'b0);
      r.cut = 1'b0;
      add_rec(r);
      r = make_rec(`MKB_SRC_PBUF, 29, 1100, 1'b0);
      r.cut = 1'b0;
      add_rec(r);
      r = make_rec(`MKB_SRC_PBUF, 20, 1180, 1'b0);
      r.cut = 1'b1;
      add_rec(r);
      late_rest_id = recs.size() - 1;
      while (send_q.size() > 0) @(posedge clk);
      repeat (15) @(posedge clk);
      ready_pct = 100;
      repeat (20) @(posedge clk);
      late_rest_id = -1;
      wait_drain(200);
    end
    check_takebacks("cut behind tail", 1'b1);

    // Records of every kind behind a full beat queue
    // A record is taken only while a slot could be issued, so one that issues nothing waits too.
    $display("tb_mkb_tx: records of every kind behind a held-off link");
    grant_pct = 100;
    ready_pct = 0;
    repeat (4) @(posedge clk);
    begin
      int filled;
      int refused;
      filled = 0;
      for (int k = 0; k < 40 && s_tx_ready; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_NONE, 0, 0, 1'b0);
        add_rec(r);
        for (int t = 0; t < 200 && send_q.size() > 0; t++) @(posedge clk);
        repeat (3) @(posedge clk);
        filled++;
      end
      check(!s_tx_ready, "the beat queue fills while the link is held off");
      $display("tb_mkb_tx: %0d completions without data fill the beat queue", filled);
      for (int k = 0; k < 2; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_NONE, 0, 0, 1'b0);
        r.retire = 1'b1;
        add_rec(r);
        r = make_rec(`MKB_SRC_PBUF, $urandom_range(12, 1), ring_ptr % 4096, 1'b0);
        r.cut = 1'b0;
        ring_ptr = ring_ptr + r.len;
        corrupt(r);
        add_rec(r);
        r = make_rec(`MKB_SRC_CPLBUF, $urandom_range(64, 1), 0, 1'b0);
        add_rec(r);
      end
      refused = 0;
      for (int k = 0; k < 200; k++) begin
        @(posedge clk);
        check(!(s_tx_valid && s_tx_ready), "a record is taken while the beat queue is full");
        if (s_tx_valid) refused++;
      end
      check(refused > 0, "a record waits behind the full beat queue");
      $display("tb_mkb_tx: a retire record waited %0d cycles", refused);
    end
    ready_pct = 100;
    wait_drain(5000);
    check_takebacks("records behind a full queue", 1'b1);
    quiet_errors = 1'b0;

    // Link down while a piece waits between its lines, then pieces behind it
    for (int round = 0; round < 4; round++) begin
      int waited;
      $display("tb_mkb_tx: link down inside a completion piece, round %0d", round);
      ready_pct = 0;
      repeat (4) @(posedge clk);
      for (int k = 0; k < 6; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_CPLBUF, $urandom_range(128, 65), 0, 1'b0);
        add_rec(r);
      end
      waited = 0;
      while (!(dut.held_busy_reg && dut.held_stream_reg) && waited < 400) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 400, "a completion piece waits between its lines");
      repeat (round) @(posedge clk);
      after_down = 1'b0;
      down <= 1'b1;
      @(posedge clk);
      foreach (tlp_q[k]) recs[tlp_q[k]].maybe_lost = 1'b1;
      down <= 1'b0;
      ready_pct = 100;
      for (int k = 0; k < 4; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_CPLBUF, $urandom_range(128, 1), 0, 1'b0);
        add_rec(r);
      end
      wait_drain(5000);
      check_takebacks("down in a piece", 1'b0);
    end

    // Link down with reads queued, then reads behind it
    for (int round = 0; round < 3; round++) begin
      $display("tb_mkb_tx: link down with reads queued, round %0d", round);
      ready_pct = 0;
      repeat (4) @(posedge clk);
      for (int k = 0; k < 24; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_NONE, 0, 0, $urandom_range(1));
        r.hdr[31:24] = {r.hlen == 4 ? `MKB_FMT_4DW : `MKB_FMT_3DW, `MKB_TYPE_MEM};
        r.hpar = hpar_of(r.hdr);
        r.chg_cls = 1;
        r.chg_data = 0;
        add_rec(r);
      end
      repeat (150 + 5 * round) @(posedge clk);
      after_down = 1'b0;
      down <= 1'b1;
      @(posedge clk);
      foreach (tlp_q[k]) recs[tlp_q[k]].maybe_lost = 1'b1;
      repeat (round) @(posedge clk);
      down <= 1'b0;
      ready_pct = 100;
      wait_drain(5000);
      check_takebacks("down with reads", 1'b0);
    end

    // Link down with forwarded writes queued between issue and the link
    for (int round = 0; round < 4; round++) begin
      int owed;
      $display("tb_mkb_tx: link down with writes queued, round %0d", round);
      grant_pct = 100;
      ready_pct = 0;
      repeat (4) @(posedge clk);
      for (int k = 0; k < 16; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_PBUF, (k % 5 == 4) ? $urandom_range(48, 33) : $urandom_range(12, 1),
                     ring_ptr % 4096, $urandom_range(1));
        r.cut = 1'b0;
        r.last = k % 4 != 3;
        ring_ptr = ring_ptr + r.len;
        add_rec(r);
      end

      // Wait for the writes to queue up, because the driver offers records slowly while the
      // link is held off
      for (int k = 0; k < 240 && (k < 60 || drops_owed < 6); k++) @(posedge clk);
      ready_pct = (round % 2) ? 100 : 0;
      repeat (round) @(posedge clk);
      owed = drops_owed;
      after_down = 1'b0;
      down <= 1'b1;
      @(posedge clk);
      foreach (tlp_q[k]) recs[tlp_q[k]].maybe_lost = 1'b1;
      repeat (round % 3) @(posedge clk);
      down <= 1'b0;
      ready_pct = 100;
      wait_drain(5000);
      $display("tb_mkb_tx: %0d writes waiting when the link went down", owed);
      check(round % 2 == 1 || owed >= 4, "writes wait between issue and the link at the down");
      check_takebacks("down with writes", 1'b0);
    end

    // Link down in mid-traffic
    for (int round = 0; round < 4; round++) begin
      $display("tb_mkb_tx: link down round %0d", round);
      grant_pct = 60 + $urandom_range(40);
      ready_pct = 50 + $urandom_range(50);
      random_recs(150);
      repeat ($urandom_range(200, 20)) @(posedge clk);
      after_down = 1'b0;
      down <= 1'b1;
      $display("tb_mkb_tx: down at cycle %0d", cycle);
      @(posedge clk);
      foreach (tlp_q[k]) recs[tlp_q[k]].maybe_lost = 1'b1;
      repeat ($urandom_range(3)) @(posedge clk);
      down <= 1'b0;
      wait_drain(60000);
      check_takebacks("down", 1'b0);
      check(!in_tlp, "TLP left open after link down");
    end

    // Short link down while completions without data stream out, so a beat is on offer as it falls
    for (int round = 0; round < 6; round++) begin
      int offered;
      $display("tb_mkb_tx: %0d-cycle link down under completions, round %0d", 1 + round % 2, round);
      grant_pct = 100;
      ready_pct = 100;
      for (int k = 0; k < 24; k++) begin
        rec_t r;
        r = make_rec(`MKB_SRC_NONE, 0, 0, 1'b0);
        r.hdr[31:24] = {`MKB_FMT_3DW, `MKB_TYPE_CPL};
        r.hdr[127:96] = 32'd0;
        r.hlen = 3;
        r.hpar = hpar_of(r.hdr);
        r.chg_cls = 2;
        r.chg_data = 0;
        add_rec(r);
      end
      @(posedge clk iff (m_tx_valid && m_tx_sop != 2'b00));
      repeat (round / 2) @(posedge clk);
      offered = offered_at_down;
      after_down = 1'b0;
      down <= 1'b1;
      @(posedge clk);
      foreach (tlp_q[k]) recs[tlp_q[k]].maybe_lost = 1'b1;
      repeat (round % 2) @(posedge clk);
      down <= 1'b0;
      wait_drain(5000);
      check(offered_at_down > offered, "a completion was on offer as the link went down");
      check_takebacks("short down under completions", 1'b0);
    end

    // Short link-down and hot reset with a TLP of several beats open on the wire
    // The down input is a register of link_up low or hot_reset high, so a link down for n cycles
    // raises it for the n cycles after the link fell, and a hot reset pulse for one. The link is
    // up again in the last of those cycles, so from the first cycle of down on nothing of the old
    // link may be offered.
    quiet_errors = 1'b1;
    for (int src = 0; src < 2; src++) begin
      for (int event_kind = 0; event_kind < 4; event_kind++) begin
        int length;
        int abandoned_before;
        int trials;
        string kind_name;
        string event_name;
        length = event_kind + 1;
        if (event_kind == 3) length = 1;
        abandoned_before = abandoned_seen;
        trials = 0;
        kind_name = "cut-through write";
        if (src) kind_name = "completion";
        event_name = $sformatf("%0d-cycle link down", length);
        if (event_kind == 3) event_name = "hot reset pulse";
        $display("tb_mkb_tx: %s open at a %s", kind_name, event_name);
        for (int lead = 0; lead < 2; lead++) begin
          for (int offset = 0; offset < 6; offset++) begin
            rec_t r;
            int id;
            int waited;
            grant_pct = (offset % 2) ? 60 : 100;
            ready_pct = (lead && offset >= 3) ? 60 : 100;

            // Let a one-DW write go first, so the long TLP starts in either half
            if (lead) begin
              r = make_rec(`MKB_SRC_INLINE, 1, 0, 1'b0);
              add_rec(r);
            end
            if (src) begin
              r = make_rec(`MKB_SRC_CPLBUF, $urandom_range(124, 97), 0, 1'b0);
            end else begin
              r = make_rec(`MKB_SRC_PBUF, $urandom_range(124, 97), ring_ptr % 4096, 1'b0);
              r.cut  = 1'b1;
              r.last = 1'b1;
              ring_ptr = ring_ptr + r.len;
            end
            add_rec(r);
            id = recs.size() - 1;

            // Wait for its first beat to be taken, then for the offset
            waited = 0;
            while (!(m_tx_valid && m_tx_ready && starts_rec(id)) && waited < 400) begin
              @(posedge clk);
              waited++;
            end
            check(waited < 400, "long TLP started before the down");
            repeat (offset) @(posedge clk);

            // Take the link down
            after_down = 1'b0;
            down <= 1'b1;
            @(posedge clk);
            foreach (tlp_q[k]) recs[tlp_q[k]].maybe_lost = 1'b1;
            repeat (length - 1) @(posedge clk);
            down <= 1'b0;
            trials++;

            // Send whole TLPs of every kind on the new link
            r = make_rec(`MKB_SRC_PBUF, $urandom_range(80, 40), ring_ptr % 4096, 1'b0);
            r.cut  = 1'b1;
            r.last = 1'b1;
            ring_ptr = ring_ptr + r.len;
            add_rec(r);
            add_rec(make_rec(`MKB_SRC_CPLBUF, $urandom_range(80, 33), 0, 1'b0));
            add_rec(make_rec(`MKB_SRC_INLINE, $urandom_range(2, 1), 0, 1'b0));
            add_rec(make_rec(`MKB_SRC_NONE, 0, 0, 1'b0));
            wait_drain(5000);
            check(!in_tlp, "TLP left open after the new link's TLPs");
          end
        end
        $display("tb_mkb_tx: %0d of %0d downs abandoned an open TLP", abandoned_seen - abandoned_before,
                 trials);
        check(abandoned_seen - abandoned_before >= trials / 2, "a TLP was open at most of the downs");
        check_takebacks("abandoned TLP", 1'b1);
      end
    end
    quiet_errors = 1'b0;

    $display("tb_mkb_tx: %0d TLPs, %0d poisoned, %0d nullified, %0d cycles of valid low in a TLP",
             tlps_seen, poisoned_seen, nullified_seen, gaps_seen);
    $display("tb_mkb_tx: %0d completion lines, %0d read departures, %0d reads discarded for parity",
             lines_taken, deps_seen, dep_holds_seen);
    $display("tb_mkb_tx: %0d parity discards counted on the completion side", local_parity_seen);
    $display("tb_mkb_tx: one-DW inline posted writes %0d with 3-DW and %0d with 4-DW headers",
             inline_posted_seen[0], inline_posted_seen[1]);
    $display("tb_mkb_tx: %0d parity discards of posted TLPs made on this side",
             own_posted_parity_seen);
    check(inline_posted_seen[0] > 10 && inline_posted_seen[1] > 10,
          "one-DW inline posted writes of both header sizes sent");
    check(parity_q.size() == 0, "every parity discard was counted");
    check(dep_hold_q.size() == 0, "every read discarded for parity was reported");
    foreach (reads_owed[tag]) begin
      check(reads_owed[tag] == 0, $sformatf("read with tag %h reported exactly once", tag));
    end
    check(reads_gone > 20, "reads thrown away at a link down were reported");
    $display("tb_mkb_tx: %0d forwarded writes counted as PEER_DROP at a link down", drops_seen);
    check(drops_seen > 10, "forwarded writes thrown away at a link down were counted");
    $display("tb_mkb_tx: %0d reads reported gone after a link down", reads_gone);
    check(deps_seen > 100 && dep_holds_seen > 0 && local_parity_seen > 0,
          "reads, parity-discarded reads and completion parity discards were all seen");
    $display("tb_mkb_tx: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_tx: failures");
    $finish;
  end

endmodule
