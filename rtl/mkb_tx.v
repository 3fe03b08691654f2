// Egress formatter

`include "mkb_defs.vh"

module mkb_tx #(
    parameter integer QUEUE_BEATS = 9
) (
    input wire clk,
    input wire rst_n,
    input wire down,
    input wire s_tx_valid,
    output wire s_tx_ready,
    input wire [`MKB_Q_W-1:0] s_tx_rec,
    input wire s_skip_valid,
    input wire s_pl_valid,
    output wire s_pl_ready,
    input wire [`MKB_DATA_W-1:0] s_pl_data,
    input wire s_pl_last,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output wire [`MKB_PB_LINE_W-1:0] m_rd_line,
    output wire [4:0] m_rd_last_dw,
    output wire [`MKB_PB_SLOT_W-1:0] m_rd_slot,
    output wire m_rd_hold,
    input wire s_rd_valid,
    input wire [`MKB_DATA_W-1:0] s_rd_data,
    input wire [15:0] s_rd_uncorrectable,
    input wire s_rd_bad,
    output wire m_release_valid,
    output wire [`MKB_PB_SLOT_W-1:0] m_release_slot,
    output wire m_refund_valid,
    output wire [`MKB_CLASS_W-1:0] m_refund_class,
    output wire [`MKB_FC_HDR_W-1:0] m_refund_hdr,
    output wire [`MKB_FC_DATA_W-1:0] m_refund_data,
    output wire [`MKB_DATA_W-1:0] m_tx_data,
    output wire m_tx_valid,
    input wire m_tx_ready,
    output wire [1:0] m_tx_sop,
    output wire [1:0] m_tx_eop,
    output wire [2*`MKB_LASTDW_W-1:0] m_tx_last_dw,
    output wire [1:0] m_tx_nullify,
    output wire [1:0] m_dep_valid,
    output wire [2*`MKB_TAG_W-1:0] m_dep_tag,
    output wire [`MKB_EVT_N-1:0] m_evt,
    output wire [`MKB_EVT_N-1:0] m_evt_local,
    output wire m_log_valid,
    output wire m_log_local,
    output wire [`MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [`MKB_HDR_W-1:0] m_log_hdr
);

  localparam [11:0] RESTART_POS = 12'd32;

  // Reads between issue and the link, at most two per beat of the queue and
  // one per stage before it
  localparam READ_DEPTH = 32;
  localparam READ_PTR_W = 5;

  // Skid register
  // A payload record whose first line is not granted waits here, so that s_tx_ready never
  // depends on m_rd_ready or s_pl_valid. That keeps the read admission of mkb_pbuf off the path
  // back into mkb_order.
  reg skid_valid_reg;
  reg [`MKB_Q_W-1:0] skid_rec_reg;

  wire current_valid = skid_valid_reg || s_tx_valid;
  wire [`MKB_Q_W-1:0] current_rec = skid_valid_reg ? skid_rec_reg : s_tx_rec;

  // The ordering fields are spent in order; response valid is implied by the fixed latency.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    current_rec[`MKB_Q_RCNT], current_rec[`MKB_Q_FENCE], current_rec[`MKB_Q_FDONE], s_rd_valid
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Record fields
  wire [`MKB_HDR_W-1:0] rec_hdr = current_rec[`MKB_Q_HDR];
  wire [`MKB_HPAR_W-1:0] rec_hpar = current_rec[`MKB_Q_HPAR];
  wire [63:0] rec_data = current_rec[`MKB_Q_DATA];
  wire rec_retire = current_rec[`MKB_Q_KIND] == `MKB_KIND_RETIRE;
  wire [`MKB_SRC_W-1:0] rec_src = current_rec[`MKB_Q_SRC];
  wire [`MKB_PB_SLOT_W-1:0] rec_slot = current_rec[`MKB_Q_SLOT];
  wire rec_pbuf = rec_src == `MKB_SRC_PBUF;
  wire rec_stream = rec_src == `MKB_SRC_CPLBUF;
  wire rec_inline = rec_src == `MKB_SRC_INLINE;
  wire rec_fetch = rec_pbuf || rec_stream;
  wire rec_last = current_rec[`MKB_Q_LAST] && rec_pbuf;
  wire rec_cut = current_rec[`MKB_Q_CUT] && rec_pbuf;

  // Completion payload starts at DW0 of its first line
  wire [`MKB_PB_DWP_W-1:0] rec_ring_dw = rec_pbuf ? current_rec[`MKB_Q_RDW] : {`MKB_PB_DWP_W{1'b0}};

  // Decode header
  wire [2:0] rec_fmt = rec_hdr[`MKB_H_FMT];
  wire rec_wide = rec_fmt[0];
  wire [2:0] rec_hdr_len = rec_wide ? 3'd4 : 3'd3;
  wire [9:0] rec_length = rec_hdr[`MKB_H_LEN];
  wire [10:0] rec_data_len = rec_fmt[1] ? {rec_length == 10'd0, rec_length} : 11'd0;
  wire [10:0] rec_payload_len = (rec_src == `MKB_SRC_NONE) ? 11'd0 : rec_data_len;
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
  wire [`MKB_CLASS_W-1:0] rec_refund_class = current_rec[`MKB_Q_CHG_CLS];
  wire rec_refund_hdr = current_rec[`MKB_Q_CHG_HDR];
  wire [`MKB_CHG_DATA_W-1:0] rec_refund_data = current_rec[`MKB_Q_CHG_DATA];

  // Classify by the charge class, which order writes from the queue
  // Posted records made by this side's function count on this side, like completions.
  wire rec_read = rec_refund_class == `MKB_CLASS_NP;
  wire rec_local = (rec_refund_class == `MKB_CLASS_CPL) ||
                   (rec_refund_class == `MKB_CLASS_P && !rec_pbuf);
  wire rec_tag_ok = !(^{rec_hdr[63:32], rec_hpar[1]});
  wire rec_reported = current_rec[`MKB_Q_REPORTED];

  // Issue state
  reg [11:0] next_pos_reg;
  reg held_busy_reg;
  reg [`MKB_PB_LINE_W-1:0] held_line_reg;
  reg [5:0] held_left_reg;
  reg [11:0] held_payload_low_reg;
  reg [4:0] held_rotate_reg;
  reg [4:0] held_tail_reg;
  reg [`MKB_PB_SLOT_W-1:0] held_slot_reg;
  reg held_last_reg;
  reg held_cut_reg;
  reg held_stream_reg;
  reg [11:0] held_resolved_end_reg;
  reg [11:0] held_end_pos_reg;
  reg [1:0] held_refund_class_reg;
  reg held_refund_hdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] held_refund_data_reg;

  wire [6:0] emitted_beat;

  // Lay out the new record
  wire [11:0] start_pos = next_pos_reg;
  wire [11:0] rec_total_len = {9'd0, rec_hdr_len} + {1'b0, rec_payload_len};
  wire [11:0] rec_span = (rec_total_len + 12'd15) & 12'hff0;
  wire [11:0] rec_resolved_end = start_pos + rec_span;
  wire [11:0] rec_end_pos = start_pos + rec_total_len - 12'd1;
  wire [11:0] rec_tail = {7'd0, rec_ring_dw[4:0]} + {1'b0, rec_payload_len} - 12'd1;
  wire rec_single = rec_tail[11:5] == 7'd0;

  wire [4:0] rec_line_last = rec_single ? rec_tail[4:0] : 5'd31;
  wire [11:0] rec_payload_low = start_pos + {9'd0, rec_hdr_len};
  wire [11:0] rec_payload_high = rec_payload_low + {7'd0, rec_line_last - rec_ring_dw[4:0]};
  wire [4:0] rec_rotate = {start_pos[4], 4'd0} + {2'd0, rec_hdr_len} - rec_ring_dw[4:0];
  wire [1:0] rec_inline_count = !rec_inline ? 2'd0 :
                                 (rec_data_len > 11'd2) ? 2'd2 : rec_data_len[1:0];
  wire [2:0] rec_hdr_count = rec_hdr_len + {1'b0, rec_inline_count};
  wire [191:0] rec_hdr_words = rec_wide ? {rec_data[63:32], rec_data[31:0], rec_hdr} :
                                     {32'd0, rec_data[63:32], rec_data[31:0], rec_hdr[95:0]};

  // Lay out the next held line
  wire held_final = held_left_reg == 6'd1;
  wire [4:0] held_line_last = held_final ? held_tail_reg : 5'd31;
  wire [11:0] held_payload_high = held_payload_low_reg + {7'd0, held_line_last};

  // Check room in the beat queue
  // Nine beats is the smallest queue that keeps the link busy. A beat reaches the queue five
  // cycles after its issue and room comes back a cycle after a beat leaves, so full rate needs
  // eight beats in flight plus the spare below. With eight, valid drops inside a TLP, and with
  // seven a 256-byte TLP takes three beats. Completion lines take the path and latency of posted
  // buffer lines, so they need no more.
  wire [6:0] front_beat = held_busy_reg ? held_payload_low_reg[11:5] : next_pos_reg[11:5];
  wire [6:0] ahead = front_beat + 7'd1 - emitted_beat;
  // Leave one beat spare for the half that a cut-through TLP may be moved by after its issue
  wire room = ahead < QUEUE_BEATS[6:0] - 7'd1;

  // Keep a refused read on offer
  // Room can shrink by a beat when a later half shift rounds the emitted count down, so a read
  // already offered stays valid until it is taken. The spare beat covers that shift.
  reg read_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) read_wait_reg <= 1'b0;
    else read_wait_reg <= m_rd_valid && !m_rd_ready && !down;
  end

  // Count completion pieces whose payload lines are skipped
  // A piece dropped here or in mkb_order still has its lines queued in the
  // completion buffer. They are read and thrown away up to their last flag
  // before any later piece may take lines.
  reg [3:0] skip_count_reg;
  reg dep_hold_valid_reg;
  reg [`MKB_TAG_W-1:0] dep_hold_tag_reg;
  reg [`MKB_TAG_W-1:0] read_tag_reg[0:READ_DEPTH-1];
  reg [READ_PTR_W-1:0] read_head_reg;
  reg [READ_PTR_W-1:0] read_tail_reg;
  reg [READ_PTR_W:0] read_level_reg;
  reg [READ_PTR_W:0] gone_count_reg;
  wire skip_busy = skip_count_reg != 4'd0;

  // Choose this cycle's work
  wire fresh = !held_busy_reg;
  wire rec_skip = rec_hpar_bad || rec_retire;
  // A record from the skid register is older than every skipped piece, so it goes first.
  wire new_blocked = rec_stream && skip_busy && !skid_valid_reg;
  wire discard_blocked = rec_read && dep_hold_valid_reg;
  wire read_blocked = rec_read && (gone_count_reg != {(READ_PTR_W + 1) {1'b0}});
  wire want_held = held_busy_reg && !down && (room || read_wait_reg);
  wire want_new = fresh && !down && current_valid && !rec_skip && rec_fetch && !new_blocked &&
                  (room || read_wait_reg);
  wire held_fire = want_held && (held_stream_reg ? s_pl_valid : m_rd_ready);
  wire new_fire = want_new && (rec_stream ? s_pl_valid : m_rd_ready);
  wire pseudo_fire = fresh && !down && current_valid && !rec_skip && !rec_fetch && room &&
                     !read_blocked;
  wire discard_fire = fresh && !down && current_valid && rec_hpar_bad && !rec_retire &&
                      !discard_blocked;
  wire drop_held = down && held_busy_reg;
  wire drop_new = down && fresh && current_valid;
  wire any_fire = held_fire || new_fire || pseudo_fire || discard_fire || drop_held || drop_new;

  assign s_tx_ready = fresh && !skid_valid_reg &&
      (down || rec_retire ||
       (rec_hpar_bad ? !discard_blocked : (room && !new_blocked && !read_blocked)));

  // Park a record whose first line is not on offer
  wire skid_load = s_tx_valid && s_tx_ready && want_new && !new_fire;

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
  assign m_rd_valid = (want_held && !held_stream_reg) || (want_new && rec_pbuf);
  assign m_rd_line = held_busy_reg ? held_line_reg : rec_ring_dw[11:5];
  assign m_rd_last_dw = held_busy_reg ? held_line_last : rec_line_last;
  assign m_rd_slot = held_busy_reg ? held_slot_reg : rec_slot;
  assign m_rd_hold = held_busy_reg ? (held_cut_reg && held_final) : (rec_cut && rec_single);

  // Take completion payload lines
  wire skip_take = skip_busy && !(held_busy_reg && held_stream_reg) &&
                   !(skid_valid_reg && rec_stream);
  wire line_take = (want_held && held_stream_reg) || (want_new && rec_stream);
  // The checker compares the last flag of every line taken with this.
  /* verilator lint_off UNUSEDSIGNAL */
  wire line_last_expected = held_busy_reg ? held_final : rec_single;
  /* verilator lint_on UNUSEDSIGNAL */
  assign s_pl_ready = line_take || skip_take;

  wire skip_own = (discard_fire && rec_stream) || (drop_new && rec_stream && !rec_retire) ||
                  (drop_held && held_stream_reg);
  wire skip_done = skip_take && s_pl_valid && s_pl_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_count_reg <= 4'd0;
    end else begin
      skip_count_reg <= skip_count_reg + {3'd0, s_skip_valid} + {3'd0, skip_own} -
          {3'd0, skip_done};
    end
  end

  // Delay lines to meet the posted buffer's read latency
  reg [`MKB_DATA_W-1:0] line_stage1_reg;
  reg [`MKB_DATA_W-1:0] line_stage2_reg;

  always @(posedge clk) begin
    line_stage1_reg <= s_pl_data;
    line_stage2_reg <= line_stage1_reg;
  end

  // Slot descriptor for the pipeline
  reg m0_valid_next;
  reg m0_drop_next;
  reg m0_real_next;
  reg m0_stream_next;
  reg m0_read_next;
  reg m0_release_next;
  reg [`MKB_PB_SLOT_W-1:0] m0_release_slot_next;
  reg m0_discard_next;
  reg m0_first_next;
  reg m0_cut_next;
  reg m0_last_next;
  reg m0_resolve_next;
  reg [11:0] m0_resolve_pos_next;
  reg [4:0] m0_rotate_next;
  reg [11:0] m0_payload_low_next;
  reg [11:0] m0_payload_high_next;
  reg [3:0] m0_first_word_next;
  reg [3:0] m0_last_word_next;
  reg m0_hold_next;
  reg [7:0] m0_hdr_pos_next;
  reg [2:0] m0_hdr_count_next;
  reg [11:0] m0_end_pos_next;
  reg [1:0] m0_refund_class_next;
  reg m0_refund_hdr_next;
  reg [`MKB_CHG_DATA_W-1:0] m0_refund_data_next;

  always @(*) begin
    m0_valid_next = any_fire;
    m0_drop_next = down;
    m0_real_next = held_fire || new_fire;
    m0_stream_next = held_busy_reg ? held_stream_reg : rec_stream;
    m0_read_next = pseudo_fire && rec_read;
    m0_release_next = 1'b0;
    m0_release_slot_next = held_busy_reg ? held_slot_reg : rec_slot;
    m0_discard_next = discard_fire;
    m0_first_next = new_fire || pseudo_fire;
    m0_cut_next = rec_cut;
    m0_last_next = 1'b0;
    m0_resolve_next = 1'b0;
    m0_resolve_pos_next = next_pos_reg;
    m0_rotate_next = held_busy_reg ? held_rotate_reg : rec_rotate;
    m0_payload_low_next = rec_payload_low;
    m0_payload_high_next = rec_payload_high;
    m0_first_word_next = rec_ring_dw[4:1];
    m0_last_word_next = rec_line_last[4:1];
    m0_hold_next = m_rd_hold;
    m0_hdr_pos_next = start_pos[11:4];
    m0_hdr_count_next = rec_hdr_count;
    m0_end_pos_next = held_busy_reg ? held_end_pos_reg : rec_end_pos;
    m0_refund_class_next = held_busy_reg ? held_refund_class_reg : rec_refund_class;
    m0_refund_hdr_next = held_busy_reg ? held_refund_hdr_reg : rec_refund_hdr;
    m0_refund_data_next = held_busy_reg ? held_refund_data_reg : rec_refund_data;

    if (held_fire) begin
      m0_release_next = held_final && held_last_reg;
      m0_last_next = held_final;
      m0_resolve_next = 1'b1;
      m0_resolve_pos_next = held_final ? held_resolved_end_reg : held_payload_high + 12'd1;
      m0_payload_low_next = held_payload_low_reg;
      m0_payload_high_next = held_payload_high;
      m0_first_word_next = 4'd0;
      m0_last_word_next = held_line_last[4:1];
    end else if (new_fire) begin
      m0_release_next = rec_single && rec_last;
      m0_last_next = rec_single;
      m0_resolve_next = 1'b1;
      m0_resolve_pos_next = rec_single ? rec_resolved_end : rec_payload_high + 12'd1;
    end else if (pseudo_fire) begin
      m0_last_next = 1'b1;
      m0_resolve_next = 1'b1;
      m0_resolve_pos_next = rec_resolved_end;
    end else if (discard_fire) begin
      m0_release_next = rec_pbuf && rec_last;
    end else if (drop_held) begin
      m0_release_next = held_last_reg;
    end else if (drop_new) begin
      m0_release_next = rec_pbuf && rec_last && !rec_retire;
    end
  end

  // Issue state update
  always @(posedge clk) begin
    if (!rst_n) begin
      next_pos_reg  <= 12'd0;
      held_busy_reg <= 1'b0;
    end else if (down) begin
      next_pos_reg  <= RESTART_POS;
      held_busy_reg <= 1'b0;
    end else begin
      if (new_fire || pseudo_fire) next_pos_reg <= rec_resolved_end;
      if (new_fire && !rec_single) held_busy_reg <= 1'b1;
      else if (held_fire && held_final) held_busy_reg <= 1'b0;
    end
  end

  // Held record
  always @(posedge clk) begin
    if (new_fire) begin
      held_line_reg <= rec_ring_dw[11:5] + 7'd1;
      held_left_reg <= rec_tail[10:5];
      held_payload_low_reg <= rec_payload_high + 12'd1;
      held_rotate_reg <= rec_rotate;
      held_tail_reg <= rec_tail[4:0];
      held_slot_reg <= rec_slot;
      held_last_reg <= rec_last;
      held_cut_reg <= rec_cut;
      held_stream_reg <= rec_stream;
      held_resolved_end_reg <= rec_resolved_end;
      held_end_pos_reg <= rec_end_pos;
      held_refund_class_reg <= rec_refund_class;
      held_refund_hdr_reg <= rec_refund_hdr;
      held_refund_data_reg <= rec_refund_data;
    end else if (held_fire) begin
      held_line_reg <= held_line_reg + 7'd1;
      held_left_reg <= held_left_reg - 6'd1;
      held_payload_low_reg <= held_payload_high + 12'd1;
    end
  end

  // Stage M0
  reg m0_valid_reg;
  reg m0_drop_reg;
  reg m0_real_reg;
  reg m0_stream_reg;
  reg m0_read_reg;
  reg m0_release_reg;
  reg [`MKB_PB_SLOT_W-1:0] m0_release_slot_reg;
  reg m0_discard_reg;
  reg m0_first_reg;
  reg m0_cut_reg;
  reg m0_last_reg;
  reg m0_resolve_reg;
  reg [11:0] m0_resolve_pos_reg;
  reg [4:0] m0_rotate_reg;
  reg [11:0] m0_payload_low_reg;
  reg [11:0] m0_payload_high_reg;
  reg [3:0] m0_first_word_reg;
  reg [3:0] m0_last_word_reg;
  reg m0_hold_reg;
  reg [191:0] m0_hdr_words_reg;
  reg [7:0] m0_hdr_pos_reg;
  reg [2:0] m0_hdr_count_reg;
  reg [11:0] m0_end_pos_reg;
  reg [1:0] m0_refund_class_reg;
  reg m0_refund_hdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] m0_refund_data_reg;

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
    m0_stream_reg <= m0_stream_next;
    m0_read_reg <= m0_read_next;
    m0_release_reg <= m0_release_next;
    m0_release_slot_reg <= m0_release_slot_next;
    m0_discard_reg <= m0_discard_next;
    m0_first_reg <= m0_first_next;
    m0_cut_reg <= m0_cut_next;
    m0_last_reg <= m0_last_next;
    m0_resolve_reg <= m0_resolve_next;
    m0_resolve_pos_reg <= m0_resolve_pos_next;
    m0_rotate_reg <= m0_rotate_next;
    m0_payload_low_reg <= m0_payload_low_next;
    m0_payload_high_reg <= m0_payload_high_next;
    m0_first_word_reg <= m0_first_word_next;
    m0_last_word_reg <= m0_last_word_next;
    m0_hold_reg <= m0_hold_next;
    m0_hdr_words_reg <= rec_hdr_words;
    m0_hdr_pos_reg <= m0_hdr_pos_next;
    m0_hdr_count_reg <= m0_hdr_count_next;
    m0_end_pos_reg <= m0_end_pos_next;
    m0_refund_class_reg <= m0_refund_class_next;
    m0_refund_hdr_reg <= m0_refund_hdr_next;
    m0_refund_data_reg <= m0_refund_data_next;
  end

  // Decode used words
  reg [15:0] word_mask;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      word_mask[lane] = (lane >= m0_first_word_reg) && (lane <= m0_last_word_reg);
    end
  end

  // Stage M1, aligned with the read response
  reg m1_valid_reg;
  reg m1_drop_reg;
  reg m1_real_reg;
  reg m1_stream_reg;
  reg m1_read_reg;
  reg m1_release_reg;
  reg [`MKB_PB_SLOT_W-1:0] m1_release_slot_reg;
  reg m1_discard_reg;
  reg m1_first_reg;
  reg m1_cut_reg;
  reg m1_last_reg;
  reg m1_resolve_reg;
  reg [11:0] m1_resolve_pos_reg;
  reg [4:0] m1_rotate_reg;
  reg [11:0] m1_payload_low_reg;
  reg [11:0] m1_payload_high_reg;
  reg [15:0] m1_word_mask_reg;
  reg m1_hold_reg;
  reg [191:0] m1_hdr_words_reg;
  reg [7:0] m1_hdr_pos_reg;
  reg [2:0] m1_hdr_count_reg;
  reg [11:0] m1_end_pos_reg;
  reg [1:0] m1_refund_class_reg;
  reg m1_refund_hdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] m1_refund_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m1_valid_reg   <= 1'b0;
      m1_release_reg <= 1'b0;
    end else begin
      m1_valid_reg   <= m0_valid_reg;
      m1_release_reg <= m0_valid_reg && m0_release_reg;
    end
  end

  always @(posedge clk) begin
    m1_drop_reg <= m0_drop_reg || down;
    m1_real_reg <= m0_real_reg;
    m1_stream_reg <= m0_stream_reg;
    m1_read_reg <= m0_read_reg;
    m1_release_slot_reg <= m0_release_slot_reg;
    m1_discard_reg <= m0_discard_reg;
    m1_first_reg <= m0_first_reg;
    m1_cut_reg <= m0_cut_reg;
    m1_last_reg <= m0_last_reg;
    m1_resolve_reg <= m0_resolve_reg;
    m1_resolve_pos_reg <= m0_resolve_pos_reg;
    m1_rotate_reg <= m0_rotate_reg;
    m1_payload_low_reg <= m0_payload_low_reg;
    m1_payload_high_reg <= m0_payload_high_reg;
    m1_word_mask_reg <= word_mask;
    m1_hold_reg <= m0_hold_reg;
    m1_hdr_words_reg <= m0_hdr_words_reg;
    m1_hdr_pos_reg <= m0_hdr_pos_reg;
    m1_hdr_count_reg <= m0_hdr_count_reg;
    m1_end_pos_reg <= m0_end_pos_reg;
    m1_refund_class_reg <= m0_refund_class_reg;
    m1_refund_hdr_reg <= m0_refund_hdr_reg;
    m1_refund_data_reg <= m0_refund_data_reg;
  end

  // Release a slot once its last line is back
  assign m_release_valid = m1_release_reg;
  assign m_release_slot  = m1_release_slot_reg;

  // Select the payload source
  // Completion lines were checked before their header was released, so they
  // never carry an error into the poison and nullify logic.
  wire [`MKB_DATA_W-1:0] line_data = m1_stream_reg ? line_stage2_reg : s_rd_data;
  wire [15:0] line_uncorrectable = m1_stream_reg ? 16'd0 : s_rd_uncorrectable;
  wire line_bad = !m1_stream_reg && s_rd_bad;
  wire [1:0] link_dep_valid;
  wire [`MKB_EVT_N-1:0] pack_evt;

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
      .slot_read(m1_read_reg),
      .slot_discard(m1_discard_reg),
      .slot_first(m1_first_reg),
      .slot_cut(m1_cut_reg),
      .slot_last(m1_last_reg),
      .slot_resolve(m1_resolve_reg),
      .slot_resolve_pos(m1_resolve_pos_reg),
      .slot_rotate(m1_rotate_reg),
      .slot_payload_low(m1_payload_low_reg),
      .slot_payload_high(m1_payload_high_reg),
      .slot_word_mask(m1_word_mask_reg),
      .slot_hold(m1_hold_reg),
      .slot_hdr_words(m1_hdr_words_reg),
      .slot_hdr_pos(m1_hdr_pos_reg),
      .slot_hdr_count(m1_hdr_count_reg),
      .slot_end_pos(m1_end_pos_reg),
      .slot_refund_class(m1_refund_class_reg),
      .slot_refund_hdr(m1_refund_hdr_reg),
      .slot_refund_data(m1_refund_data_reg),
      .s_rd_data(line_data),
      .s_rd_uncorrectable(line_uncorrectable),
      .s_rd_bad(line_bad),
      .emitted_beat(emitted_beat),
      .m_refund_valid(m_refund_valid),
      .m_refund_class(m_refund_class),
      .m_refund_hdr(m_refund_hdr),
      .m_refund_data(m_refund_data),
      .m_tx_data(m_tx_data),
      .m_tx_valid(m_tx_valid),
      .m_tx_ready(m_tx_ready),
      .m_tx_sop(m_tx_sop),
      .m_tx_eop(m_tx_eop),
      .m_tx_last_dw(m_tx_last_dw),
      .m_tx_nullify(m_tx_nullify),
      .m_dep_valid(link_dep_valid),
      .m_evt(pack_evt)
  );

  // Track reads from issue to the link
  // Reads leave in issue order, so the oldest tags here are the ones on the link. A link down
  // throws away every read in the pipeline and the beat queue. Their tags are then reported as
  // gone, two per cycle, so that the tracker can free them, and new reads wait until that ends.
  wire read_push = (pseudo_fire && rec_read) || (drop_new && rec_read && rec_tag_ok && !rec_retire);
  wire drain0 = gone_count_reg != {(READ_PTR_W + 1) {1'b0}};
  wire drain1 = gone_count_reg > {{READ_PTR_W{1'b0}}, 1'b1};
  wire [1:0] read_pops = {1'b0, link_dep_valid[0] || drain0} + {1'b0, link_dep_valid[1] || drain1};
  wire [READ_PTR_W:0] read_level_next = read_level_reg + {{READ_PTR_W{1'b0}}, read_push} -
      {{(READ_PTR_W - 1) {1'b0}}, read_pops};
  wire [READ_PTR_W-1:0] read_second = read_head_reg + {{(READ_PTR_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      read_head_reg  <= {READ_PTR_W{1'b0}};
      read_tail_reg  <= {READ_PTR_W{1'b0}};
      read_level_reg <= {(READ_PTR_W + 1) {1'b0}};
      gone_count_reg <= {(READ_PTR_W + 1) {1'b0}};
    end else begin
      read_head_reg  <= read_head_reg + {{(READ_PTR_W - 2) {1'b0}}, read_pops};
      read_tail_reg  <= read_tail_reg + {{(READ_PTR_W - 1) {1'b0}}, read_push};
      read_level_reg <= read_level_next;
      if (down) begin
        gone_count_reg <= read_level_next;
      end else begin
        gone_count_reg <= gone_count_reg - {{(READ_PTR_W - 1) {1'b0}}, drain0} -
            {{(READ_PTR_W - 1) {1'b0}}, drain1};
      end
    end
  end

  always @(posedge clk) begin
    if (read_push) read_tag_reg[read_tail_reg] <= rec_hdr[`MKB_H_TAG];
  end

  // Report a read discarded for parity as gone
  // Its tag then ends by timeout and quarantine like any read that left. The
  // report waits for a lane that nothing else needs.
  wire hold_lane0 = dep_hold_valid_reg && !drain0 && !link_dep_valid[0];
  wire hold_lane1 = dep_hold_valid_reg && !drain0 && link_dep_valid[0] && !link_dep_valid[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      dep_hold_valid_reg <= 1'b0;
    end else if (discard_fire && rec_read && rec_tag_ok) begin
      dep_hold_valid_reg <= 1'b1;
    end else if (hold_lane0 || hold_lane1) begin
      dep_hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (discard_fire) dep_hold_tag_reg <= rec_hdr[`MKB_H_TAG];
  end

  // Lane 1 of a beat whose half 0 holds no read carries the oldest tag.
  wire lane0_taken = link_dep_valid[0] || drain0;
  wire [`MKB_TAG_W-1:0] lane1_read_tag = lane0_taken ? read_tag_reg[read_second] :
                                                       read_tag_reg[read_head_reg];

  assign m_dep_valid = link_dep_valid | {drain1, drain0} | {hold_lane1, hold_lane0};
  assign m_dep_tag = {
    hold_lane1 ? dep_hold_tag_reg : lane1_read_tag,
    hold_lane0 ? dep_hold_tag_reg : read_tag_reg[read_head_reg]
  };

  // Count and log parity discards on the side the TLP entered
  // A record flagged as reported was already counted and logged by mkb_edit.
  reg parity_evt_reg;
  reg parity_local_reg;
  reg [`MKB_HDR_W-1:0] log_hdr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      parity_evt_reg   <= 1'b0;
      parity_local_reg <= 1'b0;
    end else begin
      parity_evt_reg   <= discard_fire && !rec_local && !rec_reported;
      parity_local_reg <= discard_fire && rec_local && !rec_reported;
    end
  end

  always @(posedge clk) begin
    if (discard_fire) log_hdr_reg <= {rec_wide ? rec_hdr[127:96] : 32'd0, rec_hdr[95:0]};
  end

  reg [`MKB_EVT_N-1:0] evt_vector;
  reg [`MKB_EVT_N-1:0] evt_local_vector;

  always @(*) begin
    evt_vector = pack_evt;
    evt_vector[`MKB_EVT_HDR_PARITY] = parity_evt_reg;
    evt_local_vector = {`MKB_EVT_N{1'b0}};
    evt_local_vector[`MKB_EVT_HDR_PARITY] = parity_local_reg;
  end

  assign m_evt = evt_vector;
  assign m_evt_local = evt_local_vector;
  assign m_log_valid = parity_evt_reg || parity_local_reg;
  assign m_log_local = parity_local_reg;
  assign m_log_code = `MKB_EVT_HDR_PARITY;
  assign m_log_hdr = log_hdr_reg;

endmodule
