// Configuration unit testbench

`timescale 1ns / 10ps
`include "mkb_defs.vh"

module tb_mkb_cfg;
  import mkb_cfg_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  logic rst_n;
  logic link_up[2];
  logic hot_reset[2];

  // APB ports
  logic [15:0] paddr[2];
  logic psel[2];
  logic penable[2];
  logic pwrite[2];
  logic [31:0] pwdata[2];
  logic [3:0] pstrb[2];
  logic [2:0] pprot[2];
  logic pready[2];
  logic [31:0] prdata[2];
  logic pslverr[2];

  // Register and table ports
  logic reg_valid[2];
  logic reg_ready[2];
  logic reg_write[2];
  logic reg_space[2];
  logic [`MKB_REG_ADDR_W-1:0] reg_addr[2];
  logic [7:0] reg_be[2];
  logic reg_qw[2];
  logic [63:0] reg_wdata[2];
  logic [12:0] reg_cfg_id[2];
  logic rsp_valid[2];
  logic [`MKB_RSP_W-1:0] rsp_status[2];
  logic [63:0] rsp_data[2];
  logic tbl_valid[2];
  logic tbl_ready[2];
  logic tbl_write[2];
  logic [`MKB_TBL_ADDR_W-1:0] tbl_addr[2];
  logic [63:0] tbl_wdata[2];
  logic tbl_rvalid[2];
  logic [63:0] tbl_rdata[2];
  logic spl_valid[2];
  logic [9:0] spl_value[2];
  logic [`MKB_FCFG_W-1:0] fcfg[2];
  logic down[2];
  logic usable[2];

  // Function reset as xlat gives it, from a register: one cycle after the down event, or one
  // cycle after the old link's requests are committed
  logic reset_hold[2] = '{1'b0, 1'b0};
  logic reset_pending[2] = '{1'b0, 1'b0};
  logic func_reset[2] = '{1'b0, 1'b0};

  for (genvar s = 0; s < 2; s++) begin : g_func_reset
    always @(posedge clk) begin
      reset_pending[s] <= (down[s] || reset_pending[s]) && reset_hold[s];
      func_reset[s] <= (down[s] || reset_pending[s]) && !reset_hold[s];
    end
  end

  // Events and logs
  logic [`MKB_EVT_SRC*`MKB_EVT_N-1:0] evt[2];
  logic [`MKB_LOG_SRC-1:0] log_valid[2];
  logic [`MKB_LOG_SRC*`MKB_LOG_CODE_W-1:0] log_code[2];
  logic [`MKB_LOG_SRC*`MKB_HDR_W-1:0] log_hdr[2];
  logic old_write[2];

  // Error units, AER access and event feed
  logic flush_busy[2];
  logic aer_valid[2];
  logic aer_write[2];
  logic [3:0] aer_addr[2];
  logic [3:0] aer_be[2];
  logic [31:0] aer_wdata[2];
  logic [31:0] aer_rdata[2];
  logic [`MKB_EVT_N-1:0] err_evt[2];
  logic [`MKB_REJ_N-1:0] err_reject[2];
  logic err_log_valid[2];
  logic [`MKB_LOG_CODE_W-1:0] err_log_code[2];
  logic [`MKB_HDR_W-1:0] err_log_hdr[2];
  logic [`MKB_LOG_CODE_W-1:0] err_log_last_code[2];
  logic [`MKB_HDR_W-1:0] err_log_last_hdr[2];
  logic err_log_old[2];
  logic err_log_last_old[2];
  logic error_event[2];
  logic msg_valid[2];
  logic [7:0] msg_code[2];
  logic status_cor[2];
  logic status_nonfatal[2];
  logic status_fatal[2];
  logic status_serr[2];
  logic msg_ready[2] = '{1'b1, 1'b1};

  // Doorbell bus and occupancy
  logic db_valid;
  logic db_write;
  logic db_func;
  logic [11:0] db_addr;
  logic [7:0] db_be;
  logic db_qw;
  logic [63:0] db_wdata;
  logic [63:0] db_rdata;
  logic [8:0] tag_busy[2];
  logic [8:0] tag_quarantined[2];
  logic [5:0] read_count[2];
  logic [`MKB_PB_SLOT_W:0] pbuf_free_slots[2];
  logic [`MKB_PB_UNIT_W:0] pbuf_free_units[2];
  logic [`MKB_STAMP_W-1:0] timeout_ticks;

  for (genvar s = 0; s < 2; s++) begin : g_err
    mkb_err #(
        .SIDE(s)
    ) u_err (
        .clk(clk),
        .rst_n(rst_n),
        .link_up(link_up[s]),
        .hot_reset(hot_reset[s]),
        .fcfg(fcfg[s]),
        .flush_busy(flush_busy[s]),
        .func_reset(func_reset[s]),
        .down(down[s]),
        .usable(usable[s]),
        .peer_event(),
        .error_event(error_event[s]),
        .s_aer_valid(aer_valid[s]),
        .s_aer_write(aer_write[s]),
        .s_aer_addr(aer_addr[s]),
        .s_aer_be(aer_be[s]),
        .s_aer_wdata(aer_wdata[s]),
        .m_aer_rdata(aer_rdata[s]),
        .s_evt(err_evt[s]),
        .s_reject(err_reject[s]),
        .s_log_valid(err_log_valid[s]),
        .s_log_code(err_log_code[s]),
        .s_log_hdr(err_log_hdr[s]),
        .s_log_last_code(err_log_last_code[s]),
        .s_log_last_hdr(err_log_last_hdr[s]),
        .s_log_old(err_log_old[s]),
        .s_log_last_old(err_log_last_old[s]),
        .m_status_cor(status_cor[s]),
        .m_status_nonfatal(status_nonfatal[s]),
        .m_status_fatal(status_fatal[s]),
        .m_status_serr(status_serr[s]),
        .m_msg_valid(msg_valid[s]),
        .m_msg_ready(msg_ready[s]),
        .m_msg_code(msg_code[s])
    );
  end

  mkb_cfg dut (
      .clk(clk),
      .rst_n(rst_n),
      .down_a(down[0]),
      .func_reset_a(func_reset[0]),
      .usable_a(usable[0]),
      .down_b(down[1]),
      .func_reset_b(func_reset[1]),
      .usable_b(usable[1]),
      .s_apb_a_paddr(paddr[0]),
      .s_apb_a_psel(psel[0]),
      .s_apb_a_penable(penable[0]),
      .s_apb_a_pwrite(pwrite[0]),
      .s_apb_a_pwdata(pwdata[0]),
      .s_apb_a_pstrb(pstrb[0]),
      .s_apb_a_pprot(pprot[0]),
      .s_apb_a_pready(pready[0]),
      .s_apb_a_prdata(prdata[0]),
      .s_apb_a_pslverr(pslverr[0]),
      .s_apb_b_paddr(paddr[1]),
      .s_apb_b_psel(psel[1]),
      .s_apb_b_penable(penable[1]),
      .s_apb_b_pwrite(pwrite[1]),
      .s_apb_b_pwdata(pwdata[1]),
      .s_apb_b_pstrb(pstrb[1]),
      .s_apb_b_pprot(pprot[1]),
      .s_apb_b_pready(pready[1]),
      .s_apb_b_prdata(prdata[1]),
      .s_apb_b_pslverr(pslverr[1]),
      .s_reg_a_valid(reg_valid[0]),
      .s_reg_a_ready(reg_ready[0]),
      .s_reg_a_write(reg_write[0]),
      .s_reg_a_space(reg_space[0]),
      .s_reg_a_addr(reg_addr[0]),
      .s_reg_a_be(reg_be[0]),
      .s_reg_a_qw(reg_qw[0]),
      .s_reg_a_wdata(reg_wdata[0]),
      .s_reg_a_cfg_id(reg_cfg_id[0]),
      .s_reg_a_rsp_valid(rsp_valid[0]),
      .s_reg_a_rsp_status(rsp_status[0]),
      .s_reg_a_rsp_data(rsp_data[0]),
      .m_tbl_a_valid(tbl_valid[0]),
      .m_tbl_a_ready(tbl_ready[0]),
      .m_tbl_a_write(tbl_write[0]),
      .m_tbl_a_addr(tbl_addr[0]),
      .m_tbl_a_wdata(tbl_wdata[0]),
      .m_tbl_a_rvalid(tbl_rvalid[0]),
      .m_tbl_a_rdata(tbl_rdata[0]),
      .s_spl_a_valid(spl_valid[0]),
      .s_spl_a_value(spl_value[0]),
      .fcfg_a(fcfg[0]),
      .s_reg_b_valid(reg_valid[1]),
      .s_reg_b_ready(reg_ready[1]),
      .s_reg_b_write(reg_write[1]),
      .s_reg_b_space(reg_space[1]),
      .s_reg_b_addr(reg_addr[1]),
      .s_reg_b_be(reg_be[1]),
      .s_reg_b_qw(reg_qw[1]),
      .s_reg_b_wdata(reg_wdata[1]),
      .s_reg_b_cfg_id(reg_cfg_id[1]),
      .s_reg_b_rsp_valid(rsp_valid[1]),
      .s_reg_b_rsp_status(rsp_status[1]),
      .s_reg_b_rsp_data(rsp_data[1]),
      .m_tbl_b_valid(tbl_valid[1]),
      .m_tbl_b_ready(tbl_ready[1]),
      .m_tbl_b_write(tbl_write[1]),
      .m_tbl_b_addr(tbl_addr[1]),
      .m_tbl_b_wdata(tbl_wdata[1]),
      .m_tbl_b_rvalid(tbl_rvalid[1]),
      .m_tbl_b_rdata(tbl_rdata[1]),
      .s_spl_b_valid(spl_valid[1]),
      .s_spl_b_value(spl_value[1]),
      .fcfg_b(fcfg[1]),
      .s_evt_a(evt[0]),
      .s_log_a_valid(log_valid[0]),
      .s_log_a_code(log_code[0]),
      .s_log_a_hdr(log_hdr[0]),
      .s_old_write_a(old_write[0]),
      .s_evt_b(evt[1]),
      .s_log_b_valid(log_valid[1]),
      .s_log_b_code(log_code[1]),
      .s_log_b_hdr(log_hdr[1]),
      .s_old_write_b(old_write[1]),
      .m_aer_a_valid(aer_valid[0]),
      .m_aer_a_write(aer_write[0]),
      .m_aer_a_addr(aer_addr[0]),
      .m_aer_a_be(aer_be[0]),
      .m_aer_a_wdata(aer_wdata[0]),
      .s_aer_a_rdata(aer_rdata[0]),
      .m_err_a_evt(err_evt[0]),
      .m_err_a_reject(err_reject[0]),
      .m_err_a_log_valid(err_log_valid[0]),
      .m_err_a_log_code(err_log_code[0]),
      .m_err_a_log_hdr(err_log_hdr[0]),
      .m_err_a_log_last_code(err_log_last_code[0]),
      .m_err_a_log_last_hdr(err_log_last_hdr[0]),
      .m_err_a_log_old(err_log_old[0]),
      .m_err_a_log_last_old(err_log_last_old[0]),
      .s_err_a_status_cor(status_cor[0]),
      .s_err_a_status_nonfatal(status_nonfatal[0]),
      .s_err_a_status_fatal(status_fatal[0]),
      .s_err_a_status_serr(status_serr[0]),
      .m_aer_b_valid(aer_valid[1]),
      .m_aer_b_write(aer_write[1]),
      .m_aer_b_addr(aer_addr[1]),
      .m_aer_b_be(aer_be[1]),
      .m_aer_b_wdata(aer_wdata[1]),
      .s_aer_b_rdata(aer_rdata[1]),
      .m_err_b_evt(err_evt[1]),
      .m_err_b_reject(err_reject[1]),
      .m_err_b_log_valid(err_log_valid[1]),
      .m_err_b_log_code(err_log_code[1]),
      .m_err_b_log_hdr(err_log_hdr[1]),
      .m_err_b_log_last_code(err_log_last_code[1]),
      .m_err_b_log_last_hdr(err_log_last_hdr[1]),
      .m_err_b_log_old(err_log_old[1]),
      .m_err_b_log_last_old(err_log_last_old[1]),
      .s_err_b_status_cor(status_cor[1]),
      .s_err_b_status_nonfatal(status_nonfatal[1]),
      .s_err_b_status_fatal(status_fatal[1]),
      .s_err_b_status_serr(status_serr[1]),
      .m_db_valid(db_valid),
      .m_db_write(db_write),
      .m_db_func(db_func),
      .m_db_addr(db_addr),
      .m_db_be(db_be),
      .m_db_qw(db_qw),
      .m_db_wdata(db_wdata),
      .s_db_rdata(db_rdata),
      .tag_busy_a2b(tag_busy[0]),
      .tag_quarantined_a2b(tag_quarantined[0]),
      .read_count_a2b(read_count[0]),
      .pbuf_free_slots_a2b(pbuf_free_slots[0]),
      .pbuf_free_units_a2b(pbuf_free_units[0]),
      .tag_busy_b2a(tag_busy[1]),
      .tag_quarantined_b2a(tag_quarantined[1]),
      .read_count_b2a(read_count[1]),
      .pbuf_free_slots_b2a(pbuf_free_slots[1]),
      .pbuf_free_units_b2a(pbuf_free_units[1]),
      .timeout_ticks(timeout_ticks),
      .quarantine_us(),
      .cpl_mode()
  );

  // Doorbell side as a plain register store. Read data is valid only in the cycle after the
  // access and noise in every other cycle.
  bit [31:0] db_mem[2][4096];
  bit db_read_owed;
  bit [63:0] db_read_data;

  always @(negedge clk) begin
    if (rst_n && db_valid) begin
      if (!db_write) begin
        db_read_owed = 1'b1;
        db_read_data = db_qw ? {db_mem[db_func][db_addr+1], db_mem[db_func][db_addr]} :
            {32'd0, db_mem[db_func][db_addr]};
      end else if (!down[db_func]) begin
        for (int b = 0; b < 4; b++) begin
          if (db_be[b]) db_mem[db_func][db_addr][8*b+:8] = db_wdata[8*b+:8];
          if (db_qw && db_be[4+b]) db_mem[db_func][db_addr+1][8*b+:8] = db_wdata[32+8*b+:8];
        end
      end
    end
  end

  initial begin
    db_rdata = '0;
    forever begin
      @(posedge clk);
      db_rdata <= db_read_owed ? db_read_data : {$urandom, $urandom};
      db_read_owed = 1'b0;
    end
  end

  cfg_model model;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int seed = 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_mkb_cfg: watchdog expired at cycle %0d", cycle);
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_cfg: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endfunction

  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // APB transfer on port p, returns in the cycle after PREADY
  task automatic apb_access(int p, bit write, bit [15:0] address, bit [31:0] wdata, bit [3:0] strb,
                            output bit [31:0] rdata, output bit error, output longint done_cycle);
    psel[p] = 1'b1;
    penable[p] = 1'b0;
    pwrite[p] = write;
    paddr[p] = address;
    pwdata[p] = wdata;
    pstrb[p] = write ? strb : 4'd0;
    pprot[p] = 3'($urandom);
    @(negedge clk);
    check(!pready[p], "PREADY in the setup phase");
    tick();
    penable[p] = 1'b1;
    forever begin
      @(negedge clk);
      if (pready[p]) break;
      tick();
    end
    rdata = prdata[p];
    error = pslverr[p];
    done_cycle = cycle;
    tick();
    psel[p] = 1'b0;
    penable[p] = 1'b0;
    paddr[p] = 16'($urandom);
    pwdata[p] = $urandom;
  endtask

  // Register port access from xlat of side s
  task automatic xlat_access(int s, bit write, bit space, bit [11:0] address, bit [7:0] be, bit qw,
                             bit [63:0] wdata, bit [12:0] cfg_id, output bit [63:0] rdata,
                             output bit [1:0] status, output longint done_cycle);
    reg_valid[s] = 1'b1;
    reg_write[s] = write;
    reg_space[s] = space;
    reg_addr[s] = address;
    reg_be[s] = be;
    reg_qw[s] = qw;
    reg_wdata[s] = wdata;
    reg_cfg_id[s] = cfg_id;
    forever begin
      @(negedge clk);
      if (reg_ready[s]) break;
      tick();
    end
    tick();
    reg_valid[s] = 1'b0;
    reg_addr[s]  = 12'($urandom);
    reg_wdata[s] = {$urandom, $urandom};
    forever begin
      @(negedge clk);
      if (rsp_valid[s]) break;
      tick();
    end
    rdata = rsp_data[s];
    status = rsp_status[s];
    done_cycle = cycle;
    tick();
  endtask

  // Short forms
  bit [12:0] cfg_id[2] = '{13'h0a3, 13'h151};

  task automatic cfg_read(int f, int offset, output bit [31:0] data);
    bit [63:0] rdata;
    bit [1:0] status;
    longint done_cycle;
    xlat_access(f, 1'b0, 1'b1, 12'(offset / 4), 8'h0f, 1'b0, 64'd0, cfg_id[f], rdata, status,
                done_cycle);
    check(status == `MKB_RSP_OK, $sformatf("config read status f%0d 0x%0h", f, offset));
    data = rdata[31:0];
  endtask

  task automatic cfg_check(int f, int offset);
    bit [31:0] data;
    cfg_read(f, offset, data);
    check(
        data == model.cfg_read(f, offset), $sformatf(
        "config f%0d 0x%03h read 0x%08h expected 0x%08h", f, offset, data, model.cfg_read(f, offset)
        ));
  endtask

  task automatic cfg_write(int f, int offset, bit [3:0] be, bit [31:0] data);
    bit [63:0] rdata;
    bit [1:0] status;
    longint done_cycle;
    xlat_access(f, 1'b1, 1'b1, 12'(offset / 4), {4'd0, be}, 1'b0, {32'd0, data}, cfg_id[f], rdata,
                status, done_cycle);
    check(status == `MKB_RSP_OK, $sformatf("config write status f%0d 0x%0h", f, offset));
    model.cfg_write(f, offset, be, data, cfg_id[f]);
  endtask

  task automatic apb_check_read(int p, bit [15:0] address);
    bit [31:0] data;
    bit error;
    bit expected_error;
    bit [31:0] expected;
    longint done_cycle;
    apb_access(p, 1'b0, address, 32'd0, 4'd0, data, error, done_cycle);
    expected = model.apb_read(address, expected_error);
    check(error == expected_error && data == expected, $sformatf(
          "APB%0d read 0x%04h got 0x%08h/%0d expected 0x%08h/%0d",
          p,
          address,
          data,
          error,
          expected,
          expected_error
          ));
  endtask

  task automatic apb_write(int p, bit [15:0] address, bit [3:0] strb, bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    bit expected_error;
    longint done_cycle;
    void'(model.apb_read(address, expected_error));
    apb_access(p, 1'b1, address, data, strb, rdata, error, done_cycle);
    check(error == expected_error, $sformatf("APB%0d write 0x%04h error %0d", p, address, error));
    model.apb_write(p, address, strb, data);
  endtask

  // BAR0 access through xlat, DW or aligned QW
  task automatic bar0_xlat(int f, bit write, int dw, bit qw, bit [7:0] be, bit [63:0] data);
    bit [63:0] rdata;
    bit [63:0] expected;
    bit [1:0] status;
    longint done_cycle;
    expected = qw ?
        {model.bar0_read(f, dw + 1), model.bar0_read(f, dw)} : {32'd0, model.bar0_read(f, dw)};
    xlat_access(f, write, 1'b0, 12'(dw), be, qw, data, cfg_id[f], rdata, status, done_cycle);
    check(status == `MKB_RSP_OK, "BAR0 status");
    if (write) begin
      if (qw) model.bar0_write_qw(f, 2, dw, be, data);
      else model.bar0_write(f, 2, dw, be[3:0], data[31:0]);
    end else begin
      check(rdata == expected, $sformatf(
            "BAR0 f%0d dw 0x%03h qw %0d read 0x%016h expected 0x%016h", f, dw, qw, rdata, expected
            ));
    end
  endtask

  // Watch each xlat port: closed while its access is owed, open again after the response
  bit reg_owed[2] = '{1'b0, 1'b0};
  bit reg_reopen[2] = '{1'b0, 1'b0};
  longint reg_taken_cycle[2] = '{0, 0};
  longint reg_answer_cycle[2] = '{0, 0};

  always @(negedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n) begin
        reg_owed[s]   = 1'b0;
        reg_reopen[s] = 1'b0;
      end else begin
        if (reg_reopen[s]) check(reg_ready[s], $sformatf("xlat port %0d open after its response", s));
        if (reg_owed[s]) check(!reg_ready[s], $sformatf("xlat port %0d closed while owed", s));
        reg_reopen[s] = 1'b0;
        if (rsp_valid[s]) begin
          reg_owed[s] = 1'b0;
          reg_reopen[s] = 1'b1;
          reg_answer_cycle[s] = cycle;
        end
        if (reg_valid[s] && reg_ready[s]) begin
          reg_owed[s] = 1'b1;
          reg_taken_cycle[s] = cycle;
        end
      end
    end
  end

  // Table storage behind each xlat
  bit [63:0] table_mem[2][512];
  bit table_stall[2] = '{1'b0, 1'b0};
  bit read_owed[2];
  int read_delay[2];
  bit [8:0] read_address[2];

  for (genvar s = 0; s < 2; s++) begin : g_table
    always @(negedge clk) begin
      if (tbl_valid[s] && tbl_ready[s]) begin
        if (tbl_write[s]) begin
          table_mem[s][tbl_addr[s]] = tbl_wdata[s];
        end else begin
          read_owed[s] = 1'b1;
          read_delay[s] = $urandom_range(1, 3);
          read_address[s] = tbl_addr[s];
        end
      end
    end

    initial begin
      tbl_ready[s]  = 1'b0;
      tbl_rvalid[s] = 1'b0;
      tbl_rdata[s]  = '0;
      forever begin
        tick();
        tbl_ready[s]  = !table_stall[s] && ($urandom_range(0, 3) != 0);
        tbl_rvalid[s] = 1'b0;
        tbl_rdata[s]  = {$urandom, $urandom};
        if (read_owed[s]) begin
          read_delay[s]--;
          if (read_delay[s] == 0) begin
            tbl_rvalid[s] = 1'b1;
            tbl_rdata[s]  = table_mem[s][read_address[s]];
            read_owed[s]  = 1'b0;
          end
        end
      end
    end
  end

  // Event and log stimulus
  int event_mode = 0;
  int pattern_event = 0;
  int log_density = 20;

  initial begin
    for (int s = 0; s < 2; s++) begin
      evt[s] = '0;
      log_valid[s] = '0;
      log_code[s] = '0;
      log_hdr[s] = '0;
      old_write[s] = 1'b0;
    end
    forever begin
      tick();

      // Directed tests drive mode 3 themselves
      if (event_mode == 3) continue;
      for (int s = 0; s < 2; s++) begin
        evt[s] = '0;
        log_valid[s] = '0;
        old_write[s] = 1'b0;
        if (event_mode == 1) begin
          old_write[s] = ($urandom_range(0, 3) == 0);
          for (int i = 0; i < `MKB_EVT_SRC * `MKB_EVT_N; i++)
          evt[s][i] = ($urandom_range(0, 7) == 0);
          for (int i = 0; i < `MKB_LOG_SRC; i++) begin
            log_valid[s][i] = ($urandom_range(0, log_density) == 0);
            log_code[s][4*i+:4] = 4'($urandom);
            for (int w = 0; w < 4; w++) log_hdr[s][128*i+32*w+:32] = $urandom;
          end
        end else if (event_mode == 2) begin
          for (int source = 0; source < 3; source++) evt[s][16*source+pattern_event] = 1'b1;
          log_valid[s][2] = 1'b1;
          log_code[s][11:8] = 4'($urandom);
          log_hdr[s][256+:128] = {$urandom, $urandom, $urandom, $urandom};
        end
      end
    end
  end

  // Model each cycle of events, with counter and log clears from the first cycle of an APB
  // access phase
  bit setup_write[2] = '{1'b0, 1'b0};

  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        bit clear_counter;
        int clear_index;
        bit clear_log;
        int offset;
        clear_counter = 0;
        clear_index = 0;
        clear_log = 0;
        for (int p = 0; p < 2; p++) begin
          if (setup_write[p] && psel[p] && penable[p]) begin
            offset = int'(paddr[p]) - 'h200 - 'h100 * s;
            if (offset >= 'h80 && offset < 'hc0) begin
              clear_counter = 1;
              clear_index   = (offset - 'h80) / 4;
            end
            if (offset == 0 && pstrb[p][3] && pwdata[p][31]) clear_log = 1;
          end
        end
        model.event_cycle(s, evt[s], old_write[s], log_valid[s], log_code[s], log_hdr[s],
                          clear_counter, clear_index, clear_log);
      end
    end
    for (int p = 0; p < 2; p++) setup_write[p] = rst_n && psel[p] && !penable[p] && pwrite[p];
  end

  // Expected function vector
  function automatic bit [`MKB_FCFG_W-1:0] expected_fcfg(int f);
    bit [`MKB_FCFG_W-1:0] v = '0;
    bit [63:0] bar2 = {model.bar_read(f, 3), model.bar_read(f, 2)};
    bit [63:0] bar4 = {model.bar_read(f, 5), model.bar_read(f, 4)};
    v[`MKB_FC_BUS] = model.bus[f];
    v[`MKB_FC_DEV] = model.device[f];
    v[`MKB_FC_BUS_VALID] = model.bus_valid[f];
    v[`MKB_FC_MSE] = model.command[f][1];
    v[`MKB_FC_BME] = model.command[f][2];
    v[`MKB_FC_MPS] = (model.dev_ctl[f][7:5] > 2) ? 3'd2 : model.dev_ctl[f][7:5];
    v[`MKB_FC_MRRS] = model.dev_ctl[f][14:12];
    v[`MKB_FC_RCB] = model.link_ctl[f][3];
    v[`MKB_FC_RO_EN] = model.dev_ctl[f][4];
    v[`MKB_FC_NS_EN] = model.dev_ctl[f][11];
    v[`MKB_FC_IDO_REQ_EN] = model.dev_ctl2[f][8];
    v[`MKB_FC_IDO_CPL_EN] = model.dev_ctl2[f][9];
    v[`MKB_FC_EXT_TAG_EN] = model.dev_ctl[f][8];
    v[`MKB_FC_TAG10_EN] = model.dev_ctl2[f][12];
    v[`MKB_FC_WIN1_EN] = model.window_ctrl[f][0];
    v[`MKB_FC_WIN2_EN] = model.window_ctrl[f][1];
    v[`MKB_FC_WIN4_EN] = model.window_ctrl[f][2];
    v[`MKB_FC_BAR0] = model.bar_read(f, 0);
    v[`MKB_FC_BAR1] = model.bar_read(f, 1) & ~32'hf;
    v[`MKB_FC_BAR2] = bar2 & ~64'hf;
    v[`MKB_FC_BAR4] = bar4 & ~64'hf;
    v[`MKB_FC_XLAT2] = model.xlat2[f];
    v[`MKB_FC_XLAT4] = model.xlat4[f];
    v[`MKB_FC_SZ0] = 6'd14;
    v[`MKB_FC_SZ1] = model.size1[f];
    v[`MKB_FC_SZ2] = model.size2[f];
    v[`MKB_FC_SZ4] = model.size4[f];
    v[`MKB_FC_D3HOT] = (model.power_state[f] == 2'b11);
    v[`MKB_FC_MSIX_EN] = model.msix_enable[f];
    v[`MKB_FC_MSIX_MASK] = model.msix_mask[f];
    v[`MKB_FC_SERR_EN] = model.command[f][8];
    v[`MKB_FC_COR_REP] = model.dev_ctl[f][0];
    v[`MKB_FC_NF_REP] = model.dev_ctl[f][1];
    v[`MKB_FC_FATAL_REP] = model.dev_ctl[f][2];
    v[`MKB_FC_UR_REP] = model.dev_ctl[f][3];
    return v;
  endfunction

  task automatic check_outputs(string when);
    ticks(2);
    for (int f = 0; f < 2; f++) begin
      check(fcfg[f] == expected_fcfg(f), $sformatf(
            "%s: fcfg f%0d 0x%0h expected 0x%0h", when, f, fcfg[f], expected_fcfg(f)));
      check(usable[f] == model.usable(f), $sformatf("%s: usable f%0d", when, f));
      check(down[f] == !model.link_up[f], $sformatf("%s: down f%0d", when, f));
    end
    check(timeout_ticks == `MKB_STAMP_W'((model.cpl_timeout * 400 + `MKB_TICK_CYCLES - 1) /
                                          `MKB_TICK_CYCLES), $sformatf(
          "%s: timeout ticks %0d for %0d us", when, timeout_ticks, model.cpl_timeout));
  endtask

  // Offsets read back in a full configuration dump
  int config_offsets[$] = '{
      'h000,
      'h004,
      'h008,
      'h00c,
      'h010,
      'h014,
      'h018,
      'h01c,
      'h020,
      'h024,
      'h028,
      'h02c,
      'h030,
      'h034,
      'h038,
      'h03c,
      'h040,
      'h044,
      'h048,
      'h050,
      'h054,
      'h058,
      'h05c,
      'h060,
      'h064,
      'h068,
      'h06c,
      'h070,
      'h074,
      'h084,
      'h088,
      'h08c,
      'h090,
      'h0fc,
      'h100,
      'h104,
      'h108,
      'h10c,
      'h110,
      'h114,
      'h118,
      'h11c,
      'h120,
      'h124,
      'h128,
      'h12c,
      'h200,
      'hffc
  };

  task automatic config_dump(int f);
    foreach (config_offsets[i]) cfg_check(f, config_offsets[i]);
  endtask

  task automatic table_compare(string when);
    int mismatches = 0;
    for (int f = 0; f < 2; f++) begin
      for (int e = 0; e < 256; e++) begin
        if (table_mem[f][e] != model.table_mem[f][e]) mismatches++;
      end
      for (int e = 'h100; e < 'h160; e++) begin
        if (table_mem[f][e] != model.table_mem[f][e]) mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d table entries differ", when, mismatches));
  endtask


  // Occupancy inputs at random, the model keeps the words software should read
  task automatic set_occupancy();
    for (int d = 0; d < 2; d++) begin
      tag_busy[d] = 9'($urandom_range(0, 256));
      tag_quarantined[d] = 9'($urandom_range(0, 256));
      read_count[d] = 6'($urandom_range(0, 32));
      pbuf_free_slots[d] = 7'($urandom_range(0, 64));
      pbuf_free_units[d] = 11'($urandom_range(0, 1024));
      if ($urandom_range(0, 4) == 0) begin
        tag_busy[d] = 0;
        tag_quarantined[d] = 0;
        read_count[d] = 0;
        pbuf_free_slots[d] = 64;
        pbuf_free_units[d] = 1024;
      end
      model.occupancy[d][0] = {7'd0, tag_quarantined[d], 7'd0, tag_busy[d]};
      model.occupancy[d][1] = {9'd0, 7'(64 - pbuf_free_slots[d]), 10'd0, read_count[d]};
      model.occupancy[d][2] = {21'd0, 11'(1024 - pbuf_free_units[d])};
    end
  endtask

  // Occupancy words and the timeout in ticks
  task automatic test_occupancy_timeout(int rounds);
    int timeouts[$] = '{0, 9, 10, 11, 12, 13, 50000, 63999, 64000, 64001, 'h12345, 'hffff_ffff};
    $display("tb_mkb_cfg: occupancy registers and timeout ticks");
    repeat (rounds) begin
      set_occupancy();
      ticks(2);
      for (int address = 'h180; address < 'h1a4; address += 4) begin
        apb_check_read($urandom_range(0, 1), 16'(address));
      end
      apb_write($urandom_range(0, 1), 16'('h180 + 4 * $urandom_range(0, 6)), 4'hf, $urandom);
    end
    foreach (timeouts[i]) begin
      apb_write($urandom_range(0, 1), 16'h0100, 4'hf, timeouts[i]);
      check_outputs($sformatf("timeout %0d", timeouts[i]));
    end
    for (int i = 0; i < 20; i++) begin
      apb_write($urandom_range(0, 1), 16'h0100, 4'($urandom), $urandom_range(0, 70000));
      check_outputs("random timeout");
    end
  endtask

  // Usable waits for the flush of the direction toward the side
  task automatic test_flush_busy();
    $display("tb_mkb_cfg: usable held by flush_busy");
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      check_outputs("before flush_busy");
      flush_busy[f] = 1'b1;
      model.flush_busy[f] = 1;
      check_outputs("flush_busy high");
      bar0_xlat(1 - f, 1'b0, 0, 1'b0, 8'h0f, 64'd0);
      flush_busy[f] = 1'b0;
      model.flush_busy[f] = 0;
      check_outputs("flush_busy low");
      bar0_xlat(1 - f, 1'b0, 0, 1'b0, 8'h0f, 64'd0);
    end
  endtask

  // Reset, then accesses in the first cycle after it
  task automatic test_reset();
    $display("tb_mkb_cfg: reset and first-cycle accesses");
    rst_n = 1'b0;
    for (int s = 0; s < 2; s++) begin
      link_up[s] = 1'b1;
      hot_reset[s] = 1'b0;
      psel[s] = 1'b0;
      penable[s] = 1'b0;
      pwrite[s] = 1'b0;
      paddr[s] = '0;
      pwdata[s] = '0;
      pstrb[s] = '0;
      pprot[s] = '0;
      reg_valid[s] = 1'b0;
      reg_write[s] = 1'b0;
      reg_space[s] = 1'b0;
      reg_addr[s] = '0;
      reg_be[s] = '0;
      reg_qw[s] = 1'b0;
      reg_wdata[s] = '0;
      reg_cfg_id[s] = '0;
      spl_valid[s] = 1'b0;
      spl_value[s] = '0;
      flush_busy[s] = 1'b0;
    end
    set_occupancy();
    ticks(3);
    for (int s = 0; s < 2; s++) psel[s] = 1'b1;
    ticks(3);
    @(negedge clk);
    check(!pready[0] && !pready[1], "PREADY low in reset");
    check(down[0] == !link_up[0] && down[1] == !link_up[1] && !usable[0] && !usable[1],
          "down follows the link in reset, nothing usable");
    tick();
    psel[0] = 1'b0;
    psel[1] = 1'b0;
    model.reset_all();
    model.link_up[0] = 1;
    model.link_up[1] = 1;
    rst_n = 1'b1;
    fork
      apb_write(0, 16'h0010, 4'hf, 32'h1234_abcd);
      apb_write(1, 16'h0054, 4'hf, 32'h5678_0123);
      cfg_write(0, 'h00c, 4'h1, 32'h0000_0040);
      cfg_write(1, 'h03c, 4'h1, 32'h0000_005a);
    join
    apb_check_read(0, 16'h0000);
    apb_check_read(1, 16'h0010);
    apb_check_read(0, 16'h0050);
    cfg_check(0, 'h00c);
    cfg_check(1, 'h03c);
    cfg_check(0, 'h000);
    check_outputs("after reset");
  endtask

  // Bridge-wide APB registers at random
  task automatic test_apb_random(int count);
    bit [15:0] addresses[$];
    $display("tb_mkb_cfg: %0d random APB accesses", count);
    addresses = '{
        16'h0000,
        16'h0004,
        16'h000c,
        16'h002c,
        16'h0040,
        16'h0100,
        16'h0104,
        16'h0108,
        16'h010c,
        16'h0180,
        16'h0184,
        16'h0188,
        16'h018c,
        16'h0194,
        16'h019c,
        16'h01a0,
        16'h0200,
        16'h0204,
        16'h0210,
        16'h0214,
        16'h0224,
        16'h0228,
        16'h0280,
        16'h02bc,
        16'h02c0,
        16'h0300,
        16'h0314,
        16'h0380,
        16'h03bc,
        16'h03fc,
        16'h0400,
        16'h1000,
        16'h3ffc,
        16'hc000,
        16'hfffc
    };
    for (int side = 0; side < 2; side++) begin
      for (int r = 'h10; r <= 'h28; r += 4) addresses.push_back(16'(r + 'h40 * side));
    end
    repeat (count) begin
      int p = $urandom_range(0, 1);
      bit [15:0] address = addresses[$urandom_range(0, addresses.size()-1)];
      bit [31:0] data = $urandom;
      if ($urandom_range(0, 3) == 0) data = $urandom_range(0, 70);
      if ($urandom_range(0, 1)) apb_write(p, address, 4'($urandom), data);
      else apb_check_read(p, address);
    end
  endtask

  // Enumerate a function as a root complex would
  task automatic test_enumerate(int f);
    bit [31:0] data;
    int pointer;
    int expected_ids[3] = '{'h01, 'h11, 'h10};
    int found = 0;
    $display("tb_mkb_cfg: enumerate function %0d", f);
    apb_write(f, 16'(16'h0010 + 'h40 * f), 4'hf, $urandom);
    apb_write(f, 16'(16'h0014 + 'h40 * f), 4'hf, $urandom);
    apb_write(f, 16'(16'h0018 + 'h40 * f), 4'hf, $urandom);
    apb_write(f, 16'(16'h001c + 'h40 * f), 4'hf, $urandom_range(20, 31));
    apb_write(f, 16'(16'h0020 + 'h40 * f), 4'hf, $urandom_range(12, 63));
    apb_write(f, 16'(16'h0024 + 'h40 * f), 4'hf, (f == 0) ? 0 : $urandom_range(12, 40));
    apb_write(f, 16'(16'h0028 + 'h40 * f), 4'hf, 32'h0000_0085);
    cfg_check(f, 'h000);
    cfg_check(f, 'h008);
    cfg_check(f, 'h00c);
    cfg_check(f, 'h02c);

    // Walk the capability list
    cfg_read(f, 'h034, data);
    pointer = data[7:0];
    while (pointer != 0 && found < 4) begin
      cfg_read(f, pointer, data);
      check(found < 3 && data[7:0] == expected_ids[found], $sformatf(
            "capability %0d at 0x%0h has ID 0x%0h", found, pointer, data[7:0]));
      cfg_check(f, pointer);
      pointer = data[15:8];
      found++;
    end
    check(found == 3, "three capabilities");
    cfg_read(f, 'h100, data);
    check(data[15:0] == 16'h0001 && data[19:16] == 2 && data[31:20] == 0, "AER header");

    // Size every BAR, then place it
    for (int i = 0; i < 6; i++) begin
      cfg_write(f, 'h010 + 4 * i, 4'hf, 32'hffff_ffff);
      cfg_check(f, 'h010 + 4 * i);
    end
    for (int i = 0; i < 6; i++) begin
      cfg_write(f, 'h010 + 4 * i, 4'hf, $urandom);
      cfg_check(f, 'h010 + 4 * i);
    end
    foreach (config_offsets[i]) cfg_check(f, config_offsets[i]);
    cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
    check_outputs("after enumeration");
  endtask

  // Configuration space at random
  task automatic test_config_random(int count);
    $display("tb_mkb_cfg: %0d random configuration accesses", count);
    repeat (count) begin
      int f = $urandom_range(0, 1);
      int offset = config_offsets[$urandom_range(0, config_offsets.size()-1)];
      if ($urandom_range(0, 1)) begin
        bit [31:0] data = $urandom;
        if (offset == 'h044) data[1:0] = 2'($urandom);
        cfg_write(f, offset, 4'($urandom), data);
      end else begin
        cfg_check(f, offset);
      end
    end
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      config_dump(f);
    end
    check_outputs("after random configuration");
  endtask

  // Pick a BAR0 DW offset, mostly where registers are
  function automatic int pick_bar0_dw();
    case ($urandom_range(
        0, 9
    ))
      0: return $urandom_range(0, 7);
      1: return 'h40 + $urandom_range(0, 5);
      2: return 'h60 + $urandom_range(30, 33);
      3: return 'h80 + $urandom_range(0, 3);
      4, 5: return 'h200 + $urandom_range(0, 11);
      6: return 'h3fe + $urandom_range(0, 1);
      7: return $urandom_range(4, 7);
      8:
      return $urandom_range(0, 1) ? ('h100 + $urandom_range(0, 2)) : ('h800 + $urandom_range(0, 3));
      default: return $urandom_range(0, 4095);
    endcase
  endfunction

  // BAR0 through both xlat ports and both APB mirrors
  task automatic test_bar0_random(int count);
    $display("tb_mkb_cfg: %0d random BAR0 accesses", count);
    repeat (count) begin
      int f = $urandom_range(0, 1);
      int dw = pick_bar0_dw();
      bit write = $urandom_range(0, 1);
      bit [63:0] data = {$urandom, $urandom};
      bit [7:0] be = ($urandom_range(0, 2) == 0) ? 8'($urandom) : 8'hff;
      case ($urandom_range(
          0, 3
      ))
        0: bar0_xlat(f, write, dw, 1'b0, {4'd0, be[3:0]}, {32'd0, data[31:0]});
        1: bar0_xlat(f, write, dw & ~1, 1'b1, be, data);
        default: begin
          bit [15:0] address = 16'(16'h4000 * (f + 1) + 4 * dw);
          int p = $urandom_range(0, 1);
          if (write) apb_write(p, address, be[3:0], data[31:0]);
          else apb_check_read(p, address);
        end
      endcase
    end
    table_compare("after random BAR0");
    check_outputs("after random BAR0");
  endtask

  // Fill both xlat holding registers behind a stalled table read, then drain and refill them
  longint hold_released;

  task automatic xlat_hold_port(int port);
    longint first_answer;
    bar0_xlat(port, 1'b0, 4, 1'b1, 8'hff, 64'd0);
    first_answer = reg_answer_cycle[port];
    check(first_answer > hold_released, $sformatf(
          "xlat port %0d answered at %0d, before the table read ended at %0d",
          port,
          first_answer,
          hold_released
          ));
    cfg_check(port, 'h000);
    check(reg_taken_cycle[port] == first_answer + 1, $sformatf(
          "xlat port %0d refilled at %0d, answered at %0d", port, reg_taken_cycle[port], first_answer
          ));
  endtask

  task automatic test_xlat_hold(int rounds);
    $display("tb_mkb_cfg: %0d rounds of xlat accesses held behind a stalled table read", rounds);
    repeat (rounds) begin
      int f = $urandom_range(0, 1);
      int stall = $urandom_range(4, 24);
      int entry = $urandom_range(0, 511);
      bit apb_other = $urandom_range(0, 1);
      longint offered;

      // Stall the table of function f and read one of its entries over APB A
      table_stall[f] = 1'b1;
      hold_released = cycle + 1000000;
      fork
        apb_check_read(0, 16'(16'h4000 * (f + 1) + 4 * ('h200 + entry)));
        begin
          while (!tbl_valid[f]) tick();
          offered = cycle;
          fork
            if (apb_other) apb_check_read(1, 16'h0000);
            xlat_hold_port(0);
            xlat_hold_port(1);
            begin
              ticks(2);
              check(reg_taken_cycle[0] == offered && reg_taken_cycle[1] == offered,
                    "both xlat accesses taken while the arbiter is held");
              ticks(stall);
              check(reg_owed[0] && reg_owed[1], "both xlat accesses held during the stall");
              hold_released = cycle;
              table_stall[f] = 1'b0;
            end
          join
        end
      join
      ticks($urandom_range(0, 3));
    end
    check_outputs("after held xlat accesses");
  endtask

  // Several ports on one register in one cycle, served in round-robin order
  task automatic test_same_cycle(int rounds);
    int registers[5] = '{1, 5, 'h43, 'h20b, 'h141};
    int last_source;
    bit [63:0] rdata;
    bit [1:0] status;
    longint done_cycle;
    $display("tb_mkb_cfg: %0d rounds of same-cycle accesses", rounds);

    // A lone access from xlat A sets the round-robin position
    xlat_access(0, 1'b0, 1'b0, 12'd1, 8'h0f, 1'b0, 64'd0, cfg_id[0], rdata, status, done_cycle);
    last_source = 2;
    repeat (rounds) begin
      int f = $urandom_range(0, 1);
      int dw = registers[$urandom_range(0, 4)];
      bit active[4];
      bit write[4];
      bit [31:0] data[4];
      bit [31:0] result[4];
      longint done[4];
      int order[$];
      int expected[$];
      int source[4];
      int count = 0;
      bit [15:0] address = 16'(16'h4000 * (f + 1) + 4 * dw);

      // Ports 2 and 3 are xlat of function f and of the other one
      source[0] = 0;
      source[1] = 1;
      source[2] = 2 + f;
      source[3] = 3 - f;
      while (count < 2) begin
        count = 0;
        for (int p = 0; p < 4; p++) begin
          active[p] = ($urandom_range(0, 2) != 0);
          count += active[p];
        end
      end
      for (int p = 0; p < 4; p++) begin
        write[p] = $urandom_range(0, 1);
        data[p]  = $urandom;
        done[p]  = 0;
      end
      fork
        if (active[0]) begin
          bit error;
          apb_access(0, write[0], address, data[0], 4'hf, result[0], error, done[0]);
        end
        if (active[1]) begin
          bit error;
          apb_access(1, write[1], address, data[1], 4'hf, result[1], error, done[1]);
        end
        if (active[2]) begin
          bit [63:0] read_data;
          bit [ 1:0] read_status;
          xlat_access(f, write[2], 1'b0, 12'(dw), 8'h0f, 1'b0, {32'd0, data[2]}, cfg_id[f],
                      read_data, read_status, done[2]);
          result[2] = read_data[31:0];
        end
        if (active[3]) begin
          bit [63:0] read_data;
          bit [ 1:0] read_status;
          xlat_access(1 - f, write[3], 1'b0, 12'(dw), 8'h0f, 1'b0, {32'd0, data[3]}, cfg_id[1-f],
                      read_data, read_status, done[3]);
          result[3] = read_data[31:0];
        end
      join

      // Expected order starts after the last source served
      for (int step = 1; step <= 4; step++) begin
        for (int p = 0; p < 4; p++) begin
          if (active[p] && source[p] == (last_source + step) % 4) expected.push_back(p);
        end
      end
      for (int p = 0; p < 4; p++) if (active[p]) order.push_back(p);
      order.sort() with (done[item]);
      check(order == expected, $sformatf(
            "service order %p expected %p after source %0d", order, expected, last_source));
      for (int k = 0; k + 1 < order.size(); k++) begin
        check(done[order[k]] < done[order[k+1]], "one access served per cycle");
        if (dw == 1 || dw == 5 || dw == 'h141)
          check(done[order[k+1]] == done[order[k]] + 1, "back-to-back service");
      end
      last_source = source[order[order.size()-1]];

      // Replay in service order against the model
      foreach (order[k]) begin
        int p = order[k];
        int target = (p == 3) ? 1 - f : f;
        if (write[p]) model.bar0_write(target, (p < 2) ? p : 2, dw, 4'hf, data[p]);
        else
          check(result[p] == model.bar0_read(target, dw), $sformatf(
                "same-cycle read port %0d got 0x%08h expected 0x%08h",
                p,
                result[p],
                model.bar0_read(
                    target, dw
                )
                ));
      end
    end
    for (int f = 0; f < 2; f++) begin
      bar0_xlat(f, 1'b0, 1, 1'b0, 8'h0f, 64'd0);
      bar0_xlat(f, 1'b0, 4, 1'b1, 8'hff, 64'd0);
      bar0_xlat(f, 1'b0, 'h42, 1'b1, 8'hff, 64'd0);
      bar0_xlat(f, 1'b0, 'h20a, 1'b1, 8'hff, 64'd0);
    end
    table_compare("after same-cycle rounds");
    check_outputs("after same-cycle rounds");
  endtask

  task automatic check_logs_and_counters(string when);
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < 16; e++)
      apb_check_read($urandom_range(0, 1), 16'('h280 + 'h100 * s + 4 * e));
      for (int r = 0; r <= 'h24; r += 4)
      apb_check_read($urandom_range(0, 1), 16'('h200 + 'h100 * s + r));
      foreach (config_offsets[i]) begin
        if (config_offsets[i] >= 'h100 || config_offsets[i] == 'h004 || config_offsets[i] == 'h068)
          cfg_check(s, config_offsets[i]);
      end
    end
  endtask

  // Counters, logs and AER from random events
  task automatic test_events();
    $display("tb_mkb_cfg: random events, counters and logs");
    event_mode = 1;
    ticks(3000);
    event_mode = 0;
    ticks(4);
    check_logs_and_counters("random events");

    // Clear AER status and let new errors log a header
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      cfg_write(f, 'h110, 4'hf, 32'hffff_ffff);
      cfg_write(f, 'h004, 4'hc, 32'hffff_0000);
      cfg_write(f, 'h068, 4'hc, 32'hffff_0000);
      cfg_write(f, 'h108, 4'hf, $urandom & 32'h00ff_ffff);
    end
    log_density = 3;
    event_mode  = 1;
    ticks(40);
    event_mode  = 0;
    log_density = 20;
    ticks(4);
    check_logs_and_counters("events after clear");

    // A clear and increments in the same cycles
    for (int s = 0; s < 2; s++) begin
      pattern_event = $urandom_range(0, 15);
      event_mode = 2;
      ticks(5);
      apb_write(s, 16'('h280 + 'h100 * s + 4 * pattern_event), 4'h0, 32'd0);
      ticks($urandom_range(0, 5));
      apb_write(1 - s, 16'('h200 + 'h100 * s), 4'h8, 32'h8000_0000);
      ticks(3);
      event_mode = 0;
      ticks(4);
      apb_check_read(s, 16'('h280 + 'h100 * s + 4 * pattern_event));
      apb_check_read(s, 16'('h200 + 'h100 * s));
      apb_check_read(s, 16'('h214 + 'h100 * s));
      apb_write(s, 16'('h200 + 'h100 * s), 4'h8, 32'h8000_0000);
      apb_check_read(s, 16'('h200 + 'h100 * s));
      apb_check_read(s, 16'('h214 + 'h100 * s));
    end

    // Slot power limit and link status
    for (int f = 0; f < 2; f++) begin
      bit [9:0] value = 10'($urandom);
      spl_valid[f] = 1'b1;
      spl_value[f] = value;
      tick();
      spl_valid[f] = 1'b0;
      spl_value[f] = 10'($urandom);
      model.power_limit[f] = value;
      cfg_check(f, 'h064);
      apb_write(f, 16'('h028 + 'h40 * f), 4'h3, $urandom);
      cfg_check(f, 'h070);
    end
  endtask

  // Link down and hot reset reset the function but keep sticky and APB state
  task automatic test_function_reset();
    $display("tb_mkb_cfg: link down and hot reset");
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      cfg_write(f, 'h044, 4'h1, 32'h0000_0000);
      bar0_xlat(f, 1'b1, 1, 1'b0, 8'h0f, 64'h7);
      bar0_xlat(f, 1'b1, 4, 1'b1, 8'hff, {$urandom, $urandom});
    end
    check_outputs("before link down");

    // Link of side A drops
    link_up[0] = 1'b0;
    model.link_up[0] = 0;
    @(negedge clk);
    check(!down[0] && usable[0], "down follows link one cycle later");
    tick();
    @(negedge clk);
    check(down[0] && !usable[0], "down and not usable after link down");
    model.function_reset(0);
    ticks(4);
    check_outputs("while A is down");
    apb_check_read(1, 16'h4004);
    apb_check_read(1, 16'h8000);
    apb_check_read(0, 16'h0010);
    apb_write(1, 16'h4004, 4'hf, 32'h7);
    apb_check_read(1, 16'h4004);

    // Access in the first cycle after down ends
    link_up[0] = 1'b1;
    model.link_up[0] = 1;
    tick();
    fork
      begin
        @(negedge clk);
        check(!down[0], "down ends one cycle after link up");
      end
      cfg_write(0, 'h004, 4'h3, 32'h0000_0006);
    join
    config_dump(0);
    check_outputs("after A comes back");

    // Hot reset pulse on side B
    hot_reset[1] = 1'b1;
    @(negedge clk);
    check(!down[1], "hot reset seen a cycle later");
    tick();
    hot_reset[1] = 1'b0;
    @(negedge clk);
    check(down[1] && !usable[1], "down for the hot reset cycle");
    model.function_reset(1);
    tick();
    @(negedge clk);
    check(!down[1], "hot reset is one cycle of down");
    config_dump(1);
    apb_check_read(0, 16'h0050);
    apb_check_read(0, 16'h0380);
    bar0_xlat(1, 1'b0, 1, 1'b0, 8'h0f, 64'd0);
    bar0_xlat(1, 1'b0, 4, 1'b1, 8'hff, 64'd0);
    check_outputs("after hot reset");
  endtask


  // Requests of the old link committed between the down event and the function reset
  // They still see the old function, and the tables they write stay after the reset.
  task automatic test_deferred_reset();
    $display("tb_mkb_cfg: function reset held until the old link's requests are committed");
    for (int round = 0; round < 4; round++) begin
      int f;
      bit long_down;
      bit [63:0] entry_value;
      bit [63:0] xlat_value;
      f = round % 2;
      long_down = round >= 2;
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      bar0_xlat(f, 1'b1, 1, 1'b0, 8'h0f, 64'h7);
      check_outputs("before the held reset");

      // Down with the function reset held, so the model keeps the function until the release
      reset_hold[f] = 1'b1;
      if (long_down) begin
        link_up[f] = 1'b0;
      end else begin
        hot_reset[f] = 1'b1;
      end
      tick();
      hot_reset[f] = 1'b0;
      ticks(2);
      check(down[f] || !long_down, "down while the link is down");
      check(fcfg[f][`MKB_FC_MSE] && fcfg[f][`MKB_FC_BME] && fcfg[f][`MKB_FC_WIN2_EN],
            "function kept while its reset is held");

      // Old-link BAR0 writes: a table entry and a translation base
      entry_value = {$urandom, $urandom & 32'hffff_f000 | 32'h1};
      xlat_value = {$urandom, $urandom & 32'hfff0_0000};
      bar0_xlat(f, 1'b1, lut_lo(20 + round), 1'b1, 8'hff, entry_value);
      bar0_xlat(f, 1'b1, 4, 1'b1, 8'hff, xlat_value);
      ticks(2);
      check(fcfg[f] == expected_fcfg(f) && fcfg[f][`MKB_FC_XLAT2] != 64'd0,
            "old-link translation write applied before the reset");

      // Release the reset
      reset_hold[f] = 1'b0;
      tick();
      @(negedge clk);
      check(func_reset[f], "function reset once released");
      model.function_reset(f);
      if (long_down) model.link_up[f] = 0;
      if (long_down) begin
        ticks(4);
        link_up[f] = 1'b1;
        model.link_up[f] = 1;
      end
      tick();
      check_outputs("after the held reset");
      check(!fcfg[f][`MKB_FC_MSE] && fcfg[f][`MKB_FC_XLAT2] == 64'd0, "function reset after the release");
      entry_check(f, 20 + round, entry_value, "table entry written by the old link");
    end
  endtask

  // Check one 64-bit table entry in the table memory, the model and a QW read
  task automatic entry_check(int f, int entry, bit [63:0] expected, string what);
    check(table_mem[f][entry] == expected && model.table_mem[f][entry] == expected, $sformatf(
          "%s: f%0d LUT[%0d] 0x%016h model 0x%016h expected 0x%016h",
          what,
          f,
          entry,
          table_mem[f][entry],
          model.table_mem[f][entry],
          expected
          ));
    bar0_xlat(f, 1'b0, 'h200 + 2 * entry, 1'b1, 8'hff, 64'd0);
  endtask

  task automatic host_dw(int f, int dw, bit [3:0] be, bit [31:0] data);
    bar0_xlat(f, 1'b1, dw, 1'b0, {4'd0, be}, {32'd0, data});
  endtask

  task automatic apb_dw(int p, int f, int dw, bit [3:0] be, bit [31:0] data);
    apb_write(p, 16'(16'h4000 * (f + 1) + 4 * dw), be, data);
  endtask

  function automatic int lut_lo(int entry);
    return 'h200 + 2 * entry;
  endfunction

  // LO shadows per writer, tagged with their register
  task automatic test_table_shadows();
    $display("tb_mkb_cfg: LO shadows of the table and translation bases");
    for (int f = 0; f < 2; f++) begin
      bit [63:0] xlat_expected;

      // Known contents first
      for (int entry = 5; entry <= 11; entry++) begin
        bar0_xlat(f, 1'b1, lut_lo(entry), 1'b1, 8'hff, {32'(entry), 32'(entry * 'h1000 + 1)});
        entry_check(f, entry, {32'(entry), 32'(entry * 'h1000 + 1)}, "initial");
      end

      // Another entry's LO never reaches a HI write
      host_dw(f, lut_lo(5), 4'hf, 32'h0000_1001);
      host_dw(f, lut_lo(5) + 1, 4'hf, 32'h0000_00aa);
      host_dw(f, lut_lo(6) + 1, 4'hf, 32'h0000_0022);
      entry_check(f, 5, 64'h0000_00aa_0000_1001, "LO then HI");
      entry_check(f, 6, 64'h0000_0022_0000_6001, "HI after another entry");

      // A LO write alone leaves the entry
      host_dw(f, lut_lo(7), 4'hf, 32'h0000_7f01);
      entry_check(f, 7, 64'h0000_0007_0000_7001, "LO alone");

      // Each writer commits its own LO
      apb_dw(0, f, lut_lo(7), 4'hf, 32'h0000_a001);
      host_dw(f, lut_lo(7), 4'h2, 32'h0000_b000);
      apb_dw(1, f, lut_lo(7) + 1, 4'hf, 32'h0000_0001);
      entry_check(f, 7, 64'h0000_0001_0000_7001, "APB B without LO");
      apb_dw(0, f, lut_lo(7) + 1, 4'hf, 32'h0000_0002);
      entry_check(f, 7, 64'h0000_0002_0000_a001, "APB A pair");
      host_dw(f, lut_lo(7) + 1, 4'hf, 32'h0000_0003);
      entry_check(f, 7, 64'h0000_0003_0000_b001, "host pair");

      // A commit frees the shadow
      apb_dw(0, f, lut_lo(7), 4'hf, 32'h0000_c001);
      apb_dw(0, f, lut_lo(7) + 1, 4'hf, 32'h0000_0005);
      host_dw(f, lut_lo(7) + 1, 4'hf, 32'h0000_0006);
      entry_check(f, 7, 64'h0000_0006_0000_c001, "host HI after commit");

      // Partial HI merges with the live entry
      host_dw(f, lut_lo(8) + 1, 4'h1, 32'hffff_ff55);
      entry_check(f, 8, 64'h0000_0055_0000_8001, "partial HI");

      // A shadow waits through a HI write to another entry
      host_dw(f, lut_lo(9), 4'hf, 32'h0009_9001);
      host_dw(f, lut_lo(10) + 1, 4'hf, 32'h0000_0010);
      host_dw(f, lut_lo(9) + 1, 4'hf, 32'h0000_0009);
      entry_check(f, 10, 64'h0000_0010_0000_a001, "other entry");
      entry_check(f, 9, 64'h0000_0009_0009_9001, "held shadow");

      // Translation base from APB B and the host
      bar0_xlat(f, 1'b1, 4, 1'b1, 8'hff, 64'h0000_0001_2222_0000);
      apb_dw(1, f, 4, 4'hf, 32'h1111_0000);
      host_dw(f, 5, 4'hf, 32'h0000_0002);
      xlat_expected = 64'h0000_0002_2222_0000;
      check(model.xlat2[f] == xlat_expected, "XLAT2 host HI keeps the live LO");
      bar0_xlat(f, 1'b0, 4, 1'b1, 8'hff, 64'd0);
      apb_dw(1, f, 5, 4'hf, 32'h0000_0003);
      xlat_expected = 64'h0000_0003_1111_0000;
      check(model.xlat2[f] == xlat_expected, "XLAT2 APB pair");
      bar0_xlat(f, 1'b0, 4, 1'b1, 8'hff, 64'd0);
      check_outputs("translation base shadows");

      // Down drops the host shadow and translation shadows, not an APB table shadow
      apb_dw(0, f, lut_lo(11), 4'hf, 32'h0000_d001);
      host_dw(f, lut_lo(11), 4'hf, 32'h0000_e001);
      apb_dw(1, f, 6, 4'hf, 32'h4444_0000);
      link_up[f] = 1'b0;
      model.link_up[f] = 0;
      ticks(3);
      model.function_reset(f);
      link_up[f] = 1'b1;
      model.link_up[f] = 1;
      ticks(2);
      host_dw(f, lut_lo(11) + 1, 4'hf, 32'h0000_0001);
      entry_check(f, 11, 64'h0000_0001_0000_b001, "host shadow after down");
      apb_dw(0, f, lut_lo(11) + 1, 4'hf, 32'h0000_0002);
      entry_check(f, 11, 64'h0000_0002_0000_d001, "APB shadow after down");
      apb_dw(1, f, 7, 4'hf, 32'h0000_0007);
      xlat_expected = 64'h0000_0007_0000_0000;
      check(model.xlat4[f] == xlat_expected, "XLAT4 shadow dropped by down");
      bar0_xlat(f, 1'b0, 6, 1'b1, 8'hff, 64'd0);
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      check_outputs("after shadow tests");
    end
    table_compare("after shadow tests");
  endtask

  // AER mask and severity reset values and writable bits
  task automatic test_aer_defaults();
    bit [31:0] data;
    $display("tb_mkb_cfg: AER reset values");
    for (int f = 0; f < 2; f++) begin
      cfg_read(f, 'h108, data);
      check(data == 32'h0040_0000, $sformatf("uncorrectable mask reset 0x%08h", data));
      cfg_read(f, 'h10c, data);
      check(data == 32'h0046_2030, $sformatf("uncorrectable severity reset 0x%08h", data));
      cfg_read(f, 'h114, data);
      check(data == 32'h0000_6000, $sformatf("correctable mask reset 0x%08h", data));
      foreach (config_offsets[i]) if (config_offsets[i] >= 'h100) cfg_check(f, config_offsets[i]);
      cfg_write(f, 'h108, 4'hf, 32'hffff_ffff);
      cfg_write(f, 'h10c, 4'hf, 32'hffff_ffff);
      cfg_write(f, 'h114, 4'hf, 32'hffff_ffff);
      cfg_read(f, 'h108, data);
      check(data == 32'h0057_f030, $sformatf("uncorrectable mask writable 0x%08h", data));
      cfg_read(f, 'h10c, data);
      check(data == 32'h0057_f030, $sformatf("uncorrectable severity writable 0x%08h", data));
      cfg_read(f, 'h114, data);
      check(data == 32'h0000_6000, $sformatf("correctable mask writable 0x%08h", data));
      cfg_write(f, 'h108, 4'hf, 32'h0000_0000);
      cfg_write(f, 'h10c, 4'hf, 32'h0000_0000);
      cfg_write(f, 'h114, 4'hf, 32'h0000_0000);
      foreach (config_offsets[i]) if (config_offsets[i] >= 'h100) cfg_check(f, config_offsets[i]);
    end
  endtask

  // One cycle of directed events and logs on side s
  task automatic drive_cycle(int s, int event_index, int source_a, int code_a, bit [127:0] hdr_a,
                             int source_b, int code_b, bit [127:0] hdr_b);
    evt[s] = '0;
    log_valid[s] = '0;
    if (event_index >= 0) evt[s][16*5+event_index] = 1'b1;
    if (source_a >= 0) begin
      log_valid[s][source_a] = 1'b1;
      log_code[s][4*source_a+:4] = 4'(code_a);
      log_hdr[s][128*source_a+:128] = hdr_a;
    end
    if (source_b >= 0) begin
      log_valid[s][source_b] = 1'b1;
      log_code[s][4*source_b+:4] = 4'(code_b);
      log_hdr[s][128*source_b+:128] = hdr_b;
    end
    tick();
    evt[s] = '0;
    log_valid[s] = '0;
  endtask

  task automatic pointer_check(int f, int position, bit [127:0] header, string what);
    bit [ 31:0] data;
    bit [127:0] read_header;
    ticks(3);
    cfg_read(f, 'h118, data);
    for (int w = 0; w < 4; w++) begin
      bit [31:0] word;
      cfg_read(f, 'h11c + 4 * w, word);
      read_header[32*w+:32] = word;
    end
    check(data[4:0] == 5'(position) && read_header == header, $sformatf(
          "%s: f%0d pointer %0d header 0x%032h expected %0d 0x%032h",
          what,
          f,
          data[4:0],
          read_header,
          position,
          header
          ));
    cfg_check(f, 'h118);
    cfg_check(f, 'h11c);
    cfg_check(f, 'h128);
  endtask

  // First Error Pointer from any source, header only from a log of that error
  task automatic test_first_error();
    bit [127:0] header[8];
    bit [127:0] old_header;
    bit [31:0] word;
    $display("tb_mkb_cfg: First Error Pointer and header log");
    for (int k = 0; k < 8; k++) header[k] = {$urandom, $urandom, $urandom, $urandom};
    event_mode = 3;
    for (int s = 0; s < 2; s++) begin
      evt[s] = '0;
      log_valid[s] = '0;
    end
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h108, 4'hf, 32'h0000_0000);
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      apb_write(f, 16'('h200 + 'h100 * f), 4'h8, 32'h8000_0000);
      for (int w = 0; w < 4; w++) begin
        cfg_read(f, 'h11c + 4 * w, word);
        old_header[32*w+:32] = word;
      end

      // Completion timeout has no log
      drive_cycle(f, `MKB_EVT_CPL_TIMEOUT, -1, 0, 0, -1, 0, 0);
      pointer_check(f, 14, old_header, "timeout without log");

      // Log one cycle ahead of its event
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      drive_cycle(f, -1, 1, `MKB_EVT_RX_MALFORMED, header[1], -1, 0, 0);
      drive_cycle(f, `MKB_EVT_RX_MALFORMED, -1, 0, 0, -1, 0, 0);
      pointer_check(f, 18, header[1], "log a cycle ahead");

      // Log with its event
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      drive_cycle(f, `MKB_EVT_UR, 2, `MKB_EVT_UR, header[2], -1, 0, 0);
      pointer_check(f, 20, header[2], "log with event");

      // Log two cycles ahead is too early
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      drive_cycle(f, -1, 0, `MKB_EVT_CA, header[3], -1, 0, 0);
      tick();
      drive_cycle(f, `MKB_EVT_CA, -1, 0, 0, -1, 0, 0);
      pointer_check(f, 15, header[2], "log two cycles ahead");

      // Two logs in one cycle, the higher one matches
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      apb_write(f, 16'('h200 + 'h100 * f), 4'h8, 32'h8000_0000);
      drive_cycle(f, `MKB_EVT_RX_MALFORMED, 0, `MKB_EVT_UR, header[4], 3, `MKB_EVT_RX_MALFORMED,
                  header[5]);
      pointer_check(f, 18, header[5], "two logs");
      apb_access_check_log(f, `MKB_EVT_UR, header[4], `MKB_EVT_RX_MALFORMED, header[5]);

      // Pointer still held
      drive_cycle(f, `MKB_EVT_UR, 1, `MKB_EVT_UR, header[6], -1, 0, 0);
      pointer_check(f, 18, header[5], "pointer held");

      // Masked errors leave a free pointer alone
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      cfg_write(f, 'h108, 4'hf, 32'h0010_0000);
      drive_cycle(f, `MKB_EVT_UR, 1, `MKB_EVT_UR, header[7], -1, 0, 0);
      pointer_check(f, 18, header[5], "masked error");
      drive_cycle(f, `MKB_EVT_CPL_UNEXP, 1, `MKB_EVT_UR, header[7], -1, 0, 0);
      pointer_check(f, 16, header[5], "unmasked error beside a masked log");
      cfg_write(f, 'h108, 4'hf, 32'h0000_0000);
    end
    event_mode = 0;
    check_logs_and_counters("first error pointer");
  endtask

  // ERR_FIRST from the lower source and ERR_LAST from the higher one
  task automatic apb_access_check_log(int s, int first_code, bit [127:0] first_header,
                                      int last_code, bit [127:0] last_header);
    bit [31:0] data;
    bit error;
    longint done_cycle;
    bit [127:0] first_read;
    bit [127:0] last_read;
    bit [31:0] first_word;
    bit [31:0] last_word;
    apb_access(s, 1'b0, 16'('h200 + 'h100 * s), 32'd0, 4'd0, first_word, error, done_cycle);
    apb_access(s, 1'b0, 16'('h214 + 'h100 * s), 32'd0, 4'd0, last_word, error, done_cycle);
    for (int w = 0; w < 4; w++) begin
      apb_access(s, 1'b0, 16'('h204 + 'h100 * s + 4 * w), 32'd0, 4'd0, data, error, done_cycle);
      first_read[32*w+:32] = data;
      apb_access(s, 1'b0, 16'('h218 + 'h100 * s + 4 * w), 32'd0, 4'd0, data, error, done_cycle);
      last_read[32*w+:32] = data;
    end
    check(first_word == (32'h8000_0000 | 32'(first_code)) && first_read == first_header, $sformatf(
          "ERR_FIRST side %0d 0x%08h", s, first_word));
    check(last_word == (32'h8000_0000 | 32'(last_code)) && last_read == last_header, $sformatf(
          "ERR_LAST side %0d 0x%08h", s, last_word));
  endtask

  // Device Status from single errors, and the reporting and MSI-X fields of the function vector
  task automatic test_status_and_enables();
    int events[5] = '{`MKB_EVT_UR, `MKB_EVT_RX_MALFORMED, `MKB_EVT_ECC_COR, `MKB_EVT_CA,
                      `MKB_EVT_RX_POISONED};
    $display("tb_mkb_cfg: Device Status bits and reporting enables");
    event_mode = 3;
    for (int s = 0; s < 2; s++) begin
      evt[s] = '0;
      log_valid[s] = '0;
    end
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h10c, 4'hf, 32'h0004_0000);
      foreach (events[i]) begin
        cfg_write(f, 'h068, 4'hc, 32'h000f_0000);
        cfg_write(f, 'h004, 4'hc, 32'hffff_0000);
        drive_cycle(f, events[i], -1, 0, 0, -1, 0, 0);
        ticks(3);
        cfg_check(f, 'h068);
        cfg_check(f, 'h004);
      end

      // UR and CA of non-posted requests come from translation
      for (int advisory_mask = 0; advisory_mask < 2; advisory_mask++) begin
        cfg_write(f, 'h114, 4'hf, advisory_mask ? 32'h0000_6000 : 32'h0000_4000);
        for (int k = 0; k < 2; k++) begin
          cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
          cfg_write(f, 'h110, 4'hf, 32'hffff_ffff);
          cfg_write(f, 'h068, 4'hc, 32'h000f_0000);
          cfg_write(f, 'h004, 4'hc, 32'hffff_0000);
          evt[f] = '0;
          evt[f][16*`MKB_EVT_SRC_XLAT+(k ? `MKB_EVT_CA : `MKB_EVT_UR)] = 1'b1;
          tick();
          evt[f] = '0;
          ticks(3);
          cfg_check(f, 'h068);
          cfg_check(f, 'h004);
          cfg_check(f, 'h104);
          cfg_check(f, 'h110);
        end
      end
      cfg_write(f, 'h114, 4'hf, 32'h0000_6000);

      // BAR0 write of a wrong size, reported by the splitter
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      cfg_write(f, 'h068, 4'hc, 32'h000f_0000);
      cfg_write(f, 'h004, 4'hc, 32'hffff_0000);
      drive_cycle(f, `MKB_EVT_BAR0_DROP, -1, 0, 0, -1, 0, 0);
      ticks(3);
      cfg_check(f, 'h068);
      cfg_check(f, 'h004);
      cfg_check(f, 'h104);

      cfg_write(f, 'h10c, 4'hf, 32'h0046_2030);
      for (int bits = 0; bits < 16; bits++) begin
        cfg_write(f, 'h068, 4'h3, 32'h0000_2910 | bits);
        cfg_write(f, 'h004, 4'h3, bits[0] ? 32'h0000_0106 : 32'h0000_0046);
        cfg_write(f, 'h050, 4'h8, {bits[1], bits[2], 30'd0});
        check_outputs($sformatf("enables %04b", bits));
      end
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
    end
    event_mode = 0;
  endtask

  // Error messages and error events of each side
  int messages[2] = '{0, 0};
  int error_events[2] = '{0, 0};
  bit [7:0] last_message[2];

  for (genvar s = 0; s < 2; s++) begin : g_messages
    always @(posedge clk) begin
      if (rst_n && msg_valid[s]) begin
        messages[s] <= messages[s] + 1;
        last_message[s] <= msg_code[s];
      end
      if (rst_n && error_event[s]) error_events[s] <= error_events[s] + 1;
    end
  end

  // Feed the model every error message taken from the error units
  int uncorrectable_sent[2] = '{0, 0};
  int correctable_sent[2] = '{0, 0};

  for (genvar s = 0; s < 2; s++) begin : g_message_model
    always @(negedge clk) begin
      if (rst_n && msg_valid[s] && msg_ready[s]) begin
        model.message_sent(s, msg_code[s], fcfg[s][`MKB_FC_SERR_EN], link_up[s] && !hot_reset[s]);
        if (msg_code[s] == `MKB_MSG_ERR_COR) correctable_sent[s]++;
        else uncorrectable_sent[s]++;
      end
    end
  end

  // One error of side f with SERR# Enable and the reporting enables given, then a Status check
  task automatic system_error_case(int f, int event_index, bit serr, bit [3:0] reporting,
                                   bit expect_uncorrectable, bit expect_correctable, bit expected,
                                   string what);
    bit [31:0] status;
    int uncorrectable;
    int correctable;
    cfg_write(f, 'h004, 4'h3, serr ? 32'h0000_0106 : 32'h0000_0006);
    cfg_write(f, 'h068, 4'h1, {28'h0000_001, reporting});
    cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
    cfg_write(f, 'h110, 4'hf, 32'hffff_ffff);
    cfg_write(f, 'h004, 4'h8, 32'h4000_0000);
    ticks(4);
    uncorrectable = uncorrectable_sent[f];
    correctable = correctable_sent[f];
    drive_cycle(f, event_index, -1, 0, 0, -1, 0, 0);
    ticks(6);
    check(uncorrectable_sent[f] == uncorrectable + int'(expect_uncorrectable) &&
              correctable_sent[f] == correctable + int'(expect_correctable), $sformatf(
          "%s: f%0d sent %0d uncorrectable and %0d correctable messages", what, f,
          uncorrectable_sent[f] - uncorrectable, correctable_sent[f] - correctable));
    cfg_read(f, 'h004, status);
    check(status[30] == expected, $sformatf("%s: f%0d Signaled System Error %0d", what, f,
                                            status[30]));
    cfg_check(f, 'h004);
  endtask

  // Signaled System Error, Status bit 14
  task automatic test_system_error();
    bit [31:0] status;
    int uncorrectable;
    $display("tb_mkb_cfg: Signaled System Error");
    event_mode = 3;
    for (int s = 0; s < 2; s++) begin
      evt[s] = '0;
      log_valid[s] = '0;
      old_write[s] = 1'b0;
    end
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h114, 4'hf, 32'h0000_2000);

      // Each uncorrectable message sent with SERR# Enable set, none without
      system_error_case(f, `MKB_EVT_CPL_TIMEOUT, 1'b1, 4'h0, 1'b1, 1'b0, 1'b1,
                        "ERR_NONFATAL under SERR# Enable");
      system_error_case(f, `MKB_EVT_RX_MALFORMED, 1'b1, 4'h0, 1'b1, 1'b0, 1'b1,
                        "ERR_FATAL under SERR# Enable");
      system_error_case(f, `MKB_EVT_CPL_TIMEOUT, 1'b0, 4'h2, 1'b1, 1'b0, 1'b0,
                        "ERR_NONFATAL without SERR# Enable");
      system_error_case(f, `MKB_EVT_RX_MALFORMED, 1'b0, 4'h4, 1'b1, 1'b0, 1'b0,
                        "ERR_FATAL without SERR# Enable");
      system_error_case(f, `MKB_EVT_ECC_COR, 1'b1, 4'h1, 1'b0, 1'b1, 1'b0,
                        "ERR_COR under SERR# Enable");
      system_error_case(f, `MKB_EVT_CPL_TIMEOUT, 1'b0, 4'h0, 1'b0, 1'b0, 1'b0,
                        "error without a message");

      // A masked error sends nothing, so it sets nothing
      cfg_write(f, 'h108, 4'hf, 32'h0000_4000);
      system_error_case(f, `MKB_EVT_CPL_TIMEOUT, 1'b1, 4'h0, 1'b0, 1'b0, 1'b0,
                        "masked error under SERR# Enable");
      cfg_write(f, 'h108, 4'hf, 32'h0000_0000);

      // Writing 0 keeps the bit and writing 1 clears it
      system_error_case(f, `MKB_EVT_CPL_TIMEOUT, 1'b1, 4'h0, 1'b1, 1'b0, 1'b1, "set again");
      cfg_write(f, 'h004, 4'hc, 32'hbfff_0000);
      cfg_read(f, 'h004, status);
      check(status[30], "Signaled System Error kept by a write of 0");
      cfg_write(f, 'h004, 4'h8, 32'h4000_0000);
      cfg_read(f, 'h004, status);
      check(!status[30], "Signaled System Error cleared by a write of 1");
      cfg_check(f, 'h004);

      // A message held at the port sets the bit only when it is taken, under the enable of then
      system_error_case(f, `MKB_EVT_CPL_TIMEOUT, 1'b1, 4'h2, 1'b1, 1'b0, 1'b1, "before hold");
      cfg_write(f, 'h004, 4'h8, 32'h4000_0000);
      msg_ready[f] = 1'b0;
      uncorrectable = uncorrectable_sent[f];
      drive_cycle(f, `MKB_EVT_CPL_TIMEOUT, -1, 0, 0, -1, 0, 0);
      ticks(4);
      cfg_read(f, 'h004, status);
      check(!status[30] && msg_valid[f], "no Signaled System Error while the message waits");
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      ticks(4);
      msg_ready[f] = 1'b1;
      ticks(4);
      cfg_read(f, 'h004, status);
      check(uncorrectable_sent[f] == uncorrectable + 1 && !status[30],
            "message taken after SERR# Enable was cleared sets nothing");
      cfg_write(f, 'h004, 4'h3, 32'h0000_0106);
      msg_ready[f] = 1'b0;
      drive_cycle(f, `MKB_EVT_RX_MALFORMED, -1, 0, 0, -1, 0, 0);
      ticks(4);
      cfg_read(f, 'h004, status);
      check(!status[30], "fatal message waiting");
      msg_ready[f] = 1'b1;
      ticks(4);
      cfg_read(f, 'h004, status);
      check(uncorrectable_sent[f] == uncorrectable + 2 && status[30],
            "message taken under SERR# Enable sets the bit");
      cfg_check(f, 'h004);

      // An old-link write's error sends no message and sets nothing, a current one does
      cfg_write(f, 'h004, 4'h8, 32'h4000_0000);
      for (int old = 1; old >= 0; old--) begin
        cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
        ticks(4);
        uncorrectable = uncorrectable_sent[f];
        posted_report(f, `MKB_EVT_UR, 1'(old), {$urandom, $urandom, $urandom, $urandom});
        ticks(6);
        cfg_read(f, 'h004, status);
        check(uncorrectable_sent[f] == uncorrectable + (old ? 0 : 1) && status[30] == !old,
              $sformatf("old %0d write's UR: %0d messages, Signaled System Error %0d", old,
                        uncorrectable_sent[f] - uncorrectable, status[30]));
        cfg_check(f, 'h004);
      end
      cfg_write(f, 'h114, 4'hf, 32'h0000_6000);
    end

    // Function reset clears it
    for (int f = 0; f < 2; f++) begin
      cfg_read(f, 'h004, status);
      check(status[30], "Signaled System Error set before the function reset");
    end
    link_up[0] = 1'b0;
    model.link_up[0] = 0;
    ticks(3);
    model.function_reset(0);
    link_up[0] = 1'b1;
    model.link_up[0] = 1;
    hot_reset[1] = 1'b1;
    tick();
    hot_reset[1] = 1'b0;
    ticks(2);
    model.function_reset(1);
    ticks(4);
    for (int f = 0; f < 2; f++) begin
      cfg_read(f, 'h004, status);
      check(!status[30], $sformatf("f%0d Signaled System Error cleared by the function reset", f));
      cfg_check(f, 'h004);
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      cfg_write(f, 'h068, 4'h1, 32'h0000_0010);
    end
    event_mode = 0;
    check_logs_and_counters("system error");
  endtask

  // One posted write's error as the splitter reports it, with the old-link flag of the buffer
  task automatic posted_report(int f, int event_index, bit old, bit [127:0] header);
    evt[f] = '0;
    log_valid[f] = '0;
    evt[f][16*`MKB_EVT_SRC_SPLIT+event_index] = 1'b1;
    if (event_index != `MKB_EVT_RX_POISONED) begin
      log_valid[f][`MKB_LOG_SRC_SPLIT] = 1'b1;
      log_code[f][4*`MKB_LOG_SRC_SPLIT+:4] = 4'(event_index);
      log_hdr[f][128*`MKB_LOG_SRC_SPLIT+:128] = header;
    end
    old_write[f] = old;
    tick();
    evt[f] = '0;
    log_valid[f] = '0;
    old_write[f] = 1'b0;
  endtask

  // Errors of a posted write received before the side's function reset
  // They are counted and logged, and touch no status, AER state or message. The same error of a
  // write of the current link is reported in full.
  task automatic test_old_write();
    int kinds[4] = '{`MKB_EVT_UR, `MKB_EVT_CA, `MKB_EVT_BAR0_DROP, `MKB_EVT_RX_POISONED};
    int aer_bits[4] = '{20, 15, 15, 12};
    $display("tb_mkb_cfg: errors of posted writes from before the function reset");
    event_mode = 3;
    for (int s = 0; s < 2; s++) begin
      evt[s] = '0;
      log_valid[s] = '0;
      old_write[s] = 1'b0;
    end
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h068, 4'h1, 32'h0000_001f);
      apb_write(f, 16'('h200 + 'h100 * f), 4'h8, 32'h8000_0000);
      foreach (kinds[k]) begin
        for (int old = 1; old >= 0; old--) begin
          bit [127:0] header;
          bit [31:0] pointer_before[5];
          bit [31:0] pointer_after[5];
          bit [31:0] uncor;
          bit [31:0] status;
          bit [31:0] device;
          int counted;
          int sent;
          int raised;
          header = {$urandom, $urandom, $urandom, $urandom};
          cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
          cfg_write(f, 'h110, 4'hf, 32'hffff_ffff);
          cfg_write(f, 'h068, 4'hc, 32'h000f_0000);
          cfg_write(f, 'h004, 4'hc, 32'hffff_0000);
          for (int w = 0; w < 5; w++) cfg_read(f, 'h118 + 4 * w, pointer_before[w]);
          ticks(4);
          counted = int'(model.counter[f][kinds[k]]);
          sent = messages[f];
          raised = error_events[f];
          posted_report(f, kinds[k], 1'(old), header);
          ticks(6);
          check(int'(model.counter[f][kinds[k]]) == counted + 1, "model counted the error");
          apb_check_read(f, 16'('h280 + 'h100 * f + 4 * kinds[k]));
          apb_check_read(f, 16'('h200 + 'h100 * f));
          apb_check_read(f, 16'('h204 + 'h100 * f));
          apb_check_read(f, 16'('h214 + 'h100 * f));
          apb_check_read(f, 16'('h218 + 'h100 * f));
          cfg_read(f, 'h104, uncor);
          cfg_read(f, 'h004, status);
          cfg_read(f, 'h068, device);
          for (int w = 0; w < 5; w++) cfg_read(f, 'h118 + 4 * w, pointer_after[w]);
          cfg_check(f, 'h104);
          cfg_check(f, 'h004);
          cfg_check(f, 'h068);
          cfg_check(f, 'h118);
          cfg_check(f, 'h11c);
          if (old) begin
            check(uncor == 0 && status[31:16] == 16'h0010 && device[19:16] == 0, $sformatf(
                  "old write's event %0d: AER 0x%08h Status 0x%04h Device Status 0x%01h",
                  kinds[k], uncor, status[31:16], device[19:16]));
            check(pointer_after == pointer_before, $sformatf(
                  "old write's event %0d moved the First Error Pointer or header log", kinds[k]));
            check(messages[f] == sent && error_events[f] == raised, $sformatf(
                  "old write's event %0d sent %0d messages and %0d error events", kinds[k],
                  messages[f] - sent, error_events[f] - raised));
          end else begin
            check(uncor == (32'd1 << aer_bits[k]) && device[17], $sformatf(
                  "current write's event %0d: AER 0x%08h Device Status 0x%01h", kinds[k], uncor,
                  device[19:16]));
            check(kinds[k] != `MKB_EVT_UR || device[19], "current write's UR Detected");
            check(kinds[k] == `MKB_EVT_UR || kinds[k] == `MKB_EVT_RX_POISONED || status[27],
                  "current write's Signaled Target Abort");
            check(kinds[k] != `MKB_EVT_RX_POISONED || status[31],
                  "current write's Detected Parity Error");
            check(messages[f] == sent + 1 && last_message[f] == `MKB_MSG_ERR_NONFATAL &&
                  error_events[f] == raised + 1, $sformatf(
                  "current write's event %0d sent %0d messages and %0d error events", kinds[k],
                  messages[f] - sent, error_events[f] - raised));
          end
        end
      end

      // Internal errors keep their path whatever link the write came from
      cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
      posted_report(f, `MKB_EVT_HDR_PARITY, 1'b1, {$urandom, $urandom, $urandom, $urandom});
      ticks(4);
      cfg_check(f, 'h104);
      check(model.uncor_status[f][22], "header parity of an old write sets Uncorrectable Internal Error");

      // Old write's UR in the cycle of a current UR logged by translation
      begin
        bit [127:0] current_header;
        bit [127:0] old_header;
        current_header = {$urandom, $urandom, $urandom, $urandom};
        old_header = {$urandom, $urandom, $urandom, $urandom};
        cfg_write(f, 'h104, 4'hf, 32'hffff_ffff);
        evt[f] = '0;
        log_valid[f] = '0;
        evt[f][16*`MKB_EVT_SRC_SPLIT+`MKB_EVT_UR] = 1'b1;
        evt[f][16*`MKB_EVT_SRC_PEER_EDIT+`MKB_EVT_UR] = 1'b1;
        log_valid[f][`MKB_LOG_SRC_SPLIT] = 1'b1;
        log_code[f][4*`MKB_LOG_SRC_SPLIT+:4] = 4'(`MKB_EVT_UR);
        log_hdr[f][128*`MKB_LOG_SRC_SPLIT+:128] = old_header;
        log_valid[f][`MKB_LOG_SRC_XLAT] = 1'b1;
        log_code[f][4*`MKB_LOG_SRC_XLAT+:4] = 4'(`MKB_EVT_UR);
        log_hdr[f][128*`MKB_LOG_SRC_XLAT+:128] = current_header;
        old_write[f] = 1'b1;
        tick();
        evt[f] = '0;
        log_valid[f] = '0;
        old_write[f] = 1'b0;
        pointer_check(f, 20, current_header, "old write's log beside a current error of its kind");
      end
      cfg_write(f, 'h068, 4'h1, 32'h0000_0010);
    end
    event_mode = 0;
    check_logs_and_counters("old writes");
  endtask

  // One cycle of rst_n in mid-run, then outputs and accesses in the first cycle after it
  task automatic test_short_reset();
    bit [`MKB_FCFG_W-1:0] expected[2];
    $display("tb_mkb_cfg: one-cycle reset");
    for (int f = 0; f < 2; f++) begin
      cfg_write(f, 'h004, 4'h3, 32'h0000_0006);
      cfg_write(f, 'h068, 4'h3, 32'h0000_00e0);
      bar0_xlat(f, 1'b1, 1, 1'b0, 8'h0f, 64'h7);
      bar0_xlat(f, 1'b1, 4, 1'b1, 8'hff, {$urandom, $urandom});
    end
    check_outputs("before one-cycle reset");
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    model.reset_all();
    for (int f = 0; f < 2; f++) expected[f] = expected_fcfg(f);
    fork
      begin
        @(negedge clk);
        for (int f = 0; f < 2; f++) begin
          check(fcfg[f] == expected[f], $sformatf(
                "first cycle after reset: fcfg f%0d 0x%0h expected 0x%0h", f, fcfg[f], expected[f]
                ));
          check(down[f] == !link_up[f] && !usable[f], "down follows the link in the first cycle after reset");
        end
      end
      apb_check_read(0, 16'h0010);
      apb_check_read(1, 16'h0214);
      cfg_check(0, 'h10c);
      cfg_check(1, 'h114);
    join
    for (int f = 0; f < 2; f++) config_dump(f);
    check_outputs("after one-cycle reset");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_mkb_cfg: seed %0d", seed);
    model = new();
    test_reset();
    test_aer_defaults();
    test_apb_random(300);
    test_enumerate(0);
    test_enumerate(1);
    test_config_random(400);
    test_bar0_random(600);
    test_same_cycle(40);
    test_xlat_hold(20);
    test_occupancy_timeout(10);
    test_flush_busy();
    test_events();
    test_function_reset();
    test_deferred_reset();
    test_table_shadows();
    test_first_error();
    test_status_and_enables();
    test_old_write();
    test_system_error();
    test_bar0_random(200);
    test_short_reset();
    ticks(5);
    $display("tb_mkb_cfg: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_cfg: failures");
    $finish;
  end

endmodule
