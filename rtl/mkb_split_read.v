// Markab-NTB read queue and cutter

`include "mkb_defs.vh"

module mkb_split_read (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    peer_usable,
    input  wire                    ingress_down,
    input  wire [             2:0] mrrs,
    input  wire                    s_rr_valid,
    input  wire [   `MKB_RR_W-1:0] s_rr_rec,
    input  wire [`MKB_STAMP_W-1:0] now_stamp,
    input  wire [`MKB_STAMP_W-1:0] timeout_ticks,
    output wire [             5:0] read_count,
    output wire                    m_npret_valid,
    input  wire [             8:0] tag_free_count,
    output wire                    m_alloc_valid,
    input  wire                    m_alloc_ready,
    output wire [   `MKB_TA_W-1:0] m_alloc_rec,
    input  wire [  `MKB_TAG_W-1:0] m_alloc_tag,
    output wire                    m_ri_valid,
    input  wire                    m_ri_ready,
    output wire [   `MKB_RI_W-1:0] m_ri_rec,
    input  wire                    report_busy,
    output wire                    m_parity_valid,
    output wire                    m_parity_uncor,
    output wire [  `MKB_HDR_W-1:0] m_parity_hdr,
    output wire                    m_ecc_cor
);

  localparam PTR_W = 5;
  localparam BODY_W = `MKB_HPAR_W + 62 + 2 + `MKB_FENCE_W + 1 + `MKB_STAMP_W;
  localparam ENTRY_W = `MKB_HDR_W + BODY_W;
  localparam RI_DEPTH = 2;

  // SECDED (72,64) over the record, the last code word padded with zeros that are not stored
  localparam ECC_WORDS = (ENTRY_W + 63) / 64;
  localparam ECC_DATA_W = 64 * ECC_WORDS;
  localparam ECC_PAD = ECC_DATA_W - ENTRY_W;

  // The queue sits in 64-row register file macros
  localparam RAM_DEPTH = 64;
  localparam RAM_W = ENTRY_W + 8 * ECC_WORDS;

  // Body fields
  localparam B_STAMP = 0;
  localparam B_FDONE = B_STAMP + `MKB_STAMP_W;
  localparam B_FENCE = B_FDONE + 1;
  localparam B_APAR = B_FENCE + `MKB_FENCE_W;
  localparam B_ADDR = B_APAR + 2;
  localparam B_HPAR = B_ADDR + 62;

  // Read queue
  reg [PTR_W-1:0] queue_wr_reg;
  reg [PTR_W-1:0] queue_rd_reg;
  reg [PTR_W:0] queue_level_reg;
  reg bypass_valid_reg;
  reg [ENTRY_W-1:0] bypass_reg;

  // Setup register, one read with its cut worked out
  reg setup_valid_reg;
  reg [`MKB_HDR_W-1:0] setup_hdr_reg;
  reg [BODY_W-1:0] setup_body_reg;
  reg setup_bad_reg;
  reg setup_uncor_reg;
  reg setup_expired_reg;
  reg setup_zero_reg;
  reg [11:0] setup_last_k_reg;
  reg [17:0] setup_tags_reg;
  reg [13:0] setup_len0_reg;
  reg [7:0] setup_lbe0_reg;
  reg [25:0] setup_bytes0_reg;
  reg [13:0] setup_len_last_reg;
  reg [17:0] setup_bytes_last_reg;
  reg [12:0] setup_total_reg;
  reg [11:0] setup_faddr_reg;

  // Cut state, the sub-request being allocated
  reg cut_valid_reg;
  reg cut_notag_reg;
  reg cut_expired_reg;
  reg [`MKB_HDR_W-1:0] cut_hdr_reg;
  reg [`MKB_HPAR_W-1:0] cut_hpar_reg;
  reg [51:0] cut_page_reg;
  reg [1:0] cut_par_reg;
  reg [`MKB_FENCE_W-1:0] cut_fence_reg;
  reg cut_fdone_reg;
  reg [`MKB_STAMP_W-1:0] cut_stamp_reg;
  reg cut_zero_reg;
  reg cut_wide_reg;
  reg [5:0] cut_last_k_reg;
  reg [6:0] cut_len_last_reg;
  reg [8:0] cut_bytes_last_reg;
  reg [5:0] cut_k_reg;
  reg [9:0] cut_addr_reg;
  reg [6:0] cut_len_reg;
  reg [3:0] cut_fbe_reg;
  reg [3:0] cut_lbe_reg;
  reg [12:0] cut_bytes_reg;
  reg [11:0] cut_bcrem_reg;
  reg [11:0] cut_faddr_reg;
  reg cut_first_reg;
  reg cut_last_reg;
  reg [`MKB_TAG_W-1:0] cut_prev_reg;

  // Read item FIFO
  reg [`MKB_RI_W-1:0] ri_rec_reg[0:RI_DEPTH-1];
  reg ri_wr_reg;
  reg ri_rd_reg;
  reg [1:0] ri_count_reg;

  reg npret_reg;
  reg ecc_cor_reg;

  // Move reads along the pipeline
  wire start;
  wire setup_free = !setup_valid_reg || start;
  wire head_valid = queue_level_reg != {(PTR_W + 1) {1'b0}};
  wire queue_pop = head_valid && setup_free && !ingress_down;
  wire queue_push = rst_n && s_rr_valid && !ingress_down;

  // Enqueue and stamp
  wire [ENTRY_W-1:0] rr_entry = {
    s_rr_rec[`MKB_RR_HDR],
    s_rr_rec[`MKB_RR_HPAR],
    s_rr_rec[`MKB_RR_ADDR],
    s_rr_rec[`MKB_RR_APAR],
    s_rr_rec[`MKB_RR_FENCE],
    s_rr_rec[`MKB_RR_FDONE],
    now_stamp
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg    <= {PTR_W{1'b0}};
      queue_rd_reg    <= {PTR_W{1'b0}};
      queue_level_reg <= {(PTR_W + 1) {1'b0}};
    end else if (ingress_down) begin
      queue_rd_reg    <= queue_wr_reg;
      queue_level_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (queue_push) queue_wr_reg <= queue_wr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      if (queue_pop) queue_rd_reg <= queue_rd_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      if (queue_push && !queue_pop) begin
        queue_level_reg <= queue_level_reg + {{PTR_W{1'b0}}, 1'b1};
      end else if (!queue_push && queue_pop) begin
        queue_level_reg <= queue_level_reg - {{PTR_W{1'b0}}, 1'b1};
      end
    end
  end

  // Read the entry that is at the head in the next cycle
  // The RAM is read every cycle. An entry written to the row being read comes from the bypass
  // register instead, so a read that enters an empty queue is at the head one cycle later.
  wire [PTR_W-1:0] queue_next_rd = queue_pop ? queue_rd_reg + {{(PTR_W - 1) {1'b0}}, 1'b1} :
      queue_rd_reg;
  wire [RAM_W-1:0] queue_rdata;

  // Encode the record and check the stored word
  wire [ECC_DATA_W-1:0] rr_data = {{ECC_PAD{1'b0}}, rr_entry};
  wire [ECC_DATA_W-1:0] queue_data = {{ECC_PAD{1'b0}}, queue_rdata[ENTRY_W-1:0]};
  wire [8*ECC_WORDS-1:0] rr_check;
  wire [ECC_DATA_W-1:0] queue_fixed;
  wire [ECC_WORDS-1:0] word_single;
  wire [ECC_WORDS-1:0] word_double;

  genvar w;
  generate
    for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_ecc
      mkb_secded_enc u_enc (
          .data (rr_data[64*w+:64]),
          .check(rr_check[8*w+:8])
      );

      mkb_secded_dec u_dec (
          .data      (queue_data[64*w+:64]),
          .check     (queue_rdata[ENTRY_W+8*w+:8]),
          .data_out  (queue_fixed[64*w+:64]),
          .single_err(word_single[w]),
          .double_err(word_double[w])
      );
    end
  endgenerate

  mkb_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_queue (
      .clk  (clk),
      .we   (queue_push),
      .waddr({1'b0, queue_wr_reg}),
      .wdata({rr_check, rr_entry}),
      .re   (1'b1),
      .raddr({1'b0, queue_next_rd}),
      .rdata(queue_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_valid_reg <= 1'b0;
    end else begin
      bypass_valid_reg <= queue_push && queue_wr_reg == queue_next_rd;
    end
  end

  always @(posedge clk) begin
    if (queue_push) bypass_reg <= rr_entry;
  end

  // A correction that lands in the pad is a miscorrected multiple error
  wire head_uncor = !bypass_valid_reg && ((|word_double) || (|queue_fixed[ECC_DATA_W-1:ENTRY_W]));
  wire head_cor = !bypass_valid_reg && (|word_single) && !head_uncor;

  wire [ENTRY_W-1:0] head_entry = bypass_valid_reg ? bypass_reg : queue_fixed[ENTRY_W-1:0];
  wire [BODY_W-1:0] head_body = head_entry[BODY_W-1:0];

  // Head fields
  wire [`MKB_HDR_W-1:0] hdr = head_entry[ENTRY_W-1-:`MKB_HDR_W];
  wire [1:0] hpar = head_body[B_HPAR+:2];
  wire [61:0] addr = head_body[B_ADDR+:62];
  wire [1:0] apar = head_body[B_APAR+:2];
  wire [3:0] fbe = hdr[`MKB_H_FBE];
  wire [3:0] lbe = hdr[`MKB_H_LBE];
  wire [9:0] len_field = hdr[`MKB_H_LEN];
  wire one_dw = len_field == 10'd1;

  // Check the header DWs and address that the cut and the tag entry use
  wire head_bad = (^{hdr[31:0], hpar[0]}) || (^{hdr[63:32], hpar[1]}) ||
      (^{addr[61:30], apar[1]}) || (^{addr[29:0], apar[0]}) || head_uncor;

  // Find the first and last enabled byte
  reg [1:0] fbe_low;
  reg [1:0] last_high;
  wire [3:0] last_be = one_dw ? fbe : lbe;

  always @(*) begin
    casez (fbe)
      4'b???1: fbe_low = 2'd0;
      4'b??10: fbe_low = 2'd1;
      4'b?100: fbe_low = 2'd2;
      4'b1000: fbe_low = 2'd3;
      default: fbe_low = 2'd0;
    endcase
    casez (last_be)
      4'b1???: last_high = 2'd3;
      4'b01??: last_high = 2'd2;
      4'b001?: last_high = 2'd1;
      default: last_high = 2'd0;
    endcase
  end

  // Count sub-requests from the address bits, counted from the start rounded down to 128 bytes
  // The cut is worked out here for both steps, 128 bytes (narrow) and 256 bytes (wide), and
  // chosen at launch, because the egress MRRS can change while a read waits in setup.
  wire [4:0] offset = addr[4:0];
  wire [10:0] len_dw = {len_field == 10'd0, len_field};
  wire [5:0] offset_m1 = {1'b0, offset} - 6'd1;
  wire [10:0] end_offset = {{5{offset_m1[5]}}, offset_m1} + len_dw;
  wire [5:0] last_k_narrow = end_offset[10:5];
  wire [5:0] last_k_wide = {1'b0, end_offset[10:6]};
  wire single_narrow = last_k_narrow == 6'd0;
  wire single_wide = last_k_wide == 6'd0;
  wire [6:0] reach_narrow = 7'd32 - {2'b00, offset};
  wire [6:0] reach_wide = 7'd64 - {2'b00, offset};
  wire [6:0] len0_narrow = single_narrow ? len_dw[6:0] : reach_narrow;
  wire [6:0] len0_wide = single_wide ? len_dw[6:0] : reach_wide;
  wire [5:0] len_last_m1_narrow = {1'b0, end_offset[4:0]};
  wire [5:0] len_last_m1_wide = end_offset[5:0];

  // Byte counts, a zero-length read counts one byte
  wire [3:0] edge_adjust = {2'b00, last_high} - {2'b00, fbe_low} - 4'd3;
  wire [12:0] total = {len_dw, 2'b00} + {{9{edge_adjust[3]}}, edge_adjust};
  wire [8:0] reach_bytes_narrow = {reach_narrow, 2'b00} - {7'd0, fbe_low};
  wire [8:0] reach_bytes_wide = {reach_wide, 2'b00} - {7'd0, fbe_low};
  wire [12:0] bytes0_narrow = single_narrow ? total : {4'd0, reach_bytes_narrow};
  wire [12:0] bytes0_wide = single_wide ? total : {4'd0, reach_bytes_wide};
  wire [8:0] bytes_last_narrow = {1'b0, len_last_m1_narrow, last_high} + 9'd1;
  wire [8:0] bytes_last_wide = {1'b0, len_last_m1_wide, last_high} + 9'd1;

  // Byte enables of the first sub-request
  wire len0_one_narrow = single_narrow ? one_dw : reach_narrow == 7'd1;
  wire len0_one_wide = single_wide ? one_dw : reach_wide == 7'd1;
  wire [3:0] lbe0_narrow = len0_one_narrow ? 4'h0 : (single_narrow ? lbe : 4'hF);
  wire [3:0] lbe0_wide = len0_one_wide ? 4'h0 : (single_wide ? lbe : 4'hF);

  // Setup register
  always @(posedge clk) begin
    if (!rst_n || ingress_down) begin
      setup_valid_reg <= 1'b0;
    end else if (setup_free) begin
      setup_valid_reg <= head_valid;
    end
  end

  // Age the head against the timeout
  // The flag is registered and sticky, so a launch uses the stamp age of the cycle before and a
  // read that waits past the stamp wrap stays expired.
  wire [`MKB_STAMP_W-1:0] head_stamp = head_body[B_STAMP+:`MKB_STAMP_W];
  wire [`MKB_STAMP_W-1:0] setup_stamp = setup_body_reg[B_STAMP+:`MKB_STAMP_W];
  wire [`MKB_STAMP_W-1:0] head_age = now_stamp - head_stamp;
  wire [`MKB_STAMP_W-1:0] setup_age = now_stamp - setup_stamp;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_expired_reg <= 1'b0;
    end else if (queue_pop) begin
      setup_expired_reg <= head_age > timeout_ticks;
    end else begin
      setup_expired_reg <= setup_expired_reg || setup_age > timeout_ticks;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      setup_hdr_reg        <= hdr;
      setup_body_reg       <= head_body;
      setup_bad_reg        <= head_bad;
      setup_uncor_reg      <= head_uncor;
      setup_zero_reg       <= one_dw && fbe == 4'h0;
      setup_last_k_reg     <= {last_k_wide, last_k_narrow};
      setup_tags_reg       <= {{3'd0, last_k_wide} + 9'd1, {3'd0, last_k_narrow} + 9'd1};
      setup_len0_reg       <= {len0_wide, len0_narrow};
      setup_lbe0_reg       <= {lbe0_wide, lbe0_narrow};
      setup_bytes0_reg     <= {bytes0_wide, bytes0_narrow};
      setup_len_last_reg   <= {{1'b0, len_last_m1_wide} + 7'd1, {1'b0, len_last_m1_narrow} + 7'd1};
      setup_bytes_last_reg <= {bytes_last_wide, bytes_last_narrow};
      setup_total_reg      <= total;
      setup_faddr_reg      <= {addr[9:0], fbe_low};
    end
  end

  // Pick the cut of the step in force now
  // Steps are 256 bytes unless MRRS is 128 bytes.
  wire step256 = mrrs != 3'd0;
  wire [5:0] setup_last_k = step256 ? setup_last_k_reg[11:6] : setup_last_k_reg[5:0];
  wire [8:0] setup_tags = step256 ? setup_tags_reg[17:9] : setup_tags_reg[8:0];
  wire [6:0] setup_len0 = step256 ? setup_len0_reg[13:7] : setup_len0_reg[6:0];
  wire [3:0] setup_lbe0 = step256 ? setup_lbe0_reg[7:4] : setup_lbe0_reg[3:0];
  wire [12:0] setup_bytes0 = step256 ? setup_bytes0_reg[25:13] : setup_bytes0_reg[12:0];
  wire [6:0] setup_len_last = step256 ? setup_len_last_reg[13:7] : setup_len_last_reg[6:0];
  wire [8:0] setup_bytes_last = step256 ? setup_bytes_last_reg[17:9] : setup_bytes_last_reg[8:0];

  // Decide at launch
  // A read of N sub-requests needs N free tags. The free count is taken to lag the handshakes
  // by one cycle, so a tag handed out in this cycle is subtracted here.
  wire alloc_fire = m_alloc_valid && m_alloc_ready;
  wire cut_done = alloc_fire && cut_last_reg;
  wire cut_free = !cut_valid_reg || cut_done;
  wire tags_ok = alloc_fire ? tag_free_count > setup_tags : tag_free_count >= setup_tags;
  wire discard = setup_valid_reg && setup_bad_reg && !cut_valid_reg && !report_busy &&
      !ingress_down;
  wire launch_notag = !peer_usable || setup_expired_reg;
  wire launch = setup_valid_reg && !setup_bad_reg && cut_free && !ingress_down &&
      (launch_notag || tags_ok);

  assign start = discard || launch;

  // Next sub-request of the read being cut
  wire [5:0] next_k = cut_k_reg + 6'd1;
  wire next_last = next_k == cut_last_k_reg;
  wire [9:0] next_addr = {cut_addr_reg[9:5] + (cut_wide_reg ? 5'd2 : 5'd1), 5'd0};
  wire [6:0] next_len = next_last ? cut_len_last_reg : (cut_wide_reg ? 7'd64 : 7'd32);
  wire [12:0] next_bytes = next_last ? {4'd0, cut_bytes_last_reg} :
      (cut_wide_reg ? 13'd256 : 13'd128);
  wire [3:0] orig_lbe = cut_hdr_reg[`MKB_H_LBE];
  reg [3:0] next_fbe;
  reg [3:0] next_lbe;

  always @(*) begin
    next_fbe = 4'hF;
    next_lbe = next_last ? orig_lbe : 4'hF;
    if (next_len == 7'd1) begin
      next_fbe = orig_lbe;
      next_lbe = 4'h0;
    end
  end

  // Setup fields used at launch
  wire [61:0] setup_addr = setup_body_reg[B_ADDR+:62];
  wire [1:0] setup_apar = setup_body_reg[B_APAR+:2];

  // Drop the read being cut at link down, also in mid-chain
  // The tracker cancels or orphans the tags already allocated, one taken in the down cycle too,
  // and never waits for the rest of a chain. No NPH credit returns, because it belongs to the
  // link that went down.
  wire cut_drop = ingress_down && cut_valid_reg;

  // Cut state
  always @(posedge clk) begin
    if (!rst_n) begin
      cut_valid_reg <= 1'b0;
    end else if (launch) begin
      cut_valid_reg <= 1'b1;
    end else if (cut_done || cut_drop) begin
      cut_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      cut_notag_reg      <= launch_notag;
      cut_expired_reg    <= setup_expired_reg;
      cut_hdr_reg        <= setup_hdr_reg;
      cut_hpar_reg       <= setup_body_reg[B_HPAR+:`MKB_HPAR_W];
      cut_page_reg       <= setup_addr[61:10];
      cut_par_reg        <= {setup_apar[1], setup_apar[0] ^ (^setup_addr[9:0])};
      cut_fence_reg      <= setup_body_reg[B_FENCE+:`MKB_FENCE_W];
      cut_fdone_reg      <= setup_body_reg[B_FDONE];
      cut_stamp_reg      <= setup_body_reg[B_STAMP+:`MKB_STAMP_W];
      cut_zero_reg       <= setup_zero_reg;
      cut_wide_reg       <= step256;
      cut_last_k_reg     <= setup_last_k;
      cut_len_last_reg   <= setup_len_last;
      cut_bytes_last_reg <= setup_bytes_last;
      cut_k_reg          <= 6'd0;
      cut_addr_reg       <= setup_addr[9:0];
      cut_len_reg        <= setup_len0;
      cut_fbe_reg        <= setup_hdr_reg[`MKB_H_FBE];
      cut_lbe_reg        <= setup_lbe0;
      cut_bytes_reg      <= launch_notag ? setup_total_reg : setup_bytes0;
      cut_bcrem_reg      <= setup_total_reg[11:0];
      cut_faddr_reg      <= setup_faddr_reg;
      cut_first_reg      <= 1'b1;
      cut_last_reg       <= launch_notag || setup_last_k == 6'd0;
      cut_prev_reg       <= {`MKB_TAG_W{1'b0}};
    end else if (alloc_fire) begin
      cut_k_reg     <= next_k;
      cut_addr_reg  <= next_addr;
      cut_len_reg   <= next_len;
      cut_fbe_reg   <= next_fbe;
      cut_lbe_reg   <= next_lbe;
      cut_bytes_reg <= next_bytes;
      cut_bcrem_reg <= cut_bcrem_reg - cut_bytes_reg[11:0];
      cut_faddr_reg <= {next_addr, 2'b00};
      cut_first_reg <= 1'b0;
      cut_last_reg  <= next_last;
      cut_prev_reg  <= m_alloc_tag;
    end
  end

  // Build the allocation record
  reg [`MKB_TA_W-1:0] alloc_rec;

  always @(*) begin
    alloc_rec = {`MKB_TA_W{1'b0}};
    alloc_rec[`MKB_TA_RID] = cut_hdr_reg[`MKB_H_RID];
    alloc_rec[`MKB_TA_OTAG] = {
      cut_hdr_reg[`MKB_H_T9], cut_hdr_reg[`MKB_H_T8], cut_hdr_reg[`MKB_H_TAG]
    };
    alloc_rec[`MKB_TA_TC] = cut_hdr_reg[`MKB_H_TC];
    alloc_rec[`MKB_TA_ATTR] = {
      cut_hdr_reg[`MKB_H_IDO], cut_hdr_reg[`MKB_H_RO], cut_hdr_reg[`MKB_H_NS]
    };
    alloc_rec[`MKB_TA_FADDR] = cut_faddr_reg;
    alloc_rec[`MKB_TA_SBYTES] = cut_bytes_reg;
    alloc_rec[`MKB_TA_BCREM] = cut_bcrem_reg;
    alloc_rec[`MKB_TA_FIRST] = cut_first_reg;
    alloc_rec[`MKB_TA_LAST] = cut_last_reg;
    alloc_rec[`MKB_TA_ZERO] = cut_zero_reg;
    alloc_rec[`MKB_TA_PREV] = cut_prev_reg;
    alloc_rec[`MKB_TA_STAMP] = cut_stamp_reg;
    alloc_rec[`MKB_TA_NOTAG] = cut_notag_reg;
    alloc_rec[`MKB_TA_EXPIRED] = cut_notag_reg && cut_expired_reg;
  end

  // Build the read item of this sub-request
  wire [9:0] cut_elen = {3'd0, cut_len_reg};
  reg [`MKB_RI_W-1:0] ri_rec;

  always @(*) begin
    ri_rec = {`MKB_RI_W{1'b0}};
    ri_rec[`MKB_RI_HDR] = cut_hdr_reg;
    ri_rec[`MKB_RI_HPAR] = cut_hpar_reg;
    ri_rec[`MKB_RI_EADDR] = {cut_page_reg, cut_addr_reg};
    ri_rec[`MKB_RI_ELEN] = cut_elen;
    ri_rec[`MKB_RI_EFBE] = cut_fbe_reg;
    ri_rec[`MKB_RI_ELBE] = cut_lbe_reg;
    ri_rec[`MKB_RI_EPAR] = {
      ^{cut_elen, cut_fbe_reg, cut_lbe_reg}, cut_par_reg[1], cut_par_reg[0] ^ (^cut_addr_reg)
    };
    ri_rec[`MKB_RI_TAG] = m_alloc_tag;
    ri_rec[`MKB_RI_FENCE] = cut_fence_reg;
    ri_rec[`MKB_RI_FDONE] = cut_fdone_reg;
  end

  // Read item FIFO, written with the tag of the handshake
  wire ri_push = alloc_fire && !cut_notag_reg;
  wire ri_pop = m_ri_valid && m_ri_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ri_wr_reg    <= 1'b0;
      ri_rd_reg    <= 1'b0;
      ri_count_reg <= 2'd0;
    end else begin
      if (ri_push) ri_wr_reg <= !ri_wr_reg;
      if (ri_pop) ri_rd_reg <= !ri_rd_reg;
      if (ri_push && !ri_pop) ri_count_reg <= ri_count_reg + 2'd1;
      else if (!ri_push && ri_pop) ri_count_reg <= ri_count_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (ri_push) ri_rec_reg[ri_wr_reg] <= ri_rec;
  end

  // Return the NPH credit with the last tag, or when the read is discarded
  always @(posedge clk) begin
    if (!rst_n) begin
      npret_reg <= 1'b0;
    end else begin
      npret_reg <= (cut_done && !ingress_down) || discard;
    end
  end

  // Count a corrected record once, as it leaves the queue
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_cor_reg <= 1'b0;
    end else begin
      ecc_cor_reg <= queue_pop && head_cor;
    end
  end

  // Count the reads that wait for tags in the current cycle
  // xlat advertises credits once this count is zero, so a count that lags by a cycle would miss
  // a read that has just entered the queue and show one that a down has just removed.
  assign read_count = queue_level_reg + {5'd0, setup_valid_reg};

  assign m_alloc_valid = cut_valid_reg && (cut_notag_reg || ri_count_reg != RI_DEPTH[1:0]);
  assign m_alloc_rec = alloc_rec;
  assign m_ri_valid = ri_count_reg != 2'd0;
  assign m_ri_rec = ri_rec_reg[ri_rd_reg];
  assign m_npret_valid = npret_reg;
  assign m_parity_valid = discard;
  assign m_parity_uncor = setup_uncor_reg;
  assign m_parity_hdr = setup_hdr_reg;
  assign m_ecc_cor = ecc_cor_reg;

endmodule
