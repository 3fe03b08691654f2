// Doorbell and MSI-X checker

`include "mkb_defs.vh"

// The checker looks at the handshake and the access, not at every field.
/* verilator lint_off UNUSEDSIGNAL */
module mkb_db_sva #(
    parameter SIDE = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    down,
    input logic                    s_acc_valid,
    input logic                    s_acc_write,
    input logic                    s_acc_func,
    input logic [            11:0] s_acc_addr,
    input logic                    s_acc_qw,
    input logic [            63:0] m_acc_rdata,
    input logic                    m_msi_valid,
    input logic                    m_msi_ready,
    input logic [            63:0] m_msi_addr,
    input logic [            31:0] m_msi_data,
    input logic                    m_msi_fenced,
    input logic [`MKB_FENCE_W-1:0] m_msi_fence
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Byte offsets this instance answers for
  function automatic logic owned(input logic func, input logic [11:0] dw);
    logic [13:0] offset;
    offset = {dw, 2'b00};
    if (func == SIDE[0]) begin
      return offset == 14'h0400 || offset == 14'h0404 ||
          (offset >= 14'h0500 && offset < 14'h0540) ||
          (offset >= 14'h0600 && offset < 14'h0688) ||
          (offset >= 14'h2000 && offset < 14'h2200) ||
          (offset >= 14'h3000 && offset < 14'h3008);
    end
    return offset == 14'h0408 || (offset >= 14'h0540 && offset < 14'h0580);
  endfunction

  wire owned_read = s_acc_valid && !s_acc_write && (owned(
      s_acc_func, s_acc_addr
  ) || (s_acc_qw && owned(
      s_acc_func, s_acc_addr | 12'd1
  )));

  // Access shape
  a_qw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_acc_valid && s_acc_qw |-> !s_acc_addr[0]);

  // Read data only for own accesses, and only in the low DW of a DW read
  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !owned_read |=> m_acc_rdata == 64'd0);
  a_rdata_dw :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_acc_valid && !s_acc_qw |=> m_acc_rdata[63:32] == 32'd0);

  // MSI-X write held until taken
  a_msi_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_msi_valid && !m_msi_ready && !down |=> m_msi_valid && $stable(
      m_msi_addr
  ) && $stable(
      m_msi_data
  ) && $stable(
      m_msi_fenced
  ) && $stable(
      m_msi_fence
  ));

  // Nothing leaves while the function is in reset
  a_msi_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down |=> !m_msi_valid);

  a_msi_dw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_msi_valid |-> m_msi_addr[1:0] == 2'b00);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mkb_db mkb_db_sva #(.SIDE(SIDE)) u_mkb_db_sva (.*);
