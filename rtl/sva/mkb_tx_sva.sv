// Egress formatter checker

`include "mkb_defs.vh"

// The checker reads only a few fields of each record.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_tx_sva #(
    parameter int QUEUE_BEATS = 9
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       down,
    input logic                       s_tx_valid,
    input logic                       s_tx_ready,
    input logic [       `MKB_Q_W-1:0] s_tx_rec,
    input logic                       s_skip_valid,
    input logic                       s_pl_valid,
    input logic                       s_pl_ready,
    input logic                       s_pl_last,
    input logic [                1:0] m_dep_valid,
    input logic [   2*`MKB_TAG_W-1:0] m_dep_tag,
    input logic [                1:0] link_dep_valid,
    input logic                       held_fire,
    input logic                       new_fire,
    input logic                       pseudo_fire,
    input logic                       skip_take,
    input logic [                3:0] skip_count_reg,
    input logic                       held_stream_reg,
    input logic [                5:0] read_level_reg,
    input logic [                5:0] gone_count_reg,
    input logic                       m_rd_valid,
    input logic                       m_rd_ready,
    input logic [ `MKB_PB_LINE_W-1:0] m_rd_line,
    input logic [                4:0] m_rd_last_dw,
    input logic [ `MKB_PB_SLOT_W-1:0] m_rd_slot,
    input logic                       m_rd_hold,
    input logic [                1:0] m_rd_rotate,
    input logic                       s_rd_valid,
    input logic                       m_release_valid,
    input logic                       m_tx_valid,
    input logic                       m_tx_ready,
    input logic [    `MKB_DATA_W-1:0] m_tx_data,
    input logic [                1:0] m_tx_sop,
    input logic [                1:0] m_tx_eop,
    input logic [2*`MKB_LASTDW_W-1:0] m_tx_last_dw,
    input logic [                1:0] m_tx_nullify,
    input logic                       held_busy_reg,
    input logic [                6:0] emitted_beat,
    input logic [                6:0] ahead
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Track the TLP open on the wire, which a link down abandons
  logic open_reg;
  wire  mid_open = (open_reg || m_tx_sop[0]) && !m_tx_eop[0];
  wire  end_open = (mid_open || m_tx_sop[1]) && !m_tx_eop[1];

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen || down) open_reg <= 1'b0;
    else if (m_tx_valid && m_tx_ready) open_reg <= end_open;
  end

  // Count cycles since the posted buffer last held off a read
  logic [3:0] since_wait_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen || (m_rd_valid && !m_rd_ready)) since_wait_reg <= 4'd0;
    else if (since_wait_reg != 4'd15) since_wait_reg <= since_wait_reg + 4'd1;
  end

  // Queue the cut-through flag of every accepted TLP until its start is sent
  function automatic logic hdr_parity_ok(input logic [`MKB_Q_W-1:0] rec);
    logic [127:0] hdr;
    logic [  3:0] hpar;
    hdr  = rec[`MKB_Q_HDR];
    hpar = rec[`MKB_Q_HPAR];
    return !(^{hdr[31:0], hpar[0]}) && !(^{hdr[63:32], hpar[1]}) && !(^{hdr[95:64], hpar[2]}) &&
           !(hdr[29] && ^{hdr[127:96], hpar[3]});
  endfunction

  logic [31:0] cut_fifo_reg;
  logic [4:0] cut_head_reg;
  logic [4:0] cut_tail_reg;
  logic [5:0] cut_count_reg;
  logic open_cut_reg;
  wire sent = m_tx_valid && m_tx_ready;
  wire [1:0] starts = sent ? m_tx_sop : 2'b00;
  wire [1:0] pops = {1'b0, starts[0]} + {1'b0, starts[1]};
  wire push = s_tx_valid && s_tx_ready && !down && (s_tx_rec[`MKB_Q_KIND] == `MKB_KIND_TLP) &&
              hdr_parity_ok(
      s_tx_rec
  );
  wire first_cut = cut_fifo_reg[cut_head_reg];
  wire second_cut = cut_fifo_reg[cut_head_reg+5'd1];

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      cut_head_reg  <= 5'd0;
      cut_tail_reg  <= 5'd0;
      cut_count_reg <= 6'd0;
      open_cut_reg  <= 1'b0;
    end else begin
      if (push) begin
        cut_fifo_reg[cut_tail_reg] <= s_tx_rec[`MKB_Q_CUT] &&
            (s_tx_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF);
      end
      if (starts == 2'b11) open_cut_reg <= second_cut;
      else if (starts != 2'b00) open_cut_reg <= first_cut;

      // Link down drops every TLP not yet started
      if (down) begin
        cut_head_reg  <= cut_tail_reg;
        cut_count_reg <= 6'd0;
      end else begin
        cut_head_reg  <= cut_head_reg + {3'd0, pops};
        cut_tail_reg  <= cut_tail_reg + {4'd0, push};
        cut_count_reg <= cut_count_reg + {5'd0, push} - {4'd0, pops};
      end
    end
  end

  // Count release obligations
  logic [7:0] owed_reg;
  wire owes = s_tx_valid && s_tx_ready && (s_tx_rec[`MKB_Q_SRC] == `MKB_SRC_PBUF) &&
              s_tx_rec[`MKB_Q_LAST] && (s_tx_rec[`MKB_Q_KIND] == `MKB_KIND_TLP);
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) owed_reg <= 8'd0;
    else owed_reg <= owed_reg + {7'd0, owes} - {7'd0, m_release_valid};
  end

  // Stream starts and ends
  a_sop_closed_h0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tx_valid && m_tx_sop[0] |-> !open_reg);
  a_sop_closed_h1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tx_valid && m_tx_sop[1] |-> !mid_open);
  a_eop_open_h0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && m_tx_eop[0] |-> open_reg || m_tx_sop[0]);
  a_eop_open_h1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && m_tx_eop[1] |-> mid_open || m_tx_sop[1]);
  a_nullify_with_eop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tx_valid |-> (m_tx_nullify & ~m_tx_eop) == 2'b00);
  a_eop_after_sop_h0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && m_tx_sop[0] && m_tx_eop[0] |-> m_tx_last_dw[3:0] >= 4'd2);
  a_eop_after_sop_h1 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && m_tx_sop[1] && m_tx_eop[1] |-> m_tx_last_dw[7:4] >= 4'd2);
  a_half1_idle_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && !mid_open && !m_tx_sop[1] |-> !m_tx_eop[1]);

  // Every start belongs to an accepted TLP
  a_start_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) {4'd0, pops} <= cut_count_reg);
  a_start_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cut_count_reg < 6'd32);

  // Valid drops inside a TLP only while cut-through payload is still awaited
  a_no_gap_in_tlp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      open_reg && !m_tx_valid && !down |-> open_cut_reg && since_wait_reg < 4'd8);

  // Nothing is offered while down, which can be the next link's first cycle
  a_down_offers_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down |-> !m_tx_valid);

  // Nothing is offered in reset
  // The registers behind both offers clear only at the first edge with rst_n low, so these two are
  // not disabled by rst_n and cover the first cycle of a reset.
  a_reset_offers_no_beat :
  assert property (@(posedge clk) !rst_n |-> !m_tx_valid);
  a_reset_offers_no_read :
  assert property (@(posedge clk) !rst_n |-> !m_rd_valid);

  // A beat with no TLP open starts one in its first half
  a_beat_in_tlp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tx_valid && !open_reg |-> m_tx_sop[0]);

  // Read responses follow acceptance by two cycles
  // The delay line is cleared with rst_n, as the read stages of the posted buffer are, because a
  // $past would still hold a read taken just before a one-cycle reset.
  logic [1:0] read_taken_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) read_taken_reg <= 2'b00;
    else read_taken_reg <= {read_taken_reg[0], m_rd_valid && m_rd_ready};
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_rd_valid == read_taken_reg[1]);

  // No read of a slot from before a link down is issued after it
  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(down) |-> !m_rd_valid);

  // The dispatch queue never overflows and never pops while empty
  a_dispatch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_disp.disp_count_reg <= 2'd2 &&
      !(u_disp.disp_count_reg == 2'd2 && u_disp.disp_push && !u_disp.dispatch) &&
      !(u_disp.disp_count_reg == 2'd0 && u_disp.dispatch));

  // Every slot is issued with room for its beats
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_fire || new_fire || pseudo_fire |-> ahead < 7'(QUEUE_BEATS - 1));

  // Completion lines: the last flag ends exactly the lines the header asks for
  a_line_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_pl_valid && u_disp.line_ready |->
      s_pl_last == u_disp.line_last_expected);

  // A piece's later lines are on offer once its first line was taken
  a_line_continuous :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_disp.head_live && u_disp.head_stream && !u_disp.head_first |-> s_pl_valid);

  // Skipped lines never belong to a piece still being sent
  a_skip_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      skip_take |-> !(held_busy_reg && held_stream_reg) &&
      !u_disp.line_ready);
  a_skip_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) skip_count_reg < 4'd14);
  a_stream_ready_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_pl_ready |-> (u_disp.head_live && u_disp.head_stream) ||
      (u_disp.disp_empty && u_disp.held_line && !down) || skip_take);

  // Read departures leave with their header beat
  for (genvar h = 0; h < 2; h++) begin : g_dep
    a_dep_on_link :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        link_dep_valid[h] |-> m_tx_valid && m_tx_ready && m_tx_sop[h]);
    a_dep_of_read :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        m_tx_valid && m_tx_ready && m_tx_sop[h] && !m_tx_data[512*h+30] &&
        (m_tx_data[512*h+24+:5] == 5'd0)
        |-> link_dep_valid[h] ##1 m_dep_valid[h] && (m_dep_tag[8*h+:8] == $past(
        m_tx_data[512*h+40+:8]
    )));
  end
  // Reads thrown away at a link down are reported before new reads leave
  a_read_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_level_reg <= 6'd32);
  a_gone_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gone_count_reg <= read_level_reg);
  a_no_departure_while_reporting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gone_count_reg != 6'd0 |-> link_dep_valid == 2'b00);

  a_dep_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_dep_valid[1] && !$past(link_dep_valid[1]) |-> m_dep_valid[0]);

  // Releases
  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_release_valid |-> owed_reg != 8'd0 || owes);
  a_release_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) owed_reg <= 8'd6);

  // Beat data: a slot writes only the beat at the frontier and the one after it
  a_line_at_frontier :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_pack.active && u_pack.s2_real_reg |-> 7'((u_pack.low_base + u_pack.shift_half) >> 5) == u_pack.resolved_pre[11:5]);
  a_header_at_frontier :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_pack.active && u_pack.s2_first_reg |-> u_pack.hdr_pos[7:1] == u_pack.resolved_pre[11:5]);
  a_two_beats_finish :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !down |-> u_pack.finished_hold <= 7'd2 && u_pack.finished_emit <= 7'd2);

  // The wire takes a beat from the register that holds it
  a_next_used :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_pack.next_fresh_reg && u_pack.emit |-> !u_pack.open_at_head);

  // No mark reaches the head entry while its beat is on offer, because an emit frees it
  a_head_not_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      u_pack.out_valid_reg && !down |-> !(u_pack.active && u_pack.s2_first_reg &&
      u_pack.hdr_slot == 7'd0) && !(u_pack.tlp_end && u_pack.eop_slot == 7'd0) &&
      !(u_pack.poison && !u_pack.s2_first_reg && u_pack.own_hdr_slot == 7'd0));

  // Every mark lands in the ring
  a_mark_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !down |-> !(u_pack.active && u_pack.s2_first_reg && u_pack.hdr_slot >= 7'(QUEUE_BEATS)) &&
      !(u_pack.tlp_end && u_pack.eop_slot >= 7'(QUEUE_BEATS)) &&
      !(u_pack.poison && !u_pack.s2_first_reg && u_pack.own_hdr_slot >= 7'(QUEUE_BEATS)));
  a_beats_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      7'(u_pack.open_beat - u_pack.emitted_reg) <= 7'(QUEUE_BEATS));

  // Handshake stability, except that link down may replace a beat on offer
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n || down)
      m_tx_valid && !m_tx_ready |=> m_tx_valid && $stable(
      m_tx_data
  ) && $stable(
      m_tx_sop
  ) && $stable(
      m_tx_eop
  ) && $stable(
      m_tx_last_dw
  ) && $stable(
      m_tx_nullify
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || down) m_rd_valid && !m_rd_ready && !$rose(
      down
  ) |=> down || (m_rd_valid && $stable(
      m_rd_line
  ) && $stable(
      m_rd_last_dw
  ) && $stable(
      m_rd_slot
  ) && $stable(
      m_rd_hold
  ) && $stable(
      m_rd_rotate
  )));
  // A link down discards the queues behind the port, so a record on offer may leave with it
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_tx_valid && !s_tx_ready && !down |=> down || (s_tx_valid && $stable(
      s_tx_rec
  )));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mkb_tx mkb_tx_sva #(.QUEUE_BEATS(QUEUE_BEATS)) u_mkb_tx_sva (.*);
