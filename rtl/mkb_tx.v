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
    output wire [1:0] m_rd_rotate,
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

  // Forwarded writes between issue and the link, at most two per beat of the queue and one per
  // stage before it
  localparam WRITE_LEVEL_W = 6;

  wire current_valid = s_tx_valid;
  wire [`MKB_Q_W-1:0] current_rec = s_tx_rec;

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
  // eight beats in flight plus the spare below. Completion lines take the path and latency of
  // posted buffer lines, so they need no more.
  wire [6:0] front_beat = held_busy_reg ? held_payload_low_reg[11:5] : next_pos_reg[11:5];
  wire [6:0] ahead = front_beat + 7'd1 - emitted_beat;
  // Leave one beat spare for the half that a cut-through TLP may be moved by after its issue
  wire room = ahead < QUEUE_BEATS[6:0] - 7'd1;

  // Dispatch queue
  // Issued slots wait here for their posted buffer read or completion line, so that the read
  // request leaves from a register and the issue logic never waits on the posted buffer. Two
  // entries keep one slot a cycle moving while the space check looks only at the registered
  // count. A link down drains it one entry a cycle without reads, so a drop always finds room.
  reg [1:0] disp_count_reg;
  wire disp_space = (disp_count_reg < 2'd2) || (down && disp_count_reg != 2'd0);

  // Skip and read tracking state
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
  wire new_blocked = rec_stream && skip_busy;
  wire discard_blocked = rec_read && dep_hold_valid_reg;
  wire read_blocked = rec_read && (gone_count_reg != {(READ_PTR_W + 1) {1'b0}});
  wire held_fire = held_busy_reg && !down && room && disp_space;
  wire new_fire = fresh && !down && current_valid && !rec_skip && rec_fetch && !new_blocked &&
                  room && disp_space;
  wire pseudo_fire = fresh && !down && current_valid && !rec_skip && !rec_fetch && room &&
                     !read_blocked && disp_space;
  wire discard_fire = fresh && !down && current_valid && rec_hpar_bad && !rec_retire &&
                      !discard_blocked && disp_space;
  wire drop_held = down && held_busy_reg && disp_space;
  wire drop_new = down && fresh && current_valid && disp_space;
  wire any_fire = held_fire || new_fire || pseudo_fire || discard_fire || drop_held || drop_new;

  assign s_tx_ready = fresh && disp_space &&
      (down || rec_retire ||
       (rec_hpar_bad ? !discard_blocked : (room && !new_blocked && !read_blocked)));

  // Read request of the issued slot
  wire [`MKB_PB_LINE_W-1:0] issue_line = held_busy_reg ? held_line_reg : rec_ring_dw[11:5];
  wire [4:0] issue_last_dw = held_busy_reg ? held_line_last : rec_line_last;
  wire [`MKB_PB_SLOT_W-1:0] issue_slot = held_busy_reg ? held_slot_reg : rec_slot;
  wire issue_hold = held_busy_reg ? (held_cut_reg && held_final) : (rec_cut && rec_single);
  wire issue_pbuf = (held_fire && !held_stream_reg) || (new_fire && rec_pbuf);
  wire issue_stream = (held_fire && held_stream_reg) || (new_fire && rec_stream);

  // The checker compares the last flag of every line taken with this.
  /* verilator lint_off UNUSEDSIGNAL */
  wire line_last_expected;
  /* verilator lint_on UNUSEDSIGNAL */

  // Skip lines of dropped completion pieces
  // A piece dropped here or in mkb_order still has its lines queued in the completion buffer.
  // They are read and thrown away up to their last flag before any later piece may take lines.
  // A link down also drops the lines still in the dispatch queue, and each piece whose last
  // line is among them adds a skip. A held piece adds its own.
  wire [1:0] disp_live_stream;
  wire [1:0] disp_skip_lanes;
  wire skip_take = skip_busy && !(held_busy_reg && held_stream_reg) && (disp_live_stream == 2'b00);
  wire skip_own = (discard_fire && rec_stream) || (drop_new && rec_stream && !rec_retire) ||
                  (drop_held && held_stream_reg);
  wire skip_done = skip_take && s_pl_valid && s_pl_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_count_reg <= 4'd0;
    end else begin
      skip_count_reg <= skip_count_reg + {3'd0, s_skip_valid} + {3'd0, skip_own} +
          {3'd0, disp_skip_lanes[0]} + {3'd0, disp_skip_lanes[1]} - {3'd0, skip_done};
    end
  end

  // Slot descriptor of the issued slot
  reg issue_read;
  reg issue_write;
  reg issue_release;
  reg issue_discard;
  reg issue_first;
  reg issue_cut;
  reg issue_last;
  reg issue_resolve;
  reg [11:0] issue_resolve_pos;
  reg [4:0] issue_rotate;
  reg [11:0] issue_payload_low;
  reg [11:0] issue_payload_high;
  reg [3:0] issue_first_word;
  reg [3:0] issue_last_word;
  reg [7:0] issue_hdr_pos;
  reg [2:0] issue_hdr_count;
  reg [11:0] issue_end_pos;
  reg [1:0] issue_refund_class;
  reg issue_refund_hdr;
  reg [`MKB_CHG_DATA_W-1:0] issue_refund_data;

  always @(*) begin
    issue_read = pseudo_fire && rec_read;
    issue_write = new_fire && rec_last;
    issue_release = 1'b0;
    issue_discard = discard_fire;
    issue_first = new_fire || pseudo_fire;
    issue_cut = rec_cut;
    issue_last = 1'b0;
    issue_resolve = 1'b0;
    issue_resolve_pos = next_pos_reg;
    issue_rotate = held_busy_reg ? held_rotate_reg : rec_rotate;
    issue_payload_low = rec_payload_low;
    issue_payload_high = rec_payload_high;
    issue_first_word = rec_ring_dw[4:1];
    issue_last_word = rec_line_last[4:1];
    issue_hdr_pos = start_pos[11:4];
    issue_hdr_count = rec_hdr_count;
    issue_end_pos = held_busy_reg ? held_end_pos_reg : rec_end_pos;
    issue_refund_class = held_busy_reg ? held_refund_class_reg : rec_refund_class;
    issue_refund_hdr = held_busy_reg ? held_refund_hdr_reg : rec_refund_hdr;
    issue_refund_data = held_busy_reg ? held_refund_data_reg : rec_refund_data;

    if (held_fire) begin
      issue_release = held_final && held_last_reg;
      issue_last = held_final;
      issue_resolve = 1'b1;
      issue_resolve_pos = held_final ? held_resolved_end_reg : held_payload_high + 12'd1;
      issue_payload_low = held_payload_low_reg;
      issue_payload_high = held_payload_high;
      issue_first_word = 4'd0;
      issue_last_word = held_line_last[4:1];
    end else if (new_fire) begin
      issue_release = rec_single && rec_last;
      issue_last = rec_single;
      issue_resolve = 1'b1;
      issue_resolve_pos = rec_single ? rec_resolved_end : rec_payload_high + 12'd1;
    end else if (pseudo_fire) begin
      issue_last = 1'b1;
      issue_resolve = 1'b1;
      issue_resolve_pos = rec_resolved_end;
    end else if (discard_fire) begin
      issue_release = rec_pbuf && rec_last;
    end else if (drop_held) begin
      issue_release = held_last_reg;
    end else if (drop_new) begin
      issue_release = rec_pbuf && rec_last && !rec_retire;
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

  // Dispatch queue entries
  localparam integer ENTRY_W = 2 + 1 + 1 + `MKB_PB_SLOT_W + 1 + 1 + 1 + 1 + 1 + 12 + 5 + 12 + 12 +
      4 + 4 + 1 + 192 + 8 + 3 + 12 + 2 + 1 + `MKB_CHG_DATA_W + 1 + `MKB_PB_LINE_W + 5;

  wire [ENTRY_W-1:0] issue_entry = {
    issue_pbuf,
    issue_stream,
    issue_read,
    issue_release,
    issue_slot,
    issue_discard,
    issue_first,
    issue_cut,
    issue_last,
    issue_resolve,
    issue_resolve_pos,
    issue_rotate,
    issue_payload_low,
    issue_payload_high,
    issue_first_word,
    issue_last_word,
    issue_hold,
    rec_hdr_words,
    issue_hdr_pos,
    issue_hdr_count,
    issue_end_pos,
    issue_refund_class,
    issue_refund_hdr,
    issue_refund_data,
    issue_write,
    issue_line,
    issue_last_dw
  };

  reg [ENTRY_W-1:0] disp_entry_reg[0:1];
  reg [1:0] disp_valid_reg;
  reg [1:0] disp_dropped_reg;
  reg disp_head_reg;
  reg disp_tail_reg;

  // Read the head
  wire head_valid = disp_valid_reg[disp_head_reg];
  wire head_dropped = disp_dropped_reg[disp_head_reg] || down;
  wire [ENTRY_W-1:0] head_entry = disp_entry_reg[disp_head_reg];

  // The head drives the read request and the dispatch, and stage M0 takes the entry through
  // slot_entry, so most head fields have no reader of their own.
  /* verilator lint_off UNUSEDSIGNAL */
  wire head_pbuf;
  wire head_stream;
  wire head_read;
  wire head_release;
  wire [`MKB_PB_SLOT_W-1:0] head_slot;
  wire head_discard;
  wire head_first;
  wire head_cut;
  wire head_last;
  wire head_resolve;
  wire [11:0] head_resolve_pos;
  wire [4:0] head_rotate;
  wire [11:0] head_payload_low;
  wire [11:0] head_payload_high;
  wire [3:0] head_first_word;
  wire [3:0] head_last_word;
  wire head_hold;
  wire [191:0] head_hdr_words;
  wire [7:0] head_hdr_pos;
  wire [2:0] head_hdr_count;
  wire [11:0] head_end_pos;
  wire [1:0] head_refund_class;
  wire head_refund_hdr;
  wire [`MKB_CHG_DATA_W-1:0] head_refund_data;
  wire head_write;
  wire [`MKB_PB_LINE_W-1:0] head_line;
  wire [4:0] head_last_dw;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {
    head_pbuf,
    head_stream,
    head_read,
    head_release,
    head_slot,
    head_discard,
    head_first,
    head_cut,
    head_last,
    head_resolve,
    head_resolve_pos,
    head_rotate,
    head_payload_low,
    head_payload_high,
    head_first_word,
    head_last_word,
    head_hold,
    head_hdr_words,
    head_hdr_pos,
    head_hdr_count,
    head_end_pos,
    head_refund_class,
    head_refund_hdr,
    head_refund_data,
    head_write,
    head_line,
    head_last_dw
  } = head_entry;

  // Skip the queue when it is empty
  // A slot without a posted buffer read goes straight to stage M0 when nothing waits ahead of it,
  // and a completion line on offer is taken in the issue cycle. The slot then reaches the beat
  // queue a cycle earlier than through the queue.
  wire disp_empty = disp_count_reg == 2'd0;
  wire bypass_line = disp_empty && issue_stream;
  wire bypass = disp_empty && any_fire && !issue_pbuf && (!issue_stream || s_pl_valid);
  wire disp_push = any_fire && !bypass;
  wire [ENTRY_W-1:0] slot_entry = bypass ? issue_entry : head_entry;

  /* verilator lint_off UNUSEDSIGNAL */
  wire slot_pbuf;
  /* verilator lint_on UNUSEDSIGNAL */
  wire slot_stream;
  wire slot_read;
  wire slot_release;
  wire [`MKB_PB_SLOT_W-1:0] slot_slot;
  wire slot_discard;
  wire slot_first;
  wire slot_cut;
  wire slot_last;
  wire slot_resolve;
  wire [11:0] slot_resolve_pos;
  wire [4:0] slot_rotate;
  wire [11:0] slot_payload_low;
  wire [11:0] slot_payload_high;
  wire [3:0] slot_first_word;
  wire [3:0] slot_last_word;
  wire slot_hold;
  wire [191:0] slot_hdr_words;
  wire [7:0] slot_hdr_pos;
  wire [2:0] slot_hdr_count;
  wire [11:0] slot_end_pos;
  wire [1:0] slot_refund_class;
  wire slot_refund_hdr;
  wire [`MKB_CHG_DATA_W-1:0] slot_refund_data;
  wire slot_write;
  // The read request fields of a slot are used at the queue head only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MKB_PB_LINE_W-1:0] slot_line;
  wire [4:0] slot_last_dw;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {
    slot_pbuf,
    slot_stream,
    slot_read,
    slot_release,
    slot_slot,
    slot_discard,
    slot_first,
    slot_cut,
    slot_last,
    slot_resolve,
    slot_resolve_pos,
    slot_rotate,
    slot_payload_low,
    slot_payload_high,
    slot_first_word,
    slot_last_word,
    slot_hold,
    slot_hdr_words,
    slot_hdr_pos,
    slot_hdr_count,
    slot_end_pos,
    slot_refund_class,
    slot_refund_hdr,
    slot_refund_data,
    slot_write,
    slot_line,
    slot_last_dw
  } = slot_entry;

  // Dispatch the head once its read is taken or its line is on offer
  wire head_live = head_valid && !head_dropped;
  wire dispatch = head_valid &&
      (!head_live || (head_pbuf ? m_rd_ready : (!head_stream || s_pl_valid)));

  assign m_rd_valid = head_live && head_pbuf;
  assign m_rd_line = head_line;
  assign m_rd_last_dw = head_last_dw;
  assign m_rd_slot = head_slot;
  assign m_rd_hold = head_hold;
  assign m_rd_rotate = head_rotate[3:2];
  assign s_pl_ready = (head_live && head_stream) || bypass_line || skip_take;
  assign line_last_expected = (head_live && head_stream) ? head_last : issue_last;

  // Count the stream lines of each entry that a link down drops
  wire [ENTRY_W-1:0] entry0 = disp_entry_reg[0];
  wire [ENTRY_W-1:0] entry1 = disp_entry_reg[1];
  localparam integer STREAM_BIT = ENTRY_W - 2;
  localparam integer LAST_BIT = ENTRY_W - 4 - `MKB_PB_SLOT_W - 4;

  assign disp_live_stream = {
    disp_valid_reg[1] && !disp_dropped_reg[1] && entry1[STREAM_BIT],
    disp_valid_reg[0] && !disp_dropped_reg[0] && entry0[STREAM_BIT]
  };
  assign disp_skip_lanes = down ? (disp_live_stream & {entry1[LAST_BIT], entry0[LAST_BIT]}) : 2'b00;

  // Update the queue
  always @(posedge clk) begin
    if (!rst_n) begin
      disp_valid_reg <= 2'b00;
      disp_dropped_reg <= 2'b00;
      disp_head_reg <= 1'b0;
      disp_tail_reg <= 1'b0;
      disp_count_reg <= 2'd0;
    end else begin
      if (down) disp_dropped_reg <= disp_valid_reg;
      if (dispatch) begin
        disp_valid_reg[disp_head_reg] <= 1'b0;
        disp_head_reg <= !disp_head_reg;
      end
      if (disp_push) begin
        disp_valid_reg[disp_tail_reg] <= 1'b1;
        disp_dropped_reg[disp_tail_reg] <= down;
        disp_tail_reg <= !disp_tail_reg;
      end
      disp_count_reg <= disp_count_reg + {1'b0, disp_push} - {1'b0, dispatch};
    end
  end

  always @(posedge clk) begin
    if (disp_push) disp_entry_reg[disp_tail_reg] <= issue_entry;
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
  reg m0_write_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m0_valid_reg <= 1'b0;
    end else begin
      m0_valid_reg <= dispatch || bypass;
    end
  end

  always @(posedge clk) begin
    m0_drop_reg <= bypass ? down : head_dropped;
    m0_real_reg <= bypass ? slot_stream : (head_live && (head_pbuf || head_stream));
    m0_stream_reg <= slot_stream;
    m0_read_reg <= slot_read;
    m0_release_reg <= slot_release;
    m0_release_slot_reg <= slot_slot;
    m0_discard_reg <= slot_discard;
    m0_first_reg <= slot_first;
    m0_cut_reg <= slot_cut;
    m0_last_reg <= slot_last;
    m0_resolve_reg <= slot_resolve;
    m0_resolve_pos_reg <= slot_resolve_pos;
    m0_rotate_reg <= slot_rotate;
    m0_payload_low_reg <= slot_payload_low;
    m0_payload_high_reg <= slot_payload_high;
    m0_first_word_reg <= slot_first_word;
    m0_last_word_reg <= slot_last_word;
    m0_hold_reg <= slot_hold;
    m0_hdr_words_reg <= slot_hdr_words;
    m0_hdr_pos_reg <= slot_hdr_pos;
    m0_hdr_count_reg <= slot_hdr_count;
    m0_end_pos_reg <= slot_end_pos;
    m0_refund_class_reg <= slot_refund_class;
    m0_refund_hdr_reg <= slot_refund_hdr;
    m0_refund_data_reg <= slot_refund_data;
    m0_write_reg <= slot_write;
  end

  // Delay completion lines to the posted buffer's read latency
  // The first rotate step, by four DWs, is made here for completion lines and in the posted
  // buffer's correct stage for its own lines.
  reg [`MKB_DATA_W-1:0] line_stage1_reg;
  reg [`MKB_DATA_W-1:0] line_stage2_reg;
  reg [`MKB_DATA_W-1:0] line_rotated;

  always @(*) begin
    case (m0_rotate_reg[3:2])
      2'd0: line_rotated = line_stage1_reg;
      2'd1: line_rotated = {line_stage1_reg[895:0], line_stage1_reg[1023:896]};
      2'd2: line_rotated = {line_stage1_reg[767:0], line_stage1_reg[1023:768]};
      default: line_rotated = {line_stage1_reg[639:0], line_stage1_reg[1023:640]};
    endcase
  end

  always @(posedge clk) begin
    line_stage1_reg <= s_pl_data;
    line_stage2_reg <= line_rotated;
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
  reg m1_write_reg;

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
    m1_write_reg <= m0_write_reg;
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
  wire [1:0] link_write_valid;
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
      .slot_write(m1_write_reg),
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
      .m_write_valid(link_write_valid),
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

  // Count forwarded writes thrown away by a link down
  // The last piece of a write from the posted buffer is counted as PEER_DROP on the side it came
  // from if a link down finds it anywhere between issue and the link, because mkb_order counts
  // only the writes still queued there. One whose first beat has left is nullified instead. The
  // drops are reported one a cycle from the second cycle after the down.
  reg [WRITE_LEVEL_W-1:0] write_level_reg;
  reg [WRITE_LEVEL_W:0] drop_owed_reg;
  reg drop_evt_reg;
  wire write_push = (new_fire && rec_last) || (drop_new && rec_last && !rec_retire);
  wire [1:0] write_pops = {1'b0, link_write_valid[0]} + {1'b0, link_write_valid[1]};
  wire [WRITE_LEVEL_W-1:0] write_level_next = write_level_reg +
      {{(WRITE_LEVEL_W - 1) {1'b0}}, write_push} - {{(WRITE_LEVEL_W - 2) {1'b0}}, write_pops};
  wire drop_report = drop_owed_reg != {(WRITE_LEVEL_W + 1) {1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_level_reg <= {WRITE_LEVEL_W{1'b0}};
      drop_owed_reg <= {(WRITE_LEVEL_W + 1) {1'b0}};
    end else if (down) begin
      write_level_reg <= {WRITE_LEVEL_W{1'b0}};
      drop_owed_reg <= drop_owed_reg + {1'b0, write_level_next} -
          {{WRITE_LEVEL_W{1'b0}}, drop_report};
    end else begin
      write_level_reg <= write_level_next;
      drop_owed_reg <= drop_owed_reg - {{WRITE_LEVEL_W{1'b0}}, drop_report};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) drop_evt_reg <= 1'b0;
    else drop_evt_reg <= drop_report;
  end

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
    evt_vector[`MKB_EVT_PEER_DROP] = drop_evt_reg;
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
