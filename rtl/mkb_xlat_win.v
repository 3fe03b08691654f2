// Request window check and translation

`include "mkb_defs.vh"

module mkb_xlat_win (
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window fields of the function configuration are used here
    input  wire [ `MKB_FCFG_W-1:0] fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `MKB_HDR_W-1:0] hdr,
    input  wire [ `MKB_HPAR_W-1:0] hpar,
    input  wire [            63:0] addr,
    input  wire [`MKB_FENCE_W-1:0] fence,
    input  wire                    fdone,
    input  wire                    posted,
    input  wire                    win,
    input  wire [             1:0] win_idx,
    input  wire [            63:0] lut,
    input  wire [  `MKB_WIN_N-1:0] allow_hit,
    input  wire                    acc,
    input  wire                    drop,
    input  wire                    poison,
    input  wire [  `MKB_DEC_W-1:0] dec_in,
    input  wire [             3:0] reason_in,
    input  wire [             2:0] status_in,
    output reg  [             2:0] status,
    output reg                     fwd,
    output reg                     rd_fwd,
    output wire [   `MKB_PD_W-1:0] desc,
    output wire [   `MKB_RR_W-1:0] rr_rec,
    output reg  [  `MKB_EVT_N-1:0] evt
);

  localparam [1:0] WIN_LUT = 2'd0;
  localparam [1:0] WIN_2 = 2'd1;

  localparam [3:0] EVT_UR = `MKB_EVT_UR;
  localparam [3:0] EVT_CA = `MKB_EVT_CA;
  localparam [3:0] EVT_POISONED = `MKB_EVT_RX_POISONED;

  // Keep the offset below a log2 size and take the rest from a base
  function automatic [63:0] replace_low;
    input [63:0] base;
    input [63:0] address;
    input [5:0] size;
    integer b;
    begin
      for (b = 0; b < 64; b = b + 1) begin
        replace_low[b] = (b < size) ? address[b] : base[b];
      end
    end
  endfunction

  reg [`MKB_DEC_W-1:0] dec;
  reg [3:0] reason;

  wire [5:0] seg_size = fcfg[`MKB_FC_SZ1] - 6'd8;
  wire ep = hdr[`MKB_H_EP];

  // Pick the window
  wire [5:0] win_size = (win_idx == WIN_LUT) ? seg_size :
      (win_idx == WIN_2) ? fcfg[`MKB_FC_SZ2] : fcfg[`MKB_FC_SZ4];
  wire [63:0] win_base = (win_idx == WIN_LUT) ? lut :
      (win_idx == WIN_2) ? fcfg[`MKB_FC_XLAT2] : fcfg[`MKB_FC_XLAT4];
  wire [63:0] xlat_addr = replace_low(win_base, addr, win_size);
  wire win_en = (win_idx == WIN_LUT) ? (fcfg[`MKB_FC_WIN1_EN] & lut[0]) :
      (win_idx == WIN_2) ? fcfg[`MKB_FC_WIN2_EN] : fcfg[`MKB_FC_WIN4_EN];
  wire allowed = allow_hit[win_idx];

  // Decide the window outcome
  // A read goes to the read queue whether or not the peer can be used, because the splitter
  // answers it in the completion mode when it leaves the queue.
  always @(*) begin
    dec = dec_in;
    reason = reason_in;
    status = status_in;
    fwd = 1'b0;
    rd_fwd = 1'b0;
    if (win) begin
      if (!win_en) begin
        dec = `MKB_DEC_DISCARD;
        reason = EVT_UR;
        status = `MKB_CPL_UR;
      end else if (!allowed) begin
        dec = `MKB_DEC_DISCARD;
        reason = EVT_CA;
        status = `MKB_CPL_CA;
      end else if (posted) begin
        // split counts a poisoned write once its end is known to be good
        dec = `MKB_DEC_FORWARD;
        reason = ep ? EVT_POISONED : 4'd0;
        fwd = 1'b1;
      end else begin
        rd_fwd = 1'b1;
      end
    end
  end

  // Build the posted descriptor and the read record
  wire [61:0] pd_addr = fwd ? xlat_addr[63:2] : 62'd0;
  assign desc   = {reason, dec, ^pd_addr[61:30], ^pd_addr[29:0], pd_addr, hpar, hdr};
  assign rr_rec = {fdone, fence, ^xlat_addr[63:32], ^xlat_addr[31:2], xlat_addr[63:2], hpar, hdr};

  // Collect the events of a non-posted outcome
  always @(*) begin
    evt = {`MKB_EVT_N{1'b0}};
    if (drop) begin
      evt[`MKB_EVT_HDR_PARITY] = 1'b1;
    end else if (!posted && !acc && !rd_fwd) begin
      evt[`MKB_EVT_UR] = (status == `MKB_CPL_UR);
      evt[`MKB_EVT_CA] = (status == `MKB_CPL_CA);
      evt[`MKB_EVT_RX_POISONED] = poison;
    end
  end

  // Only the DW address of the translation is carried
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, xlat_addr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
