// Function configuration space

`include "mkb_defs.vh"

module mkb_cfg_func (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   down,
    input  wire                   s_acc_valid,
    input  wire                   s_acc_write,
    input  wire [           11:0] s_acc_addr,
    input  wire [            3:0] s_acc_be,
    input  wire [           31:0] s_acc_wdata,
    input  wire [           12:0] s_acc_cfg_id,
    output reg  [           31:0] m_rd_data,
    input  wire [           31:0] vendor_device,
    input  wire [           31:0] subsystem,
    input  wire [           31:0] class_revision,
    input  wire [            5:0] bar1_size,
    input  wire [            5:0] bar2_size,
    input  wire [            5:0] bar4_size,
    input  wire [            9:0] link_status,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the events behind Command and Device Status bits are read here
    input  wire [ `MKB_EVT_N-1:0] s_evt_any,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   s_status_cor,
    input  wire                   s_status_nonfatal,
    input  wire                   s_status_fatal,
    input  wire                   s_status_serr,
    input  wire                   s_spl_valid,
    input  wire [            9:0] s_spl_value,
    output wire [`MKB_FCFG_W-1:0] m_fcfg
);

  // Register DW addresses
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_COMMAND = 12'h001;
  localparam [11:0] REG_CLASS = 12'h002;
  localparam [11:0] REG_HEADER = 12'h003;
  localparam [11:0] REG_BAR0 = 12'h004;
  localparam [11:0] REG_BAR1 = 12'h005;
  localparam [11:0] REG_BAR2 = 12'h006;
  localparam [11:0] REG_BAR3 = 12'h007;
  localparam [11:0] REG_BAR4 = 12'h008;
  localparam [11:0] REG_BAR5 = 12'h009;
  localparam [11:0] REG_SUBSYS = 12'h00b;
  localparam [11:0] REG_CAP_PTR = 12'h00d;
  localparam [11:0] REG_INTERRUPT = 12'h00f;
  localparam [11:0] REG_PM_CAP = 12'h010;
  localparam [11:0] REG_PMCSR = 12'h011;
  localparam [11:0] REG_MSIX_CAP = 12'h014;
  localparam [11:0] REG_MSIX_TABLE = 12'h015;
  localparam [11:0] REG_MSIX_PBA = 12'h016;
  localparam [11:0] REG_PCIE_CAP = 12'h018;
  localparam [11:0] REG_DEV_CAP = 12'h019;
  localparam [11:0] REG_DEV_CTL = 12'h01a;
  localparam [11:0] REG_LINK_CAP = 12'h01b;
  localparam [11:0] REG_LINK_CTL = 12'h01c;
  localparam [11:0] REG_DEV_CAP2 = 12'h021;
  localparam [11:0] REG_DEV_CTL2 = 12'h022;
  localparam [11:0] REG_LINK_CAP2 = 12'h023;

  // Fixed capability words
  localparam [31:0] PM_CAP_WORD = 32'h0003_5001;
  localparam [31:0] MSIX_TABLE_WORD = 32'h0000_2000;
  localparam [31:0] MSIX_PBA_WORD = 32'h0000_3000;
  localparam [31:0] PCIE_CAP_WORD = 32'h0002_0010;
  localparam [31:0] DEV_CAP_WORD = 32'h0000_8022;
  localparam [31:0] LINK_CAP_WORD = 32'h0040_0085;
  localparam [31:0] DEV_CAP2_WORD = 32'h0003_0000;
  localparam [31:0] LINK_CAP2_WORD = 32'h0000_003e;

  // Writable bits and reset values
  localparam [15:0] COMMAND_MASK = 16'h0546;
  localparam [15:0] DEV_CTL_MASK = 16'h79ff;
  localparam [15:0] DEV_CTL_RESET = 16'h2910;
  localparam [15:0] LINK_CTL_MASK = 16'h00c8;
  localparam [15:0] DEV_CTL2_MASK = 16'h1300;

  localparam [5:0] BAR0_SIZE = 6'd14;

  wire        function_reset = !rst_n || down;
  wire        write = s_acc_valid && s_acc_write;
  wire [31:0] byte_mask = {{8{s_acc_be[3]}}, {8{s_acc_be[2]}}, {8{s_acc_be[1]}}, {8{s_acc_be[0]}}};
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the RW1C status bits are read
  wire [31:0] write_bits = s_acc_wdata & byte_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [15:0] command_reg;
  reg         sig_target_abort_reg;
  reg         sig_system_error_reg;
  reg         det_parity_error_reg;
  reg  [ 7:0] cache_line_reg;
  reg  [ 7:0] interrupt_line_reg;
  reg  [31:0] bar0_reg;
  reg  [31:0] bar1_reg;
  reg  [63:0] bar2_reg;
  reg  [63:0] bar4_reg;
  reg  [ 1:0] power_state_reg;
  reg         msix_mask_reg;
  reg         msix_enable_reg;
  reg  [15:0] dev_ctl_reg;
  reg  [ 3:0] dev_status_reg;
  reg  [15:0] link_ctl_reg;
  reg  [15:0] dev_ctl2_reg;
  reg  [ 9:0] power_limit_reg;
  reg  [ 7:0] bus_reg;
  reg  [ 4:0] device_reg;
  reg         bus_valid_reg;

  // Merge written bytes
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function [15:0] merge_low;
    input [15:0] old_value;
    input [15:0] new_value;
    input [15:0] mask;
    begin
      merge_low = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Address bits at and above log2 size
  function [63:0] size_mask;
    input [5:0] size;
    integer mask_bit;
    begin
      size_mask = 64'd0;
      for (mask_bit = 0; mask_bit < 64; mask_bit = mask_bit + 1) begin
        size_mask[mask_bit] = (size != 6'd0) && (mask_bit[5:0] >= size);
      end
    end
  endfunction

  function [31:0] size_mask32;
    input [5:0] size;
    integer mask_bit;
    begin
      size_mask32 = 32'd0;
      for (mask_bit = 0; mask_bit < 32; mask_bit = mask_bit + 1) begin
        size_mask32[mask_bit] = (size != 6'd0) && (mask_bit[5:0] >= size);
      end
    end
  endfunction

  // BAR views
  wire [31:0] bar1_mask = size_mask32(bar1_size);
  wire [63:0] bar2_mask = size_mask(bar2_size);
  wire [63:0] bar4_mask = size_mask(bar4_size);
  wire [31:0] bar0_address = bar0_reg & 32'hffff_c000;
  wire [31:0] bar1_address = bar1_reg & bar1_mask;
  wire [63:0] bar2_address = bar2_reg & bar2_mask;
  wire [63:0] bar4_address = bar4_reg & bar4_mask;
  wire [31:0] bar1_read = (bar1_size == 6'd0) ? 32'd0 : (bar1_address | 32'h8);
  wire [31:0] bar2_read = (bar2_size == 6'd0) ? 32'd0 : (bar2_address[31:0] | 32'hc);
  wire [31:0] bar3_read = bar2_address[63:32];
  wire [31:0] bar4_read = (bar4_size == 6'd0) ? 32'd0 : (bar4_address[31:0] | 32'hc);
  wire [31:0] bar5_read = bar4_address[63:32];

  // Write strobes
  wire write_command = write && (s_acc_addr == REG_COMMAND);
  wire write_header = write && (s_acc_addr == REG_HEADER);
  wire write_interrupt = write && (s_acc_addr == REG_INTERRUPT);
  wire write_pmcsr = write && (s_acc_addr == REG_PMCSR);
  wire write_msix = write && (s_acc_addr == REG_MSIX_CAP);
  wire write_dev_ctl = write && (s_acc_addr == REG_DEV_CTL);
  wire write_link_ctl = write && (s_acc_addr == REG_LINK_CTL);
  wire write_dev_ctl2 = write && (s_acc_addr == REG_DEV_CTL2);

  // Header, BARs and capability controls
  always @(posedge clk) begin
    if (function_reset) begin
      command_reg <= 16'd0;
      sig_target_abort_reg <= 1'b0;
      sig_system_error_reg <= 1'b0;
      det_parity_error_reg <= 1'b0;
      cache_line_reg <= 8'd0;
      interrupt_line_reg <= 8'd0;
      bar0_reg <= 32'd0;
      bar1_reg <= 32'd0;
      bar2_reg <= 64'd0;
      bar4_reg <= 64'd0;
      power_state_reg <= 2'b00;
      msix_mask_reg <= 1'b0;
      msix_enable_reg <= 1'b0;
      dev_ctl_reg <= DEV_CTL_RESET;
      dev_status_reg <= 4'd0;
      link_ctl_reg <= 16'd0;
      dev_ctl2_reg <= 16'd0;
      power_limit_reg <= 10'd0;
      bus_reg <= 8'd0;
      device_reg <= 5'd0;
      bus_valid_reg <= 1'b0;
    end else begin
      if (write_command) begin
        command_reg <= merge_low(command_reg, s_acc_wdata[15:0], byte_mask[15:0] & COMMAND_MASK);
      end

      // Status error bits are RW1C, a new error wins over the clear
      sig_target_abort_reg <= (sig_target_abort_reg && !(write_command && write_bits[27])) ||
          s_evt_any[`MKB_EVT_CA] || s_evt_any[`MKB_EVT_BAR0_DROP];
      sig_system_error_reg <= (sig_system_error_reg && !(write_command && write_bits[30])) ||
          s_status_serr;
      det_parity_error_reg <= (det_parity_error_reg && !(write_command && write_bits[31])) ||
          s_evt_any[`MKB_EVT_RX_POISONED];

      if (write_header && s_acc_be[0]) begin
        cache_line_reg <= s_acc_wdata[7:0];
      end
      if (write_interrupt && s_acc_be[0]) begin
        interrupt_line_reg <= s_acc_wdata[7:0];
      end

      if (write && (s_acc_addr == REG_BAR0)) begin
        bar0_reg <= merge(bar0_reg, s_acc_wdata, byte_mask);
      end
      if (write && (s_acc_addr == REG_BAR1)) begin
        bar1_reg <= merge(bar1_reg, s_acc_wdata, byte_mask);
      end
      if (write && (s_acc_addr == REG_BAR2)) begin
        bar2_reg[31:0] <= merge(bar2_reg[31:0], s_acc_wdata, byte_mask);
      end
      if (write && (s_acc_addr == REG_BAR3)) begin
        bar2_reg[63:32] <= merge(bar2_reg[63:32], s_acc_wdata, byte_mask);
      end
      if (write && (s_acc_addr == REG_BAR4)) begin
        bar4_reg[31:0] <= merge(bar4_reg[31:0], s_acc_wdata, byte_mask);
      end
      if (write && (s_acc_addr == REG_BAR5)) begin
        bar4_reg[63:32] <= merge(bar4_reg[63:32], s_acc_wdata, byte_mask);
      end

      // D1 and D2 are not supported, so those writes leave the state alone
      if (write_pmcsr && s_acc_be[0] && (s_acc_wdata[1:0] == 2'b00 || s_acc_wdata[1:0] == 2'b11)) begin
        power_state_reg <= s_acc_wdata[1:0];
      end

      if (write_msix && s_acc_be[3]) begin
        msix_mask_reg   <= s_acc_wdata[30];
        msix_enable_reg <= s_acc_wdata[31];
      end

      if (write_dev_ctl) begin
        dev_ctl_reg <= merge_low(dev_ctl_reg, s_acc_wdata[15:0], byte_mask[15:0] & DEV_CTL_MASK);
      end
      dev_status_reg[0] <= (dev_status_reg[0] && !(write_dev_ctl && write_bits[16])) ||
          s_status_cor;
      dev_status_reg[1] <= (dev_status_reg[1] && !(write_dev_ctl && write_bits[17])) ||
          s_status_nonfatal;
      dev_status_reg[2] <= (dev_status_reg[2] && !(write_dev_ctl && write_bits[18])) ||
          s_status_fatal;
      dev_status_reg[3] <= (dev_status_reg[3] && !(write_dev_ctl && write_bits[19])) ||
          s_evt_any[`MKB_EVT_UR];

      if (write_link_ctl) begin
        link_ctl_reg <= merge_low(link_ctl_reg, s_acc_wdata[15:0], byte_mask[15:0] & LINK_CTL_MASK);
      end
      if (write_dev_ctl2) begin
        dev_ctl2_reg <= merge_low(dev_ctl2_reg, s_acc_wdata[15:0], byte_mask[15:0] & DEV_CTL2_MASK);
      end

      if (s_spl_valid) begin
        power_limit_reg <= s_spl_value;
      end

      // Every configuration write carries the bus and device number
      if (write) begin
        bus_reg <= s_acc_cfg_id[12:5];
        device_reg <= s_acc_cfg_id[4:0];
        bus_valid_reg <= 1'b1;
      end
    end
  end

  // Read data
  always @(posedge clk) begin
    case (s_acc_addr)
      REG_ID: m_rd_data <= vendor_device;
      REG_COMMAND:
      m_rd_data <= {
        det_parity_error_reg,
        sig_system_error_reg,
        2'b00,
        sig_target_abort_reg,
        6'b000000,
        1'b1,
        4'b0000,
        command_reg
      };
      REG_CLASS: m_rd_data <= class_revision;
      REG_HEADER: m_rd_data <= {24'd0, cache_line_reg};
      REG_BAR0: m_rd_data <= bar0_address;
      REG_BAR1: m_rd_data <= bar1_read;
      REG_BAR2: m_rd_data <= bar2_read;
      REG_BAR3: m_rd_data <= bar3_read;
      REG_BAR4: m_rd_data <= bar4_read;
      REG_BAR5: m_rd_data <= bar5_read;
      REG_SUBSYS: m_rd_data <= subsystem;
      REG_CAP_PTR: m_rd_data <= 32'h0000_0040;
      REG_INTERRUPT: m_rd_data <= {24'd0, interrupt_line_reg};
      REG_PM_CAP: m_rd_data <= PM_CAP_WORD;
      REG_PMCSR: m_rd_data <= {28'd0, 1'b1, 1'b0, power_state_reg};
      REG_MSIX_CAP: m_rd_data <= {msix_enable_reg, msix_mask_reg, 3'b000, 11'd31, 16'h6011};
      REG_MSIX_TABLE: m_rd_data <= MSIX_TABLE_WORD;
      REG_MSIX_PBA: m_rd_data <= MSIX_PBA_WORD;
      REG_PCIE_CAP: m_rd_data <= PCIE_CAP_WORD;
      REG_DEV_CAP: m_rd_data <= DEV_CAP_WORD | {4'd0, power_limit_reg, 18'd0};
      REG_DEV_CTL: m_rd_data <= {12'd0, dev_status_reg, dev_ctl_reg};
      REG_LINK_CAP: m_rd_data <= LINK_CAP_WORD;
      REG_LINK_CTL: m_rd_data <= {6'd0, link_status, link_ctl_reg};
      REG_DEV_CAP2: m_rd_data <= DEV_CAP2_WORD;
      REG_DEV_CTL2: m_rd_data <= {16'd0, dev_ctl2_reg};
      REG_LINK_CAP2: m_rd_data <= LINK_CAP2_WORD;
      default: m_rd_data <= 32'd0;
    endcase
  end

  // Configuration-space part of the function vector
  wire [2:0] max_payload = (dev_ctl_reg[7:5] > 3'b010) ? 3'b010 : dev_ctl_reg[7:5];

  assign m_fcfg[`MKB_FC_BUS] = bus_reg;
  assign m_fcfg[`MKB_FC_DEV] = device_reg;
  assign m_fcfg[`MKB_FC_BUS_VALID] = bus_valid_reg;
  assign m_fcfg[`MKB_FC_MSE] = command_reg[1];
  assign m_fcfg[`MKB_FC_BME] = command_reg[2];
  assign m_fcfg[`MKB_FC_MPS] = max_payload;
  assign m_fcfg[`MKB_FC_MRRS] = dev_ctl_reg[14:12];
  assign m_fcfg[`MKB_FC_RCB] = link_ctl_reg[3];
  assign m_fcfg[`MKB_FC_RO_EN] = dev_ctl_reg[4];
  assign m_fcfg[`MKB_FC_NS_EN] = dev_ctl_reg[11];
  assign m_fcfg[`MKB_FC_IDO_REQ_EN] = dev_ctl2_reg[8];
  assign m_fcfg[`MKB_FC_IDO_CPL_EN] = dev_ctl2_reg[9];
  assign m_fcfg[`MKB_FC_EXT_TAG_EN] = dev_ctl_reg[8];
  assign m_fcfg[`MKB_FC_TAG10_EN] = dev_ctl2_reg[12];
  assign m_fcfg[`MKB_FC_WIN1_EN] = 1'b0;
  assign m_fcfg[`MKB_FC_WIN2_EN] = 1'b0;
  assign m_fcfg[`MKB_FC_WIN4_EN] = 1'b0;
  assign m_fcfg[`MKB_FC_BAR0] = bar0_address;
  assign m_fcfg[`MKB_FC_BAR1] = bar1_address;
  assign m_fcfg[`MKB_FC_BAR2] = bar2_address;
  assign m_fcfg[`MKB_FC_BAR4] = bar4_address;
  assign m_fcfg[`MKB_FC_XLAT2] = 64'd0;
  assign m_fcfg[`MKB_FC_XLAT4] = 64'd0;
  assign m_fcfg[`MKB_FC_SZ0] = BAR0_SIZE;
  assign m_fcfg[`MKB_FC_SZ1] = bar1_size;
  assign m_fcfg[`MKB_FC_SZ2] = bar2_size;
  assign m_fcfg[`MKB_FC_SZ4] = bar4_size;
  assign m_fcfg[`MKB_FC_D3HOT] = (power_state_reg == 2'b11);
  assign m_fcfg[`MKB_FC_MSIX_EN] = msix_enable_reg;
  assign m_fcfg[`MKB_FC_MSIX_MASK] = msix_mask_reg;
  assign m_fcfg[`MKB_FC_SERR_EN] = command_reg[8];
  assign m_fcfg[`MKB_FC_COR_REP] = dev_ctl_reg[0];
  assign m_fcfg[`MKB_FC_NF_REP] = dev_ctl_reg[1];
  assign m_fcfg[`MKB_FC_FATAL_REP] = dev_ctl_reg[2];
  assign m_fcfg[`MKB_FC_UR_REP] = dev_ctl_reg[3];

endmodule
