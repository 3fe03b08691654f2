// Bridge-wide APB registers

`include "mkb_defs.vh"

module mkb_cfg_glob (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_acc_valid,
    input  wire                    s_acc_write,
    input  wire [             6:0] s_acc_addr,
    input  wire [             3:0] s_acc_be,
    input  wire [            31:0] s_acc_wdata,
    output reg  [            31:0] m_rd_data,
    output reg                     m_rd_error,
    output wire [            31:0] vendor_device_a,
    output wire [            31:0] subsystem_a,
    output wire [            31:0] class_revision_a,
    output wire [             5:0] bar1_size_a,
    output wire [             5:0] bar2_size_a,
    output wire [             5:0] bar4_size_a,
    output wire [             9:0] link_status_a,
    output wire [            31:0] vendor_device_b,
    output wire [            31:0] subsystem_b,
    output wire [            31:0] class_revision_b,
    output wire [             5:0] bar1_size_b,
    output wire [             5:0] bar2_size_b,
    output wire [             5:0] bar4_size_b,
    output wire [             9:0] link_status_b,
    output wire [`MKB_STAMP_W-1:0] timeout_ticks,
    output wire [            31:0] quarantine_us,
    output wire [             1:0] cpl_mode
);

  // Register DW addresses, side registers repeat every 0x10 DW
  localparam [6:0] ADDR_BRIDGE_ID = 7'h00;
  localparam [3:0] SIDE_VID_DID = 4'h4;
  localparam [3:0] SIDE_SUBSYS = 4'h5;
  localparam [3:0] SIDE_CLASS_REV = 4'h6;
  localparam [3:0] SIDE_BAR1_SIZE = 4'h7;
  localparam [3:0] SIDE_BAR2_SIZE = 4'h8;
  localparam [3:0] SIDE_BAR4_SIZE = 4'h9;
  localparam [3:0] SIDE_LINK_STATUS = 4'ha;
  localparam [6:0] ADDR_CPL_TIMEOUT = 7'h40;
  localparam [6:0] ADDR_QUARANTINE = 7'h41;
  localparam [6:0] ADDR_CPL_MODE = 7'h42;

  localparam [31:0] BRIDGE_ID = 32'h4d4b_4201;
  localparam [31:0] CPL_TIMEOUT_MIN = 32'd10;
  localparam [31:0] CPL_TIMEOUT_MAX = 32'd64000;
  localparam [15:0] CPL_TIMEOUT_RESET = 16'd50000;
  localparam [31:0] QUARANTINE_RESET = 32'd100000;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] be;
    integer byte_index;
    begin
      merge = old_value;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge[8*byte_index+:8] = be[byte_index] ? new_value[8*byte_index+:8] :
            old_value[8*byte_index+:8];
      end
    end
  endfunction

  // Legal sizes are 0 or a range, anything else goes to the nearest end
  function [5:0] clamp_size;
    input [7:0] value;
    input [5:0] low;
    input [5:0] high;
    begin
      if (value == 8'd0) begin
        clamp_size = 6'd0;
      end else if (value < {2'b00, low}) begin
        clamp_size = low;
      end else if (value > {2'b00, high}) begin
        clamp_size = high;
      end else begin
        clamp_size = value[5:0];
      end
    end
  endfunction

  wire write = s_acc_valid && s_acc_write;
  wire       side_range = (s_acc_addr[6:5] == 2'b00) && (s_acc_addr[3:0] >= SIDE_VID_DID) &&
      (s_acc_addr[3:0] <= SIDE_LINK_STATUS);
  wire side_b = s_acc_addr[4];
  wire [3:0] side_reg = s_acc_addr[3:0];

  reg [31:0] vendor_device_reg[0:1];
  reg [31:0] subsystem_reg[0:1];
  reg [31:0] class_revision_reg[0:1];
  reg [5:0] bar1_size_reg[0:1];
  reg [5:0] bar2_size_reg[0:1];
  reg [5:0] bar4_size_reg[0:1];
  reg [9:0] link_status_reg[0:1];
  reg [15:0] cpl_timeout_reg;
  reg [31:0] quarantine_reg;
  reg [1:0] cpl_mode_reg;

  wire [31:0] timeout_written = merge({16'd0, cpl_timeout_reg}, s_acc_wdata, s_acc_be);
  wire [9:0] link_written = {
    s_acc_be[1] ? s_acc_wdata[9:8] : link_status_reg[side_b][9:8],
    s_acc_be[0] ? s_acc_wdata[7:0] : link_status_reg[side_b][7:0]
  };
  integer side;

  // Register writes
  always @(posedge clk) begin
    if (!rst_n) begin
      for (side = 0; side < 2; side = side + 1) begin
        vendor_device_reg[side] <= 32'd0;
        subsystem_reg[side] <= 32'd0;
        class_revision_reg[side] <= 32'd0;
        bar1_size_reg[side] <= 6'd0;
        bar2_size_reg[side] <= 6'd0;
        bar4_size_reg[side] <= 6'd0;
        link_status_reg[side] <= 10'd0;
      end
      cpl_timeout_reg <= CPL_TIMEOUT_RESET;
      quarantine_reg <= QUARANTINE_RESET;
      cpl_mode_reg <= 2'd0;
    end else if (write) begin
      if (side_range) begin
        case (side_reg)
          SIDE_VID_DID:
          vendor_device_reg[side_b] <= merge(vendor_device_reg[side_b], s_acc_wdata, s_acc_be);
          SIDE_SUBSYS: subsystem_reg[side_b] <= merge(subsystem_reg[side_b], s_acc_wdata, s_acc_be);
          SIDE_CLASS_REV:
          class_revision_reg[side_b] <= merge(class_revision_reg[side_b], s_acc_wdata, s_acc_be);
          SIDE_BAR1_SIZE: begin
            if (s_acc_be[0]) begin
              bar1_size_reg[side_b] <= clamp_size(s_acc_wdata[7:0], 6'd20, 6'd31);
            end
          end
          SIDE_BAR2_SIZE: begin
            if (s_acc_be[0]) begin
              bar2_size_reg[side_b] <= clamp_size(s_acc_wdata[7:0], 6'd12, 6'd63);
            end
          end
          SIDE_BAR4_SIZE: begin
            if (s_acc_be[0]) begin
              bar4_size_reg[side_b] <= clamp_size(s_acc_wdata[7:0], 6'd12, 6'd63);
            end
          end
          default: link_status_reg[side_b] <= link_written;
        endcase
      end

      if (s_acc_addr == ADDR_CPL_TIMEOUT) begin
        if (timeout_written < CPL_TIMEOUT_MIN) begin
          cpl_timeout_reg <= CPL_TIMEOUT_MIN[15:0];
        end else if (timeout_written > CPL_TIMEOUT_MAX) begin
          cpl_timeout_reg <= CPL_TIMEOUT_MAX[15:0];
        end else begin
          cpl_timeout_reg <= timeout_written[15:0];
        end
      end
      if (s_acc_addr == ADDR_QUARANTINE) begin
        quarantine_reg <= merge(quarantine_reg, s_acc_wdata, s_acc_be);
      end
      if (s_acc_addr == ADDR_CPL_MODE && s_acc_be[0]) begin
        cpl_mode_reg <= s_acc_wdata[1:0];
      end
    end
  end

  // Read data
  always @(posedge clk) begin
    m_rd_error <= 1'b0;
    m_rd_data  <= 32'd0;
    if (side_range) begin
      case (side_reg)
        SIDE_VID_DID: m_rd_data <= vendor_device_reg[side_b];
        SIDE_SUBSYS: m_rd_data <= subsystem_reg[side_b];
        SIDE_CLASS_REV: m_rd_data <= class_revision_reg[side_b];
        SIDE_BAR1_SIZE: m_rd_data <= {26'd0, bar1_size_reg[side_b]};
        SIDE_BAR2_SIZE: m_rd_data <= {26'd0, bar2_size_reg[side_b]};
        SIDE_BAR4_SIZE: m_rd_data <= {26'd0, bar4_size_reg[side_b]};
        default: m_rd_data <= {22'd0, link_status_reg[side_b]};
      endcase
    end else begin
      case (s_acc_addr)
        ADDR_BRIDGE_ID: m_rd_data <= BRIDGE_ID;
        ADDR_CPL_TIMEOUT: m_rd_data <= {16'd0, cpl_timeout_reg};
        ADDR_QUARANTINE: m_rd_data <= quarantine_reg;
        ADDR_CPL_MODE: m_rd_data <= {30'd0, cpl_mode_reg};
        default: m_rd_error <= 1'b1;
      endcase
    end
  end

  assign vendor_device_a = vendor_device_reg[0];
  assign subsystem_a = subsystem_reg[0];
  assign class_revision_a = class_revision_reg[0];
  assign bar1_size_a = bar1_size_reg[0];
  assign bar2_size_a = bar2_size_reg[0];
  assign bar4_size_a = bar4_size_reg[0];
  assign link_status_a = link_status_reg[0];
  assign vendor_device_b = vendor_device_reg[1];
  assign subsystem_b = subsystem_reg[1];
  assign class_revision_b = class_revision_reg[1];
  assign bar1_size_b = bar1_size_reg[1];
  assign bar2_size_b = bar2_size_reg[1];
  assign bar4_size_b = bar4_size_reg[1];
  assign link_status_b = link_status_reg[1];

  // Timeout in ticks of 16 cycles, 25 ticks per microsecond
  localparam [`MKB_STAMP_W-1:0] TIMEOUT_TICKS_RESET = 21'd1250000;
  wire [`MKB_STAMP_W-1:0] timeout_scaled = {1'b0, cpl_timeout_reg, 4'd0} +
      {2'b00, cpl_timeout_reg, 3'd0} + {5'd0, cpl_timeout_reg};
  reg [`MKB_STAMP_W-1:0] timeout_ticks_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      timeout_ticks_reg <= TIMEOUT_TICKS_RESET;
    end else begin
      timeout_ticks_reg <= timeout_scaled;
    end
  end

  // Completion policy
  assign timeout_ticks = timeout_ticks_reg;
  assign quarantine_us = quarantine_reg;
  assign cpl_mode      = cpl_mode_reg;

endmodule
