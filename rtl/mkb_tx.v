// Egress formatter

`include "mkb_defs.vh"

module mkb_tx (
    input wire clk,
    input wire rst_n,
    input wire down,
    input wire s_tx_valid,
    output wire s_tx_ready,
    input wire [`MKB_Q_W-1:0] s_tx_rec,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output wire [`MKB_PB_LINE_W-1:0] m_rd_line,
    output wire [4:0] m_rd_last_dw,
    output wire [`MKB_PB_SLOT_W-1:0] m_rd_slot,
    output wire m_rd_hold,
    input wire s_rd_valid,
    input wire [`MKB_DATA_W-1:0] s_rd_data,
    input wire [15:0] s_rd_uncor,
    input wire s_rd_bad,
    output wire m_rel_valid,
    output wire [`MKB_PB_SLOT_W-1:0] m_rel_slot,
    output wire m_unc_valid,
    output wire [1:0] m_unc_cls,
    output wire [`MKB_FC_HDR_W-1:0] m_unc_hdr,
    output wire [`MKB_FC_DATA_W-1:0] m_unc_data,
    output wire [`MKB_DATA_W-1:0] m_tx_data,
    output wire m_tx_valid,
    input wire m_tx_ready,
    output wire [1:0] m_tx_sop,
    output wire [1:0] m_tx_eop,
    output wire [2*`MKB_LASTDW_W-1:0] m_tx_last_dw,
    output wire [1:0] m_tx_nullify,
    output wire [`MKB_EVT_N-1:0] m_evt
);

  localparam integer QUEUE_BEATS = 9;
  localparam [11:0] RESTART_POS = 12'd32;

  // Skid register
  // A payload record whose first read is refused waits here, so that s_tx_ready never depends
  // on m_rd_ready. That keeps the read admission of mkb_pbuf off the path back into mkb_order.
  reg skid_valid_reg;
  reg [`MKB_Q_W-1:0] skid_rec_reg;

  wire cur_valid = skid_valid_reg || s_tx_valid;
  wire [`MKB_Q_W-1:0] cur_rec = skid_valid_reg ? skid_rec_reg : s_tx_rec;

  // The ordering fields are spent in order; response valid is implied by the fixed latency.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{cur_rec[`MKB_Q_RCNT], cur_rec[`MKB_Q_FDONE:`MKB_Q_CHG_HDR+1], s_rd_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Record fields
  wire [`MKB_HDR_W-1:0] rec_hdr = cur_rec[`MKB_Q_HDR];
  wire [`MKB_HPAR_W-1:0] rec_hpar = cur_rec[`MKB_Q_HPAR];
  wire [63:0] rec_data = cur_rec[`MKB_Q_DATA];
  wire rec_retire = cur_rec[`MKB_Q_KIND] == `MKB_KIND_RETIRE;
  wire [`MKB_SRC_W-1:0] rec_src = cur_rec[`MKB_Q_SRC];
  wire [`MKB_PB_SLOT_W-1:0] rec_slot = cur_rec[`MKB_Q_SLOT];
  wire rec_last = cur_rec[`MKB_Q_LAST];
  wire rec_cut = cur_rec[`MKB_Q_CUT];
  wire [`MKB_PB_DWP_W-1:0] rec_rdw = cur_rec[`MKB_Q_RDW];

  // Decode header
  wire [2:0] rec_fmt = rec_hdr[`MKB_H_FMT];
  wire rec_wide = rec_fmt[0];
  wire [2:0] rec_hlen = rec_wide ? 3'd4 : 3'd3;
  wire [9:0] rec_lenf = rec_hdr[`MKB_H_LEN];
  wire [10:0] rec_dlen = rec_fmt[1] ? {rec_lenf == 10'd0, rec_lenf} : 11'd0;
  wire rec_pbuf = rec_src == `MKB_SRC_PBUF;
  wire rec_inline = rec_src == `MKB_SRC_INLINE;
  wire [10:0] rec_plen = (rec_src == `MKB_SRC_NONE) ? 11'd0 : rec_dlen;
  // Prefixes never reach the egress queues.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_prefix = rec_fmt[2];
  /* verilator lint_on UNUSEDSIGNAL */

  // Check header parity
  wire rec_hpar_bad = (^{rec_hdr[31:0], rec_hpar[0]}) | (^{rec_hdr[63:32], rec_hpar[1]}) |
                      (^{rec_hdr[95:64], rec_hpar[2]}) |
                      (rec_wide & (^{rec_hdr[127:96], rec_hpar[3]}));

  // Take back what mkb_order charged
  // The charge comes from the record, never from the header, because a header that failed
  // parity may have a wrong Length or Type.
  wire [1:0] rec_ucls = cur_rec[`MKB_Q_CHG_CLS];
  wire rec_uhdr = cur_rec[`MKB_Q_CHG_HDR];
  wire [`MKB_CHG_DATA_W-1:0] rec_udata = cur_rec[`MKB_Q_CHG_DATA];

  // Issue state
  reg [11:0] pnext_reg;
  reg held_busy_reg;
  reg [`MKB_PB_LINE_W-1:0] held_line_reg;
  reg [5:0] held_left_reg;
  reg [11:0] held_plo_reg;
  reg [4:0] held_rot_reg;
  reg [4:0] held_tail_reg;
  reg [`MKB_PB_SLOT_W-1:0] held_slot_reg;
  reg held_last_reg;
  reg held_cut_reg;
  reg [11:0] held_rend_reg;
  reg [11:0] held_epos_reg;
  reg [1:0] held_ucls_reg;
  reg held_uhdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] held_udata_reg;

  wire [6:0] emitted_beat;

  // Lay out the new record
  wire [11:0] start_pos = pnext_reg;
  wire [11:0] rec_tlen = {9'd0, rec_hlen} + {1'b0, rec_plen};
  wire [11:0] rec_span = (rec_tlen + 12'd15) & 12'hff0;
  wire [11:0] rec_rend = start_pos + rec_span;
  wire [11:0] rec_epos = start_pos + rec_tlen - 12'd1;
  wire [11:0] rec_tail = {7'd0, rec_rdw[4:0]} + {1'b0, rec_plen} - 12'd1;
  wire rec_single = rec_tail[11:5] == 7'd0;

  wire [4:0] rec_ll = rec_single ? rec_tail[4:0] : 5'd31;
  wire [11:0] rec_plo = start_pos + {9'd0, rec_hlen};
  wire [11:0] rec_phi = rec_plo + {7'd0, rec_ll - rec_rdw[4:0]};
  wire [4:0] rec_rot = {start_pos[4], 4'd0} + {2'd0, rec_hlen} - rec_rdw[4:0];
  wire [1:0] rec_dcnt = rec_inline ? ((rec_dlen > 11'd2) ? 2'd2 : rec_dlen[1:0]) : 2'd0;
  wire [2:0] rec_hcnt = rec_hlen + {1'b0, rec_dcnt};
  wire [191:0] rec_hvec = rec_wide ? {rec_data[63:32], rec_data[31:0], rec_hdr} :
                                     {32'd0, rec_data[63:32], rec_data[31:0], rec_hdr[95:0]};

  // Lay out the next held line
  wire held_final = held_left_reg == 6'd1;
  wire [4:0] held_ll = held_final ? held_tail_reg : 5'd31;
  wire [11:0] held_phi = held_plo_reg + {7'd0, held_ll};

  // Check room in the beat queue
  wire [6:0] front_beat = held_busy_reg ? held_plo_reg[11:5] : pnext_reg[11:5];
  wire [6:0] ahead = front_beat + 7'd1 - emitted_beat;
  // Leave one beat spare for the half that a cut-through TLP may be moved by after its issue
  wire room = ahead < QUEUE_BEATS[6:0] - 7'd1;

  // Keep a refused read on offer
  // Room can shrink by a beat when a later half shift rounds the emitted count down, so a read
  // already offered stays valid until it is taken. The spare beat covers that shift.
  reg rd_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) rd_wait_reg <= 1'b0;
    else rd_wait_reg <= m_rd_valid && !m_rd_ready && !down;
  end

  // Choose this cycle's work
  wire fresh = !held_busy_reg;
  wire rec_skip = rec_hpar_bad || rec_retire;
  wire want_held = held_busy_reg && !down && (room || rd_wait_reg);
  wire want_new = fresh && !down && cur_valid && !rec_skip && rec_pbuf && (room || rd_wait_reg);
  wire held_fire = want_held && m_rd_ready;
  wire new_fire = want_new && m_rd_ready;
  wire pseudo_fire = fresh && !down && cur_valid && !rec_skip && !rec_pbuf && room;
  wire disc_fire = fresh && !down && cur_valid && rec_hpar_bad && !rec_retire;
  wire drop_held = down && held_busy_reg;
  wire drop_new = down && fresh && cur_valid;
  wire any_fire = held_fire || new_fire || pseudo_fire || disc_fire || drop_held || drop_new;

  assign s_tx_ready = fresh && !skid_valid_reg && (down || rec_skip || room);

  // Park a record whose first read is refused
  wire skid_load = s_tx_valid && s_tx_ready && want_new && !m_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_reg <= 1'b0;
    end else if (skid_load) begin
      skid_valid_reg <= 1'b1;
    end else if (new_fire || down) begin
      skid_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (skid_load) skid_rec_reg <= s_tx_rec;
  end

  // The first read leaves in the acceptance cycle, straight from the record, to save a cycle.
  assign m_rd_valid = want_held || want_new;
  assign m_rd_line = held_busy_reg ? held_line_reg : rec_rdw[11:5];
  assign m_rd_last_dw = held_busy_reg ? held_ll : rec_ll;
  assign m_rd_slot = held_busy_reg ? held_slot_reg : rec_slot;
  assign m_rd_hold = held_busy_reg ? (held_cut_reg && held_final) : (rec_cut && rec_single);

  // Slot descriptor for the pipeline
  reg m0_valid_next;
  reg m0_drop_next;
  reg m0_real_next;
  reg m0_rel_next;
  reg [`MKB_PB_SLOT_W-1:0] m0_relslot_next;
  reg m0_disc_next;
  reg m0_first_next;
  reg m0_cut_next;
  reg m0_last_next;
  reg m0_rset_next;
  reg [11:0] m0_rafter_next;
  reg [4:0] m0_rot_next;
  reg [11:0] m0_plo_next;
  reg [11:0] m0_phi_next;
  reg [3:0] m0_fw_next;
  reg [3:0] m0_lw_next;
  reg m0_hold_next;
  reg [7:0] m0_hpos_next;
  reg [2:0] m0_hcnt_next;
  reg [11:0] m0_epos_next;
  reg [1:0] m0_ucls_next;
  reg m0_uhdr_next;
  reg [`MKB_CHG_DATA_W-1:0] m0_udata_next;

  always @(*) begin
    m0_valid_next = any_fire;
    m0_drop_next = down;
    m0_real_next = held_fire || new_fire;
    m0_rel_next = 1'b0;
    m0_relslot_next = held_busy_reg ? held_slot_reg : rec_slot;
    m0_disc_next = disc_fire;
    m0_first_next = new_fire || pseudo_fire;
    m0_cut_next = rec_cut;
    m0_last_next = 1'b0;
    m0_rset_next = 1'b0;
    m0_rafter_next = pnext_reg;
    m0_rot_next = held_busy_reg ? held_rot_reg : rec_rot;
    m0_plo_next = rec_plo;
    m0_phi_next = rec_phi;
    m0_fw_next = rec_rdw[4:1];
    m0_lw_next = rec_ll[4:1];
    m0_hold_next = m_rd_hold;
    m0_hpos_next = start_pos[11:4];
    m0_hcnt_next = rec_hcnt;
    m0_epos_next = held_busy_reg ? held_epos_reg : rec_epos;
    m0_ucls_next = held_busy_reg ? held_ucls_reg : rec_ucls;
    m0_uhdr_next = held_busy_reg ? held_uhdr_reg : rec_uhdr;
    m0_udata_next = held_busy_reg ? held_udata_reg : rec_udata;

    if (held_fire) begin
      m0_rel_next = held_final && held_last_reg;
      m0_last_next = held_final;
      m0_rset_next = 1'b1;
      m0_rafter_next = held_final ? held_rend_reg : held_phi + 12'd1;
      m0_plo_next = held_plo_reg;
      m0_phi_next = held_phi;
      m0_fw_next = 4'd0;
      m0_lw_next = held_ll[4:1];
    end else if (new_fire) begin
      m0_rel_next = rec_single && rec_last;
      m0_last_next = rec_single;
      m0_rset_next = 1'b1;
      m0_rafter_next = rec_single ? rec_rend : rec_phi + 12'd1;
    end else if (pseudo_fire) begin
      m0_last_next   = 1'b1;
      m0_rset_next   = 1'b1;
      m0_rafter_next = rec_rend;
    end else if (disc_fire) begin
      m0_rel_next = rec_pbuf && rec_last;
    end else if (drop_held) begin
      m0_rel_next = held_last_reg;
    end else if (drop_new) begin
      m0_rel_next = rec_pbuf && rec_last && !rec_retire;
    end
  end

  // Issue state update
  always @(posedge clk) begin
    if (!rst_n) begin
      pnext_reg <= 12'd0;
      held_busy_reg <= 1'b0;
    end else if (down) begin
      pnext_reg <= RESTART_POS;
      held_busy_reg <= 1'b0;
    end else begin
      if (new_fire || pseudo_fire) pnext_reg <= rec_rend;
      if (new_fire && !rec_single) held_busy_reg <= 1'b1;
      else if (held_fire && held_final) held_busy_reg <= 1'b0;
    end
  end

  // Held record
  always @(posedge clk) begin
    if (new_fire) begin
      held_line_reg  <= rec_rdw[11:5] + 7'd1;
      held_left_reg  <= rec_tail[10:5];
      held_plo_reg   <= rec_phi + 12'd1;
      held_rot_reg   <= rec_rot;
      held_tail_reg  <= rec_tail[4:0];
      held_slot_reg  <= rec_slot;
      held_last_reg  <= rec_last;
      held_cut_reg   <= rec_cut;
      held_rend_reg  <= rec_rend;
      held_epos_reg  <= rec_epos;
      held_ucls_reg  <= rec_ucls;
      held_uhdr_reg  <= rec_uhdr;
      held_udata_reg <= rec_udata;
    end else if (held_fire) begin
      held_line_reg <= held_line_reg + 7'd1;
      held_left_reg <= held_left_reg - 6'd1;
      held_plo_reg  <= held_phi + 12'd1;
    end
  end

  // Stage M0
  reg m0_valid_reg;
  reg m0_drop_reg;
  reg m0_real_reg;
  reg m0_rel_reg;
  reg [`MKB_PB_SLOT_W-1:0] m0_relslot_reg;
  reg m0_disc_reg;
  reg m0_first_reg;
  reg m0_cut_reg;
  reg m0_last_reg;
  reg m0_rset_reg;
  reg [11:0] m0_rafter_reg;
  reg [4:0] m0_rot_reg;
  reg [11:0] m0_plo_reg;
  reg [11:0] m0_phi_reg;
  reg [3:0] m0_fw_reg;
  reg [3:0] m0_lw_reg;
  reg m0_hold_reg;
  reg [191:0] m0_hvec_reg;
  reg [7:0] m0_hpos_reg;
  reg [2:0] m0_hcnt_reg;
  reg [11:0] m0_epos_reg;
  reg [1:0] m0_ucls_reg;
  reg m0_uhdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] m0_udata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m0_valid_reg <= 1'b0;
    end else begin
      m0_valid_reg <= m0_valid_next;
    end
  end

  always @(posedge clk) begin
    m0_drop_reg <= m0_drop_next;
    m0_real_reg <= m0_real_next;
    m0_rel_reg <= m0_rel_next;
    m0_relslot_reg <= m0_relslot_next;
    m0_disc_reg <= m0_disc_next;
    m0_first_reg <= m0_first_next;
    m0_cut_reg <= m0_cut_next;
    m0_last_reg <= m0_last_next;
    m0_rset_reg <= m0_rset_next;
    m0_rafter_reg <= m0_rafter_next;
    m0_rot_reg <= m0_rot_next;
    m0_plo_reg <= m0_plo_next;
    m0_phi_reg <= m0_phi_next;
    m0_fw_reg <= m0_fw_next;
    m0_lw_reg <= m0_lw_next;
    m0_hold_reg <= m0_hold_next;
    m0_hvec_reg <= rec_hvec;
    m0_hpos_reg <= m0_hpos_next;
    m0_hcnt_reg <= m0_hcnt_next;
    m0_epos_reg <= m0_epos_next;
    m0_ucls_reg <= m0_ucls_next;
    m0_uhdr_reg <= m0_uhdr_next;
    m0_udata_reg <= m0_udata_next;
  end

  // Decode used words
  reg [15:0] word_mask;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      word_mask[lane] = (lane >= m0_fw_reg) && (lane <= m0_lw_reg);
    end
  end

  // Stage M1, aligned with the read response
  reg m1_valid_reg;
  reg m1_drop_reg;
  reg m1_real_reg;
  reg m1_rel_reg;
  reg [`MKB_PB_SLOT_W-1:0] m1_relslot_reg;
  reg m1_disc_reg;
  reg m1_first_reg;
  reg m1_cut_reg;
  reg m1_last_reg;
  reg m1_rset_reg;
  reg [11:0] m1_rafter_reg;
  reg [4:0] m1_rot_reg;
  reg [11:0] m1_plo_reg;
  reg [11:0] m1_phi_reg;
  reg [15:0] m1_wmask_reg;
  reg m1_hold_reg;
  reg [191:0] m1_hvec_reg;
  reg [7:0] m1_hpos_reg;
  reg [2:0] m1_hcnt_reg;
  reg [11:0] m1_epos_reg;
  reg [1:0] m1_ucls_reg;
  reg m1_uhdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] m1_udata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m1_valid_reg <= 1'b0;
      m1_rel_reg   <= 1'b0;
    end else begin
      m1_valid_reg <= m0_valid_reg;
      m1_rel_reg   <= m0_valid_reg && m0_rel_reg;
    end
  end

  always @(posedge clk) begin
    m1_drop_reg <= m0_drop_reg || down;
    m1_real_reg <= m0_real_reg;
    m1_relslot_reg <= m0_relslot_reg;
    m1_disc_reg <= m0_disc_reg;
    m1_first_reg <= m0_first_reg;
    m1_cut_reg <= m0_cut_reg;
    m1_last_reg <= m0_last_reg;
    m1_rset_reg <= m0_rset_reg;
    m1_rafter_reg <= m0_rafter_reg;
    m1_rot_reg <= m0_rot_reg;
    m1_plo_reg <= m0_plo_reg;
    m1_phi_reg <= m0_phi_reg;
    m1_wmask_reg <= word_mask;
    m1_hold_reg <= m0_hold_reg;
    m1_hvec_reg <= m0_hvec_reg;
    m1_hpos_reg <= m0_hpos_reg;
    m1_hcnt_reg <= m0_hcnt_reg;
    m1_epos_reg <= m0_epos_reg;
    m1_ucls_reg <= m0_ucls_reg;
    m1_uhdr_reg <= m0_uhdr_reg;
    m1_udata_reg <= m0_udata_reg;
  end

  // Release a slot once its last line is back
  assign m_rel_valid = m1_rel_reg;
  assign m_rel_slot  = m1_relslot_reg;

  // Rotate, merge and send
  mkb_tx_pack #(
      .QUEUE_BEATS(QUEUE_BEATS)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .slot_valid(m1_valid_reg),
      .slot_drop(m1_drop_reg),
      .slot_real(m1_real_reg),
      .slot_disc(m1_disc_reg),
      .slot_first(m1_first_reg),
      .slot_cut(m1_cut_reg),
      .slot_last(m1_last_reg),
      .slot_rset(m1_rset_reg),
      .slot_rafter(m1_rafter_reg),
      .slot_rot(m1_rot_reg),
      .slot_plo(m1_plo_reg),
      .slot_phi(m1_phi_reg),
      .slot_wmask(m1_wmask_reg),
      .slot_hold(m1_hold_reg),
      .slot_hvec(m1_hvec_reg),
      .slot_hpos(m1_hpos_reg),
      .slot_hcnt(m1_hcnt_reg),
      .slot_epos(m1_epos_reg),
      .slot_ucls(m1_ucls_reg),
      .slot_uhdr(m1_uhdr_reg),
      .slot_udata(m1_udata_reg),
      .s_rd_data(s_rd_data),
      .s_rd_uncor(s_rd_uncor),
      .s_rd_bad(s_rd_bad),
      .emitted_beat(emitted_beat),
      .m_unc_valid(m_unc_valid),
      .m_unc_cls(m_unc_cls),
      .m_unc_hdr(m_unc_hdr),
      .m_unc_data(m_unc_data),
      .m_tx_data(m_tx_data),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .m_tx_sop(m_tx_sop),
      .m_tx_eop(m_tx_eop),
      .m_tx_last_dw(m_tx_last_dw),
      .m_tx_nullify(m_tx_nullify),
      .m_evt(m_evt)
  );

endmodule
