// Receive header decode and checks

`include "mkb_defs.vh"

module mkb_rx_dec (
    input  wire [      `MKB_HALF_W-1:0] half_dw,
    input  wire [                  4:0] half_count,
    input  wire [                  2:0] mps,
    output wire [       `MKB_HDR_W-1:0] hdr_raw,
    output wire [      `MKB_HPAR_W-1:0] hpar,
    output wire [                 63:0] data,
    output wire                         four_dw,
    output wire                         has_data,
    output wire [                  7:0] len_short,
    output wire [                 10:0] expect_dw,
    output wire [                 10:0] pay_dw,
    output wire [  `MKB_PB_UNITS_W-1:0] unit_count,
    output wire [`MKB_DROP_UNITS_W-1:0] credit_units,
    output wire                         malformed,
    output reg  [       `MKB_CLS_W-1:0] cls,
    output wire                         posted,
    output wire                         charge_none,
    output wire                         is_cpl,
    output wire                         is_np,
    output wire                         ido,
    output wire [                  3:0] hash
);

  wire [31:0] dw0 = half_dw[31:0];
  wire [31:0] dw1 = half_dw[63:32];
  wire [31:0] dw2 = half_dw[95:64];
  wire [31:0] dw3 = half_dw[127:96];
  wire [31:0] dw4 = half_dw[159:128];
  wire [31:0] dw5 = half_dw[191:160];

  wire [2:0] fmt = dw0[`MKB_H_FMT];
  wire [4:0] tlp_type = dw0[`MKB_H_TYPE];
  wire [9:0] length = dw0[`MKB_H_LEN];
  wire td = dw0[`MKB_H_TD];
  wire [2:0] attr = {dw0[`MKB_H_IDO], dw0[`MKB_H_RO], dw0[`MKB_H_NS]};
  wire [3:0] first_be = dw1[3:0];
  wire [3:0] last_be = dw1[7:4];

  // Pick the header words
  assign four_dw = fmt[0];
  assign has_data = fmt[1];
  assign hdr_raw = {four_dw ? dw3 : 32'd0, dw2, dw1, dw0};
  assign hpar = {^hdr_raw[127:96], ^hdr_raw[95:64], ^hdr_raw[63:32], ^hdr_raw[31:0]};

  // Size the TLP
  wire [10:0] len_dw = {length == 10'd0, length};
  assign len_short = len_dw[7:0];
  assign pay_dw = has_data ? len_dw : 11'd0;
  assign expect_dw = {8'd0, four_dw ? 3'd4 : 3'd3} + pay_dw + {10'd0, td};
  wire [5:0] units_round = len_dw[7:2] + {5'd0, len_dw[1:0] != 2'd0};
  assign unit_count = has_data ? units_round : {`MKB_PB_UNITS_W{1'b0}};

  // Find the header behind any TLP prefixes
  // A TLP with prefixes is malformed, but the sender charged its credits by the header that
  // follows them. Only the TLP's DWs in this half are searched. Without a header there, the TLP
  // is charged as a non-posted request without data.
  localparam HALF_DWS = `MKB_HALF_W / 32;
  localparam CHARGE_W = 16;

  wire [HALF_DWS-1:0] prefix_at;
  wire [HALF_DWS-1:0] header_at;
  wire [CHARGE_W*HALF_DWS-1:0] charge_column;
  wire [CHARGE_W-1:0] charge_fields;

  genvar word, bit_index;
  generate
    for (word = 0; word < HALF_DWS; word = word + 1) begin : g_scan
      wire [31:0] value = half_dw[32*word+:32];
      assign prefix_at[word] = value[`MKB_H_FMT] == 3'b100;
      if (word == 0) begin : g_first
        assign header_at[word] = !prefix_at[word];
      end else begin : g_later
        assign header_at[word] = !prefix_at[word] && (&prefix_at[word-1:0]) && (half_count > word);
      end
      for (bit_index = 0; bit_index < CHARGE_W; bit_index = bit_index + 1) begin : g_bit
        assign charge_column[bit_index*HALF_DWS+word] = header_at[word] &
            (bit_index < 10 ? value[bit_index] : (bit_index < 15 ? value[bit_index+14] : value[30]));
      end
    end
    for (bit_index = 0; bit_index < CHARGE_W; bit_index = bit_index + 1) begin : g_pick
      assign charge_fields[bit_index] = |charge_column[bit_index*HALF_DWS+:HALF_DWS];
    end
  endgenerate

  wire charge_found = |header_at;
  wire charge_data = charge_fields[15];
  wire [4:0] charge_type = charge_fields[14:10];
  wire [10:0] charge_len = {charge_fields[9:0] == 10'd0, charge_fields[9:0]};

  // Class the charge: 0_0000 with data and 1_0xxx posted, 0_101x none, the rest non-posted
  assign posted = charge_found &&
      ((charge_type == `MKB_TYPE_MEM && charge_data) || charge_type[4:3] == 2'b10);
  assign charge_none = charge_found && charge_type[4:1] == 4'b0101;

  // Count the data credits the sender charged, up to 256 for Length 0
  wire [`MKB_DROP_UNITS_W-1:0] credits_round = charge_len[10:2] + {8'd0, charge_len[1:0] != 2'd0};
  assign credit_units = (charge_found && charge_data) ? credits_round : {`MKB_DROP_UNITS_W{1'b0}};

  // Take the first two payload words
  wire [31:0] pay0 = four_dw ? dw4 : dw3;
  wire [31:0] pay1 = four_dw ? dw5 : dw4;
  assign data = {(has_data && len_dw > 11'd1) ? pay1 : 32'd0, has_data ? pay0 : 32'd0};

  // Group the types
  wire t_mem = tlp_type == `MKB_TYPE_MEM;
  wire t_memlk = tlp_type == `MKB_TYPE_MEMLK;
  wire t_io = tlp_type == `MKB_TYPE_IO;
  wire t_cfg0 = tlp_type == `MKB_TYPE_CFG0;
  wire t_cfg1 = tlp_type == `MKB_TYPE_CFG1;
  wire t_cpl = tlp_type == `MKB_TYPE_CPL || tlp_type == `MKB_TYPE_CPLLK;
  wire t_atomic = tlp_type == `MKB_TYPE_FADD || tlp_type == `MKB_TYPE_SWAP ||
      tlp_type == `MKB_TYPE_CAS;
  wire t_msg = tlp_type[4:3] == 2'b10 && tlp_type[2:0] <= 3'b101;

  // Accept defined Fmt and Type pairs
  reg type_ok;
  always @* begin
    case (fmt)
      `MKB_FMT_3DW: type_ok = t_mem | t_memlk | t_io | t_cfg0 | t_cfg1 | t_cpl;
      `MKB_FMT_4DW: type_ok = t_mem | t_memlk | t_msg;
      `MKB_FMT_3DW_D: type_ok = t_mem | t_io | t_cfg0 | t_cfg1 | t_cpl | t_atomic;
      `MKB_FMT_4DW_D: type_ok = t_mem | t_msg | t_atomic;
      default: type_ok = 1'b0;
    endcase
  end

  // Check the payload against MPS
  // MPS values above 512 bytes are treated as 512 because no larger write fits a slot.
  wire [2:0] mps_cap = (mps > 3'd2) ? 3'd2 : mps;
  wire [10:0] mps_dw = 11'd32 << mps_cap;
  wire mps_bad = has_data && len_dw > mps_dw;

  // Check 4 KiB crossing
  wire t_memreq = t_mem | t_memlk;
  wire [9:0] addr_dw = four_dw ? dw3[11:2] : dw2[11:2];
  wire [11:0] page_end = {2'b00, addr_dw} + {1'b0, len_dw};
  wire cross_bad = t_memreq && page_end > 12'd1024;

  // Check byte enables
  wire be_rules = t_memreq | t_io | t_cfg0 | t_cfg1;
  wire first_contig = first_be == 4'b1111 || first_be == 4'b1110 ||
      first_be == 4'b1100 || first_be == 4'b1000;
  wire last_contig = last_be == 4'b1111 || last_be == 4'b0111 ||
      last_be == 4'b0011 || last_be == 4'b0001;
  wire qw_pair = t_memreq && len_dw == 11'd2 && !addr_dw[0];
  reg be_bad;
  always @* begin
    if (len_dw == 11'd1) be_bad = last_be != 4'd0;
    else if (first_be == 4'd0 || last_be == 4'd0) be_bad = 1'b1;
    else be_bad = !qw_pair && !(first_contig && last_contig);
  end

  // Check configuration request fields
  wire cfg_bad = (t_cfg0 | t_cfg1) &&
      (len_dw != 11'd1 || last_be != 4'd0 || dw0[`MKB_H_TC] != 3'd0 || attr != 3'd0);

  assign malformed = !type_ok || mps_bad || cross_bad || (be_rules && be_bad) || cfg_bad;

  // Classify
  assign is_cpl = t_cpl && type_ok;
  assign is_np = !((t_mem && has_data) || t_msg) && !is_cpl;
  always @* begin
    if (t_mem) begin
      if (dw0[`MKB_H_AT] != 2'd0) cls = has_data ? `MKB_CLS_UNSUP_P : `MKB_CLS_UNSUP_NP;
      else cls = has_data ? `MKB_CLS_MWR : `MKB_CLS_MRD;
    end else if (t_cfg0) cls = has_data ? `MKB_CLS_CFGWR : `MKB_CLS_CFGRD;
    else if (t_msg) cls = has_data ? `MKB_CLS_MSGD : `MKB_CLS_MSG;
    else cls = `MKB_CLS_UNSUP_NP;
  end

  // Hash the requester or completer ID
  assign ido  = dw0[`MKB_H_IDO];
  assign hash = dw1[31:28] ^ dw1[27:24] ^ dw1[23:20] ^ dw1[19:16];

endmodule
