// Tracker context copy without its code words

module mkb_tag_ram_plain #(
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

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Read the old word on a same-address write, as the macro does
  always @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
    rdata_reg <= mem[raddr];
  end

  // Forward a write to the address being read
  reg             hit_reg;
  reg [WIDTH-1:0] hit_data_reg;

  always @(posedge clk) begin
    if (!rst_n) hit_reg <= 1'b0;
    else hit_reg <= we && waddr == raddr;
    hit_data_reg <= wdata;
  end

  wire [WIDTH-1:0] read_word = hit_reg ? hit_data_reg : rdata_reg;

  generate
    if (STAGED) begin : g_staged
      // Register the word one more cycle and forward a write in between
      reg  [$clog2(DEPTH)-1:0] raddr_reg;
      reg  [        WIDTH-1:0] stage_data_reg;
      wire                     late_hit = we && waddr == raddr_reg;

      always @(posedge clk) begin
        raddr_reg <= raddr;
        stage_data_reg <= late_hit ? wdata : read_word;
      end

      assign rdata = stage_data_reg;
    end else begin : g_direct
      assign rdata = read_word;
    end
  endgenerate

  assign rd_cor   = 1'b0;
  assign rd_uncor = 1'b0;

endmodule
