// Occupancy registers

`include "mkb_defs.vh"

module mkb_cfg_occ (
    input  wire                    clk,
    input  wire                    s_acc_valid,
    input  wire [             2:0] s_acc_addr,
    output reg  [            31:0] m_rd_data,
    output reg                     m_rd_error,
    input  wire [             8:0] tag_busy_a2b,
    input  wire [             8:0] tag_quarantined_a2b,
    input  wire [             5:0] read_count_a2b,
    input  wire [`MKB_PB_SLOT_W:0] pbuf_free_slots_a2b,
    input  wire [`MKB_PB_UNIT_W:0] pbuf_free_units_a2b,
    input  wire [             8:0] tag_busy_b2a,
    input  wire [             8:0] tag_quarantined_b2a,
    input  wire [             5:0] read_count_b2a,
    input  wire [`MKB_PB_SLOT_W:0] pbuf_free_slots_b2a,
    input  wire [`MKB_PB_UNIT_W:0] pbuf_free_units_b2a
);

  localparam [`MKB_PB_SLOT_W:0] PBUF_SLOTS = `MKB_PB_SLOTS;
  localparam [`MKB_PB_UNIT_W:0] PBUF_UNITS = `MKB_PB_UNITS;

  // Register the counts in use once, because they come from far units
  reg [8:0] tags_reg[0:1];
  reg [8:0] quarantined_reg[0:1];
  reg [5:0] reads_reg[0:1];
  reg [`MKB_PB_SLOT_W:0] slots_reg[0:1];
  reg [`MKB_PB_UNIT_W:0] units_reg[0:1];

  always @(posedge clk) begin
    tags_reg[0] <= tag_busy_a2b;
    tags_reg[1] <= tag_busy_b2a;
    quarantined_reg[0] <= tag_quarantined_a2b;
    quarantined_reg[1] <= tag_quarantined_b2a;
    reads_reg[0] <= read_count_a2b;
    reads_reg[1] <= read_count_b2a;
    slots_reg[0] <= PBUF_SLOTS - pbuf_free_slots_a2b;
    slots_reg[1] <= PBUF_SLOTS - pbuf_free_slots_b2a;
    units_reg[0] <= PBUF_UNITS - pbuf_free_units_a2b;
    units_reg[1] <= PBUF_UNITS - pbuf_free_units_b2a;
  end

  // Read data, three registers per direction
  wire direction = s_acc_addr[2];

  always @(posedge clk) begin
    if (s_acc_valid) begin
      m_rd_error <= 1'b0;
      case (s_acc_addr[1:0])
        2'd0: m_rd_data <= {7'd0, quarantined_reg[direction], 7'd0, tags_reg[direction]};
        2'd1: m_rd_data <= {9'd0, slots_reg[direction], 10'd0, reads_reg[direction]};
        2'd2: m_rd_data <= {21'd0, units_reg[direction]};
        default: begin
          m_rd_data  <= 32'd0;
          m_rd_error <= 1'b1;
        end
      endcase
    end
  end

endmodule
