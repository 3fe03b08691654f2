// Context copy against its plain model

module mkb_tag_ram_equiv #(
    parameter DEPTH  = 4,
    parameter WIDTH  = 66,
    parameter STAGED = 0
) (
    input wire                     clk,
    input wire                     we,
    input wire [$clog2(DEPTH)-1:0] waddr,
    input wire [        WIDTH-1:0] wdata,
    input wire [$clog2(DEPTH)-1:0] raddr
);

  localparam AW = $clog2(DEPTH);

  // Reset in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire             rst_n = started_reg;

  wire [WIDTH-1:0] coded_rdata;
  wire             coded_cor;
  wire             coded_uncor;
  wire [WIDTH-1:0] plain_rdata;
  wire             plain_cor;
  wire             plain_uncor;

  mkb_tag_ram #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .STAGED(STAGED)
  ) u_coded (
      .clk(clk),
      .rst_n(rst_n),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .raddr(raddr),
      .rdata(coded_rdata),
      .rd_cor(coded_cor),
      .rd_uncor(coded_uncor)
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
      .rdata(plain_rdata),
      .rd_cor(plain_cor),
      .rd_uncor(plain_uncor)
  );

  // Mark the words written since reset and follow the read pipeline
  reg [DEPTH-1:0] written_reg;
  reg [   AW-1:0] raddr_reg;
  reg             read_written_reg;
  reg             read_written_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= '0;
      read_written_reg <= 1'b0;
      read_written_late_reg <= 1'b0;
    end else begin
      if (we) written_reg[waddr] <= 1'b1;
      read_written_reg <= written_reg[raddr] || we && waddr == raddr;
      read_written_late_reg <= read_written_reg || we && waddr == raddr_reg;
    end
    raddr_reg <= raddr;
  end

  wire read_written = STAGED ? read_written_late_reg : read_written_reg;

  // A word written since reset reads back the same, without an error flag
  always @* begin
    if (rst_n && read_written) begin
      assert (coded_rdata == plain_rdata);
      assert (!coded_cor && !coded_uncor);
    end
  end

endmodule
