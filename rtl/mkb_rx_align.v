// Receive payload realignment

`include "mkb_defs.vh"

module mkb_rx_align (
    input  wire                        clk,
    input  wire                        rst_n,
    // one write per beat from the parse stage
    input  wire                        load,
    input  wire [   `MKB_PB_DWP_W-1:0] load_ptr,
    input  wire [                 5:0] load_count,
    input  wire [                 5:0] load_split,
    input  wire [                 1:0] load_first_shift,
    input  wire                        load_second_four,
    input  wire [     `MKB_DATA_W-1:0] load_data,
    // end status, delayed to the cycle of the slot's last payload write
    input  wire [                 1:0] end_valid,
    input  wire [2*`MKB_PB_SLOT_W-1:0] end_slot,
    input  wire [    2*`MKB_END_W-1:0] end_status,
    output wire                        m_pw_valid,
    output wire [   `MKB_PB_DWP_W-1:0] m_pw_ptr,
    output wire [                 5:0] m_pw_count,
    output wire [     `MKB_DATA_W-1:0] m_pw_data,
    output wire [                 1:0] m_pe_valid,
    output wire [2*`MKB_PB_SLOT_W-1:0] m_pe_slot,
    output wire [    2*`MKB_END_W-1:0] m_pe_status
);

  localparam SECOND_DW = 13;
  localparam SHIFT1_DW = 16;
  localparam SHIFT2_DW = 28;

  // Pipe the controls through stages 2 to 5
  reg [3:0] valid_reg;
  reg [`MKB_PB_DWP_W-1:0] ptr_reg[0:3];
  reg [5:0] count_reg[0:3];
  reg [5:0] split_reg[0:3];
  reg [1:0] end_valid_reg[0:3];
  reg [2*`MKB_PB_SLOT_W-1:0] end_slot_reg[0:3];
  reg [2*`MKB_END_W-1:0] end_status_reg[0:3];

  // Hold the data stages
  reg [`MKB_DATA_W-1:0] first_reg[0:2];
  reg [32*SECOND_DW-1:0] second_reg;
  reg [32*SHIFT1_DW-1:0] shift1_reg;
  reg [32*SHIFT2_DW-1:0] shift2_reg;
  reg [`MKB_DATA_W-1:0] out_reg;

  integer s;
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 4'd0;
      for (s = 0; s < 4; s = s + 1) end_valid_reg[s] <= 2'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], load};
      end_valid_reg[0] <= end_valid;
      for (s = 1; s < 4; s = s + 1) end_valid_reg[s] <= end_valid_reg[s-1];
    end
  end

  always @(posedge clk) begin
    ptr_reg[0] <= load_ptr;
    count_reg[0] <= load_count;
    split_reg[0] <= load_split;
    end_slot_reg[0] <= end_slot;
    end_status_reg[0] <= end_status;
    for (t = 1; t < 4; t = t + 1) begin
      ptr_reg[t] <= ptr_reg[t-1];
      count_reg[t] <= count_reg[t-1];
      split_reg[t] <= split_reg[t-1];
      end_slot_reg[t] <= end_slot_reg[t-1];
      end_status_reg[t] <= end_status_reg[t-1];
    end
  end

  // Drop the header words of both segments
  reg [`MKB_DATA_W-1:0] first_next;
  always @* begin
    case (load_first_shift)
      2'd1: first_next = {96'd0, load_data[`MKB_DATA_W-1:96]};
      2'd2: first_next = {128'd0, load_data[`MKB_DATA_W-1:128]};
      default: first_next = load_data;
    endcase
  end

  wire [32*SECOND_DW-1:0] second_next = load_second_four ?
      {32'd0, load_data[`MKB_DATA_W-1:`MKB_HALF_W+128]} :
      load_data[`MKB_DATA_W-1:`MKB_HALF_W+96];

  // Shift the second segment by split bits 1:0
  wire [32*SHIFT1_DW-1:0] second_wide = {{(SHIFT1_DW - SECOND_DW) {32'd0}}, second_reg};
  reg [32*SHIFT1_DW-1:0] shift1_next;
  always @* begin
    case (split_reg[0][1:0])
      2'd1: shift1_next = second_wide << 32;
      2'd2: shift1_next = second_wide << 64;
      2'd3: shift1_next = second_wide << 96;
      default: shift1_next = second_wide;
    endcase
  end

  // Shift it by split bits 3:2
  wire [32*SHIFT2_DW-1:0] shift1_wide = {{(SHIFT2_DW - SHIFT1_DW) {32'd0}}, shift1_reg};
  reg  [32*SHIFT2_DW-1:0] shift2_next;
  always @* begin
    case (split_reg[1][3:2])
      2'd1: shift2_next = shift1_wide << 128;
      2'd2: shift2_next = shift1_wide << 256;
      2'd3: shift2_next = shift1_wide << 384;
      default: shift2_next = shift1_wide;
    endcase
  end

  // Shift it by split bit 4 and merge it behind the first segment
  wire [`MKB_DATA_W-1:0] shift2_wide = {{(32 - SHIFT2_DW) {32'd0}}, shift2_reg};
  wire [`MKB_DATA_W-1:0] second_final = split_reg[2][4] ? (shift2_wide << 512) : shift2_wide;
  reg [`MKB_DATA_W-1:0] out_next;
  integer d;
  always @* begin
    for (d = 0; d < 32; d = d + 1)
    out_next[32*d+:32] = (d < split_reg[2]) ? first_reg[2][32*d+:32] : second_final[32*d+:32];
  end

  always @(posedge clk) begin
    first_reg[0] <= first_next;
    first_reg[1] <= first_reg[0];
    first_reg[2] <= first_reg[1];
    second_reg <= second_next;
    shift1_reg <= shift1_next;
    shift2_reg <= shift2_next;
    out_reg <= out_next;
  end

  assign m_pw_valid = valid_reg[3] & rst_n;
  assign m_pw_ptr = ptr_reg[3];
  assign m_pw_count = count_reg[3];
  assign m_pw_data = out_reg;
  assign m_pe_valid = end_valid_reg[3] & {2{rst_n}};
  assign m_pe_slot = end_slot_reg[3];
  assign m_pe_status = end_status_reg[3];

endmodule
