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

  // Setup phase is followed by the access phase
  assert_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  assert_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel);

  // Transfer fields stay put until PREADY
  assert_stable_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  assert_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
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
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  assert_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready |-> s_apb_psel && s_apb_penable && issued_reg);

  // One request per transfer
  assert_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && m_req_ready |=> !m_req_valid);

endmodule

bind mkb_cfg_apb mkb_cfg_apb_sva u_mkb_cfg_apb_sva (.*);
