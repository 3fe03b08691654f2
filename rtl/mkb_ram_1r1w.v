// Markab-NTB one-read one-write RAM wrapper

module mkb_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);

`ifndef SYNTHESIS

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Test-only error injection, driven from the testbench by hierarchical
  // assignment or through VPI. They are forceable because Verilator refuses a
  // VPI force on any other signal, and a cocotb write would otherwise be lost.
  // A request applies at the next clock edge and then clears itself. If that
  // edge writes inj_addr, the word is stored as wdata ^ inj_mask.
  reg inj_valid  /*verilator public_flat_rw*/  /*verilator forceable*/;
  reg [ADDR_W-1:0] inj_addr  /*verilator public_flat_rw*/  /*verilator forceable*/;
  reg [WIDTH-1:0] inj_mask  /*verilator public_flat_rw*/  /*verilator forceable*/;

  // Clear the injection request at time zero. The wrapper has no reset, and a
  // random start value would flip bits in a random word.
  initial inj_valid = 1'b0;

  wire inj_on_write = inj_valid && we && waddr == inj_addr;

  // Write port and injection
  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= inj_on_write ? wdata ^ inj_mask : wdata;
    end
    if (inj_valid) begin
      if (!inj_on_write) begin
        mem[inj_addr] <= mem[inj_addr] ^ inj_mask;
      end
      inj_valid <= 1'b0;
    end
  end

  // Read port returns the old word on a same-address write
  always @(posedge clk) begin
    if (re) begin
      rdata_reg <= mem[raddr];
    end
  end

  assign rdata = rdata_reg;

`else

  localparam TILES = WIDTH / 64;

  // Tile the width with macros. Their enables are active high.

  generate
    if (DEPTH == 128 && WIDTH % 64 == 0) begin : g_rf128
      genvar i;
      for (i = 0; i < TILES; i = i + 1) begin : g_tile
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr),
            .rdata_out(rdata[64*i+63:64*i]),
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr),
            .wdata_in(wdata[64*i+63:64*i]),
            .wmask_in({64{1'b1}})
        );
      end
    end else if (DEPTH <= 64) begin : g_rf64
      // Shallow queues take the 64-row macro, address and width padded
      localparam RF_TILES = (WIDTH + 63) / 64;
      localparam PAD_W = 64 * RF_TILES;
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] rdata_pad;
      wire [      5:0] raddr_pad;
      wire [      5:0] waddr_pad;
      genvar i;

      if (ADDR_W < 6) begin : g_addr_pad
        assign raddr_pad = {{(6 - ADDR_W) {1'b0}}, raddr};
        assign waddr_pad = {{(6 - ADDR_W) {1'b0}}, waddr};
      end else begin : g_addr_full
        assign raddr_pad = raddr;
        assign waddr_pad = waddr;
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign wdata_pad = wdata;
      end

      for (i = 0; i < RF_TILES; i = i + 1) begin : g_tile
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr_pad),
            .rdata_out(rdata_pad[64*i+63:64*i]),
            .wclk(clk),
            .wen_in(we),
            .waddr_in(waddr_pad),
            .wdata_in(wdata_pad[64*i+63:64*i]),
            .wmask_in({64{1'b1}})
        );
      end

      assign rdata = rdata_pad[WIDTH-1:0];
    end else if (DEPTH == 256) begin : g_rf256
      // Two banks of 128 rows, the width padded to whole tiles
      localparam RF_TILES = (WIDTH + 63) / 64;
      localparam PAD_W = 64 * RF_TILES;
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] rdata_low;
      wire [PAD_W-1:0] rdata_high;
      reg bank_reg;
      genvar i;

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign wdata_pad = wdata;
      end

      always @(posedge clk) begin
        if (re) bank_reg <= raddr[ADDR_W-1];
      end

      for (i = 0; i < RF_TILES; i = i + 1) begin : g_tile
        fakeregfile_128x64 u_low (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr[ADDR_W-2:0]),
            .rdata_out(rdata_low[64*i+63:64*i]),
            .wclk(clk),
            .wen_in(we && !waddr[ADDR_W-1]),
            .waddr_in(waddr[ADDR_W-2:0]),
            .wdata_in(wdata_pad[64*i+63:64*i]),
            .wmask_in({64{1'b1}})
        );
        fakeregfile_128x64 u_high (
            .rclk(clk),
            .ren_in(re),
            .raddr_in(raddr[ADDR_W-2:0]),
            .rdata_out(rdata_high[64*i+63:64*i]),
            .wclk(clk),
            .wen_in(we && waddr[ADDR_W-1]),
            .waddr_in(waddr[ADDR_W-2:0]),
            .wdata_in(wdata_pad[64*i+63:64*i]),
            .wmask_in({64{1'b1}})
        );
      end

      assign rdata = bank_reg ? rdata_high[WIDTH-1:0] : rdata_low[WIDTH-1:0];
    end else begin : g_unsupported
      // Stop elaboration on a size with no macro tiling
      mkb_ram_1r1w_unsupported_depth_or_width u_error ();
    end
  endgenerate

`endif

endmodule
