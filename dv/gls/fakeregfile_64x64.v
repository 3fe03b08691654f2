// Register file model for netlist simulation

`timescale 1ns / 10ps

module fakeregfile_64x64 (
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  reg [63:0] mem[0:63];
  integer bit_index;

  // Write the masked bits
  // An unknown enable or address spoils every row, as the macro gives no guarantee then.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) mem[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end else if (wen_in !== 1'b0) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        mem[bit_index] <= 64'bx;
      end
    end
  end

  // Read the old word
  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= (^raddr_in === 1'bx) ? 64'bx : mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= 64'bx;
  end

endmodule
