// Receive request record FIFO

module mkb_rx_fifo #(
    parameter DEPTH = 6,
    parameter WIDTH = 8,
    parameter CNT_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [      1:0] wr_count,
    input  wire [WIDTH-1:0] wr_data0,
    input  wire [WIDTH-1:0] wr_data1,
    input  wire             rd_pop,
    output wire             rd_valid,
    output wire [WIDTH-1:0] rd_data,
    output wire [CNT_W-1:0] count
);

  reg [CNT_W-1:0] count_reg;
  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];

  wire [CNT_W-1:0] base = count_reg - {{(CNT_W - 1) {1'b0}}, rd_pop};

  // Count entries
  always @(posedge clk) begin
    if (!rst_n) count_reg <= {CNT_W{1'b0}};
    else count_reg <= base + {{(CNT_W - 2) {1'b0}}, wr_count};
  end

  // Shift toward the head, append behind the survivors
  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      wire keep = i < base;
      wire load0 = wr_count != 2'd0 && i == base;
      wire load1 = wr_count == 2'd2 && i == base + 1'b1;
      if (i < DEPTH - 1) begin : g_mid
        always @(posedge clk) begin
          if (keep) begin
            if (rd_pop) entry_reg[i] <= entry_reg[i+1];
          end else if (load0) entry_reg[i] <= wr_data0;
          else if (load1) entry_reg[i] <= wr_data1;
        end
      end else begin : g_last
        always @(posedge clk) begin
          if (!keep && load0) entry_reg[i] <= wr_data0;
          else if (!keep && load1) entry_reg[i] <= wr_data1;
        end
      end
    end
  endgenerate

  assign rd_valid = count_reg != {CNT_W{1'b0}};
  assign rd_data = entry_reg[0];
  assign count = count_reg;

endmodule
