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
  logic [`MKB_FENCE_W-1:0] retired_cnt = 16'hff00;
  logic usable = 1'b1;
  logic s_msi_valid = 1'b0;
  logic s_msi_ready;
  logic [63:0] s_msi_addr = '0;
  logic [31:0] s_msi_data = '0;
  logic s_msi_fenced = 1'b0;
  logic [`MKB_FENCE_W-1:0] s_msi_fence = '0;
  logic [4:0] s_msi_vector = '0;
  logic s_msg_valid = 1'b0;
  logic s_msg_ready;
  logic [7:0] s_msg_code = '0;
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
      .usable(usable),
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
      .retired_cnt(retired_cnt),
      .s_msi_valid(s_msi_valid),
      .s_msi_ready(s_msi_ready),
      .s_msi_addr(s_msi_addr),
      .s_msi_data(s_msi_data),
      .s_msi_fenced(s_msi_fenced),
      .s_msi_fence(s_msi_fence),
      .s_msi_vector(s_msi_vector),
      .s_msg_valid(s_msg_valid),
      .s_msg_ready(s_msg_ready),
      .s_msg_code(s_msg_code),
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

  // Interrupt and message stimulus and model
  typedef struct {
    bit [63:0] addr;
    bit [31:0] data;
    bit fenced;
    bit [4:0] vector;
    int ahead;
  } msi_stim_t;
  msi_stim_t msi_q[$];
  bit [7:0] msg_q[$];
  bit [`MKB_Q_W-1:0] msi_exp[$];
  bit [15:0] msi_fence_exp[$];
  bit msi_fenced_exp[$];
  bit msi_reached[$];
  bit msi_caught[$];
  bit [`MKB_Q_W-1:0] err_exp[$];
  bit err_caught[$];
  bit msg_caught[$];
  bit lq_caught[$];
  bit nq_caught[$];
  bit cq_caught[$];
  int msi_pct = 40;
  int msg_pct = 40;
  int msi_narrow_out = 0;
  int msi_wide_out = 0;
  int msi_fenced_out = 0;
  int err_out[3];
  int local_dropped = 0;
  int caught_out = 0;
  int pending_at_msi = -1;
  bit random_downs = 1'b0;
  bit random_usable = 1'b0;
  bit usable_q1 = 1'b1;
  bit usable_q2 = 1'b1;
  bit pq_held_q = 1'b0;
  int msi_at_usable_fall = 0;
  int err_past_msi = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("[%0d] FAIL %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_edit: %0d passed, %0d failed", passed, failed);
        $finish;
      end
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
    q[`MKB_Q_HDR] = {dw[3], dw[2], dw[1], dw[0]};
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
    q[`MKB_Q_HDR] = {dw[3], dw[2], dw[1], dw[0]};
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
    dw[1] = {
      fcfg[7:0], fcfg[12:8], 3'b000, item[`MKB_RI_TAG], item[`MKB_RI_ELBE], item[`MKB_RI_EFBE]
    };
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
    // Tag copy with even parity, kept apart from DW1
    q[`MKB_Q_ETAG] = item[`MKB_RI_TAG];
    q[`MKB_Q_ETPAR] = ^item[`MKB_RI_TAG];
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

  // Reference MSI-X write, data byte 0 first on the wire, with its vector and fenced flag in the
  // upper inline DW
  function automatic bit [`MKB_Q_W-1:0] expect_msi(input bit [63:0] addr, input bit [31:0] data,
                                                   input bit [4:0] vector, input bit fenced);
    bit [`MKB_Q_W-1:0] q;
    bit [31:0] dw[4];
    bit wide;
    q = '0;
    dw = '{default: 32'd0};
    wide = addr[63:32] != 0;
    dw[0] = {wide ? 3'b011 : 3'b010, 5'b00000, 14'd0, 10'd1};
    dw[1] = {fcfg[7:0], fcfg[12:8], 3'b000, 8'h00, 4'b0000, 4'b1111};
    if (wide) begin
      dw[2] = addr[63:32];
      dw[3] = {addr[31:2], 2'b00};
    end else begin
      dw[2] = {addr[31:2], 2'b00};
    end
    q[`MKB_Q_HDR]   = {dw[3], dw[2], dw[1], dw[0]};
    q[`MKB_Q_HPAR]  = dw_parity(q[`MKB_Q_HDR]);
    q[`MKB_Q_DATA]  = {32'd0, data[7:0], data[15:8], data[23:16], data[31:24]};
    q[`MKB_Q_MSI_VECTOR] = vector;
    q[`MKB_Q_MSI_FENCED] = fenced;
    q[`MKB_Q_KIND]  = `MKB_KIND_TLP;
    q[`MKB_Q_SRC]   = `MKB_SRC_INLINE;
    q[`MKB_Q_FDONE] = 1'b1;
    return q;
  endfunction

  // Reference error message, routed to the root complex
  function automatic bit [`MKB_Q_W-1:0] expect_err(input bit [7:0] code);
    bit [`MKB_Q_W-1:0] q;
    bit [31:0] dw[4];
    q = '0;
    dw = '{default: 32'd0};
    dw[0] = {3'b001, 5'b10000, 24'd0};
    dw[1] = {fcfg[7:0], fcfg[12:8], 3'b000, 8'h00, code};
    q[`MKB_Q_HDR] = {dw[3], dw[2], dw[1], dw[0]};
    q[`MKB_Q_HPAR] = dw_parity(q[`MKB_Q_HDR]);
    q[`MKB_Q_KIND] = `MKB_KIND_TLP;
    q[`MKB_Q_SRC] = `MKB_SRC_NONE;
    q[`MKB_Q_FDONE] = 1'b1;
    return q;
  endfunction

  // A record caught by a down leaves as a reported parity error
  function automatic bit [`MKB_Q_W-1:0] caught_form(input bit [`MKB_Q_W-1:0] q);
    if (!q[`MKB_Q_REPORTED]) q[128] = ~q[128];
    q[`MKB_Q_REPORTED] = 1'b1;
    return q;
  endfunction

  // Retire counts not yet seen on the posted output
  function automatic int pending_rcnt();
    int total;
    total = 0;
    foreach (pi_q[k]) total += int'(pi_q[k][`MKB_PI_RCNT]);
    foreach (pq_exp[k]) total += int'(pq_exp[k][`MKB_Q_RCNT]);
    return total;
  endfunction

  function automatic bit [15:0] resolve_fence(input int ahead);
    int pending;
    pending = pending_rcnt();
    if (ahead > pending) ahead = pending;
    return retired_cnt + 16'(ahead);
  endfunction

  function automatic msi_stim_t make_msi();
    msi_stim_t m;
    m.addr = {$urandom, $urandom};
    if ($urandom_range(1)) m.addr[63:32] = 32'd0;
    m.addr[1:0] = 2'b00;
    m.data = $urandom;
    m.fenced = $urandom_range(1);
    m.vector = 5'($urandom);
    m.ahead = ($urandom_range(3) == 0) ? -$urandom_range(500) : $urandom_range(3000);
    return m;
  endfunction

  function automatic bit [7:0] make_code();
    case ($urandom_range(
        2
    ))
      0: return `MKB_MSG_ERR_COR;
      1: return `MKB_MSG_ERR_NONFATAL;
      default: return `MKB_MSG_ERR_FATAL;
    endcase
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
    case ($urandom_range(
        4
    ))
      0: cp[`MKB_CP_STATUS] = `MKB_CPL_UR;
      1: cp[`MKB_CP_STATUS] = `MKB_CPL_CA;
      default: cp[`MKB_CP_STATUS] = `MKB_CPL_SC;
    endcase
    cp[`MKB_CP_DATA] = cp[`MKB_CP_STATUS] == `MKB_CPL_SC && $urandom_range(7) != 0;
    cpl_kinds[{cp[`MKB_CP_DATA], cp[`MKB_CP_POISON], cp[`MKB_CP_STATUS]!=`MKB_CPL_SC}]++;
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

  // Remove the oldest record of a kind
  function automatic void drop_msi();
    err_past_msi = 0;
    void'(msi_exp.pop_front());
    void'(msi_fence_exp.pop_front());
    void'(msi_fenced_exp.pop_front());
    void'(msi_reached.pop_front());
    void'(msi_caught.pop_front());
    local_dropped++;
  endfunction

  function automatic void drop_err();
    void'(err_exp.pop_front());
    void'(err_caught.pop_front());
    local_dropped++;
  endfunction

  function automatic void drop_msg();
    if (msg_exp[0][`MKB_Q_REPORTED]) bad_local_in--;
    void'(msg_exp.pop_front());
    void'(msg_caught.pop_front());
    local_dropped++;
    split_since_msg = 0;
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
        if (r[`MKB_LR_KIND] == `MKB_LK_PME_TO_ACK) begin
          msg_exp.push_back(expect_local(r));
          msg_caught.push_back(down);
        end else begin
          lq_exp.push_back(expect_local(r));
          lq_caught.push_back(down);
        end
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
        nq_caught.push_back(down);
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
        cq_caught.push_back(down);
        busy = 1'b0;
      end
      if (!busy) begin
        if (cp_q.size() > 0 && $urandom_range(99) < cp_pct) begin
          s_cp_valid <= 1'b1;
          s_cp_rec   <= cp_q[0];
        end else s_cp_valid <= 1'b0;
      end

      busy = s_msi_valid;
      if (s_msi_valid && s_msi_ready) begin
        msi_exp.push_back(expect_msi(s_msi_addr, s_msi_data, s_msi_vector, s_msi_fenced));
        msi_fence_exp.push_back(s_msi_fence);
        msi_fenced_exp.push_back(s_msi_fenced);
        msi_reached.push_back(!s_msi_fenced);
        msi_caught.push_back(down);
        busy = 1'b0;
      end
      if (!busy) begin
        if (msi_q.size() > 0 && $urandom_range(99) < msi_pct) begin
          msi_stim_t m;
          m = msi_q.pop_front();
          s_msi_valid  <= 1'b1;
          s_msi_addr   <= m.addr;
          s_msi_data   <= m.data;
          s_msi_fenced <= m.fenced;
          s_msi_fence  <= resolve_fence(m.ahead);
          s_msi_vector <= m.vector;
        end else s_msi_valid <= 1'b0;
      end

      busy = s_msg_valid;
      if (s_msg_valid && s_msg_ready) begin
        err_exp.push_back(expect_err(s_msg_code));
        err_caught.push_back(down);
        busy = 1'b0;
      end
      if (!busy) begin
        if (msg_q.size() > 0 && $urandom_range(99) < msg_pct) begin
          s_msg_valid <= 1'b1;
          s_msg_code  <= msg_q.pop_front();
        end else s_msg_valid <= 1'b0;
      end

      // Short downs under traffic
      if (random_downs) down <= down ? ($urandom_range(2) == 0) : ($urandom_range(199) == 0);
      if (random_usable) usable <= usable ? ($urandom_range(5) != 0) : ($urandom_range(2) == 0);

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
      if (down) check(s_msi_ready && s_msg_ready, "interrupts and messages accepted while down");

      // An MSI-X write is queued while its side is usable, or in the first cycle after that
      if (m_pq_valid && !pq_held_q && m_pq_rec[`MKB_Q_KIND] == `MKB_KIND_TLP &&
          m_pq_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE) begin
        check(usable_q1 || usable_q2, "MSI-X write queued while the side is not usable");
        if (!usable_q1 && usable_q2) msi_at_usable_fall++;
      end
      pq_held_q <= m_pq_valid && !m_pq_ready;
      usable_q1 <= usable;
      usable_q2 <= usable_q1;
      if (m_pq_valid && m_pq_ready) begin
        bit is_local;
        bit is_msi;
        bit is_err;
        is_local = m_pq_rec[`MKB_Q_KIND] == `MKB_KIND_TLP && m_pq_rec[`MKB_Q_SRC] != `MKB_SRC_PBUF;
        is_msi   = is_local && m_pq_rec[`MKB_Q_SRC] == `MKB_SRC_INLINE;
        is_err   = is_local && !is_msi && m_pq_rec[28:24] == 5'b10000;
        retired_cnt <= retired_cnt + 16'(m_pq_rec[`MKB_Q_RCNT]);
        if (is_msi) begin
          while (msi_exp.size() > 0 && msi_caught[0] && !down) drop_msi();
          if (msi_exp.size() == 0)
            check(0, $sformatf("unexpected MSI-X write %h", m_pq_rec[127:0]));
          else begin
            check(m_pq_rec == msi_exp[0], $sformatf(
                  "MSI-X entry got %h/%h exp %h/%h",
                  m_pq_rec[195:0],
                  m_pq_rec[`MKB_Q_SRC],
                  msi_exp[0][195:0],
                  msi_exp[0][`MKB_Q_SRC]
                  ));
            check(msi_reached[0], "MSI-X write left before its fence was reached");
            if (m_pq_rec[29]) msi_wide_out++;
            else msi_narrow_out++;
            if (msi_fenced_exp[0]) msi_fenced_out++;
            pending_at_msi = pi_q.size() + pq_exp.size();
            err_past_msi   = 0;
            drop_msi();
            local_dropped--;
          end
        end else if (is_err) begin
          while (err_exp.size() > 0 && err_caught[0] && !down) drop_err();
          if (err_exp.size() == 0) check(0, "unexpected error message");
          else begin
            check(m_pq_rec == err_exp[0], $sformatf(
                  "error message got %h exp %h", m_pq_rec[127:0], err_exp[0][127:0]));
            if (msi_exp.size() > 0 && msi_reached[0] && !msi_caught[0]) begin
              err_past_msi++;
              check(err_past_msi <= 2, "MSI-X write starved by error messages");
            end
            case (m_pq_rec[39:32])
              `MKB_MSG_ERR_COR: err_out[0]++;
              `MKB_MSG_ERR_NONFATAL: err_out[1]++;
              default: err_out[2]++;
            endcase
            drop_err();
            local_dropped--;
          end
        end else if (is_local) begin
          while (msg_exp.size() > 0 && msg_caught[0] && !down) drop_msg();
          if (msg_exp.size() == 0) check(0, "unexpected message");
          else begin
            check(m_pq_rec == msg_exp[0], "message entry");
            if (^m_pq_rec[31:0] != m_pq_rec[128]) begin
              if (msg_caught[0]) bad_local_in--;
              else bad_local_out++;
            end
            void'(msg_exp.pop_front());
            void'(msg_caught.pop_front());
          end
          split_since_msg = 0;
        end else begin
          if (pq_exp.size() == 0) check(0, "unexpected posted entry");
          else begin
            bit [`MKB_Q_W-1:0] e;
            e = pq_exp.pop_front();
            check(m_pq_rec == e, $sformatf("posted entry got %h exp %h", m_pq_rec[131:0], e[131:0]
                  ));
          end
          if (msg_exp.size() > 0 && !msg_caught[0] && !down) begin
            split_since_msg++;
            check(split_since_msg <= 2, "message starved");
          end
        end
      end
      if (m_lq_valid && m_lq_ready) begin
        if (lq_exp.size() == 0) check(0, "unexpected completion");
        else begin
          bit [`MKB_Q_W-1:0] e;
          bit c;
          e = lq_exp.pop_front();
          c = lq_caught.pop_front();
          check(m_lq_rec == (c ? caught_form(e) : e), $sformatf("completion entry, caught %0d", c));
          if (c) begin
            caught_out++;
            if (e[`MKB_Q_REPORTED]) bad_local_in--;
          end else if (^m_lq_rec[31:0] != m_lq_rec[128]) bad_local_out++;
        end
      end
      if (m_nq_valid && m_nq_ready) begin
        if (nq_exp.size() == 0) check(0, "unexpected read request");
        else begin
          bit [`MKB_Q_W-1:0] e;
          e = nq_exp.pop_front();
          if (nq_caught.pop_front()) begin
            e = caught_form(e);
            caught_out++;
          end
          check(m_nq_rec == e, $sformatf("read request got %h exp %h", m_nq_rec[131:0], e[131:0]));
        end
        reads_out++;
      end
      if (m_cq_valid && m_cq_ready) begin
        if (cq_exp.size() == 0) check(0, "unexpected completion piece");
        else begin
          bit [`MKB_Q_W-1:0] e;
          e = cq_exp.pop_front();
          if (cq_caught.pop_front()) begin
            e = caught_form(e);
            caught_out++;
          end
          check(m_cq_rec == e, $sformatf("completion piece got %h exp %h", m_cq_rec[131:0], e[131:0]
                ));
        end
        cpls_out++;
      end

      // Parity reports on the owner side
      if (m_evt[`MKB_EVT_HDR_PARITY]) parity_seen++;
      check(
          (m_evt & ~(`MKB_EVT_N'(1) << `MKB_EVT_HDR_PARITY)) == '0 &&
                (m_evt_local & ~(`MKB_EVT_N'(1) << `MKB_EVT_HDR_PARITY)) == '0,
          "edit raises only HDR_PARITY");
      check(
          m_evt[`MKB_EVT_HDR_PARITY] == (m_log_valid && !m_log_local) &&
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
          foreach (remote_report_exp[k])
          if (found < 0 && remote_report_exp[k] == m_log_hdr) found = k;
          check(found >= 0, $sformatf("report for the other side with header %h", m_log_hdr));
          if (found >= 0) remote_report_exp.delete(found);
        end
      end
      // Fences reached so far
      foreach (msi_exp[k]) begin
        bit [15:0] age;
        age = retired_cnt - msi_fence_exp[k];
        if (!age[15]) msi_reached[k] = 1'b1;
      end

      // Records made on this side and caught by an earlier down never leave
      if (!down) begin
        while (msi_exp.size() > 0 && msi_caught[0]) drop_msi();
        while (err_exp.size() > 0 && err_caught[0]) drop_err();
        while (msg_exp.size() > 0 && msg_caught[0]) drop_msg();
      end

      // Every record still held is caught by this down
      if (down) begin
        split_since_msg = 0;
        foreach (msi_caught[k]) msi_caught[k] = 1'b1;
        foreach (err_caught[k]) err_caught[k] = 1'b1;
        foreach (msg_caught[k]) msg_caught[k] = 1'b1;
        foreach (lq_caught[k]) lq_caught[k] = 1'b1;
        foreach (nq_caught[k]) nq_caught[k] = 1'b1;
        foreach (cq_caught[k]) cq_caught[k] = 1'b1;
      end

      cycle <= cycle + 1;
      if (cycle > WATCHDOG) $fatal(1, "tb_mkb_edit: watchdog");
    end
  end

  function automatic bit busy();
    return pi_q.size() > 0 || lr_q.size() > 0 || pq_exp.size() > 0 || lq_exp.size() > 0 ||
        msg_exp.size() > 0 || s_pi_valid || s_lr_valid || ri_q.size() > 0 || cp_q.size() > 0 ||
        nq_exp.size() > 0 || cq_exp.size() > 0 || s_ri_valid || s_cp_valid || msi_q.size() > 0 ||
        msg_q.size() > 0 || msi_exp.size() > 0 || err_exp.size() > 0 || s_msi_valid ||
        s_msg_valid || down;
  endfunction

  task automatic run_round(input int items, input int locals, input int reads = 0,
                           input int pieces = 0, input int msis = 0, input int msgs = 0);
    int n;
    for (int k = 0; k < items; k++) pi_q.push_back(make_item());
    for (int k = 0; k < locals; k++) lr_q.push_back(make_local());
    for (int k = 0; k < reads; k++) ri_q.push_back(make_read());
    for (int k = 0; k < pieces; k++) cp_q.push_back(make_piece());
    for (int k = 0; k < msis; k++) msi_q.push_back(make_msi());
    for (int k = 0; k < msgs; k++) msg_q.push_back(make_code());
    n = 0;
    while (busy() && n < 20000) begin
      @(posedge clk);
      n++;
      if (n > 15000) random_downs = 1'b0;
    end
    check(n < 20000, "drain timeout");
    repeat (5) @(posedge clk);
    check(remote_report_exp.size() == 0 && local_report_exp.size() == 0, $sformatf(
          "%0d reports for the other side and %0d for this side not seen",
          remote_report_exp.size(),
          local_report_exp.size()
          ));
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
      run_round(300, 200, 300, 300, 40, 40);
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

    // A fenced MSI-X write waits while the posted items ahead of it flow past
    $display("tb_mkb_edit: fenced MSI-X write with posted items flowing past");
    pq_pct  = 100;
    pi_pct  = 100;
    msi_pct = 100;
    bad_pct = 0;
    for (int trial = 0; trial < 4; trial++) begin
      int start_cycle;
      int flow_cycles;
      msi_stim_t m;
      retired_cnt <= (trial % 2 == 0) ? 16'hfff0 : 16'h7ff8;
      @(posedge clk);
      for (int k = 0; k < 100; k++) begin
        bit [`MKB_PI_W-1:0] it;
        it = make_item();
        it[`MKB_PI_KIND] = `MKB_KIND_TLP;
        if (it[`MKB_PI_RCNT] == 0) it[`MKB_PI_RCNT] = 7'd1;
        pi_q.push_back(it);
      end
      m = make_msi();
      m.fenced = 1'b1;
      m.ahead = 1 << 20;
      if (trial >= 2) m.addr[63:32] = 32'h0000_0001 + trial;
      msi_q.push_back(m);
      start_cycle = int'(cycle);
      pending_at_msi = -1;
      while (pi_q.size() > 0 || pq_exp.size() > 0) @(posedge clk);
      flow_cycles = int'(cycle) - start_cycle;
      run_round(0, 0);
      $display("tb_mkb_edit: trial %0d, 100 items passed in %0d cycles, %0d left at the write",
               trial, flow_cycles, pending_at_msi);
      check(flow_cycles <= 104, "posted items flow at full rate past a waiting MSI-X write");
      check(pending_at_msi == 0, "fenced MSI-X write leaves after every item ahead of its fence");
    end

    // An MSI-X write waits while its side is up but not usable
    $display("tb_mkb_edit: MSI-X write held while the side is not usable");
    begin
      int sent_before;
      msi_stim_t m;
      usable <= 1'b0;
      m = make_msi();
      m.fenced = 1'b0;
      sent_before = msi_narrow_out + msi_wide_out;
      msi_q.push_back(m);
      repeat (60) @(posedge clk);
      check(msi_q.size() == 0 && msi_narrow_out + msi_wide_out == sent_before,
            "no MSI-X write leaves while the side is not usable");
      usable <= 1'b1;
      repeat (20) @(posedge clk);
      check(msi_narrow_out + msi_wide_out == sent_before + 1,
            "the held MSI-X write leaves once the side is usable again");
      run_round(0, 0);
    end

    // MSI-X writes while usable comes and goes
    $display("tb_mkb_edit: MSI-X writes while usable changes at random");
    begin
      int sent_before;
      int pq_pct_before;
      sent_before = msi_narrow_out + msi_wide_out;
      pq_pct_before = pq_pct;
      pq_pct = 80;
      random_usable = 1'b1;
      for (int k = 0; k < 200; k++) begin
        msi_stim_t m;
        m = make_msi();
        m.fenced = 1'b0;
        msi_q.push_back(m);
      end
      for (int k = 0; k < 200; k++) pi_q.push_back(make_item());
      while (msi_q.size() > 0 || s_msi_valid) @(posedge clk);
      random_usable = 1'b0;
      usable <= 1'b1;
      run_round(0, 0);
      $display("tb_mkb_edit: %0d MSI-X writes queued in the first cycle without usable",
               msi_at_usable_fall);
      check(msi_narrow_out + msi_wide_out == sent_before + 200,
            "every MSI-X write leaves once the side is usable");
      check(msi_at_usable_fall > 0, "an MSI-X write queued as usable fell");
      pq_pct = pq_pct_before;
    end

    bad_pct = 5;

    // Interrupts and messages offered while down are taken and dropped
    $display("tb_mkb_edit: interrupts and messages dropped while down");
    begin
      int dropped_before;
      dropped_before = local_dropped;
      down <= 1'b1;
      for (int k = 0; k < 20; k++) msi_q.push_back(make_msi());
      for (int k = 0; k < 20; k++) msg_q.push_back(make_code());
      for (int k = 0; k < 20; k++) lr_q.push_back(make_local());
      for (int k = 0; k < 20; k++) ri_q.push_back(make_read());
      for (int k = 0; k < 20; k++) cp_q.push_back(make_piece());
      for (int k = 0; k < 50; k++) pi_q.push_back(make_item());
      msg_pct = 100;
      while (msi_q.size() > 0 || msg_q.size() > 0 || s_msi_valid || s_msg_valid) @(posedge clk);
      repeat (3) @(posedge clk);
      down <= 1'b0;
      run_round(0, 0);
      $display("tb_mkb_edit: %0d records made on this side dropped",
               local_dropped - dropped_before);
      check(local_dropped - dropped_before >= 40,
            "every interrupt and message taken while down dropped");
    end

    // One-cycle down while every output and holding register is full
    $display("tb_mkb_edit: one-cycle down with records held");
    for (int trial = 0; trial < 6; trial++) begin
      int dropped_before;
      int caught_before;
      int held_local;
      int held_queue;
      dropped_before = local_dropped;
      caught_before = caught_out;
      pq_pct = 0;
      lq_pct = 0;
      nq_pct = 0;
      cq_pct = 0;
      for (int k = 0; k < 3; k++) pi_q.push_back(make_item());
      for (int k = 0; k < 3; k++) begin
        bit [`MKB_LR_W-1:0] r;
        r = make_local();
        r[`MKB_LR_KIND] = (k == 2) ? `MKB_LK_PME_TO_ACK : `MKB_LK_CPLD;
        r[`MKB_LR_PAR] = 1'b0;
        r[`MKB_LR_PAR] = ^r;
        lr_q.push_back(r);
      end
      for (int k = 0; k < 3; k++) ri_q.push_back(make_read());
      for (int k = 0; k < 3; k++) cp_q.push_back(make_piece());
      for (int k = 0; k < 2; k++) msi_q.push_back(make_msi());
      for (int k = 0; k < 2; k++) msg_q.push_back(make_code());
      repeat (40) @(posedge clk);
      held_local = msi_exp.size() + err_exp.size() + msg_exp.size();
      held_queue = lq_exp.size() + nq_exp.size() + cq_exp.size();
      down <= 1'b1;
      @(posedge clk);
      down <= 1'b0;
      @(posedge clk);
      pq_pct = 30 + 70 * (trial % 2);
      lq_pct = 100;
      nq_pct = 100;
      cq_pct = 100;
      run_round(0, 0);
      $display("tb_mkb_edit: trial %0d, %0d held records of this side dropped, %0d marked", trial,
               local_dropped - dropped_before, caught_out - caught_before);
      check(local_dropped - dropped_before >= held_local && held_local > 0,
            "held interrupts and messages dropped by a one-cycle down");
      check(caught_out - caught_before == held_queue && held_queue >= 3,
            "held queue records leave marked after a one-cycle down");
    end

    // Short downs in random traffic
    $display("tb_mkb_edit: random short downs under traffic");
    pq_pct = 70;
    lq_pct = 70;
    nq_pct = 70;
    cq_pct = 70;
    msg_pct = 40;
    random_downs = 1'b1;
    run_round(400, 200, 300, 300, 60, 60);
    random_downs = 1'b0;
    run_round(0, 0);

    $display("tb_mkb_edit: %0d read requests (%0d 4-DW), %0d completion pieces", reads_out,
             wide_reads, cpls_out);
    foreach (cpl_kinds[k])
    $display(
        "tb_mkb_edit: pieces with data %0d, poison %0d, error status %0d: %0d",
        k[2],
        k[1],
        k[0],
        cpl_kinds[k]
    );
    foreach (cpl_kinds[k]) begin
      if (k != 3'b101 && k != 3'b111) check(cpl_kinds[k] > 5, $sformatf("piece kind %0d seen", k));
    end
    $display("tb_mkb_edit: %0d parity reports for the other side, %0d for this side",
             reports_remote, reports_local);
    check(reports_remote > 20 && reports_local > 20, "parity reports on both sides");
    check(parity_seen == reports_remote, "one event per report for the other side");

    $display("tb_mkb_edit: MSI-X writes %0d with 3-DW and %0d with 4-DW headers, %0d fenced",
             msi_narrow_out, msi_wide_out, msi_fenced_out);
    $display("tb_mkb_edit: ERR_COR %0d, ERR_NONFATAL %0d, ERR_FATAL %0d", err_out[0], err_out[1],
             err_out[2]);
    $display("tb_mkb_edit: %0d records of this side dropped and %0d marked by downs",
             local_dropped, caught_out);
    check(msi_narrow_out > 20 && msi_wide_out > 20 && msi_fenced_out > 20, "MSI-X header kinds");
    foreach (err_out[k]) check(err_out[k] > 20, $sformatf("error message kind %0d", k));
    $display("tb_mkb_edit: %0d bad local records passed on", bad_local_in);
    $display("tb_mkb_edit: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_edit: failures");
    $finish;
  end

endmodule
