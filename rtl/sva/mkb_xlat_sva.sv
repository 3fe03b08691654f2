// Markab-NTB xlat checker

`include "mkb_defs.vh"

// The checker reads only a few fields of the wide buses it is given.
module mkb_xlat_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       down,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    `MKB_FCFG_W-1:0] fcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       s_req_valid,
    input logic                       s_req_ready,
    input logic [     `MKB_REQ_W-1:0] s_req_rec,
    input logic                       m_pd_valid,
    input logic [ `MKB_PB_SLOT_W-1:0] m_pd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      `MKB_PD_W-1:0] m_pd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       m_rr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      `MKB_RR_W-1:0] m_rr_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       m_lr_valid,
    input logic                       m_lr_ready,
    input logic [      `MKB_LR_W-1:0] m_lr_rec,
    input logic                       m_reg_valid,
    input logic                       m_reg_ready,
    input logic                       m_reg_write,
    input logic                       m_reg_space,
    input logic [`MKB_REG_ADDR_W-1:0] m_reg_addr,
    input logic [                7:0] m_reg_be,
    input logic                       m_reg_qw,
    input logic [               63:0] m_reg_wdata,
    input logic                       s_rsp_valid,
    input logic [     `MKB_RSP_W-1:0] s_rsp_status,
    input logic                       s_tbl_valid,
    input logic                       s_tbl_ready,
    input logic                       s_tbl_write,
    input logic [`MKB_TBL_ADDR_W-1:0] s_tbl_addr,
    input logic [               63:0] s_tbl_wdata,
    input logic                       m_tbl_rvalid,
    input logic                       lcpl_done,
    input logic                       pfc_init_valid,
    input logic                       m_rxfc_init_valid,
    input logic [ `MKB_FC_HRET_W-1:0] m_rxfc_nph_ret,
    input logic [ `MKB_FC_DRET_W-1:0] m_rxfc_npd_ret,
    input logic [     `MKB_EVT_N-1:0] m_evt,
    input logic                       m_log_valid,
    input logic [`MKB_LOG_CODE_W-1:0] m_log_code,
    input logic                       s1_valid_reg,
    input logic                       s2_valid_reg,
    input logic                       s3_valid_reg,
    input logic                       s1_move,
    input logic                       s2_move,
    input logic                       s2_reg_reg,
    input logic                       s3_reg_reg,
    input logic                       s2_fwd,
    input logic                       s2_rd_fwd,
    input logic [                1:0] s2_win_idx_reg,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `MKB_HDR_W-1:0] s2_hdr_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       lut_read,
    input logic [                1:0] lr_count_reg,
    input logic                       npc_empty,
    input logic                       reads_idle,
    input logic                       npc_full,
    input logic                       lr_take,
    input logic [                2:0] lr_side_reg      [0:1],
    input logic                       drain_reg,
    input logic                       down_next,
    input logic                       flush_reg,
    input logic                       rx_busy,
    input logic                       m_flush,
    input logic                       m_func_reset,
    input logic                       s1_old_reg,
    input logic                       s3_old_reg,
    input logic                       lr_push
);

  // Watch only once reset has been seen, because the state before it is random
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam ALLOW_TOTAL = `MKB_ALLOW_N * `MKB_WIN_N;

  // Shadow the allow lists from table writes, kept across link down
  logic allow_valid[ALLOW_TOTAL];
  logic [15:0] allow_rid[ALLOW_TOTAL];
  logic [6:0] allow_idx;
  assign allow_idx = s_tbl_addr[6:0];

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      for (int i = 0; i < ALLOW_TOTAL; i++) begin
        allow_valid[i] <= 1'b0;
        allow_rid[i]   <= 16'd0;
      end
    end else if (s_tbl_valid && s_tbl_ready && s_tbl_write && s_tbl_addr[8] && !s_tbl_addr[7] &&
                 s_tbl_addr[6:5] != 2'd3) begin
      allow_valid[allow_idx] <= s_tbl_wdata[31];
      allow_rid[allow_idx]   <= s_tbl_wdata[15:0];
    end
  end

  function automatic logic shadow_allows(input logic [1:0] win, input logic [15:0] rid);
    shadow_allows = 1'b0;
    for (int e = 0; e < `MKB_ALLOW_N; e++) begin
      if (allow_valid[win*`MKB_ALLOW_N+e] && allow_rid[win*`MKB_ALLOW_N+e] == rid) begin
        shadow_allows = 1'b1;
      end
    end
  endfunction

  // Forward only allowed requesters through enabled windows
  always_ff @(posedge clk) begin
    if (rst_n && reset_seen && s2_move && (s2_fwd || s2_rd_fwd)) begin
      assert (shadow_allows(s2_win_idx_reg, s2_hdr_reg[`MKB_H_RID]))
      else $error("mkb_xlat_sva: forwarded a requester missing from the allow list");
      assert ((s2_win_idx_reg == 2'd0 && fcfg[`MKB_FC_WIN1_EN]) ||
              (s2_win_idx_reg == 2'd1 && fcfg[`MKB_FC_WIN2_EN]) ||
              (s2_win_idx_reg == 2'd2 && fcfg[`MKB_FC_WIN4_EN]))
      else $error("mkb_xlat_sva: forwarded through a disabled window");
    end
  end

  // Track posted slots in ingress order
  logic [`MKB_PB_SLOT_W-1:0] slot_q[$];
  logic [3:0] req_cls;
  logic req_posted;
  assign req_cls = s_req_rec[`MKB_REQ_CLS];
  assign req_posted = (req_cls == `MKB_CLS_MWR) || (req_cls == `MKB_CLS_MSG) ||
      (req_cls == `MKB_CLS_MSGD) || (req_cls == `MKB_CLS_UNSUP_P);

  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      slot_q.delete();
    end else begin
      if (m_pd_valid) begin
        assert (slot_q.size() != 0)
        else $error("mkb_xlat_sva: descriptor without a posted record");
        if (slot_q.size() != 0) begin
          assert (m_pd_slot == slot_q[0])
          else $error("mkb_xlat_sva: descriptor slot %0d, expected %0d", m_pd_slot, slot_q[0]);
          slot_q.pop_front();
        end
      end
      if (s_req_valid && s_req_ready && req_posted) begin
        slot_q.push_back(s_req_rec[`MKB_REQ_SLOT]);
      end
      // Every pending posted record sits in one of three stages or the output register
      assert (slot_q.size() <= 4)
      else $error("mkb_xlat_sva: %0d posted records without a descriptor", slot_q.size());
    end
  end

  // Register port, one access outstanding
  logic reg_out;
  always_ff @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      reg_out <= 1'b0;
    end else if (s_rsp_valid) begin
      reg_out <= 1'b0;
    end else if (m_reg_valid && m_reg_ready) begin
      reg_out <= 1'b1;
    end
  end

  a_reg_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_reg_valid |-> !reg_out);
  a_reg_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_reg_valid && !m_reg_ready |=> m_reg_valid && $stable(
      {m_reg_write, m_reg_space, m_reg_addr, m_reg_be, m_reg_qw, m_reg_wdata}
  ));
  m_rsp_owed :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_rsp_valid |-> reg_out || (m_reg_valid && m_reg_ready));
  m_rsp_status :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_rsp_valid |-> s_rsp_status != 2'd3);

  // Local records
  a_lr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_lr_valid && !m_lr_ready && !down |=> m_lr_valid && $stable(
      m_lr_rec
  ));
  a_lr_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_lr_valid |-> !(^m_lr_rec));
  a_lr_cpld :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_lr_valid && m_lr_rec[`MKB_LR_KIND] == `MKB_LK_CPLD |->
      m_lr_rec[`MKB_LR_STATUS] == `MKB_CPL_SC &&
      (m_lr_rec[`MKB_LR_LEN] == 10'd1 || m_lr_rec[`MKB_LR_LEN] == 10'd2));
  a_lr_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lr_count_reg <= 2'd2);
  a_lr_fdone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_lr_valid |-> !m_lr_rec[`MKB_LR_FDONE]);

  // Table port
  m_tbl_hold :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_tbl_valid && !s_tbl_ready |=> s_tbl_valid && $stable(
      {s_tbl_write, s_tbl_addr, s_tbl_wdata}
  ));
  a_tbl_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_tbl_valid && !s_tbl_ready |=> s_tbl_ready);
  a_tbl_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_tbl_rvalid == $past(
      s_tbl_valid && s_tbl_ready && !s_tbl_write
  ));
  a_tbl_ram_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(lut_read && s_tbl_valid && s_tbl_ready && !s_tbl_addr[8]));

  // Requests and pipeline
  a_ready_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_req_ready && !s_tbl_ready);
  a_ready_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      drain_reg && !down && !flush_reg |-> !s_req_ready);

  // The function resets only once every request of the old link has been committed
  a_flush_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down |-> m_flush);
  a_reset_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_func_reset |-> m_flush);
  a_reset_committed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_func_reset |-> !rx_busy && !s1_valid_reg && !s2_valid_reg && !s3_valid_reg);
  a_flush_ends_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_flush && !down |=> m_flush || $past(m_func_reset));
  a_taken_in_flush_old :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_req_valid && s_req_ready && m_flush |=> s1_old_reg);
  // The registered configuration copy shows the function reset only two cycles after it, so
  // rx must not offer a request of the next link in the cycle after the reset
  a_no_request_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_func_reset && !down |=> !(s_req_valid && s_req_ready && !m_flush))
  else $error("mkb_xlat_sva: request taken in the cycle after the function reset");
  a_old_no_local :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lr_push |-> !s3_old_reg && !down);
  m_req_hold :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_req_valid && !s_req_ready && !down |=> s_req_valid && $stable(
      s_req_rec
  ));
  m_np_end :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_req_valid && !req_posted |->
      s_req_rec[`MKB_REQ_END_KNOWN] && s_req_rec[`MKB_REQ_END_OK]);
  m_cls_known :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_req_valid |-> req_cls <= `MKB_CLS_UNSUP_P);
  a_reg_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s3_valid_reg && s3_reg_reg |-> !s2_valid_reg);
  a_reg_holds_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (s2_valid_reg && s2_reg_reg) || (s3_valid_reg && s3_reg_reg) |-> !s1_move);
  a_reg_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_reg_valid |-> s3_valid_reg && s3_reg_reg);
  a_s1_move :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s1_move |-> s1_valid_reg);
  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s1_move |-> !s2_valid_reg || s2_move);

  // Descriptors
  a_pd_dec :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pd_valid |-> m_pd_desc[`MKB_PD_DEC] != 2'd3);
  a_pd_apar :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pd_valid |-> m_pd_desc[195] == ^m_pd_desc[193:162] &&
      m_pd_desc[194] == ^m_pd_desc[161:132]);
  a_pd_fwd_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pd_valid && m_pd_desc[`MKB_PD_DEC] == `MKB_DEC_FORWARD |->
      m_pd_desc[31:30] == 2'b01);
  a_pd_fwd_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pd_valid && m_pd_desc[`MKB_PD_DEC] == `MKB_DEC_FORWARD |->
      m_pd_desc[`MKB_PD_REASON] == (m_pd_desc[`MKB_H_EP] ? 4'(`MKB_EVT_RX_POISONED) : 4'd0));
  a_pd_fwd_type :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_pd_valid && m_pd_desc[`MKB_PD_DEC] == `MKB_DEC_FORWARD |->
      m_pd_desc[28:24] == `MKB_TYPE_MEM);

  // Forwarded reads
  a_rr_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_rr_valid |-> m_rr_rec[31:29] inside {3'b000, 3'b001} && m_rr_rec[28:24] == `MKB_TYPE_MEM);
  a_rr_apar :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_rr_valid |-> m_rr_rec[195] == ^m_rr_rec[193:162] && m_rr_rec[194] == ^m_rr_rec[161:132]);
  a_rr_hpar :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_rr_valid |-> (^{m_rr_rec[31:0], m_rr_rec[128]}) == 1'b0 &&
      (^{m_rr_rec[63:32], m_rr_rec[129]}) == 1'b0 && (^{m_rr_rec[95:64], m_rr_rec[130]}) == 1'b0 &&
      (^{m_rr_rec[127:96], m_rr_rec[131]}) == 1'b0);
  a_rr_not_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_rr_valid |-> !$past(down));
  a_rr_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(s2_fwd && s2_rd_fwd));

  // Credits and flow control
  m_lcpl_owed :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen) lcpl_done |-> !npc_empty);
  a_npc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(npc_full && lr_take && lr_side_reg[0][2]));

  // Advertise only once the old link has drained, its queued reads included
  logic old_link_gone;
  assign old_link_gone = npc_empty && reads_idle && !s1_valid_reg && !s2_valid_reg && !s3_valid_reg &&
      lr_count_reg == 2'd0;

  // The side goes down in the next cycle
  logic going_down;
  assign going_down = down_next && !down;

  a_init_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_rxfc_init_valid |-> $past(pfc_init_valid));
  a_init_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      down || drain_reg
  ) && (down || drain_reg) && m_rxfc_init_valid |-> old_link_gone && !(m_flush && rx_busy));
  a_init_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pfc_init_valid && old_link_gone && !(m_flush && rx_busy) && !going_down |=> m_rxfc_init_valid);
  a_init_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) going_down |=> !m_rxfc_init_valid);
  a_init_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      down && $past(down) && down_next && pfc_init_valid && m_rxfc_init_valid |=> m_rxfc_init_valid);
  a_ret_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      down || drain_reg
  ) |-> m_rxfc_nph_ret == 0 && m_rxfc_npd_ret == 0);

  // Events and logs
  a_log_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_log_valid |-> m_evt[m_log_code]);
  a_event_log :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      m_evt[`MKB_EVT_UR] || m_evt[`MKB_EVT_CA] || m_evt[`MKB_EVT_HDR_PARITY] |-> m_log_valid);

endmodule

bind mkb_xlat mkb_xlat_sva u_mkb_xlat_sva (.*);
