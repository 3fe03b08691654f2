// Single-port RAM model for netlist simulation

`timescale 1ns / 10ps

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:255];
  integer row;

  // Write or read one row
  // An unknown control or address spoils every row and the output, as the macro gives no
  // guarantee then. A write leaves the output as it was.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      for (row = 0; row < 256; row = row + 1) begin
        mem[row] <= {256{1'bx}};
      end
      rd_out <= {256{1'bx}};
    end
  end

endmodule
