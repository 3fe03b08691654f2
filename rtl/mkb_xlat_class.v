// Request BAR match and classification

`include "mkb_defs.vh"

module mkb_xlat_class (
    /* verilator lint_off UNUSEDSIGNAL */
    // The fence and ring fields of the record are not needed to classify it
    input  wire [ `MKB_REQ_W-1:0] rec,
    input  wire [`MKB_FCFG_W-1:0] fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           63:0] addr,
    output wire                   posted,
    output wire                   par_err,
    output wire                   win,
    output wire [            1:0] win_idx,
    output wire                   lut_need,
    output reg  [            7:0] lut_index,
    output wire [           11:0] bc,
    output wire [            6:0] la,
    output wire [            1:0] npd,
    output reg                    acc,
    output reg                    acc_space,
    output reg                    acc_write,
    output reg                    rd,
    output reg                    drop,
    output reg                    pme,
    output reg                    spl,
    output reg                    poison,
    output reg  [ `MKB_DEC_W-1:0] dec,
    output reg  [            3:0] reason,
    output reg  [            2:0] status
);

  localparam [1:0] WIN_LUT = 2'd0;
  localparam [1:0] WIN_2 = 2'd1;
  localparam [1:0] WIN_4 = 2'd2;

  localparam [3:0] EVT_UR = `MKB_EVT_UR;
  localparam [3:0] EVT_PARITY = `MKB_EVT_HDR_PARITY;
  localparam [3:0] EVT_POISONED = `MKB_EVT_RX_POISONED;
  localparam [3:0] EVT_BAR0_DROP = `MKB_EVT_BAR0_DROP;
  localparam [3:0] EVT_MSG_DROPPED = `MKB_EVT_MSG_DROPPED;

  // Match an address against a base above a log2 size, size 0 disabled
  function automatic bar_match;
    input [63:0] address;
    input [63:0] base;
    input [5:0] size;
    integer b;
    begin
      bar_match = (size != 6'd0);
      for (b = 0; b < 64; b = b + 1) begin
        if (b >= size && address[b] != base[b]) begin
          bar_match = 1'b0;
        end
      end
    end
  endfunction

  // Offset of the lowest enabled byte
  function automatic [1:0] first_byte;
    input [3:0] be;
    begin
      first_byte = be[0] ? 2'd0 : be[1] ? 2'd1 : be[2] ? 2'd2 : be[3] ? 2'd3 : 2'd0;
    end
  endfunction

  // Offset of the highest enabled byte
  function automatic [1:0] last_byte;
    input [3:1] be;
    begin
      last_byte = be[3] ? 2'd3 : be[2] ? 2'd2 : be[1] ? 2'd1 : 2'd0;
    end
  endfunction

  wire [5:0] sz0 = fcfg[`MKB_FC_SZ0];
  wire [5:0] sz1 = fcfg[`MKB_FC_SZ1];
  wire [5:0] sz2 = fcfg[`MKB_FC_SZ2];
  wire [5:0] sz4 = fcfg[`MKB_FC_SZ4];
  wire [5:0] seg_size = sz1 - 6'd8;

  wire [127:0] hdr = rec[`MKB_REQ_HDR];
  wire [3:0] hpar = rec[`MKB_REQ_HPAR];
  wire [3:0] cls = rec[`MKB_REQ_CLS];
  wire end_good = rec[`MKB_REQ_END_KNOWN] & rec[`MKB_REQ_END_OK];
  wire [1:0] fmt = hdr[30:29];
  wire [4:0] tlp_type = hdr[`MKB_H_TYPE];
  wire [9:0] len = hdr[`MKB_H_LEN];
  wire [3:0] fbe = hdr[`MKB_H_FBE];
  wire [3:1] lbe = hdr[39:37];
  wire [7:0] code = hdr[`MKB_H_MSGCODE];
  wire ep = hdr[`MKB_H_EP];

  assign addr = fmt[0] ? {hdr[95:64], hdr[127:98], 2'b00} : {32'd0, hdr[95:66], 2'b00};
  assign posted = (cls == `MKB_CLS_MWR) | (cls == `MKB_CLS_MSG) | (cls == `MKB_CLS_MSGD) |
      (cls == `MKB_CLS_UNSUP_P);
  assign par_err = (^{hdr[31:0], hpar[0]}) | (^{hdr[63:32], hpar[1]}) |
      (^{hdr[95:64], hpar[2]}) | (^{hdr[127:96], hpar[3]});

  // Match memory requests against the BARs in priority order
  wire mem = (cls == `MKB_CLS_MWR) | (cls == `MKB_CLS_MRD);
  wire mem_en = fcfg[`MKB_FC_MSE] & ~fcfg[`MKB_FC_D3HOT] & mem;
  wire in_bar0 = bar_match(addr, {32'd0, fcfg[`MKB_FC_BAR0]}, sz0);
  wire in_bar1 = bar_match(addr, {32'd0, fcfg[`MKB_FC_BAR1]}, sz1);
  wire in_bar2 = bar_match(addr, fcfg[`MKB_FC_BAR2], sz2);
  wire in_bar4 = bar_match(addr, fcfg[`MKB_FC_BAR4], sz4);
  wire hit0 = mem_en & in_bar0;
  wire hit1 = mem_en & ~in_bar0 & in_bar1;
  wire hit2 = mem_en & ~in_bar0 & ~in_bar1 & in_bar2;
  wire hit4 = mem_en & ~in_bar0 & ~in_bar1 & ~in_bar2 & in_bar4;
  assign win = hit1 | hit2 | hit4;
  assign win_idx = hit1 ? WIN_LUT : hit2 ? WIN_2 : WIN_4;
  assign lut_need = hit1;

  // Pick the lookup-table segment
  integer k;
  always @(*) begin
    lut_index = 8'd0;
    for (k = 12; k < 24; k = k + 1) begin
      if (seg_size == k[5:0]) begin
        lut_index = addr[k+:8];
      end
    end
  end

  // Work out byte count and lower address of a completion
  wire mrd_rule = ((tlp_type == `MKB_TYPE_MEM) | (tlp_type == `MKB_TYPE_MEMLK)) & ~fmt[1];
  wire [1:0] first = first_byte(fbe);
  // A length of 1024 DW gives 4096 bytes, which the 12-bit field carries as 0.
  wire [11:0] multi_bc = {len, 2'b00} - {10'd0, first} - {10'd0, 2'd3 - last_byte(lbe)};
  wire [11:0] single_bc = (fbe == 4'd0) ? 12'd1 : {10'd0, last_byte(
      fbe[3:1]
  )} - {10'd0, first} + 12'd1;
  // An AtomicOp completion carries the operand size: the payload of a FetchAdd or Swap, half the
  // payload of a CAS
  wire atomic_rule = fmt[1] & ((tlp_type == `MKB_TYPE_FADD) | (tlp_type == `MKB_TYPE_SWAP) |
      (tlp_type == `MKB_TYPE_CAS));
  wire [11:0] atomic_bc = (tlp_type == `MKB_TYPE_CAS) ? {1'b0, len, 1'b0} : {len, 2'b00};
  assign bc  = mrd_rule ? ((len == 10'd1) ? single_bc : multi_bc) : atomic_rule ? atomic_bc : 12'd4;
  assign la  = mrd_rule ? {addr[6:2], first} : 7'd0;

  // Count the data credits a non-posted request consumed
  assign npd = !fmt[1] ? 2'd0 : (len > 10'd8 || len == 10'd0) ? 2'd3 : (len > 10'd4) ? 2'd2 : 2'd1;

  // Classify everything that does not need a window
  wire bar0_size_ok = (len == 10'd1) | ((len == 10'd2) & ~addr[2]);
  wire cfg_ok = (tlp_type == `MKB_TYPE_CFG0) & (hdr[`MKB_H_CFG_FUNC] == 3'd0);

  always @(*) begin
    acc = 1'b0;
    acc_space = 1'b0;
    acc_write = 1'b0;
    rd = 1'b0;
    drop = 1'b0;
    pme = 1'b0;
    spl = 1'b0;
    poison = 1'b0;
    dec = `MKB_DEC_DISCARD;
    reason = EVT_UR;
    status = `MKB_CPL_UR;
    if (par_err) begin
      drop   = ~posted;
      reason = EVT_PARITY;
    end else begin
      case (cls)
        `MKB_CLS_MWR: begin
          if (hit0) begin
            if (ep) begin
              reason = EVT_POISONED;
            end else if (!bar0_size_ok || !end_good) begin
              reason = EVT_BAR0_DROP;
            end else begin
              acc = 1'b1;
              acc_write = 1'b1;
              dec = `MKB_DEC_LOCAL;
              reason = 4'd0;
            end
          end
        end
        `MKB_CLS_MRD: begin
          if (hit0) begin
            if (bar0_size_ok) begin
              acc = 1'b1;
              rd  = 1'b1;
            end else begin
              status = `MKB_CPL_CA;
            end
          end
        end
        `MKB_CLS_CFGRD: begin
          if (cfg_ok) begin
            acc = 1'b1;
            acc_space = 1'b1;
            rd = 1'b1;
          end
        end
        `MKB_CLS_CFGWR: begin
          poison = ep;
          if (cfg_ok && !ep) begin
            acc = 1'b1;
            acc_space = 1'b1;
            acc_write = 1'b1;
          end
        end
        `MKB_CLS_MSG, `MKB_CLS_MSGD: begin
          if (code == `MKB_MSG_PME_TURN_OFF || code == `MKB_MSG_SET_SLOT_PWR) begin
            if (end_good) begin
              pme = (code == `MKB_MSG_PME_TURN_OFF);
              spl = (code == `MKB_MSG_SET_SLOT_PWR);
              dec = `MKB_DEC_LOCAL;
              reason = 4'd0;
            end else begin
              reason = EVT_MSG_DROPPED;
            end
          end else if (code == `MKB_MSG_VENDOR1) begin
            reason = EVT_MSG_DROPPED;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
