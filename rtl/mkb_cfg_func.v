// Function configuration space

`include "mkb_defs.vh"

module mkb_cfg_func (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       down,
    input  wire                       s_acc_valid,
    input  wire                       s_acc_write,
    input  wire [               11:0] s_acc_addr,
    input  wire [                3:0] s_acc_be,
    input  wire [               31:0] s_acc_wdata,
    input  wire [               12:0] s_acc_cfg_id,
    output reg  [               31:0] m_rd_data,
    input  wire [               31:0] vendor_device,
    input  wire [               31:0] subsystem,
    input  wire [               31:0] class_revision,
    input  wire [                5:0] bar1_size,
    input  wire [                5:0] bar2_size,
    input  wire [                5:0] bar4_size,
    input  wire [                9:0] link_status,
    /* verilator lint_off UNUSEDSIGNAL */
    // Events without an AER or status bit are only counted
    input  wire [     `MKB_EVT_N-1:0] s_evt_any,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_log_valid,
    input  wire [`MKB_LOG_CODE_W-1:0] s_log_code,
    input  wire [     `MKB_HDR_W-1:0] s_log_hdr,
    input  wire [`MKB_LOG_CODE_W-1:0] s_log_last_code,
    input  wire [     `MKB_HDR_W-1:0] s_log_last_hdr,
    input  wire                       s_spl_valid,
    input  wire [                9:0] s_spl_value,
    output wire [    `MKB_FCFG_W-1:0] m_fcfg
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
  localparam [11:0] REG_AER_CAP = 12'h040;
  localparam [11:0] REG_UNCOR_STATUS = 12'h041;
  localparam [11:0] REG_UNCOR_MASK = 12'h042;
  localparam [11:0] REG_UNCOR_SEVERITY = 12'h043;
  localparam [11:0] REG_CORR_STATUS = 12'h044;
  localparam [11:0] REG_CORR_MASK = 12'h045;
  localparam [11:0] REG_AER_CTL = 12'h046;
  localparam [11:0] REG_HEADER_LOG0 = 12'h047;
  localparam [11:0] REG_HEADER_LOG1 = 12'h048;
  localparam [11:0] REG_HEADER_LOG2 = 12'h049;
  localparam [11:0] REG_HEADER_LOG3 = 12'h04a;

  // Fixed capability words
  localparam [31:0] PM_CAP_WORD = 32'h0003_5001;
  localparam [31:0] MSIX_TABLE_WORD = 32'h0000_2000;
  localparam [31:0] MSIX_PBA_WORD = 32'h0000_3000;
  localparam [31:0] PCIE_CAP_WORD = 32'h0002_0010;
  localparam [31:0] DEV_CAP_WORD = 32'h0000_8022;
  localparam [31:0] LINK_CAP_WORD = 32'h0040_0085;
  localparam [31:0] DEV_CAP2_WORD = 32'h0003_0000;
  localparam [31:0] LINK_CAP2_WORD = 32'h0000_003e;
  localparam [31:0] AER_CAP_WORD = 32'h0002_0001;

  // Writable bits and reset values
  localparam [15:0] COMMAND_MASK = 16'h0546;
  localparam [15:0] DEV_CTL_MASK = 16'h79ff;
  localparam [15:0] DEV_CTL_RESET = 16'h2910;
  localparam [15:0] LINK_CTL_MASK = 16'h00c8;
  localparam [15:0] DEV_CTL2_MASK = 16'h1300;
  localparam [31:0] UNCOR_IMPL = 32'h0057_d000;
  localparam [31:0] UNCOR_CONTROL_IMPL = 32'h0057_f030;
  localparam [31:0] UNCOR_MASK_RESET = 32'h0040_0000;
  localparam [31:0] UNCOR_SEVERITY_RESET = 32'h0046_2030;
  localparam [31:0] CORR_IMPL = 32'h0000_4000;
  localparam [31:0] CORR_CONTROL_IMPL = 32'h0000_6000;
  localparam [31:0] CORR_MASK_RESET = 32'h0000_6000;

  // Uncorrectable status bit positions
  localparam [4:0] UNC_POISONED = 5'd12;
  localparam [4:0] UNC_CPL_TIMEOUT = 5'd14;
  localparam [4:0] UNC_COMPLETER_ABORT = 5'd15;
  localparam [4:0] UNC_UNEXP_CPL = 5'd16;
  localparam [4:0] UNC_RX_OVERFLOW = 5'd17;
  localparam [4:0] UNC_MALFORMED = 5'd18;
  localparam [4:0] UNC_UNSUPPORTED = 5'd20;
  localparam [4:0] UNC_INTERNAL = 5'd22;
  localparam [4:0] COR_INTERNAL = 5'd14;

  localparam [5:0] BAR0_SIZE = 6'd14;

  wire         function_reset = !rst_n || down;
  wire         write = s_acc_valid && s_acc_write;
  wire [ 31:0] byte_mask = {{8{s_acc_be[3]}}, {8{s_acc_be[2]}}, {8{s_acc_be[1]}}, {8{s_acc_be[0]}}};
  wire [ 31:0] write_bits = s_acc_wdata & byte_mask;

  reg  [ 15:0] command_reg;
  reg          sig_target_abort_reg;
  reg          det_parity_error_reg;
  reg  [  7:0] cache_line_reg;
  reg  [  7:0] interrupt_line_reg;
  reg  [ 31:0] bar0_reg;
  reg  [ 31:0] bar1_reg;
  reg  [ 63:0] bar2_reg;
  reg  [ 63:0] bar4_reg;
  reg  [  1:0] power_state_reg;
  reg          msix_mask_reg;
  reg          msix_enable_reg;
  reg  [ 15:0] dev_ctl_reg;
  reg  [  3:0] dev_status_reg;
  reg  [ 15:0] link_ctl_reg;
  reg  [ 15:0] dev_ctl2_reg;
  reg  [  9:0] power_limit_reg;
  reg  [  7:0] bus_reg;
  reg  [  4:0] device_reg;
  reg          bus_valid_reg;
  reg  [ 31:0] uncor_status_reg;
  reg  [ 31:0] uncor_mask_reg;
  reg  [ 31:0] uncor_severity_reg;
  reg  [ 31:0] corr_status_reg;
  reg  [ 31:0] corr_mask_reg;
  reg  [  4:0] first_error_reg;
  reg  [127:0] header_log_reg;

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

  // Map a log code to its uncorrectable status bit
  function [5:0] log_bit;
    input [`MKB_LOG_CODE_W-1:0] code;
    begin
      case (code)
        `MKB_EVT_RX_MALFORMED: log_bit = {1'b1, UNC_MALFORMED};
        `MKB_EVT_RX_OVERFLOW: log_bit = {1'b1, UNC_RX_OVERFLOW};
        `MKB_EVT_HDR_PARITY: log_bit = {1'b1, UNC_INTERNAL};
        `MKB_EVT_UR: log_bit = {1'b1, UNC_UNSUPPORTED};
        `MKB_EVT_CA: log_bit = {1'b1, UNC_COMPLETER_ABORT};
        `MKB_EVT_ECC_UNCOR: log_bit = {1'b1, UNC_INTERNAL};
        `MKB_EVT_CPL_UNEXP: log_bit = {1'b1, UNC_UNEXP_CPL};
        `MKB_EVT_CPL_TIMEOUT: log_bit = {1'b1, UNC_CPL_TIMEOUT};
        `MKB_EVT_RX_POISONED: log_bit = {1'b1, UNC_POISONED};
        default: log_bit = 6'd0;
      endcase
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

  // Error events of this side
  reg  [31:0] uncor_set;
  reg  [31:0] corr_set;

  always @(*) begin
    uncor_set = 32'd0;
    uncor_set[UNC_MALFORMED] = s_evt_any[`MKB_EVT_RX_MALFORMED];
    uncor_set[UNC_RX_OVERFLOW] = s_evt_any[`MKB_EVT_RX_OVERFLOW];
    uncor_set[UNC_INTERNAL] = s_evt_any[`MKB_EVT_HDR_PARITY] || s_evt_any[`MKB_EVT_ECC_UNCOR];
    uncor_set[UNC_UNSUPPORTED] = s_evt_any[`MKB_EVT_UR];
    uncor_set[UNC_COMPLETER_ABORT] = s_evt_any[`MKB_EVT_CA];
    uncor_set[UNC_UNEXP_CPL] = s_evt_any[`MKB_EVT_CPL_UNEXP];
    uncor_set[UNC_CPL_TIMEOUT] = s_evt_any[`MKB_EVT_CPL_TIMEOUT];
    uncor_set[UNC_POISONED] = s_evt_any[`MKB_EVT_RX_POISONED];
    corr_set = 32'd0;
    corr_set[COR_INTERNAL] = s_evt_any[`MKB_EVT_ECC_COR];
  end

  wire fatal_seen = |(uncor_set & uncor_severity_reg);
  wire nonfatal_seen = |(uncor_set & ~uncor_severity_reg);

  // Write strobes
  wire write_command = write && (s_acc_addr == REG_COMMAND);
  wire write_header = write && (s_acc_addr == REG_HEADER);
  wire write_interrupt = write && (s_acc_addr == REG_INTERRUPT);
  wire write_pmcsr = write && (s_acc_addr == REG_PMCSR);
  wire write_msix = write && (s_acc_addr == REG_MSIX_CAP);
  wire write_dev_ctl = write && (s_acc_addr == REG_DEV_CTL);
  wire write_link_ctl = write && (s_acc_addr == REG_LINK_CTL);
  wire write_dev_ctl2 = write && (s_acc_addr == REG_DEV_CTL2);
  wire write_uncor_status = write && (s_acc_addr == REG_UNCOR_STATUS);
  wire write_uncor_mask = write && (s_acc_addr == REG_UNCOR_MASK);
  wire write_uncor_severity = write && (s_acc_addr == REG_UNCOR_SEVERITY);
  wire write_corr_status = write && (s_acc_addr == REG_CORR_STATUS);
  wire write_corr_mask = write && (s_acc_addr == REG_CORR_MASK);

  wire [31:0] uncor_clear = write_uncor_status ? (write_bits & UNCOR_IMPL) : 32'd0;
  wire [31:0] corr_clear = write_corr_status ? (write_bits & CORR_IMPL) : 32'd0;

  // Log entries of the previous cycle
  reg previous_valid_reg;
  reg [`MKB_LOG_CODE_W-1:0] previous_code_reg;
  reg [`MKB_LOG_CODE_W-1:0] previous_last_code_reg;
  reg [`MKB_HDR_W-1:0] previous_hdr_reg;
  reg [`MKB_HDR_W-1:0] previous_last_hdr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_valid_reg <= 1'b0;
    end else begin
      previous_valid_reg <= s_log_valid;
    end
    previous_code_reg <= s_log_code;
    previous_last_code_reg <= s_log_last_code;
    previous_hdr_reg <= s_log_hdr;
    previous_last_hdr_reg <= s_log_last_hdr;
  end

  // A status clear in this cycle frees the pointer before new errors are looked at
  wire [31:0] uncor_kept = uncor_status_reg & ~uncor_clear;
  wire first_error_free = !uncor_kept[first_error_reg];
  wire [31:0] uncor_new = uncor_set & ~uncor_kept & ~uncor_mask_reg;

  // Pick the lowest newly set bit
  reg [4:0] new_position;
  reg new_found;
  integer bit_index;

  always @(*) begin
    new_position = 5'd0;
    new_found = 1'b0;
    for (bit_index = 31; bit_index >= 0; bit_index = bit_index - 1) begin
      if (uncor_new[bit_index]) begin
        new_position = bit_index[4:0];
        new_found = 1'b1;
      end
    end
  end

  wire take_pointer = first_error_free && new_found;

  // Find a header for that bit in this cycle's logs, then in the previous cycle's
  wire [5:0] new_target = {1'b1, new_position};
  wire header_now = s_log_valid && (log_bit(s_log_code) == new_target);
  wire header_now_last = s_log_valid && (log_bit(s_log_last_code) == new_target);
  wire header_previous = previous_valid_reg && (log_bit(previous_code_reg) == new_target);
  wire header_previous_last = previous_valid_reg && (log_bit(previous_last_code_reg) == new_target);
  wire take_header = take_pointer &&
      (header_now || header_now_last || header_previous || header_previous_last);
  wire [`MKB_HDR_W-1:0] header_next = header_now ? s_log_hdr : header_now_last ? s_log_last_hdr :
      header_previous ? previous_hdr_reg : previous_last_hdr_reg;

  // Header, BARs and capability controls
  always @(posedge clk) begin
    if (function_reset) begin
      command_reg <= 16'd0;
      sig_target_abort_reg <= 1'b0;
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
          s_evt_any[`MKB_EVT_CA];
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
      dev_status_reg[0] <= (dev_status_reg[0] && !(write_dev_ctl && write_bits[16])) || (|corr_set);
      dev_status_reg[1] <= (dev_status_reg[1] && !(write_dev_ctl && write_bits[17])) ||
          nonfatal_seen;
      dev_status_reg[2] <= (dev_status_reg[2] && !(write_dev_ctl && write_bits[18])) || fatal_seen;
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

  // Sticky AER state, cleared by rst_n only
  always @(posedge clk) begin
    if (!rst_n) begin
      uncor_status_reg <= 32'd0;
      uncor_mask_reg <= UNCOR_MASK_RESET;
      uncor_severity_reg <= UNCOR_SEVERITY_RESET;
      corr_status_reg <= 32'd0;
      corr_mask_reg <= CORR_MASK_RESET;
      first_error_reg <= 5'd0;
      header_log_reg <= 128'd0;
    end else begin
      uncor_status_reg <= (uncor_status_reg & ~uncor_clear) | uncor_set;
      corr_status_reg  <= (corr_status_reg & ~corr_clear) | corr_set;
      if (write_uncor_mask) begin
        uncor_mask_reg <= merge(uncor_mask_reg, s_acc_wdata, byte_mask & UNCOR_CONTROL_IMPL);
      end
      if (write_uncor_severity) begin
        uncor_severity_reg <=
            merge(uncor_severity_reg, s_acc_wdata, byte_mask & UNCOR_CONTROL_IMPL);
      end
      if (write_corr_mask) begin
        corr_mask_reg <= merge(corr_mask_reg, s_acc_wdata, byte_mask & CORR_CONTROL_IMPL);
      end
      if (take_pointer) begin
        first_error_reg <= new_position;
      end
      if (take_header) begin
        header_log_reg <= header_next;
      end
    end
  end

  // Read data
  always @(posedge clk) begin
    case (s_acc_addr)
      REG_ID: m_rd_data <= vendor_device;
      REG_COMMAND:
      m_rd_data <= {
        det_parity_error_reg, 3'b000, sig_target_abort_reg, 6'b000000, 1'b1, 4'b0000, command_reg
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
      REG_AER_CAP: m_rd_data <= AER_CAP_WORD;
      REG_UNCOR_STATUS: m_rd_data <= uncor_status_reg;
      REG_UNCOR_MASK: m_rd_data <= uncor_mask_reg;
      REG_UNCOR_SEVERITY: m_rd_data <= uncor_severity_reg;
      REG_CORR_STATUS: m_rd_data <= corr_status_reg;
      REG_CORR_MASK: m_rd_data <= corr_mask_reg;
      REG_AER_CTL: m_rd_data <= {27'd0, first_error_reg};
      REG_HEADER_LOG0: m_rd_data <= header_log_reg[31:0];
      REG_HEADER_LOG1: m_rd_data <= header_log_reg[63:32];
      REG_HEADER_LOG2: m_rd_data <= header_log_reg[95:64];
      REG_HEADER_LOG3: m_rd_data <= header_log_reg[127:96];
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

endmodule
