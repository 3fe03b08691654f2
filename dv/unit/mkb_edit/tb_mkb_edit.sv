// mkb_edit unit testbench

`include "mkb_defs.vh"

module tb_mkb_edit;

  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic down = 1'b0;
  logic [`MKB_FCFG_W-1:0] fcfg = '0;
  logic s_pi_valid = 1'b0;
  logic s_pi_ready;
  logic [`MKB_PI_W-1:0] s_pi_rec = '0;
  logic s_lr_valid = 1'b0;
  logic s_lr_ready;
  logic [`MKB_LR_W-1:0] s_lr_rec = '0;
  logic m_pq_valid;
  logic m_pq_ready = 1'b0;
  logic [`MKB_Q_W-1:0] m_pq_rec;
  logic m_lq_valid;
  logic m_lq_ready = 1'b0;
  logic [`MKB_Q_W-1:0] m_lq_rec;
  logic s_ri_valid = 1'b0;
  logic s_ri_ready;
  logic [`MKB_RI_W-1:0] s_ri_rec = '0;
  logic s_cp_valid = 1'b0;
  logic s_cp_ready;
  logic [`MKB_CP_W-1:0] s_cp_rec = '0;
  logic m_nq_valid;
  logic m_nq_ready = 1'b0;
  logic [`MKB_Q_W-1:0] m_nq_rec;
  logic m_cq_valid;
  logic m_cq_ready = 1'b0;
  logic [`MKB_Q_W-1:0] m_cq_rec;
  logic [`MKB_EVT_N-1:0] m_evt;
  logic [`MKB_EVT_N-1:0] m_evt_local;
  logic m_log_valid;
  logic m_log_local;
  logic [`MKB_LOG_CODE_W-1:0] m_log_code;
  logic [`MKB_HDR_W-1:0] m_log_hdr;

  mkb_edit dut (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .fcfg(fcfg),
      .s_pi_valid(s_pi_valid),
      .s_pi_ready(s_pi_ready),
      .s_pi_rec(s_pi_rec),
      .s_lr_valid(s_lr_valid),
      .s_lr_ready(s_lr_ready),
      .s_lr_rec(s_lr_rec),
      .m_pq_valid(m_pq_valid),
      .m_pq_ready(m_pq_ready),
      .m_pq_rec(m_pq_rec),
      .m_lq_valid(m_lq_valid),
      .m_lq_ready(m_lq_ready),
      .m_lq_rec(m_lq_rec),
      .s_ri_valid(s_ri_valid),
      .s_ri_ready(s_ri_ready),
      .s_ri_rec(s_ri_rec),
      .s_cp_valid(s_cp_valid),
      .s_cp_ready(s_cp_ready),
      .s_cp_rec(s_cp_rec),
      .m_nq_valid(m_nq_valid),
      .m_nq_ready(m_nq_ready),
      .m_nq_rec(m_nq_rec),
      .m_cq_valid(m_cq_valid),
      .m_cq_ready(m_cq_ready),
      .m_cq_rec(m_cq_rec),
      .m_evt(m_evt),
      .m_evt_local(m_evt_local),
      .m_log_valid(m_log_valid),
      .m_log_local(m_log_local),
      .m_log_code(m_log_code),
      .m_log_hdr(m_log_hdr)
  );

  always #1 clk = ~clk;

  bit [`MKB_Q_W-1:0] pq_exp[$];
  bit [`MKB_Q_W-1:0] msg_exp[$];
  bit [`MKB_Q_W-1:0] lq_exp[$];
  bit [`MKB_PI_W-1:0] pi_q[$];
  bit [`MKB_LR_W-1:0] lr_q[$];
  bit [`MKB_RI_W-1:0] ri_q[$];
  bit [`MKB_CP_W-1:0] cp_q[$];
  bit [`MKB_Q_W-1:0] nq_exp[$];
  bit [`MKB_Q_W-1:0] cq_exp[$];
  bit [127:0] remote_report_exp[$];
  bit [127:0] local_report_exp[$];
  int ri_pct = 60;
  int cp_pct = 60;
  int nq_pct = 80;
  int cq_pct = 80;
  int reports_remote = 0;
  int reports_local = 0;
  int reads_out = 0;
  int cpls_out = 0;
  int wide_reads = 0;
  int cpl_kinds[8];
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int parity_seen = 0;
  int bad_local_in = 0;
  int bad_local_out = 0;
  int pi_pct = 70;
  int lr_pct = 50;
  int pq_pct = 80;
  int lq_pct = 80;
  int bad_pct = 5;
  int split_since_msg = 0;
  longint pi_fire_cycle = -10;
  bit check_latency = 1'b0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  function automatic bit [3:0] dw_parity(input bit [127:0] hdr);
    for (int k = 0; k < 4; k++) dw_parity[k] = ^hdr[32*k+:32];
  endfunction

  // Reference header rules
  function automatic bit [`MKB_Q_W-1:0] expect_item(input bit [`MKB_PI_W-1:0] item);
    bit [`MKB_Q_W-1:0] q;
    bit [127:0] orig;
    bit [63:0] addr;
    bit [31:0] dw[4];
    bit bad;
    q = '0;
    orig = item[`MKB_PI_HDR];
    q[`MKB_Q_RCNT] = item[`MKB_PI_RCNT];
    q[`MKB_Q_FDONE] = 1'b1;
    if (item[`MKB_PI_KIND] == `MKB_KIND_RETIRE) begin
      q[`MKB_Q_KIND] = `MKB_KIND_RETIRE;
      return q;
    end
    addr = {item[`MKB_PI_EADDR], 2'b00};
    bad  = (^orig[31:0]) != item[128];
    bad |= (^addr[31:2]) != item[212];
    bad |= (^addr[63:32]) != item[213];
    bad |= (^item[211:194]) != item[214];
    dw[0] = 32'd0;
    dw[0][31:29] = (addr[63:32] != 0) ? 3'b011 : 3'b010;
    dw[0][22:20] = orig[22:20];
    dw[0][18] = orig[18] && fcfg[`MKB_FC_IDO_REQ_EN];
    dw[0][14] = orig[14];
    dw[0][13] = orig[13] && fcfg[`MKB_FC_RO_EN];
    dw[0][12] = orig[12] && fcfg[`MKB_FC_NS_EN];
    dw[0][9:0] = item[`MKB_PI_ELEN];
    dw[1] = {fcfg[7:0], fcfg[12:8], 3'b000, 8'h00, item[`MKB_PI_ELBE], item[`MKB_PI_EFBE]};
    if (addr[63:32] != 0) begin
      dw[2] = addr[63:32];
      dw[3] = addr[31:0];
    end else begin
      dw[2] = addr[31:0];
      dw[3] = 32'd0;
    end
    q[`MKB_Q_HDR]  = {dw[3], dw[2], dw[1], dw[0]};
    q[`MKB_Q_HPAR] = dw_parity(q[`MKB_Q_HDR]) ^ {3'b000, bad};
    q[`MKB_Q_REPORTED] = bad;
    if (bad) remote_report_exp.push_back(orig);
    q[`MKB_Q_KIND] = `MKB_KIND_TLP;
    q[`MKB_Q_SRC]  = `MKB_SRC_PBUF;
    q[`MKB_Q_SLOT] = item[`MKB_PI_SLOT];
    q[`MKB_Q_LAST] = item[`MKB_PI_LAST];
    q[`MKB_Q_CUT]  = item[`MKB_PI_CUT];
    q[`MKB_Q_RDW]  = item[`MKB_PI_RDW];
    return q;
  endfunction

  // A bad record is passed on with DW0 parity inverted, routed by its kind field
  function automatic bit [`MKB_Q_W-1:0] expect_local(input bit [`MKB_LR_W-1:0] r);
    bit [`MKB_Q_W-1:0] q;
    bit [31:0] dw[4];
    bit [15:0] own;
    bit bad;
    bad = ^r;
    q   = '0;
    own = {fcfg[7:0], fcfg[12:8], 3'b000};
    dw  = '{default: 32'd0};
    if (r[`MKB_LR_KIND] == `MKB_LK_PME_TO_ACK) begin
      dw[0] = {3'b001, 5'b10101, 24'd0};
      dw[1] = {own, 8'h00, 8'h1B};
      q[`MKB_Q_SRC] = `MKB_SRC_NONE;
      q[`MKB_Q_FDONE] = 1'b1;
    end else begin
      bit data;
      data = r[`MKB_LR_KIND] == `MKB_LK_CPLD;
      dw[0][31:29] = data ? 3'b010 : 3'b000;
      dw[0][28:24] = 5'b01010;
      dw[0][23] = r[30];
      dw[0][22:20] = r[`MKB_LR_TC];
      dw[0][19] = r[29];
      dw[0][18] = r[36] && fcfg[`MKB_FC_IDO_CPL_EN];
      dw[0][13] = r[35];
      dw[0][12] = r[34];
      dw[0][9:0] = data ? r[`MKB_LR_LEN] : 10'd0;
      dw[1] = {own, r[`MKB_LR_STATUS], 1'b0, r[`MKB_LR_BCNT]};
      dw[2] = {r[`MKB_LR_RID], r[28:21], 1'b0, r[`MKB_LR_LADDR]};
      q[`MKB_Q_DATA] = r[`MKB_LR_DATA];
      q[`MKB_Q_SRC] = data ? `MKB_SRC_INLINE : `MKB_SRC_NONE;
      q[`MKB_Q_FENCE] = r[`MKB_LR_FENCE];
      q[`MKB_Q_FDONE] = r[`MKB_LR_FDONE];
    end
    q[`MKB_Q_HDR]  = {dw[3], dw[2], dw[1], dw[0]};
    q[`MKB_Q_HPAR] = dw_parity(q[`MKB_Q_HDR]) ^ {3'b000, bad};
    q[`MKB_Q_REPORTED] = bad;
    if (bad) local_report_exp.push_back(q[`MKB_Q_HDR]);
    q[`MKB_Q_KIND] = `MKB_KIND_TLP;
    return q;
  endfunction

  // Reference memory read header
  function automatic bit [`MKB_Q_W-1:0] expect_read(input bit [`MKB_RI_W-1:0] item);
    bit [`MKB_Q_W-1:0] q;
    bit [127:0] orig;
    bit [63:0] addr;
    bit [31:0] dw[4];
    bit bad;
    q = '0;
    orig = item[`MKB_RI_HDR];
    addr = {item[`MKB_RI_EADDR], 2'b00};
    bad = (^orig[31:0]) != item[128];
    bad |= (^addr[31:2]) != item[212];
    bad |= (^addr[63:32]) != item[213];
    bad |= (^item[211:194]) != item[214];
    dw[0] = 32'd0;
    dw[0][31:29] = (addr[63:32] != 0) ? 3'b001 : 3'b000;
    dw[0][22:20] = orig[22:20];
    dw[0][18] = orig[18] && fcfg[`MKB_FC_IDO_REQ_EN];
    dw[0][13] = orig[13] && fcfg[`MKB_FC_RO_EN];
    dw[0][12] = orig[12] && fcfg[`MKB_FC_NS_EN];
    dw[0][9:0] = item[`MKB_RI_ELEN];
    dw[1] = {fcfg[7:0], fcfg[12:8], 3'b000, item[`MKB_RI_TAG], item[`MKB_RI_ELBE],
             item[`MKB_RI_EFBE]};
    if (addr[63:32] != 0) begin
      dw[2] = addr[63:32];
      dw[3] = addr[31:0];
    end else begin
      dw[2] = addr[31:0];
      dw[3] = 32'd0;
    end
    q[`MKB_Q_HDR] = {dw[3], dw[2], dw[1], dw[0]};
    q[`MKB_Q_HPAR] = dw_parity(q[`MKB_Q_HDR]) ^ {3'b000, bad};
    q[`MKB_Q_REPORTED] = bad;
    q[`MKB_Q_KIND] = `MKB_KIND_TLP;
    q[`MKB_Q_SRC] = `MKB_SRC_NONE;
    q[`MKB_Q_FENCE] = item[`MKB_RI_FENCE];
    q[`MKB_Q_FDONE] = item[`MKB_RI_FDONE];
    if (bad) remote_report_exp.push_back(orig);
    return q;
  endfunction

  // Reference completion header for a piece from the completion buffer
  function automatic bit [`MKB_Q_W-1:0] expect_piece(input bit [`MKB_CP_W-1:0] cp);
    bit [`MKB_Q_W-1:0] q;
    bit [31:0] dw[4];
    bit data;
    q = '0;
    dw = '{default: 32'd0};
    data = cp[`MKB_CP_DATA];
    dw[0][31:29] = data ? 3'b010 : 3'b000;
    dw[0][28:24] = 5'b01010;
    dw[0][23] = cp[25];
    dw[0][22:20] = cp[`MKB_CP_TC];
    dw[0][19] = cp[24];
    dw[0][18] = cp[31] && fcfg[`MKB_FC_IDO_CPL_EN];
    dw[0][14] = cp[`MKB_CP_POISON];
    dw[0][13] = cp[30];
    dw[0][12] = cp[29];
    dw[0][9:0] = data ? cp[`MKB_CP_LEN] : 10'd0;
    dw[1] = {fcfg[7:0], fcfg[12:8], 3'b000, cp[`MKB_CP_STATUS], 1'b0, cp[`MKB_CP_BCNT]};
    dw[2] = {cp[`MKB_CP_RID], cp[23:16], 1'b0, cp[`MKB_CP_LADDR]};
    q[`MKB_Q_HDR] = {dw[3], dw[2], dw[1], dw[0]};
    q[`MKB_Q_HPAR] = dw_parity(q[`MKB_Q_HDR]);
    q[`MKB_Q_KIND] = `MKB_KIND_TLP;
    q[`MKB_Q_SRC] = data ? `MKB_SRC_CPLBUF : `MKB_SRC_NONE;
    q[`MKB_Q_FENCE] = cp[`MKB_CP_FENCE];
    q[`MKB_Q_FDONE] = cp[`MKB_CP_FDONE];
    return q;
  endfunction

  // Random stimulus
  function automatic bit [`MKB_RI_W-1:0] make_read();
    bit [`MKB_RI_W-1:0] it;
    bit [63:0] addr;
    for (int k = 0; k < `MKB_RI_W; k += 32) it[k+:32] = $urandom;
    it   = it & {`MKB_RI_W{1'b1}};
    addr = {$urandom, $urandom};
    if ($urandom_range(1)) addr[63:32] = 32'd0;
    it[`MKB_RI_EADDR] = addr[63:2];
    it[128] = ^it[31:0];
    it[212] = ^addr[31:2];
    it[213] = ^addr[63:32];
    it[214] = ^it[211:194];
    if ($urandom_range(99) < bad_pct) it[128] = ~it[128];
    if ($urandom_range(99) < bad_pct) it[212+$urandom_range(2)] ^= 1'b1;
    return it;
  endfunction

  // Pieces cover Cpl and CplD with every status, poison and attribute
  function automatic bit [`MKB_CP_W-1:0] make_piece();
    bit [`MKB_CP_W-1:0] cp;
    for (int k = 0; k < `MKB_CP_W; k += 32) cp[k+:32] = $urandom;
    cp = cp & {`MKB_CP_W{1'b1}};
    case ($urandom_range(4))
      0: cp[`MKB_CP_STATUS] = `MKB_CPL_UR;
      1: cp[`MKB_CP_STATUS] = `MKB_CPL_CA;
      default: cp[`MKB_CP_STATUS] = `MKB_CPL_SC;
    endcase
    cp[`MKB_CP_DATA] = cp[`MKB_CP_STATUS] == `MKB_CPL_SC && $urandom_range(7) != 0;
    cpl_kinds[{cp[`MKB_CP_DATA], cp[`MKB_CP_POISON], cp[`MKB_CP_STATUS] != `MKB_CPL_SC}]++;
    return cp;
  endfunction

  function automatic bit [`MKB_PI_W-1:0] make_item();
    bit [`MKB_PI_W-1:0] it;
    bit [63:0] addr;
    for (int k = 0; k < `MKB_PI_W; k += 32) it[k+:32] = $urandom;
    it   = it & {`MKB_PI_W{1'b1}};
    addr = {$urandom, $urandom};
    if ($urandom_range(1)) addr[63:32] = 32'd0;
    it[`MKB_PI_EADDR] = addr[63:2];
    it[`MKB_PI_KIND] = ($urandom_range(5) == 0) ? `MKB_KIND_RETIRE : `MKB_KIND_TLP;
    it[128] = ^it[31:0];
    it[212] = ^addr[31:2];
    it[213] = ^addr[63:32];
    it[214] = ^it[211:194];
    if ($urandom_range(99) < bad_pct) it[128] = ~it[128];
    if ($urandom_range(99) < bad_pct) it[212+$urandom_range(2)] ^= 1'b1;
    return it;
  endfunction

  function automatic bit [`MKB_LR_W-1:0] make_local();
    bit [`MKB_LR_W-1:0] r;
    for (int k = 0; k < `MKB_LR_W; k += 32) r[k+:32] = $urandom;
    r[`MKB_LR_KIND] = 2'($urandom_range(2));
    r[`MKB_LR_PAR]  = 1'b0;
    r[`MKB_LR_PAR]  = ^r;
    if ($urandom_range(99) < bad_pct) r[$urandom_range(`MKB_LR_W-1)] ^= 1'b1;
    return r;
  endfunction

  // Drive inputs
  always @(posedge clk) begin
    if (rst_n) begin
      bit busy;
      busy = s_pi_valid;
      if (s_pi_valid && s_pi_ready) begin
        pq_exp.push_back(expect_item(pi_q.pop_front()));
        pi_fire_cycle = cycle;
        busy = 1'b0;
      end
      if (!busy) begin
        if (pi_q.size() > 0 && $urandom_range(99) < pi_pct) begin
          s_pi_valid <= 1'b1;
          s_pi_rec   <= pi_q[0];
        end else s_pi_valid <= 1'b0;
      end

      busy = s_lr_valid;
      if (s_lr_valid && s_lr_ready) begin
        bit [`MKB_LR_W-1:0] r;
        r = lr_q.pop_front();
        if (^r) bad_local_in++;
        if (r[`MKB_LR_KIND] == `MKB_LK_PME_TO_ACK) msg_exp.push_back(expect_local(r));
        else lq_exp.push_back(expect_local(r));
        busy = 1'b0;
      end
      if (!busy) begin
        if (lr_q.size() > 0 && $urandom_range(99) < lr_pct) begin
          s_lr_valid <= 1'b1;
          s_lr_rec   <= lr_q[0];
        end else s_lr_valid <= 1'b0;
      end

      busy = s_ri_valid;
      if (s_ri_valid && s_ri_ready) begin
        bit [`MKB_RI_W-1:0] r;
        r = ri_q.pop_front();
        nq_exp.push_back(expect_read(r));
        if (r[193:162] != 0) wide_reads++;
        busy = 1'b0;
      end
      if (!busy) begin
        if (ri_q.size() > 0 && $urandom_range(99) < ri_pct) begin
          s_ri_valid <= 1'b1;
          s_ri_rec   <= ri_q[0];
        end else s_ri_valid <= 1'b0;
      end

      busy = s_cp_valid;
      if (s_cp_valid && s_cp_ready) begin
        cq_exp.push_back(expect_piece(cp_q.pop_front()));
        busy = 1'b0;
      end
      if (!busy) begin
        if (cp_q.size() > 0 && $urandom_range(99) < cp_pct) begin
          s_cp_valid <= 1'b1;
          s_cp_rec   <= cp_q[0];
        end else s_cp_valid <= 1'b0;
      end

      m_nq_ready <= ($urandom_range(99) < nq_pct);
      m_cq_ready <= ($urandom_range(99) < cq_pct);
      m_pq_ready <= ($urandom_range(99) < pq_pct);
      m_lq_ready <= ($urandom_range(99) < lq_pct);
    end
  end

  // Check outputs
  always @(posedge clk) begin
    if (rst_n) begin
      if (check_latency && pi_fire_cycle == cycle - 1)
        check(m_pq_valid, "split item not out next cycle");
      if (m_pq_valid && m_pq_ready) begin
        bit is_msg;
        is_msg = m_pq_rec[`MKB_Q_KIND] == `MKB_KIND_TLP && m_pq_rec[`MKB_Q_SRC] == `MKB_SRC_NONE;
        if (is_msg) begin
          if (msg_exp.size() == 0) check(0, "unexpected message");
          else check(m_pq_rec == msg_exp.pop_front(), "message entry");
          if (^m_pq_rec[31:0] != m_pq_rec[128]) bad_local_out++;
          split_since_msg = 0;
        end else begin
          if (pq_exp.size() == 0) check(0, "unexpected posted entry");
          else begin
            bit [`MKB_Q_W-1:0] e;
            e = pq_exp.pop_front();
            check(m_pq_rec == e, $sformatf("posted entry got %h exp %h", m_pq_rec[131:0], e[131:0]
                  ));
          end
          if (msg_exp.size() > 0) begin
            split_since_msg++;
            check(split_since_msg <= 2, "message starved");
          end
        end
      end
      if (m_lq_valid && m_lq_ready) begin
        if (lq_exp.size() == 0) check(0, "unexpected completion");
        else check(m_lq_rec == lq_exp.pop_front(), "completion entry");
        if (^m_lq_rec[31:0] != m_lq_rec[128]) bad_local_out++;
      end
      if (m_nq_valid && m_nq_ready) begin
        if (nq_exp.size() == 0) check(0, "unexpected read request");
        else begin
          bit [`MKB_Q_W-1:0] e;
          e = nq_exp.pop_front();
          check(m_nq_rec == e, $sformatf("read request got %h exp %h", m_nq_rec[131:0], e[131:0]));
        end
        reads_out++;
      end
      if (m_cq_valid && m_cq_ready) begin
        if (cq_exp.size() == 0) check(0, "unexpected completion piece");
        else begin
          bit [`MKB_Q_W-1:0] e;
          e = cq_exp.pop_front();
          check(m_cq_rec == e, $sformatf("completion piece got %h exp %h", m_cq_rec[131:0],
                                         e[131:0]));
        end
        cpls_out++;
      end

      // Parity reports on the owner side
      if (m_evt[`MKB_EVT_HDR_PARITY]) parity_seen++;
      check((m_evt & ~(`MKB_EVT_N'(1) << `MKB_EVT_HDR_PARITY)) == '0 &&
                (m_evt_local & ~(`MKB_EVT_N'(1) << `MKB_EVT_HDR_PARITY)) == '0,
            "edit raises only HDR_PARITY");
      check(m_evt[`MKB_EVT_HDR_PARITY] == (m_log_valid && !m_log_local) &&
                m_evt_local[`MKB_EVT_HDR_PARITY] == (m_log_valid && m_log_local),
            "every parity event is logged on its own side");
      if (m_log_valid) begin
        check(m_log_code == `MKB_EVT_HDR_PARITY, "log code");
        if (m_log_local) begin
          reports_local++;
          if (local_report_exp.size() == 0) check(0, "local report with none expected");
          else check(m_log_hdr == local_report_exp.pop_front(), "local report header");
        end else begin
          int found;
          reports_remote++;
          found = -1;
          foreach (remote_report_exp[k]) if (found < 0 && remote_report_exp[k] == m_log_hdr) found = k;
          check(found >= 0, $sformatf("report for the other side with header %h", m_log_hdr));
          if (found >= 0) remote_report_exp.delete(found);
        end
      end
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) $fatal(1, "tb_mkb_edit: watchdog");
    end
  end

  task automatic run_round(input int items, input int locals, input int reads = 0,
                           input int pieces = 0);
    int n;
    for (int k = 0; k < items; k++) pi_q.push_back(make_item());
    for (int k = 0; k < locals; k++) lr_q.push_back(make_local());
    for (int k = 0; k < reads; k++) ri_q.push_back(make_read());
    for (int k = 0; k < pieces; k++) cp_q.push_back(make_piece());
    n = 0;
    while ((pi_q.size() > 0 || lr_q.size() > 0 || pq_exp.size() > 0 || lq_exp.size() > 0 ||
            msg_exp.size() > 0 || s_pi_valid || s_lr_valid || ri_q.size() > 0 ||
            cp_q.size() > 0 || nq_exp.size() > 0 || cq_exp.size() > 0 || s_ri_valid ||
            s_cp_valid) && n < 20000) begin
      @(posedge clk);
      n++;
    end
    check(n < 20000, "drain timeout");
    repeat (5) @(posedge clk);
    check(remote_report_exp.size() == 0 && local_report_exp.size() == 0, $sformatf(
          "%0d reports for the other side and %0d for this side not seen",
          remote_report_exp.size(), local_report_exp.size()));
    check(bad_local_out == bad_local_in, $sformatf(
          "%0d bad local records in, %0d entries with bad parity out", bad_local_in, bad_local_out
          ));
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_mkb_edit: seed %0d", seed);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Latency with free outputs and no messages
    $display("tb_mkb_edit: latency");
    pq_pct = 100;
    lq_pct = 100;
    pi_pct = 100;
    check_latency = 1'b1;
    run_round(50, 0);
    check_latency = 1'b0;

    // Random rounds over function settings
    for (int round = 0; round < 12; round++) begin
      for (int k = 0; k < `MKB_FCFG_W; k += 32) fcfg[k+:32] = $urandom;
      pi_pct = 30 + $urandom_range(70);
      lr_pct = 30 + $urandom_range(70);
      pq_pct = (round % 3 == 0) ? 100 : 20 + $urandom_range(80);
      lq_pct = (round % 2 == 0) ? 100 : 20 + $urandom_range(80);
      $display("tb_mkb_edit: round %0d, RO %0d NS %0d IDO %0d/%0d, ready %0d%%/%0d%%", round,
               fcfg[`MKB_FC_RO_EN], fcfg[`MKB_FC_NS_EN], fcfg[`MKB_FC_IDO_REQ_EN],
               fcfg[`MKB_FC_IDO_CPL_EN], pq_pct, lq_pct);
      run_round(300, 200, 300, 300);
    end

    // Posted items keep flowing while reads and completions are stuck
    $display("tb_mkb_edit: reads and completions held, posted items flow");
    nq_pct = 0;
    cq_pct = 0;
    pq_pct = 100;
    begin
      int moved_before;
      for (int k = 0; k < 50; k++) ri_q.push_back(make_read());
      for (int k = 0; k < 50; k++) cp_q.push_back(make_piece());
      for (int k = 0; k < 200; k++) pi_q.push_back(make_item());
      moved_before = reads_out + cpls_out;
      repeat (1500) @(posedge clk);
      check(pi_q.size() == 0 && pq_exp.size() == 0, $sformatf(
            "%0d posted items still waiting behind held reads", pi_q.size() + pq_exp.size()));
      check(reads_out + cpls_out == moved_before, "held outputs did not move");
    end
    nq_pct = 70;
    cq_pct = 70;
    run_round(0, 0, 0, 0);

    $display("tb_mkb_edit: %0d read requests (%0d 4-DW), %0d completion pieces", reads_out,
             wide_reads, cpls_out);
    foreach (cpl_kinds[k])
      $display("tb_mkb_edit: pieces with data %0d, poison %0d, error status %0d: %0d", k[2], k[1],
               k[0], cpl_kinds[k]);
    foreach (cpl_kinds[k]) begin
      if (k != 3'b101 && k != 3'b111) check(cpl_kinds[k] > 5, $sformatf("piece kind %0d seen", k));
    end
    $display("tb_mkb_edit: %0d parity reports for the other side, %0d for this side",
             reports_remote, reports_local);
    check(reports_remote > 20 && reports_local > 20, "parity reports on both sides");
    check(parity_seen == reports_remote, "one event per report for the other side");

    $display("tb_mkb_edit: %0d bad local records passed on", bad_local_in);
    $display("tb_mkb_edit: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_edit: failures");
    $finish;
  end

endmodule
