// Markab-NTB posted buffer

`include "mkb_defs.vh"

module mkb_pbuf (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           down,
    input  wire                           func_reset,
    input  wire                           link_down,
    input  wire                           port_init_valid,
    input  wire                           s_pw_valid,
    input  wire [      `MKB_PB_DWP_W-1:0] s_pw_ptr,
    input  wire [                    5:0] s_pw_count,
    input  wire [        `MKB_DATA_W-1:0] s_pw_data,
    input  wire [                    1:0] s_pa_valid,
    input  wire [   2*`MKB_PB_SLOT_W-1:0] s_pa_slot,
    // The lapped unit tail supplies each start, and the checker compares it with this one
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   2*`MKB_PB_UNIT_W-1:0] s_pa_unit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  2*`MKB_PB_UNITS_W-1:0] s_pa_units,
    input  wire [                    1:0] s_pe_valid,
    input  wire [   2*`MKB_PB_SLOT_W-1:0] s_pe_slot,
    input  wire [       2*`MKB_END_W-1:0] s_pe_status,
    output wire [       `MKB_PB_SLOT_W:0] free_slots,
    output wire [       `MKB_PB_UNIT_W:0] free_units,
    input  wire [                    1:0] s_drop_valid,
    input  wire [                    1:0] s_drop_posted,
    input  wire [2*`MKB_DROP_UNITS_W-1:0] s_drop_units,
    input  wire                           s_pd_valid,
    input  wire [     `MKB_PB_SLOT_W-1:0] s_pd_slot,
    input  wire [          `MKB_PD_W-1:0] s_pd_desc,
    output wire                           m_slot_valid,
    output wire [     `MKB_PB_SLOT_W-1:0] m_slot_idx,
    output wire [          `MKB_PD_W-1:0] m_slot_desc,
    output wire [     `MKB_PB_UNIT_W-1:0] m_slot_unit,
    output wire [         `MKB_END_W-1:0] m_slot_end,
    input  wire                           m_slot_pop,
    output wire                           m_popped_old,
    input  wire                           s_disc_valid,
    input  wire [     `MKB_PB_SLOT_W-1:0] s_disc_slot,
    input  wire                           s_odisc_valid,
    input  wire [     `MKB_PB_SLOT_W-1:0] s_odisc_slot,
    input  wire                           s_rd_valid,
    output wire                           s_rd_ready,
    input  wire [     `MKB_PB_LINE_W-1:0] s_rd_line,
    input  wire [                    4:0] s_rd_last_dw,
    input  wire [     `MKB_PB_SLOT_W-1:0] s_rd_slot,
    input  wire                           s_rd_hold,
    input  wire [                    1:0] s_rd_rotate,
    output wire                           m_rd_valid,
    output wire [        `MKB_DATA_W-1:0] m_rd_data,
    output wire [                   15:0] m_rd_uncor,
    output wire                           m_rd_bad,
    input  wire                           s_rel_valid,
    input  wire [     `MKB_PB_SLOT_W-1:0] s_rel_slot,
    output wire [     `MKB_FC_HRET_W-1:0] m_fc_ph_ret,
    output wire [     `MKB_FC_DRET_W-1:0] m_fc_pd_ret,
    output wire [      `MKB_FC_HDR_W-1:0] m_fc_init_ph,
    output wire [     `MKB_FC_DATA_W-1:0] m_fc_init_pd,
    output wire                           m_fc_init_valid,
    output wire [      `MKB_FC_HDR_W-1:0] m_fc_load_ph,
    output wire [     `MKB_FC_DATA_W-1:0] m_fc_load_pd,
    output wire                           m_hold,
    output wire [         `MKB_EVT_N-1:0] m_evt
);

  localparam SLOT_W = `MKB_PB_SLOT_W;
  localparam UNIT_W = `MKB_PB_UNIT_W;
  localparam PTR_W = `MKB_PB_DWP_W;
  localparam LINE_W = `MKB_PB_LINE_W;

  // Delay end status to match the write pipeline, so an end is never seen
  // before the payload written with it has reached the tail register.
  reg [             1:0] pe_valid_d1_reg;
  reg [             1:0] pe_valid_d2_reg;
  reg [    2*SLOT_W-1:0] pe_slot_d1_reg;
  reg [    2*SLOT_W-1:0] pe_slot_d2_reg;
  reg [2*`MKB_END_W-1:0] pe_status_d1_reg;
  reg [2*`MKB_END_W-1:0] pe_status_d2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pe_valid_d1_reg <= 2'b00;
      pe_valid_d2_reg <= 2'b00;
    end else begin
      pe_valid_d1_reg <= s_pe_valid;
      pe_valid_d2_reg <= pe_valid_d1_reg;
    end
  end

  always @(posedge clk) begin
    pe_slot_d1_reg   <= s_pe_slot;
    pe_slot_d2_reg   <= pe_slot_d1_reg;
    pe_status_d1_reg <= s_pe_status;
    pe_status_d2_reg <= pe_status_d1_reg;
  end

  // Read lookups, one cycle ahead
  // A waiting request is looked up again for the next cycle, and so are the line and slot that
  // follow it, because the next read is nearly always of the same or the next line, in the same
  // or the next slot. After a taken read or an idle cycle the last request stands in.
  reg  [LINE_W-1:0] look_line_reg;
  reg  [SLOT_W-1:0] look_slot_reg;
  wire [LINE_W-1:0] look_line = s_rd_valid ? s_rd_line : look_line_reg;
  wire [LINE_W-1:0] look_next_line = look_line + 1'b1;
  wire [SLOT_W-1:0] look_slot = s_rd_valid ? s_rd_slot : look_slot_reg;
  wire [SLOT_W-1:0] look_next_slot = look_slot + 1'b1;
  wire [UNIT_W-2:0] look_start_line;
  wire [`MKB_END_W-1:0] look_end;
  wire [`MKB_END_W-1:0] look_next_end;

  // Slot records
  /* verilator lint_off UNUSEDSIGNAL */
  // Most counters and flags below are read only by the bound checker
  wire [         UNIT_W+1:0] rd_start;
  wire [     `MKB_END_W-1:0] rd_end;
  wire [           SLOT_W:0] alloc_cnt;
  wire [           SLOT_W:0] take_cnt;
  wire [           SLOT_W:0] head_cnt;
  wire [         UNIT_W+1:0] unit_tail;
  wire [         UNIT_W+1:0] unit_head;
  wire [  `MKB_PB_SLOTS-1:0] done_flags;
  wire                       free_valid;
  wire [`MKB_PB_UNITS_W-1:0] freed_units;
  wire [                1:0] alloc_slots;
  wire [           UNIT_W:0] alloc_units;
  wire [                1:0] null_slots;
  wire [           UNIT_W:0] null_units;
  wire [                1:0] end_slots;
  wire [           UNIT_W:0] end_units;
  wire [           SLOT_W:0] null_held;
  /* verilator lint_on UNUSEDSIGNAL */

  mkb_pbuf_slots u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_pa_valid      (s_pa_valid),
      .s_pa_slot       (s_pa_slot),
      .s_pa_units      (s_pa_units),
      .end_valid       (pe_valid_d2_reg),
      .end_slot        (pe_slot_d2_reg),
      .end_status      (pe_status_d2_reg),
      .early_end_valid (s_pe_valid),
      .early_end_slot  (s_pe_slot),
      .early_end_status(s_pe_status),
      .s_pd_valid      (s_pd_valid),
      .s_pd_slot       (s_pd_slot),
      .s_pd_desc       (s_pd_desc),
      .m_slot_pop      (m_slot_pop),
      .s_disc_valid    (s_disc_valid),
      .s_disc_slot     (s_disc_slot),
      .s_odisc_valid   (s_odisc_valid),
      .s_odisc_slot    (s_odisc_slot),
      .s_rel_valid     (s_rel_valid),
      .s_rel_slot      (s_rel_slot),
      .rd_slot         (s_rd_slot),
      .rd_start        (rd_start),
      .rd_end          (rd_end),
      .look_slot0      (look_slot),
      .look_slot1      (look_next_slot),
      .look_start_line (look_start_line),
      .look_end0       (look_end),
      .look_end1       (look_next_end),
      .m_slot_valid    (m_slot_valid),
      .m_slot_idx      (m_slot_idx),
      .m_slot_desc     (m_slot_desc),
      .m_slot_unit     (m_slot_unit),
      .m_slot_end      (m_slot_end),
      .alloc_cnt       (alloc_cnt),
      .take_cnt        (take_cnt),
      .head_cnt        (head_cnt),
      .unit_tail       (unit_tail),
      .unit_head       (unit_head),
      .done_flags      (done_flags),
      .free_valid      (free_valid),
      .free_units      (freed_units),
      .alloc_slots     (alloc_slots),
      .alloc_units     (alloc_units),
      .null_slots      (null_slots),
      .null_units      (null_units),
      .end_slots       (end_slots),
      .end_units       (end_units),
      .null_held       (null_held)
  );

  // Free space
  reg [SLOT_W:0] free_slots_reg;
  reg [UNIT_W:0] free_units_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_slots_reg <= `MKB_PB_SLOTS;
      free_units_reg <= `MKB_PB_UNITS;
    end else begin
      free_slots_reg <= free_slots_reg + {{SLOT_W{1'b0}}, free_valid} - {{(SLOT_W - 1) {1'b0}}, alloc_slots};
      free_units_reg <= free_units_reg
          + (free_valid ? {{(UNIT_W + 1 - `MKB_PB_UNITS_W) {1'b0}}, freed_units} : {(UNIT_W + 1) {1'b0}})
          - alloc_units;
    end
  end

  assign free_slots = free_slots_reg;
  assign free_units = free_units_reg;

  // Enable RAM reads while any slot is live
  // Every read is of a live slot, so the macro enables follow a register and neither the request
  // nor ready drives them. The data of a cycle without a taken read is never used.
  reg rd_live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_live_reg <= 1'b0;
    end else begin
      rd_live_reg <= alloc_cnt + {{(SLOT_W - 1) {1'b0}}, alloc_slots} != head_cnt + {{SLOT_W{1'b0}}, free_valid};
    end
  end

  // Payload ring
  // The write position on its own is read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PTR_W+1:0] write_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  // The merge and queue state is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire             merge_valid;
  wire [PTR_W-1:0] merge_ptr;
  wire [      5:0] merge_count;
  wire             queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             rd_accept;
  wire             rd_bad;
  wire [LINE_W-1:0] rd_line;
  wire [PTR_W+1:0] write_pos_after;
  wire             look_queued;
  wire             look_next_queued;
  // The admission rule on the request as it stands is kept for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire             rd_queued;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             ring_ready;
  wire             ecc_cor;
  wire             ecc_uncor;

  mkb_pbuf_ring u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_pw_valid    (s_pw_valid),
      .s_pw_ptr      (s_pw_ptr),
      .s_pw_count    (s_pw_count),
      .s_pw_data     (s_pw_data),
      .write_pos     (write_pos),
      .merge_valid   (merge_valid),
      .merge_ptr     (merge_ptr),
      .merge_count   (merge_count),
      .queue_overflow(queue_overflow),
      .ready         (ring_ready),
      .rd_accept     (rd_accept),
      .rd_request    (rd_live_reg),
      .rd_line       (rd_line),
      .queue_line    (s_rd_line),
      .rd_rotate     (s_rd_rotate),
      .rd_bad        (rd_bad),
      .rd_queued     (rd_queued),
      .look_line0    (look_line),
      .look_line1    (look_next_line),
      .look_queued0  (look_queued),
      .look_queued1  (look_next_queued),
      .write_pos_after(write_pos_after),
      .m_rd_valid    (m_rd_valid),
      .m_rd_data     (m_rd_data),
      .m_rd_uncor    (m_rd_uncor),
      .m_rd_bad      (m_rd_bad),
      .ecc_cor       (ecc_cor),
      .ecc_uncor     (ecc_uncor)
  );

  // Readable DWs of the looked-up lines in the next cycle
  // Lines are counted from the line of the free head, because every live slot lies in the 4096
  // DWs that follow the head. Only the head line can then hold two laps, once the live units reach
  // into it again, and its count is left at zero while they do. A line in the tail or spill
  // register has none. Only the line of the next head is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UNIT_W+1:0] unit_head_after = unit_head +
      (free_valid ? {{(UNIT_W + 2 - `MKB_PB_UNITS_W) {1'b0}}, freed_units} : {(UNIT_W + 2) {1'b0}});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UNIT_W+1:0] unit_tail_after = unit_tail + {1'b0, alloc_units};
  wire [UNIT_W-2:0] head_line = unit_head_after[UNIT_W+1:3];
  wire [UNIT_W+1:0] live_from_line = unit_tail_after - {head_line, 3'b000};
  wire             wrap = live_from_line > `MKB_PB_UNITS;
  wire [PTR_W+1:0] written_from_head = write_pos_after - {head_line, 5'b00000};
  wire [PTR_W+1:0] written_from_start = write_pos_after - {look_start_line, 5'b00000};

  function [5:0] line_room;
    input [PTR_W+1:0] written;
    input [LINE_W-1:0] line;
    input [LINE_W-1:0] first_line;
    input closed;
    reg [LINE_W-1:0] distance;
    reg [PTR_W+1:0] avail;
    begin
      distance = line - first_line;
      avail = written - {2'b00, distance, 5'b00000};
      if (closed || avail[PTR_W+1]) line_room = 6'd0;
      else if (avail >= 32) line_room = 6'd32;
      else line_room = avail[5:0];
    end
  endfunction

  wire line_closed = look_queued || (wrap && look_line == head_line[LINE_W-1:0]);
  wire next_line_closed = look_next_queued || (wrap && look_next_line == head_line[LINE_W-1:0]);

  // Only whole units of a line count for a new read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] room = line_room(written_from_head, look_line, head_line[LINE_W-1:0], line_closed);
  wire [5:0] next_room = line_room(written_from_head, look_next_line, head_line[LINE_W-1:0], next_line_closed);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] slot_room = line_room(written_from_start, look_line, look_start_line[LINE_W-1:0], look_queued);

  wire known = look_end != `MKB_END_PENDING;
  wire next_known = look_next_end != `MKB_END_PENDING;
  wire bad = look_end == `MKB_END_NULL || look_end == `MKB_END_MALF;
  wire next_bad = look_next_end == `MKB_END_NULL || look_next_end == `MKB_END_MALF;

  // Decide a waiting read for the next cycle from its own slot start
  // The reader keeps a request that is not taken as it is, so the whole admission rule can be
  // applied a cycle ahead. A bad end admits a line that rx never wrote, whose data the reader drops.
  wire wait_ok = (!s_rd_hold || known) && (({1'b0, s_rd_last_dw} < slot_room) || bad);

  // Mark the written units of a line
  // Bit k is set when unit k is written, so the request's unit selects its bit instead of going
  // through a compare on the path to s_rd_ready.
  function [7:0] unit_mask;
    input [3:0] units;
    integer k;
    begin
      unit_mask = 8'd0;
      for (k = 0; k < 8; k = k + 1) begin
        unit_mask[k] = k < units;
      end
    end
  endfunction

  reg [LINE_W-1:0] look_next_line_reg;
  reg [SLOT_W-1:0] look_next_slot_reg;
  reg [       7:0] room_mask_reg;
  reg [       7:0] next_room_mask_reg;
  reg              known_reg;
  reg              next_known_reg;
  reg              bad_reg;
  reg              next_bad_reg;
  reg              wait_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look_line_reg      <= {LINE_W{1'b0}};
      look_next_line_reg <= {{(LINE_W - 1) {1'b0}}, 1'b1};
      look_slot_reg      <= {SLOT_W{1'b0}};
      look_next_slot_reg <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      room_mask_reg      <= 8'd0;
      next_room_mask_reg <= 8'd0;
      known_reg          <= 1'b0;
      next_known_reg     <= 1'b0;
      bad_reg            <= 1'b0;
      next_bad_reg       <= 1'b0;
      wait_ok_reg        <= 1'b0;
    end else begin
      look_line_reg      <= look_line;
      look_next_line_reg <= look_next_line;
      look_slot_reg      <= look_slot;
      look_next_slot_reg <= look_next_slot;
      room_mask_reg      <= unit_mask(room[5:2]);
      next_room_mask_reg <= unit_mask(next_room[5:2]);
      known_reg          <= known;
      next_known_reg     <= next_known;
      bad_reg            <= bad;
      next_bad_reg       <= next_bad;
      wait_ok_reg        <= s_rd_valid && !s_rd_ready && wait_ok;
    end
  end

  // Read admission
  // A new read is taken in its first cycle when its last unit is written in a looked-up line and,
  // if it is held, its end is known for a looked-up slot. Any other read waits a cycle and is then
  // decided in full. Counting whole units keeps the path from the request to ready short.
  wire rd_end_bad = (s_rd_slot == look_slot_reg && bad_reg) || (s_rd_slot == look_next_slot_reg && next_bad_reg);
  wire line_hit = s_rd_line == look_line_reg;
  wire next_line_hit = s_rd_line == look_next_line_reg;
  wire rd_held_ok = !s_rd_hold || (s_rd_slot == look_slot_reg && known_reg) ||
      (s_rd_slot == look_next_slot_reg && next_known_reg);
  wire rd_written = (line_hit && room_mask_reg[s_rd_last_dw[4:2]]) ||
      (next_line_hit && next_room_mask_reg[s_rd_last_dw[4:2]]);

  assign s_rd_ready = rst_n && s_rd_valid && (wait_ok_reg || (rd_written && rd_held_ok));
  assign rd_accept = s_rd_ready;
  assign rd_bad = s_rd_hold && rd_end_bad;

  // Read the looked-up line that the request hit, which keeps the RAM address off the request port
  assign rd_line = next_line_hit ? look_next_line_reg : look_line_reg;

  // Consumption of slots whose end is still pending
  reg [SLOT_W:0] pending_slots_reg;
  reg [UNIT_W:0] pending_units_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_slots_reg <= {(SLOT_W + 1) {1'b0}};
      pending_units_reg <= {(UNIT_W + 1) {1'b0}};
    end else begin
      pending_slots_reg <= pending_slots_reg + {{(SLOT_W - 1) {1'b0}}, alloc_slots} - {{(SLOT_W - 1) {1'b0}}, end_slots};
      pending_units_reg <= pending_units_reg + alloc_units - end_units;
    end
  end

  // Posted TLPs dropped at ingress
  wire [1:0] drop_lane = s_drop_valid & s_drop_posted;
  wire [1:0] drop_slots = {1'b0, drop_lane[0]} + {1'b0, drop_lane[1]};
  wire [UNIT_W:0] drop_units =
      (drop_lane[0] ? {{(UNIT_W + 1 - `MKB_DROP_UNITS_W) {1'b0}}, s_drop_units[`MKB_DROP_UNITS_W-1:0]} :
      {(UNIT_W + 1) {1'b0}}) +
      (drop_lane[1] ? {{(UNIT_W + 1 - `MKB_DROP_UNITS_W) {1'b0}},
      s_drop_units[2*`MKB_DROP_UNITS_W-1:`MKB_DROP_UNITS_W]} : {(UNIT_W + 1) {1'b0}});

  // Reopen the advertisement at every new down of the side
  reg  link_down_prev_reg;
  wire reopen = link_down && !link_down_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_down_prev_reg <= 1'b1;
    end else begin
      link_down_prev_reg <= link_down;
    end
  end

  // Posted header and data credits. Owed and allowed go to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] owed_ph;
  wire [13:0] owed_pd;
  wire [13:0] allowed_ph;
  wire [13:0] allowed_pd;
  wire credit_init;
  wire credit_init_pd;
  wire exposed_ph;
  wire exposed_pd;
  /* verilator lint_on UNUSEDSIGNAL */

  mkb_pbuf_credit #(
      .FREE_W (SLOT_W + 1),
      .ADV_W  (`MKB_FC_HDR_W),
      .RET_W  (`MKB_FC_HRET_W),
      .RESERVE(1),
      .MINIMUM(1),
      .MAXIMUM(63)
  ) u_credit_ph (
      .clk      (clk),
      .rst_n    (rst_n),
      .down     (down),
      .reopen   (reopen),
      .taken    (port_init_valid),
      .free     (free_slots_reg),
      .consume  ({{(SLOT_W - 1) {1'b0}}, alloc_slots}),
      .give_back({{(SLOT_W - 1) {1'b0}}, null_slots}),
      .withheld (pending_slots_reg),
      .dropped  ({{(SLOT_W - 1) {1'b0}}, drop_slots}),
      .ret      (m_fc_ph_ret),
      .adv      (m_fc_init_ph),
      .start    (m_fc_load_ph),
      .owed     (owed_ph),
      .allowed  (allowed_ph),
      .exposed  (exposed_ph),
      .init     (credit_init)
  );

  mkb_pbuf_credit #(
      .FREE_W (UNIT_W + 1),
      .ADV_W  (`MKB_FC_DATA_W),
      .RET_W  (`MKB_FC_DRET_W),
      .RESERVE(32),
      .MINIMUM(32),
      .MAXIMUM(992)
  ) u_credit_pd (
      .clk      (clk),
      .rst_n    (rst_n),
      .down     (down),
      .reopen   (reopen),
      .taken    (port_init_valid),
      .free     (free_units_reg),
      .consume  (alloc_units),
      .give_back(null_units),
      .withheld (pending_units_reg),
      .dropped  (drop_units),
      .ret      (m_fc_pd_ret),
      .adv      (m_fc_init_pd),
      .start    (m_fc_load_pd),
      .owed     (owed_pd),
      .allowed  (allowed_pd),
      .exposed  (exposed_pd),
      .init     (credit_init_pd)
  );

  // Hold the receive stream while nullified writes use the reserve
  // The hold starts as soon as owed reaches into the reserve, not once it exceeds the free space.
  // rx stalls a write within credits that finds no room, so no write is lost without the hold,
  // but stopping the stream early keeps the reserve free for the next advertisement.
  reg hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= null_held != 0 && (exposed_ph || exposed_pd);
    end
  end

  assign m_hold = hold_reg;

  // Mark records of an earlier link
  // Records are taken in allocation order, so the count of those not yet taken when the function
  // is reset marks them. The popped flag lines up with the splitter's report of that record.
  reg  [SLOT_W:0] old_left_reg;
  reg             popped_old_reg;
  wire [SLOT_W:0] waiting_next = alloc_cnt + {{(SLOT_W - 1) {1'b0}}, alloc_slots} - take_cnt -
      {{SLOT_W{1'b0}}, m_slot_pop};
  wire            head_old = func_reset || old_left_reg != {(SLOT_W + 1) {1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      old_left_reg   <= {(SLOT_W + 1) {1'b0}};
      popped_old_reg <= 1'b0;
    end else begin
      if (func_reset) begin
        old_left_reg <= waiting_next;
      end else if (m_slot_pop && head_old) begin
        old_left_reg <= old_left_reg - {{SLOT_W{1'b0}}, 1'b1};
      end
      popped_old_reg <= m_slot_pop && head_old;
    end
  end

  assign m_popped_old = popped_old_reg;

  // Initialization is allowed while the minimum is free and the RAM is cleared
  reg init_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_valid_reg <= 1'b0;
    end else begin
      init_valid_reg <= ring_ready && {1'b0, free_slots_reg} >= `MKB_FC_PH_MIN &&
          {1'b0, free_units_reg} >= `MKB_FC_PD_MIN;
    end
  end

  assign m_fc_init_valid = init_valid_reg;

  // Events
  reg [`MKB_EVT_N-1:0] evt;

  always @(*) begin
    evt = {`MKB_EVT_N{1'b0}};
    evt[`MKB_EVT_ECC_COR] = ecc_cor;
    evt[`MKB_EVT_ECC_UNCOR] = ecc_uncor;
  end

  assign m_evt = evt;

endmodule
