// Error unit testbench

`timescale 1ns / 10ps
`include "mkb_defs.vh"

module tb_mkb_err;
  import mkb_err_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int MAX_ERRORS_SHOWN = 30;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  logic rst_n;
  logic link_up;
  logic hot_reset;
  logic [`MKB_FCFG_W-1:0] fcfg;
  logic flush_busy;
  logic func_reset;
  logic down;
  logic usable;
  logic peer_event;
  logic error_event;
  logic aer_valid;
  logic aer_write;
  logic [3:0] aer_addr;
  logic [3:0] aer_be;
  logic [31:0] aer_wdata;
  logic [31:0] aer_rdata;
  logic [`MKB_EVT_N-1:0] evt;
  logic [`MKB_REJ_N-1:0] reject;
  logic log_valid;
  logic [`MKB_LOG_CODE_W-1:0] log_code;
  logic [`MKB_HDR_W-1:0] log_hdr;
  logic log_old;
  logic [`MKB_LOG_CODE_W-1:0] log_last_code;
  logic [`MKB_HDR_W-1:0] log_last_hdr;
  logic log_last_old;
  logic status_cor;
  logic status_nonfatal;
  logic status_fatal;
  logic status_serr;
  logic msg_valid;
  logic msg_ready;
  logic [7:0] msg_code;

  mkb_err #(
      .SIDE(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up),
      .hot_reset(hot_reset),
      .fcfg(fcfg),
      .flush_busy(flush_busy),
      .func_reset(func_reset),
      .down(down),
      .usable(usable),
      .peer_event(peer_event),
      .error_event(error_event),
      .s_aer_valid(aer_valid),
      .s_aer_write(aer_write),
      .s_aer_addr(aer_addr),
      .s_aer_be(aer_be),
      .s_aer_wdata(aer_wdata),
      .m_aer_rdata(aer_rdata),
      .s_evt(evt),
      .s_reject(reject),
      .s_log_valid(log_valid),
      .s_log_code(log_code),
      .s_log_hdr(log_hdr),
      .s_log_last_code(log_last_code),
      .s_log_last_hdr(log_last_hdr),
      .s_log_old(log_old),
      .s_log_last_old(log_last_old),
      .m_status_cor(status_cor),
      .m_status_nonfatal(status_nonfatal),
      .m_status_fatal(status_fatal),
      .m_status_serr(status_serr),
      .m_msg_valid(msg_valid),
      .m_msg_ready(msg_ready),
      .m_msg_code(msg_code)
  );

  err_model model;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int seed = 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_mkb_err: watchdog expired at cycle %0d", cycle);
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_ERRORS_SHOWN) $display("FAIL cycle %0d: %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_err: %0d passed, %0d failed", passed, failed);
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

  // Commit the old link's requests as xlat does, for commit_length cycles of the flush, then
  // give the registered function reset
  int commit_length = 0;
  int commit_count;
  logic commit_reg;
  wire commit_pending = down || commit_reg;
  wire commit_left = commit_count < commit_length;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_count <= 0;
      commit_reg <= 1'b0;
      func_reset <= 1'b0;
    end else begin
      commit_count <= commit_pending ? commit_count + 1 : 0;
      commit_reg <= commit_pending && commit_left;
      func_reset <= commit_pending && !commit_left;
    end
  end

  // Function vector: either the fields a configuration space would hold, written by the host
  // and reset by the function reset two cycles late as in the register file, or free bits
  bit follow_function = 1;
  bit host_write = 0;
  bit host_enable = 0;
  bit host_serr = 0;
  bit host_cor = 0;
  bit host_nf = 0;
  bit host_fatal = 0;
  bit host_ur = 0;
  bit [`MKB_FCFG_W-1:0] background;
  bit [6:0] function_bits;
  bit [6:0] raw_bits;

  // Power state, D3hot or D0, written by the host apart from the enables
  bit host_power_write = 0;
  bit host_d3hot = 0;
  bit function_d3hot;
  bit raw_d3hot = 0;

  always @(posedge clk) begin
    if (func_reset) function_d3hot <= 1'b0;
    else if (host_power_write) function_d3hot <= host_d3hot;
  end

  always @(posedge clk) begin
    if (func_reset) begin
      function_bits <= 7'd0;
    end else if (host_write) begin
      function_bits <= {
        host_ur, host_fatal, host_nf, host_cor, host_serr, host_enable, host_enable
      };
    end
  end

  always @(posedge clk) begin
    bit [6:0] fields;
    fields = follow_function ? function_bits : raw_bits;
    fcfg <= background;
    fcfg[`MKB_FC_BME] <= fields[0];
    fcfg[`MKB_FC_BUS_VALID] <= fields[1];
    fcfg[`MKB_FC_SERR_EN] <= fields[2];
    fcfg[`MKB_FC_COR_REP] <= fields[3];
    fcfg[`MKB_FC_NF_REP] <= fields[4];
    fcfg[`MKB_FC_FATAL_REP] <= fields[5];
    fcfg[`MKB_FC_UR_REP] <= fields[6];
    fcfg[`MKB_FC_D3HOT] <= follow_function ? function_d3hot : raw_d3hot;
  end

  // Sample the inputs of the cycle
  function automatic stim_t sample ();
    stim_t in;
    in.rst_n = rst_n;
    in.link_up = link_up;
    in.hot_reset = hot_reset;
    in.bme = fcfg[`MKB_FC_BME];
    in.bus_valid = fcfg[`MKB_FC_BUS_VALID];
    in.d3hot = fcfg[`MKB_FC_D3HOT];
    in.serr_en = fcfg[`MKB_FC_SERR_EN];
    in.cor_rep = fcfg[`MKB_FC_COR_REP];
    in.nf_rep = fcfg[`MKB_FC_NF_REP];
    in.fatal_rep = fcfg[`MKB_FC_FATAL_REP];
    in.ur_rep = fcfg[`MKB_FC_UR_REP];
    in.flush_busy = flush_busy;
    in.func_reset = func_reset;
    in.aer_valid = aer_valid;
    in.aer_write = aer_write;
    in.aer_addr = aer_addr;
    in.aer_be = aer_be;
    in.aer_wdata = aer_wdata;
    in.evt = evt;
    in.reject = reject;
    in.log_valid = log_valid;
    in.log_code = log_code;
    in.log_hdr = log_hdr;
    in.log_last_code = log_last_code;
    in.log_last_hdr = log_last_hdr;
    in.log_old = log_old;
    in.log_last_old = log_last_old;
    in.msg_ready = msg_ready;
    return in;
  endfunction

  // Tallies seen at the ports
  bit [7:0] seen_codes[$];
  int cor_pulses = 0;
  int nonfatal_pulses = 0;
  int fatal_pulses = 0;
  int error_events = 0;
  int peer_events = 0;
  int usable_rises = 0;
  int sent_kinds[3] = '{0, 0, 0};
  int merges = 0;
  int down_drops = 0;
  int system_errors = 0;
  int sends_without_serr = 0;
  int header_moves = 0;
  int cycle_checks = 0;
  bit previous_usable = 0;

  task automatic clear_tallies();
    seen_codes.delete();
    cor_pulses = 0;
    nonfatal_pulses = 0;
    fatal_pulses = 0;
    error_events = 0;
    peer_events = 0;
    usable_rises = 0;
  endtask

  // Compare every cycle with the model, then step it
  always @(negedge clk) begin
    stim_t in;
    in = sample ();
    if (!model.waiting_for_reset) begin
      bit cor;
      bit nonfatal;
      bit fatal;
      bit same;
      string what;
      model.status(in.evt, in.reject, cor, nonfatal, fatal);
      same = (down === model.down) && (usable === model.usable) &&
          (peer_event === model.peer_event) && (error_event === model.error_event) &&
          (msg_valid === model.msg_valid) &&
          (!model.msg_valid || msg_code === kind_code(model.msg_kind));
      if (in.rst_n) begin
        same = same && (status_cor === cor) && (status_nonfatal === nonfatal) &&
            (status_fatal === fatal) && (status_serr === model.system_error);
        if (model.read_known) same = same && (aer_rdata === model.read_data);
      end
      what = $sformatf(
          {
            "ports differ from the model: down %b/%b usable %b/%b peer %b/%b error %b/%b ",
            "msg %b/%b code %02h/%02h status %b%b%b/%b%b%b system error %b/%b rdata %08h/%08h"
          },
          down,
          model.down,
          usable,
          model.usable,
          peer_event,
          model.peer_event,
          error_event,
          model.error_event,
          msg_valid,
          model.msg_valid,
          msg_code,
          kind_code(
            model.msg_kind
          ),
          status_cor,
          status_nonfatal,
          status_fatal,
          cor,
          nonfatal,
          fatal,
          status_serr,
          model.system_error,
          aer_rdata,
          model.read_data
      );
      check(same, what);
      cycle_checks++;
      if (rst_n) begin
        if (msg_valid && msg_ready) seen_codes.push_back(msg_code);
        cor_pulses += status_cor;
        nonfatal_pulses += status_nonfatal;
        fatal_pulses += status_fatal;
        system_errors += status_serr;
        error_events += error_event;
        peer_events += peer_event;
        usable_rises += (usable && !previous_usable);
      end
    end
    previous_usable = usable;
    model.step(in);
    if (model.sent) sent_kinds[model.sent_kind]++;
    if (model.sent && model.sent_kind != KIND_COR && !in.serr_en) sends_without_serr++;
    merges += model.merged;
    down_drops += model.dropped_by_down;
  end

  // Idle inputs
  task automatic quiet();
    aer_valid = 1'b0;
    aer_write = 1'b0;
    aer_addr = 4'($urandom);
    aer_be = 4'($urandom);
    aer_wdata = $urandom;
    evt = '0;
    reject = '0;
    log_valid = 1'b0;
    log_code = 4'($urandom);
    log_hdr = {$urandom, $urandom, $urandom, $urandom};
    log_last_code = 4'($urandom);
    log_last_hdr = {$urandom, $urandom, $urandom, $urandom};
    log_old = 1'b0;
    log_last_old = 1'b0;
  endtask

  // One AER access, read data checked against the model by the monitor
  task automatic aer_write_reg(int address, bit [3:0] be, bit [31:0] data);
    aer_valid = 1'b1;
    aer_write = 1'b1;
    aer_addr = 4'(address);
    aer_be = be;
    aer_wdata = data;
    tick();
    aer_valid = 1'b0;
    aer_write = 1'b0;
  endtask

  task automatic aer_read_reg(int address, output bit [31:0] data);
    aer_valid = 1'b1;
    aer_write = 1'b0;
    aer_addr = 4'(address);
    aer_be = 4'($urandom);
    aer_wdata = $urandom;
    tick();
    aer_valid = 1'b0;
    @(negedge clk);
    data = aer_rdata;
    tick();
  endtask

  // One cycle of events with up to two log entries
  task automatic pulse(bit [15:0] events, bit logged = 0, int code = 0, bit [127:0] header = 0,
                       int last_code = -1, bit [127:0] last_header = 0, bit [3:0] rejects = 0);
    evt = events;
    reject = rejects;
    // A UR or CA event without a request kind comes from a posted request
    if (rejects == 0) reject = {events[5], events[4], 2'b00};
    log_valid = logged;
    log_code = 4'(code);
    log_hdr = header;
    log_last_code = (last_code < 0) ? 4'(code) : 4'(last_code);
    log_last_hdr = (last_code < 0) ? header : last_header;
    tick();
    evt = '0;
    reject = '0;
    log_valid = 1'b0;
    log_code = 4'($urandom);
    log_last_code = 4'($urandom);
    log_old = 1'b0;
    log_last_old = 1'b0;
  endtask

  function automatic bit [15:0] one_event(int index);
    return 16'(1) << index;
  endfunction

  // Masks, severity and cleared status in one go
  task automatic program_aer(bit [31:0] uncor_mask, bit [31:0] severity, bit [31:0] corr_mask);
    aer_write_reg(2, 4'hf, uncor_mask);
    aer_write_reg(3, 4'hf, severity);
    aer_write_reg(5, 4'hf, corr_mask);
    aer_write_reg(1, 4'hf, 32'hffff_ffff);
    aer_write_reg(4, 4'hf, 32'hffff_ffff);
  endtask

  // Configuration write of the host, taken unless the side is down
  task automatic host_config(bit enable, bit serr, bit cor, bit nonfatal, bit fatal, bit ur = 0);
    host_ur = ur;
    host_enable = enable;
    host_serr = serr;
    host_cor = cor;
    host_nf = nonfatal;
    host_fatal = fatal;
    host_write = 1'b1;
    tick();
    host_write = 1'b0;
    ticks(2);
  endtask

  task automatic set_enables(bit serr, bit cor, bit nonfatal, bit fatal, bit ur = 0);
    raw_bits = {ur, fatal, nonfatal, cor, serr, 2'b11};
    host_config(1'b1, serr, cor, nonfatal, fatal, ur);
  endtask

  task automatic expect_codes(bit [7:0] expected[$], string what);
    check(seen_codes == expected, $sformatf(
          "%s: messages %p expected %p", what, seen_codes, expected));
  endtask

  // Reset values and an access in the first cycle after reset
  task automatic test_reset();
    bit [31:0] data;
    bit [31:0] expected[16] = '{
        32'h0002_0001,
        0,
        32'h0040_0000,
        32'h0046_2030,
        0,
        32'h0000_6000,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0
    };
    $display("tb_mkb_err: reset values");
    rst_n = 1'b0;
    link_up = 1'b1;
    hot_reset = 1'b0;
    flush_busy = 1'b0;
    msg_ready = 1'b1;
    raw_bits = 7'd0;
    background = '0;
    for (int w = 0; w < `MKB_FCFG_W; w += 32) background[w+:32] = $urandom;
    quiet();
    ticks(4);
    @(negedge clk);
    check(down == 1'b0 && !usable && !msg_valid, "down follows the link in reset");
    tick();
    rst_n = 1'b1;
    aer_read_reg(2, data);
    check(data == 32'h0040_0000, $sformatf("first access after reset read 0x%08h", data));
    for (int address = 0; address < 16; address++) begin
      aer_read_reg(address, data);
      check(data == expected[address], $sformatf(
            "reset value of DW %0d 0x%08h expected 0x%08h", address, data, expected[address]));
    end
  endtask

  // Every event index with every mask, severity and enable setting
  task automatic test_sources();
    $display("tb_mkb_err: every error source with masks, severity and enables");
    follow_function = 0;
    for (int index = 0; index < 16; index++) begin
      int uncor = uncor_bit(index);
      int corr = corr_bit(index);
      int combinations = (uncor >= 0 || corr >= 0) ? 32 : 1;
      bit is_ur = (index == 4);
      // UR and CA of this test come from posted requests, so they are never advisory
      bit [3:0] rejects = (index == 4) ? 4'b0100 : (index == 5) ? 4'b1000 : 4'b0000;
      for (int masked = 0; masked < 2; masked++) begin
        for (int severe = 0; severe < 2; severe++) begin
          for (int enables = 0; enables < combinations; enables++) begin
            bit serr = (combinations == 1) || enables[0];
            bit cor = (combinations == 1) || enables[1];
            bit nonfatal = (combinations == 1) || enables[2];
            bit fatal = (combinations == 1) || enables[3];
            bit ur = (combinations == 1) || enables[4];
            bit ur_gate = !is_ur || serr || ur;
            bit [7:0] expected[$];
            bit [31:0] data;
            bit [31:0] uncor_expected = (uncor >= 0) ? (32'd1 << uncor) : 0;
            bit [31:0] corr_expected = (corr >= 0) ? (32'd1 << corr) : 0;
            string what = $sformatf(
                "event %0d mask %0d severity %0d enables %05b", index, masked, severe, enables
            );
            set_enables(serr, cor, nonfatal, fatal, ur);
            program_aer(masked ? '1 : '0, severe ? '1 : '0, masked ? '1 : '0);
            ticks(2);
            clear_tallies();
            pulse(one_event(index), 1'b1, index, {$urandom, $urandom, $urandom, $urandom}, -1, 0,
                  rejects);
            ticks(8);
            if (uncor >= 0 && !masked && severe && (fatal || serr) && ur_gate)
              expected.push_back(CODE_FATAL);
            if (uncor >= 0 && !masked && !severe && (nonfatal || serr) && ur_gate)
              expected.push_back(CODE_NONFATAL);
            if (corr >= 0 && !masked && cor) expected.push_back(CODE_COR);
            expect_codes(expected, what);
            check(
                cor_pulses == (corr >= 0) && nonfatal_pulses == (uncor >= 0 && !severe) &&
                      fatal_pulses == (uncor >= 0 && severe),
                $sformatf(
                "%s: Device Status pulses %0d %0d %0d",
                what,
                cor_pulses,
                nonfatal_pulses,
                fatal_pulses
                ));
            check(error_events == (!masked && (uncor >= 0 || corr >= 0)), $sformatf(
                  "%s: %0d error events", what, error_events));
            aer_read_reg(1, data);
            check(data == uncor_expected, $sformatf("%s: uncorrectable status 0x%08h", what, data));
            aer_read_reg(4, data);
            check(data == corr_expected, $sformatf("%s: correctable status 0x%08h", what, data));
          end
        end
      end
    end
    program_aer(0, 32'h0046_2030, 0);
  endtask

  task automatic pointer_check(int position, bit [127:0] header, string what);
    bit [ 31:0] data;
    bit [127:0] read_header;
    ticks(2);
    aer_read_reg(6, data);
    for (int w = 0; w < 4; w++) begin
      bit [31:0] word;
      aer_read_reg(7 + w, word);
      read_header[32*w+:32] = word;
    end
    check(data == 32'(position) && read_header == header, $sformatf(
          "%s: pointer %0d header 0x%032h expected %0d 0x%032h",
          what,
          data,
          read_header,
          position,
          header
          ));
  endtask

  // First Error Pointer from any source, header only from a log of that error
  task automatic test_first_error();
    bit [127:0] header[10];
    $display("tb_mkb_err: First Error Pointer and header log");
    for (int k = 0; k < 10; k++) header[k] = {$urandom, $urandom, $urandom, $urandom};
    program_aer(0, 32'h0046_2030, 0);
    pulse(one_event(4), 1'b1, 4, header[0]);
    pointer_check(20, header[0], "log with its event");

    // No log with the error keeps the header
    aer_write_reg(1, 4'hf, '1);
    pulse(one_event(12));
    pointer_check(14, header[0], "timeout without log");

    // Log one cycle ahead
    aer_write_reg(1, 4'hf, '1);
    pulse(0, 1'b1, 0, header[1]);
    pulse(one_event(0));
    pointer_check(18, header[1], "log a cycle ahead");

    // Log two cycles ahead is too early
    aer_write_reg(1, 4'hf, '1);
    pulse(0, 1'b1, 5, header[2]);
    tick();
    pulse(one_event(5));
    pointer_check(15, header[1], "log two cycles ahead");

    // Two logs in one cycle, the last one matches
    aer_write_reg(1, 4'hf, '1);
    pulse(one_event(0), 1'b1, 4, header[3], 0, header[4]);
    pointer_check(18, header[4], "last log matches");

    // Previous cycle's last log matches
    aer_write_reg(1, 4'hf, '1);
    pulse(0, 1'b1, 4, header[5], 11, header[6]);
    pulse(one_event(11), 1'b1, 4, header[7]);
    pointer_check(16, header[6], "previous last log");

    // Held while its bit is set
    pulse(one_event(4), 1'b1, 4, header[8]);
    pointer_check(16, header[6], "pointer held");

    // Lowest of several new bits
    aer_write_reg(1, 4'hf, '1);
    pulse(one_event(0) | one_event(4) | one_event(14), 1'b1, 0, header[9]);
    pointer_check(12, header[6], "lowest new bit");

    // Masked errors leave a free pointer alone
    aer_write_reg(1, 4'hf, '1);
    aer_write_reg(2, 4'hf, 32'h0010_0000);
    pulse(one_event(4), 1'b1, 4, header[0]);
    pointer_check(12, header[6], "masked error");
    pulse(one_event(11), 1'b1, 4, header[1]);
    pointer_check(16, header[6], "unmasked error beside a masked log");
    aer_write_reg(2, 4'hf, 0);

    // Clearing the pointed bit in the cycle of a new error frees the pointer at once
    aer_valid = 1'b1;
    aer_write = 1'b1;
    aer_addr  = 4'd1;
    aer_be    = 4'hf;
    aer_wdata = 32'h0001_0000;
    pulse(one_event(5), 1'b1, 5, header[2]);
    aer_valid = 1'b0;
    aer_write = 1'b0;
    pointer_check(15, header[2], "clear and error in one cycle");

    // Another bit already set, the pointed one set, a new one keeps the pointer
    pulse(one_event(14), 1'b1, 12, header[3]);
    pointer_check(15, header[2], "pointer kept while its bit is set");

    // Uncorrectable internal error from a header parity log
    aer_write_reg(1, 4'hf, '1);
    aer_write_reg(2, 4'hf, 0);
    pulse(one_event(9), 1'b1, 3, header[4]);
    pointer_check(22, header[4], "internal error with a parity log");

    // A posted write from before the function reset gives no header to an error of its kind
    aer_write_reg(1, 4'hf, '1);
    log_old = 1'b1;
    log_last_old = 1'b1;
    pulse(one_event(4), 1'b1, 4, header[0]);
    pointer_check(20, header[4], "old write's log beside an error of its kind");
    aer_write_reg(1, 4'hf, '1);
    log_old = 1'b1;
    log_last_old = 1'b1;
    pulse(0, 1'b1, 5, header[1], 5, header[2]);
    log_old = 1'b1;
    pulse(one_event(5), 1'b1, 5, header[3], 0, header[5]);
    pointer_check(15, header[4], "old write's logs in this and the previous cycle");
    aer_write_reg(1, 4'hf, '1);
    log_old = 1'b1;
    pulse(one_event(5), 1'b1, 5, header[6], 5, header[7]);
    pointer_check(15, header[7], "fresh last log beside an old first log");
    aer_write_reg(1, 4'hf, '1);
    log_old = 1'b1;
    pulse(0, 1'b1, 0, header[8], 0, header[9]);
    pulse(one_event(0));
    pointer_check(18, header[9], "fresh previous log beside an old one");
  endtask

  // Status error bit 0 to 1, unmasked, gives one error event
  task automatic test_error_event();
    $display("tb_mkb_err: error summary events");
    program_aer(0, 32'h0046_2030, 0);
    ticks(2);
    clear_tallies();
    pulse(one_event(4));
    ticks(3);
    check(error_events == 1, "new unmasked bit gives an event");
    clear_tallies();
    pulse(one_event(4));
    ticks(3);
    check(error_events == 0, "bit already set gives none");
    clear_tallies();
    aer_write_reg(2, 4'hf, 32'h0000_8000);
    pulse(one_event(5));
    ticks(3);
    check(error_events == 0, "masked bit gives none");
    aer_write_reg(2, 4'hf, 0);
    clear_tallies();
    pulse(one_event(8));
    ticks(3);
    check(error_events == 1, "correctable bit gives an event");
    clear_tallies();
    pulse(one_event(8));
    ticks(3);
    check(error_events == 0, "correctable bit already set gives none");
    clear_tallies();
    aer_valid = 1'b1;
    aer_write = 1'b1;
    aer_addr  = 4'd1;
    aer_be    = 4'hf;
    aer_wdata = 32'h0010_0000;
    pulse(one_event(4));
    aer_valid = 1'b0;
    aer_write = 1'b0;
    ticks(3);
    check(error_events == 1, "clear and set in one cycle gives an event");
    clear_tallies();
    pulse(one_event(1) | one_event(6) | one_event(10) | one_event(13) | one_event(15));
    ticks(3);
    check(error_events == 0 && nonfatal_pulses == 0 && fatal_pulses == 0 && cor_pulses == 0,
          "events without an AER bit give nothing");
    aer_write_reg(1, 4'hf, 32'hffff_ffff);
    clear_tallies();
    pulse(one_event(7));
    ticks(3);
    check(error_events == 1 && nonfatal_pulses == 1, "BAR0 write of a wrong size is a CA");
  endtask

  // UR and CA of posted and non-posted requests against the advisory rules
  task automatic test_advisory();
    $display("tb_mkb_err: advisory UR and CA under every mask, severity and enable");
    follow_function = 0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int nonposted = 0; nonposted < 2; nonposted++) begin
        for (int settings = 0; settings < 8; settings++) begin
          for (int enables = 0; enables < 32; enables++) begin
            bit is_ur = (kind == 0);
            int position = is_ur ? 20 : 15;
            bit severe = settings[0];
            bit uncor_masked = settings[1];
            bit advisory_masked = settings[2];
            bit serr = enables[0];
            bit cor = enables[1];
            bit nonfatal = enables[2];
            bit fatal = enables[3];
            bit ur = enables[4];
            bit advisory = nonposted && !severe;
            bit status_set = !advisory || !advisory_masked;
            bit logged = advisory ? (!uncor_masked && !advisory_masked) : !uncor_masked;
            bit [127:0] header = {$urandom, $urandom, $urandom, $urandom};
            bit [3:0] rejects = 4'd1 << (2 * (1 - nonposted) + kind);
            bit [31:0] data;
            bit [31:0] pointer_before;
            bit [127:0] header_before;
            bit [7:0] expected[$];
            string what = $sformatf(
                "%s %s severity %0d UR/CA mask %0d advisory mask %0d enables %05b",
                is_ur ? "UR" : "CA",
                nonposted ? "non-posted" : "posted",
                severe,
                uncor_masked,
                advisory_masked,
                enables
            );

            set_enables(serr, cor, nonfatal, fatal, ur);
            program_aer(uncor_masked ? (32'd1 << position) : 0, severe ? (32'd1 << position) : 0,
                        advisory_masked ? 32'h0000_2000 : 0);
            for (int word = 0; word < 4; word++) begin
              aer_read_reg(7 + word, data);
              header_before[32*word+:32] = data;
            end
            aer_read_reg(6, pointer_before);
            ticks(2);
            clear_tallies();
            pulse(is_ur ? one_event(4) : one_event(5), 1'b1, is_ur ? 4 : 5, header, -1, 0, rejects);
            ticks(8);

            if (!advisory && !uncor_masked) begin
              bit enabled = (severe ? fatal : nonfatal) || serr;
              if (is_ur) enabled = serr || (ur && (severe ? fatal : nonfatal));
              if (enabled) expected.push_back(severe ? CODE_FATAL : CODE_NONFATAL);
            end
            if (advisory && !advisory_masked && cor && (!is_ur || ur)) expected.push_back(CODE_COR);
            expect_codes(expected, what);
            check(
                cor_pulses == advisory && nonfatal_pulses == (!advisory && !severe) &&
                      fatal_pulses == (!advisory && severe),
                $sformatf(
                "%s: Device Status pulses %0d %0d %0d",
                what,
                cor_pulses,
                nonfatal_pulses,
                fatal_pulses
                ));
            check(error_events == (advisory ? !advisory_masked : !uncor_masked), $sformatf(
                  "%s: %0d error events", what, error_events));
            aer_read_reg(1, data);
            check(data == (status_set ? (32'd1 << position) : 0), $sformatf(
                  "%s: uncorrectable status 0x%08h", what, data));
            aer_read_reg(4, data);
            check(data == (advisory ? 32'h0000_2000 : 0), $sformatf(
                  "%s: correctable status 0x%08h", what, data));
            aer_read_reg(6, data);
            check(data == (logged ? position : pointer_before), $sformatf(
                  "%s: First Error Pointer %0d", what, data));
            for (int word = 0; word < 4; word++) begin
              bit [127:0] wanted = logged ? header : header_before;
              aer_read_reg(7 + word, data);
              check(data == wanted[32*word+:32], $sformatf(
                    "%s: header log DW %0d 0x%08h", what, word, data));
            end
          end
        end
      end
    end
    program_aer(0, 32'h0046_2030, 32'h0000_6000);
  endtask

  // Merging while a message waits, order of kinds, an error in the handshake cycle
  task automatic test_merge();
    bit [7:0] expected[$];
    $display("tb_mkb_err: message merging and order");
    follow_function = 0;
    set_enables(0, 1, 1, 1, 1);
    program_aer(0, 32'h0004_0000, 0);
    ticks(2);
    clear_tallies();
    msg_ready = 1'b0;
    repeat (5) begin
      pulse(one_event(4));
      tick();
    end
    repeat (3) pulse(one_event(8));
    repeat (2) pulse(one_event(0));
    ticks(20);
    check(msg_valid && msg_code == CODE_NONFATAL, "first error waits as the offered message");
    msg_ready = 1'b1;
    ticks(10);
    expected = '{CODE_NONFATAL, CODE_FATAL, CODE_COR};
    expect_codes(expected, "merged messages");

    // Error of the offered kind in its handshake cycle needs a second message
    clear_tallies();
    msg_ready = 1'b0;
    pulse(one_event(4));
    ticks(4);
    msg_ready = 1'b1;
    pulse(one_event(4));
    msg_ready = 1'b0;
    ticks(6);
    msg_ready = 1'b1;
    ticks(6);
    expected = '{CODE_NONFATAL, CODE_NONFATAL};
    expect_codes(expected, "error in the handshake cycle");

    // Error of a pending kind in the cycle it is loaded stays pending once more
    clear_tallies();
    msg_ready = 1'b0;
    pulse(one_event(0));
    pulse(one_event(4));
    ticks(4);
    msg_ready = 1'b1;
    pulse(one_event(4));
    pulse(one_event(4));
    msg_ready = 1'b0;
    ticks(4);
    msg_ready = 1'b1;
    ticks(8);
    expected = '{CODE_FATAL, CODE_NONFATAL, CODE_NONFATAL};
    expect_codes(expected, "error while its kind is loaded");

    // Ready every cycle sends one message per error cycle spaced apart
    clear_tallies();
    repeat (4) begin
      pulse(one_event(8));
      ticks(3);
    end
    expected = '{CODE_COR, CODE_COR, CODE_COR, CODE_COR};
    expect_codes(expected, "separate errors");
    set_enables(0, 0, 0, 0);
  endtask

  // Sticky status across down, no message while down, waiting messages dropped
  task automatic test_down();
    bit [31:0] saved[16];
    bit [31:0] after;
    bit [7:0] expected[$];
    $display("tb_mkb_err: sticky state and messages across down");
    follow_function = 1;
    set_enables(1, 1, 1, 1);
    program_aer(32'h0000_1000, 32'h0044_8030, 32'h0000_2000);
    pulse(one_event(0) | one_event(8) | one_event(11), 1'b1, 0, {4{$urandom}});
    ticks(10);
    for (int address = 0; address < 11; address++) aer_read_reg(address, saved[address]);

    // Link down with messages waiting
    msg_ready = 1'b0;
    pulse(one_event(4) | one_event(8));
    ticks(3);
    clear_tallies();
    link_up = 1'b0;
    ticks(3);
    pulse(one_event(14) | one_event(8));
    ticks(5);
    msg_ready = 1'b1;
    ticks(5);
    link_up = 1'b1;
    ticks(10);
    check(seen_codes.size() == 0, $sformatf("%0d messages around down", seen_codes.size()));
    check(peer_events == 2, $sformatf("%0d peer events for down and up", peer_events));
    for (int address = 0; address < 11; address++) begin
      aer_read_reg(address, after);
      if (address == 1) saved[address] |= 32'h0010_1000;
      check(after == saved[address], $sformatf(
            "DW %0d after down 0x%08h expected 0x%08h", address, after, saved[address]));
    end

    // The function reset cleared the enables, so errors raise nothing until they return
    clear_tallies();
    pulse(one_event(4));
    ticks(6);
    check(seen_codes.size() == 0, "no message while reporting is disabled after down");
    set_enables(1, 1, 1, 1);
    ticks(2);
    pulse(one_event(4));
    ticks(6);
    expected = '{CODE_NONFATAL};
    expect_codes(expected, "message after the function is set up again");

    // Hot reset pulse in the cycle a message is offered
    clear_tallies();
    msg_ready = 1'b0;
    pulse(one_event(4));
    ticks(2);
    hot_reset = 1'b1;
    tick();
    hot_reset = 1'b0;
    msg_ready = 1'b1;
    ticks(10);
    check(seen_codes.size() == 0, "hot reset drops the offered message");
    check(peer_events == 2, $sformatf("%0d peer events for a hot reset", peer_events));
    set_enables(0, 0, 0, 0);
  endtask

  // Errors of posted requests committed after a down event, before and after the function reset
  task automatic test_down_commit();
    bit [31:0] data;
    bit [7:0] expected[$];
    $display("tb_mkb_err: errors of the old link's requests while they are committed");
    follow_function = 1;
    program_aer(0, 32'h0046_2030, 0);
    for (int hot = 1; hot >= 0; hot--) begin
      for (int length = 0; length <= 12; length += 4) begin
        string what = $sformatf("%s with a commit of %0d cycles", hot ? "hot reset" : "link-down",
                                length);
        commit_length = length;
        set_enables(1, 1, 1, 1, 1);
        aer_write_reg(1, 4'hf, '1);
        ticks(4);
        clear_tallies();

        // Raise a posted UR in every cycle from the down event until well past the reset
        if (hot) begin
          hot_reset = 1'b1;
          pulse(one_event(4));
          hot_reset = 1'b0;
        end else begin
          link_up = 1'b0;
          pulse(one_event(4));
        end
        for (int k = 0; k < length + 8; k++) pulse(one_event(4));
        if (!hot) begin
          ticks(20);
          link_up = 1'b1;
          repeat (6) pulse(one_event(4));
        end
        ticks(8);
        check(seen_codes.size() == 0, $sformatf(
              "%s: %0d messages toward the side that went down", what, seen_codes.size()));
        check(error_events == 0, $sformatf("%s: %0d error events", what, error_events));
        check(nonfatal_pulses > 0, $sformatf("%s: no Device Status pulse", what));
        aer_read_reg(1, data);
        check(data == 32'h0010_0000, $sformatf("%s: uncorrectable status 0x%08h", what, data));

        // The new link reports again once its host enables it
        clear_tallies();
        set_enables(1, 1, 1, 1, 1);
        pulse(one_event(4));
        ticks(6);
        expected = '{CODE_NONFATAL};
        expect_codes(expected, $sformatf("%s: error on the new link", what));
      end
    end
    commit_length = 0;
    aer_write_reg(1, 4'hf, '1);
    set_enables(0, 0, 0, 0);
  endtask

  // A hot reset in the first cycle after the link returns, while the function reset of the
  // previous down still shows, starts a new commit that must stay silent
  task automatic test_down_after_up();
    $display("tb_mkb_err: hot reset in the first cycle after the link returns");
    follow_function = 0;
    program_aer(0, 32'h0046_2030, 0);
    set_enables(1, 1, 1, 1, 1);
    commit_length = 8;
    link_up = 1'b0;
    ticks(30);
    clear_tallies();
    link_up = 1'b1;
    tick();
    hot_reset = 1'b1;
    tick();
    hot_reset = 1'b0;

    // Raise a posted UR in every cycle of the new commit
    repeat (6) pulse(one_event(4));
    ticks(8);
    check(seen_codes.size() == 0, $sformatf(
          "%0d messages from the commit of a hot reset right after link up", seen_codes.size()));
    check(error_events == 0, $sformatf("%0d error events from that commit", error_events));
    commit_length = 0;
    aer_write_reg(1, 4'hf, '1);
    set_enables(0, 0, 0, 0);
  endtask

  // Down, usable and the peer-link event
  task automatic test_side_state();
    $display("tb_mkb_err: down, usable and peer events");
    follow_function = 1;
    host_config(0, 0, 0, 0, 0);
    ticks(5);
    clear_tallies();
    host_config(1, 0, 0, 0, 0);
    ticks(4);
    check(usable && peer_events == 1 && usable_rises == 1, "usable once enabled");

    // Flush of the direction toward this side holds usable
    clear_tallies();
    flush_busy = 1'b1;
    ticks(4);
    check(!usable && peer_events == 0, "flush holds usable without an event");
    flush_busy = 1'b0;
    ticks(3);
    check(usable && peer_events == 1, "usable again after the flush");

    // Hot reset while the function vector still shows the old function
    clear_tallies();
    hot_reset = 1'b1;
    tick();
    hot_reset = 1'b0;
    ticks(10);
    check(usable_rises == 0 && !usable, "no usable glitch after a hot reset");
    check(peer_events == 2, $sformatf("%0d peer events after a hot reset", peer_events));
    clear_tallies();
    host_config(1, 0, 0, 0, 0);
    ticks(4);
    check(usable && usable_rises == 1 && peer_events == 1, "usable after the host enables");

    // Long link down, then the host sets the function up again
    clear_tallies();
    link_up = 1'b0;
    ticks(20);
    check(down && !usable, "down while the link is down");
    link_up = 1'b1;
    ticks(8);
    check(!usable && peer_events == 2, $sformatf("%0d events for down and up", peer_events));
    host_config(1, 0, 0, 0, 0);
    ticks(4);
    check(usable && peer_events == 3, "usable after the link returns and the host enables");

    // Free function vector bits
    follow_function = 0;
    raw_bits = 6'b000001;
    ticks(4);
    check(!usable, "bus number missing");
    raw_bits = 6'b000011;
    ticks(3);
    check(usable, "both fields set");
    raw_bits = 6'b000010;
    ticks(3);
    check(!usable, "Bus Master Enable cleared");
    raw_bits = 6'b000011;
    ticks(3);

    // D3hot acts as Bus Master Enable clear, and the return to D0 raises the peer event
    clear_tallies();
    raw_d3hot = 1'b1;
    ticks(3);
    check(!usable && peer_events == 0, "D3hot makes the side not usable without a peer event");
    raw_d3hot = 1'b0;
    ticks(3);
    check(usable && usable_rises == 1 && peer_events == 1, "usable with a peer event back in D0");

    // Host puts the function in D3hot and back through its configuration space
    follow_function = 1;
    host_config(1, 0, 0, 0, 0);
    ticks(3);
    clear_tallies();
    set_power(1'b1);
    check(!usable && peer_events == 0, "host D3hot makes the side not usable");
    set_power(1'b0);
    check(usable && usable_rises == 1 && peer_events == 1, "host D0 makes the side usable again");
  endtask

  task automatic set_power(bit d3hot);
    host_d3hot = d3hot;
    host_power_write = 1'b1;
    tick();
    host_power_write = 1'b0;
    ticks(3);
  endtask

  // Random traffic on every input, the model checks every cycle
  int event_density = 8;
  int ready_density = 3;
  int access_density = 10;
  int link_density = 400;

  task automatic random_cycle();
    quiet();
    if ($urandom_range(0, event_density) == 0) begin
      for (int e = 0; e < 16; e++) evt[e] = ($urandom_range(0, 5) == 0);
      for (int r = 0; r < `MKB_REJ_N; r++) reject[r] = ($urandom_range(0, 5) == 0);
    end
    if ($urandom_range(0, 3) == 0) begin
      log_valid = 1'b1;
      if ($urandom_range(0, 1)) log_last_code = log_code;
      log_old = ($urandom_range(0, 5) == 0);
      log_last_old = ($urandom_range(0, 5) == 0);
    end
    if ($urandom_range(0, access_density) == 0) begin
      aer_valid = 1'b1;
      aer_write = $urandom_range(0, 1);
      aer_addr  = 4'($urandom_range(0, 11));
      if ($urandom_range(0, 1)) aer_wdata = '1;
      if ($urandom_range(0, 2) == 0) aer_wdata = 0;
    end
    msg_ready = ($urandom_range(0, ready_density) != 0);
    if ($urandom_range(0, link_density) == 0) link_up = !link_up;
    if (link_up && $urandom_range(0, 4 * link_density) == 0) hot_reset = 1'b1;
    else hot_reset = 1'b0;
    if ($urandom_range(0, 200) == 0) flush_busy = !flush_busy;
    host_write = ($urandom_range(0, 60) == 0);
    if (host_write) host_enable = ($urandom_range(0, 3) != 0);
    host_power_write = ($urandom_range(0, 90) == 0);
    if (host_power_write) host_d3hot = ($urandom_range(0, 2) == 0);
    if ($urandom_range(0, 50) == 0) begin
      host_serr = $urandom_range(0, 1);
      host_cor = $urandom_range(0, 1);
      host_nf = $urandom_range(0, 1);
      host_fatal = $urandom_range(0, 1);
      host_ur = $urandom_range(0, 1);
      raw_bits = 7'($urandom);
      raw_d3hot = ($urandom_range(0, 3) == 0);
    end
    if ($urandom_range(0, 300) == 0) follow_function = !follow_function;
    tick();
  endtask

  task automatic test_random(int count);
    $display("tb_mkb_err: %0d random cycles", count);
    for (int i = 0; i < count; i++) begin
      if (i % 5000 == 0) begin
        event_density  = $urandom_range(0, 12);
        ready_density  = $urandom_range(0, 4);
        access_density = $urandom_range(2, 20);
        link_density   = $urandom_range(100, 1000);
        commit_length  = $urandom_range(0, 20);
        if (i % 10000 == 0) program_aer($urandom, $urandom, $urandom);
        $display("tb_mkb_err: random cycle %0d, %0d checks so far", i, passed + failed);
      end
      random_cycle();
    end
    quiet();
    host_power_write = 1'b0;
    link_up = 1'b1;
    hot_reset = 1'b0;
    flush_busy = 1'b0;
    msg_ready = 1'b1;
    ticks(10);
  endtask

  // One cycle of rst_n in mid-run with messages waiting
  task automatic test_short_reset();
    bit [31:0] data;
    $display("tb_mkb_err: one-cycle reset");
    follow_function = 0;
    set_enables(1, 1, 1, 1);
    program_aer(0, 32'h0000_8000, 0);
    msg_ready = 1'b0;
    pulse(one_event(4) | one_event(5) | one_event(8));
    ticks(3);
    check(msg_valid, "message waits before the reset");
    clear_tallies();
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    msg_ready = 1'b1;
    aer_read_reg(1, data);
    check(data == 0, "status cleared by rst_n");
    ticks(6);
    check(seen_codes.size() == 0, "reset drops waiting messages");
    aer_read_reg(3, data);
    check(data == 32'h0046_2030, "severity back to its reset value");
  endtask

  // A log entry offered during reset must not give its header to an error right after reset
  task automatic test_log_across_reset();
    bit [31:0] data;
    bit [127:0] header;
    $display("tb_mkb_err: log entry during reset, error in the first cycle after it");
    header = {$urandom, $urandom, $urandom, $urandom} | 128'd1;
    quiet();
    rst_n = 1'b0;
    ticks(2);

    // Offer a malformed TLP's log entry in the last reset cycle
    log_valid = 1'b1;
    log_code = 4'(`MKB_EVT_RX_MALFORMED);
    log_hdr = header;
    log_last_code = 4'(`MKB_EVT_RX_MALFORMED);
    log_last_hdr = header;
    tick();
    rst_n = 1'b1;

    // Raise the error alone in the first cycle after reset
    pulse(one_event(`MKB_EVT_RX_MALFORMED));
    aer_read_reg(1, data);
    check(data == 32'h0004_0000, $sformatf("malformed status after reset, read %08h", data));
    aer_read_reg(6, data);
    check(data[4:0] == 5'd18, $sformatf("first error pointer %0d after reset", data[4:0]));
    for (int index = 7; index <= 10; index++) begin
      aer_read_reg(index, data);
      check(data == 0, $sformatf("header log DW %0d is %08h, taken from a reset cycle", index - 7,
                                 data));
    end
    aer_write_reg(1, 4'hf, 32'hffff_ffff);
    ticks(2);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_mkb_err: seed %0d", seed);
    model = new();
    test_reset();
    test_sources();
    test_first_error();
    test_error_event();
    test_advisory();
    test_merge();
    test_down();
    test_down_commit();
    test_down_after_up();
    test_side_state();
    test_random(60000);
    test_short_reset();
    test_log_across_reset();
    test_random(20000);
    commit_length = 0;
    ticks(5);

    // Coverage of the random and directed runs
    $display("tb_mkb_err: sent %0d fatal, %0d non-fatal, %0d correctable, %0d merged, %0d dropped",
             sent_kinds[KIND_FATAL], sent_kinds[KIND_NONFATAL], sent_kinds[KIND_COR], merges,
             down_drops);
    check(
        sent_kinds[KIND_FATAL] > 20 && sent_kinds[KIND_NONFATAL] > 20 && sent_kinds[KIND_COR] > 20,
        "every message kind sent");
    check(merges > 20 && down_drops > 5, "merges and drops at down seen");
    check(system_errors > 20 && sends_without_serr > 20, $sformatf(
          "%0d Signaled System Error pulses and %0d uncorrectable messages without SERR# Enable",
          system_errors, sends_without_serr));
    check(cycle_checks > 90000, $sformatf("%0d cycles compared", cycle_checks));
    $display("tb_mkb_err: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_err: failures");
    $finish;
  end

endmodule
