// Tracker context copy replaced by its plain model

module mkb_tag_ram #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 16,
    parameter STAGED = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    output wire                     rd_cor,
    output wire                     rd_uncor
);

  mkb_tag_ram_plain #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .STAGED(STAGED)
  ) u_plain (
      .clk(clk),
      .rst_n(rst_n),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .raddr(raddr),
      .rdata(rdata),
      .rd_cor(rd_cor),
      .rd_uncor(rd_uncor)
  );

endmodule
