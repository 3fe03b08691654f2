// Markab-NTB posted buffer testbench

`timescale 1ns / 1ps
`include "mkb_defs.vh"

module tb_mkb_pbuf;

  localparam SLOTS = 64;
  localparam UNITS = 1024;
  localparam RING_DW = 4096;
  localparam PH_RES = 1;
  localparam PD_RES = 32;
  localparam PH_MIN = 1;
  localparam PD_MIN = 32;
  localparam PH_MAX = 63;
  localparam PD_MAX = 992;
  localparam END_DELAY = 3;
  localparam WATCHDOG = 400000;
  localparam NEVER = 32'h3fff_ffff;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT ports
  logic                           down;
  logic                           func_reset;
  logic                           s_pw_valid;
  logic [      `MKB_PB_DWP_W-1:0] s_pw_ptr;
  logic [                    5:0] s_pw_count;
  logic [        `MKB_DATA_W-1:0] s_pw_data;
  logic [                    1:0] s_pa_valid;
  logic [   2*`MKB_PB_SLOT_W-1:0] s_pa_slot;
  logic [   2*`MKB_PB_UNIT_W-1:0] s_pa_unit;
  logic [  2*`MKB_PB_UNITS_W-1:0] s_pa_units;
  logic [                    1:0] s_pe_valid;
  logic [   2*`MKB_PB_SLOT_W-1:0] s_pe_slot;
  logic [       2*`MKB_END_W-1:0] s_pe_status;
  logic [       `MKB_PB_SLOT_W:0] free_slots;
  logic [       `MKB_PB_UNIT_W:0] free_units;
  logic [       `MKB_PB_SLOT_W:0] room_slots;
  logic [       `MKB_PB_UNIT_W:0] room_units;
  logic [                    1:0] s_drop_valid;
  logic [                    1:0] s_drop_posted;
  logic [2*`MKB_DROP_UNITS_W-1:0] s_drop_units;
  logic                           s_pd_valid;
  logic [     `MKB_PB_SLOT_W-1:0] s_pd_slot;
  logic [          `MKB_PD_W-1:0] s_pd_desc;
  logic                           m_slot_valid;
  logic [     `MKB_PB_SLOT_W-1:0] m_slot_idx;
  logic [          `MKB_PD_W-1:0] m_slot_desc;
  logic [     `MKB_PB_UNIT_W-1:0] m_slot_unit;
  logic [         `MKB_END_W-1:0] m_slot_end;
  logic                           m_slot_pop;
  logic                           m_popped_old;
  logic                           s_disc_valid;
  logic [     `MKB_PB_SLOT_W-1:0] s_disc_slot;
  logic                           s_odisc_valid;
  logic [     `MKB_PB_SLOT_W-1:0] s_odisc_slot;
  logic                           s_rd_valid;
  logic                           s_rd_ready;
  logic [     `MKB_PB_LINE_W-1:0] s_rd_line;
  logic [                    4:0] s_rd_last_dw;
  logic [     `MKB_PB_SLOT_W-1:0] s_rd_slot;
  logic                           s_rd_hold;
  logic [                    1:0] s_rd_rotate;
  logic                           m_rd_valid;
  logic [        `MKB_DATA_W-1:0] m_rd_data;
  logic [                   15:0] m_rd_uncor;
  logic                           m_rd_bad;
  logic                           s_rel_valid;
  logic [     `MKB_PB_SLOT_W-1:0] s_rel_slot;
  logic [     `MKB_FC_HRET_W-1:0] m_fc_ph_ret;
  logic [     `MKB_FC_DRET_W-1:0] m_fc_pd_ret;
  logic [      `MKB_FC_HDR_W-1:0] m_fc_init_ph;
  logic [     `MKB_FC_DATA_W-1:0] m_fc_init_pd;
  logic                           m_fc_init_valid;
  logic [      `MKB_FC_HDR_W-1:0] m_fc_load_ph;
  logic [     `MKB_FC_DATA_W-1:0] m_fc_load_pd;
  logic                           m_hold;
  logic [         `MKB_EVT_N-1:0] m_evt;

  // Advertisement as the data link layer sees it
  // xlat registers init_valid and drops it for a cycle whenever the side goes down.
  logic                           down_q = 1'b1;
  logic                           port_init_valid = 1'b0;

  always @(posedge clk) begin
    down_q <= down;
    port_init_valid <= rst_n && m_fc_init_valid && !(down && !down_q);
  end

  mkb_pbuf dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .down           (down),
      .func_reset     (func_reset),
      .link_down      (down),
      .port_init_valid(port_init_valid),
      .s_pw_valid     (s_pw_valid),
      .s_pw_ptr       (s_pw_ptr),
      .s_pw_count     (s_pw_count),
      .s_pw_data      (s_pw_data),
      .s_pa_valid     (s_pa_valid),
      .s_pa_slot      (s_pa_slot),
      .s_pa_unit      (s_pa_unit),
      .s_pa_units     (s_pa_units),
      .s_pe_valid     (s_pe_valid),
      .s_pe_slot      (s_pe_slot),
      .s_pe_status    (s_pe_status),
      .free_slots     (free_slots),
      .free_units     (free_units),
      .room_slots     (room_slots),
      .room_units     (room_units),
      .s_drop_valid   (s_drop_valid),
      .s_drop_posted  (s_drop_posted),
      .s_drop_units   (s_drop_units),
      .s_pd_valid     (s_pd_valid),
      .s_pd_slot      (s_pd_slot),
      .s_pd_desc      (s_pd_desc),
      .m_slot_valid   (m_slot_valid),
      .m_slot_idx     (m_slot_idx),
      .m_slot_desc    (m_slot_desc),
      .m_slot_unit    (m_slot_unit),
      .m_slot_end     (m_slot_end),
      .m_slot_pop     (m_slot_pop),
      .m_popped_old   (m_popped_old),
      .s_disc_valid   (s_disc_valid),
      .s_disc_slot    (s_disc_slot),
      .s_odisc_valid  (s_odisc_valid),
      .s_odisc_slot   (s_odisc_slot),
      .s_rd_valid     (s_rd_valid),
      .s_rd_ready     (s_rd_ready),
      .s_rd_line      (s_rd_line),
      .s_rd_last_dw   (s_rd_last_dw),
      .s_rd_slot      (s_rd_slot),
      .s_rd_hold      (s_rd_hold),
      .s_rd_rotate    (s_rd_rotate),
      .m_rd_valid     (m_rd_valid),
      .m_rd_data      (m_rd_data),
      .m_rd_uncor     (m_rd_uncor),
      .m_rd_bad       (m_rd_bad),
      .s_rel_valid    (s_rel_valid),
      .s_rel_slot     (s_rel_slot),
      .m_fc_ph_ret    (m_fc_ph_ret),
      .m_fc_pd_ret    (m_fc_pd_ret),
      .m_fc_init_ph   (m_fc_init_ph),
      .m_fc_init_pd   (m_fc_init_pd),
      .m_fc_init_valid(m_fc_init_valid),
      .m_fc_load_ph   (m_fc_load_ph),
      .m_fc_load_pd   (m_fc_load_pd),
      .m_hold         (m_hold),
      .m_evt          (m_evt)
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
        $display("tb_mkb_pbuf: %0d passed, %0d failed", pass_count, fail_count);
        $finish;
      end
    end
  endtask

  // Random source
  int unsigned seed;

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Model of every slot
  typedef struct {
    bit live;
    int start;  // absolute unit count at allocation
    int unit_count;
    int len;  // payload DWs
    int target;  // DWs rx writes (short for a cut payload)
    int written;
    int status;
    bit end_sent;
    int end_cycle;
    bit desc_sent;
    logic [`MKB_PD_W-1:0] desc;
    bit popped;
    int pop_cycle;
    int fate;  // 0 read, 1 split discard, 2 order discard
    bit hold;
    bit done_sent;
    bit old;  // waiting to be taken during a function reset
  } slot_t;

  slot_t slot_model[SLOTS];
  logic [31:0] payload[SLOTS][128];
  int dw_write_cycle[SLOTS][128];

  // Writer and allocation state
  int alloc_seq = 0;
  int unit_tail = 0;
  int write_queue[$];
  int write_slot = -1;
  int write_pos = 0;  // absolute DW of the next write
  int last_pw_line = -1;
  int line_leave_cycle[128];

  // Descriptor, end and done queues
  int desc_queue[$];
  int end_queue[$];
  int end_due[$];
  int disc_queue[$];
  int disc_due[$];
  int odisc_queue[$];
  int odisc_due[$];
  int rel_queue[$];
  int rel_due[$];

  // Consumer and reader state
  int take_seq = 0;
  int head_seq = 0;
  int read_queue[$];
  int read_slot = -1;
  int read_line_index = 0;
  int read_lines = 0;
  int outstanding_reads[$];
  int last_resp_slot[$];

  // Expected read responses, two cycles after acceptance
  typedef struct {
    int slot;
    int line;
    int first_dw;
    int last_dw;
    bit hold;
    int rotate;
    int due;
    int err;
    int err_word;
    bit garbage;
  } rd_t;
  rd_t rd_expect[$];
  int rd_pending[SLOTS];

  // Injected errors per line: 0 none, 1 single, 2 double
  int line_err[128];
  int line_err_word[128];
  int line_err_cycle[128];

  // Partner credits
  int held_ph = 0;
  bit down_was = 1'b0;
  int held_pd = 0;
  int adv_ph_seen = 0;
  int adv_pd_seen = 0;
  int live_units = 0;
  int live_slots = 0;
  int null_units = 0;
  int null_slots = 0;

  // Traffic controls
  bit traffic_on = 0;
  bit consume_on = 1;
  bit inject_on = 0;
  int truncate_pct = 5;
  int null_pct = 8;
  int zero_pct = 5;

  // Counts for the report
  int n_tlps = 0;
  int n_reads = 0;
  int n_cor = 0;
  int n_uncor = 0;
  int n_inj_single = 0;
  int n_inj_double = 0;
  int n_freed = 0;
  int space_stalls = 0;
  int window_overflows = 0;
  int hold_stalls = 0;
  int hold_cycles = 0;
  int last_null_end = -100;
  int max_queue = 0;
  int n_drops = 0;
  int n_np_drops = 0;
  int n_jumps = 0;
  int n_double_push = 0;
  int n_inj_write = 0;
  int n_write_err_seen = 0;
  int drop_pct = 0;
  bit write_gap = 0;
  bit writes_held = 0;
  bit prompt = 0;
  int forced_count[$];
  int forced_fate[$];
  bit inject_write_on = 0;
  bit line_err_at_write[128];

  // Drive idle values
  task automatic drive_idle();
    s_pw_valid = 1'b0;
    s_pw_ptr = '0;
    s_pw_count = '0;
    s_pw_data = '0;
    s_pa_valid = 2'b00;
    s_pa_slot = '0;
    s_pa_unit = '0;
    s_pa_units = '0;
    s_pe_valid = 2'b00;
    s_pe_slot = '0;
    s_pe_status = '0;
    s_pd_valid = 1'b0;
    s_pd_slot = '0;
    s_pd_desc = '0;
    m_slot_pop = 1'b0;
    s_disc_valid = 1'b0;
    s_disc_slot = '0;
    s_odisc_valid = 1'b0;
    s_odisc_slot = '0;
    s_rel_valid = 1'b0;
    s_rel_slot = '0;
    s_drop_valid = 2'b00;
    s_drop_posted = 2'b00;
    s_drop_units = '0;
  endtask

  // Clamp used for the advertisement
  function automatic int clamp(input int value, input int lo, input int hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  // Credits charged by the partner for TLPs that rx drops without a slot
  function automatic int drop_units_of(input int len);
    return (len + 3) / 4;
  endfunction

  int oneshot_drop = -1;

  task automatic do_drop();
    if (oneshot_drop >= 0 && !down) begin
      s_drop_valid = 2'b01;
      s_drop_posted = 2'b01;
      s_drop_units[8:0] = 9'(oneshot_drop);
      held_ph -= 1;
      held_pd -= oneshot_drop;
      oneshot_drop = -1;
      n_drops++;
      return;
    end
    if (!traffic_on || down || drop_pct == 0) return;
    for (int lane = 0; lane < 2; lane++) begin
      int len;
      int unit_count;
      if (!chance(drop_pct)) break;
      s_drop_valid[lane] = 1'b1;
      len = chance(10) ? 0 : (chance(20) ? 1024 : rnd(1, 128));
      unit_count = drop_units_of(len);
      // Non-posted lanes belong to xlat and must leave the posted credits alone
      if (chance(30)) begin
        s_drop_posted[lane] = 1'b0;
        s_drop_units[9*lane+:9] = 9'(rnd(0, 2));
        n_np_drops++;
        continue;
      end
      if (held_ph < 1 || held_pd < unit_count) begin
        len = 0;
        unit_count = 0;
        if (held_ph < 1) begin
          s_drop_valid[lane] = 1'b0;
          break;
        end
      end
      s_drop_posted[lane] = 1'b1;
      s_drop_units[9*lane+:9] = 9'(unit_count);
      held_ph -= 1;
      held_pd -= unit_count;
      n_drops++;
    end
  endtask

  // Old-link writes that rx allocates after the link went down
  // The partner of the next link never counted them, so their credits are not charged to it.
  int oneshot_old[2] = '{-1, -1};
  int n_old_writes = 0;

  task automatic do_old_alloc();
    for (int lane = 0; lane < 2; lane++) begin
      if (oneshot_old[lane] >= 0) begin
        allocate(lane, oneshot_old[lane], `MKB_END_OK, oneshot_old[lane]);
        held_ph += 1;
        held_pd += (oneshot_old[lane] + 3) / 4;
        oneshot_old[lane] = -1;
        n_old_writes++;
      end
    end
  endtask

  // Stream hold as rx applies it
  // A beat refused in cycle c would have allocated in cycle c + 2, so allocations and writes
  // follow m_hold two cycles late. A write within credits that finds no room makes rx stall the
  // stream, which the pairing with rx below covers.
  localparam HOLD_LAG = 2;
  localparam HOLD_WINDOW = 3;
  logic [7:0] hold_history = '0;

  function automatic bit stream_held();
    return hold_history[HOLD_LAG];
  endfunction

  // Directed writes, sent in order as credits, hold and room allow
  typedef struct {
    int len;
    int status;
  } directed_t;
  directed_t directed_queue[$];
  bit directed_on = 0;
  int directed_sent = 0;
  int directed_good = 0;
  int directed_overflows = 0;

  // Book one allocation on a lane
  task automatic allocate(input int lane, input int len, input int status, input int target);
    int s;
    int unit_count;
    s = alloc_seq % SLOTS;
    unit_count = (len + 3) / 4;
    held_ph -= 1;
    held_pd -= unit_count;
    slot_model[s].live = 1;
    slot_model[s].start = unit_tail;
    slot_model[s].unit_count = unit_count;
    slot_model[s].len = len;
    slot_model[s].target = target;
    slot_model[s].written = 0;
    slot_model[s].status = status;
    slot_model[s].end_sent = 0;
    slot_model[s].desc_sent = 0;
    slot_model[s].popped = 0;
    slot_model[s].done_sent = 0;
    slot_model[s].hold = 0;
    slot_model[s].old = func_reset;
    for (int k = 0; k < 128; k++) begin
      payload[s][k] = $urandom;
      dw_write_cycle[s][k] = NEVER;
    end
    s_pa_valid[lane] = 1'b1;
    s_pa_slot[6*lane+:6] = 6'(s);
    s_pa_unit[10*lane+:10] = 10'(unit_tail % UNITS);
    s_pa_units[6*lane+:6] = 6'(unit_count);
    unit_tail += unit_count;
    live_units += unit_count;
    live_slots += 1;
    alloc_seq++;
    n_tlps++;
    write_queue.push_back(s);
    desc_queue.push_back(s);
  endtask

  // Check the room rx would find for a write the partner may send
  function automatic bit room_for(input int lanes, input int lane_units, input int unit_count);
    return int'(room_slots) >= lanes + 1 && int'(room_units) >= lane_units + unit_count;
  endfunction

  // Send the next directed write
  task automatic do_directed();
    directed_t item;
    int unit_count;
    if (!directed_on || down || directed_queue.size() == 0) return;
    if (stream_held()) begin
      hold_stalls++;
      return;
    end
    item = directed_queue[0];
    unit_count = (item.len + 3) / 4;
    if (held_ph < 1 || held_pd < unit_count) return;
    if (!room_for(0, 0, unit_count)) begin
      directed_overflows++;
      check(0, $sformatf(
            "write %0d within credits (PH %0d PD %0d) has no room, free %0d/%0d",
            directed_sent,
            held_ph,
            held_pd,
            free_slots,
            free_units
            ));
      return;
    end
    void'(directed_queue.pop_front());
    allocate(0, item.len, item.status, item.len);
    directed_sent++;
    if (item.status == `MKB_END_OK) directed_good++;
  endtask

  // Allocate up to two TLPs within the partner's credits
  task automatic do_alloc();
    int lanes;
    int lane_units;
    lanes = 0;
    lane_units = 0;
    if (!traffic_on || down) return;
    if (write_queue.size() > 3) return;
    if (stream_held()) begin
      hold_stalls++;
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      int len;
      int unit_count;
      int status;
      int target;
      if (lane == 1 && !chance(30)) break;
      if (lane == 0 && !chance(60)) break;
      len = chance(zero_pct) ? 0 : (chance(50) ? rnd(1, 16) : rnd(1, 128));
      unit_count = (len + 3) / 4;
      if (held_ph < 1 || held_pd < unit_count) break;
      // Overflow inside the hold latency after a nullified end is counted apart from the rest
      if (!room_for(lanes, lane_units, unit_count)) begin
        space_stalls++;
        if (cycle - last_null_end <= HOLD_WINDOW) begin
          window_overflows++;
        end else begin
          check(0, $sformatf(
                "write within credits (PH %0d PD %0d) has no room, free %0d/%0d",
                held_ph,
                held_pd,
                free_slots,
                free_units
                ));
        end
        break;
      end
      target = len;
      status = `MKB_END_OK;
      if (len > 0 && chance(truncate_pct)) begin
        target = rnd(0, len - 1);
        status = `MKB_END_MALF;
      end else if (chance(null_pct)) begin
        status = `MKB_END_NULL;
        if (len > 0 && chance(50)) target = rnd(0, len);
      end else if (chance(3)) begin
        status = `MKB_END_MALF;
      end
      if (slot_model[alloc_seq%SLOTS].live) begin
        check(0, $sformatf("partner holds credits while slot %0d is still live", alloc_seq % SLOTS
              ));
        break;
      end
      allocate(lane, len, status, target);
      lanes++;
      lane_units += unit_count;
    end
  endtask

  // Schedule an end report
  task automatic schedule_end(input int s);
    end_queue.push_back(s);
    end_due.push_back(cycle + rnd(0, 4));
  endtask

  // Write one contiguous segment of the current TLP
  task automatic do_write();
    int count;
    int remaining;
    int first_line;
    int last_line;
    if (stream_held() || writes_held) return;
    if (write_slot < 0) begin
      if (write_queue.size() == 0) return;
      write_slot = write_queue.pop_front();
      write_pos  = slot_model[write_slot].start * 4;
    end
    remaining = slot_model[write_slot].target - slot_model[write_slot].written;
    if (remaining > 0) begin
      // The cycle after a jumping write carries no write, as rx guarantees
      if (write_gap) begin
        write_gap = 0;
        return;
      end
      if (forced_count.size() > 0) begin
        count = forced_count.pop_front();
      end else begin
        if (chance(25)) return;
        count = rnd(1, 32);
      end
      if (count > remaining) count = remaining;
      s_pw_valid = 1'b1;
      s_pw_ptr   = 12'((write_pos + slot_model[write_slot].written) % RING_DW);
      s_pw_count = 6'(count);
      s_pw_data  = {32{$urandom}};
      for (int k = 0; k < count; k++) begin
        s_pw_data[32*k+:32] = payload[write_slot][slot_model[write_slot].written+k];
        dw_write_cycle[write_slot][slot_model[write_slot].written+k] = cycle;
      end
      first_line = ((write_pos + slot_model[write_slot].written) % RING_DW) / 32;
      last_line  = ((write_pos + slot_model[write_slot].written + count - 1) % RING_DW) / 32;
      if (last_pw_line >= 0 && first_line != last_pw_line && s_pw_ptr[4:0] != 5'd0) begin
        write_gap = 1;
        n_jumps++;
      end
      // A line settles in the RAM once the writer has moved past it
      if (last_pw_line >= 0 && last_pw_line != first_line) line_leave_cycle[last_pw_line] = cycle;
      line_leave_cycle[first_line] = (first_line != last_line) ? cycle : NEVER;
      line_leave_cycle[last_line] = NEVER;
      line_err[first_line] = 0;
      line_err[last_line] = 0;
      line_err_at_write[first_line] = 0;
      line_err_at_write[last_line] = 0;
      last_pw_line = last_line;
      slot_model[write_slot].written += count;
      remaining -= count;
    end
    if (remaining == 0) begin
      schedule_end(write_slot);
      write_slot = -1;
    end
  endtask

  // Report ends that are due, two lanes
  task automatic do_end();
    int lane;
    lane = 0;
    while (lane < 2 && end_queue.size() > 0 && end_due[0] <= cycle) begin
      int s;
      s = end_queue.pop_front();
      void'(end_due.pop_front());
      s_pe_valid[lane] = 1'b1;
      s_pe_slot[6*lane+:6] = 6'(s);
      s_pe_status[2*lane+:2] = 2'(slot_model[s].status);
      slot_model[s].end_sent = 1;
      slot_model[s].end_cycle = cycle;
      if (slot_model[s].status == `MKB_END_NULL) begin
        last_null_end = cycle;
        held_ph += 1;
        held_pd += slot_model[s].unit_count;
        null_slots += 1;
        null_units += slot_model[s].unit_count;
      end
      lane++;
    end
  endtask

  // Write descriptors in slot order, some before and some after the end
  task automatic do_desc();
    int s;
    if (desc_queue.size() == 0) return;
    s = desc_queue[0];
    if (!prompt && !slot_model[s].end_sent && chance(50)) return;
    if (!prompt && chance(30)) return;
    void'(desc_queue.pop_front());
    slot_model[s].desc = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    slot_model[s].desc_sent = 1;
    s_pd_valid = 1'b1;
    s_pd_slot = 6'(s);
    s_pd_desc = slot_model[s].desc;
  endtask

  // Function resets of the ingress side
  // Every slot not yet taken when the function is reset, or allocated in a reset cycle, belongs
  // to an earlier link, and its pop is flagged one cycle later.
  int func_reset_left = 0;
  int func_reset_pct = 0;
  int n_old_pops = 0;
  int n_func_resets = 0;
  bit popped_old_due = 0;

  task automatic do_func_reset();
    check(m_popped_old == popped_old_due, $sformatf(
          "popped-old flag %0d expected %0d", m_popped_old, popped_old_due));
    popped_old_due = 0;
    if (func_reset_left == 0 && func_reset_pct > 0 && rnd(0, 999) < func_reset_pct) begin
      func_reset_left = rnd(1, 4);
    end
    func_reset = func_reset_left > 0;
    if (func_reset_left > 0) func_reset_left--;
    if (func_reset) begin
      n_func_resets++;
      for (int seq = take_seq; seq < alloc_seq; seq++) slot_model[seq%SLOTS].old = 1;
    end
  endtask

  // Take offered slots and choose their fate
  // A slot taken late is read while it is still offered and popped in the cycle its end shows,
  // as the splitter does with a poisoned write that cuts through.
  int late_pop_pct = 0;
  int late_slot = -1;
  int n_late_pops = 0;
  int n_early_reads = 0;

  task automatic do_take();
    int s;
    int want;
    if (!m_slot_valid) return;
    s = take_seq % SLOTS;
    check(take_seq < alloc_seq && slot_model[s].desc_sent, "offer without descriptor");
    check(m_slot_idx == 6'(s), $sformatf("offered slot %0d expected %0d", m_slot_idx, s));
    check(m_slot_desc == slot_model[s].desc, "offered descriptor");
    check(m_slot_unit == 10'(slot_model[s].start % UNITS), "offered start unit");
    if (!slot_model[s].end_sent) begin
      check(m_slot_end == `MKB_END_PENDING, "end shown before it was reported");
    end else if (cycle >= slot_model[s].end_cycle + END_DELAY + 1) begin
      check(m_slot_end == 2'(slot_model[s].status), "offered end status");
    end else begin
      check(m_slot_end == `MKB_END_PENDING || m_slot_end == 2'(slot_model[s].status),
            "offered end status early");
    end

    // Pop a slot taken late once its end shows
    if (late_slot >= 0) begin
      check(s == late_slot, $sformatf("slot %0d offered while slot %0d waits for its pop", s,
                                      late_slot));
      if (m_slot_end == `MKB_END_PENDING) return;
      m_slot_pop = 1'b1;
      popped_old_due = slot_model[s].old;
      if (slot_model[s].old) n_old_pops++;
      slot_model[s].popped = 1;
      take_seq++;
      late_slot = -1;
      n_late_pops++;
      return;
    end

    if (!consume_on || !(prompt || chance(70))) return;

    // Take a slot whose end is pending without popping it
    if (late_pop_pct > 0 && m_slot_end == `MKB_END_PENDING && slot_model[s].unit_count > 0 &&
        forced_fate.size() == 0 && s != stalled_slot && chance(late_pop_pct)) begin
      late_slot = s;
      slot_model[s].fate = 0;
      slot_model[s].hold = 1;
      slot_model[s].pop_cycle = cycle;
      read_queue.push_back(s);
      return;
    end
    m_slot_pop = 1'b1;
    popped_old_due = slot_model[s].old;
    if (slot_model[s].old) n_old_pops++;
    slot_model[s].popped = 1;
    slot_model[s].pop_cycle = cycle;
    take_seq++;
    want = rnd(0, 99);
    if (forced_fate.size() > 0) begin
      slot_model[s].fate = forced_fate.pop_front();
      slot_model[s].hold = 0;
      if (slot_model[s].fate == 0) begin
        read_queue.push_back(s);
      end else begin
        disc_queue.push_back(s);
        disc_due.push_back(cycle + 1);
      end
    end else if (s == stalled_slot) begin
      slot_model[s].fate = 0;
      slot_model[s].hold = 0;
      read_queue.push_back(s);
    end else if (slot_model[s].unit_count == 0 || want < 15) begin
      slot_model[s].fate = 1;
      disc_queue.push_back(s);
      disc_due.push_back(cycle + rnd(1, 8));
    end else if (want < 25) begin
      slot_model[s].fate = 2;
      odisc_queue.push_back(s);
      odisc_due.push_back(cycle + rnd(1, 20));
    end else begin
      slot_model[s].fate = 0;
      slot_model[s].hold = m_slot_end == `MKB_END_PENDING || chance(30);
      read_queue.push_back(s);
    end
  endtask

  // Issue line reads for the slot at the head of the read queue
  bit rd_accepted = 0;

  task automatic do_read_request();
    int s;
    int start_dw;
    int line;
    int last_dw;
    int end_dw;
    if (s_rd_valid && !rd_accepted) return;
    rd_accepted = 0;
    s_rd_valid  = 1'b0;
    if (read_slot < 0) begin
      if (read_queue.size() == 0) return;
      if (slot_model[read_queue[0]].pop_cycle >= cycle) return;
      read_slot = read_queue.pop_front();
      read_line_index = 0;
      start_dw = slot_model[read_slot].start * 4;
      end_dw = start_dw + slot_model[read_slot].len - 1;
      read_lines = end_dw / 32 - start_dw / 32 + 1;
      rd_pending[read_slot] = 0;
    end
    if (!prompt && chance(20)) return;
    s = read_slot;
    start_dw = slot_model[s].start * 4;
    end_dw = start_dw + slot_model[s].len - 1;
    line = start_dw / 32 + read_line_index;
    last_dw = (line == end_dw / 32) ? end_dw % 32 : 31;
    s_rd_valid = 1'b1;
    s_rd_line = 7'(line % 128);
    s_rd_last_dw = 5'(last_dw);
    s_rd_slot = 6'(s);
    s_rd_hold = slot_model[s].hold && (read_line_index == read_lines - 1);
    s_rd_rotate = 2'($urandom);
  endtask

  // Record an accepted read
  task automatic note_read_accept();
    rd_t entry;
    int  s;
    int  start_dw;
    int  line_abs;
    int  need_abs;
    s = s_rd_slot;
    start_dw = slot_model[s].start * 4;
    line_abs = start_dw / 32 + ((int'(s_rd_line) - (start_dw / 32) % 128 + 128) % 128);
    if (!slot_model[s].popped) n_early_reads++;
    entry.slot = s;
    entry.line = line_abs;
    entry.first_dw = (line_abs == start_dw / 32) ? start_dw % 32 : 0;
    entry.last_dw = s_rd_last_dw;
    entry.hold = s_rd_hold;
    entry.rotate = int'(s_rd_rotate);
    entry.due = cycle + 2;
    entry.err = (cycle > line_err_cycle[line_abs%128]) ? line_err[line_abs%128] : 0;
    entry.err_word = line_err_word[line_abs%128];
    need_abs = line_abs * 32 + int'(s_rd_last_dw) - start_dw;
    entry.garbage = need_abs >= slot_model[s].written;
    if (s_rd_hold) begin
      check(slot_model[s].end_sent && slot_model[s].end_cycle < cycle,
            "hold read accepted before the end");
    end
    if (need_abs >= slot_model[s].written) begin
      check(slot_model[s].end_sent && slot_model[s].status != `MKB_END_OK,
            "read accepted before its data was written");
    end
    rd_expect.push_back(entry);
    rd_pending[s]++;
    n_reads++;
    rd_accepted = 1;
    read_line_index++;
    if (read_line_index == read_lines) read_slot = -1;
  endtask

  // Check a read response
  task automatic check_response();
    rd_t entry;
    int s;
    int line_start;
    int start_dw;
    bit exp_cor;
    bit exp_uncor;
    bit data_ok;
    logic [15:0] exp_uncor_flags;
    if (!m_rd_valid) begin
      check(rd_expect.size() == 0 || rd_expect[0].due != cycle, "missing read response");
      check(m_evt[`MKB_EVT_ECC_COR] == 1'b0 && m_evt[`MKB_EVT_ECC_UNCOR] == 1'b0,
            "ECC event without a read");
      return;
    end
    if (rd_expect.size() == 0) begin
      check(0, "read response with nothing accepted");
      return;
    end
    entry = rd_expect.pop_front();
    check(entry.due == cycle, $sformatf("read response at %0d, due %0d", cycle, entry.due));
    s = entry.slot;
    start_dw = slot_model[s].start * 4;
    line_start = entry.line * 32;
    exp_cor = 0;
    exp_uncor = 0;
    exp_uncor_flags = 16'd0;
    if (entry.err == 1) exp_cor = 1;
    if (entry.err == 2) begin
      exp_uncor = 1;
      exp_uncor_flags[entry.err_word] = 1'b1;
    end
    check(m_rd_bad == (entry.hold && slot_model[s].status != `MKB_END_OK), "bad flag");
    // A line read past the end of a cut payload holds whatever the RAM had,
    // so only its data within the written part is checked.
    if (!entry.garbage && entry.err != 0 && line_err_at_write[entry.line%128]) n_write_err_seen++;
    if (!entry.garbage) begin
      check(m_evt[`MKB_EVT_ECC_COR] == exp_cor, $sformatf("ECC_COR event line %0d", entry.line % 128
            ));
      check(m_evt[`MKB_EVT_ECC_UNCOR] == exp_uncor, $sformatf(
            "ECC_UNCOR event line %0d", entry.line % 128));
      check(m_rd_uncor == exp_uncor_flags, "uncorrectable flags");
      if (exp_cor) n_cor++;
      if (exp_uncor) n_uncor++;
    end
    data_ok = 1;
    for (int k = entry.first_dw; k <= entry.last_dw; k++) begin
      int index;
      index = line_start + k - start_dw;
      if (index < slot_model[s].written && !(exp_uncor && k / 2 == entry.err_word) &&
          !(entry.garbage && m_rd_uncor[k/2])) begin
        // DW k of the line comes back rotated up by four DWs per step of s_rd_rotate
        if (m_rd_data[32*((k+4*entry.rotate)%32)+:32] !== payload[s][index]) data_ok = 0;
      end
    end
    check(data_ok, $sformatf("read data slot %0d line %0d", s, entry.line % 128));
    rd_pending[s]--;
    if (rd_pending[s] == 0 && read_slot != s && !slot_in_read_queue(s)) begin
      if (s == stalled_slot) begin
        stalled_read = 1;
      end else begin
        rel_queue.push_back(s);
        rel_due.push_back(cycle + rnd(0, 6));
      end
    end
  endtask

  // Hold back the release of one slot, as mkb_tx does while egress credits are withheld
  int stalled_slot = -1;
  bit stalled_read = 0;

  task automatic release_stalled();
    if (stalled_read) begin
      rel_queue.push_back(stalled_slot);
      rel_due.push_back(cycle + 1);
    end
    stalled_slot = -1;
    stalled_read = 0;
  endtask

  function automatic bit slot_in_read_queue(input int s);
    foreach (read_queue[i]) if (read_queue[i] == s) return 1;
    return 0;
  endfunction

  // Report done slots, one per source per cycle
  task automatic do_done();
    if (disc_queue.size() > 0 && disc_due[0] <= cycle) begin
      s_disc_valid = 1'b1;
      s_disc_slot  = 6'(disc_queue.pop_front());
      void'(disc_due.pop_front());
      slot_model[s_disc_slot].done_sent = 1;
    end
    if (odisc_queue.size() > 0 && odisc_due[0] <= cycle) begin
      s_odisc_valid = 1'b1;
      s_odisc_slot  = 6'(odisc_queue.pop_front());
      void'(odisc_due.pop_front());
      slot_model[s_odisc_slot].done_sent = 1;
    end
    if (rel_queue.size() > 0 && rel_due[0] <= cycle) begin
      s_rel_valid = 1'b1;
      s_rel_slot  = 6'(rel_queue.pop_front());
      void'(rel_due.pop_front());
      slot_model[s_rel_slot].done_sent = 1;
    end
  endtask

  // Retire slots in order once done and ended
  task automatic do_free_model();
    int s;
    while (head_seq < take_seq) begin
      s = head_seq % SLOTS;
      if (!(slot_model[s].done_sent && slot_model[s].end_sent)) break;
      slot_model[s].live = 0;
      if (slot_model[s].status == `MKB_END_NULL) begin
        null_slots -= 1;
        null_units -= slot_model[s].unit_count;
      end
      live_units -= slot_model[s].unit_count;
      live_slots -= 1;
      head_seq++;
      n_freed++;
    end
  endtask

  // Inject an error into a line that has settled in the RAM
  task automatic do_inject();
    int s;
    int line;
    int word;
    int bit_a;
    int bit_b;
    int start_dw;
    int end_dw;
    int dw;
    logic [`MKB_PB_ECC_W-1:0] mask;
`ifdef MKB_NETLIST
    return;
`else
    if (!inject_on || !chance(20)) return;
    if (dut.u_ring.u_ram.inj_valid) return;
    s = rnd(0, SLOTS - 1);
    if (!slot_model[s].live || s == read_slot) return;
    if (slot_model[s].written == 0) return;
    start_dw = slot_model[s].start * 4;
    end_dw = start_dw + slot_model[s].written - 1;
    dw = rnd(start_dw, end_dw);
    line = (dw / 32) % 128;
    if (line_leave_cycle[line] == NEVER || cycle - line_leave_cycle[line] < 12 || line_err[line] != 0)
      return;
    word = (dw % 32) / 2;
    mask = '0;
    bit_a = rnd(0, 71);
    mask[72*word+bit_a] = 1'b1;
    if (chance(50)) begin
      bit_b = (bit_a + rnd(1, 71)) % 72;
      mask[72*word+bit_b] = 1'b1;
      line_err[line] = 2;
      n_inj_double++;
    end else begin
      line_err[line] = 1;
      n_inj_single++;
    end
    line_err_word[line] = word;
    line_err_cycle[line] = cycle;
    dut.u_ring.u_ram.inj_addr = 7'(line);
    dut.u_ring.u_ram.inj_mask = mask;
    dut.u_ring.u_ram.inj_valid = 1'b1;
`endif
  endtask

  // Corrupt a line in the cycle of its last write to the RAM
  task automatic do_inject_write();
    int line;
    int word;
    int bit_a;
    logic [`MKB_PB_ECC_W-1:0] mask;
`ifdef MKB_NETLIST
    return;
`else
    if (!inject_write_on || !chance(30)) return;
    if (dut.u_ring.u_ram.inj_valid) return;
    if (!dut.u_ring.write_final) return;
    line = int'(dut.u_ring.write_line);
    if (line_err[line] != 0) return;
    word = rnd(0, 15);
    mask = '0;
    bit_a = rnd(0, 71);
    mask[72*word+bit_a] = 1'b1;
    if (chance(50)) begin
      mask[72*word+(bit_a+rnd(1, 71))%72] = 1'b1;
      line_err[line] = 2;
    end else begin
      line_err[line] = 1;
    end
    line_err_word[line] = word;
    line_err_cycle[line] = cycle;
    line_err_at_write[line] = 1;
    n_inj_write++;
    dut.u_ring.u_ram.inj_addr  = 7'(line);
    dut.u_ring.u_ram.inj_mask  = mask;
    dut.u_ring.u_ram.inj_valid = 1'b1;
`endif
  endtask

  // Credit returns seen by the partner
  task automatic do_credit_watch();
    // A return computed before a down may still show in its first cycle, and the partner's
    // data link layer ignores it
    if (down && down_was) begin
      check(m_fc_ph_ret == 0 && m_fc_pd_ret == 0, "credit return after the first cycle of down");
    end
    if (!down) begin
      held_ph += m_fc_ph_ret;
      held_pd += m_fc_pd_ret;
    end
    down_was = down;
    // The partner never counts a nullified TLP, so it may hold credits for
    // space that stays occupied until that slot is freed. Beyond that,
    // credits must never exceed the free space.
    if (held_ph > SLOTS - live_slots + null_slots) begin
      check(0, $sformatf("PH held %0d above free %0d", held_ph, SLOTS - live_slots));
    end
    if (held_pd > UNITS - live_units + null_units) begin
      check(0, $sformatf("PD held %0d above free %0d", held_pd, UNITS - live_units));
    end
  endtask

  // Compare m_hold with the partner's credits and the free space once both have settled
  bit hold_expected_prev = 0;
`ifdef MKB_NETLIST
  int held_ph_prev = 0;
  int held_pd_prev = 0;
`endif
  int hold_settled = 0;
  int hold_checks = 0;
  int up_cycles = 0;

  task automatic do_hold_watch();
    bit hold_expected;
    hold_expected = null_slots > 0 &&
        (held_ph + PH_RES > SLOTS - live_slots || held_pd + PD_RES > UNITS - live_units);
    up_cycles = down ? 0 : up_cycles + 1;
    // The buffer frees one slot per cycle and counts ends and allocations a cycle after the
    // partner, so wait until its free space and owed credits have caught up
`ifdef MKB_NETLIST
    // Take steady partner credits as settled, because a netlist has no owed counts to read
    if (hold_expected != hold_expected_prev || int'(free_slots) != SLOTS - live_slots ||
        int'(free_units) != UNITS - live_units || held_ph != held_ph_prev ||
        held_pd != held_pd_prev) begin
`else
    if (hold_expected != hold_expected_prev || int'(free_slots) != SLOTS - live_slots ||
        int'(free_units) != UNITS - live_units || $signed(
            dut.owed_ph
        ) != held_ph || $signed(
            dut.owed_pd
        ) != held_pd) begin
`endif
      hold_settled = 0;
    end else begin
      hold_settled++;
    end
    hold_expected_prev = hold_expected;
`ifdef MKB_NETLIST
    held_ph_prev = held_ph;
    held_pd_prev = held_pd;
`endif
    if (m_hold) hold_cycles++;
    if (down || up_cycles < 4) begin
      check(!m_hold, "m_hold while the link is down");
    end else if (hold_settled >= 8) begin
      hold_checks++;
`ifdef MKB_NETLIST
      check(m_hold == hold_expected, $sformatf(
            "m_hold %0d with partner PH %0d PD %0d and free %0d/%0d", m_hold, held_ph, held_pd,
            SLOTS - live_slots, UNITS - live_units));
`else
      check(m_hold == hold_expected, $sformatf(
            "m_hold %0d with partner PH %0d PD %0d (owed %0d/%0d) and free %0d/%0d",
            m_hold,
            held_ph,
            held_pd,
            $signed(
                dut.owed_ph
            ),
            $signed(
                dut.owed_pd
            ),
            SLOTS - live_slots,
            UNITS - live_units
            ));
`endif
    end
  endtask

  // Partner side of flow-control initialization
  // The partner may take the advertisement in any cycle in which init_valid is high while the
  // link is down. It takes it in a random one of them, and all of them must show the same values.
  bit fc_down_last = 1'b1;
  bit fc_seen = 0;
  bit fc_taken = 0;
  int fc_first_ph = 0;
  int fc_first_pd = 0;
  int fc_take_ph = 0;
  int fc_take_pd = 0;
  int fc_take_pct = 20;
  int fc_free_slots_prev = SLOTS;
  int fc_free_units_prev = UNITS;
  int fc_checks = 0;

  task automatic do_fc_watch();
    if (down && !fc_down_last) begin
      fc_seen  = 0;
      fc_taken = 0;
    end
    fc_down_last = down;
    if (down && port_init_valid) begin
      if (!fc_seen) begin
        fc_seen = 1;
        fc_first_ph = int'(m_fc_init_ph);
        fc_first_pd = int'(m_fc_init_pd);
        check(fc_first_ph == clamp(fc_free_slots_prev - PH_RES, PH_MIN, PH_MAX) &&
              fc_first_pd == clamp(fc_free_units_prev - PD_RES, PD_MIN, PD_MAX), $sformatf(
              "advertisement %0d/%0d when init_valid rose, free %0d/%0d a cycle before",
              fc_first_ph, fc_first_pd, fc_free_slots_prev, fc_free_units_prev));
      end else begin
        check(int'(m_fc_init_ph) == fc_first_ph && int'(m_fc_init_pd) == fc_first_pd, $sformatf(
              "advertisement moved to %0d/%0d after %0d/%0d was offered", m_fc_init_ph,
              m_fc_init_pd, fc_first_ph, fc_first_pd));
        fc_checks++;
      end
      if (!fc_taken && chance(fc_take_pct)) begin
        fc_taken   = 1;
        fc_take_ph = int'(m_fc_init_ph);
        fc_take_pd = int'(m_fc_init_pd);
      end
    end
    fc_free_slots_prev = int'(free_slots);
    fc_free_units_prev = int'(free_units);
  endtask

  // Stall the consumer now and then so that slots stay in the RAM
  bit burst_mode = 0;

  task automatic do_burst();
    if (!burst_mode) return;
    if (cycle % 256 == 0) consume_on = chance(65);
  endtask

  // Check the read on offer against the cycle in which its last DW was written
  // A DW is readable once it has passed the two rotate stages and the merge stage, which holds
  // only while no line of the read waits in the tail or spill register.
  localparam WRITE_STAGES = 3;
  bit admit_watch = 0;
  int admit_checks = 0;
  int admit_waits = 0;
  int admit_at_write = 0;

  task automatic check_admission();
    int s;
    int start_dw;
    int line_abs;
    int need;
    int written_at;
    bit want;
    if (!s_rd_valid || s_rd_hold) return;
    s = s_rd_slot;
    start_dw = slot_model[s].start * 4;
    line_abs = start_dw / 32 + ((int'(s_rd_line) - (start_dw / 32) % 128 + 128) % 128);
    need = line_abs * 32 + int'(s_rd_last_dw) - start_dw;
    written_at = dw_write_cycle[s][need];
    want = written_at != NEVER && cycle >= written_at + WRITE_STAGES;
    check(s_rd_ready == want, $sformatf(
          "read of slot %0d line %0d DW %0d ready %0d, its DW written in cycle %0d",
          s, s_rd_line, s_rd_last_dw, s_rd_ready, written_at));
    admit_checks++;
    if (!s_rd_ready) admit_waits++;
    else if (cycle == written_at + WRITE_STAGES) admit_at_write++;
  endtask

  // One clock of the whole environment
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("tb_mkb_pbuf: %0d passed, %0d failed", pass_count, fail_count + 1);
      $fatal(1, "watchdog expired");
    end
`ifndef MKB_NETLIST
    if (int'(dut.u_ring.spill_valid_reg) > max_queue) max_queue = int'(dut.u_ring.spill_valid_reg);
    if (dut.u_ring.spill_load) n_double_push++;
`endif
    hold_history = {hold_history[6:0], m_hold};
    check_response();
    do_credit_watch();
    do_hold_watch();
    do_fc_watch();
    drive_idle();
    do_func_reset();
    do_burst();
    do_free_model();
    do_take();
    do_done();
    do_end();
    do_alloc();
    do_directed();
    do_drop();
    do_old_alloc();
    do_write();
    do_desc();
    do_read_request();
    do_inject();
    do_inject_write();
    #1;
    if (admit_watch) check_admission();
    if (s_rd_valid && s_rd_ready) note_read_accept();
  endtask

  // Bring the link down, check the advertisement, bring it up
  task automatic link_cycle(input int down_cycles, input bit expect_valid);
    int adv_ph;
    int adv_pd;
    int take_ph;
    int take_pd;
    down = 1'b1;
    for (int k = 0; k < down_cycles; k++) begin
      if (k == down_cycles - 2) func_reset_left = 2;
      step();
    end
    // An advertisement that no partner could have taken yet follows the free space
    adv_ph = fc_seen ? fc_first_ph : clamp(SLOTS - live_slots - PH_RES, PH_MIN, PH_MAX);
    adv_pd = fc_seen ? fc_first_pd : clamp(UNITS - live_units - PD_RES, PD_MIN, PD_MAX);
    check(m_fc_init_ph == 8'(adv_ph), $sformatf(
          "PH advertisement %0d expected %0d", m_fc_init_ph, adv_ph));
    check(m_fc_init_pd == 12'(adv_pd), $sformatf(
          "PD advertisement %0d expected %0d", m_fc_init_pd, adv_pd));
    check(m_fc_init_valid == expect_valid, $sformatf(
          "init valid %0d expected %0d", m_fc_init_valid, expect_valid));
    if (!expect_valid) return;
    check(port_init_valid, "init valid seen by the partner before link up");
    take_ph = fc_taken ? fc_take_ph : int'(m_fc_init_ph);
    take_pd = fc_taken ? fc_take_pd : int'(m_fc_init_pd);
    held_ph = take_ph;
    held_pd = take_pd;
    down = 1'b0;

    // The values stay as taken until the flush and the cycle after it have passed
    for (int k = 0; k < 4; k++) begin
      check(int'(m_fc_init_ph) == take_ph && int'(m_fc_init_pd) == take_pd, $sformatf(
            "advertisement %0d/%0d in cycle %0d after link up, partner took %0d/%0d",
            m_fc_init_ph, m_fc_init_pd, k, take_ph, take_pd));
      step();
    end
    $display("tb_mkb_pbuf: link up at cycle %0d with PH %0d PD %0d", cycle, held_ph, held_pd);
  endtask

  // Pulse down for two cycles and allocate old-link writes in the first or the last of them
  // xlat holds the flush over the cycle of its function reset, so pbuf sees a hot reset pulse as
  // two cycles of down at least, and rx allocates nothing in the cycle after them.
  task automatic old_write_at_pulse(input int len0, input int len1, input bit in_last);
    int adv_ph;
    int adv_pd;
    // The old link's credits go with it
    held_ph = 0;
    held_pd = 0;
    down = 1'b1;
    oneshot_old[0] = len0;
    oneshot_old[1] = len1;
    if (!in_last) do_old_alloc();
    @(posedge clk);
    #1;
    drive_idle();
    if (in_last) do_old_alloc();
    @(posedge clk);
    #1;
    down = 1'b0;
    drive_idle();
    step();
    step();
    adv_ph = clamp(SLOTS - live_slots - PH_RES, PH_MIN, PH_MAX);
    adv_pd = clamp(UNITS - live_units - PD_RES, PD_MIN, PD_MAX);
    $display("tb_mkb_pbuf: pulse with old writes of %0d and %0d DW in its %0s cycle, advertisement %0d/%0d, free less reserve %0d/%0d",
             len0, len1, in_last ? "last" : "first", m_fc_init_ph, m_fc_init_pd, adv_ph, adv_pd);
    check(m_fc_init_ph == 8'(adv_ph), $sformatf(
          "PH advertisement %0d after a pulse with old writes, expected %0d", m_fc_init_ph, adv_ph));
    check(m_fc_init_pd == 12'(adv_pd), $sformatf(
          "PD advertisement %0d after a pulse with old writes, expected %0d", m_fc_init_pd, adv_pd));
    held_ph = m_fc_init_ph;
    held_pd = m_fc_init_pd;
    drain(20000);
    repeat (200) step();
    check(live_slots == 0, "old writes of the pulse drained");
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits after the old writes of a pulse drained, PH %0d PD %0d", held_ph, held_pd));
  endtask

  // Old writes drain while the link is down after the partner has taken the advertisement
  // The partner takes it in the first cycle init_valid is high, and the space freed after that
  // must come back as returns once the link is up.
  task automatic drain_after_advertisement(input int up_delay);
    consume_on = 0;
    truncate_pct = 0;
    null_pct = 0;
    zero_pct = 0;
    traffic_on = 1;
    repeat (1500) step();
    traffic_on = 0;
    repeat (50) step();
    $display("tb_mkb_pbuf: %0d slots and %0d units held before the link-down", live_slots,
             live_units);
    down = 1'b1;
    fc_take_pct = 100;
    step();
    while (!fc_taken) step();
    fc_take_pct = 20;
    $display("tb_mkb_pbuf: partner took %0d/%0d at cycle %0d, old writes now drain", fc_take_ph,
             fc_take_pd, cycle);
    consume_on = 1;
    repeat (up_delay) step();
    check(fc_checks > 0, "advertisement watched while the old writes drained");
    link_cycle(1, 1);
    drain(20000);
    repeat (200) step();
    check(live_slots == 0, "old writes drained");
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits after old writes drained behind a taken advertisement, PH %0d PD %0d", held_ph,
          held_pd));
  endtask

  // Wait until every slot is freed and returns stop
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((live_slots > 0 || write_queue.size() > 0 || write_slot >= 0 || rd_expect.size() > 0) && waited < limit) begin
      step();
      waited++;
    end
    repeat (40) step();
  endtask

  // Nullified writes behind a write whose release is held back
  task automatic nullified_behind_stall(input int nullified, input int null_len);
    int good_total;
    int last_sent;
    int idle;
    bit hold_seen;
    directed_t item;
    directed_queue.delete();
    directed_sent = 0;
    directed_good = 0;
    directed_overflows = 0;
    good_total = 0;
    stalled_slot = alloc_seq % SLOTS;
    stalled_read = 0;
    consume_on = 1;

    // Queue the stalled write, the nullified ones and more good writes than credits cover
    item.len = 16;
    item.status = `MKB_END_OK;
    directed_queue.push_back(item);
    good_total++;
    for (int k = 0; k < nullified; k++) begin
      item.len = null_len;
      item.status = `MKB_END_NULL;
      directed_queue.push_back(item);
    end
    for (int k = 0; k < 80; k++) begin
      item.len = chance(50) ? rnd(1, 16) : rnd(1, 128);
      item.status = `MKB_END_OK;
      directed_queue.push_back(item);
      good_total++;
    end

    // Send until the partner stops, for credits or for the hold
    directed_on = 1;
    hold_seen = 0;
    last_sent = 0;
    idle = 0;
    while (idle < 300 && directed_queue.size() > 0) begin
      step();
      if (m_hold) hold_seen = 1;
      idle = (directed_sent == last_sent) ? idle + 1 : 0;
      last_sent = directed_sent;
    end
    $display(
        "tb_mkb_pbuf: %0d writes sent behind the stall, partner PH %0d PD %0d, free %0d/%0d, m_hold %0d",
        directed_sent, held_ph, held_pd, free_slots, free_units, m_hold);
    check(directed_overflows == 0,
          "m_hold stops every write within credits that would find no room");
    check(directed_queue.size() > 0,
          "partner ran out of credits or was held before its writes ran out");
    if (nullified == 0) begin
      check(!hold_seen, "m_hold stays low while no nullified write is held");
      check(held_ph == 0 || held_pd < (directed_queue[0].len + 3) / 4,
            "partner used its credits up to the last one");
      check(int'(free_slots) == held_ph + PH_RES && int'(free_units) == held_pd + PD_RES,
            "free space is the partner credits plus the reserve");
    end else begin
      check(hold_seen && m_hold, "m_hold holds the stream while nullified writes use the reserve");
      check(held_ph + PH_RES > int'(free_slots) || held_pd + PD_RES > int'(free_units),
            "partner credits reach into the reserve while held");
    end
    check(int'(free_slots) + null_slots >= held_ph && int'(free_units) + null_units >= held_pd,
          "partner credits never exceed the free space and the nullified space");

    // Release the stalled write, then let every queued write through
    release_stalled();
    while (directed_queue.size() > 0) step();
    directed_on = 0;
    drain(20000);
    check(directed_good == good_total, $sformatf(
          "good writes stored %0d of %0d", directed_good, good_total));
    check(live_slots == 0 && free_slots == 7'(SLOTS) && free_units == 11'(UNITS),
          "space returned after the release");
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits returned after the release, PH %0d PD %0d", held_ph, held_pd));
    check(!m_hold, "m_hold released after the drain");
  endtask

  // Slots waiting through one or two function resets are flagged old when taken, and slots taken
  // before the reset or allocated after it are not
  task automatic old_slots_across_resets();
    int waiting;
    int old_before;
    int saved_pct[3];
    saved_pct = '{truncate_pct, null_pct, zero_pct};
    truncate_pct = 0;
    null_pct = 0;
    zero_pct = 0;
    consume_on = 0;
    traffic_on = 1;
    repeat (400) step();
    traffic_on = 0;
    consume_on = 1;
    repeat (6) step();
    consume_on = 0;
    repeat (10) step();
    waiting = alloc_seq - take_seq;
    old_before = n_old_pops;
    func_reset_left = 1;
    step();
    traffic_on = 1;
    repeat (100) step();
    traffic_on = 0;
    consume_on = 1;
    drain(20000);
    $display("tb_mkb_pbuf: %0d slots waited through one function reset, %0d taken as old", waiting,
             n_old_pops - old_before);
    check(waiting > 10 && n_old_pops - old_before == waiting, $sformatf(
          "%0d old slots taken after one reset, %0d waited", n_old_pops - old_before, waiting));

    consume_on = 0;
    traffic_on = 1;
    repeat (200) step();
    traffic_on = 0;
    repeat (10) step();
    func_reset_left = 2;
    repeat (2) step();
    traffic_on = 1;
    repeat (60) step();
    traffic_on = 0;
    repeat (10) step();
    func_reset_left = 1;
    step();
    waiting = alloc_seq - take_seq;
    old_before = n_old_pops;
    consume_on = 1;
    drain(20000);
    $display("tb_mkb_pbuf: %0d slots waited through a second function reset, %0d taken as old",
             waiting, n_old_pops - old_before);
    check(waiting > 10 && n_old_pops - old_before == waiting, $sformatf(
          "%0d old slots taken after two resets, %0d waited", n_old_pops - old_before, waiting));
    check(live_slots == 0, "ring drained after the function resets");
    truncate_pct = saved_pct[0];
    null_pct = saved_pct[1];
    zero_pct = saved_pct[2];
  endtask

  // Short write read while its line is still pending in the tail register
  // The long write before it ends with a span three DWs short of its last unit, so the short
  // write jumps away from a pending tail and is left pending itself. The long write is
  // discarded, so the reader already waits on the short one when its payload lands.
  int pending_reads = 0;

  task automatic read_behind_pending_tail(input int rounds);
    directed_t item;
    int offset;
    int waited;
    int short_slot;
    bit waiting;
    inject_write_on = 0;
    for (int round = 0; round < rounds; round++) begin
      offset = (unit_tail * 4) % 32;
      short_slot = (alloc_seq + 1) % SLOTS;

      // Queue the long write, split so that its second write spans, and the short one
      directed_queue.delete();
      item.len = 61 - offset;
      item.status = `MKB_END_OK;
      directed_queue.push_back(item);
      item.len = rnd(1, 32);
      directed_queue.push_back(item);
      forced_count = '{29 - offset, 32, 32};
      forced_fate = '{1, 0};

      // Hold the payload until the read of the short write waits
      prompt = 1;
      writes_held = 1;
      directed_on = 1;
      waited = 0;
      while (!(s_rd_valid && s_rd_slot == 6'(short_slot)) && waited < 200) begin
        step();
        waited++;
      end
      waiting = s_rd_valid && s_rd_slot == 6'(short_slot);
      check(waiting, $sformatf("read of short write %0d presented before its payload", round));

      // Release the payload and see the read meet the pending line
      writes_held = 0;
      repeat (12) begin
        step();
`ifndef MKB_NETLIST
        if (s_rd_valid && dut.u_ring.tail_pending_reg && dut.u_ring.tail_line_reg == s_rd_line)
          pending_reads++;
`endif
      end
      directed_on = 0;
      prompt = 0;
      drain(2000);
      check(forced_count.size() == 0 && forced_fate.size() == 0, $sformatf(
            "forced writes and fates of round %0d used up", round));
    end
    check(live_slots == 0, "ring drained after the pending tail reads");
`ifndef MKB_NETLIST
    check(pending_reads >= rounds, $sformatf(
          "%0d of %0d reads met their line pending in the tail register", pending_reads, rounds));
`endif
  endtask

  // Reads that wait for their payload
  // Every write is cut at line ends, so no line waits in the tail register, and each read must be
  // taken in exactly the cycle its last DW has passed the write stages. The release of the first
  // write of a batch is held back, so the written window grows from a fixed head until it crosses
  // the end of the ring, and the slots of one batch are reused by the next.
  task automatic reads_as_written(input int batches);
    directed_t item;
    int first_alloc;
    int head_dw;
    int tail_dw;
    int batch_units;
    int waited;
    int wraps;
    inject_on = 0;
    inject_write_on = 0;
    consume_on = 1;
    wraps = 0;
    first_alloc = alloc_seq;
    admit_watch = 1;
    for (int batch = 0; batch < batches; batch++) begin
      directed_queue.delete();
      forced_count.delete();
      forced_fate.delete();
      directed_sent = 0;
      stalled_slot = alloc_seq % SLOTS;
      stalled_read = 0;

      // Queue writes up to nearly the partner's credits, each cut into pieces within lines
      head_dw = unit_tail * 4;
      tail_dw = head_dw;
      batch_units = 0;
      while (1) begin
        int at;
        int room;
        int piece;
        item.len = rnd(1, 128);
        item.status = `MKB_END_OK;
        if (batch_units + (item.len + 3) / 4 > PD_MAX - 40 || directed_queue.size() >= PH_MAX - 4)
          break;
        directed_queue.push_back(item);
        forced_fate.push_back(0);
        for (at = 0; at < item.len; at += piece) begin
          room  = 32 - (tail_dw + at) % 32;
          piece = rnd(1, (room < item.len - at) ? room : item.len - at);
          forced_count.push_back(piece);
        end
        tail_dw += 4 * ((item.len + 3) / 4);
        batch_units += (item.len + 3) / 4;
      end
      if (head_dw % RING_DW + (tail_dw - head_dw) > RING_DW) wraps++;

      // Write at a random pace while the reader follows closely
      prompt = 1;
      directed_on = 1;
      waited = 0;
      while ((directed_queue.size() > 0 || write_queue.size() > 0 || write_slot >= 0 ||
              read_queue.size() > 0 || read_slot >= 0 || rd_expect.size() > 0) && waited < 20000) begin
        writes_held = chance(40);
        step();
        waited++;
      end
      writes_held = 0;
      directed_on = 0;
      prompt = 0;
      check(directed_queue.size() == 0 && forced_count.size() == 0 && forced_fate.size() == 0,
            $sformatf("batch %0d of waiting reads written and read", batch));
      release_stalled();
      drain(20000);
      check(live_slots == 0, $sformatf("ring drained after batch %0d of waiting reads", batch));
    end
    admit_watch = 0;
    $display("tb_mkb_pbuf: %0d reads checked against their write, %0d cycles waited, %0d taken as their DW landed, %0d batches across the ring end, %0d slots used",
             admit_checks, admit_waits, admit_at_write, wraps, alloc_seq - first_alloc);
    check(admit_at_write > 20 * batches, "reads taken in the cycle their last DW landed");
    check(wraps >= batches / 2, "written windows across the end of the ring");
    check(alloc_seq - first_alloc > 2 * SLOTS, "slots reused across batches");
  endtask

  // Credits rx loads while the link is down
  // rx loads the count in every cycle of down and in the cycle after. Each load shows the value
  // of the cycle before: until the partner can have taken the advertisement, the free space less
  // the reserve and that cycle's allocations, clamped, and from then on the advertisement itself.
  int load_checks = 0;
  bit load_fixed = 0;
  // The buffer offers rx no room while its ring is cleared after reset
  bit clear_phase = 1'b0;
  int clear_cycles = 0;
  bit load_down_last = 1'b1;
  bit load_due = 0;
  int load_want_ph = 0;
  int load_want_pd = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int alloc_ph;
      int alloc_pd;
      bit rise;

      // Check the value wanted in the cycle before
      if (load_due) begin
        check(int'(m_fc_load_ph) == load_want_ph && int'(m_fc_load_pd) == load_want_pd, $sformatf(
              "credit load %0d/%0d exp %0d/%0d", m_fc_load_ph, m_fc_load_pd, load_want_ph,
              load_want_pd));
        load_checks++;
      end

      // Work out the value for the next cycle
      alloc_ph = int'(s_pa_valid[0]) + int'(s_pa_valid[1]);
      alloc_pd = (s_pa_valid[0] ? int'(s_pa_units[`MKB_PB_UNITS_W-1:0]) : 0) +
          (s_pa_valid[1] ? int'(s_pa_units[2*`MKB_PB_UNITS_W-1:`MKB_PB_UNITS_W]) : 0);
      rise = down && !load_down_last;
      if (rise) load_fixed = 0;
      if (clear_phase && (room_slots != '0 || room_units != '0)) clear_phase = 1'b0;
      if (clear_phase) begin
        clear_cycles++;
        check(!m_fc_init_valid, "init valid high while no room is offered after reset");
      end
      load_want_ph = clamp(int'(free_slots) - PH_RES - alloc_ph, PH_MIN, PH_MAX);
      load_want_pd = clamp(int'(free_units) - PD_RES - alloc_pd, PD_MIN, PD_MAX);
      if (!rise && (load_fixed || port_init_valid)) begin
        load_want_ph = int'(m_fc_init_ph);
        load_want_pd = int'(m_fc_init_pd);
      end
      if (down && port_init_valid && !rise) load_fixed = 1;
      load_due = down;
      load_down_last = down;
    end else begin
      load_due = 0;
    end
  end

  // Receive side and posted buffer together
  bit pair_done;
  int pair_passed;
  int pair_failed;

  pbuf_rx_pair u_pair (
      .done  (pair_done),
      .passed(pair_passed),
      .failed(pair_failed)
  );

  // SECDED codec alone
  logic [63:0] codec_data;
  logic [7:0] codec_check;
  logic [63:0] codec_rx_data;
  logic [7:0] codec_rx_check;
  logic [63:0] codec_out;
  logic codec_single;
  logic codec_double;

  mkb_secded_enc u_codec_enc (
      .data (codec_data),
      .check(codec_check)
  );

  mkb_secded_dec u_codec_dec (
      .data      (codec_rx_data),
      .check     (codec_rx_check),
      .data_out  (codec_out),
      .single_err(codec_single),
      .double_err(codec_double)
  );

  task automatic codec_test();
    logic [71:0] word;
    logic [71:0] bad;
    int singles_ok;
    int doubles_ok;
    int clean_ok;
    singles_ok = 0;
    doubles_ok = 0;
    clean_ok   = 0;
    for (int trial = 0; trial < 40; trial++) begin
      codec_data = (trial == 0) ? 64'd0 : (trial == 1) ? '1 : {$urandom, $urandom};
      #1;
      word = {codec_check, codec_data};
      codec_rx_data = word[63:0];
      codec_rx_check = word[71:64];
      #1;
      if (codec_out == codec_data && !codec_single && !codec_double) clean_ok++;
      for (int b = 0; b < 72; b++) begin
        bad = word;
        bad[b] = ~bad[b];
        codec_rx_data = bad[63:0];
        codec_rx_check = bad[71:64];
        #1;
        if (codec_out == codec_data && codec_single && !codec_double) singles_ok++;
      end
      for (int d = 0; d < 500; d++) begin
        int b1;
        int b2;
        b1 = rnd(0, 71);
        b2 = (b1 + rnd(1, 71)) % 72;
        bad = word;
        bad[b1] = ~bad[b1];
        bad[b2] = ~bad[b2];
        codec_rx_data = bad[63:0];
        codec_rx_check = bad[71:64];
        #1;
        if (codec_double && !codec_single) doubles_ok++;
      end
    end
    check(clean_ok == 40, "codec clean words");
    check(singles_ok == 40 * 72, $sformatf(
          "codec single-bit corrections %0d of %0d", singles_ok, 40 * 72));
    check(doubles_ok == 40 * 500, $sformatf(
          "codec double-bit detections %0d of %0d", doubles_ok, 40 * 500));
    $display("tb_mkb_pbuf: codec %0d single-bit and %0d double-bit cases checked", singles_ok,
             doubles_ok);
  endtask

  // Main sequence
  int quiet_drops[4] = '{0, 1, 32, 256};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mkb_pbuf: seed %0d", seed);
    for (int k = 0; k < 128; k++) begin
      line_err[k] = 0;
      line_leave_cycle[k] = NEVER;
    end
    for (int k = 0; k < SLOTS; k++) slot_model[k].live = 0;
    drive_idle();
    s_rd_valid = 1'b0;
    s_rd_line = '0;
    s_rd_last_dw = '0;
    s_rd_slot = '0;
    s_rd_hold = 1'b0;
    s_rd_rotate = 2'd0;
    down = 1'b1;
    func_reset = 1'b0;
    rst_n = 1'b0;

    $display("tb_mkb_pbuf: codec check");
    codec_test();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_mkb_pbuf: reset released");
    check(free_slots == 7'(SLOTS) && free_units == 11'(UNITS), "free space after reset");
    check(room_slots == '0 && room_units == '0, "room offered while the ring is cleared after reset");
    clear_phase = 1'b1;
    check(m_evt == '0, "no event in the first cycle after reset");
    step();
    check(m_evt == '0, "no event in the second cycle after reset");
    check(!m_fc_init_valid, "init valid held low while the RAM is cleared");

    link_cycle(140, 1);
    check(!clear_phase && clear_cycles <= 160 && room_slots == 7'(SLOTS) && room_units == 11'(UNITS),
          $sformatf("room %0d/%0d offered %0d cycles after reset", room_slots, room_units,
                    clear_cycles));
    check(held_ph == PH_MAX && held_pd == PD_MAX, "first advertisement");

    $display("tb_mkb_pbuf: random traffic with errors and ingress drops");
    traffic_on = 1;
    inject_on = 1;
    inject_write_on = 1;
    drop_pct = 3;
    burst_mode = 1;
    repeat (30000) step();
    drop_pct   = 0;
    traffic_on = 0;
    burst_mode = 0;
    consume_on = 1;
    drain(20000);
    inject_on = 0;
    check(live_slots == 0, "ring drained");
    check(free_slots == 7'(SLOTS) && free_units == 11'(UNITS), "free space at quiescence");
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits at quiescence PH %0d PD %0d", held_ph, held_pd));
    $display("tb_mkb_pbuf: %0d TLPs, %0d reads, %0d single and %0d double injections", n_tlps,
             n_reads, n_inj_single, n_inj_double);

    $display("tb_mkb_pbuf: malformed posted writes at quiescence");
    foreach (quiet_drops[k]) begin
      int ph_before;
      int pd_before;
      oneshot_drop = quiet_drops[k];
      step();
      ph_before = held_ph;
      pd_before = held_pd;
      check(ph_before == PH_MAX - 1 && pd_before == PD_MAX - quiet_drops[k], $sformatf(
            "partner charged for a dropped write of %0d units", quiet_drops[k]));
      repeat (30) step();
      check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
            "credits of a dropped write of %0d units returned, PH %0d PD %0d",
            quiet_drops[k],
            held_ph,
            held_pd
            ));
    end

    $display("tb_mkb_pbuf: old-link writes allocated at a two-cycle down pulse");
    old_write_at_pulse(64, -1, 1'b1);
    old_write_at_pulse(128, 16, 1'b1);
    old_write_at_pulse(0, 1, 1'b1);
    old_write_at_pulse(32, 8, 1'b0);

    $display("tb_mkb_pbuf: old writes drain after the partner took the advertisement");
    drain_after_advertisement(400);
    drain_after_advertisement(3);

    $display("tb_mkb_pbuf: fill the ring and take the link down");
    consume_on = 0;
    truncate_pct = 0;
    null_pct = 0;
    zero_pct = 0;
    traffic_on = 1;
    repeat (3000) step();
    traffic_on = 0;
    repeat (50) step();
    check(held_ph == 0 || held_pd < 32, "partner credits used up");
    link_cycle(8, (SLOTS - live_slots) >= PH_MIN && (UNITS - live_units) >= PD_MIN);

    $display("tb_mkb_pbuf: use the reserve, then a second link-down");
    traffic_on = 1;
    repeat (2000) step();
    traffic_on = 0;
    repeat (50) step();
    $display("tb_mkb_pbuf: free slots %0d, free unit_count %0d", SLOTS - live_slots,
             UNITS - live_units);
    link_cycle(8, (SLOTS - live_slots) >= PH_MIN && (UNITS - live_units) >= PD_MIN);
    if (down) begin
      $display("tb_mkb_pbuf: initialization held back until old writes drain");
      consume_on = 1;
      while (!((SLOTS - live_slots) >= PH_MIN && (UNITS - live_units) >= PD_MIN)) step();
      repeat (4) step();
      check(m_fc_init_valid, "init valid after drain");
      consume_on = 0;
      repeat (40) step();
      link_cycle(4, 1);
    end
    consume_on = 1;
    drain(20000);
    check(live_slots == 0, "ring drained after re-init");
    repeat (200) step();
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits after re-init PH %0d PD %0d", held_ph, held_pd));

    $display("tb_mkb_pbuf: payloads cut short, jumping writes that span lines");
    truncate_pct = 60;
    null_pct = 5;
    zero_pct = 0;
    traffic_on = 1;
    inject_on = 0;
    repeat (6000) step();
    traffic_on = 0;
    consume_on = 1;
    drain(20000);
    check(live_slots == 0, "ring drained after cut payloads");
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits after cut payloads PH %0d PD %0d", held_ph, held_pd));

    $display("tb_mkb_pbuf: second random run, with function resets");
    truncate_pct = 10;
    null_pct = 10;
    zero_pct = 5;
    traffic_on = 1;
    inject_on = 1;
    drop_pct = 3;
    burst_mode = 1;
    func_reset_pct = 3;
    repeat (20000) step();
    func_reset_pct = 0;
    drop_pct   = 0;
    traffic_on = 0;
    burst_mode = 0;
    consume_on = 1;
    drain(20000);
    check(live_slots == 0, "ring drained at the end");
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits at the end PH %0d PD %0d", held_ph, held_pd));
    check(free_slots == 7'(SLOTS) && free_units == 11'(UNITS), "free space at the end");

    $display("tb_mkb_pbuf: writes read before their pop, as for a poisoned write cut through");
    truncate_pct = 5;
    null_pct = 10;
    zero_pct = 0;
    late_pop_pct = 40;
    traffic_on = 1;
    repeat (8000) step();
    traffic_on = 0;
    consume_on = 1;
    drain(20000);
    late_pop_pct = 0;
    $display("tb_mkb_pbuf: %0d slots popped late, %0d line reads before the pop", n_late_pops,
             n_early_reads);
    check(n_late_pops > 20 && n_early_reads > 20, "reads of slots not yet popped exercised");
    check(live_slots == 0, "ring drained after late pops");
    check(held_ph == PH_MAX && held_pd == PD_MAX, $sformatf(
          "credits after late pops PH %0d PD %0d", held_ph, held_pd));

    $display("tb_mkb_pbuf: slots of an earlier link across function resets");
    inject_on = 0;
    old_slots_across_resets();

    $display("tb_mkb_pbuf: partner fills the buffer behind a stalled write");
    inject_on = 0;
    nullified_behind_stall(0, 0);
    $display("tb_mkb_pbuf: one nullified write behind a stalled write");
    nullified_behind_stall(1, 128);
    $display("tb_mkb_pbuf: four nullified writes behind a stalled write");
    nullified_behind_stall(4, 128);
    $display("tb_mkb_pbuf: twelve short nullified writes behind a stalled write");
    nullified_behind_stall(12, 8);
    $display("tb_mkb_pbuf: short writes read while their line is pending in the tail register");
    read_behind_pending_tail(24);
    $display("tb_mkb_pbuf: %0d reads met a pending tail line", pending_reads);
    $display("tb_mkb_pbuf: reads that wait for their payload, the written window across the ring end");
    reads_as_written(6);

    $display(
        "tb_mkb_pbuf: %0d TLPs, %0d reads, %0d freed, ECC events %0d corrected %0d uncorrectable",
        n_tlps, n_reads, n_freed, n_cor, n_uncor);
    $display("tb_mkb_pbuf: spill register held %0d lines at most", max_queue);
    $display("tb_mkb_pbuf: m_hold high %0d cycles, %0d allocations held, %0d settled checks",
             hold_cycles, hold_stalls, hold_checks);
    $display(
        "tb_mkb_pbuf: %0d writes within credits found no room, %0d of them inside the hold latency",
        space_stalls, window_overflows);
    // Leave out the counts of injected errors and internal states on a netlist, which has neither
`ifndef MKB_NETLIST
    check(n_cor > 10 && n_uncor > 10, "too few ECC errors were read back to check the events");
`endif
    $display(
        "tb_mkb_pbuf: %0d posted and %0d non-posted drops, %0d jumping writes, %0d away from a pending tail",
        n_drops, n_np_drops, n_jumps, n_double_push);
    $display("tb_mkb_pbuf: %0d injections at write time, %0d reads found them", n_inj_write,
             n_write_err_seen);
    check(n_drops > 50 && n_np_drops > 10, "ingress drops exercised");
`ifndef MKB_NETLIST
    check(n_double_push > 5, "jumps away from a tail not yet in the RAM exercised");
    check(max_queue <= 1, "spill register stayed within its one line");
    check(n_inj_write > 10 && n_write_err_seen > 5, "injection at write time read back");
`endif
    check(load_checks > 100, "credit load checked while down");
    check(n_old_writes == 7, "old-link writes allocated at a down pulse");
    $display("tb_mkb_pbuf: %0d function reset cycles, %0d slots taken as old", n_func_resets,
             n_old_pops);
    check(n_func_resets > 20 && n_old_pops > 100, "function resets with waiting slots exercised");

    // Collect the receive side pairing
    wait (pair_done);
    $display("tb_mkb_pbuf: rx and pbuf together: %0d passed, %0d failed", pair_passed, pair_failed);
    pass_count += pair_passed;
    fail_count += pair_failed;
    check(pair_passed > 0, "rx and pbuf pairing ran its checks");
    $display("tb_mkb_pbuf: %0d passed, %0d failed", pass_count, fail_count);
    if (fail_count > 0) $fatal(1, "tb_mkb_pbuf failed");
    $finish;
  end

endmodule
