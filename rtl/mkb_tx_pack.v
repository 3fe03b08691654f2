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
    input wire slot_disc,
    input wire slot_first,
    input wire slot_cut,
    input wire slot_last,
    input wire slot_rset,
    input wire [11:0] slot_rafter,
    input wire [4:0] slot_rot,
    input wire [11:0] slot_plo,
    input wire [11:0] slot_phi,
    input wire [15:0] slot_wmask,
    input wire slot_hold,
    input wire [191:0] slot_hvec,
    input wire [7:0] slot_hpos,
    input wire [2:0] slot_hcnt,
    input wire [11:0] slot_epos,
    input wire [1:0] slot_ucls,
    input wire slot_uhdr,
    input wire [`MKB_CHG_DATA_W-1:0] slot_udata,
    input wire [`MKB_DATA_W-1:0] s_rd_data,
    input wire [15:0] s_rd_uncor,
    input wire s_rd_bad,
    output wire [6:0] emitted_beat,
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

  localparam integer LANES = 32;
  localparam integer TOP = QUEUE_BEATS - 1;

  genvar g;
  integer j;

  // Rotate by fours
  wire [`MKB_DATA_W-1:0] rot4_data;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_rot4
      assign rot4_data[32*g+:32] = (slot_rot[3:2] == 2'd0) ? s_rd_data[32*g+:32] :
                                   (slot_rot[3:2] == 2'd1) ? s_rd_data[32*((g+28)%32)+:32] :
                                   (slot_rot[3:2] == 2'd2) ? s_rd_data[32*((g+24)%32)+:32] :
                                                             s_rd_data[32*((g+20)%32)+:32];
    end
  endgenerate

  // Stage S1
  reg s1_valid_reg;
  reg s1_drop_reg;
  reg s1_real_reg;
  reg s1_disc_reg;
  reg s1_first_reg;
  reg s1_cut_reg;
  reg s1_last_reg;
  reg s1_rset_reg;
  reg [11:0] s1_rafter_reg;
  reg [2:0] s1_rot_reg;
  reg [11:0] s1_plo_reg;
  reg [11:0] s1_phi_reg;
  reg s1_err_reg;
  reg s1_bad_reg;
  reg [191:0] s1_hvec_reg;
  reg [7:0] s1_hpos_reg;
  reg [2:0] s1_hcnt_reg;
  reg [11:0] s1_epos_reg;
  reg [1:0] s1_ucls_reg;
  reg s1_uhdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] s1_udata_reg;
  reg [`MKB_DATA_W-1:0] s1_data_reg;

  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= slot_valid;
  end

  always @(posedge clk) begin
    s1_drop_reg <= slot_drop || down;
    s1_real_reg <= slot_real;
    s1_disc_reg <= slot_disc;
    s1_first_reg <= slot_first;
    s1_cut_reg <= slot_cut;
    s1_last_reg <= slot_last;
    s1_rset_reg <= slot_rset;
    s1_rafter_reg <= slot_rafter;
    s1_rot_reg <= {slot_rot[4], slot_rot[1:0]};
    s1_plo_reg <= slot_plo;
    s1_phi_reg <= slot_phi;
    s1_err_reg <= slot_real && |(s_rd_uncor & slot_wmask);
    s1_bad_reg <= slot_real && slot_hold && s_rd_bad;
    s1_hvec_reg <= slot_hvec;
    s1_hpos_reg <= slot_hpos;
    s1_hcnt_reg <= slot_hcnt;
    s1_epos_reg <= slot_epos;
    s1_ucls_reg <= slot_ucls;
    s1_uhdr_reg <= slot_uhdr;
    s1_udata_reg <= slot_udata;
    s1_data_reg <= rot4_data;
  end

  // Rotate by ones
  wire [`MKB_DATA_W-1:0] rot1_data;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_rot1
      assign rot1_data[32*g+:32] = (s1_rot_reg[1:0] == 2'd0) ? s1_data_reg[32*g+:32] :
                                   (s1_rot_reg[1:0] == 2'd1) ? s1_data_reg[32*((g+31)%32)+:32] :
                                   (s1_rot_reg[1:0] == 2'd2) ? s1_data_reg[32*((g+30)%32)+:32] :
                                                               s1_data_reg[32*((g+29)%32)+:32];
    end
  endgenerate

  // Stage S2
  reg s2_valid_reg;
  reg s2_drop_reg;
  reg s2_real_reg;
  reg s2_disc_reg;
  reg s2_first_reg;
  reg s2_cut_reg;
  reg s2_last_reg;
  reg s2_rset_reg;
  reg [11:0] s2_rafter_reg;
  reg s2_rot_reg;
  reg [11:0] s2_plo_reg;
  reg [11:0] s2_phi_reg;
  reg s2_err_reg;
  reg s2_bad_reg;
  reg [191:0] s2_hvec_reg;
  reg [7:0] s2_hpos_reg;
  reg [2:0] s2_hcnt_reg;
  reg [11:0] s2_epos_reg;
  reg [1:0] s2_ucls_reg;
  reg s2_uhdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] s2_udata_reg;
  reg [`MKB_DATA_W-1:0] s2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    s2_drop_reg <= s1_drop_reg || down;
    s2_real_reg <= s1_real_reg;
    s2_disc_reg <= s1_disc_reg;
    s2_first_reg <= s1_first_reg;
    s2_cut_reg <= s1_cut_reg;
    s2_last_reg <= s1_last_reg;
    s2_rset_reg <= s1_rset_reg;
    s2_rafter_reg <= s1_rafter_reg;
    s2_rot_reg <= s1_rot_reg[2];
    s2_plo_reg <= s1_plo_reg;
    s2_phi_reg <= s1_phi_reg;
    s2_err_reg <= s1_err_reg;
    s2_bad_reg <= s1_bad_reg;
    s2_hvec_reg <= s1_hvec_reg;
    s2_hpos_reg <= s1_hpos_reg;
    s2_hcnt_reg <= s1_hcnt_reg;
    s2_epos_reg <= s1_epos_reg;
    s2_ucls_reg <= s1_ucls_reg;
    s2_uhdr_reg <= s1_uhdr_reg;
    s2_udata_reg <= s1_udata_reg;
    s2_data_reg <= rot1_data;
  end

  // Beat queue state, flattened so that no beat array is inferred as a memory
  wire [QUEUE_BEATS*`MKB_DATA_W-1:0] queue_data;
  wire [2*QUEUE_BEATS-1:0] queue_sop;
  wire [2*QUEUE_BEATS-1:0] queue_eop;
  wire [8*QUEUE_BEATS-1:0] queue_ldw;
  wire [2*QUEUE_BEATS-1:0] queue_nul;
  reg [6:0] emitted_reg;
  reg [6:0] emitted_next;
  reg [11:0] resolved_reg;
  reg [11:0] resolved_next;
  reg out_valid_reg;
  reg out_valid_next;
  // Only the sign of the gap is read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [11:0] valid_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  reg wire_open_reg;
  reg term_reg;
  reg term_next;
  reg [7:0] tlp_hpos_reg;
  reg [7:0] offset_reg;
  reg at_end_reg;
  reg tlp_nul_reg;
  reg unc_valid_reg;
  reg [1:0] unc_cls_reg;
  reg unc_hdr_reg;
  reg [`MKB_CHG_DATA_W-1:0] unc_data_reg;
  reg null_evt_reg;
  reg parity_evt_reg;

  // Place the current slot
  wire emit = out_valid_reg && m_tx_ready;
  wire [6:0] base_beat = emitted_reg + {6'd0, emit};
  wire act = s2_valid_reg && !s2_drop_reg && !down;

  // A TLP that ended at a half boundary leaves alone when the next TLP cannot fill the rest of
  // its beat in time. Later positions then move by a half, so valid never drops inside a TLP.
  wire [11:0] tail_end = {resolved_reg[11:5] + 7'd1, 5'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] fill_gap = s2_rafter_reg + {offset_reg, 4'd0} - tail_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fills = act && s2_rset_reg && !fill_gap[11];
  wire [6:0] tail_dist = resolved_reg[11:5] - base_beat;
  wire tail_half = at_end_reg && (resolved_reg[4:0] == 5'd16);
  wire unpack_near = tail_half && !fills &&
                ((tail_dist == 7'd0) || ((tail_dist == 7'd1) && act && s2_rset_reg));

  // A cut-through TLP may wait for its next line, so it shares the tail beat only if its first
  // line fills it.
  wire unpack_cut = tail_half && !fills && act && s2_first_reg && s2_cut_reg;
  wire unpack = unpack_near || unpack_cut;
  wire [7:0] offset_eff = offset_reg + {7'd0, unpack};
  wire [11:0] resolved_pre = unpack ? tail_end : resolved_reg;
  wire [11:0] shift = {offset_eff, 4'd0};

  // Map positions into the output stream
  wire [11:0] plo = s2_plo_reg + shift;
  wire [11:0] phi = s2_phi_reg + shift;
  wire [11:0] epos = s2_epos_reg + shift;
  wire [11:0] rafter = s2_rafter_reg + shift;
  wire [7:0] hpos = s2_hpos_reg + offset_eff;
  wire line_cross = phi[11:5] != plo[11:5];
  wire [6:0] line_slot = plo[11:5] - base_beat;
  wire [6:0] hdr_slot = hpos[7:1] - base_beat;
  wire [6:0] eop_slot = epos[11:5] - base_beat;
  wire [`MKB_DATA_W-1:0] line_data = (s2_rot_reg ^ offset_eff[0]) ?
      {s2_data_reg[511:0], s2_data_reg[1023:512]} : s2_data_reg;

  // Leave alone a tail that this slot just completed at a half boundary
  wire [11:0] resolved_after = (act && s2_rset_reg) ? rafter : resolved_pre;
  wire at_end_after = (act && s2_rset_reg) ? s2_last_reg : at_end_reg;
  wire unpack_late = at_end_after && (resolved_after[4:0] == 5'd16) &&
                     (resolved_after[11:5] == base_beat);

  reg [31:0] mask0;
  reg [31:0] mask1;
  always @(*) begin
    for (j = 0; j < LANES; j = j + 1) begin
      mask0[j] = (j[4:0] >= plo[4:0]) && (line_cross || (j[4:0] <= phi[4:0]));
      mask1[j] = line_cross && (j[4:0] <= phi[4:0]);
    end
  end

  // Decide poison or nullify
  wire [6:0] own_hbeat = s2_first_reg ? hpos[7:1] : tlp_hpos_reg[7:1];
  wire own_hhalf = s2_first_reg ? hpos[0] : tlp_hpos_reg[0];
  wire [6:0] own_hdr_slot = own_hbeat - base_beat;
  // A beat on the bus is frozen, so a header already presented counts as sent
  wire hdr_frozen = (own_hdr_slot == 7'd0) && out_valid_reg && !emit;
  wire hdr_queued = s2_first_reg || (!own_hdr_slot[6] && !hdr_frozen);
  wire poison = act && s2_err_reg && hdr_queued;
  wire nul_now = act && (s2_bad_reg || (s2_err_reg && !hdr_queued));
  wire nul_total = nul_now || (!s2_first_reg && tlp_nul_reg);
  wire tlp_end = act && s2_last_reg;

  // Header lanes, DW0 first, with EP set for a poisoned first line
  wire [511:0] hdr_lanes = {
    320'd0, s2_hvec_reg[191:15], s2_hvec_reg[14] | poison, s2_hvec_reg[13:0]
  };

  // Track the TLP open on the wire
  wire open_mid = (wire_open_reg || m_tx_sop[0]) && !m_tx_eop[0];
  wire open_after = (open_mid || m_tx_sop[1]) && !m_tx_eop[1];
  wire open_next = emit ? open_after : wire_open_reg;

  // Shift and write each beat
  generate
    for (g = 0; g < QUEUE_BEATS; g = g + 1) begin : g_beat
      localparam integer NEXT = (g < TOP) ? g + 1 : g;
      localparam [6:0] BEAT = g;

      reg [`MKB_DATA_W-1:0] data_reg;
      reg [`MKB_DATA_W-1:0] data_next;
      reg [1:0] sop_reg;
      reg [1:0] sop_next;
      reg [1:0] eop_reg;
      reg [1:0] eop_next;
      reg [7:0] ldw_reg;
      reg [7:0] ldw_next;
      reg [1:0] nul_reg;
      reg [1:0] nul_next;
      integer lane;

      always @(*) begin
        if (emit && g < TOP) begin
          data_next = queue_data[`MKB_DATA_W*NEXT+:`MKB_DATA_W];
          sop_next  = queue_sop[2*NEXT+:2];
          eop_next  = queue_eop[2*NEXT+:2];
          ldw_next  = queue_ldw[8*NEXT+:8];
          nul_next  = queue_nul[2*NEXT+:2];
        end else if (emit) begin
          data_next = data_reg;
          sop_next  = 2'b00;
          eop_next  = 2'b00;
          ldw_next  = 8'd0;
          nul_next  = 2'b00;
        end else begin
          data_next = data_reg;
          sop_next  = sop_reg;
          eop_next  = eop_reg;
          ldw_next  = ldw_reg;
          nul_next  = nul_reg;
        end

        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (act && s2_real_reg && (((line_slot == BEAT) && mask0[lane]) ||
                                     ((line_slot + 7'd1 == BEAT) && mask1[lane]))) begin
            data_next[32*lane+:32] = line_data[32*lane+:32];
          end else if (act && s2_first_reg && (hdr_slot == BEAT) && (lane[4] == hpos[0]) &&
                       (lane[3:0] < {1'b0, s2_hcnt_reg})) begin
            data_next[32*lane+:32] = hdr_lanes[32*lane[3:0]+:32];
          end
        end

        // Mark starts and ends
        if (act && s2_first_reg && (hdr_slot == BEAT)) begin
          sop_next[hpos[0]] = 1'b1;
        end
        if (tlp_end && (eop_slot == BEAT)) begin
          eop_next[epos[4]] = 1'b1;
          nul_next[epos[4]] = nul_total;
          if (epos[4]) ldw_next[7:4] = epos[3:0];
          else ldw_next[3:0] = epos[3:0];
        end

        // Poison a header already queued
        if (poison && !s2_first_reg && (own_hdr_slot == BEAT)) begin
          if (own_hhalf) data_next[512+`MKB_H_EP] = 1'b1;
          else data_next[`MKB_H_EP] = 1'b1;
        end

        // Flush on link down, ending an open TLP with a nullified beat
        if (down) begin
          sop_next = 2'b00;
          eop_next = (g == 0 && open_next) ? 2'b01 : 2'b00;
          ldw_next = 8'd0;
          nul_next = (g == 0 && open_next) ? 2'b01 : 2'b00;
        end
      end

      always @(posedge clk) begin
        data_reg <= data_next;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          sop_reg <= 2'b00;
          eop_reg <= 2'b00;
          ldw_reg <= 8'd0;
          nul_reg <= 2'b00;
        end else begin
          sop_reg <= sop_next;
          eop_reg <= eop_next;
          ldw_reg <= ldw_next;
          nul_reg <= nul_next;
        end
      end

      assign queue_data[`MKB_DATA_W*g+:`MKB_DATA_W] = data_reg;
      assign queue_sop[2*g+:2] = sop_reg;
      assign queue_eop[2*g+:2] = eop_reg;
      assign queue_ldw[8*g+:8] = ldw_reg;
      assign queue_nul[2*g+:2] = nul_reg;
    end
  endgenerate

  always @(*) begin
    // Advance the frontier
    emitted_next  = base_beat;
    resolved_next = resolved_after;
    if (unpack_late) resolved_next = {resolved_after[11:5] + 7'd1, 5'd0};
    term_next = term_reg && !emit;

    // Restart after link down, behind the nullified beat if one is sent
    if (down) begin
      resolved_next = 12'd32;
      if (open_next) begin
        emitted_next = 7'd0;
        term_next = 1'b1;
      end else begin
        emitted_next = 7'd1;
      end
    end

    valid_gap = resolved_next - {emitted_next + 7'd1, 5'd0};
    out_valid_next = !valid_gap[11];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      emitted_reg <= 7'd0;
      resolved_reg <= 12'd0;
      out_valid_reg <= 1'b0;
      wire_open_reg <= 1'b0;
      term_reg <= 1'b0;
      tlp_hpos_reg <= 8'd0;
      offset_reg <= 8'd0;
      at_end_reg <= 1'b0;
      tlp_nul_reg <= 1'b0;
      unc_valid_reg <= 1'b0;
      unc_cls_reg <= 2'd0;
      unc_hdr_reg <= 1'b0;
      unc_data_reg <= {`MKB_CHG_DATA_W{1'b0}};
      null_evt_reg <= 1'b0;
      parity_evt_reg <= 1'b0;
    end else begin
      emitted_reg   <= emitted_next;
      resolved_reg  <= resolved_next;
      out_valid_reg <= out_valid_next;
      wire_open_reg <= open_next;
      if (down) begin
        offset_reg <= 8'd0;
        at_end_reg <= 1'b0;
      end else begin
        offset_reg <= offset_eff + {7'd0, unpack_late};
        at_end_reg <= at_end_after;
      end
      term_reg <= term_next;

      // Per-TLP error state
      if (down) begin
        tlp_nul_reg <= 1'b0;
      end else if (act && s2_first_reg) begin
        tlp_hpos_reg <= hpos;
        tlp_nul_reg  <= nul_now;
      end else if (act) begin
        tlp_nul_reg <= tlp_nul_reg || nul_now;
      end

      // Take back credits of a nullified or discarded TLP
      unc_valid_reg <= (tlp_end && nul_total) || (act && s2_disc_reg);
      unc_cls_reg <= s2_ucls_reg;
      unc_hdr_reg <= s2_uhdr_reg;
      unc_data_reg <= s2_udata_reg;
      null_evt_reg <= (tlp_end && nul_total) || (down && open_next && !term_reg);
      parity_evt_reg <= act && s2_disc_reg;
    end
  end

  // Outputs
  // Report progress in issue positions, rounding the half offset up
  assign emitted_beat = emitted_reg - offset_reg[7:1] - {6'd0, offset_reg[0]};
  assign m_tx_data = queue_data[`MKB_DATA_W-1:0];
  assign m_tx_valid = out_valid_reg;
  assign m_tx_sop = queue_sop[1:0];
  assign m_tx_eop = queue_eop[1:0];
  assign m_tx_last_dw = queue_ldw[7:0];
  assign m_tx_nullify = queue_nul[1:0];
  assign m_unc_valid = unc_valid_reg;
  assign m_unc_cls = unc_cls_reg;
  assign m_unc_hdr = {{(`MKB_FC_HDR_W - 1) {1'b0}}, unc_hdr_reg};
  assign m_unc_data = {{(`MKB_FC_DATA_W - `MKB_CHG_DATA_W) {1'b0}}, unc_data_reg};

  reg [`MKB_EVT_N-1:0] evt_vector;
  always @(*) begin
    evt_vector = {`MKB_EVT_N{1'b0}};
    evt_vector[`MKB_EVT_TX_NULLIFIED] = null_evt_reg;
    evt_vector[`MKB_EVT_HDR_PARITY] = parity_evt_reg;
  end

  assign m_evt = evt_vector;

endmodule
