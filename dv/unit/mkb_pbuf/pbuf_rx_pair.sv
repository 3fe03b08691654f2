// Receive side and posted buffer together

`timescale 1ns / 1ps
`include "mkb_defs.vh"

module pbuf_rx_pair (
    output bit done,
    output int passed,
    output int failed
);

  localparam WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic down = 1'b1;
  always #5 clk = ~clk;

  // Stream from the link partner
  logic [`MKB_DATA_W-1:0] s_rx_data = '0;
  logic s_rx_valid = 1'b0;
  wire s_rx_ready;
  logic [1:0] s_rx_sop = '0;
  logic [1:0] s_rx_eop = '0;
  logic [7:0] s_rx_last_dw = '0;
  logic [1:0] s_rx_nullify = '0;
  logic [`MKB_FCFG_W-1:0] fcfg = '0;

  // Advertisement as the data link layer sees it, a cycle after pbuf offers it
  logic port_init_valid = 1'b0;

  // Between rx and pbuf
  wire [`MKB_FENCE_W-1:0] posted_cnt;
  wire m_req_valid;
  wire [`MKB_REQ_W-1:0] m_req_rec;
  wire pw_valid;
  wire [`MKB_PB_DWP_W-1:0] pw_ptr;
  wire [5:0] pw_count;
  wire [`MKB_DATA_W-1:0] pw_data;
  wire [1:0] pa_valid;
  wire [2*`MKB_PB_SLOT_W-1:0] pa_slot;
  wire [2*`MKB_PB_UNIT_W-1:0] pa_unit;
  wire [2*`MKB_PB_UNITS_W-1:0] pa_units;
  wire [1:0] pe_valid;
  wire [2*`MKB_PB_SLOT_W-1:0] pe_slot;
  wire [2*`MKB_END_W-1:0] pe_status;
  wire [`MKB_PB_SLOT_W:0] free_slots;
  wire [`MKB_PB_UNIT_W:0] free_units;
  wire [`MKB_PB_SLOT_W:0] room_slots;
  wire [`MKB_PB_UNIT_W:0] room_units;
  wire [1:0] drop_valid;
  wire [1:0] drop_posted;
  wire [2*`MKB_DROP_UNITS_W-1:0] drop_units;
  wire [`MKB_FC_HRET_W-1:0] ph_ret;
  wire [`MKB_FC_DRET_W-1:0] pd_ret;
  wire [`MKB_FC_HDR_W-1:0] init_ph;
  wire [`MKB_FC_DATA_W-1:0] init_pd;
  wire init_valid;
  wire [`MKB_FC_HDR_W-1:0] load_ph;
  wire [`MKB_FC_DATA_W-1:0] load_pd;
  wire hold;
  wire [`MKB_EVT_N-1:0] rx_evt;
  wire [`MKB_EVT_N-1:0] pbuf_evt;

  // Egress side of pbuf, driven here
  logic pd_valid = 1'b0;
  logic [`MKB_PB_SLOT_W-1:0] pd_slot = '0;
  logic [`MKB_PD_W-1:0] pd_desc = '0;
  wire slot_valid;
  wire [`MKB_PB_SLOT_W-1:0] slot_idx;
  logic slot_pop = 1'b0;
  logic rel_valid = 1'b0;
  logic [`MKB_PB_SLOT_W-1:0] rel_slot = '0;

  // Left open: completions, logs, reads
  /* verilator lint_off PINCONNECTEMPTY */
  mkb_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .flush(down),
      .req_busy(),
      .fcfg(fcfg),
      .retired_cnt(posted_cnt),
      .posted_cnt(posted_cnt),
      .s_rx_data(s_rx_data),
      .s_rx_valid(s_rx_valid),
      .s_rx_ready(s_rx_ready),
      .s_rx_sop(s_rx_sop),
      .s_rx_eop(s_rx_eop),
      .s_rx_last_dw(s_rx_last_dw),
      .s_rx_nullify(s_rx_nullify),
      .m_req_valid(m_req_valid),
      .m_req_ready(1'b1),
      .m_req_rec(m_req_rec),
      .m_pw_valid(pw_valid),
      .m_pw_ptr(pw_ptr),
      .m_pw_count(pw_count),
      .m_pw_data(pw_data),
      .m_pa_valid(pa_valid),
      .m_pa_slot(pa_slot),
      .m_pa_unit(pa_unit),
      .m_pa_units(pa_units),
      .m_pe_valid(pe_valid),
      .m_pe_slot(pe_slot),
      .m_pe_status(pe_status),
      .pfree_slots(room_slots),
      .pfree_units(room_units),
      .pfc_ph_ret(ph_ret),
      .pfc_pd_ret(pd_ret),
      .pfc_load_ph(load_ph),
      .pfc_load_pd(load_pd),
      .m_drop_valid(drop_valid),
      .m_drop_posted(drop_posted),
      .m_drop_units(drop_units),
      .m_cs_valid(),
      .m_cs_hdr(),
      .m_cd_valid(),
      .m_cd_first(),
      .m_cd_last(),
      .m_cd_data(),
      .m_ce_valid(),
      .m_ce_ok(),
      .m_ce_fence(),
      .m_ce_fdone(),
      .pbuf_hold(hold),
      .m_evt(rx_evt),
      .m_log_valid(),
      .m_log_code(),
      .m_log_hdr()
  );

  mkb_pbuf u_pbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .down           (down),
      .func_reset     (1'b0),
      .link_down      (down),
      .port_init_valid(port_init_valid),
      .s_pw_valid     (pw_valid),
      .s_pw_ptr       (pw_ptr),
      .s_pw_count     (pw_count),
      .s_pw_data      (pw_data),
      .s_pa_valid     (pa_valid),
      .s_pa_slot      (pa_slot),
      .s_pa_unit      (pa_unit),
      .s_pa_units     (pa_units),
      .s_pe_valid     (pe_valid),
      .s_pe_slot      (pe_slot),
      .s_pe_status    (pe_status),
      .free_slots     (free_slots),
      .free_units     (free_units),
      .room_slots     (room_slots),
      .room_units     (room_units),
      .s_drop_valid   (drop_valid),
      .s_drop_posted  (drop_posted),
      .s_drop_units   (drop_units),
      .s_pd_valid     (pd_valid),
      .s_pd_slot      (pd_slot),
      .s_pd_desc      (pd_desc),
      .m_slot_valid   (slot_valid),
      .m_slot_idx     (slot_idx),
      .m_slot_desc    (),
      .m_slot_unit    (),
      .m_slot_end     (),
      .m_slot_pop     (slot_pop),
      .m_popped_old   (),
      .s_disc_valid   (1'b0),
      .s_disc_slot    ('0),
      .s_odisc_valid  (1'b0),
      .s_odisc_slot   ('0),
      .s_rd_valid     (1'b0),
      .s_rd_ready     (),
      .s_rd_line      ('0),
      .s_rd_last_dw   ('0),
      .s_rd_slot      ('0),
      .s_rd_hold      (1'b0),
      .s_rd_rotate    (2'd0),
      .m_rd_valid     (),
      .m_rd_data      (),
      .m_rd_uncor     (),
      .m_rd_bad       (),
      .s_rel_valid    (rel_valid),
      .s_rel_slot     (rel_slot),
      .m_fc_ph_ret    (ph_ret),
      .m_fc_pd_ret    (pd_ret),
      .m_fc_init_ph   (init_ph),
      .m_fc_init_pd   (init_pd),
      .m_fc_init_valid(init_valid),
      .m_fc_load_ph   (load_ph),
      .m_fc_load_pd   (load_pd),
      .m_hold         (hold),
      .m_evt          (pbuf_evt)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("pbuf_rx_pair: FAIL at cycle %0d: %s", cycle, what);
      if ($test$plusargs("first_fail")) begin
        $display("tb_mkb_pbuf: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  endtask

  // Partner writes, in sending order
  typedef struct {
    int len;
    bit nullify;
    int first_beat;
  } write_t;
  write_t plan[$];
  write_t sent[$];
  int cycle = 0;

  // Partner credits, charged at each header and given back at a nullified end
  int partner_ph = 0;
  int partner_pd = 0;

  function automatic int credits_of(int len);
    return (len + 3) / 4;
  endfunction

  // Build a 3-DW memory write header
  function automatic logic [95:0] header(int len, int seq);
    logic [31:0] dw0 = '0;
    logic [31:0] dw1 = '0;
    logic [31:0] dw2 = '0;
    dw0[`MKB_H_FMT] = 3'b010;
    dw0[`MKB_H_TYPE] = 5'b00000;
    dw0[`MKB_H_LEN] = 10'(len);
    dw1[31:16] = 16'h0100;
    dw1[15:8] = 8'(seq);
    dw1[3:0] = 4'b1111;
    dw1[7:4] = (len == 1) ? 4'b0000 : 4'b1111;
    dw2 = 32'(seq) << 12;
    return {dw2, dw1, dw0};
  endfunction

  // Words of the TLP now on the wire
  int cur_len = 0;
  int cur_pos = 0;
  int cur_seq = 0;
  bit cur_null = 1'b0;
  logic [95:0] cur_hdr;

  function automatic logic [31:0] word_of(int pos);
    if (pos < 3) return cur_hdr[32*pos+:32];
    return 32'hc0de0000 ^ (cur_seq << 8) ^ pos;
  endfunction

  // Start the next planned write if the partner holds the credits
  function automatic bit start_next();
    if (plan.size() == 0) return 1'b0;
    if (partner_ph < 1 || partner_pd < credits_of(plan[0].len)) return 1'b0;
    partner_ph -= 1;
    partner_pd -= credits_of(plan[0].len);
    cur_len = plan[0].len;
    cur_null = plan[0].nullify;
    cur_pos = 0;
    cur_hdr = header(cur_len, cur_seq);
    plan[0].first_beat = cycle;
    sent.push_back(plan.pop_front());
    return 1'b1;
  endfunction

  // Fill one half from the running TLP, starting a new one at DW0 when allowed
  task automatic fill_half(int half, inout logic [`MKB_DATA_W-1:0] data, inout logic [1:0] sop,
                           inout logic [1:0] eop, inout logic [7:0] last, inout logic [1:0] nul,
                           output bit used);
    int take;
    used = 1'b0;
    if (cur_pos >= cur_len + 3) begin
      if (!start_next()) return;
      sop[half] = 1'b1;
    end
    used = 1'b1;
    take = cur_len + 3 - cur_pos;
    if (take > 16) take = 16;
    for (int d = 0; d < take; d++) data[32*(16*half+d)+:32] = word_of(cur_pos + d);
    cur_pos += take;
    if (cur_pos == cur_len + 3) begin
      eop[half] = 1'b1;
      last[4*half+:4] = 4'(take - 1);
      nul[half] = cur_null;
      cur_seq++;
      // A nullified write is not counted by the partner
      if (cur_null) begin
        partner_ph += 1;
        partner_pd += credits_of(cur_len);
      end
    end
  endtask

  // Offer beats back to back while the partner has writes and credits
  bit taken_last = 1'b0;
  always @(posedge clk) taken_last <= s_rx_valid && s_rx_ready;

  task automatic drive();
    logic [`MKB_DATA_W-1:0] data;
    logic [1:0] sop;
    logic [1:0] eop;
    logic [7:0] last;
    logic [1:0] nul;
    bit used0;
    bit used1;
    if (s_rx_valid && !taken_last) return;
    data  = '0;
    sop   = 2'b00;
    eop   = 2'b00;
    last  = '0;
    nul   = 2'b00;
    used1 = 1'b0;
    fill_half(0, data, sop, eop, last, nul, used0);
    if (used0) fill_half(1, data, sop, eop, last, nul, used1);
    s_rx_valid = used0;
    s_rx_data = data;
    s_rx_sop = sop;
    s_rx_eop = eop;
    s_rx_last_dw = last;
    s_rx_nullify = nul;
  endtask

  always @(posedge clk) port_init_valid <= rst_n && init_valid;

  // Returns reach the partner at once
  always @(posedge clk) begin
    if (rst_n && !down) begin
      partner_ph <= partner_ph + int'(ph_ret);
      partner_pd <= partner_pd + int'(pd_ret);
    end
  end

  // Descriptors, offers and releases as the egress side would give them
  int alloc_seq = 0;
  int held_slot = -1;
  int desc_queue[$];
  int rel_queue[$];
  int stored_ok = 0;
  int stored_null = 0;
  int overflow_events = 0;
  int posted_drops = 0;
  int hold_cycles = 0;
  int stall_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < 2; l++) begin
        if (pa_valid[l]) begin
          desc_queue.push_back(int'(pa_slot[6*l+:6]));
          alloc_seq++;
        end
        if (pe_valid[l] && pe_status[2*l+:2] == `MKB_END_OK) stored_ok++;
        if (pe_valid[l] && pe_status[2*l+:2] == `MKB_END_NULL) stored_null++;
        if (drop_valid[l] && drop_posted[l]) posted_drops++;
      end
      if (rx_evt[`MKB_EVT_RX_OVERFLOW]) overflow_events++;
      if (hold) hold_cycles++;
      if (u_rx.s1_keep && !u_rx.align_parked) stall_cycles++;
    end
  end

  task automatic egress_step();
    pd_valid  = 1'b0;
    slot_pop  = 1'b0;
    rel_valid = 1'b0;
    if (desc_queue.size() > 0) begin
      pd_valid = 1'b1;
      pd_slot  = 6'(desc_queue.pop_front());
      pd_desc  = '0;
    end
    // Release slots taken in earlier cycles
    if (rel_queue.size() > 0) begin
      rel_valid = 1'b1;
      rel_slot  = 6'(rel_queue.pop_front());
    end
    if (slot_valid) begin
      slot_pop = 1'b1;
      if (int'(slot_idx) != held_slot) rel_queue.push_back(int'(slot_idx));
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      check(0, "watchdog");
      done = 1'b1;
      $finish;
    end
    egress_step();
    drive();
  endtask

  // Queue writes
  task automatic plan_write(int len, bit nullify);
    write_t w;
    w.len = len;
    w.nullify = nullify;
    w.first_beat = -1;
    plan.push_back(w);
  endtask

  // Run one case: the oldest write held, the partner left with exactly the credits of two
  // nullified writes, the nullified writes ending close together, then good writes that use
  // every credit given back
  task automatic run_case(string name, int null_first, int null_second, int good_first,
                          int good_len, int fill_len, int want_ph, int want_pd);
    int goods = 1;
    int idle = 0;
    int progress;
    int stall_before = stall_cycles;
    $display("pbuf_rx_pair: %s", name);

    // Send the oldest write, kept until the end
    held_slot = alloc_seq % 64;
    plan_write(16, 1'b0);
    while (plan.size() > 0 || cur_pos < cur_len + 3) step();

    // Fill the buffer, then top up to the wanted credits
    while (partner_ph > want_ph && partner_pd - credits_of(
        fill_len
    ) >= want_pd) begin
      plan_write(fill_len, 1'b0);
      goods++;
      while (plan.size() > 0 || cur_pos < cur_len + 3) step();
      repeat (3) step();
    end
    if (want_pd >= 0 && partner_pd > want_pd) begin
      plan_write(4 * (partner_pd - want_pd), 1'b0);
      goods++;
      while (plan.size() > 0 || cur_pos < cur_len + 3) step();
    end
    repeat (20) step();
    $display("pbuf_rx_pair: partner holds %0d/%0d, free %0d/%0d before the nullified writes",
             partner_ph, partner_pd, free_slots, free_units);

    // Queue two nullified writes and more good ones than the credits cover
    plan_write(null_first, 1'b1);
    plan_write(null_second, 1'b1);
    plan_write(good_first, 1'b0);
    goods++;
    for (int k = 0; k < 40; k++) begin
      plan_write(good_len, 1'b0);
      goods++;
    end
    progress = plan.size();
    while (idle < 200) begin
      step();
      idle = (plan.size() == progress) ? idle + 1 : 0;
      progress = plan.size();
    end
    $display("pbuf_rx_pair: %0d writes wait for credits, partner holds %0d/%0d, free %0d/%0d",
             plan.size(), partner_ph, partner_pd, free_slots, free_units);
    check(plan.size() > 0, {name, ": partner ran out of credits behind the held write"});

    // Release the oldest write and let everything through
    rel_queue.push_back(held_slot);
    held_slot = -1;
    while (plan.size() > 0 || cur_pos < cur_len + 3) step();
    repeat (200) step();
    $display("pbuf_rx_pair: %s stored %0d good and %0d nullified, %0d cycles stalled", name,
             stored_ok, stored_null, stall_cycles - stall_before);
    check(stall_cycles > stall_before, {name, ": rx stalled a write within credits"});
    check(stored_ok == goods, $sformatf("%s: good writes stored %0d of %0d", name, stored_ok, goods
          ));
    check(stored_null == 2, $sformatf("%s: nullified writes ended %0d of 2", name, stored_null));
    check(overflow_events == 0, {name, ": no RX_OVERFLOW"});
    check(posted_drops == 0, {name, ": no posted credit returned for a drop"});
    check(free_slots == 7'd64 && free_units == 11'd1024, {name, ": buffer empty at the end"});
    stored_ok   = 0;
    stored_null = 0;
  endtask

  initial begin
    fcfg[`MKB_FC_MPS] = 3'd2;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (port_init_valid);
    @(negedge clk);
    partner_ph = int'(init_ph);
    partner_pd = int'(init_pd);
    down = 1'b0;
    repeat (4) step();
    $display("pbuf_rx_pair: link up with %0d/%0d credits", partner_ph, partner_pd);

    // Two slots short: nullified writes of two beats, then short writes two per beat
    run_case("slots", 30, 30, 1, 1, 8, 2, -1);
    // 3 units short: nullified writes of 27 and 8 units, then writes of 32 and 3 units
    run_case("units", 108, 29, 125, 12, 96, 0, 35);
    $display("pbuf_rx_pair: %0d cycles of m_hold", hold_cycles);
    done = 1'b1;
  end

endmodule
