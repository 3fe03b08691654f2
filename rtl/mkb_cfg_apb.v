// APB register port

`include "mkb_defs.vh"

module mkb_cfg_apb (
    input  wire        clk,
    input  wire        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are whole DWs, so the byte address bits are ignored
    input  wire [15:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,
    output wire        m_req_valid,
    input  wire        m_req_ready,
    output wire        m_req_write,
    output wire [13:0] m_req_addr,
    output wire [ 3:0] m_req_be,
    output wire [31:0] m_req_wdata,
    input  wire        s_rsp_valid,
    input  wire        s_rsp_error,
    input  wire [31:0] s_rsp_data
);

  reg issued_reg;
  reg issued_next;

  // Track the transfer in flight
  always @(*) begin
    issued_next = issued_reg;
    if (m_req_valid && m_req_ready) begin
      issued_next = 1'b1;
    end
    if (s_apb_psel && s_apb_penable && s_apb_pready) begin
      issued_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= issued_next;
    end
  end

  // Request from the setup phase on
  assign m_req_valid = rst_n && s_apb_psel && !issued_reg;
  assign m_req_write = s_apb_pwrite;
  assign m_req_addr = s_apb_paddr[15:2];
  assign m_req_be = s_apb_pwrite ? s_apb_pstrb : 4'hf;
  assign m_req_wdata = s_apb_pwdata;

  // Complete on the response
  assign s_apb_pready = rst_n && s_rsp_valid;
  assign s_apb_prdata = s_rsp_data;
  assign s_apb_pslverr = s_rsp_valid && s_rsp_error;

endmodule
