// Local completion record

`include "mkb_defs.vh"

module mkb_xlat_lrec (
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the requester, tag and attribute fields of the header are used
    input  wire [  `MKB_HDR_W-1:0] hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    pme,
    input  wire                    posted,
    input  wire                    acc_done,
    input  wire                    rd,
    input  wire [             1:0] len,
    input  wire [             2:0] status_in,
    input  wire [  `MKB_EVT_N-1:0] evt_in,
    input  wire [  `MKB_RSP_W-1:0] rsp_status,
    input  wire [            63:0] rsp_data,
    input  wire [            11:0] bc,
    input  wire [             6:0] la,
    input  wire [`MKB_FENCE_W-1:0] fence,
    output reg  [   `MKB_LR_W-1:0] lr,
    output reg  [  `MKB_EVT_N-1:0] evt
);

  function automatic [31:0] byte_swap;
    input [31:0] value;
    begin
      byte_swap = {value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

  // Resolve the completion of a register access
  wire [2:0] rsp_cpl_status = (rsp_status == `MKB_RSP_OK) ? `MKB_CPL_SC :
      (rsp_status == `MKB_RSP_UR) ? `MKB_CPL_UR : `MKB_CPL_CA;
  wire [2:0] status = acc_done ? rsp_cpl_status : status_in;
  wire with_data = acc_done & rd & (status == `MKB_CPL_SC);
  wire [63:0] rsp_wire = {
    (len == 2'd2) ? byte_swap(rsp_data[63:32]) : 32'd0, byte_swap(rsp_data[31:0])
  };

  always @(*) begin
    evt = evt_in;
    if (acc_done && !posted) begin
      evt[`MKB_EVT_UR] = (status == `MKB_CPL_UR);
      evt[`MKB_EVT_CA] = (status == `MKB_CPL_CA);
    end
  end

  // Fill the record
  always @(*) begin
    lr = {`MKB_LR_W{1'b0}};
    if (pme) begin
      lr[`MKB_LR_KIND] = `MKB_LK_PME_TO_ACK;
    end else begin
      lr[`MKB_LR_KIND] = with_data ? `MKB_LK_CPLD : `MKB_LK_CPL;
      lr[`MKB_LR_STATUS] = status;
      lr[`MKB_LR_RID] = hdr[`MKB_H_RID];
      lr[`MKB_LR_TAG] = {hdr[`MKB_H_T9], hdr[`MKB_H_T8], hdr[`MKB_H_TAG]};
      lr[`MKB_LR_TC] = hdr[`MKB_H_TC];
      lr[`MKB_LR_ATTR] = {hdr[`MKB_H_IDO], hdr[`MKB_H_RO], hdr[`MKB_H_NS]};
      lr[`MKB_LR_LADDR] = la;
      lr[`MKB_LR_BCNT] = bc;
      lr[`MKB_LR_LEN] = with_data ? {8'd0, len} : 10'd0;
      lr[`MKB_LR_DATA] = with_data ? rsp_wire : 64'd0;
    end
    lr[`MKB_LR_FENCE] = fence;
    lr[`MKB_LR_PAR]   = ^lr[`MKB_LR_PAR-1:0];
  end

endmodule
