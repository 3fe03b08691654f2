// Markab-NTB request translation and commit

`include "mkb_defs.vh"

module mkb_xlat (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           down,
    input  wire                           peer_usable,
    input  wire [        `MKB_FCFG_W-1:0] fcfg,
    input  wire [       `MKB_FENCE_W-1:0] peer_posted_cnt,
    input  wire                           s_req_valid,
    output wire                           s_req_ready,
    input  wire [         `MKB_REQ_W-1:0] s_req_rec,
    output wire                           m_pd_valid,
    output wire [     `MKB_PB_SLOT_W-1:0] m_pd_slot,
    output wire [          `MKB_PD_W-1:0] m_pd_desc,
    output wire                           m_lr_valid,
    input  wire                           m_lr_ready,
    output wire [          `MKB_LR_W-1:0] m_lr_rec,
    output wire                           m_reg_valid,
    input  wire                           m_reg_ready,
    output wire                           m_reg_write,
    output wire                           m_reg_space,
    output wire [    `MKB_REG_ADDR_W-1:0] m_reg_addr,
    output wire [                    7:0] m_reg_be,
    output wire                           m_reg_qw,
    output wire [                   63:0] m_reg_wdata,
    output wire [                   12:0] m_reg_cfg_id,
    input  wire                           s_rsp_valid,
    input  wire [         `MKB_RSP_W-1:0] s_rsp_status,
    input  wire [                   63:0] s_rsp_data,
    input  wire                           s_tbl_valid,
    output wire                           s_tbl_ready,
    input  wire                           s_tbl_write,
    input  wire [    `MKB_TBL_ADDR_W-1:0] s_tbl_addr,
    input  wire [                   63:0] s_tbl_wdata,
    output wire                           m_tbl_rvalid,
    output wire [                   63:0] m_tbl_rdata,
    output wire                           m_spl_valid,
    output wire [                    9:0] m_spl_value,
    input  wire                           lcpl_done,
    input  wire [                    1:0] s_drop_valid,
    input  wire [                    1:0] s_drop_posted,
    input  wire [2*`MKB_DROP_UNITS_W-1:0] s_drop_units,
    input  wire [     `MKB_FC_HRET_W-1:0] pfc_ph_ret,
    input  wire [     `MKB_FC_DRET_W-1:0] pfc_pd_ret,
    input  wire [      `MKB_FC_HDR_W-1:0] pfc_init_ph,
    input  wire [     `MKB_FC_DATA_W-1:0] pfc_init_pd,
    input  wire                           pfc_init_valid,
    output wire [     `MKB_FC_HRET_W-1:0] m_rxfc_ph_ret,
    output wire [     `MKB_FC_DRET_W-1:0] m_rxfc_pd_ret,
    output wire [     `MKB_FC_HRET_W-1:0] m_rxfc_nph_ret,
    output wire [     `MKB_FC_DRET_W-1:0] m_rxfc_npd_ret,
    output wire [      `MKB_FC_HDR_W-1:0] m_rxfc_init_ph,
    output wire [     `MKB_FC_DATA_W-1:0] m_rxfc_init_pd,
    output wire [      `MKB_FC_HDR_W-1:0] m_rxfc_init_nph,
    output wire [     `MKB_FC_DATA_W-1:0] m_rxfc_init_npd,
    output wire [      `MKB_FC_HDR_W-1:0] m_rxfc_init_cplh,
    output wire [     `MKB_FC_DATA_W-1:0] m_rxfc_init_cpld,
    output wire                           m_rxfc_init_valid,
    output wire [         `MKB_EVT_N-1:0] m_evt,
    output wire                           m_log_valid,
    output wire [    `MKB_LOG_CODE_W-1:0] m_log_code,
    output wire [         `MKB_HDR_W-1:0] m_log_hdr
);

  // Register access states at commit
  localparam [1:0] ACC_NONE = 2'd0;
  localparam [1:0] ACC_REQ = 2'd1;
  localparam [1:0] ACC_WAIT = 2'd2;
  localparam [1:0] ACC_DONE = 2'd3;

  // Windows
  localparam [1:0] WIN_LUT = 2'd0;
  localparam [1:0] WIN_2 = 2'd1;
  localparam [1:0] WIN_4 = 2'd2;

  localparam [3:0] EVT_UR = `MKB_EVT_UR;
  localparam [3:0] EVT_CA = `MKB_EVT_CA;
  localparam [3:0] EVT_PARITY = `MKB_EVT_HDR_PARITY;
  localparam [3:0] EVT_POISONED = `MKB_EVT_RX_POISONED;
  localparam [3:0] EVT_BAR0_DROP = `MKB_EVT_BAR0_DROP;
  localparam [3:0] EVT_MSG_DROPPED = `MKB_EVT_MSG_DROPPED;

  function automatic [31:0] byte_swap;
    input [31:0] value;
    begin
      byte_swap = {value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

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

  // ---------------------------------------------------------------------------
  // Stage 1, BAR match and classification

  reg s1_valid_reg;
  reg s1_kill_reg;
  reg [`MKB_REQ_W-1:0] s1_rec_reg;

  wire [127:0] s1_hdr = s1_rec_reg[`MKB_REQ_HDR];
  wire [3:0] s1_hpar = s1_rec_reg[`MKB_REQ_HPAR];
  wire [63:0] s1_data = s1_rec_reg[`MKB_REQ_DATA];
  wire [3:0] s1_cls = s1_rec_reg[`MKB_REQ_CLS];
  wire s1_end_good = s1_rec_reg[`MKB_REQ_END_KNOWN] & s1_rec_reg[`MKB_REQ_END_OK];
  wire [1:0] s1_fmt = s1_hdr[30:29];
  wire [4:0] s1_type = s1_hdr[`MKB_H_TYPE];
  wire [9:0] s1_len = s1_hdr[`MKB_H_LEN];
  wire [3:0] s1_fbe = s1_hdr[`MKB_H_FBE];
  wire [3:1] s1_lbe = s1_hdr[39:37];
  wire [7:0] s1_code = s1_hdr[`MKB_H_MSGCODE];
  wire s1_ep = s1_hdr[`MKB_H_EP];
  wire [63:0] s1_addr = s1_fmt[0] ? {s1_hdr[95:64], s1_hdr[127:98], 2'b00} :
      {32'd0, s1_hdr[95:66], 2'b00};

  wire s1_posted = (s1_cls == `MKB_CLS_MWR) | (s1_cls == `MKB_CLS_MSG) |
      (s1_cls == `MKB_CLS_MSGD) | (s1_cls == `MKB_CLS_UNSUP_P);
  wire s1_par_err = (^{s1_hdr[31:0], s1_hpar[0]}) | (^{s1_hdr[63:32], s1_hpar[1]}) |
      (^{s1_hdr[95:64], s1_hpar[2]}) | (^{s1_hdr[127:96], s1_hpar[3]});

  // Match memory requests against the BARs in priority order
  wire s1_mem = (s1_cls == `MKB_CLS_MWR) | (s1_cls == `MKB_CLS_MRD);
  wire s1_mem_en = fcfg[`MKB_FC_MSE] & ~fcfg[`MKB_FC_D3HOT] & s1_mem;
  wire s1_in_bar0 = bar_match(s1_addr, {32'd0, fcfg[`MKB_FC_BAR0]}, sz0);
  wire s1_in_bar1 = bar_match(s1_addr, {32'd0, fcfg[`MKB_FC_BAR1]}, sz1);
  wire s1_in_bar2 = bar_match(s1_addr, fcfg[`MKB_FC_BAR2], sz2);
  wire s1_in_bar4 = bar_match(s1_addr, fcfg[`MKB_FC_BAR4], sz4);
  wire s1_hit0 = s1_mem_en & s1_in_bar0;
  wire s1_hit1 = s1_mem_en & ~s1_in_bar0 & s1_in_bar1;
  wire s1_hit2 = s1_mem_en & ~s1_in_bar0 & ~s1_in_bar1 & s1_in_bar2;
  wire s1_hit4 = s1_mem_en & ~s1_in_bar0 & ~s1_in_bar1 & ~s1_in_bar2 & s1_in_bar4;
  wire s1_win = s1_hit1 | s1_hit2 | s1_hit4;
  wire [1:0] s1_win_idx = s1_hit1 ? WIN_LUT : s1_hit2 ? WIN_2 : WIN_4;

  // Pick the lookup-table segment
  reg [7:0] s1_lut_index;
  integer k;
  always @(*) begin
    s1_lut_index = 8'd0;
    for (k = 12; k < 24; k = k + 1) begin
      if (seg_size == k[5:0]) begin
        s1_lut_index = s1_addr[k+:8];
      end
    end
  end

  // Work out byte count and lower address of a read completion
  wire s1_mrd_rule = ((s1_type == `MKB_TYPE_MEM) | (s1_type == `MKB_TYPE_MEMLK)) & ~s1_fmt[1];
  wire [1:0] s1_first = first_byte(s1_fbe);
  // A length of 1024 DW gives 4096 bytes, which the 12-bit field carries as 0.
  wire [11:0] s1_multi_bc = {s1_len, 2'b00} - {10'd0, s1_first} - {10'd0, 2'd3 - last_byte(s1_lbe)};
  wire [11:0] s1_single_bc = (s1_fbe == 4'd0) ? 12'd1 : {10'd0, last_byte(
      s1_fbe[3:1]
  )} - {10'd0, s1_first} + 12'd1;
  wire [11:0] s1_bc = !s1_mrd_rule ? 12'd4 : (s1_len == 10'd1) ? s1_single_bc : s1_multi_bc;
  wire [6:0] s1_la = s1_mrd_rule ? {s1_addr[6:2], s1_first} : 7'd0;

  // Count the data credits a non-posted request consumed
  wire [1:0] s1_npd = !s1_fmt[1] ? 2'd0 : (s1_len > 10'd8 || s1_len == 10'd0) ? 2'd3 :
      (s1_len > 10'd4) ? 2'd2 : 2'd1;

  // Classify everything that does not need a window
  wire s1_bar0_size_ok = (s1_len == 10'd1) | ((s1_len == 10'd2) & ~s1_addr[2]);
  wire s1_cfg_ok = (s1_type == `MKB_TYPE_CFG0) & (s1_hdr[`MKB_H_CFG_FUNC] == 3'd0);

  reg s1_reg;
  reg s1_reg_space;
  reg s1_reg_write;
  reg s1_rd;
  reg s1_drop;
  reg s1_pme;
  reg s1_spl;
  reg s1_poison;
  reg [`MKB_DEC_W-1:0] s1_dec;
  reg [3:0] s1_reason;
  reg [2:0] s1_status;

  always @(*) begin
    s1_reg = 1'b0;
    s1_reg_space = 1'b0;
    s1_reg_write = 1'b0;
    s1_rd = 1'b0;
    s1_drop = 1'b0;
    s1_pme = 1'b0;
    s1_spl = 1'b0;
    s1_poison = 1'b0;
    s1_dec = `MKB_DEC_DISCARD;
    s1_reason = EVT_UR;
    s1_status = `MKB_CPL_UR;
    if (s1_par_err) begin
      s1_drop   = ~s1_posted;
      s1_reason = EVT_PARITY;
    end else begin
      case (s1_cls)
        `MKB_CLS_MWR: begin
          if (s1_hit0) begin
            if (s1_ep) begin
              s1_reason = EVT_POISONED;
            end else if (!s1_bar0_size_ok || !s1_end_good) begin
              s1_reason = EVT_BAR0_DROP;
            end else begin
              s1_reg = 1'b1;
              s1_reg_write = 1'b1;
              s1_dec = `MKB_DEC_LOCAL;
              s1_reason = 4'd0;
            end
          end
        end
        `MKB_CLS_MRD: begin
          if (s1_hit0) begin
            if (s1_bar0_size_ok) begin
              s1_reg = 1'b1;
              s1_rd  = 1'b1;
            end else begin
              s1_status = `MKB_CPL_CA;
            end
          end
        end
        `MKB_CLS_CFGRD: begin
          if (s1_cfg_ok) begin
            s1_reg = 1'b1;
            s1_reg_space = 1'b1;
            s1_rd = 1'b1;
          end
        end
        `MKB_CLS_CFGWR: begin
          s1_poison = s1_ep;
          if (s1_cfg_ok && !s1_ep) begin
            s1_reg = 1'b1;
            s1_reg_space = 1'b1;
            s1_reg_write = 1'b1;
          end
        end
        `MKB_CLS_MSG, `MKB_CLS_MSGD: begin
          if (s1_code == `MKB_MSG_PME_TURN_OFF || s1_code == `MKB_MSG_SET_SLOT_PWR) begin
            if (s1_end_good) begin
              s1_pme = (s1_code == `MKB_MSG_PME_TURN_OFF);
              s1_spl = (s1_code == `MKB_MSG_SET_SLOT_PWR);
              s1_dec = `MKB_DEC_LOCAL;
              s1_reason = 4'd0;
            end else begin
              s1_reason = EVT_MSG_DROPPED;
            end
          end else if (s1_code == `MKB_MSG_VENDOR1) begin
            s1_reason = EVT_MSG_DROPPED;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, window, allow list and translation

  reg s2_valid_reg;
  reg s2_kill_reg;
  reg [`MKB_HDR_W-1:0] s2_hdr_reg;
  reg [`MKB_HPAR_W-1:0] s2_hpar_reg;
  reg [63:0] s2_data_reg;
  reg [`MKB_PB_SLOT_W-1:0] s2_slot_reg;
  reg [63:0] s2_addr_reg;
  reg s2_posted_reg;
  reg s2_win_reg;
  reg [1:0] s2_win_idx_reg;
  reg s2_reg_reg;
  reg s2_reg_space_reg;
  reg s2_reg_write_reg;
  reg s2_rd_reg;
  reg s2_drop_reg;
  reg s2_pme_reg;
  reg s2_spl_reg;
  reg s2_poison_reg;
  reg [`MKB_DEC_W-1:0] s2_dec_reg;
  reg [3:0] s2_reason_reg;
  reg [2:0] s2_status_reg;
  reg [11:0] s2_bc_reg;
  reg [6:0] s2_la_reg;
  reg [1:0] s2_npd_reg;
  reg s2_lut_first_reg;
  reg [63:0] s2_lut_hold_reg;

  wire [63:0] lut_entry;
  wire lut_yield;
  wire [`MKB_WIN_N-1:0] allow_hit;

  wire s2_ep = s2_hdr_reg[`MKB_H_EP];
  wire [63:0] s2_lut = s2_lut_first_reg ? lut_entry : s2_lut_hold_reg;
  wire [5:0] s2_win_size = (s2_win_idx_reg == WIN_LUT) ? seg_size :
      (s2_win_idx_reg == WIN_2) ? sz2 : sz4;
  wire [63:0] s2_win_base = (s2_win_idx_reg == WIN_LUT) ? s2_lut :
      (s2_win_idx_reg == WIN_2) ? fcfg[`MKB_FC_XLAT2] : fcfg[`MKB_FC_XLAT4];
  wire [63:0] s2_xlat_addr = replace_low(s2_win_base, s2_addr_reg, s2_win_size);
  wire s2_win_en = (s2_win_idx_reg == WIN_LUT) ? (fcfg[`MKB_FC_WIN1_EN] & s2_lut[0]) :
      (s2_win_idx_reg == WIN_2) ? fcfg[`MKB_FC_WIN2_EN] : fcfg[`MKB_FC_WIN4_EN];
  wire s2_allowed = allow_hit[s2_win_idx_reg];

  // Decide the window outcome
  reg [`MKB_DEC_W-1:0] s2_dec;
  reg [3:0] s2_reason;
  reg [2:0] s2_status;
  reg s2_quiet;
  reg s2_fwd;

  always @(*) begin
    s2_dec = s2_dec_reg;
    s2_reason = s2_reason_reg;
    s2_status = s2_status_reg;
    s2_quiet = 1'b0;
    s2_fwd = 1'b0;
    if (s2_win_reg) begin
      if (!s2_win_en) begin
        s2_dec = `MKB_DEC_DISCARD;
        s2_reason = EVT_UR;
        s2_status = `MKB_CPL_UR;
      end else if (!s2_allowed) begin
        s2_dec = `MKB_DEC_DISCARD;
        s2_reason = EVT_CA;
        s2_status = `MKB_CPL_CA;
      end else if (s2_posted_reg) begin
        // split counts a poisoned write once its end is known to be good
        s2_dec = `MKB_DEC_FORWARD;
        s2_reason = s2_ep ? EVT_POISONED : 4'd0;
        s2_fwd = 1'b1;
      end else begin
        // Reads are answered here until the read path exists, as for a peer
        // that cannot be used, so no error event is raised.
        s2_status = `MKB_CPL_CA;
        s2_quiet  = 1'b1;
      end
    end
  end

  // Build the posted descriptor
  wire [61:0] s2_pd_addr = s2_fwd ? s2_xlat_addr[63:2] : 62'd0;
  wire [`MKB_PD_W-1:0] s2_desc = {
    s2_reason, s2_dec, ^s2_pd_addr[61:30], ^s2_pd_addr[29:0], s2_pd_addr, s2_hpar_reg, s2_hdr_reg
  };

  // Collect the events of a non-posted outcome
  reg [`MKB_EVT_N-1:0] s2_evt;
  always @(*) begin
    s2_evt = {`MKB_EVT_N{1'b0}};
    if (s2_drop_reg) begin
      s2_evt[`MKB_EVT_HDR_PARITY] = 1'b1;
    end else if (!s2_posted_reg && !s2_reg_reg && !s2_quiet) begin
      s2_evt[`MKB_EVT_UR] = (s2_status == `MKB_CPL_UR);
      s2_evt[`MKB_EVT_CA] = (s2_status == `MKB_CPL_CA);
      s2_evt[`MKB_EVT_RX_POISONED] = s2_poison_reg;
    end
  end

  // Register access fields
  wire [`MKB_REG_ADDR_W-1:0] s2_acc_addr = s2_reg_space_reg ?
      {2'b00, s2_hdr_reg[`MKB_H_CFG_REG]} : s2_addr_reg[13:2];
  wire s2_acc_qw = ~s2_reg_space_reg & (s2_hdr_reg[`MKB_H_LEN] == 10'd2);
  wire [7:0] s2_acc_be = {s2_acc_qw ? s2_hdr_reg[`MKB_H_LBE] : 4'd0, s2_hdr_reg[`MKB_H_FBE]};
  wire [63:0] s2_acc_wdata = {byte_swap(s2_data_reg[63:32]), byte_swap(s2_data_reg[31:0])};
  wire [12:0] s2_acc_cfg_id = s2_reg_space_reg ?
      {s2_hdr_reg[`MKB_H_CFG_BUS], s2_hdr_reg[`MKB_H_CFG_DEV]} : 13'd0;

  // ---------------------------------------------------------------------------
  // Stage 3, commit

  reg s3_valid_reg;
  reg s3_kill_reg;
  reg [`MKB_HDR_W-1:0] s3_hdr_reg;
  reg [`MKB_PB_SLOT_W-1:0] s3_slot_reg;
  reg [`MKB_PD_W-1:0] s3_desc_reg;
  reg s3_posted_reg;
  reg s3_late_pd_reg;
  reg s3_reg_reg;
  reg s3_rd_reg;
  reg s3_drop_reg;
  reg s3_pme_reg;
  reg s3_spl_reg;
  reg [9:0] s3_spl_value_reg;
  reg [2:0] s3_status_reg;
  reg [`MKB_EVT_N-1:0] s3_evt_reg;
  reg [11:0] s3_bc_reg;
  reg [6:0] s3_la_reg;
  reg [1:0] s3_len_reg;
  reg [1:0] s3_npd_reg;
  reg [1:0] acc_state_reg;
  reg s3_acc_write_reg;
  reg s3_acc_space_reg;
  reg [`MKB_REG_ADDR_W-1:0] s3_acc_addr_reg;
  reg [7:0] s3_acc_be_reg;
  reg s3_acc_qw_reg;
  reg [63:0] s3_acc_wdata_reg;
  reg [12:0] s3_acc_cfg_id_reg;
  reg [`MKB_RSP_W-1:0] rsp_status_reg;
  reg [63:0] rsp_data_reg;

  reg [1:0] lr_count_reg;
  reg [`MKB_LR_W-1:0] lr_rec_reg[0:1];
  reg [2:0] lr_side_reg[0:1];

  reg pd_valid_reg;
  reg [`MKB_PB_SLOT_W-1:0] pd_slot_reg;
  reg [`MKB_PD_W-1:0] pd_desc_reg;
  reg [`MKB_EVT_N-1:0] evt_reg;
  reg log_valid_reg;
  reg [`MKB_LOG_CODE_W-1:0] log_code_reg;
  reg [`MKB_HDR_W-1:0] log_hdr_reg;
  reg spl_valid_reg;
  reg [9:0] spl_value_reg;
  reg drain_reg;
  reg init_valid_reg;

  wire npc_empty;
  wire npc_full;

  // Advance the pipeline
  // A request in flight when the side goes down still writes its descriptor,
  // but it makes no register access, local record, event or capture.
  wire s3_kill_now = s3_kill_reg | down;
  wire s3_acc_idle = (acc_state_reg == ACC_NONE) | (acc_state_reg == ACC_DONE);
  wire s3_lr_need = ~s3_kill_now & ((~s3_posted_reg & ~s3_drop_reg) | s3_pme_reg);
  wire lr_space = (lr_count_reg != 2'd2);
  wire s3_retire = s3_valid_reg & s3_acc_idle & (~s3_lr_need | lr_space);
  wire s3_free = ~s3_valid_reg | s3_retire;
  wire s2_move = s2_valid_reg & s3_free;
  wire s2_free = ~s2_valid_reg | s2_move;

  // Hold the next request in stage 1 while a register access is further on.
  // It is matched again once the access has answered, so a write to a BAR,
  // window or table register applies to every later request.
  wire reg_hold = (s2_valid_reg & s2_reg_reg) | (s3_valid_reg & s3_reg_reg);
  wire s1_lut_need = s1_hit1;
  wire s1_move = s1_valid_reg & s2_free & ~reg_hold & ~(lut_yield & s1_lut_need);
  wire lut_read = s1_move & s1_lut_need;

  assign s_req_ready = rst_n & ~down & ~drain_reg & (~s1_valid_reg | s1_move);
  wire req_fire = s_req_valid & s_req_ready;

  // Stage 1 register
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_kill_reg  <= 1'b0;
    end else if (req_fire) begin
      s1_valid_reg <= 1'b1;
      s1_kill_reg  <= 1'b0;
    end else begin
      if (s1_move) begin
        s1_valid_reg <= 1'b0;
      end
      s1_kill_reg <= s1_kill_reg | down;
    end
  end

  always @(posedge clk) begin
    if (req_fire) begin
      s1_rec_reg <= s_req_rec;
    end
  end

  // Stage 2 register
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_kill_reg <= 1'b0;
      s2_reg_reg <= 1'b0;
      s2_lut_first_reg <= 1'b0;
    end else begin
      s2_lut_first_reg <= lut_read;
      if (s1_move) begin
        s2_valid_reg <= 1'b1;
        s2_kill_reg  <= s1_kill_reg | down;
        s2_reg_reg   <= s1_reg;
      end else begin
        if (s2_move) begin
          s2_valid_reg <= 1'b0;
          s2_reg_reg   <= 1'b0;
        end
        s2_kill_reg <= s2_kill_reg | down;
      end
    end
  end

  always @(posedge clk) begin
    s2_lut_hold_reg <= s2_lut;
    if (s1_move) begin
      s2_hdr_reg <= s1_hdr;
      s2_hpar_reg <= s1_hpar;
      s2_data_reg <= s1_data;
      s2_slot_reg <= s1_rec_reg[`MKB_REQ_SLOT];
      s2_addr_reg <= s1_addr;
      s2_posted_reg <= s1_posted;
      s2_win_reg <= s1_win & ~s1_par_err;
      s2_win_idx_reg <= s1_win_idx;
      s2_reg_space_reg <= s1_reg_space;
      s2_reg_write_reg <= s1_reg_write;
      s2_rd_reg <= s1_rd;
      s2_drop_reg <= s1_drop;
      s2_pme_reg <= s1_pme;
      s2_spl_reg <= s1_spl;
      s2_poison_reg <= s1_poison;
      s2_dec_reg <= s1_dec;
      s2_reason_reg <= s1_reason;
      s2_status_reg <= s1_status;
      s2_bc_reg <= s1_bc;
      s2_la_reg <= s1_la;
      s2_npd_reg <= s1_npd;
    end
  end

  // Stage 3 register and register access
  wire s3_load_kill = s2_kill_reg | down;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_kill_reg <= 1'b0;
      s3_reg_reg <= 1'b0;
      acc_state_reg <= ACC_NONE;
    end else begin
      if (s2_move) begin
        s3_valid_reg <= 1'b1;
        s3_kill_reg <= s3_load_kill;
        s3_reg_reg <= s2_reg_reg;
        acc_state_reg <= (s2_reg_reg && !s3_load_kill) ? ACC_REQ : ACC_NONE;
      end else begin
        if (s3_retire) begin
          s3_valid_reg  <= 1'b0;
          s3_reg_reg    <= 1'b0;
          acc_state_reg <= ACC_NONE;
        end else if (acc_state_reg == ACC_REQ && m_reg_ready) begin
          acc_state_reg <= s_rsp_valid ? ACC_DONE : ACC_WAIT;
        end else if (acc_state_reg == ACC_WAIT && s_rsp_valid) begin
          acc_state_reg <= ACC_DONE;
        end
        s3_kill_reg <= s3_kill_reg | down;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_move) begin
      s3_hdr_reg <= s2_hdr_reg;
      s3_slot_reg <= s2_slot_reg;
      s3_desc_reg <= s2_desc;
      s3_posted_reg <= s2_posted_reg;
      s3_late_pd_reg <= s2_reg_reg;
      s3_rd_reg <= s2_rd_reg;
      s3_drop_reg <= s2_drop_reg;
      s3_pme_reg <= s2_pme_reg;
      s3_spl_reg <= s2_spl_reg;
      s3_spl_value_reg <= {s2_data_reg[17:16], s2_data_reg[31:24]};
      s3_status_reg <= s2_status;
      s3_evt_reg <= s2_evt;
      s3_bc_reg <= s2_bc_reg;
      s3_la_reg <= s2_la_reg;
      s3_len_reg <= (s2_hdr_reg[`MKB_H_LEN] == 10'd2) ? 2'd2 : 2'd1;
      s3_npd_reg <= s2_npd_reg;
      s3_acc_write_reg <= s2_reg_write_reg;
      s3_acc_space_reg <= s2_reg_space_reg;
      s3_acc_addr_reg <= s2_acc_addr;
      s3_acc_be_reg <= s2_acc_be;
      s3_acc_qw_reg <= s2_acc_qw;
      s3_acc_wdata_reg <= s2_acc_wdata;
      s3_acc_cfg_id_reg <= s2_acc_cfg_id;
    end
  end

  wire rsp_take = s_rsp_valid & (((acc_state_reg == ACC_REQ) & m_reg_ready) |
      (acc_state_reg == ACC_WAIT));

  always @(posedge clk) begin
    if (rsp_take) begin
      rsp_status_reg <= s_rsp_status;
      rsp_data_reg   <= s_rsp_data;
    end
  end

  assign m_reg_valid  = s3_valid_reg & (acc_state_reg == ACC_REQ);
  assign m_reg_write  = s3_acc_write_reg;
  assign m_reg_space  = s3_acc_space_reg;
  assign m_reg_addr   = s3_acc_addr_reg;
  assign m_reg_be     = s3_acc_be_reg;
  assign m_reg_qw     = s3_acc_qw_reg;
  assign m_reg_wdata  = s3_acc_wdata_reg;
  assign m_reg_cfg_id = s3_acc_cfg_id_reg;

  // Resolve the completion of a register access
  wire [2:0] rsp_cpl_status = (rsp_status_reg == `MKB_RSP_OK) ? `MKB_CPL_SC :
      (rsp_status_reg == `MKB_RSP_UR) ? `MKB_CPL_UR : `MKB_CPL_CA;
  wire s3_acc_done = s3_reg_reg & (acc_state_reg == ACC_DONE);
  wire [2:0] s3_status = s3_acc_done ? rsp_cpl_status : s3_status_reg;
  wire s3_with_data = s3_acc_done & s3_rd_reg & (s3_status == `MKB_CPL_SC);
  wire [63:0] s3_rsp_wire = {
    (s3_len_reg == 2'd2) ? byte_swap(rsp_data_reg[63:32]) : 32'd0, byte_swap(rsp_data_reg[31:0])
  };

  reg [`MKB_EVT_N-1:0] s3_evt;
  always @(*) begin
    s3_evt = s3_evt_reg;
    if (s3_acc_done && !s3_posted_reg) begin
      s3_evt[`MKB_EVT_UR] = (s3_status == `MKB_CPL_UR);
      s3_evt[`MKB_EVT_CA] = (s3_status == `MKB_CPL_CA);
    end
  end

  // Build the local record
  reg [`MKB_LR_W-1:0] s3_lr;
  always @(*) begin
    s3_lr = {`MKB_LR_W{1'b0}};
    if (s3_pme_reg) begin
      s3_lr[`MKB_LR_KIND] = `MKB_LK_PME_TO_ACK;
    end else begin
      s3_lr[`MKB_LR_KIND] = s3_with_data ? `MKB_LK_CPLD : `MKB_LK_CPL;
      s3_lr[`MKB_LR_STATUS] = s3_status;
      s3_lr[`MKB_LR_RID] = s3_hdr_reg[`MKB_H_RID];
      s3_lr[`MKB_LR_TAG] = {s3_hdr_reg[`MKB_H_T9], s3_hdr_reg[`MKB_H_T8], s3_hdr_reg[`MKB_H_TAG]};
      s3_lr[`MKB_LR_TC] = s3_hdr_reg[`MKB_H_TC];
      s3_lr[`MKB_LR_ATTR] = {s3_hdr_reg[`MKB_H_IDO], s3_hdr_reg[`MKB_H_RO], s3_hdr_reg[`MKB_H_NS]};
      s3_lr[`MKB_LR_LADDR] = s3_la_reg;
      s3_lr[`MKB_LR_BCNT] = s3_bc_reg;
      s3_lr[`MKB_LR_LEN] = s3_with_data ? {8'd0, s3_len_reg} : 10'd0;
      s3_lr[`MKB_LR_DATA] = s3_with_data ? s3_rsp_wire : 64'd0;
    end
    s3_lr[`MKB_LR_FENCE] = peer_posted_cnt;
    s3_lr[`MKB_LR_PAR]   = ^s3_lr[`MKB_LR_PAR-1:0];
  end

  // Queue local records toward edit
  // Side bits travel with each record, and its credit entry is made only when
  // edit takes it, because records still queued here are dropped on link down.
  wire lr_push = s3_retire & s3_lr_need;
  wire lr_pop = (lr_count_reg != 2'd0) & m_lr_ready;
  wire [2:0] lr_side = {~s3_pme_reg, s3_npd_reg};

  always @(posedge clk) begin
    if (!rst_n || down) begin
      lr_count_reg <= 2'd0;
    end else begin
      lr_count_reg <= lr_count_reg + {1'b0, lr_push} - {1'b0, lr_pop};
    end
  end

  always @(posedge clk) begin
    if (lr_pop) begin
      lr_rec_reg[0]  <= lr_rec_reg[1];
      lr_side_reg[0] <= lr_side_reg[1];
    end
    if (lr_push) begin
      if (lr_count_reg == 2'd0 || (lr_count_reg == 2'd1 && lr_pop)) begin
        lr_rec_reg[0]  <= s3_lr;
        lr_side_reg[0] <= lr_side;
      end else begin
        lr_rec_reg[1]  <= s3_lr;
        lr_side_reg[1] <= lr_side;
      end
    end
  end

  assign m_lr_valid = (lr_count_reg != 2'd0);
  assign m_lr_rec   = lr_rec_reg[0];

  // Write posted descriptors
  wire pd_early = s2_move & s2_posted_reg & ~s2_reg_reg;
  wire pd_late = s3_retire & s3_posted_reg & s3_late_pd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pd_valid_reg <= 1'b0;
    end else begin
      pd_valid_reg <= pd_early | pd_late;
    end
  end

  always @(posedge clk) begin
    if (pd_early) begin
      pd_slot_reg <= s2_slot_reg;
      pd_desc_reg <= s2_desc;
    end else if (pd_late) begin
      pd_slot_reg <= s3_slot_reg;
      pd_desc_reg <= s3_desc_reg;
    end
  end

  assign m_pd_valid = pd_valid_reg;
  assign m_pd_slot  = pd_slot_reg;
  assign m_pd_desc  = pd_desc_reg;

  // Raise events, logs and the slot power capture
  wire s3_effect = s3_retire & ~s3_kill_now;
  wire s3_log = s3_evt[`MKB_EVT_UR] | s3_evt[`MKB_EVT_CA] | s3_evt[`MKB_EVT_HDR_PARITY];

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_reg <= {`MKB_EVT_N{1'b0}};
      log_valid_reg <= 1'b0;
      spl_valid_reg <= 1'b0;
    end else begin
      evt_reg <= s3_effect ? s3_evt : {`MKB_EVT_N{1'b0}};
      log_valid_reg <= s3_effect & s3_log;
      spl_valid_reg <= s3_effect & s3_spl_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_effect) begin
      log_code_reg <= s3_evt[`MKB_EVT_HDR_PARITY] ? EVT_PARITY :
          s3_evt[`MKB_EVT_UR] ? EVT_UR : EVT_CA;
      log_hdr_reg <= s3_hdr_reg;
      spl_value_reg <= s3_spl_value_reg;
    end
  end

  assign m_evt = evt_reg;
  assign m_log_valid = log_valid_reg;
  assign m_log_code = log_code_reg;
  assign m_log_hdr = log_hdr_reg;
  assign m_spl_valid = spl_valid_reg;
  assign m_spl_value = spl_value_reg;

  // Drain the old link before accepting requests again
  wire pipe_empty = ~s1_valid_reg & ~s2_valid_reg & ~s3_valid_reg & (lr_count_reg == 2'd0);
  wire np_clean = pipe_empty & npc_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= 1'b0;
    end else if (down) begin
      drain_reg <= 1'b1;
    end else if (np_clean) begin
      drain_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Tables and credits

  mkb_xlat_tbl u_tbl (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tbl_valid (s_tbl_valid),
      .s_tbl_ready (s_tbl_ready),
      .s_tbl_write (s_tbl_write),
      .s_tbl_addr  (s_tbl_addr),
      .s_tbl_wdata (s_tbl_wdata),
      .m_tbl_rvalid(m_tbl_rvalid),
      .m_tbl_rdata (m_tbl_rdata),
      .lut_read    (lut_read),
      .lut_index   (s1_lut_index),
      .lut_entry   (lut_entry),
      .lut_yield   (lut_yield),
      .allow_rid   (s2_hdr_reg[`MKB_H_RID]),
      .allow_hit   (allow_hit)
  );

  wire lr_take = (lr_count_reg != 2'd0) & m_lr_ready;
  wire direct_ret = s3_effect & s3_drop_reg;

  mkb_xlat_npc u_npc (
      .clk         (clk),
      .rst_n       (rst_n),
      .quiet       (down | drain_reg),
      .push_valid  (lr_take & lr_side_reg[0][2]),
      .push_npd    (lr_side_reg[0][1:0]),
      .lcpl_done   (lcpl_done),
      .direct_valid(direct_ret),
      .direct_npd  (s3_npd_reg),
      .drop_valid  (s_drop_valid),
      .drop_posted (s_drop_posted),
      .drop_units  (s_drop_units),
      .nph_ret     (m_rxfc_nph_ret),
      .npd_ret     (m_rxfc_npd_ret),
      .empty       (npc_empty),
      .full        (npc_full)
  );

  // Pass the posted part through and advertise the rest
  assign m_rxfc_ph_ret     = pfc_ph_ret;
  assign m_rxfc_pd_ret     = pfc_pd_ret;
  assign m_rxfc_init_ph    = pfc_init_ph;
  assign m_rxfc_init_pd    = pfc_init_pd;
  assign m_rxfc_init_nph   = `MKB_FC_NPH_INIT;
  assign m_rxfc_init_npd   = `MKB_FC_NPD_INIT;
  assign m_rxfc_init_cplh  = {`MKB_FC_HDR_W{1'b0}};
  assign m_rxfc_init_cpld  = {`MKB_FC_DATA_W{1'b0}};
  assign m_rxfc_init_valid = init_valid_reg;

  // Advertise once the old link's requests are gone
  // Flow-control initialization runs while the side is still down, so the
  // advertisement turns valid during down as soon as every request of the old
  // link has left the pipeline and order has discarded its completions.
  always @(posedge clk) begin
    if (!rst_n) begin
      init_valid_reg <= 1'b0;
    end else begin
      init_valid_reg <= pfc_init_valid & (np_clean | ~(down | drain_reg));
    end
  end

  // Inputs and flags this unit does not use
  // The peer usable gate is applied in split, the record fence and ring unit
  // are not needed to commit a request, and the credit queue full flag is
  // watched by the bound assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{
    1'b0,
    peer_usable,
    fcfg[13:0],
    fcfg[28:15],
    s1_rec_reg[`MKB_REQ_FENCE],
    s1_rec_reg[`MKB_REQ_FDONE],
    s1_rec_reg[`MKB_REQ_UNIT],
    npc_full,
    s2_xlat_addr[1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
