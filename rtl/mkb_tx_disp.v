// Egress dispatch queue and read stages

`include "mkb_defs.vh"

module mkb_tx_disp (
    input wire clk,
    input wire rst_n,
    input wire down,
    input wire issue_valid,
    input wire issue_pbuf,
    input wire issue_stream,
    input wire issue_held_stream,
    input wire held_line,
    input wire issue_read,
    input wire issue_release,
    input wire [`MKB_PB_SLOT_W-1:0] issue_slot,
    input wire issue_discard,
    input wire issue_first,
    input wire issue_cut,
    input wire issue_last,
    input wire issue_resolve,
    input wire [11:0] issue_resolve_pos,
    input wire [4:0] issue_rotate,
    input wire [11:0] issue_payload_low,
    input wire [11:0] issue_payload_high,
    input wire [3:0] issue_first_word,
    input wire [3:0] issue_last_word,
    input wire issue_hold,
    input wire [191:0] issue_hdr_words,
    input wire [7:0] issue_hdr_pos,
    input wire [2:0] issue_hdr_count,
    input wire [11:0] issue_end_pos,
    input wire [1:0] issue_refund_class,
    input wire issue_refund_hdr,
    input wire [`MKB_CHG_DATA_W-1:0] issue_refund_data,
    input wire issue_write,
    input wire [`MKB_PB_LINE_W-1:0] issue_line,
    input wire [4:0] issue_last_dw,
    output wire disp_space,
    output wire disp_room,
    output wire [1:0] disp_live_stream,
    output wire [1:0] disp_skip_lanes,
    input wire s_pl_valid,
    output wire line_ready,
    input wire [`MKB_DATA_W-1:0] s_pl_data,
    output wire m_rd_valid,
    input wire m_rd_ready,
    output wire [`MKB_PB_LINE_W-1:0] m_rd_line,
    output wire [4:0] m_rd_last_dw,
    output wire [`MKB_PB_SLOT_W-1:0] m_rd_slot,
    output wire m_rd_hold,
    output wire [1:0] m_rd_rotate,
    input wire [`MKB_DATA_W-1:0] s_rd_data,
    input wire [15:0] s_rd_uncorrectable,
    input wire s_rd_bad,
    output wire m_release_valid,
    output wire [`MKB_PB_SLOT_W-1:0] m_release_slot,
    output wire slot_valid,
    output wire slot_drop,
    output wire slot_real,
    output wire slot_read,
    output wire slot_discard,
    output wire slot_first,
    output wire slot_cut,
    output wire slot_last,
    output wire slot_resolve,
    output wire [11:0] slot_resolve_pos,
    output wire [4:0] slot_rotate,
    output wire [11:0] slot_payload_low,
    output wire [11:0] slot_payload_high,
    output wire [15:0] slot_word_mask,
    output wire slot_hold,
    output wire [191:0] slot_hdr_words,
    output wire [7:0] slot_hdr_pos,
    output wire [2:0] slot_hdr_count,
    output wire [11:0] slot_end_pos,
    output wire [1:0] slot_refund_class,
    output wire slot_refund_hdr,
    output wire [`MKB_CHG_DATA_W-1:0] slot_refund_data,
    output wire slot_write,
    output wire [`MKB_DATA_W-1:0] slot_data,
    output wire [15:0] slot_uncorrectable,
    output wire slot_bad
);

  // Dispatch queue
  // Issued slots wait here for their posted buffer read or completion line, so that the read
  // request leaves from a register and the issue logic never waits on the posted buffer. Two
  // entries keep one slot a cycle moving while the space check looks only at the registered
  // count. A link down drains it one entry a cycle without reads, so a drop always finds room.
  reg [1:0] disp_count_reg;

  assign disp_room = disp_count_reg < 2'd2;
  assign disp_space = disp_room || (down && disp_count_reg != 2'd0);

  // The checker compares the last flag of every line taken with this.
  /* verilator lint_off UNUSEDSIGNAL */
  wire line_last_expected;
  /* verilator lint_on UNUSEDSIGNAL */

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
    issue_hdr_words,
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
  wire head_kept = head_valid && !disp_dropped_reg[disp_head_reg];
  wire head_dropped = disp_dropped_reg[disp_head_reg] || down;
  wire [ENTRY_W-1:0] head_entry = disp_entry_reg[disp_head_reg];

  // The head drives the read request and the dispatch, and stage M0 takes the entry through
  // pick_entry, so most head fields have no reader of their own.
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
  // A slot without a posted buffer read or line goes straight to stage M0 when nothing waits
  // ahead of it, and so does a later line of a held completion piece when it is on offer. The
  // slot then reaches the beat queue a cycle earlier than through the queue. The first line of a
  // piece always waits in the queue, so that the line ready never depends on the record on offer.
  wire disp_empty = disp_count_reg == 2'd0;
  wire bypass = disp_empty && issue_valid && !issue_pbuf &&
      (!issue_stream || (issue_held_stream && s_pl_valid));
  wire disp_push = issue_valid && !bypass;
  wire [ENTRY_W-1:0] pick_entry = bypass ? issue_entry : head_entry;

  /* verilator lint_off UNUSEDSIGNAL */
  wire pick_pbuf;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pick_stream;
  wire pick_read;
  wire pick_release;
  wire [`MKB_PB_SLOT_W-1:0] pick_slot;
  wire pick_discard;
  wire pick_first;
  wire pick_cut;
  wire pick_last;
  wire pick_resolve;
  wire [11:0] pick_resolve_pos;
  wire [4:0] pick_rotate;
  wire [11:0] pick_payload_low;
  wire [11:0] pick_payload_high;
  wire [3:0] pick_first_word;
  wire [3:0] pick_last_word;
  wire pick_hold;
  wire [191:0] pick_hdr_words;
  wire [7:0] pick_hdr_pos;
  wire [2:0] pick_hdr_count;
  wire [11:0] pick_end_pos;
  wire [1:0] pick_refund_class;
  wire pick_refund_hdr;
  wire [`MKB_CHG_DATA_W-1:0] pick_refund_data;
  wire pick_write;
  // The read request fields of a slot are used at the queue head only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MKB_PB_LINE_W-1:0] pick_line;
  wire [4:0] pick_last_dw;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {
    pick_pbuf,
    pick_stream,
    pick_read,
    pick_release,
    pick_slot,
    pick_discard,
    pick_first,
    pick_cut,
    pick_last,
    pick_resolve,
    pick_resolve_pos,
    pick_rotate,
    pick_payload_low,
    pick_payload_high,
    pick_first_word,
    pick_last_word,
    pick_hold,
    pick_hdr_words,
    pick_hdr_pos,
    pick_hdr_count,
    pick_end_pos,
    pick_refund_class,
    pick_refund_hdr,
    pick_refund_data,
    pick_write,
    pick_line,
    pick_last_dw
  } = pick_entry;

  // Dispatch the head once its read is taken or its line is on offer
  wire head_live = head_valid && !head_dropped;
  wire dispatch = head_valid &&
      (!head_live || (head_pbuf ? m_rd_ready : (!head_stream || s_pl_valid)));

  // Keep the read request of the head in its own register
  // The head select fans out to every field of the entry, so the request would not leave the
  // unit in time through it.
  localparam integer READ_W = `MKB_PB_LINE_W + 5 + `MKB_PB_SLOT_W + 1 + 2;
  wire [READ_W-1:0] issue_read_fields = {
    issue_line, issue_last_dw, issue_slot, issue_hold, issue_rotate[3:2]
  };
  reg [READ_W-1:0] disp_read_reg[0:1];
  reg [READ_W-1:0] read_fields_reg;
  wire head_after = dispatch ? !disp_head_reg : disp_head_reg;

  always @(posedge clk) begin
    if (disp_push) disp_read_reg[disp_tail_reg] <= issue_read_fields;
  end

  always @(posedge clk) begin
    if (disp_push && (disp_tail_reg == head_after)) read_fields_reg <= issue_read_fields;
    else if (dispatch) read_fields_reg <= disp_read_reg[!disp_head_reg];
  end

  // Apply down last, because it arrives late. Offer no read while rst_n is low.
  assign m_rd_valid = !down && rst_n && head_kept && head_pbuf;
  assign {m_rd_line, m_rd_last_dw, m_rd_slot, m_rd_hold, m_rd_rotate} = read_fields_reg;
  wire line_wanted = (head_kept && head_stream) || (disp_empty && held_line);
  assign line_ready = !down && line_wanted;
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
    m0_real_reg <= bypass ? pick_stream : (head_live && (head_pbuf || head_stream));
    m0_stream_reg <= pick_stream;
    m0_read_reg <= pick_read;
    m0_release_reg <= pick_release;
    m0_release_slot_reg <= pick_slot;
    m0_discard_reg <= pick_discard;
    m0_first_reg <= pick_first;
    m0_cut_reg <= pick_cut;
    m0_last_reg <= pick_last;
    m0_resolve_reg <= pick_resolve;
    m0_resolve_pos_reg <= pick_resolve_pos;
    m0_rotate_reg <= pick_rotate;
    m0_payload_low_reg <= pick_payload_low;
    m0_payload_high_reg <= pick_payload_high;
    m0_first_word_reg <= pick_first_word;
    m0_last_word_reg <= pick_last_word;
    m0_hold_reg <= pick_hold;
    m0_hdr_words_reg <= pick_hdr_words;
    m0_hdr_pos_reg <= pick_hdr_pos;
    m0_hdr_count_reg <= pick_hdr_count;
    m0_end_pos_reg <= pick_end_pos;
    m0_refund_class_reg <= pick_refund_class;
    m0_refund_hdr_reg <= pick_refund_hdr;
    m0_refund_data_reg <= pick_refund_data;
    m0_write_reg <= pick_write;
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
  assign m_release_slot = m1_release_slot_reg;

  // Select the payload source
  // Completion lines were checked before their header was released, so they
  // never carry an error into the poison and nullify logic.
  assign slot_data = m1_stream_reg ? line_stage2_reg : s_rd_data;
  assign slot_uncorrectable = m1_stream_reg ? 16'd0 : s_rd_uncorrectable;
  assign slot_bad = !m1_stream_reg && s_rd_bad;

  // Hand stage M1 to the beat builder
  assign slot_valid = m1_valid_reg;
  assign slot_drop = m1_drop_reg;
  assign slot_real = m1_real_reg;
  assign slot_read = m1_read_reg;
  assign slot_discard = m1_discard_reg;
  assign slot_first = m1_first_reg;
  assign slot_cut = m1_cut_reg;
  assign slot_last = m1_last_reg;
  assign slot_resolve = m1_resolve_reg;
  assign slot_resolve_pos = m1_resolve_pos_reg;
  assign slot_rotate = m1_rotate_reg;
  assign slot_payload_low = m1_payload_low_reg;
  assign slot_payload_high = m1_payload_high_reg;
  assign slot_word_mask = m1_word_mask_reg;
  assign slot_hold = m1_hold_reg;
  assign slot_hdr_words = m1_hdr_words_reg;
  assign slot_hdr_pos = m1_hdr_pos_reg;
  assign slot_hdr_count = m1_hdr_count_reg;
  assign slot_end_pos = m1_end_pos_reg;
  assign slot_refund_class = m1_refund_class_reg;
  assign slot_refund_hdr = m1_refund_hdr_reg;
  assign slot_refund_data = m1_refund_data_reg;
  assign slot_write = m1_write_reg;

endmodule
