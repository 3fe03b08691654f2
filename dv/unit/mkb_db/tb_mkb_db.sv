// Doorbell and MSI-X unit testbench

`include "mkb_defs.vh"

module tb_mkb_db;

  localparam int VECTORS = `MKB_MSIX_N;
  localparam int MAP_ENTRIES = VECTORS + 2;
  localparam int MAP_PEER = VECTORS;
  localparam int MAP_ERROR = VECTORS + 1;
  localparam longint WATCHDOG = 300000;
  localparam int MAX_ERRORS_SHOWN = 30;
  localparam int SIDE_A = 0;
  localparam int SIDE_B = 1;

  // BAR0 byte offsets
  localparam int DB_STATUS = 'h400;
  localparam int DB_MASK = 'h404;
  localparam int DB_PEER_SET = 'h408;
  localparam int SPAD = 'h500;
  localparam int PEER_SPAD = 'h540;
  localparam int VECTOR_MAP = 'h600;
  localparam int MSIX_TABLE = 'h2000;
  localparam int MSIX_PBA = 'h3000;

  // A fence this far behind the received count is refreshed
  localparam int FENCE_STALE = 'h4000;

  typedef logic [`MKB_FENCE_W-1:0] fence_t;

  // One function's state as the rules define it
  typedef struct {
    bit [31:0]                 status;
    bit [31:0]                 mask;
    bit [15:0][31:0]           spad;
    bit [MAP_ENTRIES-1:0][4:0] map;
    bit [VECTORS-1:0][31:0]    addr_low;
    bit [VECTORS-1:0][31:0]    addr_high;
    bit [VECTORS-1:0][31:0]    data;
    bit [VECTORS-1:0]          vector_mask;
    bit [VECTORS-1:0]          pending;
    bit [VECTORS-1:0]          doorbell;
    int                        last_sent;
    fence_t                    fence;
    bit [31:0]                 ring;
    bit                        peer_raise;
    bit                        error_raise;
    bit                        out_valid;
    bit [63:0]                 out_addr;
    bit [31:0]                 out_data;
    bit                        out_fenced;
    fence_t                    out_fence;
    int                        out_vector;
    bit [63:0]                 rdata;
  } function_t;

  typedef struct {
    bit        write;
    bit        func;
    int        offset;
    bit        qw;
    bit [7:0]  be;
    bit [63:0] value;
  } access_t;

  typedef struct {
    bit [63:0] addr;
    bit [31:0] data;
    bit        fenced;
    fence_t    fence;
  } message_t;

  // Ports
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic   [            1:0] down = 2'b00;
  logic   [`MKB_FCFG_W-1:0] fcfg                            [2];
  logic                     acc_valid = 1'b0;
  logic                     acc_write = 1'b0;
  logic                     acc_func = 1'b0;
  logic   [           11:0] acc_addr = '0;
  logic   [            7:0] acc_be = '0;
  logic                     acc_qw = 1'b0;
  logic   [           63:0] acc_wdata = '0;
  wire    [           63:0] rdata                           [2];
  fence_t                   posted_cnt                      [2];
  logic   [            1:0] peer_event = 2'b00;
  logic   [            1:0] error_event = 2'b00;
  logic   [            1:0] msi_ready = 2'b11;
  logic   [            1:0] ready_hold = 2'b11;
  wire    [            1:0] msi_valid;
  wire    [           63:0] msi_addr                        [2];
  wire    [           31:0] msi_data                        [2];
  wire    [            1:0] msi_fenced;
  fence_t                   msi_fence                       [2];
  logic   [            4:0] msi_vector                      [2];
  logic   [            1:0] return_valid = 2'b00;
  logic   [            4:0] return_vector                   [2];
  logic   [            1:0] return_fenced = 2'b00;
  wire    [           63:0] bus_rdata = rdata[0] | rdata[1];

  always #5 clk = ~clk;

  for (genvar side = 0; side < 2; side++) begin : g_side
    wire [`MKB_FENCE_W-1:0] fence_out;
    wire [4:0] vector_out;
    assign msi_fence[side]  = fence_out;
    assign msi_vector[side] = vector_out;
    mkb_db #(
        .SIDE(side)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .down(down[side]),
        .fcfg(fcfg[side]),
        .s_acc_valid(acc_valid),
        .s_acc_write(acc_write),
        .s_acc_func(acc_func),
        .s_acc_addr(acc_addr),
        .s_acc_be(acc_be),
        .s_acc_qw(acc_qw),
        .s_acc_wdata(acc_wdata),
        .m_acc_rdata(rdata[side]),
        .peer_posted_cnt(posted_cnt[side]),
        .peer_event(peer_event[side]),
        .error_event(error_event[side]),
        .m_msi_valid(msi_valid[side]),
        .m_msi_ready(msi_ready[side]),
        .m_msi_addr(msi_addr[side]),
        .m_msi_data(msi_data[side]),
        .m_msi_fenced(msi_fenced[side]),
        .m_msi_fence(fence_out),
        .m_msi_vector(vector_out),
        .s_msi_return_valid(return_valid[side]),
        .s_msi_return_vector(return_vector[side]),
        .s_msi_return_fenced(return_fenced[side])
    );
  end

  // Test state
  function_t model[2];
  bit model_live = 1'b0;
  message_t seen[2][$];
  access_t bus_queue[$];
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int ready_pct = 100;
  bit random_ready = 1'b0;

  // Coverage of the random phase
  int sent_count[2];
  int fenced_count[2];
  int merged_count;
  int pending_set_count;
  int pending_sent_count;
  int dropped_count;
  int unmask_raise_count;
  int qw_count;
  int stall_count;
  int down_hold_count;
  int return_count;
  int return_held_count;
  int return_dropped_count;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= MAX_ERRORS_SHOWN) $display("[%0d] FAIL %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_db: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endtask

  // Reference model
  function automatic function_t reset_function();
    function_t state;
    state = '{default: 0};
    for (int entry = 0; entry < MAP_ENTRIES; entry++) state.map[entry] = 5'(entry % VECTORS);
    state.vector_mask = '1;
    state.last_sent   = VECTORS - 1;
    state.out_vector  = -1;
    return state;
  endfunction

  function automatic bit [31:0] bytes_of(input bit [3:0] be);
    for (int k = 0; k < 4; k++) bytes_of[8*k+:8] = {8{be[k]}};
  endfunction

  function automatic bit [VECTORS-1:0] sendable(input int side, input function_t state);
    bit open;
    open = fcfg[side][`MKB_FC_MSIX_EN] && !fcfg[side][`MKB_FC_MSIX_MASK] && fcfg[side][`MKB_FC_BME] &&
        !fcfg[side][`MKB_FC_D3HOT];
    return open ? ~state.vector_mask : '0;
  endfunction

  // Register value at one byte offset, 0 where the side does not own it
  function automatic bit [31:0] read_register(input int side, input function_t state,
                                              input bit func, input int offset);
    if (func != side[0]) begin
      if (offset >= PEER_SPAD && offset < PEER_SPAD + 64) return state.spad[(offset-PEER_SPAD)/4];
      return 0;
    end
    if (offset == DB_STATUS) return state.status;
    if (offset == DB_MASK) return state.mask;
    if (offset >= SPAD && offset < SPAD + 64) return state.spad[(offset-SPAD)/4];
    if (offset >= VECTOR_MAP && offset < VECTOR_MAP + 4 * MAP_ENTRIES)
      return 32'(state.map[(offset-VECTOR_MAP)/4]);
    if (offset >= MSIX_TABLE && offset < MSIX_TABLE + 16 * VECTORS) begin
      int entry = (offset - MSIX_TABLE) / 16;
      case ((offset / 4) % 4)
        0: return state.addr_low[entry];
        1: return state.addr_high[entry];
        2: return state.data[entry];
        default: return 32'(state.vector_mask[entry]);
      endcase
    end
    if (offset == MSIX_PBA) return state.pending & ~sendable(side, state);
    return 0;
  endfunction

  // Apply one DW of a write, in address order within a QW
  function automatic void write_register(input int side, inout function_t state, input bit func,
                                         input int offset, input bit [3:0] be,
                                         input bit [31:0] value);
    bit [31:0] bits;
    bits = bytes_of(be);
    if (func != side[0]) begin
      if (offset == DB_PEER_SET) begin
        state.ring |= value & bits & ~state.mask;
        state.status |= value & bits;
        state.fence = posted_cnt[side];
      end
      if (offset >= PEER_SPAD && offset < PEER_SPAD + 64)
        state.spad[(offset-PEER_SPAD)/4] = (state.spad[(offset-PEER_SPAD)/4] & ~bits) | (value & bits);
      return;
    end
    if (offset == DB_STATUS) state.status &= ~(value & bits);
    if (offset == DB_MASK) begin
      bit [31:0] new_mask;
      new_mask = (state.mask & ~bits) | (value & bits);
      state.ring |= state.mask & ~new_mask & state.status;
      if ((state.mask & ~new_mask & state.status) != 0) unmask_raise_count++;
      state.mask = new_mask;
    end
    if (offset >= SPAD && offset < SPAD + 64)
      state.spad[(offset-SPAD)/4] = (state.spad[(offset-SPAD)/4] & ~bits) | (value & bits);
    if (offset >= VECTOR_MAP && offset < VECTOR_MAP + 4 * MAP_ENTRIES && be[0])
      state.map[(offset-VECTOR_MAP)/4] = value[4:0];
    if (offset >= MSIX_TABLE && offset < MSIX_TABLE + 16 * VECTORS) begin
      int entry = (offset - MSIX_TABLE) / 16;
      case ((offset / 4) % 4)
        0: state.addr_low[entry] = (state.addr_low[entry] & ~bits) | (value & bits & ~32'd3);
        1: state.addr_high[entry] = (state.addr_high[entry] & ~bits) | (value & bits);
        2: state.data[entry] = (state.data[entry] & ~bits) | (value & bits);
        default: if (be[0]) state.vector_mask[entry] = value[0];
      endcase
    end
  endfunction

  // Advance one function by the cycle that just ended
  function automatic function_t step_function(input int side, input function_t now);
    function_t next;
    bit [VECTORS-1:0] raised;
    bit [VECTORS-1:0] raised_doorbell;
    bit [VECTORS-1:0] request;
    bit [VECTORS-1:0] open_now;
    fence_t age;
    next = now;
    open_now = sendable(side, now);

    // Vectors raised by last cycle's doorbells and events
    raised_doorbell = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++)
    if (now.ring[bit_index]) raised_doorbell[now.map[bit_index]] = 1'b1;
    raised = raised_doorbell;
    if (now.peer_raise) raised[now.map[MAP_PEER]] = 1'b1;
    if (now.error_raise) raised[now.map[MAP_ERROR]] = 1'b1;

    // Send the next sendable vector after the last one sent
    request = now.pending & sendable(side, now);
    if (!now.out_valid && msi_ready[side] && request != 0) begin
      int vector = -1;
      for (int step = 1; step <= VECTORS && vector < 0; step++)
      if (request[(now.last_sent+step)%VECTORS]) vector = (now.last_sent + step) % VECTORS;
      next.out_valid = 1'b1;
      next.out_vector = vector;
      next.out_addr = {now.addr_high[vector], now.addr_low[vector]};
      next.out_data = now.data[vector];
      next.out_fenced = now.doorbell[vector];
      next.out_fence = now.fence;
      next.pending[vector] = 1'b0;
      next.doorbell[vector] = 1'b0;
      next.last_sent = vector;
    end else if (msi_ready[side]) begin
      next.out_valid = 1'b0;
    end

    // Raised vectors wait, merge, or are dropped while MSI-X is disabled
    if (fcfg[side][`MKB_FC_MSIX_EN]) begin
      if ((raised & now.pending) != 0) merged_count++;
      if ((raised & ~sendable(side, now)) != 0) pending_set_count++;
      next.pending |= raised;
      next.doorbell |= raised_doorbell;
    end else if (raised != 0) begin
      dropped_count++;
    end

    // A write handed back by the posted queue is raised again at once
    if (return_valid[side] && fcfg[side][`MKB_FC_MSIX_EN]) begin
      next.pending[return_vector[side]] = 1'b1;
      if (return_fenced[side]) next.doorbell[return_vector[side]] = 1'b1;
      if (!down[side]) return_count++;
      if (!down[side] && !open_now[return_vector[side]]) return_held_count++;
    end else if (return_valid[side] && !down[side]) begin
      return_dropped_count++;
    end
    next.ring = '0;
    next.peer_raise = peer_event[side];
    next.error_raise = error_event[side];

    // Keep the doorbell fence within reach of the count
    age = posted_cnt[side] - now.fence;
    if (int'(age) >= FENCE_STALE) next.fence = posted_cnt[side];

    // Register access on the shared bus
    next.rdata = '0;
    if (acc_valid) begin
      int offset = int'(acc_addr) * 4;
      if (!acc_write) begin
        if (acc_qw) begin
          next.rdata = {
            read_register(side, now, acc_func, offset + 4),
            read_register(side, now, acc_func, offset)
          };
        end else begin
          next.rdata = {32'd0, read_register(side, now, acc_func, offset)};
        end
      end else if (!down[side]) begin
        write_register(side, next, acc_func, offset, acc_be[3:0], acc_wdata[31:0]);
        if (acc_qw) write_register(side, next, acc_func, offset + 4, acc_be[7:4], acc_wdata[63:32]);
      end
    end

    // The function's reset clears everything but the read response
    if (down[side]) begin
      bit [63:0] response = next.rdata;
      next = reset_function();
      next.rdata = response;
    end
    return next;
  endfunction

  // Compare the design with the model every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_mkb_db: watchdog tripped at cycle %0d", cycle);
      $display("tb_mkb_db: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_mkb_db: watchdog");
    end
    if (!rst_n) begin
      model[0]   = reset_function();
      model[1]   = reset_function();
      model_live = 1'b1;
    end else if (model_live) begin
      for (int side = 0; side < 2; side++) begin
        function_t now;
        now = model[side];
        check(rdata[side] === now.rdata, $sformatf(
              "side %0d read data %h, expected %h", side, rdata[side], now.rdata));
        check(msi_valid[side] === now.out_valid, $sformatf(
              "side %0d MSI-X valid %b, expected %b", side, msi_valid[side], now.out_valid));
        if (now.out_valid && msi_valid[side]) begin
          check(
              msi_addr[side] === now.out_addr && msi_data[side] === now.out_data &&
                msi_fenced[side] === now.out_fenced,
              $sformatf(
              "side %0d MSI-X write %h/%h fenced %b, expected vector %0d %h/%h fenced %b",
              side,
              msi_addr[side],
              msi_data[side],
              msi_fenced[side],
              now.out_vector,
              now.out_addr,
              now.out_data,
              now.out_fenced
              ));
          check(msi_vector[side] === 5'(now.out_vector), $sformatf(
                "side %0d MSI-X vector %0d, expected %0d", side, msi_vector[side], now.out_vector));
          if (now.out_fenced)
            check(msi_fence[side] === now.out_fence, $sformatf(
                  "side %0d fence %h, expected %h", side, msi_fence[side], now.out_fence));
          if (msi_ready[side]) begin
            sent_count[side]++;
            if (now.out_fenced) fenced_count[side]++;
          end else begin
            stall_count++;
          end
        end
        if (down[side] && (now.out_valid || now.pending != 0)) down_hold_count++;
        model[side] = step_function(side, now);
      end
      if (acc_valid && acc_qw) qw_count++;
    end
  end

  // Log every write that leaves, for the directed cases
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (rst_n && msi_valid[side] && msi_ready[side]) begin
        seen[side].push_back('{msi_addr[side], msi_data[side], msi_fenced[side], msi_fence[side]});
      end
    end
  end

  // Random backpressure when enabled, else the level the case holds
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      msi_ready[side] <= random_ready ? ($urandom_range(99) < ready_pct) : ready_hold[side];
    end
  end

  // Drive queued accesses one per cycle, idle with random fields otherwise
  always @(posedge clk) begin
    if (bus_queue.size() > 0) begin
      access_t access;
      access = bus_queue.pop_front();
      acc_valid <= 1'b1;
      acc_write <= access.write;
      acc_func <= access.func;
      acc_addr <= 12'(access.offset / 4);
      acc_qw <= access.qw;
      acc_be <= access.be;
      acc_wdata <= access.value;
    end else begin
      acc_valid <= 1'b0;
      acc_write <= 1'($urandom_range(1));
      acc_func <= 1'($urandom_range(1));
      acc_addr <= 12'($urandom);
      acc_be <= 8'($urandom);
      acc_wdata <= {$urandom, $urandom};
    end
  end

  // Stimulus changes at the falling edge, so every task starts and ends there
  task automatic post(input bit write, input bit func, input int offset, input bit qw,
                      input bit [7:0] be, input bit [63:0] value);
    bus_queue.push_back('{write, func, offset, qw, be, value});
  endtask

  // Wait until every queued access has been sampled
  task automatic flush_bus();
    while (bus_queue.size() > 0) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic bus(input bit write, input bit func, input int offset, input bit qw,
                     input bit [7:0] be, input bit [63:0] value);
    post(write, func, offset, qw, be, value);
    flush_bus();
  endtask

  task automatic write_dw(input bit func, input int offset, input bit [31:0] value,
                          input bit [3:0] be = 4'hf);
    bus(1'b1, func, offset, 1'b0, {4'h0, be}, {$urandom, value});
  endtask

  task automatic write_qw(input bit func, input int offset, input bit [63:0] value,
                          input bit [7:0] be = 8'hff);
    bus(1'b1, func, offset, 1'b1, be, value);
  endtask

  task automatic read(input bit func, input int offset, input bit qw, output bit [63:0] value);
    bus(1'b0, func, offset, qw, 8'($urandom), {$urandom, $urandom});
    value = bus_rdata;
  endtask

  task automatic expect_read(input bit func, input int offset, input bit [31:0] expected,
                             input string what);
    bit [63:0] value;
    read(func, offset, 1'b0, value);
    check(value == {32'd0, expected}, $sformatf(
          "%s: function %0d offset %h read %h, expected %h", what, func, offset, value, expected));
  endtask

  task automatic expect_read_qw(input bit func, input int offset, input bit [63:0] expected,
                                input string what);
    bit [63:0] value;
    read(func, offset, 1'b1, value);
    check(value == expected, $sformatf(
          "%s: function %0d QW offset %h read %h, expected %h", what, func, offset, value, expected
          ));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_controls(input int side, input bit enable, input bit function_mask,
                              input bit bus_master);
    fcfg[side][`MKB_FC_MSIX_EN] = enable;
    fcfg[side][`MKB_FC_MSIX_MASK] = function_mask;
    fcfg[side][`MKB_FC_BME] = bus_master;
  endtask

  // Program one table entry of a function through its own BAR0
  task automatic program_vector(input int side, input int vector, input bit [63:0] address,
                                input bit [31:0] data, input bit masked);
    write_qw(side[0], MSIX_TABLE + 16 * vector, address);
    write_dw(side[0], MSIX_TABLE + 16 * vector + 8, data);
    write_dw(side[0], MSIX_TABLE + 16 * vector + 12, {31'd0, masked});
  endtask

  function automatic bit [63:0] vector_address(input int side, input int vector);
    return {32'(side * 16 + 1), 32'hfee0_0000 + 32'(vector * 64) + 32'(side) * 32'h1_0000};
  endfunction

  function automatic bit [31:0] vector_data(input int side, input int vector);
    return 32'h4d58_0000 | 32'(side << 8) | 32'(vector);
  endfunction

  task automatic expect_writes(input int side, input message_t expected[$], input string what);
    idle(12);
    check(seen[side].size() == expected.size(), $sformatf(
          "%s: side %0d sent %0d MSI-X writes, expected %0d",
          what,
          side,
          seen[side].size(),
          expected.size()
          ));
    foreach (expected[k]) begin
      if (k < seen[side].size()) begin
        check(
            seen[side][k].addr == expected[k].addr && seen[side][k].data == expected[k].data &&
              seen[side][k].fenced == expected[k].fenced &&
              (!expected[k].fenced || seen[side][k].fence == expected[k].fence),
            $sformatf(
            "%s: side %0d write %0d is %h/%h fenced %b at %h, expected %h/%h fenced %b at %h",
            what,
            side,
            k,
            seen[side][k].addr,
            seen[side][k].data,
            seen[side][k].fenced,
            seen[side][k].fence,
            expected[k].addr,
            expected[k].data,
            expected[k].fenced,
            expected[k].fence
            ));
      end
    end
    seen[side].delete();
  endtask

  function automatic message_t message(input int side, input int vector, input bit fenced,
                                       input fence_t fence = '0);
    return '{vector_address(side, vector), vector_data(side, vector), fenced, fence};
  endfunction

  // Both functions enabled, every vector programmed and unmasked, doorbells unmasked
  task automatic open_both();
    for (int side = 0; side < 2; side++) begin
      set_controls(side, 1'b1, 1'b0, 1'b1);
      fcfg[side][`MKB_FC_D3HOT] = 1'b0;
      for (int vector = 0; vector < VECTORS; vector++)
      program_vector(side, vector, vector_address(side, vector), vector_data(side, vector), 1'b0);
      write_dw(side[0], DB_MASK, 32'd0);
    end
    idle(4);
    seen[0].delete();
    seen[1].delete();
  endtask

  task automatic pulse_down(input int side, input int cycles);
    down[side] = 1'b1;
    idle(cycles);
    down[side] = 1'b0;
  endtask

  // Directed cases
  task automatic case_readback();
    bit [63:0] value;
    $display("tb_mkb_db: register read-back and reset values");
    for (int side = 0; side < 2; side++) begin
      expect_read(side[0], DB_STATUS, 32'd0, "status reset");
      expect_read(side[0], DB_MASK, 32'd0, "mask reset");
      expect_read(side[0], VECTOR_MAP + 4 * 5, 32'd5, "map 5 reset");
      expect_read(side[0], VECTOR_MAP + 4 * MAP_PEER, 32'd0, "peer map reset");
      expect_read(side[0], VECTOR_MAP + 4 * MAP_ERROR, 32'd1, "error map reset");
      expect_read(side[0], MSIX_TABLE + 16 * 7 + 12, 32'd1, "vector control reset");
      expect_read(side[0], MSIX_PBA, 32'd0, "PBA reset");
    end

    // Scratchpads as seen by both functions
    write_dw(1'b0, SPAD + 4 * 3, 32'h1111_aaaa);
    write_dw(1'b1, SPAD + 4 * 3, 32'h2222_bbbb);
    write_dw(1'b0, PEER_SPAD + 4 * 9, 32'h3333_cccc);
    write_dw(1'b1, PEER_SPAD + 4 * 15, 32'h4444_dddd);
    expect_read(1'b0, SPAD + 4 * 3, 32'h1111_aaaa, "own scratchpad A");
    expect_read(1'b1, PEER_SPAD + 4 * 3, 32'h1111_aaaa, "peer view of A's scratchpad");
    expect_read(1'b1, SPAD + 4 * 3, 32'h2222_bbbb, "own scratchpad B");
    expect_read(1'b0, PEER_SPAD + 4 * 3, 32'h2222_bbbb, "peer view of B's scratchpad");
    expect_read(1'b1, SPAD + 4 * 9, 32'h3333_cccc, "A wrote B's scratchpad");
    expect_read(1'b0, SPAD + 4 * 15, 32'h4444_dddd, "B wrote A's scratchpad");
    write_dw(1'b1, PEER_SPAD + 4 * 15, 32'h5566_7788, 4'b0101);
    expect_read(1'b0, SPAD + 4 * 15, 32'h4466_dd88, "byte enables on a peer scratchpad");

    // Write-only and reserved offsets
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0100);
    expect_read(1'b0, DB_PEER_SET, 32'd0, "DB_PEER_SET reads 0");
    expect_read(1'b1, DB_STATUS, 32'h0000_0100, "A's DB_PEER_SET sets B's status");
    expect_read(1'b0, DB_STATUS, 32'd0, "A's own status untouched");
    write_dw(1'b1, DB_STATUS, 32'h0000_0100);
    expect_read(1'b1, DB_STATUS, 32'd0, "status cleared");
    write_dw(1'b0, 'h40c, 32'hffff_ffff);
    expect_read(1'b0, 'h40c, 32'd0, "reserved 40Ch");
    write_dw(1'b0, VECTOR_MAP + 4 * MAP_ENTRIES, 32'hffff_ffff);
    expect_read(1'b0, VECTOR_MAP + 4 * MAP_ENTRIES, 32'd0, "past the vector map");
    write_dw(1'b0, VECTOR_MAP + 4 * 2, 32'hffff_ffe9);
    expect_read(1'b0, VECTOR_MAP + 4 * 2, 32'h0000_0009, "map keeps bits 4:0");
    write_dw(1'b0, VECTOR_MAP + 4 * 4, 32'hffff_ff0a, 4'b1110);
    expect_read(1'b0, VECTOR_MAP + 4 * 4, 32'd4, "map byte 0 not enabled");
    write_dw(1'b0, MSIX_TABLE + 16 * 2, 32'hfee0_1237);
    expect_read(1'b0, MSIX_TABLE + 16 * 2, 32'hfee0_1234, "address low bits 1:0 read 0");
    write_dw(1'b0, MSIX_TABLE + 16 * 2 + 12, 32'hffff_fffe);
    expect_read(1'b0, MSIX_TABLE + 16 * 2 + 12, 32'd0, "vector control keeps bit 0");
    write_dw(1'b0, MSIX_PBA, 32'hffff_ffff);
    expect_read(1'b0, MSIX_PBA, 32'd0, "PBA is read only");
    expect_read(1'b0, MSIX_PBA + 4, 32'd0, "upper PBA DW");
    write_dw(1'b0, MSIX_TABLE + 16 * VECTORS, 32'hffff_ffff);
    expect_read(1'b0, MSIX_TABLE + 16 * VECTORS, 32'd0, "past the table");
    write_dw(1'b0, SPAD + 4 * 20, 32'h1234_5678);
    expect_read(1'b1, SPAD + 4 * 4, 32'h1234_5678, "SPAD 20 of A is B's SPAD 4");
    expect_read(1'b0, SPAD + 4 * 4, 32'd0, "A's SPAD 4 untouched");
    expect_read(1'b1, VECTOR_MAP + 4 * 2, 32'd2, "B's map entry not written by A");
    expect_read(1'b1, MSIX_TABLE + 16 * 2, 32'd0, "B's table not written by A");
  endtask

  task automatic case_qw();
    $display("tb_mkb_db: QW accesses");
    write_qw(1'b0, MSIX_TABLE + 16 * 6, 64'h0000_00a5_1234_567b);
    expect_read_qw(1'b0, MSIX_TABLE + 16 * 6, 64'h0000_00a5_1234_5678, "QW address");
    expect_read(1'b0, MSIX_TABLE + 16 * 6 + 4, 32'h0000_00a5, "high DW of the QW");
    write_qw(1'b0, MSIX_TABLE + 16 * 6 + 8, 64'h0000_0000_dead_beef);
    expect_read_qw(1'b0, MSIX_TABLE + 16 * 6 + 8, 64'h0000_0000_dead_beef, "QW data and control");
    write_qw(1'b1, SPAD + 8, 64'hcccc_dddd_aaaa_bbbb, 8'h3c);
    expect_read_qw(1'b1, SPAD + 8, 64'h2222_dddd_aaaa_0000, "QW byte enables");
    expect_read_qw(1'b0, PEER_SPAD + 8, 64'h2222_dddd_aaaa_0000, "QW peer view");
    write_qw(1'b0, PEER_SPAD + 8, 64'h0102_0304_0506_0708);
    expect_read(1'b1, SPAD + 12, 32'h0102_0304, "QW peer write, high DW");
    write_qw(1'b1, DB_PEER_SET, 64'hffff_ffff_0000_0a00);
    expect_read_qw(1'b0, DB_STATUS, 64'h0000_0000_0000_0a00, "QW status and mask");
    write_qw(1'b0, DB_STATUS, 64'h0000_f000_0000_0200);
    expect_read_qw(1'b0, DB_STATUS, 64'h0000_f000_0000_0800, "QW W1C and mask write");
    expect_read_qw(1'b1, DB_PEER_SET, 64'd0, "QW of DB_PEER_SET reads 0");
    expect_read_qw(1'b0, MSIX_PBA, 64'd0, "QW PBA");
    write_dw(1'b0, DB_STATUS, 32'hffff_ffff);
    write_dw(1'b0, DB_MASK, 32'd0);
  endtask

  task automatic case_w1c();
    $display("tb_mkb_db: write 1 to clear and consecutive set and clear");
    post(1'b1, 1'b1, DB_PEER_SET, 1'b0, 8'h0f, 64'h00ff_00f0);
    post(1'b1, 1'b0, DB_STATUS, 1'b0, 8'h0f, 64'h0001_0030);
    flush_bus();
    expect_read(1'b0, DB_STATUS, 32'h00fe_00c0, "set then clear in consecutive accesses");
    post(1'b1, 1'b0, DB_STATUS, 1'b0, 8'h0f, 64'h0000_00c0);
    post(1'b1, 1'b1, DB_PEER_SET, 1'b0, 8'h0f, 64'h0000_0080);
    flush_bus();
    expect_read(1'b0, DB_STATUS, 32'h00fe_0080, "clear then set in consecutive accesses");
    write_dw(1'b0, DB_STATUS, 32'hffff_ffff, 4'b0100);
    expect_read(1'b0, DB_STATUS, 32'h0000_0080, "W1C with one byte enabled");
    write_dw(1'b1, DB_PEER_SET, 32'hff00_0000, 4'b0111);
    expect_read(1'b0, DB_STATUS, 32'h0000_0080, "DB_PEER_SET byte enables");
    write_dw(1'b0, DB_STATUS, 32'h0000_0000);
    expect_read(1'b0, DB_STATUS, 32'h0000_0080, "writing 0 clears nothing");
    write_dw(1'b0, DB_STATUS, 32'h0000_0080);
    expect_read(1'b0, DB_STATUS, 32'd0, "all clear");
  endtask

  task automatic case_doorbell();
    message_t expected[$];
    $display("tb_mkb_db: doorbell to MSI-X write");
    open_both();
    posted_cnt[0] = 16'h1234;
    write_dw(1'b0, VECTOR_MAP + 4 * 3, 32'd17);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0008);
    posted_cnt[0] = 16'h1240;
    expected = '{message(SIDE_A, 17, 1'b1, 16'h1234)};
    expect_writes(SIDE_A, expected, "one doorbell");
    expected = '{};
    expect_writes(SIDE_B, expected, "nothing on the ringing side");

    // Masked doorbell bits raise nothing until unmasked
    write_dw(1'b0, DB_MASK, 32'h0000_0030);
    posted_cnt[0] = 16'h2000;
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0030);
    posted_cnt[0] = 16'h2010;
    expected = '{};
    expect_writes(SIDE_A, expected, "masked doorbells");
    write_dw(1'b0, DB_MASK, 32'h0000_0010);
    expected = '{message(SIDE_A, 5, 1'b1, 16'h2000)};
    expect_writes(SIDE_A, expected, "unmask bit 5 while set");
    write_dw(1'b0, DB_STATUS, 32'h0000_0010);
    write_dw(1'b0, DB_MASK, 32'h0000_0000);
    expected = '{};
    expect_writes(SIDE_A, expected, "unmask a cleared bit");
    write_dw(1'b0, DB_STATUS, 32'hffff_ffff);

    // Two bits in one write reach two vectors, lower vector first
    posted_cnt[1] = 16'h7777;
    write_dw(1'b1, VECTOR_MAP + 4 * 30, 32'd2);
    write_dw(1'b0, DB_PEER_SET, 32'h4000_0002);
    expected = '{message(SIDE_B, 1, 1'b1, 16'h7777), message(SIDE_B, 2, 1'b1, 16'h7777)};
    expect_writes(SIDE_B, expected, "two bits, two vectors");

    // Two bits on one vector give one write
    write_dw(1'b1, VECTOR_MAP + 4 * 9, 32'd2);
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0204);
    expected = '{message(SIDE_B, 2, 1'b1, 16'h7777)};
    expect_writes(SIDE_B, expected, "two bits, one vector");
    write_dw(1'b1, DB_STATUS, 32'hffff_ffff);
    write_dw(1'b1, VECTOR_MAP + 4 * 30, 32'd30);
    write_dw(1'b1, VECTOR_MAP + 4 * 9, 32'd9);

    // A ring of an already set bit raises its vector again
    post(1'b1, 1'b1, DB_PEER_SET, 1'b0, 8'h0f, 64'h0000_0001);
    post(1'b1, 1'b1, DB_PEER_SET, 1'b0, 8'h0f, 64'h0000_0001);
    flush_bus();
    expected = '{message(SIDE_A, 0, 1'b1, 16'h2010), message(SIDE_A, 0, 1'b1, 16'h2010)};
    expect_writes(SIDE_A, expected, "ring a set bit again");
    write_dw(1'b0, DB_STATUS, 32'hffff_ffff);
    posted_cnt[0] = 16'h0000;
    posted_cnt[1] = 16'h0000;
  endtask

  task automatic case_pending();
    message_t expected[$];
    $display("tb_mkb_db: masked vector, Function Mask and Bus Master Enable");
    open_both();
    write_dw(1'b0, MSIX_TABLE + 16 * 9 + 12, 32'd1);
    write_dw(1'b0, VECTOR_MAP + 4 * 6, 32'd9);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0040);
    idle(4);
    expect_read(1'b0, MSIX_PBA, 32'h0000_0200, "masked vector pending");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing while masked");
    write_dw(1'b0, MSIX_TABLE + 16 * 9 + 12, 32'd0);
    expected = '{message(SIDE_A, 9, 1'b1, 16'h0000)};
    expect_writes(SIDE_A, expected, "sent on unmask");
    expect_read(1'b0, MSIX_PBA, 32'd0, "pending bit cleared");

    // Function Mask holds every vector
    set_controls(SIDE_A, 1'b1, 1'b1, 1'b1);
    peer_event[0] = 1'b1;
    @(negedge clk);
    peer_event[0] = 1'b0;
    write_dw(1'b0, VECTOR_MAP + 4 * 1, 32'd3);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0002);
    idle(4);
    expect_read(1'b0, MSIX_PBA, 32'h0000_0009, "Function Mask pends vectors 0 and 3");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing while the function is masked");
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b1);
    expected = '{message(SIDE_A, 0, 1'b0), message(SIDE_A, 3, 1'b1, 16'h0000)};
    expect_writes(SIDE_A, expected, "sent when the function mask clears");
    expect_read(1'b0, MSIX_PBA, 32'd0, "pending bits cleared");

    // Bus Master Enable clear holds every vector
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b0);
    error_event[0] = 1'b1;
    @(negedge clk);
    error_event[0] = 1'b0;
    idle(4);
    expect_read(1'b0, MSIX_PBA, 32'h0000_0002, "BME clear pends the error vector");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing while BME is clear");
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b1);
    expected = '{message(SIDE_A, 1, 1'b0)};
    expect_writes(SIDE_A, expected, "sent when BME is set");

    // D3hot holds every vector as Bus Master Enable clear does
    fcfg[SIDE_A][`MKB_FC_D3HOT] = 1'b1;
    error_event[0] = 1'b1;
    @(negedge clk);
    error_event[0] = 1'b0;
    idle(4);
    expect_read(1'b0, MSIX_PBA, 32'h0000_0002, "D3hot pends the error vector");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing while the function is in D3hot");
    fcfg[SIDE_A][`MKB_FC_D3HOT] = 1'b0;
    expected = '{message(SIDE_A, 1, 1'b0)};
    expect_writes(SIDE_A, expected, "sent when the function returns to D0");

    // MSI-X Enable clear drops raises and keeps pending bits
    write_dw(1'b0, MSIX_TABLE + 16 * 9 + 12, 32'd1);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0040);
    idle(4);
    set_controls(SIDE_A, 1'b0, 1'b0, 1'b1);
    write_dw(1'b0, MSIX_TABLE + 16 * 9 + 12, 32'd0);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0004);
    peer_event[0] = 1'b1;
    @(negedge clk);
    peer_event[0] = 1'b0;
    idle(4);
    expect_read(1'b0, MSIX_PBA, 32'h0000_0200, "pending bit kept while disabled");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing while MSI-X is disabled");
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b1);
    expected = '{message(SIDE_A, 9, 1'b1, 16'h0000)};
    expect_writes(SIDE_A, expected, "only the pending vector after enable");
    write_dw(1'b1, DB_STATUS, 32'hffff_ffff);
    write_dw(1'b0, DB_STATUS, 32'hffff_ffff);
  endtask

  task automatic case_merge_and_fence();
    message_t expected[$];
    $display("tb_mkb_db: merged raises and fences under backpressure");
    open_both();
    ready_hold[1] = 1'b0;
    posted_cnt[1] = 16'h0100;
    write_dw(1'b1, VECTOR_MAP + 4 * 0, 32'd4);
    write_dw(1'b1, VECTOR_MAP + 4 * 1, 32'd4);
    write_dw(1'b1, VECTOR_MAP + 4 * MAP_PEER, 32'd4);
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0001);
    posted_cnt[1] = 16'h0120;
    idle(6);
    check(!msi_valid[1], "nothing offered while the editor is busy");
    posted_cnt[1] = 16'h0130;
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0002);
    posted_cnt[1] = 16'h0140;
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0001);
    peer_event[1] = 1'b1;
    @(negedge clk);
    peer_event[1] = 1'b0;
    idle(6);
    check(!msi_valid[1], "raises held while the editor is busy");
    ready_hold[1] = 1'b1;
    expected = '{message(SIDE_B, 4, 1'b1, 16'h0140)};
    expect_writes(SIDE_B, expected, "raises merge into one write with the newest fence");

    // Event raises are not fenced, a doorbell merged with one is
    peer_event[1] = 1'b1;
    @(negedge clk);
    peer_event[1] = 1'b0;
    expected = '{message(SIDE_B, 4, 1'b0)};
    expect_writes(SIDE_B, expected, "peer event alone");

    // A doorbell fence left behind by many writes is refreshed
    write_dw(1'b1, MSIX_TABLE + 16 * 4 + 12, 32'd1);
    posted_cnt[1] = 16'h0200;
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0001);
    idle(3);
    posted_cnt[1] = 16'h3000;
    idle(3);
    posted_cnt[1] = 16'h5000;
    idle(3);
    write_dw(1'b1, MSIX_TABLE + 16 * 4 + 12, 32'd0);
    expected = '{message(SIDE_B, 4, 1'b1, 16'h5000)};
    expect_writes(SIDE_B, expected, "stale fence refreshed");

    // The refresh starts at exactly a quarter of the fence range
    write_dw(1'b1, MSIX_TABLE + 16 * 4 + 12, 32'd1);
    posted_cnt[1] = 16'h0300;
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0001);
    posted_cnt[1] = 16'h42ff;
    idle(3);
    write_dw(1'b1, MSIX_TABLE + 16 * 4 + 12, 32'd0);
    expected = '{message(SIDE_B, 4, 1'b1, 16'h0300)};
    expect_writes(SIDE_B, expected, "fence one short of stale kept");
    write_dw(1'b1, MSIX_TABLE + 16 * 4 + 12, 32'd1);
    write_dw(1'b0, DB_PEER_SET, 32'h0000_0001);
    posted_cnt[1] = 16'h82ff;
    idle(3);
    write_dw(1'b1, MSIX_TABLE + 16 * 4 + 12, 32'd0);
    expected = '{message(SIDE_B, 4, 1'b1, 16'h82ff)};
    expect_writes(SIDE_B, expected, "fence a quarter range behind refreshed");
    write_dw(1'b1, DB_STATUS, 32'hffff_ffff);
    posted_cnt[1] = 16'h0000;
  endtask

  task automatic case_events();
    message_t expected[$];
    $display("tb_mkb_db: peer and error events");
    open_both();
    write_dw(1'b0, VECTOR_MAP + 4 * MAP_PEER, 32'd11);
    write_dw(1'b0, VECTOR_MAP + 4 * MAP_ERROR, 32'd12);
    peer_event[0] = 1'b1;
    @(negedge clk);
    peer_event[0] = 1'b0;
    expected = '{message(SIDE_A, 11, 1'b0)};
    expect_writes(SIDE_A, expected, "peer event");
    error_event[0] = 1'b1;
    @(negedge clk);
    error_event[0] = 1'b0;
    expected = '{message(SIDE_A, 12, 1'b0)};
    expect_writes(SIDE_A, expected, "error event");
    write_dw(1'b0, VECTOR_MAP + 4 * MAP_ERROR, 32'd11);
    peer_event[0]  = 1'b1;
    error_event[0] = 1'b1;
    @(negedge clk);
    peer_event[0] = 1'b0;
    error_event[0] = 1'b0;
    expected = '{message(SIDE_A, 11, 1'b0)};
    expect_writes(SIDE_A, expected, "both events on one vector");
    expected = '{};
    expect_writes(SIDE_B, expected, "events stay on their side");
  endtask

  task automatic case_down();
    message_t expected[$];
    $display("tb_mkb_db: reset by down");
    open_both();
    write_dw(1'b0, SPAD, 32'h0bad_cafe);
    write_dw(1'b1, SPAD, 32'h600d_f00d);
    write_dw(1'b0, VECTOR_MAP + 4 * 8, 32'd20);
    write_dw(1'b0, DB_MASK, 32'h0f0f_0000);
    write_dw(1'b1, DB_PEER_SET, 32'h00ff_0000);
    write_dw(1'b0, MSIX_TABLE + 16 * 20 + 12, 32'd1);
    idle(8);
    seen[0].delete();
    ready_hold[0] = 1'b0;
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0001);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0100);
    idle(4);
    check(!msi_valid[0], "raised vectors wait while the editor is busy");
    pulse_down(SIDE_A, 1);
    check(!msi_valid[0], "waiting write dropped by down");
    ready_hold[0] = 1'b1;

    // Write in the first cycle after down, then check everything else reset
    write_dw(1'b0, SPAD + 4, 32'h1357_9bdf);
    expect_read(1'b0, SPAD + 4, 32'h1357_9bdf, "access in the first cycle after down");
    expect_read(1'b0, SPAD, 32'd0, "scratchpad reset");
    expect_read(1'b1, PEER_SPAD, 32'd0, "peer view of the reset scratchpad");
    expect_read(1'b0, PEER_SPAD, 32'h600d_f00d, "peer scratchpad survives");
    expect_read(1'b0, DB_STATUS, 32'd0, "status reset");
    expect_read(1'b0, DB_MASK, 32'd0, "mask reset");
    expect_read(1'b0, VECTOR_MAP + 4 * 8, 32'd8, "map reset");
    expect_read(1'b0, MSIX_TABLE + 16 * 20, 32'd0, "table address reset");
    expect_read(1'b0, MSIX_TABLE + 16 * 20 + 8, 32'd0, "table data reset");
    expect_read(1'b0, MSIX_TABLE + 16 * 20 + 12, 32'd1, "vector control reset");
    expect_read(1'b0, MSIX_PBA, 32'd0, "PBA reset");
    expect_read(1'b1, MSIX_TABLE + 16 * 20 + 8, vector_data(SIDE_B, 20), "B's table survives");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing after down");

    // Writes while down are ignored, from both functions
    down[0] = 1'b1;
    write_dw(1'b0, SPAD + 8, 32'hffff_ffff);
    write_dw(1'b1, PEER_SPAD + 8, 32'heeee_eeee);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0001);
    peer_event[0] = 1'b1;
    @(negedge clk);
    peer_event[0] = 1'b0;
    down[0] = 1'b0;
    expect_read(1'b0, SPAD + 8, 32'd0, "write while down ignored");
    expect_read(1'b0, DB_STATUS, 32'd0, "ring while down ignored");
    expect_writes(SIDE_A, expected, "no write from a ring while down");
  endtask

  // Hand back one write as the posted queue does
  task automatic hand_back(input int side, input int vector, input bit fenced);
    return_valid[side]  = 1'b1;
    return_vector[side] = 5'(vector);
    return_fenced[side] = fenced;
    @(negedge clk);
    return_valid[side] = 1'b0;
  endtask

  task automatic case_return();
    message_t expected[$];
    $display("tb_mkb_db: writes handed back by the posted queue");
    open_both();
    posted_cnt[0] = 16'h0500;
    write_dw(1'b0, VECTOR_MAP + 4 * 9, 32'd9);
    write_dw(1'b1, DB_PEER_SET, 32'h0000_0200);
    expected = '{message(SIDE_A, 9, 1'b1, 16'h0500)};
    expect_writes(SIDE_A, expected, "doorbell write before the side stops being usable");

    // Bus Master Enable clear: the write is discarded downstream and waits here
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b0);
    posted_cnt[0] = 16'h0520;
    hand_back(SIDE_A, 9, 1'b1);
    idle(4);
    expect_read(1'b0, MSIX_PBA, 32'h0000_0200, "handed-back vector pending while BME is clear");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing while BME is clear");
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b1);
    expected = '{message(SIDE_A, 9, 1'b1, 16'h0500)};
    expect_writes(SIDE_A, expected, "handed-back write sent fenced once BME is set");
    expect_read(1'b0, MSIX_PBA, 32'd0, "pending bit cleared when sent");

    // D3hot, and an unfenced write merged with a raise of its vector
    fcfg[SIDE_A][`MKB_FC_D3HOT] = 1'b1;
    hand_back(SIDE_A, 0, 1'b0);
    peer_event[0] = 1'b1;
    @(negedge clk);
    peer_event[0] = 1'b0;
    hand_back(SIDE_A, 30, 1'b0);
    idle(4);
    expect_read(1'b0, MSIX_PBA, 32'h4000_0001, "handed-back vectors pending in D3hot");
    expected = '{};
    expect_writes(SIDE_A, expected, "nothing in D3hot");
    fcfg[SIDE_A][`MKB_FC_D3HOT] = 1'b0;
    expected = '{message(SIDE_A, 30, 1'b0), message(SIDE_A, 0, 1'b0)};
    expect_writes(SIDE_A, expected, "handed-back writes sent on return to D0, after vector 9");

    // Handed back while the function is open: sent again at once
    hand_back(SIDE_B, 13, 1'b0);
    expected = '{message(SIDE_B, 13, 1'b0)};
    expect_writes(SIDE_B, expected, "handed-back write on an open function");
    expected = '{};
    expect_writes(SIDE_A, expected, "a hand-back stays on its side");

    // MSI-X Enable clear drops it, as it drops a raise
    set_controls(SIDE_A, 1'b0, 1'b0, 1'b0);
    hand_back(SIDE_A, 4, 1'b1);
    idle(2);
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b1);
    expected = '{};
    expect_writes(SIDE_A, expected, "hand-back dropped while MSI-X is disabled");

    // A down resets the function, so a hand-back during it is lost with the rest
    set_controls(SIDE_A, 1'b1, 1'b0, 1'b0);
    hand_back(SIDE_A, 7, 1'b0);
    down[0] = 1'b1;
    hand_back(SIDE_A, 8, 1'b1);
    down[0] = 1'b0;
    idle(2);
    expect_read(1'b0, MSIX_PBA, 32'd0, "nothing kept across a down");
    open_both();
    expected = '{};
    expect_writes(SIDE_A, expected, "no hand-back sent after a down");
  endtask

  // Random traffic against the model
  function automatic int random_offset(output bit own);
    int pick = $urandom_range(99);
    own = 1'b1;
    if (pick < 22) begin
      own = 1'b0;
      return DB_PEER_SET;
    end
    if (pick < 30) return DB_STATUS;
    if (pick < 38) return DB_MASK;
    if (pick < 46) return SPAD + 4 * $urandom_range(15);
    if (pick < 52) begin
      own = 1'b0;
      return PEER_SPAD + 4 * $urandom_range(15);
    end
    if (pick < 60) return VECTOR_MAP + 4 * $urandom_range(MAP_ENTRIES + 1);
    if (pick < 72) return MSIX_TABLE + 16 * $urandom_range(VECTORS - 1) + 12;
    if (pick < 80) return MSIX_TABLE + 4 * $urandom_range(4 * VECTORS);
    if (pick < 88) return MSIX_PBA + 4 * $urandom_range(2);
    if (pick < 94) return 'h400 + 4 * $urandom_range('h300);
    return 4 * $urandom_range(4095);
  endfunction

  task automatic random_phase(input int cycles, input int access_pct, input int event_pct,
                              input int control_pct, input int down_per_mille);
    for (int k = 0; k < cycles; k++) begin
      bit own;
      int side;
      int offset;
      bit func;
      bit qw;
      side = $urandom_range(1);
      offset = random_offset(own);
      func = own ? side[0] : !side[0];
      qw = ($urandom_range(5) == 0);
      if (qw) offset = offset & ~7;
      if ($urandom_range(99) < access_pct) begin
        bit write = ($urandom_range(99) < 75);
        bit [7:0] be = ($urandom_range(3) == 0) ? 8'($urandom) : 8'hff;
        bit [63:0] value = {$urandom, $urandom};
        if (offset >= MSIX_TABLE && offset < MSIX_TABLE + 16 * VECTORS && (offset & 12) == 12)
          value[0] = ($urandom_range(3) == 0);
        if (offset == DB_MASK || offset == DB_PEER_SET || offset == DB_STATUS)
          value = value & {$urandom, $urandom} & {$urandom, $urandom};
        post(write, func, offset, qw, be, value);
      end
      for (int index = 0; index < 2; index++) begin
        peer_event[index]  = ($urandom_range(999) < event_pct);
        error_event[index] = ($urandom_range(999) < event_pct);
        return_valid[index] = ($urandom_range(999) < event_pct);
        return_vector[index] = 5'($urandom);
        return_fenced[index] = 1'($urandom);
        if ($urandom_range(999) < control_pct) begin
          fcfg[index][`MKB_FC_MSIX_EN] = ($urandom_range(7) != 0);
          fcfg[index][`MKB_FC_MSIX_MASK] = ($urandom_range(3) == 0);
          fcfg[index][`MKB_FC_BME] = ($urandom_range(5) != 0);
          fcfg[index][`MKB_FC_D3HOT] = ($urandom_range(7) == 0);
        end
        if ($urandom_range(999) < control_pct) fcfg[index][14:0] <= 15'($urandom);
        posted_cnt[index] = posted_cnt[index] + fence_t'($urandom_range(2));
        if ($urandom_range(4999) == 0) posted_cnt[index] <= fence_t'($urandom);
        down[index] = ($urandom_range(999) < down_per_mille);
      end
      @(negedge clk);
    end
    peer_event = 2'b00;
    error_event = 2'b00;
    return_valid = 2'b00;
    down = 2'b00;
    @(negedge clk);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_mkb_db: seed %0d", seed);
    for (int side = 0; side < 2; side++) begin
      fcfg[side] = `MKB_FCFG_W'({12{$urandom}});
      fcfg[side][`MKB_FC_MSIX_EN] = 1'b0;
      fcfg[side][`MKB_FC_MSIX_MASK] = 1'b0;
      fcfg[side][`MKB_FC_BME] = 1'b0;
      fcfg[side][`MKB_FC_D3HOT] = 1'b0;
      posted_cnt[side] = '0;
      return_vector[side] = '0;
    end
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    case_readback();
    case_qw();
    case_w1c();
    case_doorbell();
    case_pending();
    case_merge_and_fence();
    case_events();
    case_down();
    case_return();

    // Random rounds with backpressure
    random_ready = 1'b1;
    for (int round = 0; round < 12; round++) begin
      int access_pct;
      int event_pct;
      int control_pct;
      int down_per_mille;
      access_pct = 30 + $urandom_range(70);
      event_pct = (round % 3 == 0) ? 0 : $urandom_range(40);
      control_pct = 2 + $urandom_range(20);
      down_per_mille = (round % 4 == 3) ? 2 : 0;
      ready_pct = (round % 4 == 0) ? 100 : 10 + $urandom_range(90);
      $display("tb_mkb_db: random round %0d, access %0d%%, ready %0d%%, events %0d per mille",
               round, access_pct, ready_pct, event_pct);
      if (round % 2 == 0) begin
        random_ready = 1'b0;
        ready_hold   = 2'b11;
        open_both();
        random_ready = 1'b1;
      end
      random_phase(3000, access_pct, event_pct, control_pct, down_per_mille);
    end

    // Reset in mid-traffic, then an access in the first cycle after it
    $display("tb_mkb_db: reset in mid-traffic");
    random_phase(500, 80, 20, 10, 0);
    rst_n = 1'b0;
    random_phase(3, 80, 20, 10, 0);
    rst_n = 1'b1;
    write_dw(1'b1, PEER_SPAD, 32'h2468_ace0);
    expect_read(1'b0, SPAD, 32'h2468_ace0, "access in the first cycle after reset");
    expect_read(1'b1, MSIX_TABLE + 12, 32'd1, "vector control after reset");
    random_phase(1000, 60, 20, 10, 0);
    random_ready = 1'b0;
    ready_hold   = 2'b11;
    idle(20);

    $display("tb_mkb_db: %0d/%0d writes on A/B (%0d/%0d fenced), %0d stalled cycles",
             sent_count[0], sent_count[1], fenced_count[0], fenced_count[1], stall_count);
    $display("tb_mkb_db: %0d merges, %0d raises pending, %0d dropped, %0d unmask raises, %0d QW",
             merged_count, pending_set_count, dropped_count, unmask_raise_count, qw_count);
    check(sent_count[0] > 200 && sent_count[1] > 200, "writes on both sides");
    check(fenced_count[0] > 50 && fenced_count[1] > 50, "fenced writes on both sides");
    check(merged_count > 20 && pending_set_count > 20 && dropped_count > 20,
          "merges, pending raises and drops seen");
    check(unmask_raise_count > 10 && qw_count > 100 && stall_count > 100,
          "unmask raises, QW accesses and stalls seen");
    check(down_hold_count > 0, "down while a write waits");
    $display("tb_mkb_db: %0d writes handed back, %0d of them held, %0d dropped while disabled",
             return_count, return_held_count, return_dropped_count);
    check(return_count > 50 && return_held_count > 20 && return_dropped_count > 5,
          "handed-back writes sent, held and dropped");
    $display("tb_mkb_db: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_mkb_db: failures");
    $finish;
  end

endmodule
