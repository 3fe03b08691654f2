// APB port checks

module mkb_cfg_apb_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] s_apb_paddr,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic        m_req_valid,
    input logic        m_req_ready,
    input logic        issued_reg
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Input protocol of the APB master, assumed and checked on the testbench side
  assume_setup_then_access :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  assume_enable_needs_select :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_apb_penable |-> s_apb_psel);

  // Transfer fields held by the master until PREADY
  assume_stable_in_setup :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  assume_held_until_ready :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable &&
      $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  // PREADY is low in reset and only ends an access phase
  assert_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_apb_pready);

  assert_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_apb_pready |-> s_apb_psel && s_apb_penable && issued_reg);

  // One request per transfer
  assert_one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_req_valid && m_req_ready |=> !m_req_valid);

endmodule

bind mkb_cfg_apb mkb_cfg_apb_sva u_mkb_cfg_apb_sva (.*);
