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

  reg request_reg;
  reg request_next;
  reg issued_reg;
  reg issued_next;

  // Register the request of a new transfer, then track it until PREADY
  // The xlat ports also reach the arbiter one cycle after an access is offered,
  // so accesses offered in one cycle still meet there. The transfer fields are
  // not registered, because the master holds them until PREADY.
  always @(*) begin
    request_next = request_reg;
    issued_next  = issued_reg;
    if (request_reg && m_req_ready) begin
      request_next = 1'b0;
      issued_next  = 1'b1;
    end else if (s_apb_psel && !request_reg && !issued_reg) begin
      request_next = 1'b1;
    end
    if (s_apb_psel && s_apb_penable && s_apb_pready) begin
      issued_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
      issued_reg  <= 1'b0;
    end else begin
      request_reg <= request_next;
      issued_reg  <= issued_next;
    end
  end

  assign m_req_valid = request_reg;
  assign m_req_write = s_apb_pwrite;
  assign m_req_addr = s_apb_paddr[15:2];
  assign m_req_be = s_apb_pwrite ? s_apb_pstrb : 4'hf;
  assign m_req_wdata = s_apb_pwdata;

  // Complete on the response
  assign s_apb_pready = rst_n && s_rsp_valid;
  assign s_apb_prdata = s_rsp_data;
  assign s_apb_pslverr = s_rsp_valid && s_rsp_error;

endmodule
