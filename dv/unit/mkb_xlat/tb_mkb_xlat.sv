// Markab-NTB xlat unit testbench

`include "mkb_defs.vh"

module tb_mkb_xlat;

  `include "xlat_model.svh"

  localparam int MAX_REQ = 40000;
  localparam int WATCHDOG = 600000;
  localparam int RACE_ALLOW = 32 + 5;
  localparam int RACE_LUT = 3;

  logic clk;
  logic rst_n;
  int   cyc = 0;
  int   seed;
  int   passed;
  int   failed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test

  logic down;
  logic down_soon = 1'b0;
  wire rx_busy;
  wire m_flush;
  wire m_func_reset;
  logic peer_usable;
  logic [`MKB_FCFG_W-1:0] fcfg;
  logic [`MKB_FENCE_W-1:0] peer_posted_cnt;
  logic s_req_valid;
  logic s_req_ready;
  logic [`MKB_REQ_W-1:0] s_req_rec;
  logic m_pd_valid;
  logic [`MKB_PB_SLOT_W-1:0] m_pd_slot;
  logic [`MKB_PD_W-1:0] m_pd_desc;
  logic m_rr_valid;
  logic [`MKB_RR_W-1:0] m_rr_rec;
  logic s_npret_valid;
  logic m_lr_valid;
  logic m_lr_ready;
  logic [`MKB_LR_W-1:0] m_lr_rec;
  logic m_reg_valid;
  logic m_reg_ready;
  logic m_reg_write;
  logic m_reg_space;
  logic [`MKB_REG_ADDR_W-1:0] m_reg_addr;
  logic [7:0] m_reg_be;
  logic m_reg_qw;
  logic [63:0] m_reg_wdata;
  logic [12:0] m_reg_cfg_id;
  logic s_rsp_valid;
  logic [`MKB_RSP_W-1:0] s_rsp_status;
  logic [63:0] s_rsp_data;
  logic s_tbl_valid;
  logic s_tbl_ready;
  logic s_tbl_write;
  logic [`MKB_TBL_ADDR_W-1:0] s_tbl_addr;
  logic [63:0] s_tbl_wdata;
  logic m_tbl_rvalid;
  logic [63:0] m_tbl_rdata;
  logic m_spl_valid;
  logic [9:0] m_spl_value;
  logic lcpl_done;
  logic [1:0] s_drop_valid;
  logic [1:0] s_drop_posted;
  logic [2*`MKB_DROP_UNITS_W-1:0] s_drop_units;
  logic [`MKB_FC_HRET_W-1:0] pfc_ph_ret;
  logic [`MKB_FC_DRET_W-1:0] pfc_pd_ret;
  logic [`MKB_FC_HDR_W-1:0] pfc_init_ph;
  logic [`MKB_FC_DATA_W-1:0] pfc_init_pd;
  logic pfc_init_valid;
  logic [`MKB_FC_HRET_W-1:0] m_rxfc_ph_ret;
  logic [`MKB_FC_DRET_W-1:0] m_rxfc_pd_ret;
  logic [`MKB_FC_HRET_W-1:0] m_rxfc_nph_ret;
  logic [`MKB_FC_DRET_W-1:0] m_rxfc_npd_ret;
  logic [`MKB_FC_HDR_W-1:0] m_rxfc_init_ph;
  logic [`MKB_FC_DATA_W-1:0] m_rxfc_init_pd;
  logic [`MKB_FC_HDR_W-1:0] m_rxfc_init_nph;
  logic [`MKB_FC_DATA_W-1:0] m_rxfc_init_npd;
  logic [`MKB_FC_HDR_W-1:0] m_rxfc_init_cplh;
  logic [`MKB_FC_DATA_W-1:0] m_rxfc_init_cpld;
  logic m_rxfc_init_valid;
  logic [`MKB_EVT_N-1:0] m_evt;
  logic m_log_valid;
  logic [`MKB_LOG_CODE_W-1:0] m_log_code;
  logic [`MKB_HDR_W-1:0] m_log_hdr;

  // down_soon warns a cycle ahead of down where the bench knows the down in advance
  mkb_xlat dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .down             (down),
      .down_next        (down | down_soon),
      .rx_busy          (rx_busy),
      .m_flush          (m_flush),
      .m_func_reset     (m_func_reset),
      .peer_usable      (peer_usable),
      .fcfg             (fcfg),
      .peer_posted_cnt  (peer_posted_cnt),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_rec        (s_req_rec),
      .m_pd_valid       (m_pd_valid),
      .m_pd_slot        (m_pd_slot),
      .m_pd_desc        (m_pd_desc),
      .m_rr_valid       (m_rr_valid),
      .m_rr_rec         (m_rr_rec),
      .s_npret_valid    (s_npret_valid),
      .reads_idle       (1'b1),
      .m_lr_valid       (m_lr_valid),
      .m_lr_ready       (m_lr_ready),
      .m_lr_rec         (m_lr_rec),
      .m_reg_valid      (m_reg_valid),
      .m_reg_ready      (m_reg_ready),
      .m_reg_write      (m_reg_write),
      .m_reg_space      (m_reg_space),
      .m_reg_addr       (m_reg_addr),
      .m_reg_be         (m_reg_be),
      .m_reg_qw         (m_reg_qw),
      .m_reg_wdata      (m_reg_wdata),
      .m_reg_cfg_id     (m_reg_cfg_id),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_status     (s_rsp_status),
      .s_rsp_data       (s_rsp_data),
      .s_tbl_valid      (s_tbl_valid),
      .s_tbl_ready      (s_tbl_ready),
      .s_tbl_write      (s_tbl_write),
      .s_tbl_addr       (s_tbl_addr),
      .s_tbl_wdata      (s_tbl_wdata),
      .m_tbl_rvalid     (m_tbl_rvalid),
      .m_tbl_rdata      (m_tbl_rdata),
      .m_spl_valid      (m_spl_valid),
      .m_spl_value      (m_spl_value),
      .lcpl_done        (lcpl_done),
      .s_drop_valid     (s_drop_valid),
      .s_drop_posted    (s_drop_posted),
      .s_drop_units     (s_drop_units),
      .pfc_ph_ret       (pfc_ph_ret),
      .pfc_pd_ret       (pfc_pd_ret),
      .pfc_init_ph      (pfc_init_ph),
      .pfc_init_pd      (pfc_init_pd),
      .pfc_init_valid   (pfc_init_valid),
      .m_rxfc_ph_ret    (m_rxfc_ph_ret),
      .m_rxfc_pd_ret    (m_rxfc_pd_ret),
      .m_rxfc_nph_ret   (m_rxfc_nph_ret),
      .m_rxfc_npd_ret   (m_rxfc_npd_ret),
      .m_rxfc_init_ph   (m_rxfc_init_ph),
      .m_rxfc_init_pd   (m_rxfc_init_pd),
      .m_rxfc_init_nph  (m_rxfc_init_nph),
      .m_rxfc_init_npd  (m_rxfc_init_npd),
      .m_rxfc_init_cplh (m_rxfc_init_cplh),
      .m_rxfc_init_cpld (m_rxfc_init_cpld),
      .m_rxfc_init_valid(m_rxfc_init_valid),
      .m_evt            (m_evt),
      .m_log_valid      (m_log_valid),
      .m_log_code       (m_log_code),
      .m_log_hdr        (m_log_hdr)
  );

  // ---------------------------------------------------------------------------
  // Checks and counters

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("tb_mkb_xlat: cycle %0d FAIL %s", cyc, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_xlat: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endfunction

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [63:0] rnd64();
    return {$urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------------
  // Model state: the cfg register file behind the register port, and the
  // tables as programmed through the table port

  model_cfg_t mc;
  model_tbl_t mt;
  logic [31:0] xlat2_lo;
  logic [31:0] xlat4_lo;
  logic [31:0] spad[16];
  logic [31:0] lut_lo[256];
  logic [15:0] rids[8];

  // The function configuration follows the register file one clock later,
  // which is the latest a register write may take effect.
  model_cfg_t mc_drv;
  always @(posedge clk) mc_drv <= mc;

  always_comb begin
    fcfg = '0;
    fcfg[`MKB_FC_BUS] = 8'h3C;
    fcfg[`MKB_FC_DEV] = 5'h02;
    fcfg[`MKB_FC_BUS_VALID] = 1'b1;
    fcfg[`MKB_FC_MSE] = mc_drv.mse;
    fcfg[`MKB_FC_BME] = 1'b1;
    fcfg[`MKB_FC_MPS] = 3'd1;
    fcfg[`MKB_FC_WIN1_EN] = mc_drv.win_ctrl[0];
    fcfg[`MKB_FC_WIN2_EN] = mc_drv.win_ctrl[1];
    fcfg[`MKB_FC_WIN4_EN] = mc_drv.win_ctrl[2];
    // BAR low bits carry the memory type as in configuration space
    fcfg[`MKB_FC_BAR0] = mc_drv.bar0;
    fcfg[`MKB_FC_BAR1] = mc_drv.bar1 | 32'h8;
    fcfg[`MKB_FC_BAR2] = mc_drv.bar2 | 64'hC;
    fcfg[`MKB_FC_BAR4] = mc_drv.bar4 | 64'hC;
    fcfg[`MKB_FC_XLAT2] = mc_drv.xlat2;
    fcfg[`MKB_FC_XLAT4] = mc_drv.xlat4;
    fcfg[`MKB_FC_SZ0] = 6'(mc_drv.sz0);
    fcfg[`MKB_FC_SZ1] = 6'(mc_drv.sz1);
    fcfg[`MKB_FC_SZ2] = 6'(mc_drv.sz2);
    fcfg[`MKB_FC_SZ4] = 6'(mc_drv.sz4);
    fcfg[`MKB_FC_D3HOT] = mc_drv.d3hot;
  end

  // Reset what a link down resets in the function
  function automatic void function_reset();
    mc.win_ctrl = 3'd0;
    mc.xlat2 = 64'd0;
    mc.xlat4 = 64'd0;
    mc.mse = 1'b0;
    mc.d3hot = 1'b0;
    xlat2_lo = 32'd0;
    xlat4_lo = 32'd0;
    for (int i = 0; i < 16; i++) spad[i] = 32'd0;
    for (int i = 0; i < 256; i++) lut_lo[i] = 32'd0;
  endfunction

  function automatic void table_clear();
    for (int i = 0; i < 96; i++) begin
      mt.allow_valid[i] = 1'b0;
      mt.allow_rid[i]   = 16'd0;
    end
    for (int i = 0; i < 256; i++) begin
      mt.lut_written[i] = 1'b0;
      mt.lut_value[i]   = 64'd0;
    end
  endfunction

  // Pick one of two BAR layouts
  function automatic void set_layout(input int layout);
    if (layout == 0) begin
      mc.bar0 = 32'hF000_0000;
      mc.sz0  = 14;
      mc.bar1 = 32'hE000_0000;
      mc.sz1  = 24;
      mc.bar2 = 64'h0000_0000_C000_0000;
      mc.sz2  = 20;
      mc.bar4 = 64'h0000_0040_0000_0000;
      mc.sz4  = 32;
    end else if (layout == 2) begin
      // Random sizes and aligned bases, BAR2 and BAR4 kept apart
      mc.sz0  = 14;
      mc.bar0 = $urandom & 32'hFFFF_C000;
      mc.sz1  = rnd(20, 31);
      mc.bar1 = $urandom & ~32'(low_mask(mc.sz1));
      mc.sz2  = rnd(12, 40);
      mc.bar2 = (rnd64() >> 1) & ~low_mask(mc.sz2);
      mc.sz4  = rnd(12, 62);
      mc.bar4 = (rnd64() | 64'h8000_0000_0000_0000) & ~low_mask(mc.sz4);
    end else begin
      // BAR4 covers the other BARs, so their priority decides
      mc.bar0 = 32'h8000_4000;
      mc.sz0  = 14;
      mc.bar1 = 32'hA000_0000;
      mc.sz1  = 20;
      mc.bar2 = 64'h0000_0001_0000_0000;
      mc.sz2  = 12;
      mc.bar4 = 64'h0000_0000_0000_0000;
      mc.sz4  = 40;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request records

  function automatic logic [3:0] dw_parity(input logic [127:0] h);
    return {^h[127:96], ^h[95:64], ^h[63:32], ^h[31:0]};
  endfunction

  int posted_slot;

  function automatic logic [`MKB_REQ_W-1:0] make_rec(input logic [127:0] h, input logic [3:0] cls,
                                                     input logic [63:0] data, input bit end_known,
                                                     input bit end_ok);
    logic [`MKB_REQ_W-1:0] r;
    r = '0;
    r[`MKB_REQ_HDR] = h;
    r[`MKB_REQ_HPAR] = dw_parity(h);
    r[`MKB_REQ_DATA] = data;
    r[`MKB_REQ_FENCE] = 16'($urandom);
    r[`MKB_REQ_FDONE] = 1'($urandom);
    r[`MKB_REQ_CLS] = cls;
    r[`MKB_REQ_UNIT] = 10'($urandom);
    r[`MKB_REQ_END_KNOWN] = end_known;
    r[`MKB_REQ_END_OK] = end_ok;
    if (is_posted_cls(cls)) begin
      r[`MKB_REQ_SLOT] = 6'(posted_slot);
      posted_slot++;
    end else begin
      r[`MKB_REQ_SLOT] = 6'($urandom);
    end
    return r;
  endfunction

  // DW0 and DW1 with random TC, attributes and 10-bit tag
  function automatic logic [63:0] req_dw01(input logic [2:0] fmt, input logic [4:0] typ,
                                           input int len, input logic [15:0] rid,
                                           input logic [7:0] dw1_low, input bit ep);
    logic [31:0] dw0;
    logic [31:0] dw1;
    dw0 = '0;
    dw0[31:29] = fmt;
    dw0[28:24] = typ;
    dw0[23] = 1'($urandom);
    dw0[22:20] = 3'($urandom);
    dw0[19] = 1'($urandom);
    dw0[18] = 1'($urandom);
    dw0[14] = ep;
    dw0[13] = 1'($urandom);
    dw0[12] = 1'($urandom);
    dw0[9:0] = 10'(len);
    dw1 = {rid, 8'($urandom), dw1_low};
    return {dw1, dw0};
  endfunction

  function automatic logic [`MKB_REQ_W-1:0] make_mem(
      input bit write, input logic [63:0] addr, input int len, input logic [3:0] fbe,
      input logic [3:0] lbe, input logic [15:0] rid, input bit ep, input logic [63:0] data);
    logic [127:0] h;
    bit four;
    bit ek;
    bit eo;
    four = (addr[63:32] != 0);
    h = '0;
    h[63:0] = req_dw01({1'b0, write, four}, `MKB_TYPE_MEM, len, rid, {lbe, fbe}, ep);
    if (four) h[127:64] = {addr[31:2], 2'b00, addr[63:32]};
    else h[127:64] = {32'($urandom), addr[31:2], 2'b00};
    ek = 1;
    eo = 1;
    if (write && chance(8)) begin
      ek = chance(50);
      eo = chance(30);
    end
    return make_rec(h, write ? `MKB_CLS_MWR : `MKB_CLS_MRD, data, ek, eo);
  endfunction

  function automatic logic [`MKB_REQ_W-1:0] make_cfg(
      input bit write, input int reg_num, input logic [31:0] wire_data, input bit type1,
      input int func, input logic [3:0] fbe, input bit ep);
    logic [127:0] h;
    h = '0;
    h[63:0] = req_dw01(
        {
          1'b0, write, 1'b0
        },
        type1 ? `MKB_TYPE_CFG1 : `MKB_TYPE_CFG0,
        1,
        rids[rnd(
            0, 7
        )],
        {
          4'd0, fbe
        },
        ep
    );
    h[95:64] = {8'($urandom), 5'($urandom), 3'(func), 4'd0, 10'(reg_num), 2'b00};
    h[127:96] = 32'($urandom);
    return make_rec(h, write ? `MKB_CLS_CFGWR : `MKB_CLS_CFGRD, {32'($urandom), wire_data}, 1, 1);
  endfunction

  function automatic logic [`MKB_REQ_W-1:0] make_msg(input logic [7:0] code, input bit with_data,
                                                     input logic [31:0] wire_data);
    logic [127:0] h;
    bit ek;
    bit eo;
    h = '0;
    h[63:0] = req_dw01(
        {
          1'b0, with_data, 1'b1
        },
        5'b10000 | 5'(rnd(
            0, 4
        )),
        with_data ? 1 : 0,
        rids[rnd(
            0, 7
        )],
        code,
        1'b0
    );
    h[127:64] = rnd64();
    ek = !chance(5);
    eo = !chance(5);
    return make_rec(
        h, with_data ? `MKB_CLS_MSGD : `MKB_CLS_MSG, {32'($urandom), wire_data}, ek, eo
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Random request mix

  int bar0_reg_pct;

  function automatic logic [63:0] bar_address(input int target);
    logic [63:0] off;
    case (target)
      0: return {32'd0, mc.bar0} | (rnd64() & low_mask(mc.sz0) & ~64'h3);
      1: begin
        int seg;
        int index;
        seg   = mc.sz1 - 8;
        index = chance(80) ? rnd(0, 15) : chance(50) ? 255 : rnd(0, 255);
        off   = (64'(index) << seg) | (rnd64() & low_mask(seg));
        return {32'd0, mc.bar1} | (off & ~64'h3);
      end
      2: return mc.bar2 | (rnd64() & low_mask(mc.sz2 > 24 ? 24 : mc.sz2) & ~64'h3);
      4: return mc.bar4 | (rnd64() & low_mask(mc.sz4 > 34 ? 34 : mc.sz4) & ~64'h3);
      default: begin
        off = chance(50) ? {32'd0, 32'($urandom)} : rnd64();
        return off & ~64'h3;
      end
    endcase
  endfunction

  // Byte enables of a DW that holds at least one byte
  function automatic logic [3:0] rnd_be();
    logic [3:0] be;
    be = chance(85) ? 4'hF : 4'($urandom);
    return (be == 4'd0) ? 4'h8 : be;
  endfunction

  // A BAR0 access aimed at the registers the model implements
  function automatic logic [`MKB_REQ_W-1:0] make_bar0(input bit write);
    int dwa;
    int len;
    int pick;
    logic [63:0] data;
    logic [31:0] v0;
    logic [31:0] v1;
    pick = rnd(0, 99);
    len  = 1;
    if (pick < 6) dwa = 1;
    else if (pick < 16) dwa = rnd(4, 7);
    else if (pick < 42) dwa = 'h40 + rnd(0, 95);
    else if (pick < 62) begin
      dwa = 'h200 + 2 * (chance(80) ? rnd(0, 15) : rnd(0, 255));
      if (chance(50)) len = 2;
      else dwa = dwa + rnd(0, 1);
    end else if (pick < 82) dwa = 'h140 + rnd(0, 15);
    else if (pick < 88) dwa = 'hE00 + rnd(0, 511);
    else dwa = rnd(0, 4095);
    if (chance(25) && dwa % 2 == 0) len = 2;
    if (chance(4)) len = chance(50) ? 3 : 2;
    if (dwa == 1) v0 = chance(85) ? 32'h7 : 32'($urandom);
    else if (dwa >= 'h40 && dwa < 'hA0) v0 = {chance(80), 15'($urandom), rids[rnd(0, 7)]};
    else if (dwa >= 'h200 && dwa < 'h400 && dwa % 2 == 0)
      v0 = {$urandom & 32'hFFFF_F000} | {31'd0, chance(85)};
    else v0 = $urandom;
    v1   = (dwa >= 'h40 && dwa < 'hA0) ? {chance(80), 15'($urandom), rids[rnd(0, 7)]} : $urandom;
    data = {swap32(v1), swap32(v0)};
    return make_mem(
        write,
        {32'd0, mc.bar0} | 64'(dwa * 4),
        len,
        rnd_be(),
        (len > 1) ? rnd_be() : 4'd0,
        rids[rnd(
            0, 7
        )],
        write && chance(
            3
        ),
        data
    );
  endfunction

  function automatic logic [`MKB_REQ_W-1:0] make_random();
    int pick;
    int target;
    int len;
    logic [63:0] addr;
    logic [`MKB_REQ_W-1:0] r;
    pick   = rnd(0, 99);
    target = chance(6) ? -1 : chance(bar0_reg_pct) ? 0 : (rnd(0, 2) == 0) ? 1 : chance(50) ? 2 : 4;
    if (pick < 45 || pick >= 98) begin
      bit write;
      write = pick < 33;
      if (target == 0) begin
        r = make_bar0(write);
      end else begin
        addr = bar_address(target);
        len = chance(3) ? 0 : write ? rnd(1, 32) : rnd(1, 128);
        r = make_mem(
            write,
            addr,
            len,
            (len == 1 && chance(
                10
            )) ? 4'd0 : rnd_be(),
            (len == 1) ? 4'd0 : rnd_be(),
            rids[rnd(
                0, 7
            )],
            write && chance(
                5
            ),
            rnd64()
        );
      end
    end else if (pick < 60) begin
      int num;
      logic [31:0] value;
      bit write;
      write = chance(50);
      num   = chance(10) ? 1 : chance(5) ? 17 : chance(10) ? rnd('h3C0, 'h3FF) : rnd(0, 1023);
      value = $urandom;
      if (num == 1) value = chance(90) ? 32'h0000_0006 : 32'h0000_0004;
      if (num == 17) value = chance(80) ? 32'h0 : 32'h3;
      r = make_cfg(
          write,
          num,
          swap32(
              value
          ),
          chance(
              4
          ),
          chance(
              8
          ) ? rnd(
              1, 7
          ) : 0,
          rnd_be(),
          write && chance(
              4)
      );
    end else if (pick < 78) begin
      int which;
      logic [7:0] code;
      which = rnd(0, 9);
      code = (which < 2) ? `MKB_MSG_PME_TURN_OFF : (which < 5) ? `MKB_MSG_SET_SLOT_PWR :
          (which < 6) ? `MKB_MSG_VENDOR0 : (which < 8) ? `MKB_MSG_VENDOR1 :
          (which < 9) ? `MKB_MSG_ERR_COR : 8'h14;
      r = make_msg(code, code == `MKB_MSG_SET_SLOT_PWR || chance(30), $urandom);
    end else if (pick < 88) begin
      logic [127:0] h;
      h = '0;
      h[63:0] = req_dw01(
          3'b000,
          chance(
              50
          ) ? `MKB_TYPE_IO : `MKB_TYPE_MEMLK,
          rnd(
              1, 4
          ),
          rids[rnd(
              0, 7
          )],
          {
            4'hF, 4'hF
          },
          1'b0
      );
      h[127:64] = rnd64();
      if (chance(30)) h[31:29] = 3'b011;
      r = make_rec(h, `MKB_CLS_UNSUP_NP, rnd64(), 1, 1);
    end else begin
      logic [127:0] h;
      h = '0;
      h[63:0] = req_dw01(3'b010, `MKB_TYPE_MEM, rnd(1, 8), rids[rnd(0, 7)], 8'hFF, 1'b0);
      h[127:64] = rnd64();
      r = make_rec(h, `MKB_CLS_UNSUP_P, rnd64(), chance(80), 1);
    end
    // Flip one header bit now and then to exercise the parity check
    if (chance(2)) begin
      r[rnd(0, 127)] ^= 1'b1;
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Programming through BAR0 and configuration writes

  logic [`MKB_REQ_W-1:0] dir_q[$];

  // Directed records always end well, so that programming is never dropped
  function automatic void push_clean(input logic [`MKB_REQ_W-1:0] r);
    r[`MKB_REQ_END_KNOWN] = 1'b1;
    r[`MKB_REQ_END_OK] = 1'b1;
    dir_q.push_back(r);
  endfunction

  function automatic void push_bar0_write(input int dwa, input logic [31:0] v);
    push_clean(make_mem(
               1, {32'd0, mc.bar0} | 64'(dwa * 4), 1, 4'hF, 4'h0, rids[0], 0, {32'd0, swap32(v)}));
  endfunction

  // Memory space on, D0, every window on
  function automatic void push_enable();
    dir_q.push_back(make_cfg(1, 1, swap32(32'h6), 0, 0, 4'hF, 0));
    dir_q.push_back(make_cfg(1, 17, swap32(32'h0), 0, 0, 4'hF, 0));
    push_bar0_write(1, 32'h7);
  endfunction

  function automatic void push_setup();
    push_enable();
    push_bar0_write(4, $urandom & 32'hFFF0_0000);
    push_bar0_write(5, $urandom);
    push_bar0_write(6, 32'h0);
    push_bar0_write(7, $urandom & 32'h0000_FFFF);
    for (int w = 0; w < 3; w++) begin
      for (int e = 0; e < 4; e++) begin
        push_bar0_write('h40 + 32 * w + e, {1'b1, 15'd0, rids[w+e]});
      end
    end
    for (int k = 0; k < 16; k++) begin
      logic [63:0] data;
      int dwa;
      dwa  = 'h200 + 2 * k;
      data = {swap32($urandom), swap32(($urandom & 32'hFFFF_F000) | 32'h1)};
      push_clean(make_mem(1, {32'd0, mc.bar0} | 64'(dwa * 4), 2, 4'hF, 4'hF, rids[0], 0, data));
    end
    push_bar0_write('h200 + 2 * 255, ($urandom & 32'hFFFF_F000) | 32'h1);
    push_bar0_write('h200 + 2 * 255 + 1, $urandom);
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard entries, one per accepted request

  typedef struct {
    logic [`MKB_REQ_W-1:0] rec;
    int acc_cyc;
    int epoch;
    int fence_lo;
    bit killed;
    int kill_cyc;
    bit old;
    bit race;
    bit predicted;
    pred_t p;
    int items;
    bit rsp_done;
    logic [1:0] rsp_status;
    logic [63:0] rsp_data;
  } entry_t;

  entry_t ent[MAX_REQ];
  int n_acc;
  int pred_idx;
  int block_idx;
  int epoch;
  int lat_idx;

  int q_pd[$];
  int q_rr[$];
  int q_reg[$];
  int q_lr[$];
  int q_log[$];
  int q_spl[$];
  logic [63:0] q_trd[$];

  int evt_min[16];
  int evt_max[16];
  int evt_seen[16];
  int nph_min;
  int nph_max;
  int npd_min;
  int npd_max;
  int nph_seen;
  int npd_seen;
  int np_consumed;

  // Race bookkeeping
  bit race_mode;
  int race_kind;
  typedef struct {
    int w_cyc;
    logic [63:0] value;
  } race_hist_t;
  race_hist_t race_hist[$];
  logic [63:0] race_base_value;
  int race_seen_alt;
  int race_checked;

  function automatic void add_events(input int idx, input logic [15:0] evt, input bit certain);
    for (int b = 0; b < 16; b++) begin
      if (evt[b]) begin
        evt_max[b]++;
        if (certain) evt_min[b]++;
      end
    end
  endfunction

  // Predict one request and queue what it must produce
  function automatic void predict(input int idx);
    pred_t p;
    bit certain;
    p = model_predict(ent[idx].rec, mc, mt);
    if (ent[idx].old) p.lr = 0;
    ent[idx].p = p;
    ent[idx].predicted = 1;
    ent[idx].items = 0;
    certain = !ent[idx].killed;
    if (p.posted) begin
      q_pd.push_back(idx);
      ent[idx].items++;
    end
    if (p.rr) begin
      q_rr.push_back(idx);
      ent[idx].items++;
    end
    if (p.acc) begin
      q_reg.push_back(idx);
      ent[idx].items++;
    end
    if (p.lr) begin
      q_lr.push_back(idx);
      ent[idx].items++;
    end
    if (p.log) begin
      q_log.push_back(idx);
      ent[idx].items++;
    end
    if (p.spl) begin
      q_spl.push_back(idx);
      ent[idx].items++;
    end
    add_events(idx, p.evt, certain);
    if (p.drop) begin
      nph_max++;
      npd_max += int'(p.npd);
      if (certain) begin
        nph_min++;
        npd_min += int'(p.npd);
      end
    end
  endfunction

  // Mark every request still in flight when the link goes down
  // Posted requests of the old link keep every effect but a local record. Non-posted ones and
  // posted ones that owe a local record are killed. A register access already on the port when
  // the link goes down may finish.
  int killed_acc_allowed;

  function automatic void kill_in_flight();
    killed_acc_allowed = m_reg_valid ? 1 : 0;
    for (int i = 0; i < n_acc; i++) begin
      if (!ent[i].killed && (!ent[i].predicted || ent[i].items > 0 ||
                             (ent[i].p.acc && !ent[i].rsp_done))) begin
        ent[i].old = 1;
        if (is_posted_cls(ent[i].rec[`MKB_REQ_CLS]) && !(ent[i].predicted && ent[i].p.lr)) continue;
        ent[i].killed   = 1;
        ent[i].kill_cyc = cyc;
        if (ent[i].predicted) begin
          for (int b = 0; b < 16; b++) begin
            if (ent[i].p.evt[b]) evt_min[b]--;
          end
          if (ent[i].p.drop) begin
            nph_min--;
            npd_min -= int'(ent[i].p.npd);
          end
        end
      end
    end
    block_idx = -1;
  endfunction

  function automatic void predict_ready();
    while (pred_idx < n_acc && block_idx < 0) begin
      predict(pred_idx);
      if (ent[pred_idx].p.acc && !ent[pred_idx].killed) block_idx = pred_idx;
      pred_idx++;
    end
  endfunction

  // A request killed by a link down produces nothing after that cycle, so
  // its remaining items only stand in the queues and are skipped
  function automatic bit expired(input int idx);
    return ent[idx].killed && cyc > ent[idx].kill_cyc;
  endfunction

  function automatic void item_done(input int idx);
    ent[idx].items--;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected local record

  function automatic logic [`MKB_LR_W-1:0] expected_lr(input int idx);
    logic [`MKB_LR_W-1:0] r;
    logic [127:0] h;
    pred_t p;
    logic [2:0] status;
    bit with_data;
    p = ent[idx].p;
    h = ent[idx].rec[`MKB_REQ_HDR];
    r = '0;
    if (p.kind == `MKB_LK_PME_TO_ACK) begin
      r[`MKB_LR_KIND] = `MKB_LK_PME_TO_ACK;
      return r;
    end
    status = p.status;
    if (p.acc) begin
      status = (ent[idx].rsp_status == `MKB_RSP_OK) ? `MKB_CPL_SC :
          (ent[idx].rsp_status == `MKB_RSP_UR) ? `MKB_CPL_UR : `MKB_CPL_CA;
    end
    with_data = p.acc && p.rd && status == `MKB_CPL_SC;
    r[`MKB_LR_KIND] = with_data ? `MKB_LK_CPLD : `MKB_LK_CPL;
    r[`MKB_LR_STATUS] = status;
    r[`MKB_LR_RID] = h[63:48];
    r[`MKB_LR_TAG] = {h[23], h[19], h[47:40]};
    r[`MKB_LR_TC] = h[22:20];
    r[`MKB_LR_ATTR] = {h[18], h[13], h[12]};
    r[`MKB_LR_LADDR] = p.la;
    r[`MKB_LR_BCNT] = p.bc;
    if (with_data) begin
      r[`MKB_LR_LEN] = 10'(p.rd_len);
      r[`MKB_LR_DATA] = {
        (p.rd_len == 2) ? swap32(ent[idx].rsp_data[63:32]) : 32'd0, swap32(ent[idx].rsp_data[31:0])
      };
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // cfg register file model

  typedef struct {
    bit write;
    logic [8:0] addr;
    logic [63:0] data;
    int src;
  } tbl_op_t;

  tbl_op_t tbl_q[$];
  tbl_op_t tbl_cur;
  int cfg_tbl_pending;

  function automatic logic [31:0] hash_dw(input int space, input int dwa);
    return 32'(dwa * 32'h9E37_79B1) ^ ((space != 0) ? 32'h5A5A_0000 : 32'h0000_A5A5);
  endfunction

  function automatic logic [31:0] bar0_read(input int dwa);
    if (dwa == 1) return {29'd0, mc.win_ctrl};
    if (dwa == 4) return xlat2_lo;
    if (dwa == 5) return mc.xlat2[63:32];
    if (dwa == 6) return xlat4_lo;
    if (dwa == 7) return mc.xlat4[63:32];
    if (dwa >= 'h40 && dwa < 'hA0) return {mt.allow_valid[dwa-'h40], 15'd0, mt.allow_rid[dwa-'h40]};
    if (dwa >= 'h140 && dwa < 'h150) return spad[dwa-'h140];
    if (dwa >= 'h200 && dwa < 'h400 && dwa % 2 == 0) return lut_lo[(dwa-'h200)/2];
    return hash_dw(0, dwa);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] value,
                                        input logic [3:0] be);
    logic [31:0] m;
    m = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    return (old & ~m) | (value & m);
  endfunction

  // Apply one DW write, returning table writes it causes
  function automatic void bar0_write(input int dwa, input logic [3:0] be, input logic [31:0] v);
    logic [31:0] m;
    if (dwa == 1) begin
      m = merge({29'd0, mc.win_ctrl}, v, be);
      mc.win_ctrl = m[2:0];
    end else if (dwa == 4) begin
      xlat2_lo = merge(xlat2_lo, v, be);
    end else if (dwa == 5) begin
      mc.xlat2 = {merge(mc.xlat2[63:32], v, be), xlat2_lo};
    end else if (dwa == 6) begin
      xlat4_lo = merge(xlat4_lo, v, be);
    end else if (dwa == 7) begin
      mc.xlat4 = {merge(mc.xlat4[63:32], v, be), xlat4_lo};
    end else if (dwa >= 'h40 && dwa < 'hA0) begin
      tbl_op_t op;
      m = merge(bar0_read(dwa), v, be);
      op.write = 1;
      op.addr = 9'('h100 + dwa - 'h40);
      op.data = {32'd0, m};
      op.src = 1;
      tbl_q.push_back(op);
      cfg_tbl_pending++;
    end else if (dwa >= 'h140 && dwa < 'h150) begin
      spad[dwa-'h140] = merge(spad[dwa-'h140], v, be);
    end else if (dwa >= 'h200 && dwa < 'h400) begin
      int k;
      k = (dwa - 'h200) / 2;
      if (dwa % 2 == 0) begin
        lut_lo[k] = merge(lut_lo[k], v, be);
      end else begin
        tbl_op_t op;
        op.write = 1;
        op.addr  = 9'(k);
        op.data  = {merge(32'd0, v, be), lut_lo[k]};
        op.src   = 1;
        tbl_q.push_back(op);
        cfg_tbl_pending++;
      end
    end
  endfunction

  function automatic void cfg_write(input int dwa, input logic [3:0] be, input logic [31:0] v);
    if (dwa == 1 && be[0]) mc.mse = v[1];
    if (dwa == 17 && be[0]) begin
      if (v[1:0] == 2'b00) mc.d3hot = 0;
      if (v[1:0] == 2'b11) mc.d3hot = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checking, one clocked process

  int cfg_state;
  int cfg_idx;
  int cfg_wait;
  logic cfg_write_q;
  logic cfg_space_q;
  logic [11:0] cfg_addr_q;
  logic [7:0] cfg_be_q;
  logic cfg_qw_q;
  logic [63:0] cfg_wdata_q;

  typedef struct {
    int due;
    int idx;
    int ep;
  } lcpl_t;
  lcpl_t lcpl_q[$];
  int lcpl_cur;

  // Read credits the splitter gives back once a forwarded read leaves its queue
  typedef struct {
    int due;
    int ep;
  } npret_t;
  npret_t npret_q[$];
  int rr_seen;
  int rr_win[3];
  int rr_unusable;
  int npret_sent;
  int npret_old;
  int npret_cur_ep;
  int rd_lat_idx;

  bit gen_on;
  int gen_left;
  int req_gap_pct;
  int lr_bp_pct;
  int tbl_rd_pct;
  int reg_ready_pct;
  int drop_pct;
  int race_gap;
  bit race_toggle;
  bit down_prev;

  // Flush of the old link: requests still queued at the down event and the time to the
  // function reset
  localparam FLUSH_BOUND = 512;
  int old_more;
  int old_burst = -1;
  int old_taken;
  int flush_start = -1;
  int flush_max;
  int flush_count;
  int flush_acc;
  assign rx_busy = s_req_valid || old_more != 0;
  int desc_fwd;
  int desc_fwd_poisoned;
  int desc_local;
  int desc_discard;
  int lr_seen;
  int reg_seen;
  int trd_seen;
  int killed_total;
  bit pfc_hold;
  int old_owed_prev;
  logic pfc_valid_prev;
  bit down_warned_prev = 1'b0;
  int n_down_warnings = 0;

  // Keep what pbuf offered at the last edge
  always @(posedge clk) pfc_valid_prev <= pfc_init_valid;


  // Forget everything in flight, as the design does on reset
  bit first_req = 0;
  bit first_tbl = 0;

  function automatic void model_reset();
    q_pd.delete();
    q_rr.delete();
    npret_q.delete();
    q_reg.delete();
    q_lr.delete();
    q_log.delete();
    q_spl.delete();
    q_trd.delete();
    lcpl_q.delete();
    for (int b = 0; b < 16; b++) begin
      evt_min[b]  = 0;
      evt_max[b]  = 0;
      evt_seen[b] = 0;
    end
    nph_min = 0;
    nph_max = 0;
    npd_min = 0;
    npd_max = 0;
    nph_seen = 0;
    npd_seen = 0;
    old_owed_prev = 0;
    pred_idx = n_acc;
    block_idx = -1;
    cfg_state = 0;
    cfg_tbl_pending = 0;
    down_prev = 0;
    killed_acc_allowed = 0;
    old_more = 0;
    flush_start = -1;
    function_reset();
    table_clear();
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("tb_mkb_xlat: watchdog expired at cycle %0d", cyc);
      $display("tb_mkb_xlat: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_mkb_xlat: watchdog");
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!s_req_ready && !s_tbl_ready, "no transfer accepted in reset");
      model_reset();
      // Present the first request and table read during reset, so that both
      // are taken in the first cycle after it
      if (!first_req && dir_q.size() != 0) begin
        s_req_valid <= 1'b1;
        s_req_rec   <= dir_q.pop_front();
        first_req   <= 1'b1;
      end else if (!first_req) begin
        s_req_valid <= 1'b0;
      end
      if (!first_tbl && tbl_q.size() != 0) begin
        tbl_cur = tbl_q.pop_front();
        s_tbl_valid <= 1'b1;
        s_tbl_write <= tbl_cur.write;
        s_tbl_addr  <= tbl_cur.addr;
        s_tbl_wdata <= tbl_cur.data;
        first_tbl   <= 1'b1;
      end else if (!first_tbl) begin
        s_tbl_valid <= 1'b0;
      end
      m_lr_ready <= 1'b0;
      m_reg_ready <= 1'b0;
      s_rsp_valid <= 1'b0;
      lcpl_done <= 1'b0;
      s_npret_valid <= 1'b0;
      s_drop_valid <= 2'b00;
      pfc_ph_ret <= '0;
      pfc_pd_ret <= '0;
      pfc_init_ph <= 8'd63;
      pfc_init_pd <= 12'd992;
      pfc_init_valid <= 1'b1;
      peer_posted_cnt <= 16'(rnd(0, 20000));
    end else begin
      if (first_req || first_tbl) begin
        check((!first_req || s_req_ready) && (!first_tbl || s_tbl_ready),
              "request and table access taken in the first cycle after reset");
        first_req <= 1'b0;
      end
      first_tbl <= 1'b0;

      // Link down
      if (down && !down_prev) begin
        foreach (npret_q[i]) npret_q[i].due = cyc;
        epoch++;
        kill_in_flight();
        if (flush_start < 0) flush_start = cyc;
      end
      down_prev = down;

      // Accepted request
      if (s_req_valid && s_req_ready) begin
        ent[n_acc].rec = s_req_rec;
        ent[n_acc].acc_cyc = cyc;
        ent[n_acc].epoch = epoch;
        ent[n_acc].fence_lo = int'(peer_posted_cnt);
        ent[n_acc].killed = 0;
        ent[n_acc].old = m_flush;
        if (m_flush && !is_posted_cls(s_req_rec[`MKB_REQ_CLS])) begin
          ent[n_acc].killed   = 1;
          ent[n_acc].kill_cyc = cyc;
        end
        if (m_flush) old_taken++;
        ent[n_acc].race = race_mode;
        ent[n_acc].predicted = 0;
        ent[n_acc].rsp_done = 0;
        ent[n_acc].items = 0;
        if (!is_posted_cls(s_req_rec[`MKB_REQ_CLS])) np_consumed++;
        n_acc++;
      end

      // Predict in order, waiting behind a register access until it answered
      predict_ready();

      // Function reset once the old link's requests are committed
      if (m_func_reset) begin
        int owed;
        owed = 0;
        foreach (q_reg[i]) if (!ent[q_reg[i]].killed) owed++;
        check(m_flush, "function reset outside the flush");
        check(m_evt == '0 && !m_log_valid,
              "event of an old request in the cycle of the function reset, so cfg would see it after");
        check(!rx_busy && pred_idx == n_acc && owed == 0, $sformatf(
              "function reset with old requests left: busy %0d, %0d unpredicted, %0d accesses owed",
              rx_busy, n_acc - pred_idx, owed));
        if (flush_start >= 0) begin
          if (cyc - flush_start > flush_max) flush_max = cyc - flush_start;
          check(cyc - flush_start <= FLUSH_BOUND, $sformatf(
                "function reset %0d cycles after the down event", cyc - flush_start));
          flush_start = -1;
          flush_count++;
        end
        function_reset();
      end

      // Posted descriptors
      if (m_pd_valid) begin
        if (q_pd.size() == 0) begin
          check(0, "descriptor with no posted request outstanding");
        end else begin
          int idx;
          pred_t p;
          logic [`MKB_PD_W-1:0] exp;
          logic [127:0] h;
          bit ok;
          idx = q_pd.pop_front();
          item_done(idx);
          p = ent[idx].p;
          h = ent[idx].rec[`MKB_REQ_HDR];
          check(m_pd_slot == ent[idx].rec[`MKB_REQ_SLOT], $sformatf(
                "descriptor slot %0d expected %0d", m_pd_slot, ent[idx].rec[`MKB_REQ_SLOT]));
          check(
              m_pd_desc[`MKB_PD_HDR] == h && m_pd_desc[`MKB_PD_HPAR] == ent[idx].rec[`MKB_REQ_HPAR],
              "descriptor header");
          exp = '0;
          exp[`MKB_PD_HDR] = h;
          exp[`MKB_PD_HPAR] = ent[idx].rec[`MKB_REQ_HPAR];
          exp[`MKB_PD_DEC] = p.dec;
          exp[`MKB_PD_REASON] = p.reason;
          if (p.dec == `MKB_DEC_FORWARD) begin
            exp[`MKB_PD_ADDR] = p.xaddr[63:2];
            exp[`MKB_PD_APAR] = {^p.xaddr[63:32], ^p.xaddr[31:2]};
          end
          if (ent[idx].race) begin
            // Any table snapshot between acceptance and the window check
            logic [63:0] v;
            int n_alt;
            ok = 0;
            n_alt = 0;
            v = race_base_value;
            for (int i = 0; i < race_hist.size(); i++) begin
              if (race_hist[i].w_cyc <= ent[idx].acc_cyc) v = race_hist[i].value;
            end
            for (int i = -1; i < race_hist.size(); i++) begin
              model_tbl_t t;
              pred_t q;
              logic [`MKB_PD_W-1:0] alt;
              if (i >= 0) begin
                if (race_hist[i].w_cyc <= ent[idx].acc_cyc || race_hist[i].w_cyc > cyc - 2)
                  continue;
                v = race_hist[i].value;
                n_alt++;
              end
              t = mt;
              if (race_kind == 0) begin
                t.allow_valid[RACE_ALLOW] = v[31];
                t.allow_rid[RACE_ALLOW]   = v[15:0];
              end else begin
                t.lut_written[RACE_LUT] = 1;
                t.lut_value[RACE_LUT]   = v;
              end
              q = model_predict(ent[idx].rec, mc, t);
              alt = exp;
              alt[`MKB_PD_DEC] = q.dec;
              alt[`MKB_PD_REASON] = q.reason;
              alt[`MKB_PD_ADDR] = (q.dec == `MKB_DEC_FORWARD) ? q.xaddr[63:2] : 62'd0;
              alt[`MKB_PD_APAR] = (q.dec == `MKB_DEC_FORWARD) ?
                  {^q.xaddr[63:32], ^q.xaddr[31:2]} : 2'd0;
              if (alt == m_pd_desc) ok = 1;
            end
            race_checked++;
            if (n_alt > 0) race_seen_alt++;
            if (!ok) begin
              $display(
                  "tb_mkb_xlat: request %0d accepted %0d dec %0d reason %0d addr %h, history %0d, base %h",
                  idx, ent[idx].acc_cyc, m_pd_desc[`MKB_PD_DEC], m_pd_desc[`MKB_PD_REASON],
                  m_pd_desc[`MKB_PD_ADDR], race_hist.size(), race_base_value);
              foreach (race_hist[i])
              $display("  write at %0d value %h", race_hist[i].w_cyc, race_hist[i].value);
              $display("  model dec %0d reason %0d xaddr %h", p.dec, p.reason, p.xaddr);
            end
            check(ok, $sformatf("racing descriptor of request %0d matches no table snapshot", idx));
          end else if (ent[idx].killed) begin
            if (m_pd_desc[`MKB_PD_DEC] == `MKB_DEC_FORWARD) begin
              check(m_pd_desc == exp, "forwarded descriptor in flight at link down");
            end
          end else begin
            check(m_pd_desc == exp, $sformatf(
                  "descriptor of request %0d: dec %0d reason %0d, expected dec %0d reason %0d",
                  idx,
                  m_pd_desc[`MKB_PD_DEC],
                  m_pd_desc[`MKB_PD_REASON],
                  p.dec,
                  p.reason
                  ));
          end
          if (idx == lat_idx) begin
            check(cyc - ent[idx].acc_cyc == 3, $sformatf(
                  "forwarded write latency %0d cycles, expected 3", cyc - ent[idx].acc_cyc));
            $display("tb_mkb_xlat: forwarded write descriptor %0d cycles after acceptance",
                     cyc - ent[idx].acc_cyc);
          end
          if (m_pd_desc[`MKB_PD_DEC] == `MKB_DEC_FORWARD &&
              m_pd_desc[`MKB_PD_REASON] == `MKB_EVT_RX_POISONED) begin
            desc_fwd_poisoned++;
          end
          case (m_pd_desc[`MKB_PD_DEC])
            `MKB_DEC_FORWARD: desc_fwd++;
            `MKB_DEC_LOCAL: desc_local++;
            default: desc_discard++;
          endcase
        end
      end

      // Forwarded reads, in order, never stalled
      if (m_rr_valid) begin
        bit matched;
        matched = 0;
        rr_seen++;
        while (!matched && q_rr.size() != 0) begin
          int idx;
          pred_t p;
          logic [`MKB_RR_W-1:0] exp;
          bit ok;
          idx = q_rr[0];
          p = ent[idx].p;
          exp = '0;
          exp[`MKB_RR_HDR] = ent[idx].rec[`MKB_REQ_HDR];
          exp[`MKB_RR_HPAR] = ent[idx].rec[`MKB_REQ_HPAR];
          exp[`MKB_RR_ADDR] = p.xaddr[63:2];
          exp[`MKB_RR_APAR] = {^p.xaddr[63:32], ^p.xaddr[31:2]};
          exp[`MKB_RR_FENCE] = ent[idx].rec[`MKB_REQ_FENCE];
          exp[`MKB_RR_FDONE] = ent[idx].rec[`MKB_REQ_FDONE];
          ok = (m_rr_rec == exp) && !expired(idx);
          void'(q_rr.pop_front());
          item_done(idx);
          if (ok || !ent[idx].killed) begin
            check(ok, $sformatf("read record of request %0d: got %h expected %h", idx, m_rr_rec, exp
                  ));
            matched = 1;
            rr_win[p.win]++;
            if (!peer_usable) rr_unusable++;
            if (idx == rd_lat_idx) begin
              check(cyc - ent[idx].acc_cyc == 3, $sformatf(
                    "forwarded read latency %0d cycles, expected 3", cyc - ent[idx].acc_cyc));
              $display("tb_mkb_xlat: forwarded read record %0d cycles after acceptance",
                       cyc - ent[idx].acc_cyc);
            end
            begin
              npret_t n;
              n.due = cyc + rnd(1, 40);
              n.ep  = ent[idx].epoch;
              npret_q.push_back(n);
            end
          end
        end
        if (!matched) check(0, "read record with none expected");
      end

      // Read credits back from the splitter, counted in the cycle the unit takes them
      // One of an old link is only given while the side is still down, where it must be swallowed.
      if (s_npret_valid && npret_cur_ep == epoch && !down) begin
        nph_min++;
        nph_max++;
        npret_sent++;
      end
      s_npret_valid <= 1'b0;
      if (npret_q.size() != 0 && npret_q[0].due <= cyc) begin
        if (npret_q[0].ep == epoch && !down) begin
          s_npret_valid <= 1'b1;
          npret_cur_ep = npret_q[0].ep;
          void'(npret_q.pop_front());
        end else if (npret_q[0].ep != epoch && down) begin
          s_npret_valid <= 1'b1;
          npret_cur_ep = npret_q[0].ep;
          npret_old++;
          void'(npret_q.pop_front());
        end else if (npret_q[0].ep != epoch) begin
          void'(npret_q.pop_front());
        end
      end

      // Register port
      if (m_reg_valid && m_reg_ready) begin
        bit matched;
        matched = 0;
        reg_seen++;
        if (m_flush) flush_acc++;
        while (!matched && q_reg.size() != 0) begin
          int idx;
          pred_t p;
          bit ok;
          idx = q_reg[0];
          p = ent[idx].p;
          ok = m_reg_write == p.acc_write && m_reg_space == p.acc_space &&
              m_reg_addr == p.acc_addr && m_reg_be == p.acc_be && m_reg_qw == p.acc_qw &&
              m_reg_cfg_id == p.acc_cfg_id;
          if (ok && p.acc_write) begin
            ok = m_reg_wdata[31:0] == p.acc_wdata[31:0] &&
                (!p.acc_qw || m_reg_wdata[63:32] == p.acc_wdata[63:32]);
          end
          void'(q_reg.pop_front());
          item_done(idx);
          if (ent[idx].killed && killed_acc_allowed == 0) ok = 0;
          if (ok) begin
            matched = 1;
            cfg_idx = idx;
            if (ent[idx].killed) killed_acc_allowed = 0;
            check(1, "");
          end else if (!ent[idx].killed) begin
            check(0, $sformatf(
                  "register access of request %0d: addr %h space %0d write %0d",
                  idx,
                  m_reg_addr,
                  m_reg_space,
                  m_reg_write
                  ));
            matched = 1;
            cfg_idx = idx;
          end
        end
        if (!matched) begin
          check(0, "register access with none expected");
          cfg_idx = -1;
        end
        cfg_write_q = m_reg_write;
        cfg_space_q = m_reg_space;
        cfg_addr_q = m_reg_addr;
        cfg_be_q = m_reg_be;
        cfg_qw_q = m_reg_qw;
        cfg_wdata_q = m_reg_wdata;
        cfg_state = 1;
        cfg_wait = rnd(0, 5);
      end

      // Response: apply the effect, wait for table writes, then answer
      s_rsp_valid <= 1'b0;
      if (cfg_state == 1) begin
        if (cfg_wait > 0) begin
          cfg_wait--;
        end else begin
          for (int j = 0; j < (cfg_qw_q ? 2 : 1); j++) begin
            if (cfg_write_q) begin
              if (cfg_space_q)
                cfg_write(int'(cfg_addr_q) + j, cfg_be_q[4*j+:4], cfg_wdata_q[32*j+:32]);
              else bar0_write(int'(cfg_addr_q) + j, cfg_be_q[4*j+:4], cfg_wdata_q[32*j+:32]);
            end
          end
          cfg_state = 2;
        end
      end
      if (cfg_state == 2 && cfg_tbl_pending == 0) begin
        logic [1:0] status;
        logic [63:0] data;
        int a;
        a = int'(cfg_addr_q);
        status = `MKB_RSP_OK;
        if (cfg_space_q && a >= 'h3C0) status = `MKB_RSP_UR;
        if (!cfg_space_q && (a >= 'hE00 || (cfg_qw_q && a + 1 >= 'hE00))) status = `MKB_RSP_CA;
        if (cfg_space_q) begin
          data = {
            32'($urandom),
            (a == 1) ? {30'd0, mc.mse, 1'b0} : (a == 17) ? {30'd0, {2{mc.d3hot}}} : hash_dw(1, a)
          };
        end else begin
          data = {cfg_qw_q ? bar0_read(a + 1) : 32'($urandom), bar0_read(a)};
        end
        s_rsp_valid  <= 1'b1;
        s_rsp_status <= status;
        s_rsp_data   <= data;
        if (cfg_idx >= 0) begin
          ent[cfg_idx].rsp_done   = 1;
          ent[cfg_idx].rsp_status = status;
          ent[cfg_idx].rsp_data   = data;
          if (!ent[cfg_idx].p.posted && !ent[cfg_idx].killed && status != `MKB_RSP_OK) begin
            logic [15:0] e;
            e = '0;
            e[(status==`MKB_RSP_UR)?`MKB_EVT_UR : `MKB_EVT_CA] = 1;
            ent[cfg_idx].p.evt |= e;
            ent[cfg_idx].p.log = 1;
            ent[cfg_idx].p.log_code = (status == `MKB_RSP_UR) ? `MKB_EVT_UR : `MKB_EVT_CA;
            add_events(cfg_idx, e, 1);
            q_log.push_back(cfg_idx);
            ent[cfg_idx].items++;
          end
        end
        cfg_state = 3;
      end else if (cfg_state == 3) begin
        // The answer is visible this cycle, so later requests see its effect
        if (block_idx == cfg_idx) block_idx = -1;
        cfg_state = 0;
        predict_ready();
      end
      m_reg_ready <= (cfg_state == 0) && chance(reg_ready_pct);

      // Local records
      if (m_lr_valid && m_lr_ready) begin
        bit matched;
        matched = 0;
        lr_seen++;
        check(!(^m_lr_rec), "local record parity");
        while (!matched && q_lr.size() != 0) begin
          int idx;
          logic [`MKB_LR_W-1:0] exp;
          logic [`MKB_LR_W-1:0] got;
          bit ok;
          idx = q_lr[0];
          exp = expected_lr(idx);
          got = m_lr_rec;
          got[`MKB_LR_FENCE] = '0;
          got[`MKB_LR_PAR] = 1'b0;
          ok = (got == exp) && (!ent[idx].p.acc || ent[idx].rsp_done) && !expired(idx);
          void'(q_lr.pop_front());
          item_done(idx);
          if (ok || !ent[idx].killed) begin
            int f;
            f = int'(m_lr_rec[`MKB_LR_FENCE]);
            check(ok, $sformatf("local record of request %0d: got %h expected %h", idx, got, exp));
            check(f >= ent[idx].fence_lo && f <= int'(peer_posted_cnt), "local record fence");
            matched = 1;
            if (m_lr_rec[`MKB_LR_KIND] != `MKB_LK_PME_TO_ACK) begin
              lcpl_t l;
              l.due = cyc + rnd(2, 24);
              l.idx = idx;
              l.ep  = ent[idx].epoch;
              lcpl_q.push_back(l);
            end
          end
        end
        if (!matched) check(0, "local record with none expected");
      end
      m_lr_ready <= chance(100 - lr_bp_pct);

      // Non-posted requests that rx dropped return their credits here
      for (int lane = 0; lane < 2; lane++) begin
        if (s_drop_valid[lane] && !s_drop_posted[lane]) begin
          nph_min++;
          nph_max++;
          npd_min += int'(s_drop_units[lane*`MKB_DROP_UNITS_W+:`MKB_DROP_UNITS_W]);
          npd_max += int'(s_drop_units[lane*`MKB_DROP_UNITS_W+:`MKB_DROP_UNITS_W]);
        end
      end
      s_drop_valid <= 2'b00;
      if (gen_on && gen_left > 0 && chance(drop_pct)) begin
        s_drop_valid <= 2'(rnd(1, 3));
        s_drop_posted <= 2'($urandom);
        s_drop_units <= {
          9'(chance(70) ? rnd(0, 2) : rnd(0, 256)), 9'(chance(70) ? rnd(0, 2) : rnd(0, 256))
        };
      end

      // Completions leaving toward the link, in order
      if (lcpl_done && ent[lcpl_cur].epoch == epoch && !down) begin
        nph_min++;
        nph_max++;
        npd_min += int'(ent[lcpl_cur].p.npd);
        npd_max += int'(ent[lcpl_cur].p.npd);
      end
      lcpl_done <= 1'b0;
      if (lcpl_q.size() != 0 && lcpl_q[0].due <= cyc && !lcpl_done) begin
        lcpl_t l;
        l = lcpl_q.pop_front();
        lcpl_done <= 1'b1;
        lcpl_cur = l.idx;
      end

      // Logs and events
      for (int b = 0; b < 16; b++) begin
        if (m_evt[b]) evt_seen[b]++;
      end
      if (m_log_valid) begin
        bit matched;
        matched = 0;
        while (!matched && q_log.size() != 0) begin
          int idx;
          bit ok;
          idx = q_log[0];
          ok = m_log_code == ent[idx].p.log_code && m_log_hdr == ent[idx].rec[`MKB_REQ_HDR] &&
              !expired(idx);
          void'(q_log.pop_front());
          item_done(idx);
          if (ok || !ent[idx].killed) begin
            check(ok, $sformatf(
                  "log of request %0d: code %0d expected %0d", idx, m_log_code, ent[idx].p.log_code
                  ));
            matched = 1;
          end
        end
        if (!matched) check(0, "log with none expected");
      end
      if (m_spl_valid) begin
        bit matched;
        matched = 0;
        while (!matched && q_spl.size() != 0) begin
          int idx;
          bit ok;
          idx = q_spl[0];
          ok  = m_spl_value == ent[idx].p.spl_value && !expired(idx);
          void'(q_spl.pop_front());
          item_done(idx);
          if (ok || !ent[idx].killed) begin
            check(ok, $sformatf("slot power value %h expected %h", m_spl_value, ent[idx].p.spl_value
                  ));
            matched = 1;
          end
        end
        if (!matched) check(0, "slot power capture with none expected");
      end

      // Receive flow control
      nph_seen += int'(m_rxfc_nph_ret);
      npd_seen += int'(m_rxfc_npd_ret);
      check(nph_seen <= nph_max && npd_seen <= npd_max, $sformatf(
            "NP credits returned %0d/%0d beyond %0d/%0d", nph_seen, npd_seen, nph_max, npd_max));
      check(
          m_rxfc_ph_ret == pfc_ph_ret && m_rxfc_pd_ret == pfc_pd_ret &&
            m_rxfc_init_ph == pfc_init_ph && m_rxfc_init_pd == pfc_init_pd,
          "posted credits pass through");
      check(
          m_rxfc_init_nph == 8'd32 && m_rxfc_init_npd == 12'd64 && m_rxfc_init_cplh == 0 &&
            m_rxfc_init_cpld == 0,
          "initial non-posted and completion credits");
      // The advertisement is registered, so it follows pbuf one cycle later
      check(!m_rxfc_init_valid || pfc_valid_prev, "init_valid only with pbuf ready");
      // It is withdrawn in the cycle after a warning of down
      check(!m_rxfc_init_valid || !down_warned_prev, "init_valid in the cycle after the down warning");
      if (down_warned_prev) n_down_warnings++;
      down_warned_prev = down_soon && !down;
      // Compare with what was owed at the edge the advertisement was registered
      begin
        int owed;
        owed = (lcpl_done && ent[lcpl_cur].epoch != epoch) ? 1 : 0;
        foreach (lcpl_q[i]) if (lcpl_q[i].ep != epoch) owed++;
        check(!m_rxfc_init_valid || old_owed_prev == 0,
              "init_valid while completions of the old link are owed");
        old_owed_prev = owed;
      end
      pfc_ph_ret <= 2'($urandom);
      pfc_pd_ret <= 7'($urandom);
      if (pfc_hold) begin
        pfc_init_valid <= 1'b1;
      end else if (chance(2)) begin
        pfc_init_ph <= 8'($urandom);
        pfc_init_pd <= 12'($urandom);
        pfc_init_valid <= chance(70);
      end
      if (chance(15)) peer_posted_cnt <= peer_posted_cnt + 16'd1;
      if (chance(10)) peer_usable <= chance(70);

      // Table port: accepted operations and read answers
      if (m_tbl_rvalid) begin
        trd_seen++;
        if (q_trd.size() == 0) check(0, "table read answer with none expected");
        else begin
          logic [63:0] e;
          e = q_trd.pop_front();
          check(m_tbl_rdata == e, $sformatf("table read %h expected %h", m_tbl_rdata, e));
        end
      end
      if (s_tbl_valid && s_tbl_ready) begin
        if (tbl_cur.write) begin
          if (tbl_cur.addr[8]) begin
            if (!tbl_cur.addr[7] && tbl_cur.addr[6:5] != 2'd3) begin
              mt.allow_valid[tbl_cur.addr[6:0]] = tbl_cur.data[31];
              mt.allow_rid[tbl_cur.addr[6:0]]   = tbl_cur.data[15:0];
            end
          end else begin
            mt.lut_written[tbl_cur.addr[7:0]] = 1;
            mt.lut_value[tbl_cur.addr[7:0]]   = tbl_cur.data;
          end
          if (tbl_cur.src == 1) cfg_tbl_pending--;
          if (tbl_cur.src == 2) begin
            race_hist_t hh;
            hh.w_cyc = cyc;
            hh.value = tbl_cur.data;
            race_hist.push_back(hh);
          end
        end else begin
          logic [63:0] e;
          if (tbl_cur.addr[8]) begin
            e = (!tbl_cur.addr[7] && tbl_cur.addr[6:5] != 2'd3) ?
                {32'd0, mt.allow_valid[tbl_cur.addr[6:0]], 15'd0, mt.allow_rid[tbl_cur.addr[6:0]]} :
                64'd0;
          end else begin
            e = mt.lut_written[tbl_cur.addr[7:0]] ? mt.lut_value[tbl_cur.addr[7:0]] : 64'd0;
          end
          q_trd.push_back(e);
        end
      end
      if (!s_tbl_valid || s_tbl_ready) begin
        if (tbl_q.size() != 0) begin
          tbl_cur = tbl_q.pop_front();
          s_tbl_valid <= 1'b1;
          s_tbl_write <= tbl_cur.write;
          s_tbl_addr  <= tbl_cur.addr;
          s_tbl_wdata <= tbl_cur.data;
        end else begin
          s_tbl_valid <= 1'b0;
        end
      end

      // Background table reads and racing table writes
      if (chance(tbl_rd_pct) && tbl_q.size() < 4) begin
        tbl_op_t op;
        op.write = 0;
        op.addr  = chance(50) ? 9'(rnd(0, 15)) : 9'($urandom);
        op.data  = rnd64();
        op.src   = 0;
        tbl_q.push_back(op);
      end
      if (race_mode && gen_left > 0 && race_gap == 0) begin
        tbl_op_t op;
        race_toggle = !race_toggle;
        op.write = 1;
        op.src = 2;
        if (race_kind == 0) begin
          op.addr = 9'('h100 + RACE_ALLOW);
          op.data = race_toggle ? {32'd0, 1'b0, 15'd0, rids[7]} : {32'd0, 1'b1, 15'd0, rids[6]};
        end else begin
          op.addr = 9'(RACE_LUT);
          op.data = race_toggle ? 64'h0000_0123_4560_0001 : 64'h0000_0ABC_DEF0_0000;
        end
        tbl_q.push_back(op);
        race_gap = rnd(1, 6);
      end else if (race_gap > 0) begin
        race_gap--;
      end

      // Request driver
      // During the flush only the requests the receive queue held at the down event are
      // offered, back to back, and the queue reports them as busy.
      if (m_flush && (!s_req_valid || s_req_ready)) begin
        if (old_more > 0 && dir_q.size() != 0) begin
          s_req_valid <= 1'b1;
          s_req_rec   <= dir_q.pop_front();
          old_more <= old_more - 1;
        end else if (old_more > 0 && gen_on && gen_left > 0) begin
          s_req_valid <= 1'b1;
          s_req_rec   <= make_random();
          gen_left--;
          old_more <= old_more - 1;
        end else begin
          s_req_valid <= 1'b0;
          old_more <= 0;
        end
      end else if (!s_req_valid || s_req_ready) begin
        if (dir_q.size() != 0 && !chance(req_gap_pct)) begin
          s_req_valid <= 1'b1;
          s_req_rec   <= dir_q.pop_front();
        end else if (gen_on && gen_left > 0 && !chance(req_gap_pct)) begin
          s_req_valid <= 1'b1;
          if (race_mode) begin
            logic [63:0] a;
            if (race_kind == 0) a = bar_address(2);
            else
              a = {32'd0, mc.bar1} | (64'(RACE_LUT) << (mc.sz1 - 8)) | (rnd64() & low_mask(
                mc.sz1 - 8
              ) & ~64'h3);
            s_req_rec <= make_mem(
                1, a, rnd(1, 16), 4'hF, 4'hF, chance(50) ? rids[6] : rids[7], 0, rnd64()
            );
          end else begin
            s_req_rec <= make_random();
          end
          gen_left--;
        end else begin
          s_req_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence

  function automatic int live_items();
    int n;
    n = q_pd.size();
    foreach (q_rr[i]) if (!ent[q_rr[i]].killed) n++;
    foreach (q_reg[i]) if (!ent[q_reg[i]].killed) n++;
    foreach (q_lr[i]) if (!ent[q_lr[i]].killed) n++;
    foreach (q_log[i]) if (!ent[q_log[i]].killed) n++;
    foreach (q_spl[i]) if (!ent[q_spl[i]].killed) n++;
    return n;
  endfunction

  function automatic bit quiet();
    return dir_q.size() == 0 && !(gen_on && gen_left > 0) && !s_req_valid &&
        pred_idx == n_acc && live_items() == 0 && lcpl_q.size() == 0 && npret_q.size() == 0 &&
        cfg_state == 0 &&
        tbl_q.size() == 0 && !s_tbl_valid && q_trd.size() == 0 && !m_lr_valid && !down && !m_flush &&
        !lcpl_done;
  endfunction

  task automatic wait_quiet(input string what);
    int n;
    n = 0;
    while (!quiet() || n < 16) begin
      @(negedge clk);
      if (quiet()) n++;
      else n = 0;
    end
    // Drop what requests killed by a link down left behind
    q_rr.delete();
    q_reg.delete();
    q_lr.delete();
    q_log.delete();
    q_spl.delete();
    $display("tb_mkb_xlat: cycle %0d %s done, %0d requests so far", cyc, what, n_acc);
  endtask

  task automatic check_totals(input string what);
    for (int b = 0; b < 16; b++) begin
      check(evt_seen[b] >= evt_min[b] && evt_seen[b] <= evt_max[b], $sformatf(
            "%s: event %0d seen %0d times, expected %0d..%0d",
            what,
            b,
            evt_seen[b],
            evt_min[b],
            evt_max[b]
            ));
    end
    check(nph_seen >= nph_min && nph_seen <= nph_max, $sformatf(
          "%s: NPH returned %0d, expected %0d..%0d", what, nph_seen, nph_min, nph_max));
    check(npd_seen >= npd_min && npd_seen <= npd_max, $sformatf(
          "%s: NPD returned %0d, expected %0d..%0d", what, npd_seen, npd_min, npd_max));
    check(m_rxfc_init_valid == pfc_valid_prev, $sformatf("%s: init_valid at rest", what));
    check(s_req_ready, $sformatf("%s: ready at rest", what));
  endtask

  // Hold the side down through flow-control initialization
  // pbuf offers a valid posted part throughout, so the advertisement must turn
  // valid while down once the completions of the old link are gone.
  task automatic wait_init_during_down(input int min_cycles);
    int waited;
    pfc_hold = 1;
    repeat (min_cycles) @(negedge clk);
    waited = 0;
    while (!m_rxfc_init_valid && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    check(m_rxfc_init_valid, "init_valid rises while the link is down");
    $display("tb_mkb_xlat: cycle %0d init_valid high while down, %0d cycles after the minimum",
             cyc, waited);
    repeat (rnd(
        1, 8
    )) begin
      @(negedge clk);
      check(m_rxfc_init_valid, "init_valid stays high while down");
    end
  endtask

  // Translate through the tables as programmed before the link went down
  task automatic check_tables_kept();
    int valid_entries;
    int forwarded;
    valid_entries = 0;
    for (int i = 0; i < 96; i++) if (mt.allow_valid[i]) valid_entries++;
    for (int i = 0; i < 256; i++) if (mt.lut_written[i] && mt.lut_value[i][0]) valid_entries++;
    check(valid_entries > 8, "tables programmed before the link down");
    for (int i = 0; i < 96; i++) begin
      tbl_op_t op;
      op.write = 0;
      op.addr  = 9'('h100 + i);
      op.data  = 64'd0;
      op.src   = 0;
      tbl_q.push_back(op);
    end
    for (int i = 0; i < 16; i++) begin
      tbl_op_t op;
      op.write = 0;
      op.addr  = 9'(i);
      op.data  = 64'd0;
      op.src   = 0;
      tbl_q.push_back(op);
    end
    push_enable();
    wait_quiet("table read-back after link down");
    forwarded = desc_fwd;
    run_random(300, "traffic on the kept tables");
    check(desc_fwd > forwarded, "writes forwarded through the kept tables");
  endtask

  // Take the side down with the requests the receive queue holds at that moment
  task automatic take_down();
    old_more = (old_burst >= 0) ? old_burst : rnd(0, 5);
    down = 1'b1;
  endtask

  task automatic run_random(input int count, input string what);
    $display("tb_mkb_xlat: cycle %0d %s, %0d requests", cyc, what, count);
    gen_left = count;
    gen_on   = 1;
    while (gen_left > 0) @(negedge clk);
    gen_on = 0;
    wait_quiet(what);
    check_totals(what);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mkb_xlat: seed %0d", seed);
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    down = 1'b0;
    peer_usable = 1'b1;
    n_acc = 0;
    pred_idx = 0;
    block_idx = -1;
    epoch = 0;
    lat_idx = -1;
    rd_lat_idx = -1;
    rr_seen = 0;
    rr_unusable = 0;
    npret_sent = 0;
    npret_old = 0;
    for (int w = 0; w < 3; w++) rr_win[w] = 0;
    posted_slot = 0;
    gen_on = 0;
    gen_left = 0;
    req_gap_pct = 20;
    lr_bp_pct = 20;
    tbl_rd_pct = 5;
    reg_ready_pct = 60;
    drop_pct = 3;
    race_mode = 0;
    race_gap = 0;
    pfc_hold = 0;
    bar0_reg_pct = 25;
    for (int b = 0; b < 16; b++) begin
      evt_min[b]  = 0;
      evt_max[b]  = 0;
      evt_seen[b] = 0;
    end
    nph_min  = 0;
    nph_max  = 0;
    npd_min  = 0;
    npd_max  = 0;
    nph_seen = 0;
    npd_seen = 0;
    for (int i = 0; i < 8; i++) rids[i] = 16'($urandom);
    set_layout(0);
    function_reset();
    table_clear();
    repeat (6) @(negedge clk);
    rst_n = 1'b1;

    // Ready in the first cycle after reset
    @(negedge clk);
    check(s_req_ready && s_tbl_ready, "ready in the first cycle after reset");

    $display("tb_mkb_xlat: programming windows through BAR0");
    push_setup();
    wait_quiet("setup");
    check(mc.mse && mc.win_ctrl == 3'd7, "setup took effect");

    // Latency of one forwarded write into an empty pipeline
    req_gap_pct = 0;
    begin
      logic [`MKB_REQ_W-1:0] r;
      r = make_mem(1, bar_address(2), 16, 4'hF, 4'hF, rids[1], 0, rnd64());
      lat_idx = n_acc;
      dir_q.push_back(r);
    end
    wait_quiet("latency");
    begin
      logic [`MKB_REQ_W-1:0] r;
      r = make_mem(0, bar_address(4), 16, 4'hF, 4'hF, rids[2], 0, rnd64());
      rd_lat_idx = n_acc;
      dir_q.push_back(r);
    end
    wait_quiet("read latency");
    req_gap_pct = 20;

    // Random traffic with back-pressure on every port
    run_random(4000, "random traffic");

    $display("tb_mkb_xlat: back-to-back requests, heavy local record back-pressure");
    req_gap_pct = 0;
    lr_bp_pct = 70;
    reg_ready_pct = 30;
    tbl_rd_pct = 20;
    run_random(3000, "back-pressure traffic");
    lr_bp_pct = 10;
    reg_ready_pct = 90;
    tbl_rd_pct = 5;

    // Allow-list entry rewritten while writes that hit it are in flight
    push_enable();
    for (int e = 0; e < 32; e++) begin
      push_bar0_write('h40 + 32 + e, (32 + e == RACE_ALLOW) ? {1'b1, 15'd0, rids[6]} : 32'd0);
    end
    wait_quiet("race setup");
    race_base_value = {32'd0, 1'b1, 15'd0, rids[6]};
    check(mt.allow_valid[RACE_ALLOW] && mt.allow_rid[RACE_ALLOW] == rids[6] && mc.win_ctrl[1],
          "allow race entry programmed");
    race_hist.delete();
    race_kind = 0;
    race_mode = 1;
    race_checked = 0;
    race_seen_alt = 0;
    run_random(1500, "allow-list race");
    race_mode = 0;
    $display("tb_mkb_xlat: %0d racing writes checked, %0d with a table write in flight",
             race_checked, race_seen_alt);
    check(race_seen_alt > 50, "allow-list race exercised");

    // Lookup-table segment rewritten while writes hit it
    push_enable();
    push_bar0_write('h200 + 2 * RACE_LUT, 32'h0000_1001);
    push_bar0_write('h200 + 2 * RACE_LUT + 1, 32'h0000_0022);
    for (int e = 0; e < 2; e++) push_bar0_write('h40 + e, {1'b1, 15'd0, rids[6+e]});
    wait_quiet("lookup race setup");
    race_base_value = 64'h0000_0022_0000_1001;
    check(mt.lut_written[RACE_LUT] && mt.lut_value[RACE_LUT] == race_base_value,
          "lookup race entry programmed");
    race_hist.delete();
    race_kind = 1;
    race_mode = 1;
    race_checked = 0;
    race_seen_alt = 0;
    run_random(1500, "lookup-table race");
    race_mode = 0;
    $display("tb_mkb_xlat: %0d racing writes checked, %0d with a table write in flight",
             race_checked, race_seen_alt);
    check(race_seen_alt > 50, "lookup-table race exercised");

    // Link down in mid-traffic, then program again
    // A hot reset is a one-cycle down, a link down lasts longer
    push_setup();
    wait_quiet("setup before link down");
    req_gap_pct = 0;
    lr_bp_pct   = 30;
    for (int n = 0; n < 8; n++) begin
      drop_pct = 0;
      gen_left = 600;
      gen_on   = 1;
      repeat (rnd(50, 400)) @(negedge clk);
      $display("tb_mkb_xlat: cycle %0d link down", cyc);
      down_soon = 1'b1;
      @(negedge clk);
      take_down();
      down_soon = 1'b0;
      if (n % 2 == 0) begin
        @(negedge clk);
      end else begin
        wait_init_during_down(rnd(2, 40));
      end
      down = 1'b0;
      while (m_flush) @(negedge clk);
      if (n % 2 != 0) begin
        repeat (24) begin
          @(negedge clk);
          check(m_rxfc_init_valid, "init_valid held after the link came up");
        end
        pfc_hold = 0;
      end
      gen_on   = 0;
      gen_left = 0;
      wait_quiet("drain after link down");
      check_totals("after link down");
      check_tables_kept();
      push_setup();
      wait_quiet("setup after link down");
      drop_pct = 3;
      run_random(500, "traffic after link down");
    end

    // Configuration and BAR0 requests queued at a hot reset pulse and at a long link-down
    // Their posted BAR0 writes must reach the function before its reset, the rest is discarded.
    for (int n = 0; n < 8; n++) begin
      logic [`MKB_REQ_W-1:0] burst[$];
      int taken_before;
      int acc_before;
      int posted;
      push_setup();
      wait_quiet("setup before a queued burst");
      burst.delete();
      posted = 0;
      for (int k = 0; k < 6; k++) begin
        logic [`MKB_REQ_W-1:0] r;
        if (chance(60)) r = make_bar0(chance(70));
        else r = make_cfg(chance(50), rnd(0, 15), $urandom, 0, 0, 4'hF, 0);
        r[`MKB_REQ_END_KNOWN] = 1'b1;
        r[`MKB_REQ_END_OK] = 1'b1;
        if (is_posted_cls(r[`MKB_REQ_CLS])) posted++;
        burst.push_back(r);
      end
      taken_before = old_taken;
      acc_before = flush_acc;
      foreach (burst[k]) dir_q.push_back(burst[k]);
      old_burst = burst.size();
      take_down();
      if (n % 2 == 0) begin
        @(negedge clk);
      end else begin
        repeat (rnd(30, 80)) @(negedge clk);
      end
      down = 1'b0;
      while (m_flush) @(negedge clk);
      old_burst = -1;
      $display("tb_mkb_xlat: cycle %0d queued burst at a %s, %0d posted, %0d register accesses in the flush",
               cyc, (n % 2 == 0) ? "hot reset pulse" : "link-down", posted, flush_acc - acc_before);
      check(old_taken - taken_before == burst.size(), $sformatf(
            "%0d of %0d queued requests taken during the flush", old_taken - taken_before, burst.size()));
      wait_quiet("drain after a queued burst");
      check_totals("after a queued burst");
    end
    check(flush_count >= 16, "function resets after the old link's requests");
    $display("tb_mkb_xlat: %0d flushes, %0d old requests, longest flush %0d cycles, %0d register accesses in them",
             flush_count, old_taken, flush_max, flush_acc);
    req_gap_pct = 10;

    // Second BAR layout with overlapping BARs and 64-bit addresses
    $display("tb_mkb_xlat: second BAR layout");
    set_layout(1);
    push_setup();
    wait_quiet("setup of second layout");
    req_gap_pct = 15;
    lr_bp_pct   = 25;
    run_random(4000, "second layout traffic");

    // Reset in mid-traffic, with a request waiting in the first cycle after it
    for (int n = 0; n < 3; n++) begin
      gen_left = 1000;
      gen_on   = 1;
      repeat (rnd(100, 600)) @(negedge clk);
      $display("tb_mkb_xlat: cycle %0d reset in mid-traffic", cyc);
      gen_on   = 0;
      gen_left = 0;
      dir_q.delete();
      tbl_q.delete();
      rst_n = 1'b0;
      repeat (rnd(1, 4)) @(negedge clk);
      posted_slot = 0;
      push_setup();
      begin
        tbl_op_t op;
        op.write = 0;
        op.addr  = 9'(rnd(0, 511));
        op.data  = 64'd0;
        op.src   = 0;
        tbl_q.push_back(op);
      end
      @(negedge clk);
      rst_n = 1'b1;
      wait_quiet("setup after reset");
      check(mc.mse && mc.win_ctrl == 3'd7, "setup after reset took effect");
      set_layout(2);
      push_setup();
      wait_quiet("setup of a random layout");
      run_random(1500, "random layout traffic");
    end

    $display("tb_mkb_xlat: descriptors forward %0d local %0d discard %0d", desc_fwd, desc_local,
             desc_discard);
    $display("tb_mkb_xlat: local records %0d, register accesses %0d, table reads %0d", lr_seen,
             reg_seen, trd_seen);
    $display("tb_mkb_xlat: events UR %0d CA %0d parity %0d poisoned %0d", evt_seen[`MKB_EVT_UR],
             evt_seen[`MKB_EVT_CA], evt_seen[`MKB_EVT_HDR_PARITY], evt_seen[`MKB_EVT_RX_POISONED]);
    $display("tb_mkb_xlat: %0d forwarded writes marked poisoned", desc_fwd_poisoned);
    $display(
        "tb_mkb_xlat: forwarded reads %0d (lookup table %0d, BAR2 %0d, BAR4 %0d), %0d with the peer unusable",
        rr_seen, rr_win[0], rr_win[1], rr_win[2], rr_unusable);
    $display("tb_mkb_xlat: read credits returned %0d, %0d of an old link swallowed", npret_sent,
             npret_old);
    check(rr_win[0] > 50 && rr_win[1] > 50 && rr_win[2] > 50,
          "reads forwarded through every window");
    check(rr_unusable > 20 && npret_sent > 500 && npret_old > 0, "read credits exercised");
    check(desc_fwd > 500 && desc_local > 200 && desc_discard > 200, "descriptor mix");
    check(desc_fwd_poisoned > 5, "poisoned forwards marked in the descriptor");
    check(lr_seen > 1000 && reg_seen > 500 && trd_seen > 200, "local traffic mix");
    $display("tb_mkb_xlat: advertisement withdrawal checked at %0d downs", n_down_warnings);
    check(n_down_warnings > 5, "advertisement watched as the side went down");
    $display("tb_mkb_xlat: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_xlat: failures");
    $finish;
  end

endmodule
