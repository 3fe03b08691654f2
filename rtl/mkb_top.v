// Markab-NTB top level

`include "mkb_defs.vh"

module mkb_top (
    input wire clk,
    input wire rst_n,
    // Side A receive stream
    input wire [`MKB_DATA_W-1:0] s_rx_a_data,
    input wire s_rx_a_valid,
    output wire s_rx_a_ready,
    input wire [1:0] s_rx_a_sop,
    input wire [1:0] s_rx_a_eop,
    input wire [2*`MKB_LASTDW_W-1:0] s_rx_a_last_dw,
    input wire [1:0] s_rx_a_nullify,
    // Side A transmit stream
    output wire [`MKB_DATA_W-1:0] m_tx_a_data,
    output wire m_tx_a_valid,
    input wire m_tx_a_ready,
    output wire [1:0] m_tx_a_sop,
    output wire [1:0] m_tx_a_eop,
    output wire [2*`MKB_LASTDW_W-1:0] m_tx_a_last_dw,
    output wire [1:0] m_tx_a_nullify,
    // Side A transmit credit limits
    input wire [`MKB_FC_HDR_W-1:0] s_fc_a_ph,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_a_pd,
    input wire [`MKB_FC_HDR_W-1:0] s_fc_a_nph,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_a_npd,
    input wire [`MKB_FC_HDR_W-1:0] s_fc_a_cplh,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_a_cpld,
    input wire [5:0] s_fc_a_inf,
    // Side A receive credit returns and initial advertisement
    output wire [`MKB_FC_HRET_W-1:0] m_rxfc_a_ph_ret,
    output wire [`MKB_FC_DRET_W-1:0] m_rxfc_a_pd_ret,
    output wire [`MKB_FC_HRET_W-1:0] m_rxfc_a_nph_ret,
    output wire [`MKB_FC_DRET_W-1:0] m_rxfc_a_npd_ret,
    output wire [`MKB_FC_HDR_W-1:0] m_rxfc_a_init_ph,
    output wire [`MKB_FC_DATA_W-1:0] m_rxfc_a_init_pd,
    output wire [`MKB_FC_HDR_W-1:0] m_rxfc_a_init_nph,
    output wire [`MKB_FC_DATA_W-1:0] m_rxfc_a_init_npd,
    output wire [`MKB_FC_HDR_W-1:0] m_rxfc_a_init_cplh,
    output wire [`MKB_FC_DATA_W-1:0] m_rxfc_a_init_cpld,
    output wire m_rxfc_a_init_valid,
    // Side A link events
    input wire link_up_a,
    input wire hot_reset_a,
    // Side A management APB
    input wire [15:0] s_apb_a_paddr,
    input wire s_apb_a_psel,
    input wire s_apb_a_penable,
    input wire s_apb_a_pwrite,
    input wire [31:0] s_apb_a_pwdata,
    input wire [3:0] s_apb_a_pstrb,
    input wire [2:0] s_apb_a_pprot,
    output wire s_apb_a_pready,
    output wire [31:0] s_apb_a_prdata,
    output wire s_apb_a_pslverr,
    // Side B receive stream
    input wire [`MKB_DATA_W-1:0] s_rx_b_data,
    input wire s_rx_b_valid,
    output wire s_rx_b_ready,
    input wire [1:0] s_rx_b_sop,
    input wire [1:0] s_rx_b_eop,
    input wire [2*`MKB_LASTDW_W-1:0] s_rx_b_last_dw,
    input wire [1:0] s_rx_b_nullify,
    // Side B transmit stream
    output wire [`MKB_DATA_W-1:0] m_tx_b_data,
    output wire m_tx_b_valid,
    input wire m_tx_b_ready,
    output wire [1:0] m_tx_b_sop,
    output wire [1:0] m_tx_b_eop,
    output wire [2*`MKB_LASTDW_W-1:0] m_tx_b_last_dw,
    output wire [1:0] m_tx_b_nullify,
    // Side B transmit credit limits
    input wire [`MKB_FC_HDR_W-1:0] s_fc_b_ph,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_b_pd,
    input wire [`MKB_FC_HDR_W-1:0] s_fc_b_nph,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_b_npd,
    input wire [`MKB_FC_HDR_W-1:0] s_fc_b_cplh,
    input wire [`MKB_FC_DATA_W-1:0] s_fc_b_cpld,
    input wire [5:0] s_fc_b_inf,
    // Side B receive credit returns and initial advertisement
    output wire [`MKB_FC_HRET_W-1:0] m_rxfc_b_ph_ret,
    output wire [`MKB_FC_DRET_W-1:0] m_rxfc_b_pd_ret,
    output wire [`MKB_FC_HRET_W-1:0] m_rxfc_b_nph_ret,
    output wire [`MKB_FC_DRET_W-1:0] m_rxfc_b_npd_ret,
    output wire [`MKB_FC_HDR_W-1:0] m_rxfc_b_init_ph,
    output wire [`MKB_FC_DATA_W-1:0] m_rxfc_b_init_pd,
    output wire [`MKB_FC_HDR_W-1:0] m_rxfc_b_init_nph,
    output wire [`MKB_FC_DATA_W-1:0] m_rxfc_b_init_npd,
    output wire [`MKB_FC_HDR_W-1:0] m_rxfc_b_init_cplh,
    output wire [`MKB_FC_DATA_W-1:0] m_rxfc_b_init_cpld,
    output wire m_rxfc_b_init_valid,
    // Side B link events
    input wire link_up_b,
    input wire hot_reset_b,
    // Side B management APB
    input wire [15:0] s_apb_b_paddr,
    input wire s_apb_b_psel,
    input wire s_apb_b_penable,
    input wire s_apb_b_pwrite,
    input wire [31:0] s_apb_b_pwdata,
    input wire [3:0] s_apb_b_pstrb,
    input wire [2:0] s_apb_b_pprot,
    output wire s_apb_b_pready,
    output wire [31:0] s_apb_b_prdata,
    output wire s_apb_b_pslverr
);

  // Completion policy from the APB registers
  wire [`MKB_STAMP_W-1:0] timeout_ticks;
  wire [31:0] quarantine_us;
  wire [1:0] cpl_mode;

  // Containment, occupancy and interrupt nets
  wire flush_busy_a2b;
  wire flush_busy_b2a;
  wire [8:0] tag_busy_a2b;
  wire [8:0] tag_busy_b2a;
  wire [8:0] tag_quarantined_a2b;
  wire [8:0] tag_quarantined_b2a;
  wire [5:0] read_count_a2b;
  wire [5:0] read_count_b2a;
  wire peer_event_a;
  wire peer_event_b;
  wire error_event_a;
  wire error_event_b;
  wire msi_a_valid;
  wire msi_a_ready;
  wire [63:0] msi_a_addr;
  wire [31:0] msi_a_data;
  wire msi_a_fenced;
  wire [`MKB_FENCE_W-1:0] msi_a_fence;
  wire [4:0] msi_a_vector;
  wire msi_return_a_valid;
  wire [4:0] msi_return_a_vector;
  wire msi_return_a_fenced;
  wire msi_b_valid;
  wire msi_b_ready;
  wire [63:0] msi_b_addr;
  wire [31:0] msi_b_data;
  wire msi_b_fenced;
  wire [`MKB_FENCE_W-1:0] msi_b_fence;
  wire [4:0] msi_b_vector;
  wire msi_return_b_valid;
  wire [4:0] msi_return_b_vector;
  wire msi_return_b_fenced;
  wire msg_a_valid;
  wire msg_a_ready;
  wire [7:0] msg_a_code;
  wire msg_b_valid;
  wire msg_b_ready;
  wire [7:0] msg_b_code;

  // Register access toward the doorbell units
  wire db_valid;
  wire db_write;
  wire db_func;
  wire [11:0] db_addr;
  wire [7:0] db_be;
  wire db_qw;
  wire [63:0] db_wdata;
  wire [63:0] db_a_rdata;
  wire [63:0] db_b_rdata;

  // AER access and error feed per side
  wire aer_a_valid;
  wire aer_a_write;
  wire [3:0] aer_a_addr;
  wire [3:0] aer_a_be;
  wire [31:0] aer_a_wdata;
  wire [31:0] aer_a_rdata;
  wire [`MKB_EVT_N-1:0] err_a_evt;
  wire [`MKB_REJ_N-1:0] err_a_reject;
  wire err_a_log_valid;
  wire [`MKB_LOG_CODE_W-1:0] err_a_log_code;
  wire [`MKB_HDR_W-1:0] err_a_log_hdr;
  wire [`MKB_LOG_CODE_W-1:0] err_a_log_last_code;
  wire [`MKB_HDR_W-1:0] err_a_log_last_hdr;
  wire err_a_log_old;
  wire err_a_log_last_old;
  wire err_a_status_cor;
  wire err_a_status_nonfatal;
  wire err_a_status_fatal;
  wire err_a_status_serr;
  wire aer_b_valid;
  wire aer_b_write;
  wire [3:0] aer_b_addr;
  wire [3:0] aer_b_be;
  wire [31:0] aer_b_wdata;
  wire [31:0] aer_b_rdata;
  wire [`MKB_EVT_N-1:0] err_b_evt;
  wire [`MKB_REJ_N-1:0] err_b_reject;
  wire err_b_log_valid;
  wire [`MKB_LOG_CODE_W-1:0] err_b_log_code;
  wire [`MKB_HDR_W-1:0] err_b_log_hdr;
  wire [`MKB_LOG_CODE_W-1:0] err_b_log_last_code;
  wire [`MKB_HDR_W-1:0] err_b_log_last_hdr;
  wire err_b_log_old;
  wire err_b_log_last_old;
  wire err_b_status_cor;
  wire err_b_status_nonfatal;
  wire err_b_status_fatal;
  wire err_b_status_serr;

  // Side A and direction A2B nets
  wire [`MKB_FCFG_W-1:0] fcfg_a;
  wire down_a;
  wire flush_a;
  wire func_reset_a;
  wire rx_busy_a;
  wire usable_a;
  wire [`MKB_FENCE_W-1:0] posted_cnt_a;
  wire [`MKB_FENCE_W-1:0] retired_cnt_a;

  wire req_a_valid;
  wire req_a_ready;
  wire [`MKB_REQ_W-1:0] req_a_rec;

  wire pw_a2b_valid;
  wire [`MKB_PB_DWP_W-1:0] pw_a2b_ptr;
  wire [5:0] pw_a2b_count;
  wire [`MKB_DATA_W-1:0] pw_a2b_data;
  wire [1:0] pa_a2b_valid;
  wire [2*`MKB_PB_SLOT_W-1:0] pa_a2b_slot;
  wire [2*`MKB_PB_UNIT_W-1:0] pa_a2b_unit;
  wire [2*`MKB_PB_UNITS_W-1:0] pa_a2b_units;
  wire [1:0] pe_a2b_valid;
  wire [2*`MKB_PB_SLOT_W-1:0] pe_a2b_slot;
  wire [2*`MKB_END_W-1:0] pe_a2b_status;
  wire [1:0] drop_a_valid;
  wire [1:0] drop_a_posted;
  wire [2*`MKB_DROP_UNITS_W-1:0] drop_a_units;
  wire [`MKB_PB_SLOT_W:0] pfree_a2b_slots;
  wire [`MKB_PB_UNIT_W:0] pfree_a2b_units;
  wire [`MKB_PB_SLOT_W:0] proom_a2b_slots;
  wire [`MKB_PB_UNIT_W:0] proom_a2b_units;


  wire pd_a2b_valid;
  wire [`MKB_PB_SLOT_W-1:0] pd_a2b_slot;
  wire [`MKB_PD_W-1:0] pd_a2b_desc;

  wire lr_a_valid;
  wire lr_a_ready;
  wire [`MKB_LR_W-1:0] lr_a_rec;

  wire reg_a_valid;
  wire reg_a_ready;
  wire reg_a_write;
  wire reg_a_space;
  wire [`MKB_REG_ADDR_W-1:0] reg_a_addr;
  wire [7:0] reg_a_be;
  wire reg_a_qw;
  wire [63:0] reg_a_wdata;
  wire [12:0] reg_a_cfg_id;
  wire reg_a_rsp_valid;
  wire [`MKB_RSP_W-1:0] reg_a_rsp_status;
  wire [63:0] reg_a_rsp_data;

  wire tbl_a_valid;
  wire tbl_a_ready;
  wire tbl_a_write;
  wire [`MKB_TBL_ADDR_W-1:0] tbl_a_addr;
  wire [63:0] tbl_a_wdata;
  wire tbl_a_rvalid;
  wire [63:0] tbl_a_rdata;

  wire spl_a_valid;
  wire [9:0] spl_a_value;

  wire [`MKB_FC_HRET_W-1:0] pfc_a2b_ph_ret;
  wire [`MKB_FC_DRET_W-1:0] pfc_a2b_pd_ret;
  wire [`MKB_FC_HDR_W-1:0] pfc_a2b_init_ph;
  wire [`MKB_FC_DATA_W-1:0] pfc_a2b_init_pd;
  wire pfc_a2b_init_valid;
  wire [`MKB_FC_HDR_W-1:0] pfc_a2b_load_ph;
  wire [`MKB_FC_DATA_W-1:0] pfc_a2b_load_pd;

  wire slot_a2b_valid;
  wire [`MKB_PB_SLOT_W-1:0] slot_a2b_idx;
  wire [`MKB_PD_W-1:0] slot_a2b_desc;
  wire [`MKB_PB_UNIT_W-1:0] slot_a2b_unit;
  wire [`MKB_END_W-1:0] slot_a2b_end;
  wire slot_a2b_pop;
  wire disc_a2b_valid;
  wire [`MKB_PB_SLOT_W-1:0] disc_a2b_slot;
  wire odisc_a2b_valid;
  wire [`MKB_PB_SLOT_W-1:0] odisc_a2b_slot;

  wire pi_a2b_valid;
  wire pi_a2b_ready;
  wire [`MKB_PI_W-1:0] pi_a2b_rec;

  wire prd_a2b_valid;
  wire prd_a2b_ready;
  wire [`MKB_PB_LINE_W-1:0] prd_a2b_line;
  wire [4:0] prd_a2b_last_dw;
  wire [`MKB_PB_SLOT_W-1:0] prd_a2b_slot;
  wire prd_a2b_hold;
  wire [1:0] prd_a2b_rotate;
  wire prs_a2b_valid;
  wire [`MKB_DATA_W-1:0] prs_a2b_data;
  wire [15:0] prs_a2b_uncorrectable;
  wire prs_a2b_bad;
  wire release_a2b_valid;
  wire [`MKB_PB_SLOT_W-1:0] release_a2b_slot;

  wire pq_b_valid;
  wire pq_b_ready;
  wire [`MKB_Q_W-1:0] pq_b_rec;
  wire lq_b_valid;
  wire lq_b_ready;
  wire [`MKB_Q_W-1:0] lq_b_rec;
  wire txq_b_valid;
  wire txq_b_ready;
  wire [`MKB_Q_W-1:0] txq_b_rec;
  wire refund_b_valid;
  wire [1:0] refund_b_class;
  wire [`MKB_FC_HDR_W-1:0] refund_b_hdr;
  wire [`MKB_FC_DATA_W-1:0] refund_b_data;
  wire lcpl_done_b;

  wire [`MKB_EVT_N-1:0] evt_rx_a;
  wire [`MKB_EVT_N-1:0] evt_xlat_a;
  wire [`MKB_EVT_N-1:0] evt_pbuf_a2b;
  wire old_write_a2b;
  wire [`MKB_EVT_N-1:0] evt_split_a2b;
  wire [`MKB_EVT_N-1:0] evt_edit_b;
  wire [`MKB_EVT_N-1:0] evt_order_b;
  wire [`MKB_EVT_N-1:0] evt_tx_b;
  wire [1:0] log_rx_a_valid;
  wire [2*`MKB_LOG_CODE_W-1:0] log_rx_a_code;
  wire [2*`MKB_HDR_W-1:0] log_rx_a_hdr;
  wire log_xlat_a_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_xlat_a_code;
  wire [`MKB_HDR_W-1:0] log_xlat_a_hdr;
  wire log_split_a2b_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_split_a2b_code;
  wire [`MKB_HDR_W-1:0] log_split_a2b_hdr;

  // Side B and direction B2A nets
  wire [`MKB_FCFG_W-1:0] fcfg_b;
  wire down_b;
  wire flush_b;
  wire func_reset_b;
  wire rx_busy_b;
  wire usable_b;
  wire [`MKB_FENCE_W-1:0] posted_cnt_b;
  wire [`MKB_FENCE_W-1:0] retired_cnt_b;

  wire req_b_valid;
  wire req_b_ready;
  wire [`MKB_REQ_W-1:0] req_b_rec;

  wire pw_b2a_valid;
  wire [`MKB_PB_DWP_W-1:0] pw_b2a_ptr;
  wire [5:0] pw_b2a_count;
  wire [`MKB_DATA_W-1:0] pw_b2a_data;
  wire [1:0] pa_b2a_valid;
  wire [2*`MKB_PB_SLOT_W-1:0] pa_b2a_slot;
  wire [2*`MKB_PB_UNIT_W-1:0] pa_b2a_unit;
  wire [2*`MKB_PB_UNITS_W-1:0] pa_b2a_units;
  wire [1:0] pe_b2a_valid;
  wire [2*`MKB_PB_SLOT_W-1:0] pe_b2a_slot;
  wire [2*`MKB_END_W-1:0] pe_b2a_status;
  wire [1:0] drop_b_valid;
  wire [1:0] drop_b_posted;
  wire [2*`MKB_DROP_UNITS_W-1:0] drop_b_units;
  wire [`MKB_PB_SLOT_W:0] pfree_b2a_slots;
  wire [`MKB_PB_UNIT_W:0] pfree_b2a_units;
  wire [`MKB_PB_SLOT_W:0] proom_b2a_slots;
  wire [`MKB_PB_UNIT_W:0] proom_b2a_units;


  wire pd_b2a_valid;
  wire [`MKB_PB_SLOT_W-1:0] pd_b2a_slot;
  wire [`MKB_PD_W-1:0] pd_b2a_desc;

  wire lr_b_valid;
  wire lr_b_ready;
  wire [`MKB_LR_W-1:0] lr_b_rec;

  wire reg_b_valid;
  wire reg_b_ready;
  wire reg_b_write;
  wire reg_b_space;
  wire [`MKB_REG_ADDR_W-1:0] reg_b_addr;
  wire [7:0] reg_b_be;
  wire reg_b_qw;
  wire [63:0] reg_b_wdata;
  wire [12:0] reg_b_cfg_id;
  wire reg_b_rsp_valid;
  wire [`MKB_RSP_W-1:0] reg_b_rsp_status;
  wire [63:0] reg_b_rsp_data;

  wire tbl_b_valid;
  wire tbl_b_ready;
  wire tbl_b_write;
  wire [`MKB_TBL_ADDR_W-1:0] tbl_b_addr;
  wire [63:0] tbl_b_wdata;
  wire tbl_b_rvalid;
  wire [63:0] tbl_b_rdata;

  wire spl_b_valid;
  wire [9:0] spl_b_value;

  wire [`MKB_FC_HRET_W-1:0] pfc_b2a_ph_ret;
  wire [`MKB_FC_DRET_W-1:0] pfc_b2a_pd_ret;
  wire [`MKB_FC_HDR_W-1:0] pfc_b2a_init_ph;
  wire [`MKB_FC_DATA_W-1:0] pfc_b2a_init_pd;
  wire pfc_b2a_init_valid;
  wire [`MKB_FC_HDR_W-1:0] pfc_b2a_load_ph;
  wire [`MKB_FC_DATA_W-1:0] pfc_b2a_load_pd;

  wire slot_b2a_valid;
  wire [`MKB_PB_SLOT_W-1:0] slot_b2a_idx;
  wire [`MKB_PD_W-1:0] slot_b2a_desc;
  wire [`MKB_PB_UNIT_W-1:0] slot_b2a_unit;
  wire [`MKB_END_W-1:0] slot_b2a_end;
  wire slot_b2a_pop;
  wire disc_b2a_valid;
  wire [`MKB_PB_SLOT_W-1:0] disc_b2a_slot;
  wire odisc_b2a_valid;
  wire [`MKB_PB_SLOT_W-1:0] odisc_b2a_slot;

  wire pi_b2a_valid;
  wire pi_b2a_ready;
  wire [`MKB_PI_W-1:0] pi_b2a_rec;

  wire prd_b2a_valid;
  wire prd_b2a_ready;
  wire [`MKB_PB_LINE_W-1:0] prd_b2a_line;
  wire [4:0] prd_b2a_last_dw;
  wire [`MKB_PB_SLOT_W-1:0] prd_b2a_slot;
  wire prd_b2a_hold;
  wire [1:0] prd_b2a_rotate;
  wire prs_b2a_valid;
  wire [`MKB_DATA_W-1:0] prs_b2a_data;
  wire [15:0] prs_b2a_uncorrectable;
  wire prs_b2a_bad;
  wire release_b2a_valid;
  wire [`MKB_PB_SLOT_W-1:0] release_b2a_slot;

  wire pq_a_valid;
  wire pq_a_ready;
  wire [`MKB_Q_W-1:0] pq_a_rec;
  wire lq_a_valid;
  wire lq_a_ready;
  wire [`MKB_Q_W-1:0] lq_a_rec;
  wire txq_a_valid;
  wire txq_a_ready;
  wire [`MKB_Q_W-1:0] txq_a_rec;
  wire refund_a_valid;
  wire [1:0] refund_a_class;
  wire [`MKB_FC_HDR_W-1:0] refund_a_hdr;
  wire [`MKB_FC_DATA_W-1:0] refund_a_data;
  wire lcpl_done_a;

  wire [`MKB_EVT_N-1:0] evt_rx_b;
  wire [`MKB_EVT_N-1:0] evt_xlat_b;
  wire [`MKB_EVT_N-1:0] evt_pbuf_b2a;
  wire old_write_b2a;
  wire [`MKB_EVT_N-1:0] evt_split_b2a;
  wire [`MKB_EVT_N-1:0] evt_edit_a;
  wire [`MKB_EVT_N-1:0] evt_order_a;
  wire [`MKB_EVT_N-1:0] evt_tx_a;
  wire [1:0] log_rx_b_valid;
  wire [2*`MKB_LOG_CODE_W-1:0] log_rx_b_code;
  wire [2*`MKB_HDR_W-1:0] log_rx_b_hdr;
  wire log_xlat_b_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_xlat_b_code;
  wire [`MKB_HDR_W-1:0] log_xlat_b_hdr;
  wire log_split_b2a_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_split_b2a_code;
  wire [`MKB_HDR_W-1:0] log_split_b2a_hdr;


  // Side A read path nets
  wire [1:0] cs_a_valid;
  wire [2*`MKB_HDR_W-1:0] cs_a_hdr;
  wire [1:0] cd_a_valid;
  wire [2*`MKB_LASTDW_W-1:0] cd_a_first;
  wire [2*`MKB_LASTDW_W-1:0] cd_a_last;
  wire [`MKB_DATA_W-1:0] cd_a_data;
  wire [1:0] ce_a_valid;
  wire [1:0] ce_a_ok;
  wire [2*`MKB_FENCE_W-1:0] ce_a_fence;
  wire [1:0] ce_a_fdone;
  wire phold_a2b;
  wire chold_b2a;
  wire rx_hold_a = phold_a2b | chold_b2a;

  wire rr_a2b_valid;
  wire [`MKB_RR_W-1:0] rr_a2b_rec;
  wire npret_a2b_valid;
  wire [8:0] tfree_a2b_count;
  wire alloc_a2b_valid;
  wire alloc_a2b_ready;
  wire [`MKB_TA_W-1:0] alloc_a2b_rec;
  wire [`MKB_TAG_W-1:0] alloc_a2b_tag;
  wire [`MKB_STAMP_W-1:0] stamp_a2b;
  wire ri_a2b_valid;
  wire ri_a2b_ready;
  wire [`MKB_RI_W-1:0] ri_a2b_rec;
  wire [1:0] dep_b_valid;
  wire [2*`MKB_TAG_W-1:0] dep_b_tag;
  wire [`MKB_TAGS-1:0] cancel_a2b_vec;
  wire npdrop_b_valid;
  wire [`MKB_TAG_W-1:0] npdrop_b_tag;
  wire [1:0] cv_a2b_valid;
  wire [1:0] cv_a2b_accept;
  wire [2*`MKB_TAG_W-1:0] cv_a2b_slot;
  wire [2*`MKB_SLOT_DW_W-1:0] cv_a2b_offset;
  wire [1:0] cv_a2b_poison;
  wire em_a2b_valid;
  wire em_a2b_ready;
  wire [`MKB_EM_W-1:0] em_a2b_rec;
  wire free_a2b_valid;
  wire [`MKB_TAG_W-1:0] free_a2b_slot;
  wire cp_a2b_valid;
  wire cp_a2b_ready;
  wire [`MKB_CP_W-1:0] cp_a2b_rec;
  wire pl_a2b_valid;
  wire pl_a2b_ready;
  wire [`MKB_DATA_W-1:0] pl_a2b_data;
  wire pl_a2b_last;
  wire nq_a_valid;
  wire nq_a_ready;
  wire [`MKB_Q_W-1:0] nq_a_rec;
  wire skip_a_valid;
  wire cq_a_valid;
  wire cq_a_ready;
  wire [`MKB_Q_W-1:0] cq_a_rec;

  wire [`MKB_EVT_N-1:0] evt_tag_a2b;
  wire [`MKB_EVT_N-1:0] evt_cplbuf_a2b;
  wire [`MKB_EVT_N-1:0] evt_edit_a_local;
  wire [`MKB_EVT_N-1:0] evt_order_a_local;
  wire [`MKB_EVT_N-1:0] evt_tx_a_local;
  wire log_tag_a2b_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_tag_a2b_code;
  wire [`MKB_HDR_W-1:0] log_tag_a2b_hdr;
  wire log_edit_a_valid;
  wire log_edit_a_local;
  wire [`MKB_LOG_CODE_W-1:0] log_edit_a_code;
  wire [`MKB_HDR_W-1:0] log_edit_a_hdr;
  wire log_order_a_valid;
  wire log_order_a_local;
  wire [`MKB_LOG_CODE_W-1:0] log_order_a_code;
  wire [`MKB_HDR_W-1:0] log_order_a_hdr;
  wire log_tx_a_valid;
  wire log_tx_a_local;
  wire [`MKB_LOG_CODE_W-1:0] log_tx_a_code;
  wire [`MKB_HDR_W-1:0] log_tx_a_hdr;

  // Side B read path nets
  wire [1:0] cs_b_valid;
  wire [2*`MKB_HDR_W-1:0] cs_b_hdr;
  wire [1:0] cd_b_valid;
  wire [2*`MKB_LASTDW_W-1:0] cd_b_first;
  wire [2*`MKB_LASTDW_W-1:0] cd_b_last;
  wire [`MKB_DATA_W-1:0] cd_b_data;
  wire [1:0] ce_b_valid;
  wire [1:0] ce_b_ok;
  wire [2*`MKB_FENCE_W-1:0] ce_b_fence;
  wire [1:0] ce_b_fdone;
  wire phold_b2a;
  wire chold_a2b;
  wire rx_hold_b = phold_b2a | chold_a2b;

  wire rr_b2a_valid;
  wire [`MKB_RR_W-1:0] rr_b2a_rec;
  wire npret_b2a_valid;
  wire [8:0] tfree_b2a_count;
  wire alloc_b2a_valid;
  wire alloc_b2a_ready;
  wire [`MKB_TA_W-1:0] alloc_b2a_rec;
  wire [`MKB_TAG_W-1:0] alloc_b2a_tag;
  wire [`MKB_STAMP_W-1:0] stamp_b2a;
  wire ri_b2a_valid;
  wire ri_b2a_ready;
  wire [`MKB_RI_W-1:0] ri_b2a_rec;
  wire [1:0] dep_a_valid;
  wire [2*`MKB_TAG_W-1:0] dep_a_tag;
  wire [`MKB_TAGS-1:0] cancel_b2a_vec;
  wire npdrop_a_valid;
  wire [`MKB_TAG_W-1:0] npdrop_a_tag;
  wire [1:0] cv_b2a_valid;
  wire [1:0] cv_b2a_accept;
  wire [2*`MKB_TAG_W-1:0] cv_b2a_slot;
  wire [2*`MKB_SLOT_DW_W-1:0] cv_b2a_offset;
  wire [1:0] cv_b2a_poison;
  wire em_b2a_valid;
  wire em_b2a_ready;
  wire [`MKB_EM_W-1:0] em_b2a_rec;
  wire free_b2a_valid;
  wire [`MKB_TAG_W-1:0] free_b2a_slot;
  wire cp_b2a_valid;
  wire cp_b2a_ready;
  wire [`MKB_CP_W-1:0] cp_b2a_rec;
  wire pl_b2a_valid;
  wire pl_b2a_ready;
  wire [`MKB_DATA_W-1:0] pl_b2a_data;
  wire pl_b2a_last;
  wire nq_b_valid;
  wire nq_b_ready;
  wire [`MKB_Q_W-1:0] nq_b_rec;
  wire skip_b_valid;
  wire cq_b_valid;
  wire cq_b_ready;
  wire [`MKB_Q_W-1:0] cq_b_rec;

  wire [`MKB_EVT_N-1:0] evt_tag_b2a;
  wire [`MKB_EVT_N-1:0] evt_cplbuf_b2a;
  wire [`MKB_EVT_N-1:0] evt_edit_b_local;
  wire [`MKB_EVT_N-1:0] evt_order_b_local;
  wire [`MKB_EVT_N-1:0] evt_tx_b_local;
  wire log_tag_b2a_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_tag_b2a_code;
  wire [`MKB_HDR_W-1:0] log_tag_b2a_hdr;
  wire log_edit_b_valid;
  wire log_edit_b_local;
  wire [`MKB_LOG_CODE_W-1:0] log_edit_b_code;
  wire [`MKB_HDR_W-1:0] log_edit_b_hdr;
  wire log_order_b_valid;
  wire log_order_b_local;
  wire [`MKB_LOG_CODE_W-1:0] log_order_b_code;
  wire [`MKB_HDR_W-1:0] log_order_b_hdr;
  wire log_tx_b_valid;
  wire log_tx_b_local;
  wire [`MKB_LOG_CODE_W-1:0] log_tx_b_code;
  wire [`MKB_HDR_W-1:0] log_tx_b_hdr;

  // Side A ingress
  mkb_rx u_rx_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_a),
      .flush(flush_a),
      .req_busy(rx_busy_a),
      .fcfg(fcfg_a),
      .retired_cnt(retired_cnt_a),
      .posted_cnt(posted_cnt_a),
      .s_rx_data(s_rx_a_data),
      .s_rx_valid(s_rx_a_valid),
      .s_rx_ready(s_rx_a_ready),
      .s_rx_sop(s_rx_a_sop),
      .s_rx_eop(s_rx_a_eop),
      .s_rx_last_dw(s_rx_a_last_dw),
      .s_rx_nullify(s_rx_a_nullify),
      .m_req_valid(req_a_valid),
      .m_req_ready(req_a_ready),
      .m_req_rec(req_a_rec),
      .m_pw_valid(pw_a2b_valid),
      .m_pw_ptr(pw_a2b_ptr),
      .m_pw_count(pw_a2b_count),
      .m_pw_data(pw_a2b_data),
      .m_pa_valid(pa_a2b_valid),
      .m_pa_slot(pa_a2b_slot),
      .m_pa_unit(pa_a2b_unit),
      .m_pa_units(pa_a2b_units),
      .m_pe_valid(pe_a2b_valid),
      .m_pe_slot(pe_a2b_slot),
      .m_pe_status(pe_a2b_status),
      .pfree_slots(proom_a2b_slots),
      .pfree_units(proom_a2b_units),
      .m_drop_valid(drop_a_valid),
      .m_drop_posted(drop_a_posted),
      .m_drop_units(drop_a_units),
      .m_cs_valid(cs_a_valid),
      .m_cs_hdr(cs_a_hdr),
      .m_cd_valid(cd_a_valid),
      .m_cd_first(cd_a_first),
      .m_cd_last(cd_a_last),
      .m_cd_data(cd_a_data),
      .m_ce_valid(ce_a_valid),
      .m_ce_ok(ce_a_ok),
      .m_ce_fence(ce_a_fence),
      .m_ce_fdone(ce_a_fdone),
      .pbuf_hold(rx_hold_a),
      .pfc_ph_ret(pfc_a2b_ph_ret),
      .pfc_pd_ret(pfc_a2b_pd_ret),
      .pfc_load_ph(pfc_a2b_load_ph),
      .pfc_load_pd(pfc_a2b_load_pd),
      .m_evt(evt_rx_a),
      .m_log_valid(log_rx_a_valid),
      .m_log_code(log_rx_a_code),
      .m_log_hdr(log_rx_a_hdr)
  );

  mkb_xlat u_xlat_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_a),
      .down_next(!link_up_a || hot_reset_a),
      .rx_busy(rx_busy_a),
      .m_flush(flush_a),
      .m_func_reset(func_reset_a),
      .peer_usable(usable_b),
      .fcfg(fcfg_a),
      .peer_posted_cnt(posted_cnt_b),
      .s_req_valid(req_a_valid),
      .s_req_ready(req_a_ready),
      .s_req_rec(req_a_rec),
      .m_pd_valid(pd_a2b_valid),
      .m_pd_slot(pd_a2b_slot),
      .m_pd_desc(pd_a2b_desc),
      .m_lr_valid(lr_a_valid),
      .m_lr_ready(lr_a_ready),
      .m_lr_rec(lr_a_rec),
      .m_reg_valid(reg_a_valid),
      .m_reg_ready(reg_a_ready),
      .m_reg_write(reg_a_write),
      .m_reg_space(reg_a_space),
      .m_reg_addr(reg_a_addr),
      .m_reg_be(reg_a_be),
      .m_reg_qw(reg_a_qw),
      .m_reg_wdata(reg_a_wdata),
      .m_reg_cfg_id(reg_a_cfg_id),
      .s_rsp_valid(reg_a_rsp_valid),
      .s_rsp_status(reg_a_rsp_status),
      .s_rsp_data(reg_a_rsp_data),
      .s_tbl_valid(tbl_a_valid),
      .s_tbl_ready(tbl_a_ready),
      .s_tbl_write(tbl_a_write),
      .s_tbl_addr(tbl_a_addr),
      .s_tbl_wdata(tbl_a_wdata),
      .m_tbl_rvalid(tbl_a_rvalid),
      .m_tbl_rdata(tbl_a_rdata),
      .m_spl_valid(spl_a_valid),
      .m_spl_value(spl_a_value),
      .lcpl_done(lcpl_done_a),
      .s_drop_valid(drop_a_valid),
      .s_drop_posted(drop_a_posted),
      .s_drop_units(drop_a_units),
      .pfc_ph_ret(pfc_a2b_ph_ret),
      .pfc_pd_ret(pfc_a2b_pd_ret),
      .pfc_init_ph(pfc_a2b_init_ph),
      .pfc_init_pd(pfc_a2b_init_pd),
      .pfc_init_valid(pfc_a2b_init_valid),
      .m_rxfc_ph_ret(m_rxfc_a_ph_ret),
      .m_rxfc_pd_ret(m_rxfc_a_pd_ret),
      .m_rxfc_nph_ret(m_rxfc_a_nph_ret),
      .m_rxfc_npd_ret(m_rxfc_a_npd_ret),
      .m_rxfc_init_ph(m_rxfc_a_init_ph),
      .m_rxfc_init_pd(m_rxfc_a_init_pd),
      .m_rxfc_init_nph(m_rxfc_a_init_nph),
      .m_rxfc_init_npd(m_rxfc_a_init_npd),
      .m_rxfc_init_cplh(m_rxfc_a_init_cplh),
      .m_rxfc_init_cpld(m_rxfc_a_init_cpld),
      .m_rxfc_init_valid(m_rxfc_a_init_valid),
      .m_rr_valid(rr_a2b_valid),
      .m_rr_rec(rr_a2b_rec),
      .s_npret_valid(npret_a2b_valid),
      .reads_idle(read_count_a2b == 6'd0),
      .m_evt(evt_xlat_a),
      .m_log_valid(log_xlat_a_valid),
      .m_log_code(log_xlat_a_code),
      .m_log_hdr(log_xlat_a_hdr)
  );

  // Direction A2B posted buffer and splitter
  mkb_pbuf u_pbuf_a2b (
      .clk(clk),
      .rst_n(rst_n),
      .down(flush_a),
      .func_reset(func_reset_a),
      .link_down(down_a),
      .port_init_valid(m_rxfc_a_init_valid),
      .s_pw_valid(pw_a2b_valid),
      .s_pw_ptr(pw_a2b_ptr),
      .s_pw_count(pw_a2b_count),
      .s_pw_data(pw_a2b_data),
      .s_pa_valid(pa_a2b_valid),
      .s_pa_slot(pa_a2b_slot),
      .s_pa_unit(pa_a2b_unit),
      .s_pa_units(pa_a2b_units),
      .s_pe_valid(pe_a2b_valid),
      .s_pe_slot(pe_a2b_slot),
      .s_pe_status(pe_a2b_status),
      .free_slots(pfree_a2b_slots),
      .free_units(pfree_a2b_units),
      .room_slots(proom_a2b_slots),
      .room_units(proom_a2b_units),
      .s_drop_valid(drop_a_valid),
      .s_drop_posted(drop_a_posted),
      .s_drop_units(drop_a_units),
      .s_pd_valid(pd_a2b_valid),
      .s_pd_slot(pd_a2b_slot),
      .s_pd_desc(pd_a2b_desc),
      .m_slot_valid(slot_a2b_valid),
      .m_slot_idx(slot_a2b_idx),
      .m_slot_desc(slot_a2b_desc),
      .m_slot_unit(slot_a2b_unit),
      .m_slot_end(slot_a2b_end),
      .m_slot_pop(slot_a2b_pop),
      .m_popped_old(old_write_a2b),
      .s_disc_valid(disc_a2b_valid),
      .s_disc_slot(disc_a2b_slot),
      .s_odisc_valid(odisc_a2b_valid),
      .s_odisc_slot(odisc_a2b_slot),
      .s_rd_valid(prd_a2b_valid),
      .s_rd_ready(prd_a2b_ready),
      .s_rd_line(prd_a2b_line),
      .s_rd_last_dw(prd_a2b_last_dw),
      .s_rd_slot(prd_a2b_slot),
      .s_rd_hold(prd_a2b_hold),
      .s_rd_rotate(prd_a2b_rotate),
      .m_rd_valid(prs_a2b_valid),
      .m_rd_data(prs_a2b_data),
      .m_rd_uncor(prs_a2b_uncorrectable),
      .m_rd_bad(prs_a2b_bad),
      .s_rel_valid(release_a2b_valid),
      .s_rel_slot(release_a2b_slot),
      .m_fc_ph_ret(pfc_a2b_ph_ret),
      .m_fc_pd_ret(pfc_a2b_pd_ret),
      .m_fc_init_ph(pfc_a2b_init_ph),
      .m_fc_init_pd(pfc_a2b_init_pd),
      .m_fc_init_valid(pfc_a2b_init_valid),
      .m_fc_load_ph(pfc_a2b_load_ph),
      .m_fc_load_pd(pfc_a2b_load_pd),
      .m_hold(phold_a2b),
      .m_evt(evt_pbuf_a2b)
  );

  mkb_split u_split_a2b (
      .clk(clk),
      .rst_n(rst_n),
      .peer_usable(usable_b),
      .egress_fcfg(fcfg_b),
      .s_slot_valid(slot_a2b_valid),
      .s_slot_idx(slot_a2b_idx),
      .s_slot_desc(slot_a2b_desc),
      .s_slot_unit(slot_a2b_unit),
      .s_slot_end(slot_a2b_end),
      .s_slot_pop(slot_a2b_pop),
      .m_disc_valid(disc_a2b_valid),
      .m_disc_slot(disc_a2b_slot),
      .m_pi_valid(pi_a2b_valid),
      .m_pi_ready(pi_a2b_ready),
      .m_pi_rec(pi_a2b_rec),
      .s_rr_valid(rr_a2b_valid),
      .s_rr_rec(rr_a2b_rec),
      .m_npret_valid(npret_a2b_valid),
      .tag_free_count(tfree_a2b_count),
      .m_alloc_valid(alloc_a2b_valid),
      .m_alloc_ready(alloc_a2b_ready),
      .m_alloc_rec(alloc_a2b_rec),
      .m_alloc_tag(alloc_a2b_tag),
      .now_stamp(stamp_a2b),
      .ingress_down(down_a),
      .timeout_ticks(timeout_ticks),
      .read_count(read_count_a2b),
      .m_ri_valid(ri_a2b_valid),
      .m_ri_ready(ri_a2b_ready),
      .m_ri_rec(ri_a2b_rec),
      .m_evt(evt_split_a2b),
      .m_log_valid(log_split_a2b_valid),
      .m_log_code(log_split_a2b_code),
      .m_log_hdr(log_split_a2b_hdr)
  );

  // Side B ingress
  mkb_rx u_rx_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_b),
      .flush(flush_b),
      .req_busy(rx_busy_b),
      .fcfg(fcfg_b),
      .retired_cnt(retired_cnt_b),
      .posted_cnt(posted_cnt_b),
      .s_rx_data(s_rx_b_data),
      .s_rx_valid(s_rx_b_valid),
      .s_rx_ready(s_rx_b_ready),
      .s_rx_sop(s_rx_b_sop),
      .s_rx_eop(s_rx_b_eop),
      .s_rx_last_dw(s_rx_b_last_dw),
      .s_rx_nullify(s_rx_b_nullify),
      .m_req_valid(req_b_valid),
      .m_req_ready(req_b_ready),
      .m_req_rec(req_b_rec),
      .m_pw_valid(pw_b2a_valid),
      .m_pw_ptr(pw_b2a_ptr),
      .m_pw_count(pw_b2a_count),
      .m_pw_data(pw_b2a_data),
      .m_pa_valid(pa_b2a_valid),
      .m_pa_slot(pa_b2a_slot),
      .m_pa_unit(pa_b2a_unit),
      .m_pa_units(pa_b2a_units),
      .m_pe_valid(pe_b2a_valid),
      .m_pe_slot(pe_b2a_slot),
      .m_pe_status(pe_b2a_status),
      .pfree_slots(proom_b2a_slots),
      .pfree_units(proom_b2a_units),
      .m_drop_valid(drop_b_valid),
      .m_drop_posted(drop_b_posted),
      .m_drop_units(drop_b_units),
      .m_cs_valid(cs_b_valid),
      .m_cs_hdr(cs_b_hdr),
      .m_cd_valid(cd_b_valid),
      .m_cd_first(cd_b_first),
      .m_cd_last(cd_b_last),
      .m_cd_data(cd_b_data),
      .m_ce_valid(ce_b_valid),
      .m_ce_ok(ce_b_ok),
      .m_ce_fence(ce_b_fence),
      .m_ce_fdone(ce_b_fdone),
      .pbuf_hold(rx_hold_b),
      .pfc_ph_ret(pfc_b2a_ph_ret),
      .pfc_pd_ret(pfc_b2a_pd_ret),
      .pfc_load_ph(pfc_b2a_load_ph),
      .pfc_load_pd(pfc_b2a_load_pd),
      .m_evt(evt_rx_b),
      .m_log_valid(log_rx_b_valid),
      .m_log_code(log_rx_b_code),
      .m_log_hdr(log_rx_b_hdr)
  );

  mkb_xlat u_xlat_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_b),
      .down_next(!link_up_b || hot_reset_b),
      .rx_busy(rx_busy_b),
      .m_flush(flush_b),
      .m_func_reset(func_reset_b),
      .peer_usable(usable_a),
      .fcfg(fcfg_b),
      .peer_posted_cnt(posted_cnt_a),
      .s_req_valid(req_b_valid),
      .s_req_ready(req_b_ready),
      .s_req_rec(req_b_rec),
      .m_pd_valid(pd_b2a_valid),
      .m_pd_slot(pd_b2a_slot),
      .m_pd_desc(pd_b2a_desc),
      .m_lr_valid(lr_b_valid),
      .m_lr_ready(lr_b_ready),
      .m_lr_rec(lr_b_rec),
      .m_reg_valid(reg_b_valid),
      .m_reg_ready(reg_b_ready),
      .m_reg_write(reg_b_write),
      .m_reg_space(reg_b_space),
      .m_reg_addr(reg_b_addr),
      .m_reg_be(reg_b_be),
      .m_reg_qw(reg_b_qw),
      .m_reg_wdata(reg_b_wdata),
      .m_reg_cfg_id(reg_b_cfg_id),
      .s_rsp_valid(reg_b_rsp_valid),
      .s_rsp_status(reg_b_rsp_status),
      .s_rsp_data(reg_b_rsp_data),
      .s_tbl_valid(tbl_b_valid),
      .s_tbl_ready(tbl_b_ready),
      .s_tbl_write(tbl_b_write),
      .s_tbl_addr(tbl_b_addr),
      .s_tbl_wdata(tbl_b_wdata),
      .m_tbl_rvalid(tbl_b_rvalid),
      .m_tbl_rdata(tbl_b_rdata),
      .m_spl_valid(spl_b_valid),
      .m_spl_value(spl_b_value),
      .lcpl_done(lcpl_done_b),
      .s_drop_valid(drop_b_valid),
      .s_drop_posted(drop_b_posted),
      .s_drop_units(drop_b_units),
      .pfc_ph_ret(pfc_b2a_ph_ret),
      .pfc_pd_ret(pfc_b2a_pd_ret),
      .pfc_init_ph(pfc_b2a_init_ph),
      .pfc_init_pd(pfc_b2a_init_pd),
      .pfc_init_valid(pfc_b2a_init_valid),
      .m_rxfc_ph_ret(m_rxfc_b_ph_ret),
      .m_rxfc_pd_ret(m_rxfc_b_pd_ret),
      .m_rxfc_nph_ret(m_rxfc_b_nph_ret),
      .m_rxfc_npd_ret(m_rxfc_b_npd_ret),
      .m_rxfc_init_ph(m_rxfc_b_init_ph),
      .m_rxfc_init_pd(m_rxfc_b_init_pd),
      .m_rxfc_init_nph(m_rxfc_b_init_nph),
      .m_rxfc_init_npd(m_rxfc_b_init_npd),
      .m_rxfc_init_cplh(m_rxfc_b_init_cplh),
      .m_rxfc_init_cpld(m_rxfc_b_init_cpld),
      .m_rxfc_init_valid(m_rxfc_b_init_valid),
      .m_rr_valid(rr_b2a_valid),
      .m_rr_rec(rr_b2a_rec),
      .s_npret_valid(npret_b2a_valid),
      .reads_idle(read_count_b2a == 6'd0),
      .m_evt(evt_xlat_b),
      .m_log_valid(log_xlat_b_valid),
      .m_log_code(log_xlat_b_code),
      .m_log_hdr(log_xlat_b_hdr)
  );

  // Direction B2A posted buffer and splitter
  mkb_pbuf u_pbuf_b2a (
      .clk(clk),
      .rst_n(rst_n),
      .down(flush_b),
      .func_reset(func_reset_b),
      .link_down(down_b),
      .port_init_valid(m_rxfc_b_init_valid),
      .s_pw_valid(pw_b2a_valid),
      .s_pw_ptr(pw_b2a_ptr),
      .s_pw_count(pw_b2a_count),
      .s_pw_data(pw_b2a_data),
      .s_pa_valid(pa_b2a_valid),
      .s_pa_slot(pa_b2a_slot),
      .s_pa_unit(pa_b2a_unit),
      .s_pa_units(pa_b2a_units),
      .s_pe_valid(pe_b2a_valid),
      .s_pe_slot(pe_b2a_slot),
      .s_pe_status(pe_b2a_status),
      .free_slots(pfree_b2a_slots),
      .free_units(pfree_b2a_units),
      .room_slots(proom_b2a_slots),
      .room_units(proom_b2a_units),
      .s_drop_valid(drop_b_valid),
      .s_drop_posted(drop_b_posted),
      .s_drop_units(drop_b_units),
      .s_pd_valid(pd_b2a_valid),
      .s_pd_slot(pd_b2a_slot),
      .s_pd_desc(pd_b2a_desc),
      .m_slot_valid(slot_b2a_valid),
      .m_slot_idx(slot_b2a_idx),
      .m_slot_desc(slot_b2a_desc),
      .m_slot_unit(slot_b2a_unit),
      .m_slot_end(slot_b2a_end),
      .m_slot_pop(slot_b2a_pop),
      .m_popped_old(old_write_b2a),
      .s_disc_valid(disc_b2a_valid),
      .s_disc_slot(disc_b2a_slot),
      .s_odisc_valid(odisc_b2a_valid),
      .s_odisc_slot(odisc_b2a_slot),
      .s_rd_valid(prd_b2a_valid),
      .s_rd_ready(prd_b2a_ready),
      .s_rd_line(prd_b2a_line),
      .s_rd_last_dw(prd_b2a_last_dw),
      .s_rd_slot(prd_b2a_slot),
      .s_rd_hold(prd_b2a_hold),
      .s_rd_rotate(prd_b2a_rotate),
      .m_rd_valid(prs_b2a_valid),
      .m_rd_data(prs_b2a_data),
      .m_rd_uncor(prs_b2a_uncorrectable),
      .m_rd_bad(prs_b2a_bad),
      .s_rel_valid(release_b2a_valid),
      .s_rel_slot(release_b2a_slot),
      .m_fc_ph_ret(pfc_b2a_ph_ret),
      .m_fc_pd_ret(pfc_b2a_pd_ret),
      .m_fc_init_ph(pfc_b2a_init_ph),
      .m_fc_init_pd(pfc_b2a_init_pd),
      .m_fc_init_valid(pfc_b2a_init_valid),
      .m_fc_load_ph(pfc_b2a_load_ph),
      .m_fc_load_pd(pfc_b2a_load_pd),
      .m_hold(phold_b2a),
      .m_evt(evt_pbuf_b2a)
  );

  mkb_split u_split_b2a (
      .clk(clk),
      .rst_n(rst_n),
      .peer_usable(usable_a),
      .egress_fcfg(fcfg_a),
      .s_slot_valid(slot_b2a_valid),
      .s_slot_idx(slot_b2a_idx),
      .s_slot_desc(slot_b2a_desc),
      .s_slot_unit(slot_b2a_unit),
      .s_slot_end(slot_b2a_end),
      .s_slot_pop(slot_b2a_pop),
      .m_disc_valid(disc_b2a_valid),
      .m_disc_slot(disc_b2a_slot),
      .m_pi_valid(pi_b2a_valid),
      .m_pi_ready(pi_b2a_ready),
      .m_pi_rec(pi_b2a_rec),
      .s_rr_valid(rr_b2a_valid),
      .s_rr_rec(rr_b2a_rec),
      .m_npret_valid(npret_b2a_valid),
      .tag_free_count(tfree_b2a_count),
      .m_alloc_valid(alloc_b2a_valid),
      .m_alloc_ready(alloc_b2a_ready),
      .m_alloc_rec(alloc_b2a_rec),
      .m_alloc_tag(alloc_b2a_tag),
      .now_stamp(stamp_b2a),
      .ingress_down(down_b),
      .timeout_ticks(timeout_ticks),
      .read_count(read_count_b2a),
      .m_ri_valid(ri_b2a_valid),
      .m_ri_ready(ri_b2a_ready),
      .m_ri_rec(ri_b2a_rec),
      .m_evt(evt_split_b2a),
      .m_log_valid(log_split_b2a_valid),
      .m_log_code(log_split_b2a_code),
      .m_log_hdr(log_split_b2a_hdr)
  );


  // Direction A2B tracker and completion buffer
  mkb_tag u_tag_a2b (
      .clk(clk),
      .rst_n(rst_n),
      .egress_fcfg(fcfg_b),
      .cpl_mode(cpl_mode[0]),
      .ingress_down(down_a),
      .egress_down(down_b),
      .egress_usable(usable_b),
      .egress_rx_busy(rx_busy_b),
      .timeout_ticks(timeout_ticks),
      .quarantine_us(quarantine_us),
      .flush_busy(flush_busy_a2b),
      .busy_count(tag_busy_a2b),
      .quarantine_count(tag_quarantined_a2b),
      .now_stamp(stamp_a2b),
      .free_count(tfree_a2b_count),
      .s_alloc_valid(alloc_a2b_valid),
      .s_alloc_ready(alloc_a2b_ready),
      .s_alloc_rec(alloc_a2b_rec),
      .s_alloc_tag(alloc_a2b_tag),
      .s_dep_valid(dep_b_valid),
      .s_dep_tag(dep_b_tag),
      .cancel_vec(cancel_a2b_vec),
      .s_npdrop_valid(npdrop_b_valid),
      .s_npdrop_tag(npdrop_b_tag),
      .s_cs_valid(cs_b_valid),
      .s_cs_hdr(cs_b_hdr),
      .s_ce_valid(ce_b_valid),
      .s_ce_ok(ce_b_ok),
      .s_ce_fence(ce_b_fence),
      .s_ce_fdone(ce_b_fdone),
      .m_cv_valid(cv_a2b_valid),
      .m_cv_accept(cv_a2b_accept),
      .m_cv_slot(cv_a2b_slot),
      .m_cv_offset(cv_a2b_offset),
      .m_cv_poison(cv_a2b_poison),
      .m_em_valid(em_a2b_valid),
      .m_em_ready(em_a2b_ready),
      .m_em_rec(em_a2b_rec),
      .s_free_valid(free_a2b_valid),
      .s_free_slot(free_a2b_slot),
      .m_evt(evt_tag_a2b),
      .m_log_valid(log_tag_a2b_valid),
      .m_log_code(log_tag_a2b_code),
      .m_log_hdr(log_tag_a2b_hdr)
  );

  mkb_cplbuf u_cplbuf_a2b (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_down(down_a),
      .ingress_fcfg(fcfg_a),
      .s_cd_valid(cd_b_valid),
      .s_cd_first(cd_b_first),
      .s_cd_last(cd_b_last),
      .s_cd_data(cd_b_data),
      .s_ce_valid(ce_b_valid),
      .s_cv_valid(cv_a2b_valid),
      .s_cv_accept(cv_a2b_accept),
      .s_cv_slot(cv_a2b_slot),
      .s_cv_offset(cv_a2b_offset),
      .s_cv_poison(cv_a2b_poison),
      .s_em_valid(em_a2b_valid),
      .s_em_ready(em_a2b_ready),
      .s_em_rec(em_a2b_rec),
      .m_free_valid(free_a2b_valid),
      .m_free_slot(free_a2b_slot),
      .m_cp_valid(cp_a2b_valid),
      .m_cp_ready(cp_a2b_ready),
      .m_cp_rec(cp_a2b_rec),
      .m_pl_valid(pl_a2b_valid),
      .m_pl_ready(pl_a2b_ready),
      .m_pl_data(pl_a2b_data),
      .m_pl_last(pl_a2b_last),
      .m_hold(chold_a2b),
      .m_evt(evt_cplbuf_a2b)
  );

  // Direction B2A tracker and completion buffer
  mkb_tag u_tag_b2a (
      .clk(clk),
      .rst_n(rst_n),
      .egress_fcfg(fcfg_a),
      .cpl_mode(cpl_mode[1]),
      .ingress_down(down_b),
      .egress_down(down_a),
      .egress_usable(usable_a),
      .egress_rx_busy(rx_busy_a),
      .timeout_ticks(timeout_ticks),
      .quarantine_us(quarantine_us),
      .flush_busy(flush_busy_b2a),
      .busy_count(tag_busy_b2a),
      .quarantine_count(tag_quarantined_b2a),
      .now_stamp(stamp_b2a),
      .free_count(tfree_b2a_count),
      .s_alloc_valid(alloc_b2a_valid),
      .s_alloc_ready(alloc_b2a_ready),
      .s_alloc_rec(alloc_b2a_rec),
      .s_alloc_tag(alloc_b2a_tag),
      .s_dep_valid(dep_a_valid),
      .s_dep_tag(dep_a_tag),
      .cancel_vec(cancel_b2a_vec),
      .s_npdrop_valid(npdrop_a_valid),
      .s_npdrop_tag(npdrop_a_tag),
      .s_cs_valid(cs_a_valid),
      .s_cs_hdr(cs_a_hdr),
      .s_ce_valid(ce_a_valid),
      .s_ce_ok(ce_a_ok),
      .s_ce_fence(ce_a_fence),
      .s_ce_fdone(ce_a_fdone),
      .m_cv_valid(cv_b2a_valid),
      .m_cv_accept(cv_b2a_accept),
      .m_cv_slot(cv_b2a_slot),
      .m_cv_offset(cv_b2a_offset),
      .m_cv_poison(cv_b2a_poison),
      .m_em_valid(em_b2a_valid),
      .m_em_ready(em_b2a_ready),
      .m_em_rec(em_b2a_rec),
      .s_free_valid(free_b2a_valid),
      .s_free_slot(free_b2a_slot),
      .m_evt(evt_tag_b2a),
      .m_log_valid(log_tag_b2a_valid),
      .m_log_code(log_tag_b2a_code),
      .m_log_hdr(log_tag_b2a_hdr)
  );

  mkb_cplbuf u_cplbuf_b2a (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_down(down_b),
      .ingress_fcfg(fcfg_b),
      .s_cd_valid(cd_a_valid),
      .s_cd_first(cd_a_first),
      .s_cd_last(cd_a_last),
      .s_cd_data(cd_a_data),
      .s_ce_valid(ce_a_valid),
      .s_cv_valid(cv_b2a_valid),
      .s_cv_accept(cv_b2a_accept),
      .s_cv_slot(cv_b2a_slot),
      .s_cv_offset(cv_b2a_offset),
      .s_cv_poison(cv_b2a_poison),
      .s_em_valid(em_b2a_valid),
      .s_em_ready(em_b2a_ready),
      .s_em_rec(em_b2a_rec),
      .m_free_valid(free_b2a_valid),
      .m_free_slot(free_b2a_slot),
      .m_cp_valid(cp_b2a_valid),
      .m_cp_ready(cp_b2a_ready),
      .m_cp_rec(cp_b2a_rec),
      .m_pl_valid(pl_b2a_valid),
      .m_pl_ready(pl_b2a_ready),
      .m_pl_data(pl_b2a_data),
      .m_pl_last(pl_b2a_last),
      .m_hold(chold_b2a),
      .m_evt(evt_cplbuf_b2a)
  );

  // Side A egress
  mkb_edit u_edit_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_a),
      .usable(usable_a),
      .fcfg(fcfg_a),
      .s_pi_valid(pi_b2a_valid),
      .s_pi_ready(pi_b2a_ready),
      .s_pi_rec(pi_b2a_rec),
      .s_lr_valid(lr_a_valid),
      .s_lr_ready(lr_a_ready),
      .s_lr_rec(lr_a_rec),
      .m_pq_valid(pq_a_valid),
      .m_pq_ready(pq_a_ready),
      .m_pq_rec(pq_a_rec),
      .m_lq_valid(lq_a_valid),
      .m_lq_ready(lq_a_ready),
      .m_lq_rec(lq_a_rec),
      .s_ri_valid(ri_b2a_valid),
      .s_ri_ready(ri_b2a_ready),
      .s_ri_rec(ri_b2a_rec),
      .s_cp_valid(cp_a2b_valid),
      .s_cp_ready(cp_a2b_ready),
      .s_cp_rec(cp_a2b_rec),
      .m_nq_valid(nq_a_valid),
      .m_nq_ready(nq_a_ready),
      .m_nq_rec(nq_a_rec),
      .m_cq_valid(cq_a_valid),
      .m_cq_ready(cq_a_ready),
      .m_cq_rec(cq_a_rec),
      .retired_cnt(retired_cnt_b),
      .s_msi_valid(msi_a_valid),
      .s_msi_ready(msi_a_ready),
      .s_msi_addr(msi_a_addr),
      .s_msi_data(msi_a_data),
      .s_msi_fenced(msi_a_fenced),
      .s_msi_fence(msi_a_fence),
      .s_msi_vector(msi_a_vector),
      .s_msg_valid(msg_a_valid),
      .s_msg_ready(msg_a_ready),
      .s_msg_code(msg_a_code),
      .m_evt(evt_edit_a),
      .m_evt_local(evt_edit_a_local),
      .m_log_valid(log_edit_a_valid),
      .m_log_local(log_edit_a_local),
      .m_log_code(log_edit_a_code),
      .m_log_hdr(log_edit_a_hdr)
  );

  mkb_order u_order_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_a),
      .usable(usable_a),
      .s_fc_ph(s_fc_a_ph),
      .s_fc_pd(s_fc_a_pd),
      .s_fc_nph(s_fc_a_nph),
      .s_fc_npd(s_fc_a_npd),
      .s_fc_cplh(s_fc_a_cplh),
      .s_fc_cpld(s_fc_a_cpld),
      .s_fc_inf(s_fc_a_inf),
      .s_pq_valid(pq_a_valid),
      .s_pq_ready(pq_a_ready),
      .s_pq_rec(pq_a_rec),
      .s_lq_valid(lq_a_valid),
      .s_lq_ready(lq_a_ready),
      .s_lq_rec(lq_a_rec),
      .m_tx_valid(txq_a_valid),
      .m_tx_ready(txq_a_ready),
      .m_tx_rec(txq_a_rec),
      .s_refund_valid(refund_a_valid),
      .s_refund_class(refund_a_class),
      .s_refund_hdr(refund_a_hdr),
      .s_refund_data(refund_a_data),
      .m_odisc_valid(odisc_b2a_valid),
      .m_odisc_slot(odisc_b2a_slot),
      .retired_cnt(retired_cnt_b),
      .lcpl_done(lcpl_done_a),
      .s_nq_valid(nq_a_valid),
      .s_nq_ready(nq_a_ready),
      .s_nq_rec(nq_a_rec),
      .s_cq_valid(cq_a_valid),
      .s_cq_ready(cq_a_ready),
      .s_cq_rec(cq_a_rec),
      .cancel_vec(cancel_b2a_vec),
      .m_npdrop_valid(npdrop_a_valid),
      .m_npdrop_tag(npdrop_a_tag),
      .m_skip_valid(skip_a_valid),
      .m_msi_return_valid(msi_return_a_valid),
      .m_msi_return_vector(msi_return_a_vector),
      .m_msi_return_fenced(msi_return_a_fenced),
      .m_evt(evt_order_a),
      .m_evt_local(evt_order_a_local),
      .m_log_valid(log_order_a_valid),
      .m_log_local(log_order_a_local),
      .m_log_code(log_order_a_code),
      .m_log_hdr(log_order_a_hdr)
  );

  mkb_tx u_tx_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_a),
      .s_tx_valid(txq_a_valid),
      .s_tx_ready(txq_a_ready),
      .s_tx_rec(txq_a_rec),
      .m_rd_valid(prd_b2a_valid),
      .m_rd_ready(prd_b2a_ready),
      .m_rd_line(prd_b2a_line),
      .m_rd_last_dw(prd_b2a_last_dw),
      .m_rd_slot(prd_b2a_slot),
      .m_rd_hold(prd_b2a_hold),
      .m_rd_rotate(prd_b2a_rotate),
      .s_rd_valid(prs_b2a_valid),
      .s_rd_data(prs_b2a_data),
      .s_rd_uncorrectable(prs_b2a_uncorrectable),
      .s_rd_bad(prs_b2a_bad),
      .m_release_valid(release_b2a_valid),
      .m_release_slot(release_b2a_slot),
      .m_refund_valid(refund_a_valid),
      .m_refund_class(refund_a_class),
      .m_refund_hdr(refund_a_hdr),
      .m_refund_data(refund_a_data),
      .m_tx_data(m_tx_a_data),
      .m_tx_valid(m_tx_a_valid),
      .m_tx_ready(m_tx_a_ready),
      .m_tx_sop(m_tx_a_sop),
      .m_tx_eop(m_tx_a_eop),
      .m_tx_last_dw(m_tx_a_last_dw),
      .m_tx_nullify(m_tx_a_nullify),
      .s_pl_valid(pl_a2b_valid),
      .s_pl_ready(pl_a2b_ready),
      .s_pl_data(pl_a2b_data),
      .s_pl_last(pl_a2b_last),
      .s_skip_valid(skip_a_valid),
      .m_dep_valid(dep_a_valid),
      .m_dep_tag(dep_a_tag),
      .m_evt(evt_tx_a),
      .m_evt_local(evt_tx_a_local),
      .m_log_valid(log_tx_a_valid),
      .m_log_local(log_tx_a_local),
      .m_log_code(log_tx_a_code),
      .m_log_hdr(log_tx_a_hdr)
  );

  // Side B egress
  mkb_edit u_edit_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_b),
      .usable(usable_b),
      .fcfg(fcfg_b),
      .s_pi_valid(pi_a2b_valid),
      .s_pi_ready(pi_a2b_ready),
      .s_pi_rec(pi_a2b_rec),
      .s_lr_valid(lr_b_valid),
      .s_lr_ready(lr_b_ready),
      .s_lr_rec(lr_b_rec),
      .m_pq_valid(pq_b_valid),
      .m_pq_ready(pq_b_ready),
      .m_pq_rec(pq_b_rec),
      .m_lq_valid(lq_b_valid),
      .m_lq_ready(lq_b_ready),
      .m_lq_rec(lq_b_rec),
      .s_ri_valid(ri_a2b_valid),
      .s_ri_ready(ri_a2b_ready),
      .s_ri_rec(ri_a2b_rec),
      .s_cp_valid(cp_b2a_valid),
      .s_cp_ready(cp_b2a_ready),
      .s_cp_rec(cp_b2a_rec),
      .m_nq_valid(nq_b_valid),
      .m_nq_ready(nq_b_ready),
      .m_nq_rec(nq_b_rec),
      .m_cq_valid(cq_b_valid),
      .m_cq_ready(cq_b_ready),
      .m_cq_rec(cq_b_rec),
      .retired_cnt(retired_cnt_a),
      .s_msi_valid(msi_b_valid),
      .s_msi_ready(msi_b_ready),
      .s_msi_addr(msi_b_addr),
      .s_msi_data(msi_b_data),
      .s_msi_fenced(msi_b_fenced),
      .s_msi_fence(msi_b_fence),
      .s_msi_vector(msi_b_vector),
      .s_msg_valid(msg_b_valid),
      .s_msg_ready(msg_b_ready),
      .s_msg_code(msg_b_code),
      .m_evt(evt_edit_b),
      .m_evt_local(evt_edit_b_local),
      .m_log_valid(log_edit_b_valid),
      .m_log_local(log_edit_b_local),
      .m_log_code(log_edit_b_code),
      .m_log_hdr(log_edit_b_hdr)
  );

  mkb_order u_order_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_b),
      .usable(usable_b),
      .s_fc_ph(s_fc_b_ph),
      .s_fc_pd(s_fc_b_pd),
      .s_fc_nph(s_fc_b_nph),
      .s_fc_npd(s_fc_b_npd),
      .s_fc_cplh(s_fc_b_cplh),
      .s_fc_cpld(s_fc_b_cpld),
      .s_fc_inf(s_fc_b_inf),
      .s_pq_valid(pq_b_valid),
      .s_pq_ready(pq_b_ready),
      .s_pq_rec(pq_b_rec),
      .s_lq_valid(lq_b_valid),
      .s_lq_ready(lq_b_ready),
      .s_lq_rec(lq_b_rec),
      .m_tx_valid(txq_b_valid),
      .m_tx_ready(txq_b_ready),
      .m_tx_rec(txq_b_rec),
      .s_refund_valid(refund_b_valid),
      .s_refund_class(refund_b_class),
      .s_refund_hdr(refund_b_hdr),
      .s_refund_data(refund_b_data),
      .m_odisc_valid(odisc_a2b_valid),
      .m_odisc_slot(odisc_a2b_slot),
      .retired_cnt(retired_cnt_a),
      .lcpl_done(lcpl_done_b),
      .s_nq_valid(nq_b_valid),
      .s_nq_ready(nq_b_ready),
      .s_nq_rec(nq_b_rec),
      .s_cq_valid(cq_b_valid),
      .s_cq_ready(cq_b_ready),
      .s_cq_rec(cq_b_rec),
      .cancel_vec(cancel_a2b_vec),
      .m_npdrop_valid(npdrop_b_valid),
      .m_npdrop_tag(npdrop_b_tag),
      .m_skip_valid(skip_b_valid),
      .m_msi_return_valid(msi_return_b_valid),
      .m_msi_return_vector(msi_return_b_vector),
      .m_msi_return_fenced(msi_return_b_fenced),
      .m_evt(evt_order_b),
      .m_evt_local(evt_order_b_local),
      .m_log_valid(log_order_b_valid),
      .m_log_local(log_order_b_local),
      .m_log_code(log_order_b_code),
      .m_log_hdr(log_order_b_hdr)
  );

  mkb_tx u_tx_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(down_b),
      .s_tx_valid(txq_b_valid),
      .s_tx_ready(txq_b_ready),
      .s_tx_rec(txq_b_rec),
      .m_rd_valid(prd_a2b_valid),
      .m_rd_ready(prd_a2b_ready),
      .m_rd_line(prd_a2b_line),
      .m_rd_last_dw(prd_a2b_last_dw),
      .m_rd_slot(prd_a2b_slot),
      .m_rd_hold(prd_a2b_hold),
      .m_rd_rotate(prd_a2b_rotate),
      .s_rd_valid(prs_a2b_valid),
      .s_rd_data(prs_a2b_data),
      .s_rd_uncorrectable(prs_a2b_uncorrectable),
      .s_rd_bad(prs_a2b_bad),
      .m_release_valid(release_a2b_valid),
      .m_release_slot(release_a2b_slot),
      .m_refund_valid(refund_b_valid),
      .m_refund_class(refund_b_class),
      .m_refund_hdr(refund_b_hdr),
      .m_refund_data(refund_b_data),
      .m_tx_data(m_tx_b_data),
      .m_tx_valid(m_tx_b_valid),
      .m_tx_ready(m_tx_b_ready),
      .m_tx_sop(m_tx_b_sop),
      .m_tx_eop(m_tx_b_eop),
      .m_tx_last_dw(m_tx_b_last_dw),
      .m_tx_nullify(m_tx_b_nullify),
      .s_pl_valid(pl_b2a_valid),
      .s_pl_ready(pl_b2a_ready),
      .s_pl_data(pl_b2a_data),
      .s_pl_last(pl_b2a_last),
      .s_skip_valid(skip_b_valid),
      .m_dep_valid(dep_b_valid),
      .m_dep_tag(dep_b_tag),
      .m_evt(evt_tx_b),
      .m_evt_local(evt_tx_b_local),
      .m_log_valid(log_tx_b_valid),
      .m_log_local(log_tx_b_local),
      .m_log_code(log_tx_b_code),
      .m_log_hdr(log_tx_b_hdr)
  );

  // Place the event and log sources of side A
  wire [`MKB_EVT_SRC*`MKB_EVT_N-1:0] evt_a;
  wire [`MKB_LOG_SRC-1:0] log_a_valid;
  wire [`MKB_LOG_SRC*`MKB_LOG_CODE_W-1:0] log_a_code;
  wire [`MKB_LOG_SRC*`MKB_HDR_W-1:0] log_a_hdr;

  assign evt_a[`MKB_EVT_SRC_RX*`MKB_EVT_N+:`MKB_EVT_N] = evt_rx_a;
  assign evt_a[`MKB_EVT_SRC_XLAT*`MKB_EVT_N+:`MKB_EVT_N] = evt_xlat_a;
  assign evt_a[`MKB_EVT_SRC_PBUF*`MKB_EVT_N+:`MKB_EVT_N] = evt_pbuf_a2b;
  assign evt_a[`MKB_EVT_SRC_SPLIT*`MKB_EVT_N+:`MKB_EVT_N] = evt_split_a2b;
  assign evt_a[`MKB_EVT_SRC_PEER_EDIT*`MKB_EVT_N+:`MKB_EVT_N] = evt_edit_b;
  assign evt_a[`MKB_EVT_SRC_PEER_ORDER*`MKB_EVT_N+:`MKB_EVT_N] = evt_order_b;
  assign evt_a[`MKB_EVT_SRC_PEER_TX*`MKB_EVT_N+:`MKB_EVT_N] = evt_tx_b;
  assign evt_a[`MKB_EVT_SRC_TAG*`MKB_EVT_N+:`MKB_EVT_N] = evt_tag_b2a;
  assign evt_a[`MKB_EVT_SRC_CPLBUF*`MKB_EVT_N+:`MKB_EVT_N] = evt_cplbuf_b2a;
  assign evt_a[`MKB_EVT_SRC_OWN_EDIT*`MKB_EVT_N+:`MKB_EVT_N] = evt_edit_a_local;
  assign evt_a[`MKB_EVT_SRC_OWN_ORDER*`MKB_EVT_N+:`MKB_EVT_N] = evt_order_a_local;
  assign evt_a[`MKB_EVT_SRC_OWN_TX*`MKB_EVT_N+:`MKB_EVT_N] = evt_tx_a_local;

  assign log_a_valid[`MKB_LOG_SRC_RX+:2] = log_rx_a_valid;
  assign log_a_code[`MKB_LOG_SRC_RX*`MKB_LOG_CODE_W+:2*`MKB_LOG_CODE_W] = log_rx_a_code;
  assign log_a_hdr[`MKB_LOG_SRC_RX*`MKB_HDR_W+:2*`MKB_HDR_W] = log_rx_a_hdr;
  assign log_a_valid[`MKB_LOG_SRC_XLAT] = log_xlat_a_valid;
  assign log_a_code[`MKB_LOG_SRC_XLAT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_xlat_a_code;
  assign log_a_hdr[`MKB_LOG_SRC_XLAT*`MKB_HDR_W+:`MKB_HDR_W] = log_xlat_a_hdr;
  assign log_a_valid[`MKB_LOG_SRC_SPLIT] = log_split_a2b_valid;
  assign log_a_code[`MKB_LOG_SRC_SPLIT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_split_a2b_code;
  assign log_a_hdr[`MKB_LOG_SRC_SPLIT*`MKB_HDR_W+:`MKB_HDR_W] = log_split_a2b_hdr;
  assign log_a_valid[`MKB_LOG_SRC_TAG] = log_tag_b2a_valid;
  assign log_a_code[`MKB_LOG_SRC_TAG*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_tag_b2a_code;
  assign log_a_hdr[`MKB_LOG_SRC_TAG*`MKB_HDR_W+:`MKB_HDR_W] = log_tag_b2a_hdr;
  assign log_a_valid[`MKB_LOG_SRC_PEER_EDIT] = log_edit_b_valid & ~log_edit_b_local;
  assign log_a_code[`MKB_LOG_SRC_PEER_EDIT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_edit_b_code;
  assign log_a_hdr[`MKB_LOG_SRC_PEER_EDIT*`MKB_HDR_W+:`MKB_HDR_W] = log_edit_b_hdr;
  assign log_a_valid[`MKB_LOG_SRC_PEER_ORDER] = log_order_b_valid & ~log_order_b_local;
  assign log_a_code[`MKB_LOG_SRC_PEER_ORDER*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_order_b_code;
  assign log_a_hdr[`MKB_LOG_SRC_PEER_ORDER*`MKB_HDR_W+:`MKB_HDR_W] = log_order_b_hdr;
  assign log_a_valid[`MKB_LOG_SRC_PEER_TX] = log_tx_b_valid & ~log_tx_b_local;
  assign log_a_code[`MKB_LOG_SRC_PEER_TX*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_tx_b_code;
  assign log_a_hdr[`MKB_LOG_SRC_PEER_TX*`MKB_HDR_W+:`MKB_HDR_W] = log_tx_b_hdr;
  assign log_a_valid[`MKB_LOG_SRC_OWN_EDIT] = log_edit_a_valid & log_edit_a_local;
  assign log_a_code[`MKB_LOG_SRC_OWN_EDIT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_edit_a_code;
  assign log_a_hdr[`MKB_LOG_SRC_OWN_EDIT*`MKB_HDR_W+:`MKB_HDR_W] = log_edit_a_hdr;
  assign log_a_valid[`MKB_LOG_SRC_OWN_ORDER] = log_order_a_valid & log_order_a_local;
  assign log_a_code[`MKB_LOG_SRC_OWN_ORDER*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_order_a_code;
  assign log_a_hdr[`MKB_LOG_SRC_OWN_ORDER*`MKB_HDR_W+:`MKB_HDR_W] = log_order_a_hdr;
  assign log_a_valid[`MKB_LOG_SRC_OWN_TX] = log_tx_a_valid & log_tx_a_local;
  assign log_a_code[`MKB_LOG_SRC_OWN_TX*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_tx_a_code;
  assign log_a_hdr[`MKB_LOG_SRC_OWN_TX*`MKB_HDR_W+:`MKB_HDR_W] = log_tx_a_hdr;

  // Place the event and log sources of side B
  wire [`MKB_EVT_SRC*`MKB_EVT_N-1:0] evt_b;
  wire [`MKB_LOG_SRC-1:0] log_b_valid;
  wire [`MKB_LOG_SRC*`MKB_LOG_CODE_W-1:0] log_b_code;
  wire [`MKB_LOG_SRC*`MKB_HDR_W-1:0] log_b_hdr;

  assign evt_b[`MKB_EVT_SRC_RX*`MKB_EVT_N+:`MKB_EVT_N] = evt_rx_b;
  assign evt_b[`MKB_EVT_SRC_XLAT*`MKB_EVT_N+:`MKB_EVT_N] = evt_xlat_b;
  assign evt_b[`MKB_EVT_SRC_PBUF*`MKB_EVT_N+:`MKB_EVT_N] = evt_pbuf_b2a;
  assign evt_b[`MKB_EVT_SRC_SPLIT*`MKB_EVT_N+:`MKB_EVT_N] = evt_split_b2a;
  assign evt_b[`MKB_EVT_SRC_PEER_EDIT*`MKB_EVT_N+:`MKB_EVT_N] = evt_edit_a;
  assign evt_b[`MKB_EVT_SRC_PEER_ORDER*`MKB_EVT_N+:`MKB_EVT_N] = evt_order_a;
  assign evt_b[`MKB_EVT_SRC_PEER_TX*`MKB_EVT_N+:`MKB_EVT_N] = evt_tx_a;
  assign evt_b[`MKB_EVT_SRC_TAG*`MKB_EVT_N+:`MKB_EVT_N] = evt_tag_a2b;
  assign evt_b[`MKB_EVT_SRC_CPLBUF*`MKB_EVT_N+:`MKB_EVT_N] = evt_cplbuf_a2b;
  assign evt_b[`MKB_EVT_SRC_OWN_EDIT*`MKB_EVT_N+:`MKB_EVT_N] = evt_edit_b_local;
  assign evt_b[`MKB_EVT_SRC_OWN_ORDER*`MKB_EVT_N+:`MKB_EVT_N] = evt_order_b_local;
  assign evt_b[`MKB_EVT_SRC_OWN_TX*`MKB_EVT_N+:`MKB_EVT_N] = evt_tx_b_local;

  assign log_b_valid[`MKB_LOG_SRC_RX+:2] = log_rx_b_valid;
  assign log_b_code[`MKB_LOG_SRC_RX*`MKB_LOG_CODE_W+:2*`MKB_LOG_CODE_W] = log_rx_b_code;
  assign log_b_hdr[`MKB_LOG_SRC_RX*`MKB_HDR_W+:2*`MKB_HDR_W] = log_rx_b_hdr;
  assign log_b_valid[`MKB_LOG_SRC_XLAT] = log_xlat_b_valid;
  assign log_b_code[`MKB_LOG_SRC_XLAT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_xlat_b_code;
  assign log_b_hdr[`MKB_LOG_SRC_XLAT*`MKB_HDR_W+:`MKB_HDR_W] = log_xlat_b_hdr;
  assign log_b_valid[`MKB_LOG_SRC_SPLIT] = log_split_b2a_valid;
  assign log_b_code[`MKB_LOG_SRC_SPLIT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_split_b2a_code;
  assign log_b_hdr[`MKB_LOG_SRC_SPLIT*`MKB_HDR_W+:`MKB_HDR_W] = log_split_b2a_hdr;
  assign log_b_valid[`MKB_LOG_SRC_TAG] = log_tag_a2b_valid;
  assign log_b_code[`MKB_LOG_SRC_TAG*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_tag_a2b_code;
  assign log_b_hdr[`MKB_LOG_SRC_TAG*`MKB_HDR_W+:`MKB_HDR_W] = log_tag_a2b_hdr;
  assign log_b_valid[`MKB_LOG_SRC_PEER_EDIT] = log_edit_a_valid & ~log_edit_a_local;
  assign log_b_code[`MKB_LOG_SRC_PEER_EDIT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_edit_a_code;
  assign log_b_hdr[`MKB_LOG_SRC_PEER_EDIT*`MKB_HDR_W+:`MKB_HDR_W] = log_edit_a_hdr;
  assign log_b_valid[`MKB_LOG_SRC_PEER_ORDER] = log_order_a_valid & ~log_order_a_local;
  assign log_b_code[`MKB_LOG_SRC_PEER_ORDER*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_order_a_code;
  assign log_b_hdr[`MKB_LOG_SRC_PEER_ORDER*`MKB_HDR_W+:`MKB_HDR_W] = log_order_a_hdr;
  assign log_b_valid[`MKB_LOG_SRC_PEER_TX] = log_tx_a_valid & ~log_tx_a_local;
  assign log_b_code[`MKB_LOG_SRC_PEER_TX*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_tx_a_code;
  assign log_b_hdr[`MKB_LOG_SRC_PEER_TX*`MKB_HDR_W+:`MKB_HDR_W] = log_tx_a_hdr;
  assign log_b_valid[`MKB_LOG_SRC_OWN_EDIT] = log_edit_b_valid & log_edit_b_local;
  assign log_b_code[`MKB_LOG_SRC_OWN_EDIT*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_edit_b_code;
  assign log_b_hdr[`MKB_LOG_SRC_OWN_EDIT*`MKB_HDR_W+:`MKB_HDR_W] = log_edit_b_hdr;
  assign log_b_valid[`MKB_LOG_SRC_OWN_ORDER] = log_order_b_valid & log_order_b_local;
  assign log_b_code[`MKB_LOG_SRC_OWN_ORDER*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_order_b_code;
  assign log_b_hdr[`MKB_LOG_SRC_OWN_ORDER*`MKB_HDR_W+:`MKB_HDR_W] = log_order_b_hdr;
  assign log_b_valid[`MKB_LOG_SRC_OWN_TX] = log_tx_b_valid & log_tx_b_local;
  assign log_b_code[`MKB_LOG_SRC_OWN_TX*`MKB_LOG_CODE_W+:`MKB_LOG_CODE_W] = log_tx_b_code;
  assign log_b_hdr[`MKB_LOG_SRC_OWN_TX*`MKB_HDR_W+:`MKB_HDR_W] = log_tx_b_hdr;

  // Configuration, registers and counters
  mkb_cfg u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_a_paddr(s_apb_a_paddr),
      .s_apb_a_psel(s_apb_a_psel),
      .s_apb_a_penable(s_apb_a_penable),
      .s_apb_a_pwrite(s_apb_a_pwrite),
      .s_apb_a_pwdata(s_apb_a_pwdata),
      .s_apb_a_pstrb(s_apb_a_pstrb),
      .s_apb_a_pprot(s_apb_a_pprot),
      .s_apb_a_pready(s_apb_a_pready),
      .s_apb_a_prdata(s_apb_a_prdata),
      .s_apb_a_pslverr(s_apb_a_pslverr),
      .s_apb_b_paddr(s_apb_b_paddr),
      .s_apb_b_psel(s_apb_b_psel),
      .s_apb_b_penable(s_apb_b_penable),
      .s_apb_b_pwrite(s_apb_b_pwrite),
      .s_apb_b_pwdata(s_apb_b_pwdata),
      .s_apb_b_pstrb(s_apb_b_pstrb),
      .s_apb_b_pprot(s_apb_b_pprot),
      .s_apb_b_pready(s_apb_b_pready),
      .s_apb_b_prdata(s_apb_b_prdata),
      .s_apb_b_pslverr(s_apb_b_pslverr),
      .s_reg_a_valid(reg_a_valid),
      .s_reg_a_ready(reg_a_ready),
      .s_reg_a_write(reg_a_write),
      .s_reg_a_space(reg_a_space),
      .s_reg_a_addr(reg_a_addr),
      .s_reg_a_be(reg_a_be),
      .s_reg_a_qw(reg_a_qw),
      .s_reg_a_wdata(reg_a_wdata),
      .s_reg_a_cfg_id(reg_a_cfg_id),
      .s_reg_a_rsp_valid(reg_a_rsp_valid),
      .s_reg_a_rsp_status(reg_a_rsp_status),
      .s_reg_a_rsp_data(reg_a_rsp_data),
      .m_tbl_a_valid(tbl_a_valid),
      .m_tbl_a_ready(tbl_a_ready),
      .m_tbl_a_write(tbl_a_write),
      .m_tbl_a_addr(tbl_a_addr),
      .m_tbl_a_wdata(tbl_a_wdata),
      .m_tbl_a_rvalid(tbl_a_rvalid),
      .m_tbl_a_rdata(tbl_a_rdata),
      .s_spl_a_valid(spl_a_valid),
      .s_spl_a_value(spl_a_value),
      .fcfg_a(fcfg_a),
      .down_a(down_a),
      .func_reset_a(func_reset_a),
      .usable_a(usable_a),
      .s_reg_b_valid(reg_b_valid),
      .s_reg_b_ready(reg_b_ready),
      .s_reg_b_write(reg_b_write),
      .s_reg_b_space(reg_b_space),
      .s_reg_b_addr(reg_b_addr),
      .s_reg_b_be(reg_b_be),
      .s_reg_b_qw(reg_b_qw),
      .s_reg_b_wdata(reg_b_wdata),
      .s_reg_b_cfg_id(reg_b_cfg_id),
      .s_reg_b_rsp_valid(reg_b_rsp_valid),
      .s_reg_b_rsp_status(reg_b_rsp_status),
      .s_reg_b_rsp_data(reg_b_rsp_data),
      .m_tbl_b_valid(tbl_b_valid),
      .m_tbl_b_ready(tbl_b_ready),
      .m_tbl_b_write(tbl_b_write),
      .m_tbl_b_addr(tbl_b_addr),
      .m_tbl_b_wdata(tbl_b_wdata),
      .m_tbl_b_rvalid(tbl_b_rvalid),
      .m_tbl_b_rdata(tbl_b_rdata),
      .s_spl_b_valid(spl_b_valid),
      .s_spl_b_value(spl_b_value),
      .fcfg_b(fcfg_b),
      .down_b(down_b),
      .func_reset_b(func_reset_b),
      .usable_b(usable_b),
      .s_evt_a(evt_a),
      .s_log_a_valid(log_a_valid),
      .s_log_a_code(log_a_code),
      .s_log_a_hdr(log_a_hdr),
      .s_old_write_a(old_write_a2b),
      .s_evt_b(evt_b),
      .s_log_b_valid(log_b_valid),
      .s_log_b_code(log_b_code),
      .s_log_b_hdr(log_b_hdr),
      .s_old_write_b(old_write_b2a),
      .timeout_ticks(timeout_ticks),
      .quarantine_us(quarantine_us),
      .cpl_mode(cpl_mode),
      .m_aer_a_valid(aer_a_valid),
      .m_aer_a_write(aer_a_write),
      .m_aer_a_addr(aer_a_addr),
      .m_aer_a_be(aer_a_be),
      .m_aer_a_wdata(aer_a_wdata),
      .s_aer_a_rdata(aer_a_rdata),
      .m_err_a_evt(err_a_evt),
      .m_err_a_reject(err_a_reject),
      .m_err_a_log_valid(err_a_log_valid),
      .m_err_a_log_code(err_a_log_code),
      .m_err_a_log_hdr(err_a_log_hdr),
      .m_err_a_log_last_code(err_a_log_last_code),
      .m_err_a_log_last_hdr(err_a_log_last_hdr),
      .m_err_a_log_old(err_a_log_old),
      .m_err_a_log_last_old(err_a_log_last_old),
      .s_err_a_status_cor(err_a_status_cor),
      .s_err_a_status_nonfatal(err_a_status_nonfatal),
      .s_err_a_status_fatal(err_a_status_fatal),
      .s_err_a_status_serr(err_a_status_serr),
      .m_aer_b_valid(aer_b_valid),
      .m_aer_b_write(aer_b_write),
      .m_aer_b_addr(aer_b_addr),
      .m_aer_b_be(aer_b_be),
      .m_aer_b_wdata(aer_b_wdata),
      .s_aer_b_rdata(aer_b_rdata),
      .m_err_b_evt(err_b_evt),
      .m_err_b_reject(err_b_reject),
      .m_err_b_log_valid(err_b_log_valid),
      .m_err_b_log_code(err_b_log_code),
      .m_err_b_log_hdr(err_b_log_hdr),
      .m_err_b_log_last_code(err_b_log_last_code),
      .m_err_b_log_last_hdr(err_b_log_last_hdr),
      .m_err_b_log_old(err_b_log_old),
      .m_err_b_log_last_old(err_b_log_last_old),
      .s_err_b_status_cor(err_b_status_cor),
      .s_err_b_status_nonfatal(err_b_status_nonfatal),
      .s_err_b_status_fatal(err_b_status_fatal),
      .s_err_b_status_serr(err_b_status_serr),
      .m_db_valid(db_valid),
      .m_db_write(db_write),
      .m_db_func(db_func),
      .m_db_addr(db_addr),
      .m_db_be(db_be),
      .m_db_qw(db_qw),
      .m_db_wdata(db_wdata),
      .s_db_rdata(db_a_rdata | db_b_rdata),
      .tag_busy_a2b(tag_busy_a2b),
      .tag_quarantined_a2b(tag_quarantined_a2b),
      .read_count_a2b(read_count_a2b),
      .pbuf_free_slots_a2b(pfree_a2b_slots),
      .pbuf_free_units_a2b(pfree_a2b_units),
      .tag_busy_b2a(tag_busy_b2a),
      .tag_quarantined_b2a(tag_quarantined_b2a),
      .read_count_b2a(read_count_b2a),
      .pbuf_free_slots_b2a(pfree_b2a_slots),
      .pbuf_free_units_b2a(pfree_b2a_units)
  );

  // Side A errors and containment
  mkb_err #(
      .SIDE(0)
  ) u_err_a (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up_a),
      .hot_reset(hot_reset_a),
      .fcfg(fcfg_a),
      .flush_busy(flush_busy_b2a),
      .func_reset(func_reset_a),
      .down(down_a),
      .usable(usable_a),
      .peer_event(peer_event_a),
      .error_event(error_event_a),
      .s_aer_valid(aer_a_valid),
      .s_aer_write(aer_a_write),
      .s_aer_addr(aer_a_addr),
      .s_aer_be(aer_a_be),
      .s_aer_wdata(aer_a_wdata),
      .m_aer_rdata(aer_a_rdata),
      .s_evt(err_a_evt),
      .s_reject(err_a_reject),
      .s_log_valid(err_a_log_valid),
      .s_log_code(err_a_log_code),
      .s_log_hdr(err_a_log_hdr),
      .s_log_last_code(err_a_log_last_code),
      .s_log_last_hdr(err_a_log_last_hdr),
      .s_log_old(err_a_log_old),
      .s_log_last_old(err_a_log_last_old),
      .m_status_cor(err_a_status_cor),
      .m_status_nonfatal(err_a_status_nonfatal),
      .m_status_fatal(err_a_status_fatal),
      .m_status_serr(err_a_status_serr),
      .m_msg_valid(msg_a_valid),
      .m_msg_ready(msg_a_ready),
      .m_msg_code(msg_a_code)
  );

  // Side A doorbells, scratchpads and MSI-X
  mkb_db #(
      .SIDE(0)
  ) u_db_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(flush_a),
      .fcfg(fcfg_a),
      .s_acc_valid(db_valid),
      .s_acc_write(db_write),
      .s_acc_func(db_func),
      .s_acc_addr(db_addr),
      .s_acc_be(db_be),
      .s_acc_qw(db_qw),
      .s_acc_wdata(db_wdata),
      .m_acc_rdata(db_a_rdata),
      .peer_posted_cnt(posted_cnt_b),
      .peer_event(peer_event_b),
      .error_event(error_event_a),
      .m_msi_valid(msi_a_valid),
      .m_msi_ready(msi_a_ready),
      .m_msi_addr(msi_a_addr),
      .m_msi_data(msi_a_data),
      .m_msi_fenced(msi_a_fenced),
      .m_msi_fence(msi_a_fence),
      .m_msi_vector(msi_a_vector),
      .s_msi_return_valid(msi_return_a_valid),
      .s_msi_return_vector(msi_return_a_vector),
      .s_msi_return_fenced(msi_return_a_fenced)
  );

  // Side B errors and containment
  mkb_err #(
      .SIDE(1)
  ) u_err_b (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up_b),
      .hot_reset(hot_reset_b),
      .fcfg(fcfg_b),
      .flush_busy(flush_busy_a2b),
      .func_reset(func_reset_b),
      .down(down_b),
      .usable(usable_b),
      .peer_event(peer_event_b),
      .error_event(error_event_b),
      .s_aer_valid(aer_b_valid),
      .s_aer_write(aer_b_write),
      .s_aer_addr(aer_b_addr),
      .s_aer_be(aer_b_be),
      .s_aer_wdata(aer_b_wdata),
      .m_aer_rdata(aer_b_rdata),
      .s_evt(err_b_evt),
      .s_reject(err_b_reject),
      .s_log_valid(err_b_log_valid),
      .s_log_code(err_b_log_code),
      .s_log_hdr(err_b_log_hdr),
      .s_log_last_code(err_b_log_last_code),
      .s_log_last_hdr(err_b_log_last_hdr),
      .s_log_old(err_b_log_old),
      .s_log_last_old(err_b_log_last_old),
      .m_status_cor(err_b_status_cor),
      .m_status_nonfatal(err_b_status_nonfatal),
      .m_status_fatal(err_b_status_fatal),
      .m_status_serr(err_b_status_serr),
      .m_msg_valid(msg_b_valid),
      .m_msg_ready(msg_b_ready),
      .m_msg_code(msg_b_code)
  );

  // Side B doorbells, scratchpads and MSI-X
  mkb_db #(
      .SIDE(1)
  ) u_db_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(flush_b),
      .fcfg(fcfg_b),
      .s_acc_valid(db_valid),
      .s_acc_write(db_write),
      .s_acc_func(db_func),
      .s_acc_addr(db_addr),
      .s_acc_be(db_be),
      .s_acc_qw(db_qw),
      .s_acc_wdata(db_wdata),
      .m_acc_rdata(db_b_rdata),
      .peer_posted_cnt(posted_cnt_a),
      .peer_event(peer_event_a),
      .error_event(error_event_b),
      .m_msi_valid(msi_b_valid),
      .m_msi_ready(msi_b_ready),
      .m_msi_addr(msi_b_addr),
      .m_msi_data(msi_b_data),
      .m_msi_fenced(msi_b_fenced),
      .m_msi_fence(msi_b_fence),
      .m_msi_vector(msi_b_vector),
      .s_msi_return_valid(msi_return_b_valid),
      .s_msi_return_vector(msi_return_b_vector),
      .s_msi_return_fenced(msi_return_b_fenced)
  );

endmodule
