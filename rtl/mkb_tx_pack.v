// Egress payload rotator and beat packer

`include "mkb_defs.vh"

module mkb_tx_pack #(
    parameter integer QUEUE_BEATS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire down,
    input wire slot_valid,
    input wire slot_drop,
    input wire slot_real,
    input wire slot_read,
    input wire slot_discard,
    input wire slot_first,
    input wire slot_cut,
    input wire slot_last,
    input wire slot_resolve,
    input wire [11:0] slot_resolve_pos,
    // Bits 3:2 are applied before the line arrives
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [4:0] slot_rotate,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [11:0] slot_payload_low,
    input wire [11:0] slot_payload_high,
    input wire [15:0] slot_word_mask,
    input wire slot_hold,
    input wire [191:0] slot_hdr_words,
    input wire [7:0] slot_hdr_pos,
    input wire [2:0] slot_hdr_count,
    input wire [11:0] slot_end_pos,
    input wire [1:0] slot_refund_class,
    input wire slot_refund_hdr,
    input wire [`MKB_CHG_DATA_W-1:0] slot_refund_data,
    input wire slot_write,
    input wire [`MKB_DATA_W-1:0] s_rd_data,
    input wire [15:0] s_rd_uncorrectable,
    input wire s_rd_bad,
    output wire [6:0] emitted_beat,
    output wire m_refund_valid,
    output wire [1:0] m_refund_class,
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
    output wire [1:0] m_write_valid,
    output wire [`MKB_EVT_N-1:0] m_evt
);

  localparam integer LANES = 32;

  genvar g;
  integer j;

  // Rotate by ones
  // The line arrives rotated by fours already, from the posted buffer or the completion delay.
  wire [`MKB_DATA_W-1:0] rotate1_data;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_rotate1
      assign rotate1_data[32*g+:32] = (slot_rotate[1:0] == 2'd0) ? s_rd_data[32*g+:32] :
                                   (slot_rotate[1:0] == 2'd1) ? s_rd_data[32*((g+31)%32)+:32] :
                                   (slot_rotate[1:0] == 2'd2) ? s_rd_data[32*((g+30)%32)+:32] :
                                                             s_rd_data[32*((g+29)%32)+:32];
    end
  endgenerate

  // Stage S2
  reg s2_valid_reg;
  reg s2_drop_reg;
  reg s2_real_reg;
  reg s2_read_reg;
  reg s2_write_reg;
  reg s2_discard_reg;
  reg s2_first_reg;
  reg s2_cut_reg;
  reg s2_last_reg;
  reg s2_resolve_reg;
  reg [11:0] s2_resolve_pos_reg;
  reg s2_rotate_reg;
  reg [11:0] s2_payload_low_reg;
  reg [11:0] s2_payload_high_reg;
  reg s2_error_reg;
  reg s2_bad_reg;
  reg [191:0] s2_hdr_words_reg;
  reg [7:0] s2_hdr_pos_reg;
  reg [2:0] s2_hdr_count_reg;
  reg [11:0] s2_end_pos_reg;
  reg [1:0] s2_refund_class_reg;
  reg s2_refund_hdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] s2_refund_data_reg;
  reg [`MKB_DATA_W-1:0] s2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= slot_valid;
  end

  always @(posedge clk) begin
    s2_drop_reg <= slot_drop || down;
    s2_real_reg <= slot_real;
    s2_read_reg <= slot_read;
    s2_write_reg <= slot_write;
    s2_discard_reg <= slot_discard;
    s2_first_reg <= slot_first;
    s2_cut_reg <= slot_cut;
    s2_last_reg <= slot_last;
    s2_resolve_reg <= slot_resolve;
    s2_resolve_pos_reg <= slot_resolve_pos;
    s2_rotate_reg <= slot_rotate[4];
    s2_payload_low_reg <= slot_payload_low;
    s2_payload_high_reg <= slot_payload_high;
    s2_error_reg <= slot_real && |(s_rd_uncorrectable & slot_word_mask);
    s2_bad_reg <= slot_real && slot_hold && s_rd_bad;
    s2_hdr_words_reg <= slot_hdr_words;
    s2_hdr_pos_reg <= slot_hdr_pos;
    s2_hdr_count_reg <= slot_hdr_count;
    s2_end_pos_reg <= slot_end_pos;
    s2_refund_class_reg <= slot_refund_class;
    s2_refund_hdr_reg <= slot_refund_hdr;
    s2_refund_data_reg <= slot_refund_data;
    s2_data_reg <= rotate1_data;
  end

  // Frontier and wire state
  reg [6:0] emitted_reg;
  reg [6:0] emitted_next;
  reg [11:0] resolved_reg;
  reg [11:0] resolved_next;
  reg out_valid_reg;
  reg out_valid_next;
  reg wire_open_reg;
  reg [7:0] tlp_hdr_pos_reg;
  reg [7:0] offset_reg;
  reg at_end_reg;
  reg tlp_nullify_reg;
  reg [1:0] out_sop_reg;
  reg [1:0] out_read_reg;
  reg [1:0] out_write_reg;
  reg [1:0] out_eop_reg;
  reg [7:0] out_last_dw_reg;
  reg [1:0] out_nullify_reg;
  reg refund_valid_reg;
  reg [1:0] refund_class_reg;
  reg refund_hdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] refund_data_reg;
  reg nullify_evt_reg;

  reg [3:0] head_index_reg;

  // Step a queue index around the ring
  function automatic [3:0] step_index;
    input [3:0] index;
    begin
      step_index = (index == QUEUE_BEATS[3:0] - 4'd1) ? 4'd0 : index + 4'd1;
    end
  endfunction

  // Place the current slot
  // Offer nothing while down. Down rises a cycle after link_up falls, so after a one-cycle
  // link-down its first cycle already belongs to the next link, and a beat placed before the down
  // was seen must not leave in it. Offer nothing while rst_n is low either: the registers clear
  // only at the first edge with rst_n low, and the stream must be idle in that cycle too.
  wire offer = out_valid_reg && !down && rst_n;
  wire emit = offer && m_tx_ready;
  wire [6:0] base_beat = emitted_reg + {6'd0, emit};

  // Lay out the lanes and the header without down
  // Down arrives late and its hold repair delays it, so it is kept out of everything that reaches
  // the beat RAM write data. A down resets the frontier and the marks, and every beat shown
  // after it is written again, so the lanes written in the down cycle are never read.
  wire live = s2_valid_reg && !s2_drop_reg;
  wire active = live && !down;

  // A TLP that ended at a half boundary leaves alone when the next TLP cannot fill the rest of
  // its beat in time. Later positions then move by a half, so valid never drops inside a TLP.
  wire [11:0] tail_end = {resolved_reg[11:5] + 7'd1, 5'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] fill_gap = s2_resolve_pos_reg + {offset_reg, 4'd0} - tail_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fills = live && s2_resolve_reg && !fill_gap[11];
  // Lay the lanes out as if either outcome of the wire handshake needs the unpack, so that
  // m_tx_ready stays out of the lanes. An idle tail right behind a beat that stays on the wire is
  // left open, because no lane moves then. The extra unpack therefore costs half a beat only when
  // a slot that cannot fill a tail two beats behind the wire arrives while the wire is held off.
  wire [6:0] tail_dist = resolved_reg[11:5] - emitted_reg;
  wire tail_half = at_end_reg && (resolved_reg[4:0] == 5'd16);
  wire tail_next = live && s2_resolve_reg;
  wire unpack_hold = (tail_dist == 7'd0) || ((tail_dist == 7'd1) && tail_next);
  wire unpack_emit = (tail_dist == 7'd1) || ((tail_dist == 7'd2) && tail_next);
  wire unpack_near = tail_half && !fills && (unpack_hold || unpack_emit);
  wire idle_tail = tail_half && (tail_dist == 7'd1) && !tail_next;

  // A cut-through TLP may wait for its next line, so it shares the tail beat only if its first
  // line fills it.
  wire unpack_cut = tail_half && !fills && live && s2_first_reg && s2_cut_reg;
  wire unpack = unpack_near || unpack_cut;
  wire unpack_held = unpack && !idle_tail;
  wire [7:0] offset_effective = offset_reg + {7'd0, unpack};
  wire [11:0] resolved_pre = unpack ? tail_end : resolved_reg;
  wire [11:0] resolved_pre_held = unpack_held ? tail_end : resolved_reg;
  wire [11:0] shift = {offset_reg, 4'd0};
  wire [11:0] shift_half = {7'd0, unpack, 4'd0};

  // Map positions into the output stream
  // The registered offset is added first and the half from this cycle's unpack last.
  wire [11:0] low_base = s2_payload_low_reg + shift;
  wire [11:0] high_base = s2_payload_high_reg + shift;
  wire [11:0] end_base = s2_end_pos_reg + shift;
  wire [11:0] resolve_base = s2_resolve_pos_reg + shift;
  wire [7:0] hdr_base = s2_hdr_pos_reg + offset_reg;
  wire [4:0] low_lane = low_base[4:0] + shift_half[4:0];
  wire [4:0] high_lane = high_base[4:0] + shift_half[4:0];
  wire [11:0] end_pos = end_base + shift_half;
  wire [11:0] resolve_pos = resolve_base + shift_half;
  wire [7:0] hdr_pos = hdr_base + {7'd0, unpack};
  wire [6:0] low_half_beat = low_base[11:5] + {6'd0, low_base[4]};
  wire [6:0] high_half_beat = high_base[11:5] + {6'd0, high_base[4]};
  wire line_cross = unpack ? (high_half_beat != low_half_beat) : (high_base[11:5] != low_base[11:5]);
  wire [6:0] hdr_slot = hdr_pos[7:1] - emitted_reg;
  wire [6:0] eop_slot = end_pos[11:5] - emitted_reg;
  wire [`MKB_DATA_W-1:0] line_data = (s2_rotate_reg ^ offset_effective[0]) ?
      {s2_data_reg[511:0], s2_data_reg[1023:512]} : s2_data_reg;

  // Leave alone a tail that this slot just completed at a half boundary
  wire [11:0] after_hold = tail_next ? resolve_pos : resolved_pre_held;
  wire [11:0] after_emit = tail_next ? resolve_pos : resolved_pre;
  wire at_end_after = tail_next ? s2_last_reg : at_end_reg;
  wire late_hold = at_end_after && (after_hold[4:0] == 5'd16) && (after_hold[11:5] == emitted_reg);
  wire late_emit = at_end_after && (after_emit[4:0] == 5'd16) &&
                   (after_emit[11:5] == emitted_reg + 7'd1);

  reg [31:0] lane_mask_low;
  always @(*) begin
    for (j = 0; j < LANES; j = j + 1) begin
      lane_mask_low[j] = (j[4:0] >= low_lane) && (line_cross || (j[4:0] <= high_lane));
    end
  end

  // Decide poison or nullify
  wire [6:0] own_hdr_beat = s2_first_reg ? hdr_pos[7:1] : tlp_hdr_pos_reg[7:1];
  wire own_hdr_half = s2_first_reg ? hdr_pos[0] : tlp_hdr_pos_reg[0];
  wire [6:0] own_hdr_slot = own_hdr_beat - emitted_reg;
  // A beat on offer is frozen, so a header already presented counts as sent
  wire hdr_frozen = (own_hdr_slot == 7'd0) && out_valid_reg;
  wire hdr_queued = s2_first_reg || (!own_hdr_slot[6] && !hdr_frozen);
  wire poison = live && s2_error_reg && hdr_queued;
  wire nullify_now = active && (s2_bad_reg || (s2_error_reg && !hdr_queued));
  wire nullify_total = nullify_now || (!s2_first_reg && tlp_nullify_reg);
  wire tlp_end = active && s2_last_reg;

  // Header lanes, DW0 first, with EP set for a poisoned first line
  wire [511:0] hdr_lanes = {
    320'd0, s2_hdr_words_reg[191:15], s2_hdr_words_reg[14] | poison, s2_hdr_words_reg[13:0]
  };

  // Track the TLP open on the wire
  // A link down abandons it without a closing beat, because the data link layer drops a partial
  // TLP with the link, and on the next link an end without a start is a framing error.
  wire open_mid = (wire_open_reg || m_tx_sop[0]) && !m_tx_eop[0];
  wire open_after = (open_mid || m_tx_sop[1]) && !m_tx_eop[1];
  wire open_next = !down && (emit ? open_after : wire_open_reg);
  wire abandon = down && wire_open_reg;

  // Find each entry's place behind the head
  // The queue is a ring of QUEUE_BEATS entries. The head entry holds the beat on the wire, and
  // slot k counts from it before this cycle's emit. An emit only clears the head entry, which
  // no mark can reach then, so the handshake stays out of the marks.
  wire [3:0] second_index = step_index(head_index_reg);
  wire [3:0] base_index = emit ? second_index : head_index_reg;

  // Write each beat's control
  // The marked control of the ring is flattened so that no beat array is inferred as a memory.
  wire [2*QUEUE_BEATS-1:0] marked_sop;
  wire [2*QUEUE_BEATS-1:0] marked_read;
  wire [2*QUEUE_BEATS-1:0] marked_write;
  wire [2*QUEUE_BEATS-1:0] marked_eop;
  wire [8*QUEUE_BEATS-1:0] marked_last_dw;
  wire [2*QUEUE_BEATS-1:0] marked_nullify;
  wire [2*QUEUE_BEATS-1:0] marked_poison;

  generate
    for (g = 0; g < QUEUE_BEATS; g = g + 1) begin : g_beat
      localparam [3:0] INDEX = g;

      reg [1:0] sop_reg;
      reg [1:0] sop_mark;
      reg [1:0] read_reg;
      reg [1:0] read_mark;
      reg [1:0] write_reg;
      reg [1:0] write_mark;
      reg [1:0] eop_reg;
      reg [1:0] eop_mark;
      reg [7:0] last_dw_reg;
      reg [7:0] last_dw_mark;
      reg [1:0] nullify_reg;
      reg [1:0] nullify_mark;
      reg [1:0] poison_reg;
      reg [1:0] poison_mark;

      wire [3:0] rank = (INDEX >= head_index_reg) ? INDEX - head_index_reg :
                                                    INDEX + QUEUE_BEATS[3:0] - head_index_reg;
      wire [6:0] slot = {3'd0, rank};
      wire freed = emit && (head_index_reg == INDEX);

      always @(*) begin
        sop_mark = sop_reg;
        read_mark = read_reg;
        write_mark = write_reg;
        eop_mark = eop_reg;
        last_dw_mark = last_dw_reg;
        nullify_mark = nullify_reg;
        poison_mark = poison_reg;

        // Mark starts and ends
        if (active && s2_first_reg && (hdr_slot == slot)) begin
          sop_mark[hdr_pos[0]] = 1'b1;
          read_mark[hdr_pos[0]] = s2_read_reg;
          write_mark[hdr_pos[0]] = s2_write_reg;
        end
        if (tlp_end && (eop_slot == slot)) begin
          eop_mark[end_pos[4]] = 1'b1;
          nullify_mark[end_pos[4]] = nullify_total;
          if (end_pos[4]) last_dw_mark[7:4] = end_pos[3:0];
          else last_dw_mark[3:0] = end_pos[3:0];
        end

        // Poison a header already queued
        // The beat may already sit in the RAM, so EP is set as it enters the wire register.
        if (poison && !s2_first_reg && (own_hdr_slot == slot)) begin
          poison_mark[own_hdr_half] = 1'b1;
        end
      end

      // Free on emit and flush on link down
      always @(posedge clk) begin
        if (!rst_n || freed || down) begin
          sop_reg <= 2'b00;
          read_reg <= 2'b00;
          write_reg <= 2'b00;
          eop_reg <= 2'b00;
          last_dw_reg <= 8'd0;
          nullify_reg <= 2'b00;
          poison_reg <= 2'b00;
        end else begin
          sop_reg <= sop_mark;
          read_reg <= read_mark;
          write_reg <= write_mark;
          eop_reg <= eop_mark;
          last_dw_reg <= last_dw_mark;
          nullify_reg <= nullify_mark;
          poison_reg <= poison_mark;
        end
      end

      assign marked_sop[2*g+:2] = sop_mark;
      assign marked_read[2*g+:2] = read_mark;
      assign marked_write[2*g+:2] = write_mark;
      assign marked_eop[2*g+:2] = eop_mark;
      assign marked_last_dw[8*g+:8] = last_dw_mark;
      assign marked_nullify[2*g+:2] = nullify_mark;
      assign marked_poison[2*g+:2] = poison_mark;
    end
  endgenerate

  // Beat data
  // Only the open beat is assembled in flops. Every beat that the frontier passes goes to a RAM
  // bank chosen by its parity, because a tail closed at a half boundary and a crossing line can
  // finish two beats in one cycle. The wire is driven from its own register, loaded from the
  // finished beat, from the next-beat register or from the RAM.
  wire [6:0] open_beat = resolved_reg[11:5];
  wire [5:0] second_row = open_beat[6:1] + {5'd0, open_beat[0]};

  reg [`MKB_DATA_W-1:0] open_data_reg;
  reg [`MKB_DATA_W-1:0] out_data_reg;
  reg [`MKB_DATA_W-1:0] next_data_reg;
  reg next_fresh_reg;

  // Merge this slot's line and header into the write beat
  reg [`MKB_DATA_W-1:0] merged;
  always @(*) begin
    for (j = 0; j < LANES; j = j + 1) begin
      if (live && s2_real_reg && lane_mask_low[j]) begin
        merged[32*j+:32] = line_data[32*j+:32];
      end else if (live && s2_first_reg && (j[4] == hdr_pos[0]) &&
                   (j[3:0] < {1'b0, s2_hdr_count_reg})) begin
        merged[32*j+:32] = hdr_lanes[32*j[3:0]+:32];
      end else begin
        merged[32*j+:32] = open_data_reg[32*j+:32];
      end
    end
  end

  // Pick the two beats that can finish
  // A tail closed at a half boundary leaves as it stood, and the slot's first line fills the beat
  // after it. Otherwise the second beat is the crossing part of the line, finished by rounding
  // the TLP end up to a half.
  wire [`MKB_DATA_W-1:0] finished_open = unpack ? open_data_reg : merged;
  wire [`MKB_DATA_W-1:0] finished_write = unpack ? merged : line_data;

  // Keep the open beat
  // Lanes past the frontier are never read, so a crossing line is kept whole.
  always @(posedge clk) begin
    open_data_reg <= (live && s2_real_reg && line_cross) ? line_data : merged;
  end

  // Store finished beats
  // Both rows at the frontier are written every cycle, so the enable is off the late handshake
  // path. A row is rewritten until its beat is finished, and no finished beat shares a row with
  // the frontier.
  wire [`MKB_DATA_W-1:0] bank_wdata[0:1];
  wire [`MKB_DATA_W-1:0] bank_rdata[0:1];
  wire [6:0] beat_after = emitted_reg + 7'd1;
  wire [6:0] beat_second = emitted_reg + 7'd2;
  wire [5:0] read_row = emit ? beat_second[6:1] : beat_after[6:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      localparam BANK = g;
      wire own_open = open_beat[0] == BANK[0];

      assign bank_wdata[g] = own_open ? finished_open : finished_write;

      mkb_ram_1r1w #(
          .DEPTH(64),
          .WIDTH(`MKB_DATA_W)
      ) u_ram (
          .clk(clk),
          .we(1'b1),
          .waddr(own_open ? open_beat[6:1] : second_row),
          .wdata(bank_wdata[g]),
          .re(1'b1),
          .raddr(read_row),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // Advance the frontier for both outcomes of the handshake
  // Every value that the handshake moves is made twice and picked last, because m_tx_ready
  // arrives late.
  wire [11:0] resolved_hold = late_hold ? {after_hold[11:5] + 7'd1, 5'd0} : after_hold;
  wire [11:0] resolved_emit = late_emit ? {after_emit[11:5] + 7'd1, 5'd0} : after_emit;
  wire [7:0] offset_hold = offset_reg + {7'd0, unpack_held} + {7'd0, late_hold};
  wire [7:0] offset_emit = offset_effective + {7'd0, late_emit};
  // Only the sign of each gap is read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] gap_hold = resolved_hold - {emitted_reg + 7'd1, 5'd0};
  wire [11:0] gap_emit = resolved_emit - {emitted_reg + 7'd2, 5'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] finished_hold = resolved_hold[11:5] - open_beat;
  wire [6:0] finished_emit = resolved_emit[11:5] - open_beat;

  always @(*) begin
    if (down) begin
      resolved_next = 12'd32;
      emitted_next = 7'd1;
      out_valid_next = 1'b0;
    end else begin
      resolved_next = emit ? resolved_emit : resolved_hold;
      emitted_next = base_beat;
      out_valid_next = emit ? !gap_emit[11] : !gap_hold[11];
    end
  end

  // Load the wire register
  // A beat finished in the last cycle was read from the RAM before it was written, so it comes
  // from the next-beat register instead.
  // Both registers load without waiting for the beat to finish. A beat taken too early is not
  // shown, because valid follows the frontier, and it is taken again when it finishes.
  wire open_is_head = emitted_reg == open_beat;
  wire open_is_after = beat_after == open_beat;
  wire open_is_second = beat_second == open_beat;
  wire open_at_head = emit ? open_is_after : open_is_head;
  wire fresh_hold = ((finished_hold != 7'd0) && open_is_after) ||
                    ((finished_hold == 7'd2) && open_is_head);
  wire fresh_emit = ((finished_emit != 7'd0) && open_is_second) ||
                    ((finished_emit == 7'd2) && open_is_after);
  wire [`MKB_DATA_W-1:0] read_data = emitted_reg[0] ? bank_rdata[0] : bank_rdata[1];

  // Set EP of a poisoned header as its beat enters the wire register
  wire [1:0] poison_hold = marked_poison[2*head_index_reg+:2];
  wire [1:0] poison_emit = marked_poison[2*second_index+:2];
  reg [`MKB_DATA_W-1:0] data_hold;
  reg [`MKB_DATA_W-1:0] data_emit;

  always @(*) begin
    data_hold = open_is_head ? finished_open : out_data_reg;
    data_hold[`MKB_H_EP] = data_hold[`MKB_H_EP] | poison_hold[0];
    data_hold[512+`MKB_H_EP] = data_hold[512+`MKB_H_EP] | poison_hold[1];
    data_emit = open_is_after ? finished_open : (next_fresh_reg ? next_data_reg : read_data);
    data_emit[`MKB_H_EP] = data_emit[`MKB_H_EP] | poison_emit[0];
    data_emit[512+`MKB_H_EP] = data_emit[512+`MKB_H_EP] | poison_emit[1];
  end

  always @(posedge clk) begin
    out_data_reg <= emit ? data_emit : data_hold;
  end

  always @(posedge clk) begin
    next_data_reg <= open_at_head ? finished_write : finished_open;
  end

  always @(posedge clk) begin
    if (!rst_n || down) next_fresh_reg <= 1'b0;
    else next_fresh_reg <= emit ? fresh_emit : fresh_hold;
  end

  always @(posedge clk) begin
    if (!rst_n) head_index_reg <= 4'd0;
    else head_index_reg <= base_index;
  end

  // Load the control of the wire beat
  always @(posedge clk) begin
    if (!rst_n || down) begin
      out_sop_reg <= 2'b00;
      out_read_reg <= 2'b00;
      out_write_reg <= 2'b00;
      out_eop_reg <= 2'b00;
      out_last_dw_reg <= 8'd0;
      out_nullify_reg <= 2'b00;
    end else if (emit) begin
      out_sop_reg <= marked_sop[2*second_index+:2];
      out_read_reg <= marked_read[2*second_index+:2];
      out_write_reg <= marked_write[2*second_index+:2];
      out_eop_reg <= marked_eop[2*second_index+:2];
      out_last_dw_reg <= marked_last_dw[8*second_index+:8];
      out_nullify_reg <= marked_nullify[2*second_index+:2];
    end else begin
      out_sop_reg <= marked_sop[2*head_index_reg+:2];
      out_read_reg <= marked_read[2*head_index_reg+:2];
      out_write_reg <= marked_write[2*head_index_reg+:2];
      out_eop_reg <= marked_eop[2*head_index_reg+:2];
      out_last_dw_reg <= marked_last_dw[8*head_index_reg+:8];
      out_nullify_reg <= marked_nullify[2*head_index_reg+:2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      emitted_reg <= 7'd0;
      resolved_reg <= 12'd0;
      out_valid_reg <= 1'b0;
      wire_open_reg <= 1'b0;
      tlp_hdr_pos_reg <= 8'd0;
      offset_reg <= 8'd0;
      at_end_reg <= 1'b0;
      tlp_nullify_reg <= 1'b0;
      refund_valid_reg <= 1'b0;
      refund_class_reg <= 2'd0;
      refund_hdr_reg <= 1'b0;
      refund_data_reg <= {`MKB_CHG_DATA_W{1'b0}};
      nullify_evt_reg <= 1'b0;
    end else begin
      emitted_reg   <= emitted_next;
      resolved_reg  <= resolved_next;
      out_valid_reg <= out_valid_next;
      wire_open_reg <= open_next;
      if (down) begin
        offset_reg <= 8'd0;
        at_end_reg <= 1'b0;
      end else begin
        offset_reg <= emit ? offset_emit : offset_hold;
        at_end_reg <= at_end_after;
      end

      // Per-TLP error state
      if (down) begin
        tlp_nullify_reg <= 1'b0;
      end else if (active && s2_first_reg) begin
        tlp_hdr_pos_reg <= hdr_pos;
        tlp_nullify_reg <= nullify_now;
      end else if (active) begin
        tlp_nullify_reg <= tlp_nullify_reg || nullify_now;
      end

      // Take back credits of a nullified or discarded TLP
      refund_valid_reg <= (tlp_end && nullify_total) || (active && s2_discard_reg);
      refund_class_reg <= s2_refund_class_reg;
      refund_hdr_reg   <= s2_refund_hdr_reg;
      refund_data_reg  <= s2_refund_data_reg;

      // Count a TLP abandoned at a down as nullified
      // It takes no credits back, because the next link starts its credits afresh.
      nullify_evt_reg <= (tlp_end && nullify_total) || abandon;
    end
  end

  // Outputs
  // Report progress in issue positions, rounding the half offset up
  assign emitted_beat = emitted_reg - offset_reg[7:1] - {6'd0, offset_reg[0]};
  assign m_tx_data = out_data_reg;
  assign m_tx_valid = offer;
  assign m_tx_sop = out_sop_reg;
  assign m_tx_eop = out_eop_reg;
  assign m_tx_last_dw = out_last_dw_reg;
  assign m_tx_nullify = out_nullify_reg;

  // Report read requests and writes as their header beat is taken
  assign m_dep_valid = emit ? out_read_reg : 2'b00;
  assign m_write_valid = emit ? out_write_reg : 2'b00;
  assign m_refund_valid = refund_valid_reg;
  assign m_refund_class = refund_class_reg;
  assign m_refund_hdr = {{(`MKB_FC_HDR_W - 1) {1'b0}}, refund_hdr_reg};
  assign m_refund_data = {{(`MKB_FC_DATA_W - `MKB_CHG_DATA_W) {1'b0}}, refund_data_reg};

  reg [`MKB_EVT_N-1:0] evt_vector;
  always @(*) begin
    evt_vector = {`MKB_EVT_N{1'b0}};
    evt_vector[`MKB_EVT_TX_NULLIFIED] = nullify_evt_reg;
  end

  assign m_evt = evt_vector;

endmodule
