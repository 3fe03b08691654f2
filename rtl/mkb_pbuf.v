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
    output wire [       `MKB_PB_SLOT_W:0] room_slots,
    output wire [       `MKB_PB_UNIT_W:0] room_units,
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
  wire                       take_valid;
  wire [         UNIT_W-1:0] take_unit;
  wire [     `MKB_END_W-1:0] take_end;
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
      .m_slot_valid    (m_slot_valid),
      .m_slot_idx      (m_slot_idx),
      .m_slot_desc     (m_slot_desc),
      .m_slot_unit     (m_slot_unit),
      .m_slot_end      (m_slot_end),
      .take_valid      (take_valid),
      .take_unit       (take_unit),
      .take_end        (take_end),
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

  // Payload ring
  // The lap bits of the write position are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PTR_W+1:0] write_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PTR_W+1:0] write_pos_after;
  // The merge and queue state is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire             merge_valid;
  wire [PTR_W-1:0] merge_ptr;
  wire [      5:0] merge_count;
  wire             queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             rd_accept;
  wire             rd_bad;
  wire             rd_queued;
  wire             ring_ready;
  wire             ecc_cor;
  wire             ecc_uncor;

  // Offer rx no room while the ring is cleared after reset. A link that stays up across rst_n
  // keeps its partner's credits, so a write can arrive before the clear ends and must wait.
  assign room_slots = ring_ready ? free_slots_reg : {(SLOT_W + 1) {1'b0}};
  assign room_units = ring_ready ? free_units_reg : {(UNIT_W + 1) {1'b0}};

  mkb_pbuf_ring u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_pw_valid    (s_pw_valid),
      .s_pw_ptr      (s_pw_ptr),
      .s_pw_count    (s_pw_count),
      .s_pw_data     (s_pw_data),
      .write_pos     (write_pos),
      .write_pos_after(write_pos_after),
      .merge_valid   (merge_valid),
      .merge_ptr     (merge_ptr),
      .merge_count   (merge_count),
      .queue_overflow(queue_overflow),
      .ready         (ring_ready),
      .rd_accept     (rd_accept),
      .rd_line       (s_rd_line),
      .rd_rotate     (s_rd_rotate),
      .rd_bad        (rd_bad),
      .rd_queued     (rd_queued),
      .m_rd_valid    (m_rd_valid),
      .m_rd_data     (m_rd_data),
      .m_rd_uncor    (m_rd_uncor),
      .m_rd_bad      (m_rd_bad),
      .ecc_cor       (ecc_cor),
      .ecc_uncor     (ecc_uncor)
  );

  // Classify the written window of the ring
  // Every live slot lies in the 4096 DWs that follow the free head, so a needed DW is written
  // when it lies between the head and the write position. The window is classified a cycle
  // ahead from the next head and write position, which leaves two compares on the request.
  wire [UNIT_W+1:0] unit_head_after = unit_head +
      (free_valid ? {{(UNIT_W + 2 - `MKB_PB_UNITS_W) {1'b0}}, freed_units} : {(UNIT_W + 2) {1'b0}});
  wire [PTR_W+1:0] head_dw_after = {unit_head_after, 2'b00};
  wire [PTR_W+1:0] window_after = write_pos_after - head_dw_after;

  reg window_empty_reg;
  reg window_full_reg;
  reg window_wrap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_empty_reg <= 1'b1;
      window_full_reg  <= 1'b0;
      window_wrap_reg  <= 1'b0;
    end else begin
      window_empty_reg <= window_after[PTR_W+1] || window_after == {(PTR_W + 2) {1'b0}};
      window_full_reg  <= !window_after[PTR_W+1] && window_after[PTR_W];
      window_wrap_reg  <= write_pos_after[PTR_W-1:0] < head_dw_after[PTR_W-1:0];
    end
  end

  // Admit a read whose last DW is written
  wire [PTR_W-1:0] need_dw = {s_rd_line, s_rd_last_dw};
  wire [PTR_W-1:0] head_dw = {unit_head[UNIT_W-1:0], 2'b00};
  wire             past_head = need_dw >= head_dw;
  wire             below_write = need_dw < write_pos[PTR_W-1:0];
  wire             rd_written = window_full_reg || (!window_empty_reg &&
      (window_wrap_reg ? (past_head || below_write) : (past_head && below_write)));
  wire             rd_end_known = rd_end != `MKB_END_PENDING;
  wire             rd_end_bad = rd_end == `MKB_END_NULL || rd_end == `MKB_END_MALF;
  wire             rd_ok = (rd_written && !rd_queued) || rd_end_bad;

  // A bad end admits a line rx never wrote, and its data is dropped by the
  // reader. Ready is qualified by valid because the descriptor of an idle
  // s_rd_slot may never have been written, and ready must be known from reset.
  assign s_rd_ready = rst_n && s_rd_valid && (s_rd_hold ? (rd_end_known && rd_ok) : rd_ok);
  assign rd_accept = s_rd_valid && s_rd_ready;
  assign rd_bad = s_rd_hold && rd_end_bad;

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
