// Configuration and register file

`include "mkb_defs.vh"

module mkb_cfg (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    down_a,
    input  wire                                    func_reset_a,
    input  wire                                    usable_a,
    input  wire                                    down_b,
    input  wire                                    func_reset_b,
    input  wire                                    usable_b,
    input  wire [                            15:0] s_apb_a_paddr,
    input  wire                                    s_apb_a_psel,
    input  wire                                    s_apb_a_penable,
    input  wire                                    s_apb_a_pwrite,
    input  wire [                            31:0] s_apb_a_pwdata,
    input  wire [                             3:0] s_apb_a_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes carry no meaning for this register file
    input  wire [                             2:0] s_apb_a_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                    s_apb_a_pready,
    output wire [                            31:0] s_apb_a_prdata,
    output wire                                    s_apb_a_pslverr,
    input  wire [                            15:0] s_apb_b_paddr,
    input  wire                                    s_apb_b_psel,
    input  wire                                    s_apb_b_penable,
    input  wire                                    s_apb_b_pwrite,
    input  wire [                            31:0] s_apb_b_pwdata,
    input  wire [                             3:0] s_apb_b_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes carry no meaning for this register file
    input  wire [                             2:0] s_apb_b_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                    s_apb_b_pready,
    output wire [                            31:0] s_apb_b_prdata,
    output wire                                    s_apb_b_pslverr,
    input  wire                                    s_reg_a_valid,
    output wire                                    s_reg_a_ready,
    input  wire                                    s_reg_a_write,
    input  wire                                    s_reg_a_space,
    input  wire [             `MKB_REG_ADDR_W-1:0] s_reg_a_addr,
    input  wire [                             7:0] s_reg_a_be,
    input  wire                                    s_reg_a_qw,
    input  wire [                            63:0] s_reg_a_wdata,
    input  wire [                            12:0] s_reg_a_cfg_id,
    output wire                                    s_reg_a_rsp_valid,
    output wire [                  `MKB_RSP_W-1:0] s_reg_a_rsp_status,
    output wire [                            63:0] s_reg_a_rsp_data,
    output wire                                    m_tbl_a_valid,
    input  wire                                    m_tbl_a_ready,
    output wire                                    m_tbl_a_write,
    output wire [             `MKB_TBL_ADDR_W-1:0] m_tbl_a_addr,
    output wire [                            63:0] m_tbl_a_wdata,
    input  wire                                    m_tbl_a_rvalid,
    input  wire [                            63:0] m_tbl_a_rdata,
    input  wire                                    s_spl_a_valid,
    input  wire [                             9:0] s_spl_a_value,
    output wire [                 `MKB_FCFG_W-1:0] fcfg_a,
    input  wire                                    s_reg_b_valid,
    output wire                                    s_reg_b_ready,
    input  wire                                    s_reg_b_write,
    input  wire                                    s_reg_b_space,
    input  wire [             `MKB_REG_ADDR_W-1:0] s_reg_b_addr,
    input  wire [                             7:0] s_reg_b_be,
    input  wire                                    s_reg_b_qw,
    input  wire [                            63:0] s_reg_b_wdata,
    input  wire [                            12:0] s_reg_b_cfg_id,
    output wire                                    s_reg_b_rsp_valid,
    output wire [                  `MKB_RSP_W-1:0] s_reg_b_rsp_status,
    output wire [                            63:0] s_reg_b_rsp_data,
    output wire                                    m_tbl_b_valid,
    input  wire                                    m_tbl_b_ready,
    output wire                                    m_tbl_b_write,
    output wire [             `MKB_TBL_ADDR_W-1:0] m_tbl_b_addr,
    output wire [                            63:0] m_tbl_b_wdata,
    input  wire                                    m_tbl_b_rvalid,
    input  wire [                            63:0] m_tbl_b_rdata,
    input  wire                                    s_spl_b_valid,
    input  wire [                             9:0] s_spl_b_value,
    output wire [                 `MKB_FCFG_W-1:0] fcfg_b,
    input  wire [     `MKB_EVT_SRC*`MKB_EVT_N-1:0] s_evt_a,
    input  wire [                `MKB_LOG_SRC-1:0] s_log_a_valid,
    input  wire [`MKB_LOG_SRC*`MKB_LOG_CODE_W-1:0] s_log_a_code,
    input  wire [     `MKB_LOG_SRC*`MKB_HDR_W-1:0] s_log_a_hdr,
    input  wire                                    s_old_write_a,
    input  wire [     `MKB_EVT_SRC*`MKB_EVT_N-1:0] s_evt_b,
    input  wire [                `MKB_LOG_SRC-1:0] s_log_b_valid,
    input  wire [`MKB_LOG_SRC*`MKB_LOG_CODE_W-1:0] s_log_b_code,
    input  wire [     `MKB_LOG_SRC*`MKB_HDR_W-1:0] s_log_b_hdr,
    input  wire                                    s_old_write_b,
    output wire                                    m_aer_a_valid,
    output wire                                    m_aer_a_write,
    output wire [                             3:0] m_aer_a_addr,
    output wire [                             3:0] m_aer_a_be,
    output wire [                            31:0] m_aer_a_wdata,
    input  wire [                            31:0] s_aer_a_rdata,
    output wire [                  `MKB_EVT_N-1:0] m_err_a_evt,
    output wire [                  `MKB_REJ_N-1:0] m_err_a_reject,
    output wire                                    m_err_a_log_valid,
    output wire [             `MKB_LOG_CODE_W-1:0] m_err_a_log_code,
    output wire [                  `MKB_HDR_W-1:0] m_err_a_log_hdr,
    output wire                                    m_err_a_log_old,
    output wire [             `MKB_LOG_CODE_W-1:0] m_err_a_log_last_code,
    output wire [                  `MKB_HDR_W-1:0] m_err_a_log_last_hdr,
    output wire                                    m_err_a_log_last_old,
    input  wire                                    s_err_a_status_cor,
    input  wire                                    s_err_a_status_nonfatal,
    input  wire                                    s_err_a_status_fatal,
    input  wire                                    s_err_a_status_serr,
    output wire                                    m_aer_b_valid,
    output wire                                    m_aer_b_write,
    output wire [                             3:0] m_aer_b_addr,
    output wire [                             3:0] m_aer_b_be,
    output wire [                            31:0] m_aer_b_wdata,
    input  wire [                            31:0] s_aer_b_rdata,
    output wire [                  `MKB_EVT_N-1:0] m_err_b_evt,
    output wire [                  `MKB_REJ_N-1:0] m_err_b_reject,
    output wire                                    m_err_b_log_valid,
    output wire [             `MKB_LOG_CODE_W-1:0] m_err_b_log_code,
    output wire [                  `MKB_HDR_W-1:0] m_err_b_log_hdr,
    output wire                                    m_err_b_log_old,
    output wire [             `MKB_LOG_CODE_W-1:0] m_err_b_log_last_code,
    output wire [                  `MKB_HDR_W-1:0] m_err_b_log_last_hdr,
    output wire                                    m_err_b_log_last_old,
    input  wire                                    s_err_b_status_cor,
    input  wire                                    s_err_b_status_nonfatal,
    input  wire                                    s_err_b_status_fatal,
    input  wire                                    s_err_b_status_serr,
    output wire                                    m_db_valid,
    output wire                                    m_db_write,
    output wire                                    m_db_func,
    output wire [                            11:0] m_db_addr,
    output wire [                             7:0] m_db_be,
    output wire                                    m_db_qw,
    output wire [                            63:0] m_db_wdata,
    input  wire [                            63:0] s_db_rdata,
    input  wire [                             8:0] tag_busy_a2b,
    input  wire [                             8:0] tag_quarantined_a2b,
    input  wire [                             5:0] read_count_a2b,
    input  wire [                `MKB_PB_SLOT_W:0] pbuf_free_slots_a2b,
    input  wire [                `MKB_PB_UNIT_W:0] pbuf_free_units_a2b,
    input  wire [                             8:0] tag_busy_b2a,
    input  wire [                             8:0] tag_quarantined_b2a,
    input  wire [                             5:0] read_count_b2a,
    input  wire [                `MKB_PB_SLOT_W:0] pbuf_free_slots_b2a,
    input  wire [                `MKB_PB_UNIT_W:0] pbuf_free_units_b2a,
    output wire [                `MKB_STAMP_W-1:0] timeout_ticks,
    output wire [                            31:0] quarantine_us,
    output wire [                             1:0] cpl_mode
);

  // Access sources in round-robin order
  localparam [1:0] SOURCE_APB_A = 2'd0;
  localparam [1:0] SOURCE_APB_B = 2'd1;
  localparam [1:0] SOURCE_XLAT_A = 2'd2;
  localparam [1:0] SOURCE_XLAT_B = 2'd3;

  // Access targets
  localparam [2:0] TARGET_CFG = 3'd0;
  localparam [2:0] TARGET_BAR0 = 3'd1;
  localparam [2:0] TARGET_GLOB = 3'd2;
  localparam [2:0] TARGET_COUNT_A = 3'd3;
  localparam [2:0] TARGET_COUNT_B = 3'd4;
  localparam [2:0] TARGET_NONE = 3'd5;
  localparam [2:0] TARGET_OCC = 3'd6;

  // Decode an APB DW address into target, function and offset
  function [15:0] apb_decode;
    input [13:0] address;
    begin
      case (address[13:12])
        2'b01: apb_decode = {TARGET_BAR0, 1'b0, address[11:0]};
        2'b10: apb_decode = {TARGET_BAR0, 1'b1, address[11:0]};
        2'b11: apb_decode = {TARGET_NONE, 1'b0, 12'd0};
        default: begin
          if (address[11:8] != 4'd0) begin
            apb_decode = {TARGET_NONE, 1'b0, 12'd0};
          end else if (address[7:3] == 5'b01100) begin
            apb_decode = {TARGET_OCC, 1'b0, 9'd0, address[2:0]};
          end else if (address[7:6] == 2'b10) begin
            apb_decode = {TARGET_COUNT_A, 1'b0, 6'd0, address[5:0]};
          end else if (address[7:6] == 2'b11) begin
            apb_decode = {TARGET_COUNT_B, 1'b1, 6'd0, address[5:0]};
          end else begin
            apb_decode = {TARGET_GLOB, 1'b0, 5'd0, address[6:0]};
          end
        end
      endcase
    end
  endfunction

  // APB ports
  wire        apb_a_req_valid;
  wire        apb_a_req_write;
  wire [13:0] apb_a_req_addr;
  wire [ 3:0] apb_a_req_be;
  wire [31:0] apb_a_req_wdata;
  wire        apb_b_req_valid;
  wire        apb_b_req_write;
  wire [13:0] apb_b_req_addr;
  wire [ 3:0] apb_b_req_be;
  wire [31:0] apb_b_req_wdata;
  wire [ 3:0] grant;
  reg  [ 3:0] rsp_valid_reg;
  reg  [63:0] rsp_data_reg;
  reg         rsp_error_reg;

  mkb_cfg_apb u_apb_a (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_a_paddr),
      .s_apb_psel(s_apb_a_psel),
      .s_apb_penable(s_apb_a_penable),
      .s_apb_pwrite(s_apb_a_pwrite),
      .s_apb_pwdata(s_apb_a_pwdata),
      .s_apb_pstrb(s_apb_a_pstrb),
      .s_apb_pready(s_apb_a_pready),
      .s_apb_prdata(s_apb_a_prdata),
      .s_apb_pslverr(s_apb_a_pslverr),
      .m_req_valid(apb_a_req_valid),
      .m_req_ready(grant[SOURCE_APB_A]),
      .m_req_write(apb_a_req_write),
      .m_req_addr(apb_a_req_addr),
      .m_req_be(apb_a_req_be),
      .m_req_wdata(apb_a_req_wdata),
      .s_rsp_valid(rsp_valid_reg[SOURCE_APB_A]),
      .s_rsp_error(rsp_error_reg),
      .s_rsp_data(rsp_data_reg[31:0])
  );

  mkb_cfg_apb u_apb_b (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_b_paddr),
      .s_apb_psel(s_apb_b_psel),
      .s_apb_penable(s_apb_b_penable),
      .s_apb_pwrite(s_apb_b_pwrite),
      .s_apb_pwdata(s_apb_b_pwdata),
      .s_apb_pstrb(s_apb_b_pstrb),
      .s_apb_pready(s_apb_b_pready),
      .s_apb_prdata(s_apb_b_prdata),
      .s_apb_pslverr(s_apb_b_pslverr),
      .m_req_valid(apb_b_req_valid),
      .m_req_ready(grant[SOURCE_APB_B]),
      .m_req_write(apb_b_req_write),
      .m_req_addr(apb_b_req_addr),
      .m_req_be(apb_b_req_be),
      .m_req_wdata(apb_b_req_wdata),
      .s_rsp_valid(rsp_valid_reg[SOURCE_APB_B]),
      .s_rsp_error(rsp_error_reg),
      .s_rsp_data(rsp_data_reg[31:0])
  );

  // Take one access per xlat port into a holding register
  // The port ready comes from a register and waits on no input. The access
  // waits in the holding register for the arbiter, and the port opens again
  // with the response.
  reg  [1:0] outstanding_reg;
  reg  [1:0] outstanding_next;
  reg  [1:0] open_reg;
  reg        xlat_a_held_reg;
  reg        xlat_b_held_reg;
  wire       xlat_a_take = s_reg_a_valid && open_reg[0];
  wire       xlat_b_take = s_reg_b_valid && open_reg[1];

  always @(*) begin
    outstanding_next = outstanding_reg;
    if (xlat_a_take) begin
      outstanding_next[0] = 1'b1;
    end else if (rsp_valid_reg[SOURCE_XLAT_A]) begin
      outstanding_next[0] = 1'b0;
    end
    if (xlat_b_take) begin
      outstanding_next[1] = 1'b1;
    end else if (rsp_valid_reg[SOURCE_XLAT_B]) begin
      outstanding_next[1] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 2'b00;
      open_reg <= 2'b00;
      xlat_a_held_reg <= 1'b0;
      xlat_b_held_reg <= 1'b0;
    end else begin
      outstanding_reg <= outstanding_next;
      open_reg <= ~outstanding_next;
      xlat_a_held_reg <= xlat_a_take || (xlat_a_held_reg && !grant[SOURCE_XLAT_A]);
      xlat_b_held_reg <= xlat_b_take || (xlat_b_held_reg && !grant[SOURCE_XLAT_B]);
    end
  end

  assign s_reg_a_ready = open_reg[0];
  assign s_reg_b_ready = open_reg[1];

  // Capture the held accesses
  reg                       held_a_write_reg;
  reg                       held_a_space_reg;
  reg [`MKB_REG_ADDR_W-1:0] held_a_addr_reg;
  reg [                7:0] held_a_be_reg;
  reg                       held_a_qw_reg;
  reg [               63:0] held_a_wdata_reg;
  reg [               12:0] held_a_cfg_id_reg;
  reg                       held_b_write_reg;
  reg                       held_b_space_reg;
  reg [`MKB_REG_ADDR_W-1:0] held_b_addr_reg;
  reg [                7:0] held_b_be_reg;
  reg                       held_b_qw_reg;
  reg [               63:0] held_b_wdata_reg;
  reg [               12:0] held_b_cfg_id_reg;

  always @(posedge clk) begin
    if (xlat_a_take) begin
      held_a_write_reg <= s_reg_a_write;
      held_a_space_reg <= s_reg_a_space;
      held_a_addr_reg <= s_reg_a_addr;
      held_a_be_reg <= s_reg_a_be;
      held_a_qw_reg <= s_reg_a_qw;
      held_a_wdata_reg <= s_reg_a_wdata;
      held_a_cfg_id_reg <= s_reg_a_cfg_id;
    end
    if (xlat_b_take) begin
      held_b_write_reg <= s_reg_b_write;
      held_b_space_reg <= s_reg_b_space;
      held_b_addr_reg <= s_reg_b_addr;
      held_b_be_reg <= s_reg_b_be;
      held_b_qw_reg <= s_reg_b_qw;
      held_b_wdata_reg <= s_reg_b_wdata;
      held_b_cfg_id_reg <= s_reg_b_cfg_id;
    end
  end

  // Arbitration, held while a table access runs
  wire bar0_a_busy;
  wire bar0_b_busy;
  wire bar0_a_deferred;
  wire bar0_b_deferred;
  wire bar0_a_done;
  wire bar0_b_done;
  reg exec_valid_reg;
  reg [2:0] exec_target_reg;
  reg exec_func_reg;
  wire exec_deferred = exec_valid_reg && (exec_target_reg == TARGET_BAR0) &&
      (exec_func_reg ? bar0_b_deferred : bar0_a_deferred);
  wire arbiter_hold = !rst_n || exec_deferred || bar0_a_busy || bar0_b_busy;

  mkb_cfg_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_request({xlat_b_held_reg, xlat_a_held_reg, apb_b_req_valid, apb_a_req_valid}),
      .hold(arbiter_hold),
      .m_grant(grant)
  );

  // Normalize the granted access
  wire [15:0] apb_a_decoded = apb_decode(apb_a_req_addr);
  wire [15:0] apb_b_decoded = apb_decode(apb_b_req_addr);
  reg  [ 1:0] granted_source;
  reg         granted_write;
  reg  [ 2:0] granted_target;
  reg         granted_func;
  reg  [11:0] granted_addr;
  reg  [ 7:0] granted_be;
  reg         granted_qw;
  reg  [63:0] granted_wdata;
  reg  [12:0] granted_cfg_id;

  always @(*) begin
    granted_qw = 1'b0;
    granted_cfg_id = 13'd0;
    case (1'b1)
      grant[SOURCE_APB_B]: begin
        granted_source = SOURCE_APB_B;
        granted_write = apb_b_req_write;
        granted_target = apb_b_decoded[15:13];
        granted_func = apb_b_decoded[12];
        granted_addr = apb_b_decoded[11:0];
        granted_be = {4'd0, apb_b_req_be};
        granted_wdata = {32'd0, apb_b_req_wdata};
      end
      grant[SOURCE_XLAT_A]: begin
        granted_source = SOURCE_XLAT_A;
        granted_write = held_a_write_reg;
        granted_target = held_a_space_reg ? TARGET_CFG : TARGET_BAR0;
        granted_func = 1'b0;
        granted_addr = held_a_addr_reg;
        granted_be = held_a_be_reg;
        granted_qw = held_a_qw_reg;
        granted_wdata = held_a_wdata_reg;
        granted_cfg_id = held_a_cfg_id_reg;
      end
      grant[SOURCE_XLAT_B]: begin
        granted_source = SOURCE_XLAT_B;
        granted_write = held_b_write_reg;
        granted_target = held_b_space_reg ? TARGET_CFG : TARGET_BAR0;
        granted_func = 1'b1;
        granted_addr = held_b_addr_reg;
        granted_be = held_b_be_reg;
        granted_qw = held_b_qw_reg;
        granted_wdata = held_b_wdata_reg;
        granted_cfg_id = held_b_cfg_id_reg;
      end
      default: begin
        granted_source = SOURCE_APB_A;
        granted_write = apb_a_req_write;
        granted_target = apb_a_decoded[15:13];
        granted_func = apb_a_decoded[12];
        granted_addr = apb_a_decoded[11:0];
        granted_be = {4'd0, apb_a_req_be};
        granted_wdata = {32'd0, apb_a_req_wdata};
      end
    endcase
  end

  // AER capability at DW 040h to 04Ah, doorbell registers at DW 100h to 1BFh and 800h up
  wire granted_aer_range = (granted_addr[11:4] == 8'h04) && (granted_addr[3:0] <= 4'ha);
  wire granted_db_range = granted_addr[11] ||
      (granted_addr[11:8] == 4'h1 && granted_addr[7:6] != 2'b11);

  // Execution stage
  // The ranges and the forwarded valids are decoded here, so that the AER and
  // db ports are driven straight from registers.
  reg [1:0] exec_source_reg;
  reg exec_write_reg;
  reg [11:0] exec_addr_reg;
  reg [7:0] exec_be_reg;
  reg exec_qw_reg;
  reg [63:0] exec_wdata_reg;
  reg [12:0] exec_cfg_id_reg;
  reg exec_aer_range_reg;
  reg exec_db_range_reg;
  reg aer_a_valid_reg;
  reg aer_b_valid_reg;
  reg db_valid_reg;
  reg db_func_reg;
  wire granted_cfg = |grant && (granted_target == TARGET_CFG);
  wire granted_db = |grant && (granted_target == TARGET_BAR0) && granted_db_range;

  always @(posedge clk) begin
    if (!rst_n) begin
      exec_valid_reg <= 1'b0;
      aer_a_valid_reg <= 1'b0;
      aer_b_valid_reg <= 1'b0;
      db_valid_reg <= 1'b0;
    end else begin
      exec_valid_reg <= |grant;
      aer_a_valid_reg <= granted_cfg && !granted_func && granted_aer_range;
      aer_b_valid_reg <= granted_cfg && granted_func && granted_aer_range;
      db_valid_reg <= granted_db;
    end
    if (granted_db) begin
      db_func_reg <= granted_func;
    end
    exec_source_reg <= granted_source;
    exec_write_reg <= granted_write;
    exec_target_reg <= granted_target;
    exec_func_reg <= granted_func;
    exec_addr_reg <= granted_addr;
    exec_be_reg <= granted_be;
    exec_qw_reg <= granted_qw;
    exec_wdata_reg <= granted_wdata;
    exec_cfg_id_reg <= granted_cfg_id;
    exec_aer_range_reg <= granted_aer_range;
    exec_db_range_reg <= granted_db_range;
  end

  wire exec_cfg = exec_valid_reg && (exec_target_reg == TARGET_CFG);
  wire exec_bar0 = exec_valid_reg && (exec_target_reg == TARGET_BAR0);
  wire exec_cfg_a = exec_cfg && !exec_func_reg;
  wire exec_cfg_b = exec_cfg && exec_func_reg;
  wire exec_bar0_a = exec_bar0 && !exec_db_range_reg && !exec_func_reg;
  wire exec_bar0_b = exec_bar0 && !exec_db_range_reg && exec_func_reg;
  wire exec_glob = exec_valid_reg && (exec_target_reg == TARGET_GLOB);
  wire exec_count_a = exec_valid_reg && (exec_target_reg == TARGET_COUNT_A);
  wire exec_count_b = exec_valid_reg && (exec_target_reg == TARGET_COUNT_B);
  wire exec_occ = exec_valid_reg && (exec_target_reg == TARGET_OCC);

  // Forward AER accesses to the error unit of the function's side
  assign m_aer_a_valid = aer_a_valid_reg;
  assign m_aer_b_valid = aer_b_valid_reg;
  assign m_aer_a_write = exec_write_reg;
  assign m_aer_b_write = exec_write_reg;
  assign m_aer_a_addr = exec_addr_reg[3:0];
  assign m_aer_b_addr = exec_addr_reg[3:0];
  assign m_aer_a_be = exec_be_reg[3:0];
  assign m_aer_b_be = exec_be_reg[3:0];
  assign m_aer_a_wdata = exec_wdata_reg[31:0];
  assign m_aer_b_wdata = exec_wdata_reg[31:0];

  // Forward doorbell and MSI-X accesses to the shared db bus
  assign m_db_valid = db_valid_reg;
  assign m_db_write = exec_write_reg;
  assign m_db_func = db_func_reg;
  assign m_db_addr = exec_addr_reg;
  assign m_db_be = exec_be_reg;
  assign m_db_qw = exec_qw_reg;
  assign m_db_wdata = exec_wdata_reg;

  // Configuration-space part of the function vectors
  wire [`MKB_FCFG_W-1:0] func_a_fcfg;
  wire [`MKB_FCFG_W-1:0] func_b_fcfg;

  // APB register file
  wire [           31:0] glob_rd_data;
  wire                   glob_rd_error;
  wire [           31:0] vendor_device_a;
  wire [           31:0] subsystem_a;
  wire [           31:0] class_revision_a;
  wire [            5:0] bar1_size_a;
  wire [            5:0] bar2_size_a;
  wire [            5:0] bar4_size_a;
  wire [            9:0] link_status_a;
  wire [           31:0] vendor_device_b;
  wire [           31:0] subsystem_b;
  wire [           31:0] class_revision_b;
  wire [            5:0] bar1_size_b;
  wire [            5:0] bar2_size_b;
  wire [            5:0] bar4_size_b;
  wire [            9:0] link_status_b;

  mkb_cfg_glob u_glob (
      .clk(clk),
      .rst_n(rst_n),
      .s_acc_valid(exec_glob),
      .s_acc_write(exec_write_reg),
      .s_acc_addr(exec_addr_reg[6:0]),
      .s_acc_be(exec_be_reg[3:0]),
      .s_acc_wdata(exec_wdata_reg[31:0]),
      .m_rd_data(glob_rd_data),
      .m_rd_error(glob_rd_error),
      .vendor_device_a(vendor_device_a),
      .subsystem_a(subsystem_a),
      .class_revision_a(class_revision_a),
      .bar1_size_a(bar1_size_a),
      .bar2_size_a(bar2_size_a),
      .bar4_size_a(bar4_size_a),
      .link_status_a(link_status_a),
      .vendor_device_b(vendor_device_b),
      .subsystem_b(subsystem_b),
      .class_revision_b(class_revision_b),
      .bar1_size_b(bar1_size_b),
      .bar2_size_b(bar2_size_b),
      .bar4_size_b(bar4_size_b),
      .link_status_b(link_status_b),
      .timeout_ticks(timeout_ticks),
      .quarantine_us(quarantine_us),
      .cpl_mode(cpl_mode)
  );

  // Counters and error logs
  wire [               31:0] count_a_rd_data;
  wire                       count_a_rd_error;
  wire [     `MKB_EVT_N-1:0] evt_any_a;
  wire [     `MKB_REJ_N-1:0] reject_a;
  wire                       log_a_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_a_code;
  wire [     `MKB_HDR_W-1:0] log_a_hdr;
  wire [`MKB_LOG_CODE_W-1:0] log_a_last_code;
  wire [     `MKB_HDR_W-1:0] log_a_last_hdr;
  wire                       log_a_old;
  wire                       log_a_last_old;
  wire [               31:0] count_b_rd_data;
  wire                       count_b_rd_error;
  wire [     `MKB_EVT_N-1:0] evt_any_b;
  wire [     `MKB_REJ_N-1:0] reject_b;
  wire                       log_b_valid;
  wire [`MKB_LOG_CODE_W-1:0] log_b_code;
  wire [     `MKB_HDR_W-1:0] log_b_hdr;
  wire [`MKB_LOG_CODE_W-1:0] log_b_last_code;
  wire [     `MKB_HDR_W-1:0] log_b_last_hdr;
  wire                       log_b_old;
  wire                       log_b_last_old;
  wire                       exec_bit31 = exec_be_reg[3] && exec_wdata_reg[31];

  mkb_cfg_count u_count_a (
      .clk(clk),
      .rst_n(rst_n),
      .s_evt(s_evt_a),
      .s_old_write(s_old_write_a),
      .s_log_valid(s_log_a_valid),
      .s_log_code(s_log_a_code),
      .s_log_hdr(s_log_a_hdr),
      .s_acc_valid(exec_count_a),
      .s_acc_write(exec_write_reg),
      .s_acc_addr(exec_addr_reg[5:0]),
      .s_acc_bit31(exec_bit31),
      .m_rd_data(count_a_rd_data),
      .m_rd_error(count_a_rd_error),
      .m_evt_any(evt_any_a),
      .m_reject(reject_a),
      .m_log_valid(log_a_valid),
      .m_log_code(log_a_code),
      .m_log_hdr(log_a_hdr),
      .m_log_old(log_a_old),
      .m_log_last_code(log_a_last_code),
      .m_log_last_hdr(log_a_last_hdr),
      .m_log_last_old(log_a_last_old)
  );

  mkb_cfg_count u_count_b (
      .clk(clk),
      .rst_n(rst_n),
      .s_evt(s_evt_b),
      .s_old_write(s_old_write_b),
      .s_log_valid(s_log_b_valid),
      .s_log_code(s_log_b_code),
      .s_log_hdr(s_log_b_hdr),
      .s_acc_valid(exec_count_b),
      .s_acc_write(exec_write_reg),
      .s_acc_addr(exec_addr_reg[5:0]),
      .s_acc_bit31(exec_bit31),
      .m_rd_data(count_b_rd_data),
      .m_rd_error(count_b_rd_error),
      .m_evt_any(evt_any_b),
      .m_reject(reject_b),
      .m_log_valid(log_b_valid),
      .m_log_code(log_b_code),
      .m_log_hdr(log_b_hdr),
      .m_log_old(log_b_old),
      .m_log_last_code(log_b_last_code),
      .m_log_last_hdr(log_b_last_hdr),
      .m_log_last_old(log_b_last_old)
  );

  // Counter events and log entries for the error units
  assign m_err_a_evt = evt_any_a;
  assign m_err_a_reject = reject_a;
  assign m_err_a_log_valid = log_a_valid;
  assign m_err_a_log_code = log_a_code;
  assign m_err_a_log_hdr = log_a_hdr;
  assign m_err_a_log_last_code = log_a_last_code;
  assign m_err_a_log_last_hdr = log_a_last_hdr;
  assign m_err_a_log_old = log_a_old;
  assign m_err_a_log_last_old = log_a_last_old;
  assign m_err_b_evt = evt_any_b;
  assign m_err_b_reject = reject_b;
  assign m_err_b_log_valid = log_b_valid;
  assign m_err_b_log_code = log_b_code;
  assign m_err_b_log_hdr = log_b_hdr;
  assign m_err_b_log_last_code = log_b_last_code;
  assign m_err_b_log_last_hdr = log_b_last_hdr;
  assign m_err_b_log_old = log_b_old;
  assign m_err_b_log_last_old = log_b_last_old;

  // Occupancy
  wire [31:0] occ_rd_data;
  wire        occ_rd_error;

  mkb_cfg_occ u_occ (
      .clk(clk),
      .s_acc_valid(exec_occ),
      .s_acc_addr(exec_addr_reg[2:0]),
      .m_rd_data(occ_rd_data),
      .m_rd_error(occ_rd_error),
      .tag_busy_a2b(tag_busy_a2b),
      .tag_quarantined_a2b(tag_quarantined_a2b),
      .read_count_a2b(read_count_a2b),
      .pbuf_free_slots_a2b(pbuf_free_slots_a2b),
      .pbuf_free_units_a2b(pbuf_free_units_a2b),
      .tag_busy_b2a(tag_busy_b2a),
      .tag_quarantined_b2a(tag_quarantined_b2a),
      .read_count_b2a(read_count_b2a),
      .pbuf_free_slots_b2a(pbuf_free_slots_b2a),
      .pbuf_free_units_b2a(pbuf_free_units_b2a)
  );

  // Configuration spaces
  wire [31:0] func_a_rd_data;
  wire [31:0] func_b_rd_data;

  // Reset a function only once xlat has committed its old link's requests
  mkb_cfg_func u_func_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(func_reset_a),
      .s_acc_valid(exec_cfg_a),
      .s_acc_write(exec_write_reg),
      .s_acc_addr(exec_addr_reg),
      .s_acc_be(exec_be_reg[3:0]),
      .s_acc_wdata(exec_wdata_reg[31:0]),
      .s_acc_cfg_id(exec_cfg_id_reg),
      .m_rd_data(func_a_rd_data),
      .vendor_device(vendor_device_a),
      .subsystem(subsystem_a),
      .class_revision(class_revision_a),
      .bar1_size(bar1_size_a),
      .bar2_size(bar2_size_a),
      .bar4_size(bar4_size_a),
      .link_status(link_status_a),
      .s_evt_any(evt_any_a),
      .s_status_cor(s_err_a_status_cor),
      .s_status_nonfatal(s_err_a_status_nonfatal),
      .s_status_fatal(s_err_a_status_fatal),
      .s_status_serr(s_err_a_status_serr),
      .s_spl_valid(s_spl_a_valid),
      .s_spl_value(s_spl_a_value),
      .m_fcfg(func_a_fcfg)
  );

  mkb_cfg_func u_func_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(func_reset_b),
      .s_acc_valid(exec_cfg_b),
      .s_acc_write(exec_write_reg),
      .s_acc_addr(exec_addr_reg),
      .s_acc_be(exec_be_reg[3:0]),
      .s_acc_wdata(exec_wdata_reg[31:0]),
      .s_acc_cfg_id(exec_cfg_id_reg),
      .m_rd_data(func_b_rd_data),
      .vendor_device(vendor_device_b),
      .subsystem(subsystem_b),
      .class_revision(class_revision_b),
      .bar1_size(bar1_size_b),
      .bar2_size(bar2_size_b),
      .bar4_size(bar4_size_b),
      .link_status(link_status_b),
      .s_evt_any(evt_any_b),
      .s_status_cor(s_err_b_status_cor),
      .s_status_nonfatal(s_err_b_status_nonfatal),
      .s_status_fatal(s_err_b_status_fatal),
      .s_status_serr(s_err_b_status_serr),
      .s_spl_valid(s_spl_b_valid),
      .s_spl_value(s_spl_b_value),
      .m_fcfg(func_b_fcfg)
  );

  // BAR0 register spaces
  wire [           63:0] bar0_a_rd_data;
  wire [           63:0] bar0_b_rd_data;
  wire [`MKB_FCFG_W-1:0] bar0_a_fcfg;
  wire [`MKB_FCFG_W-1:0] bar0_b_fcfg;

  mkb_cfg_bar0 #(
      .SIDE(0)
  ) u_bar0_a (
      .clk(clk),
      .rst_n(rst_n),
      .down(func_reset_a),
      .peer_usable(usable_b),
      .peer_link_up(!down_b),
      .s_acc_valid(exec_bar0_a),
      .s_acc_write(exec_write_reg),
      .s_acc_addr(exec_addr_reg),
      .s_acc_be(exec_be_reg),
      .s_acc_source(exec_source_reg),
      .s_acc_qw(exec_qw_reg),
      .s_acc_wdata(exec_wdata_reg),
      .m_deferred(bar0_a_deferred),
      .m_busy(bar0_a_busy),
      .m_done(bar0_a_done),
      .m_rd_data(bar0_a_rd_data),
      .m_tbl_valid(m_tbl_a_valid),
      .m_tbl_ready(m_tbl_a_ready),
      .m_tbl_write(m_tbl_a_write),
      .m_tbl_addr(m_tbl_a_addr),
      .m_tbl_wdata(m_tbl_a_wdata),
      .m_tbl_rvalid(m_tbl_a_rvalid),
      .m_tbl_rdata(m_tbl_a_rdata),
      .m_fcfg(bar0_a_fcfg)
  );

  mkb_cfg_bar0 #(
      .SIDE(1)
  ) u_bar0_b (
      .clk(clk),
      .rst_n(rst_n),
      .down(func_reset_b),
      .peer_usable(usable_a),
      .peer_link_up(!down_a),
      .s_acc_valid(exec_bar0_b),
      .s_acc_write(exec_write_reg),
      .s_acc_addr(exec_addr_reg),
      .s_acc_be(exec_be_reg),
      .s_acc_source(exec_source_reg),
      .s_acc_qw(exec_qw_reg),
      .s_acc_wdata(exec_wdata_reg),
      .m_deferred(bar0_b_deferred),
      .m_busy(bar0_b_busy),
      .m_done(bar0_b_done),
      .m_rd_data(bar0_b_rd_data),
      .m_tbl_valid(m_tbl_b_valid),
      .m_tbl_ready(m_tbl_b_ready),
      .m_tbl_write(m_tbl_b_write),
      .m_tbl_addr(m_tbl_b_addr),
      .m_tbl_wdata(m_tbl_b_wdata),
      .m_tbl_rvalid(m_tbl_b_rvalid),
      .m_tbl_rdata(m_tbl_b_rdata),
      .m_fcfg(bar0_b_fcfg)
  );

  // Remember where a table access goes
  reg [1:0] pending_source_reg;
  reg       pending_func_reg;

  always @(posedge clk) begin
    if (exec_deferred) begin
      pending_source_reg <= exec_source_reg;
      pending_func_reg   <= exec_func_reg;
    end
  end

  // Read data select stage
  reg        select_valid_reg;
  reg  [1:0] select_source_reg;
  reg  [2:0] select_target_reg;
  reg        select_func_reg;
  reg        select_aer_reg;
  reg        select_db_reg;
  wire       table_done = bar0_a_done || bar0_b_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 1'b0;
    end else begin
      select_valid_reg <= (exec_valid_reg && !exec_deferred) || table_done;
    end
    if (table_done) begin
      select_source_reg <= pending_source_reg;
      select_target_reg <= TARGET_BAR0;
      select_func_reg   <= pending_func_reg;
      select_aer_reg    <= 1'b0;
      select_db_reg     <= 1'b0;
    end else begin
      select_source_reg <= exec_source_reg;
      select_target_reg <= exec_target_reg;
      select_func_reg   <= exec_func_reg;
      select_aer_reg    <= exec_aer_range_reg;
      select_db_reg     <= exec_db_range_reg;
    end
  end

  // Response registers
  reg [63:0] select_data;
  reg        select_error;

  always @(*) begin
    select_error = 1'b0;
    case (select_target_reg)
      TARGET_CFG: begin
        if (select_aer_reg) begin
          select_data = {32'd0, select_func_reg ? s_aer_b_rdata : s_aer_a_rdata};
        end else begin
          select_data = {32'd0, select_func_reg ? func_b_rd_data : func_a_rd_data};
        end
      end
      TARGET_BAR0: begin
        if (select_db_reg) begin
          select_data = s_db_rdata;
        end else begin
          select_data = select_func_reg ? bar0_b_rd_data : bar0_a_rd_data;
        end
      end
      TARGET_GLOB: begin
        select_data  = {32'd0, glob_rd_data};
        select_error = glob_rd_error;
      end
      TARGET_COUNT_A: begin
        select_data  = {32'd0, count_a_rd_data};
        select_error = count_a_rd_error;
      end
      TARGET_COUNT_B: begin
        select_data  = {32'd0, count_b_rd_data};
        select_error = count_b_rd_error;
      end
      TARGET_OCC: begin
        select_data  = {32'd0, occ_rd_data};
        select_error = occ_rd_error;
      end
      default: begin
        select_data  = 64'd0;
        select_error = 1'b1;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 4'd0;
    end else begin
      rsp_valid_reg <= select_valid_reg ? (4'd1 << select_source_reg) : 4'd0;
    end
    rsp_data_reg  <= select_error ? 64'd0 : select_data;
    rsp_error_reg <= select_error;
  end

  assign s_reg_a_rsp_valid  = rsp_valid_reg[SOURCE_XLAT_A];
  assign s_reg_a_rsp_status = rsp_error_reg ? `MKB_RSP_UR : `MKB_RSP_OK;
  assign s_reg_a_rsp_data   = rsp_data_reg;
  assign s_reg_b_rsp_valid  = rsp_valid_reg[SOURCE_XLAT_B];
  assign s_reg_b_rsp_status = rsp_error_reg ? `MKB_RSP_UR : `MKB_RSP_OK;
  assign s_reg_b_rsp_data   = rsp_data_reg;

  // Function vectors
  reg [`MKB_FCFG_W-1:0] fcfg_a_reg;
  reg [`MKB_FCFG_W-1:0] fcfg_b_reg;

  // Device Control resets with RO, No Snoop and Extended Tag enabled and MRRS 512 bytes
  function [`MKB_FCFG_W-1:0] fcfg_reset_value;
    input [2:0] max_read_request;
    input [5:0] bar0_size;
    begin
      fcfg_reset_value = {`MKB_FCFG_W{1'b0}};
      fcfg_reset_value[`MKB_FC_MRRS] = max_read_request;
      fcfg_reset_value[`MKB_FC_RO_EN] = 1'b1;
      fcfg_reset_value[`MKB_FC_NS_EN] = 1'b1;
      fcfg_reset_value[`MKB_FC_EXT_TAG_EN] = 1'b1;
      fcfg_reset_value[`MKB_FC_SZ0] = bar0_size;
    end
  endfunction

  // Load the reset vector directly, because rst_n may be low for one cycle only
  localparam [`MKB_FCFG_W-1:0] FCFG_RESET = fcfg_reset_value(3'd2, 6'd14);

  always @(posedge clk) begin
    if (!rst_n) begin
      fcfg_a_reg <= FCFG_RESET;
      fcfg_b_reg <= FCFG_RESET;
    end else begin
      fcfg_a_reg <= func_a_fcfg | bar0_a_fcfg;
      fcfg_b_reg <= func_b_fcfg | bar0_b_fcfg;
    end
  end

  assign fcfg_a = fcfg_a_reg;
  assign fcfg_b = fcfg_b_reg;

endmodule
