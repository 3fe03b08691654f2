// Markab-NTB request translation and commit

`include "mkb_defs.vh"

module mkb_xlat (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           down,
    input  wire                           down_next,
    input  wire                           rx_busy,
    output wire                           m_flush,
    output wire                           m_func_reset,
    input  wire                           peer_usable,
    input  wire [        `MKB_FCFG_W-1:0] fcfg,
    input  wire [       `MKB_FENCE_W-1:0] peer_posted_cnt,
    input  wire                           s_req_valid,
    output wire                           s_req_ready,
    input  wire [         `MKB_REQ_W-1:0] s_req_rec,
    output wire                           m_pd_valid,
    output wire [     `MKB_PB_SLOT_W-1:0] m_pd_slot,
    output wire [          `MKB_PD_W-1:0] m_pd_desc,
    output wire                           m_rr_valid,
    output wire [          `MKB_RR_W-1:0] m_rr_rec,
    input  wire                           s_npret_valid,
    input  wire                           reads_idle,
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

  localparam [3:0] EVT_UR = `MKB_EVT_UR;
  localparam [3:0] EVT_CA = `MKB_EVT_CA;
  localparam [3:0] EVT_PARITY = `MKB_EVT_HDR_PARITY;

  function automatic [31:0] byte_swap;
    input [31:0] value;
    begin
      byte_swap = {value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1, BAR match and classification

  // Register the configuration for the BAR match
  // The lookup-table hit gates the stage 1 move and so s_req_ready and s_tbl_ready. Matching
  // against a copy one cycle old keeps fcfg off those paths. fcfg changes only between TLPs.
  // A request held behind its own register write moves a cycle after the write's answer, and
  // the first request of the next link reaches stage 1 three cycles after the function reset,
  // because m_flush keeps rx closed in the reset cycle. The copy holds the new value by then.
  reg [`MKB_FCFG_W-1:0] fcfg_reg;

  always @(posedge clk) begin
    fcfg_reg <= fcfg;
  end

  reg s1_valid_reg;
  reg s1_old_reg;
  reg [`MKB_REQ_W-1:0] s1_rec_reg;

  wire [63:0] s1_addr;
  wire s1_posted;
  wire s1_par_err;
  wire s1_win;
  wire [1:0] s1_win_idx;
  wire s1_lut_need;
  wire [7:0] s1_lut_index;
  wire [11:0] s1_bc;
  wire [6:0] s1_la;
  wire [1:0] s1_npd;
  wire s1_reg;
  wire s1_reg_space;
  wire s1_reg_write;
  wire s1_rd;
  wire s1_drop;
  wire s1_pme;
  wire s1_spl;
  wire s1_poison;
  wire [`MKB_DEC_W-1:0] s1_dec;
  wire [3:0] s1_reason;
  wire [2:0] s1_status;

  mkb_xlat_class u_class (
      .rec      (s1_rec_reg),
      .fcfg     (fcfg_reg),
      .addr     (s1_addr),
      .posted   (s1_posted),
      .par_err  (s1_par_err),
      .win      (s1_win),
      .win_idx  (s1_win_idx),
      .lut_need (s1_lut_need),
      .lut_index(s1_lut_index),
      .bc       (s1_bc),
      .la       (s1_la),
      .npd      (s1_npd),
      .acc      (s1_reg),
      .acc_space(s1_reg_space),
      .acc_write(s1_reg_write),
      .rd       (s1_rd),
      .drop     (s1_drop),
      .pme      (s1_pme),
      .spl      (s1_spl),
      .poison   (s1_poison),
      .dec      (s1_dec),
      .reason   (s1_reason),
      .status   (s1_status)
  );

  // ---------------------------------------------------------------------------
  // Stage 2, window, allow list and translation

  reg s2_valid_reg;
  reg s2_old_reg;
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
  reg [`MKB_FENCE_W-1:0] s2_fence_reg;
  reg s2_fdone_reg;

  wire [63:0] lut_entry;
  wire lut_yield;
  wire [`MKB_WIN_N-1:0] allow_hit;

  wire [63:0] s2_lut = s2_lut_first_reg ? lut_entry : s2_lut_hold_reg;

  // Decide the window outcome
  wire [2:0] s2_status;
  wire s2_fwd;
  wire s2_rd_fwd;
  wire [`MKB_PD_W-1:0] s2_desc;
  wire [`MKB_RR_W-1:0] s2_rr;
  wire [`MKB_EVT_N-1:0] s2_evt;

  mkb_xlat_win u_win (
      .fcfg     (fcfg),
      .hdr      (s2_hdr_reg),
      .hpar     (s2_hpar_reg),
      .addr     (s2_addr_reg),
      .fence    (s2_fence_reg),
      .fdone    (s2_fdone_reg),
      .posted   (s2_posted_reg),
      .win      (s2_win_reg),
      .win_idx  (s2_win_idx_reg),
      .lut      (s2_lut),
      .allow_hit(allow_hit),
      .acc      (s2_reg_reg),
      .drop     (s2_drop_reg),
      .poison   (s2_poison_reg),
      .dec_in   (s2_dec_reg),
      .reason_in(s2_reason_reg),
      .status_in(s2_status_reg),
      .status   (s2_status),
      .fwd      (s2_fwd),
      .rd_fwd   (s2_rd_fwd),
      .desc     (s2_desc),
      .rr_rec   (s2_rr),
      .evt      (s2_evt)
  );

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
  reg s3_old_reg;
  reg [`MKB_HDR_W-1:0] s3_hdr_reg;
  reg [`MKB_PB_SLOT_W-1:0] s3_slot_reg;
  reg [`MKB_PD_W-1:0] s3_desc_reg;
  reg s3_posted_reg;
  reg s3_rr_reg;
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
  reg rr_valid_reg;
  reg [`MKB_RR_W-1:0] rr_rec_reg;
  reg [`MKB_EVT_N-1:0] evt_reg;
  reg log_valid_reg;
  reg [`MKB_LOG_CODE_W-1:0] log_code_reg;
  reg [`MKB_HDR_W-1:0] log_hdr_reg;
  reg spl_valid_reg;
  reg [9:0] spl_value_reg;
  reg drain_reg;
  reg flush_reg;
  reg init_valid_reg;

  wire npc_empty;
  wire npc_full;

  // Mark the old link's requests
  // Every request taken before the side went down, or while its function reset waits for them,
  // belongs to the old link. Its posted requests take full effect under the old configuration.
  // Its non-posted requests are discarded, and none of them sends anything toward its own side.
  wire flush_pending = down | flush_reg;

  // Advance the pipeline
  wire s3_old_now = s3_old_reg | down;
  wire s3_dead = s3_old_now & ~s3_posted_reg;
  wire s3_acc_idle = (acc_state_reg == ACC_NONE) | (acc_state_reg == ACC_DONE);
  wire s3_lr_kind = (~s3_posted_reg & ~s3_drop_reg & ~s3_rr_reg) | s3_pme_reg;
  wire s3_lr_need = ~s3_old_now & s3_lr_kind;
  wire lr_space = (lr_count_reg != 2'd2);

  // Retire without looking at down in this cycle
  // The move of every stage, and so s_req_ready and s_tbl_ready, follows from the retire. A
  // request that becomes old in the cycle of a down with the local queue full retires a cycle
  // later, and one that retires in that cycle pushes nothing, because the down empties the queue.
  wire s3_retire = s3_valid_reg & s3_acc_idle & (~(~s3_old_reg & s3_lr_kind) | lr_space);
  wire s3_free = ~s3_valid_reg | s3_retire;
  wire s2_move = s2_valid_reg & s3_free;
  wire s2_free = ~s2_valid_reg | s2_move;

  // Hold the next request in stage 1 while a register access is further on.
  // It is matched again once the access has answered, so a write to a BAR,
  // window or table register applies to every later request.
  wire reg_hold = (s2_valid_reg & s2_reg_reg) | (s3_valid_reg & s3_reg_reg);
  wire s1_move = s1_valid_reg & s2_free & ~reg_hold & ~(lut_yield & s1_lut_need);
  wire lut_read = s1_move & s1_lut_need;

  // Take the old link's requests while the function reset waits, then hold new ones until
  // the old link's reads and local completions are gone
  wire s1_free = ~s1_valid_reg | s1_move;

  assign s_req_ready = rst_n & (flush_pending | ~drain_reg) & s1_free;
  wire req_fire = s_req_valid & s_req_ready;

  // Stage 1 register
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_old_reg   <= 1'b0;
    end else if (req_fire) begin
      s1_valid_reg <= 1'b1;
      s1_old_reg   <= flush_pending;
    end else begin
      if (s1_move) begin
        s1_valid_reg <= 1'b0;
      end
      s1_old_reg <= s1_old_reg | down;
    end
  end

  // Load the record whenever stage 1 is free, so that down and the drain gate only s1_valid_reg
  // and s_req_ready does not drive the wide load enable
  always @(posedge clk) begin
    if (s1_free) begin
      s1_rec_reg <= s_req_rec;
    end
  end

  // Stage 2 register
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_old_reg <= 1'b0;
      s2_reg_reg <= 1'b0;
      s2_lut_first_reg <= 1'b0;
    end else begin
      s2_lut_first_reg <= lut_read;
      if (s1_move) begin
        s2_valid_reg <= 1'b1;
        s2_old_reg   <= s1_old_reg | down;
        s2_reg_reg   <= s1_reg;
      end else begin
        if (s2_move) begin
          s2_valid_reg <= 1'b0;
          s2_reg_reg   <= 1'b0;
        end
        s2_old_reg <= s2_old_reg | down;
      end
    end
  end

  always @(posedge clk) begin
    s2_lut_hold_reg <= s2_lut;
    if (s1_move) begin
      s2_hdr_reg <= s1_rec_reg[`MKB_REQ_HDR];
      s2_hpar_reg <= s1_rec_reg[`MKB_REQ_HPAR];
      s2_data_reg <= s1_rec_reg[`MKB_REQ_DATA];
      s2_fence_reg <= s1_rec_reg[`MKB_REQ_FENCE];
      s2_fdone_reg <= s1_rec_reg[`MKB_REQ_FDONE];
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
  wire s3_load_old = s2_old_reg | down;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_old_reg <= 1'b0;
      s3_reg_reg <= 1'b0;
      acc_state_reg <= ACC_NONE;
    end else begin
      if (s2_move) begin
        s3_valid_reg <= 1'b1;
        s3_old_reg <= s3_load_old;
        s3_reg_reg <= s2_reg_reg;
        acc_state_reg <= (s2_reg_reg && !(s3_load_old && !s2_posted_reg)) ? ACC_REQ : ACC_NONE;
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
        s3_old_reg <= s3_old_reg | down;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_move) begin
      s3_hdr_reg <= s2_hdr_reg;
      s3_slot_reg <= s2_slot_reg;
      s3_desc_reg <= s2_desc;
      s3_posted_reg <= s2_posted_reg;
      s3_rr_reg <= s2_rd_fwd;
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

  // Build the local record
  wire s3_acc_done = s3_reg_reg & (acc_state_reg == ACC_DONE);
  wire [`MKB_LR_W-1:0] s3_lr;
  wire [`MKB_EVT_N-1:0] s3_evt;

  mkb_xlat_lrec u_lrec (
      .hdr       (s3_hdr_reg),
      .pme       (s3_pme_reg),
      .posted    (s3_posted_reg),
      .acc_done  (s3_acc_done),
      .rd        (s3_rd_reg),
      .len       (s3_len_reg),
      .status_in (s3_status_reg),
      .evt_in    (s3_evt_reg),
      .rsp_status(rsp_status_reg),
      .rsp_data  (rsp_data_reg),
      .bc        (s3_bc_reg),
      .la        (s3_la_reg),
      .fence     (peer_posted_cnt),
      .lr        (s3_lr),
      .evt       (s3_evt)
  );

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

  // Forward reads to the read queue
  // A read of the old link is dropped here, because its requester went with the link.
  wire rr_load = s2_move & s2_rd_fwd & ~s3_load_old;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_valid_reg <= 1'b0;
    end else begin
      rr_valid_reg <= rr_load;
    end
  end

  always @(posedge clk) begin
    if (rr_load) begin
      rr_rec_reg <= s2_rr;
    end
  end

  assign m_rr_valid = rr_valid_reg & rst_n;
  assign m_rr_rec   = rr_rec_reg;

  // Raise events, logs and the slot power capture
  wire s3_effect = s3_retire & ~s3_dead;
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

  // Commit the old link's requests, then reset the function
  // rx keeps its port closed while the flush lasts, so no request of the next link can
  // meet the old configuration or the function in reset.
  wire pipe_busy = s1_valid_reg | s2_valid_reg | s3_valid_reg;
  wire old_left = rx_busy | pipe_busy;
  reg  func_reset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg <= 1'b0;
      func_reset_reg <= 1'b0;
    end else begin
      flush_reg <= flush_pending & old_left;
      func_reset_reg <= flush_pending & ~old_left;
    end
  end

  // Register the function reset toward cfg and stretch the flush over its cycle, so that rx,
  // pbuf and db leave the flush in the cycle the function is reset. Events of the last old
  // request reach cfg in that same cycle, where the reset wins.
  assign m_flush = flush_pending | func_reset_reg;
  assign m_func_reset = func_reset_reg;

  // Drain the old link before accepting requests again
  wire pipe_empty = ~pipe_busy & (lr_count_reg == 2'd0);
  // Reads of the old link still in the read queue would take credits of the
  // new one, so the advertisement also waits for the read queue to empty.
  wire np_clean = ~(flush_pending & rx_busy) & pipe_empty & npc_empty & reads_idle;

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
  wire direct_ret = s3_retire & ~s3_old_now & s3_drop_reg;

  mkb_xlat_npc u_npc (
      .clk         (clk),
      .rst_n       (rst_n),
      .quiet       (down | drain_reg),
      .push_valid  (lr_take & lr_side_reg[0][2]),
      .push_npd    (lr_side_reg[0][1:0]),
      .lcpl_done   (lcpl_done),
      .npret_valid (s_npret_valid),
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
  // Drop valid in the cycle after link_up falls or hot_reset pulses, which
  // down_next shows a cycle before down, so that no partner takes the values of
  // the last link. pbuf recomputes them in the first cycle of down.
  wire down_rise = down_next & ~down;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_valid_reg <= 1'b0;
    end else begin
      init_valid_reg <= pfc_init_valid & (np_clean | ~(down | drain_reg)) & ~down_rise;
    end
  end

  // Inputs and flags this unit does not use
  // The peer usable gate is applied in split, and the credit queue full flag
  // and the write forward flag are watched by the bound assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, peer_usable, npc_full, s2_fwd};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
