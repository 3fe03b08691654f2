// Markab-NTB request splitter

`include "mkb_defs.vh"

module mkb_split (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       peer_usable,
    input  wire                       ingress_down,
    input  wire [   `MKB_STAMP_W-1:0] timeout_ticks,
    output wire [                5:0] read_count,
    // Only the MPS and MRRS fields of the egress function are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `MKB_FCFG_W-1:0] egress_fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_slot_valid,
    input  wire [ `MKB_PB_SLOT_W-1:0] s_slot_idx,
    input  wire [      `MKB_PD_W-1:0] s_slot_desc,
    input  wire [ `MKB_PB_UNIT_W-1:0] s_slot_unit,
    input  wire [     `MKB_END_W-1:0] s_slot_end,
    output wire                       s_slot_pop,
    output wire                       m_disc_valid,
    output wire [ `MKB_PB_SLOT_W-1:0] m_disc_slot,
    output wire                       m_pi_valid,
    input  wire                       m_pi_ready,
    output wire [      `MKB_PI_W-1:0] m_pi_rec,
    input  wire                       s_rr_valid,
    input  wire [      `MKB_RR_W-1:0] s_rr_rec,
    output wire                       m_npret_valid,
    input  wire [                8:0] tag_free_count,
    output wire                       m_alloc_valid,
    input  wire                       m_alloc_ready,
    output wire [      `MKB_TA_W-1:0] m_alloc_rec,
    input  wire [     `MKB_TAG_W-1:0] m_alloc_tag,
    input  wire [   `MKB_STAMP_W-1:0] now_stamp,
    output wire                       m_ri_valid,
    input  wire                       m_ri_ready,
    output wire [      `MKB_RI_W-1:0] m_ri_rec,
    output wire [     `MKB_EVT_N-1:0] m_evt,
    output wire                       m_log_valid,
    output wire [`MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [     `MKB_HDR_W-1:0] m_log_hdr
);

  localparam SW = `MKB_PB_SLOT_W;

  // Offered record fields
  wire [`MKB_HDR_W-1:0] hdr = s_slot_desc[`MKB_PD_HDR];
  wire [3:0] hpar = s_slot_desc[`MKB_PD_HPAR];
  wire [61:0] addr = s_slot_desc[`MKB_PD_ADDR];
  wire [1:0] apar = s_slot_desc[`MKB_PD_APAR];
  wire [`MKB_DEC_W-1:0] dec = s_slot_desc[`MKB_PD_DEC];
  wire [3:0] reason = s_slot_desc[`MKB_PD_REASON];
  wire [9:0] len_field = hdr[`MKB_H_LEN];
  wire [10:0] len_dw = {len_field == 10'd0, len_field};

  // Check the DWs and address that the cut relies on
  wire parity_err = (^{hdr[31:0], hpar[0]}) || (^{hdr[63:32], hpar[1]}) ||
      (^{addr[61:30], apar[1]}) || (^{addr[29:0], apar[0]});

  // Egress MPS in DWs, reserved encodings taken as 4096 bytes
  wire [2:0] mps_field = egress_fcfg[`MKB_FC_MPS];
  wire [2:0] mps = (mps_field > 3'd5) ? 3'd5 : mps_field;
  wire [10:0] mps_dw = 11'd32 << mps;
  wire [10:0] mps_mask = mps_dw - 11'd1;

  // A record leaves as one piece when it stays inside one MPS block
  wire [10:0] first_offset = {1'b0, addr[9:0]} & mps_mask;
  wire [11:0] first_reach = {1'b0, first_offset} + {1'b0, len_dw};
  wire multi = first_reach > {1'b0, mps_dw};

  // Record decision
  wire end_known = s_slot_end != `MKB_END_PENDING;
  wire end_ok = s_slot_end == `MKB_END_OK;
  wire forward = dec == `MKB_DEC_FORWARD && peer_usable && !parity_err;
  wire needs_end = !forward || multi;
  wire send = forward && !(end_known && !end_ok);
  wire poisoned = dec == `MKB_DEC_FORWARD && reason == `MKB_EVT_RX_POISONED && !parity_err;

  // Head slot taken before its end
  // The pop must not wait for the descriptor checks, so a record whose end is still pending is
  // taken into the piece stage and its slot popped from registered flags. A single-piece write
  // leaves as cut-through and is popped in the next cycle, unless it is poisoned, in which case
  // the slot is held until its end so that the poisoned write is counted only then. Any other
  // record waits in the stage for its end and is decided again when the end arrives.
  reg head_reg;
  reg head_go_reg;
  reg head_hold_reg;
  reg head_wait_reg;
  wire head_end = head_reg && end_known;
  wire commit = head_end && head_wait_reg;
  wire hold_done = head_end && head_hold_reg;
  wire head_pop = head_end || (head_reg && head_go_reg);
  wire head_block = head_reg && head_wait_reg;

  // Piece state
  reg st_valid_reg;
  reg st_retire_reg;
  reg [`MKB_HDR_W-1:0] st_hdr_reg;
  reg [3:0] st_hpar_reg;
  reg [61:0] st_addr_reg;
  reg [10:0] st_rem_reg;
  reg st_first_reg;
  reg [3:0] st_fbe_reg;
  reg [3:0] st_lbe_reg;
  reg [SW-1:0] st_slot_reg;
  reg st_cut_reg;
  reg [11:0] st_rdw_reg;
  reg [10:0] st_mps_dw_reg;

  // Output register and skid
  // The stage sends a piece only while the skid is empty, so the take and the pop never wait
  // for m_pi_ready. A piece sent while the output register stalls waits in the skid.
  reg pi_valid_reg;
  reg [`MKB_PI_W-1:0] pi_rec_reg;
  reg skid_valid_reg;
  reg [`MKB_PI_W-1:0] skid_rec_reg;
  wire out_move = !pi_valid_reg || m_pi_ready;

  // Current piece
  wire [10:0] st_offset = {1'b0, st_addr_reg[9:0]} & (st_mps_dw_reg - 11'd1);
  wire [10:0] st_dist = st_mps_dw_reg - st_offset;
  wire st_last = st_rem_reg <= st_dist;
  wire [10:0] plen = st_last ? st_rem_reg : st_dist;
  wire one_dw = plen == 11'd1;
  reg [3:0] piece_fbe;
  reg [3:0] piece_lbe;

  always @(*) begin
    piece_fbe = st_first_reg ? st_fbe_reg : 4'hF;
    piece_lbe = st_last ? st_lbe_reg : 4'hF;
    if (one_dw) begin
      piece_fbe = st_first_reg ? st_fbe_reg : (st_last ? st_lbe_reg : 4'hF);
      piece_lbe = 4'h0;
    end
  end

  wire emit = st_valid_reg && !skid_valid_reg && !head_block;
  wire st_done = st_retire_reg || st_last;
  wire st_free = !st_valid_reg || (emit && st_done);
  wire take = rst_n && s_slot_valid && !head_reg && st_free;
  wire load = take || commit;
  wire decide = (take && end_known) || commit;

  // Build the item
  reg [`MKB_PI_W-1:0] piece;

  always @(*) begin
    piece = {`MKB_PI_W{1'b0}};
    piece[`MKB_PI_SLOT] = st_slot_reg;
    if (st_retire_reg) begin
      piece[`MKB_PI_KIND] = `MKB_KIND_RETIRE;
      piece[`MKB_PI_RCNT] = 7'd1;
    end else begin
      piece[`MKB_PI_KIND] = `MKB_KIND_TLP;
      piece[`MKB_PI_HDR] = st_hdr_reg;
      piece[`MKB_PI_HPAR] = st_hpar_reg;
      piece[`MKB_PI_EADDR] = st_addr_reg;
      piece[`MKB_PI_ELEN] = plen[9:0];
      piece[`MKB_PI_EFBE] = piece_fbe;
      piece[`MKB_PI_ELBE] = piece_lbe;
      piece[`MKB_PI_EPAR] = {
        ^{plen[9:0], piece_fbe, piece_lbe}, ^st_addr_reg[61:30], ^st_addr_reg[29:0]
      };
      piece[`MKB_PI_RCNT] = {6'd0, st_last};
      piece[`MKB_PI_LAST] = st_last;
      piece[`MKB_PI_CUT] = st_cut_reg;
      piece[`MKB_PI_RDW] = st_rdw_reg;
    end
  end

  // Piece state update
  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid_reg <= 1'b0;
    end else if (load) begin
      st_valid_reg <= 1'b1;
    end else if (emit && st_done) begin
      st_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      st_retire_reg <= !send;
      st_hdr_reg    <= hdr;
      st_hpar_reg   <= hpar;
      st_addr_reg   <= addr;
      st_rem_reg    <= len_dw;
      st_first_reg  <= 1'b1;
      st_fbe_reg    <= hdr[`MKB_H_FBE];
      st_lbe_reg    <= hdr[`MKB_H_LBE];
      st_slot_reg   <= s_slot_idx;
      st_cut_reg    <= !end_known;
      st_rdw_reg    <= {s_slot_unit, 2'b00};
      st_mps_dw_reg <= mps_dw;
    end else if (emit) begin
      st_addr_reg[9:0] <= st_addr_reg[9:0] + plen[9:0];
      st_rem_reg       <= st_rem_reg - plen;
      st_first_reg     <= 1'b0;
      st_rdw_reg       <= st_rdw_reg + {1'b0, plen};
    end
  end

  // Output register and skid update
  always @(posedge clk) begin
    if (!rst_n) begin
      pi_valid_reg   <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (out_move) begin
      pi_valid_reg   <= skid_valid_reg || emit;
      skid_valid_reg <= 1'b0;
    end else if (emit) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_move && skid_valid_reg) begin
      pi_rec_reg <= skid_rec_reg;
    end else if (out_move && emit) begin
      pi_rec_reg <= piece;
    end
    if (!out_move && emit) begin
      skid_rec_reg <= piece;
    end
  end

  // Track the head slot until it is popped
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= 1'b0;
    end else if (take && !end_known) begin
      head_reg <= 1'b1;
    end else if (head_pop) begin
      head_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      head_go_reg   <= !needs_end && !poisoned;
      head_hold_reg <= !needs_end && poisoned;
      head_wait_reg <= needs_end;
    end
  end

  // Release, event and log of a record that sends no TLP
  // A Vendor_Defined Type 1 message is counted but not logged, because it is dropped silently. A
  // poisoned BAR0 write is counted but not logged either, because AER already logs its header as
  // a Poisoned TLP Received error.
  reg                        disc_valid_reg;
  reg  [             SW-1:0] disc_slot_reg;
  reg  [     `MKB_EVT_N-1:0] evt_reg;
  reg                        log_valid_reg;
  reg  [`MKB_LOG_CODE_W-1:0] log_code_reg;
  reg  [     `MKB_HDR_W-1:0] log_hdr_reg;
  reg  [`MKB_LOG_CODE_W-1:0] drop_code;
  wire                       drop_counted = end_ok && dec != `MKB_DEC_LOCAL;

  always @(*) begin
    if (dec == `MKB_DEC_FORWARD && parity_err) begin
      drop_code = `MKB_EVT_HDR_PARITY;
    end else if (dec == `MKB_DEC_FORWARD) begin
      drop_code = `MKB_EVT_PEER_DROP;
    end else begin
      drop_code = reason;
    end
  end

  // Posted reports go first. A read with a header parity error waits in the read path while
  // a posted record reports, so two reports never share a cycle.
  wire posted_report = (decide && !send && drop_counted) || (decide && poisoned && end_ok) ||
      (hold_done && end_ok);
  wire read_report;
  wire read_report_uncor;
  wire [`MKB_HDR_W-1:0] read_report_hdr;
  wire read_ecc_cor;

  always @(posedge clk) begin
    if (!rst_n) begin
      disc_valid_reg <= 1'b0;
      evt_reg        <= {`MKB_EVT_N{1'b0}};
      log_valid_reg  <= 1'b0;
    end else begin
      disc_valid_reg <= decide && !send;
      evt_reg        <= {`MKB_EVT_N{1'b0}};
      log_valid_reg  <= 1'b0;
      if (decide && !send && drop_counted) begin
        evt_reg[drop_code] <= 1'b1;
        log_valid_reg      <= drop_code != `MKB_EVT_MSG_DROPPED && drop_code != `MKB_EVT_RX_POISONED;
      end
      if ((decide && poisoned && end_ok) || (hold_done && end_ok)) begin
        evt_reg[`MKB_EVT_RX_POISONED] <= 1'b1;
      end
      // Log a read discarded for header parity, but not one whose stored record was uncorrectable
      if (read_report && read_report_uncor) begin
        evt_reg[`MKB_EVT_ECC_UNCOR] <= 1'b1;
      end else if (read_report) begin
        evt_reg[`MKB_EVT_HDR_PARITY] <= 1'b1;
        log_valid_reg                <= 1'b1;
      end
      if (read_ecc_cor) evt_reg[`MKB_EVT_ECC_COR] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      disc_slot_reg <= s_slot_idx;
    end
    if (read_report) begin
      log_code_reg <= `MKB_EVT_HDR_PARITY;
      log_hdr_reg  <= read_report_hdr;
    end else if (decide) begin
      log_code_reg <= drop_code;
      log_hdr_reg  <= hdr;
    end
  end

  // Read queue and cutter
  mkb_split_read u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .peer_usable   (peer_usable),
      .ingress_down  (ingress_down),
      .mrrs          (egress_fcfg[`MKB_FC_MRRS]),
      .s_rr_valid    (s_rr_valid),
      .s_rr_rec      (s_rr_rec),
      .now_stamp     (now_stamp),
      .timeout_ticks (timeout_ticks),
      .read_count    (read_count),
      .m_npret_valid (m_npret_valid),
      .tag_free_count(tag_free_count),
      .m_alloc_valid (m_alloc_valid),
      .m_alloc_ready (m_alloc_ready),
      .m_alloc_rec   (m_alloc_rec),
      .m_alloc_tag   (m_alloc_tag),
      .m_ri_valid    (m_ri_valid),
      .m_ri_ready    (m_ri_ready),
      .m_ri_rec      (m_ri_rec),
      .report_busy   (posted_report),
      .m_parity_valid(read_report),
      .m_parity_uncor(read_report_uncor),
      .m_parity_hdr  (read_report_hdr),
      .m_ecc_cor     (read_ecc_cor)
  );

  assign s_slot_pop = (take && end_known) || (rst_n && head_pop);
  assign m_disc_valid = disc_valid_reg;
  assign m_disc_slot = disc_slot_reg;
  assign m_pi_valid = pi_valid_reg;
  assign m_pi_rec = pi_rec_reg;
  assign m_evt = evt_reg;
  assign m_log_valid = log_valid_reg;
  assign m_log_code = log_code_reg;
  assign m_log_hdr = log_hdr_reg;

endmodule
