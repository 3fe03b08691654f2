// Register file checks

`include "mkb_defs.vh"

module mkb_cfg_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                3:0] grant,
    input logic                       arbiter_hold,
    input logic                       xlat_a_held_reg,
    input logic                       xlat_b_held_reg,
    input logic                       apb_a_req_valid,
    input logic                       apb_b_req_valid,
    input logic [                1:0] outstanding_reg,
    input logic                       exec_valid_reg,
    input logic                       table_done,
    input logic                       s_reg_a_valid,
    input logic                       s_reg_a_ready,
    input logic                       s_reg_a_write,
    input logic                       s_reg_a_space,
    input logic [`MKB_REG_ADDR_W-1:0] s_reg_a_addr,
    input logic [               63:0] s_reg_a_wdata,
    input logic                       s_reg_a_rsp_valid,
    input logic                       s_reg_b_valid,
    input logic                       s_reg_b_ready,
    input logic                       s_reg_b_write,
    input logic                       s_reg_b_space,
    input logic [`MKB_REG_ADDR_W-1:0] s_reg_b_addr,
    input logic [               63:0] s_reg_b_wdata,
    input logic                       s_reg_b_rsp_valid,
    input logic                       m_tbl_a_valid,
    input logic                       m_tbl_a_ready,
    input logic                       m_tbl_a_write,
    input logic [`MKB_TBL_ADDR_W-1:0] m_tbl_a_addr,
    input logic [               63:0] m_tbl_a_wdata,
    input logic                       m_tbl_a_rvalid,
    input logic                       m_tbl_b_valid,
    input logic                       m_tbl_b_ready,
    input logic                       m_tbl_b_write,
    input logic [`MKB_TBL_ADDR_W-1:0] m_tbl_b_addr,
    input logic [               63:0] m_tbl_b_wdata,
    input logic                       m_tbl_b_rvalid,
    input logic                       exec_deferred,
    input logic                       m_aer_a_valid,
    input logic                       m_aer_b_valid,
    input logic                       m_db_valid,
    input logic                       m_db_qw,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the region and the QW alignment are checked
    input logic [               11:0] m_db_addr
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  wire [3:0] request = {xlat_b_held_reg, xlat_a_held_reg, apb_b_req_valid, apb_a_req_valid};

  // Grants only to a requester, never while held
  assert_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (grant & ~request) == 4'd0);

  assert_no_grant_on_hold :
  assert property (@(posedge clk) disable iff (!reset_seen) arbiter_hold |-> grant == 4'd0);

  assert_no_idle_arbiter :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !arbiter_hold && (request != 4'd0) |-> grant != 4'd0);

  // A waiting requester sees at most three other grants before its own
  logic [2:0] passed_reg[0:3];
  genvar requester;
  generate
    for (requester = 0; requester < 4; requester = requester + 1) begin : g_fair
      always_ff @(posedge clk) begin
        if (!rst_n || !reset_seen || !request[requester] || grant[requester]) begin
          passed_reg[requester] <= 3'd0;
        end else if (grant != 4'd0) begin
          passed_reg[requester] <= passed_reg[requester] + 3'd1;
        end
      end

      assert_fair :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) passed_reg[requester] <= 3'd3);
    end
  endgenerate

  // A waiting requester is granted within four cycles in which the arbiter is free
  logic [2:0] waited_reg[0:3];
  generate
    for (requester = 0; requester < 4; requester = requester + 1) begin : g_wait
      always_ff @(posedge clk) begin
        if (!rst_n || !reset_seen || !request[requester] || grant[requester]) begin
          waited_reg[requester] <= 3'd0;
        end else if (!arbiter_hold && waited_reg[requester] != 3'd7) begin
          waited_reg[requester] <= waited_reg[requester] + 3'd1;
        end
      end

      assert_grant_within_four :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          request[requester] && !arbiter_hold && waited_reg[requester] == 3'd3 |->
          grant[requester]);
    end
  endgenerate

  // Register ports: held requests, one access outstanding, one response each
  assert_reg_a_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_reg_a_valid && !s_reg_a_ready && !outstanding_reg[0] |=> s_reg_a_valid &&
      $stable(
      s_reg_a_write
  ) && $stable(
      s_reg_a_space
  ) && $stable(
      s_reg_a_addr
  ) && $stable(
      s_reg_a_wdata
  ));

  assert_reg_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_reg_b_valid && !s_reg_b_ready && !outstanding_reg[1] |=> s_reg_b_valid &&
      $stable(
      s_reg_b_write
  ) && $stable(
      s_reg_b_space
  ) && $stable(
      s_reg_b_addr
  ) && $stable(
      s_reg_b_wdata
  ));

  assert_reg_a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_reg_a_ready |-> !outstanding_reg[0]);

  assert_reg_b_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_reg_b_ready |-> !outstanding_reg[1]);

  assert_reg_a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_reg_a_rsp_valid |-> outstanding_reg[0]);

  assert_reg_b_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_reg_b_rsp_valid |-> outstanding_reg[1]);

  // Table ports: held requests, read data only for an owed read
  logic read_a_owed_reg;
  logic read_b_owed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      read_a_owed_reg <= 1'b0;
      read_b_owed_reg <= 1'b0;
    end else begin
      if (m_tbl_a_valid && m_tbl_a_ready && !m_tbl_a_write) begin
        read_a_owed_reg <= 1'b1;
      end else if (m_tbl_a_rvalid) begin
        read_a_owed_reg <= 1'b0;
      end
      if (m_tbl_b_valid && m_tbl_b_ready && !m_tbl_b_write) begin
        read_b_owed_reg <= 1'b1;
      end else if (m_tbl_b_rvalid) begin
        read_b_owed_reg <= 1'b0;
      end
    end
  end

  assert_tbl_a_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tbl_a_valid && !m_tbl_a_ready |=> m_tbl_a_valid && $stable(
      m_tbl_a_write
  ) && $stable(
      m_tbl_a_addr
  ) && $stable(
      m_tbl_a_wdata
  ));

  assert_tbl_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_tbl_b_valid && !m_tbl_b_ready |=> m_tbl_b_valid && $stable(
      m_tbl_b_write
  ) && $stable(
      m_tbl_b_addr
  ) && $stable(
      m_tbl_b_wdata
  ));

  assert_tbl_a_rvalid_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tbl_a_rvalid |-> read_a_owed_reg);

  assert_tbl_b_rvalid_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tbl_b_rvalid |-> read_b_owed_reg);

  assert_tbl_a_no_request_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tbl_a_valid |-> !read_a_owed_reg);

  assert_tbl_b_no_request_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tbl_b_valid |-> !read_b_owed_reg);

  // A finished table access never meets a new access in execution
  assert_table_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) table_done |-> !exec_valid_reg);

  // Forwarded accesses are one per cycle and never wait for a table
  assert_one_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {m_aer_a_valid, m_aer_b_valid, m_db_valid}
  ));

  assert_forward_not_deferred :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_aer_a_valid || m_aer_b_valid || m_db_valid |-> !exec_deferred);

  // The db bus carries doorbells, scratchpads, vector map, MSI-X table and PBA only
  assert_db_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_db_valid |->
      m_db_addr[11] || (m_db_addr[11:8] == 4'h1 && m_db_addr[7:6] != 2'b11));

  // A QW on the db bus starts on an even DW
  assert_db_qw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_db_valid && m_db_qw |-> !m_db_addr[0]);

endmodule

bind mkb_cfg mkb_cfg_sva u_mkb_cfg_sva (.*);
