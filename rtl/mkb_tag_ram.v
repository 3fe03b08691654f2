// Markab-NTB tracker context copy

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

  localparam WORDS = (WIDTH + 63) / 64;
  localparam PAD_W = 64 * WORDS;
  localparam CODE_W = WIDTH + 8 * WORDS;

  // Encode every 64-bit word, the last one padded with zeros
  wire [  PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
  wire [8*WORDS-1:0] wcheck;
  wire [ CODE_W-1:0] ram_rdata;
  genvar k;

  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_enc
      mkb_secded_enc u_enc (
          .data (wdata_pad[64*k+:64]),
          .check(wcheck[8*k+:8])
      );
    end
  endgenerate

  mkb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata({wcheck, wdata}),
      .re(1'b1),
      .raddr(raddr),
      .rdata(ram_rdata)
  );

  // Correct every word
  wire [PAD_W-1:0] rdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_rdata[WIDTH-1:0]};
  // The padding of the last word is never stored and reads back as zeros, so
  // its corrected bits are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] fixed_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORDS-1:0] word_cor;
  wire [WORDS-1:0] word_uncor;

  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_dec
      mkb_secded_dec u_dec (
          .data(rdata_pad[64*k+:64]),
          .check(ram_rdata[WIDTH+8*k+:8]),
          .data_out(fixed_pad[64*k+:64]),
          .single_err(word_cor[k]),
          .double_err(word_uncor[k])
      );
    end
  endgenerate

  // Forward a write to the address being read. The macro returns the old
  // word when both ports meet in one cycle.
  reg             hit_reg;
  reg [WIDTH-1:0] hit_data_reg;

  always @(posedge clk) begin
    if (!rst_n) hit_reg <= 1'b0;
    else hit_reg <= we && waddr == raddr;
    hit_data_reg <= wdata;
  end

  wire [WIDTH-1:0] read_word = hit_reg ? hit_data_reg : fixed_pad[WIDTH-1:0];
  wire read_cor = !hit_reg && |word_cor && !(|word_uncor);
  wire read_uncor = !hit_reg && |word_uncor;

  generate
    if (STAGED) begin : g_staged
      // Register the corrected word, so the reader sees it two cycles after
      // the read. A write in the cycle between is forwarded too, so the word
      // still stands as of the cycle before its use.
      reg  [$clog2(DEPTH)-1:0] raddr_reg;
      reg  [        WIDTH-1:0] stage_data_reg;
      reg                      stage_cor_reg;
      reg                      stage_uncor_reg;
      wire                     late_hit = we && waddr == raddr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_cor_reg   <= 1'b0;
          stage_uncor_reg <= 1'b0;
        end else begin
          stage_cor_reg   <= !late_hit && read_cor;
          stage_uncor_reg <= !late_hit && read_uncor;
        end
        raddr_reg <= raddr;
        stage_data_reg <= late_hit ? wdata : read_word;
      end

      assign rdata = stage_data_reg;
      assign rd_cor = stage_cor_reg;
      assign rd_uncor = stage_uncor_reg;
    end else begin : g_direct
      assign rdata = read_word;
      assign rd_cor = read_cor;
      assign rd_uncor = read_uncor;
    end
  endgenerate

endmodule
