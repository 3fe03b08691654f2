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

  // Room in the dispatch queue
  wire disp_space;
  wire disp_room;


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

  // Take a record only when every kind of record could issue
  // The ready is made from registered state alone, because the record and down arrive late. A
  // record that could go without room, or past pending skips, gone reads or a held parity
  // report, waits with the others. Those waits follow a link down or a parity error only.
  // mkb_order offers no record while down, and one taken then is dropped.
  wire fresh = !held_busy_reg;
  wire reads_gone = gone_count_reg != {(READ_PTR_W + 1) {1'b0}};
  assign s_tx_ready = fresh && disp_room && room && !skip_busy && !reads_gone &&
      !dep_hold_valid_reg;

  // Choose this cycle's work
  wire take = current_valid && s_tx_ready;
  wire rec_skip = rec_hpar_bad || rec_retire;
  wire held_fire = held_busy_reg && !down && room && disp_space;
  wire new_fire = take && !down && !rec_skip && rec_fetch;
  wire pseudo_fire = take && !down && !rec_skip && !rec_fetch;
  wire discard_fire = take && !down && rec_hpar_bad && !rec_retire;
  wire drop_held = down && held_busy_reg && disp_space;
  wire drop_new = take && down;
  wire any_fire = held_fire || new_fire || pseudo_fire || discard_fire || drop_held || drop_new;

  // Read request of the issued slot
  wire [`MKB_PB_LINE_W-1:0] issue_line = held_busy_reg ? held_line_reg : rec_ring_dw[11:5];
  wire [4:0] issue_last_dw = held_busy_reg ? held_line_last : rec_line_last;
  wire [`MKB_PB_SLOT_W-1:0] issue_slot = held_busy_reg ? held_slot_reg : rec_slot;
  wire issue_hold = held_busy_reg ? (held_cut_reg && held_final) : (rec_cut && rec_single);
  wire issue_pbuf = (held_fire && !held_stream_reg) || (new_fire && rec_pbuf);
  wire issue_held_stream = held_fire && held_stream_reg;
  wire held_line = held_busy_reg && held_stream_reg && room;
  wire issue_stream = issue_held_stream || (new_fire && rec_stream);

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

  // Queue the issued slots for their reads and line them up with the read data
  wire line_ready;
  wire slot_valid;
  wire slot_drop;
  wire slot_real;
  wire slot_read;
  wire slot_discard;
  wire slot_first;
  wire slot_cut;
  wire slot_last;
  wire slot_resolve;
  wire [11:0] slot_resolve_pos;
  wire [4:0] slot_rotate;
  wire [11:0] slot_payload_low;
  wire [11:0] slot_payload_high;
  wire [15:0] slot_word_mask;
  wire slot_hold;
  wire [191:0] slot_hdr_words;
  wire [7:0] slot_hdr_pos;
  wire [2:0] slot_hdr_count;
  wire [11:0] slot_end_pos;
  wire [1:0] slot_refund_class;
  wire slot_refund_hdr;
  wire [`MKB_CHG_DATA_W-1:0] slot_refund_data;
  wire slot_write;
  wire [`MKB_DATA_W-1:0] slot_data;
  wire [15:0] slot_uncorrectable;
  wire slot_bad;

  mkb_tx_disp u_disp (
      .clk(clk),
      .rst_n(rst_n),
      .down(down),
      .issue_valid(any_fire),
      .issue_pbuf(issue_pbuf),
      .issue_stream(issue_stream),
      .issue_held_stream(issue_held_stream),
      .held_line(held_line),
      .issue_read(issue_read),
      .issue_release(issue_release),
      .issue_slot(issue_slot),
      .issue_discard(issue_discard),
      .issue_first(issue_first),
      .issue_cut(issue_cut),
      .issue_last(issue_last),
      .issue_resolve(issue_resolve),
      .issue_resolve_pos(issue_resolve_pos),
      .issue_rotate(issue_rotate),
      .issue_payload_low(issue_payload_low),
      .issue_payload_high(issue_payload_high),
      .issue_first_word(issue_first_word),
      .issue_last_word(issue_last_word),
      .issue_hold(issue_hold),
      .issue_hdr_words(rec_hdr_words),
      .issue_hdr_pos(issue_hdr_pos),
      .issue_hdr_count(issue_hdr_count),
      .issue_end_pos(issue_end_pos),
      .issue_refund_class(issue_refund_class),
      .issue_refund_hdr(issue_refund_hdr),
      .issue_refund_data(issue_refund_data),
      .issue_write(issue_write),
      .issue_line(issue_line),
      .issue_last_dw(issue_last_dw),
      .disp_space(disp_space),
      .disp_room(disp_room),
      .disp_live_stream(disp_live_stream),
      .disp_skip_lanes(disp_skip_lanes),
      .s_pl_valid(s_pl_valid),
      .line_ready(line_ready),
      .s_pl_data(s_pl_data),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_line(m_rd_line),
      .m_rd_last_dw(m_rd_last_dw),
      .m_rd_slot(m_rd_slot),
      .m_rd_hold(m_rd_hold),
      .m_rd_rotate(m_rd_rotate),
      .s_rd_data(s_rd_data),
      .s_rd_uncorrectable(s_rd_uncorrectable),
      .s_rd_bad(s_rd_bad),
      .m_release_valid(m_release_valid),
      .m_release_slot(m_release_slot),
      .slot_valid(slot_valid),
      .slot_drop(slot_drop),
      .slot_real(slot_real),
      .slot_read(slot_read),
      .slot_discard(slot_discard),
      .slot_first(slot_first),
      .slot_cut(slot_cut),
      .slot_last(slot_last),
      .slot_resolve(slot_resolve),
      .slot_resolve_pos(slot_resolve_pos),
      .slot_rotate(slot_rotate),
      .slot_payload_low(slot_payload_low),
      .slot_payload_high(slot_payload_high),
      .slot_word_mask(slot_word_mask),
      .slot_hold(slot_hold),
      .slot_hdr_words(slot_hdr_words),
      .slot_hdr_pos(slot_hdr_pos),
      .slot_hdr_count(slot_hdr_count),
      .slot_end_pos(slot_end_pos),
      .slot_refund_class(slot_refund_class),
      .slot_refund_hdr(slot_refund_hdr),
      .slot_refund_data(slot_refund_data),
      .slot_write(slot_write),
      .slot_data(slot_data),
      .slot_uncorrectable(slot_uncorrectable),
      .slot_bad(slot_bad)
  );

  assign s_pl_ready = line_ready || skip_take;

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
      .slot_valid(slot_valid),
      .slot_drop(slot_drop),
      .slot_real(slot_real),
      .slot_read(slot_read),
      .slot_discard(slot_discard),
      .slot_first(slot_first),
      .slot_cut(slot_cut),
      .slot_last(slot_last),
      .slot_resolve(slot_resolve),
      .slot_resolve_pos(slot_resolve_pos),
      .slot_rotate(slot_rotate),
      .slot_payload_low(slot_payload_low),
      .slot_payload_high(slot_payload_high),
      .slot_word_mask(slot_word_mask),
      .slot_hold(slot_hold),
      .slot_hdr_words(slot_hdr_words),
      .slot_hdr_pos(slot_hdr_pos),
      .slot_hdr_count(slot_hdr_count),
      .slot_end_pos(slot_end_pos),
      .slot_refund_class(slot_refund_class),
      .slot_refund_hdr(slot_refund_hdr),
      .slot_refund_data(slot_refund_data),
      .slot_write(slot_write),
      .s_rd_data(slot_data),
      .s_rd_uncorrectable(slot_uncorrectable),
      .s_rd_bad(slot_bad),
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
  wire drain0 = reads_gone;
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

  // Send the reports from a register
  reg [1:0] dep_valid_reg;
  reg [2*`MKB_TAG_W-1:0] dep_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) dep_valid_reg <= 2'b00;
    else dep_valid_reg <= link_dep_valid | {drain1, drain0} | {hold_lane1, hold_lane0};
  end

  always @(posedge clk) begin
    dep_tag_reg <= {
      hold_lane1 ? dep_hold_tag_reg : lane1_read_tag,
      hold_lane0 ? dep_hold_tag_reg : read_tag_reg[read_head_reg]
    };
  end

  assign m_dep_valid = dep_valid_reg;
  assign m_dep_tag = dep_tag_reg;

  // Count forwarded writes thrown away by a link down
  // The last piece of a write from the posted buffer is counted as PEER_DROP on the side it came
  // from if a link down finds it anywhere between issue and the link, because mkb_order counts
  // only the writes still queued there. One whose first beat has left is abandoned on the wire and
  // counted as nullified instead. The drops are reported one a cycle from the second cycle after
  // the down.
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
      drop_owed_reg   <= {(WRITE_LEVEL_W + 1) {1'b0}};
    end else if (down) begin
      write_level_reg <= {WRITE_LEVEL_W{1'b0}};
      drop_owed_reg <= drop_owed_reg + {1'b0, write_level_next} -
          {{WRITE_LEVEL_W{1'b0}}, drop_report};
    end else begin
      write_level_reg <= write_level_next;
      drop_owed_reg   <= drop_owed_reg - {{WRITE_LEVEL_W{1'b0}}, drop_report};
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
