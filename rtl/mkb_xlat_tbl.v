// Markab-NTB translation tables

`include "mkb_defs.vh"

module mkb_xlat_tbl (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_tbl_valid,
    output wire                       s_tbl_ready,
    input  wire                       s_tbl_write,
    input  wire [`MKB_TBL_ADDR_W-1:0] s_tbl_addr,
    input  wire [               63:0] s_tbl_wdata,
    output wire                       m_tbl_rvalid,
    output wire [               63:0] m_tbl_rdata,
    input  wire                       lut_read,
    input  wire [                7:0] lut_index,
    output wire [               63:0] lut_entry,
    output wire                       lut_yield,
    input  wire [               15:0] allow_rid,
    output wire [     `MKB_WIN_N-1:0] allow_hit
);

  localparam ALLOW_TOTAL = `MKB_ALLOW_N * `MKB_WIN_N;
  localparam ALLOW_IDX_W = 7;

  integer i;

  reg [ALLOW_TOTAL-1:0] allow_valid_reg;
  reg [15:0] allow_rid_reg[0:ALLOW_TOTAL-1];
  reg [255:0] lut_written_reg;
  reg lut_snap_reg;
  reg yield_reg;
  reg rd_pending_reg;
  reg rd_lut_reg;
  reg [63:0] rd_data_reg;

  // Decode the table address
  wire tbl_is_lut = ~s_tbl_addr[8];
  wire tbl_is_allow = s_tbl_addr[8] & ~s_tbl_addr[7] & (s_tbl_addr[6:5] != 2'd3);
  wire [ALLOW_IDX_W-1:0] tbl_allow_idx = s_tbl_addr[ALLOW_IDX_W-1:0];

  // Give the RAM to a lookup unless the table port has waited a cycle
  assign s_tbl_ready = rst_n & (~tbl_is_lut | ~lut_read);
  wire tbl_fire = s_tbl_valid & s_tbl_ready;
  wire tbl_ram = tbl_fire & tbl_is_lut;

  wire ram_ce = lut_read | tbl_ram;
  wire ram_we = ~lut_read & s_tbl_write;
  wire [7:0] ram_addr = lut_read ? lut_index : s_tbl_addr[7:0];
  wire [63:0] ram_rdata;

  mkb_ram_1rw #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_lut_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(s_tbl_wdata),
      .rdata(ram_rdata)
  );

  // Track written entries
  // The RAM has no reset, so an entry counts only once written since reset.
  // A read of an unwritten entry returns 0 and a lookup misses. A link down
  // keeps the entries, because the management core owns the tables.
  always @(posedge clk) begin
    if (!rst_n) begin
      lut_written_reg <= 256'd0;
    end else if (tbl_ram && s_tbl_write) begin
      lut_written_reg[s_tbl_addr[7:0]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ram_ce && !ram_we) begin
      lut_snap_reg <= lut_written_reg[ram_addr];
    end
  end

  assign lut_entry = {ram_rdata[63:1], ram_rdata[0] & lut_snap_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_reg <= 1'b0;
    end else begin
      yield_reg <= s_tbl_valid & tbl_is_lut & ~s_tbl_ready;
    end
  end

  assign lut_yield = yield_reg;

  // Update allow lists
  always @(posedge clk) begin
    if (!rst_n) begin
      allow_valid_reg <= {ALLOW_TOTAL{1'b0}};
      for (i = 0; i < ALLOW_TOTAL; i = i + 1) begin
        allow_rid_reg[i] <= 16'd0;
      end
    end else if (tbl_fire && s_tbl_write && tbl_is_allow) begin
      allow_valid_reg[tbl_allow_idx] <= s_tbl_wdata[31];
      allow_rid_reg[tbl_allow_idx]   <= s_tbl_wdata[15:0];
    end
  end

  // Answer table reads one cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= tbl_fire & ~s_tbl_write;
    end
  end

  always @(posedge clk) begin
    if (tbl_fire && !s_tbl_write) begin
      rd_lut_reg <= tbl_is_lut;
      if (tbl_is_allow) begin
        rd_data_reg <= {32'd0, allow_valid_reg[tbl_allow_idx], 15'd0, allow_rid_reg[tbl_allow_idx]};
      end else begin
        rd_data_reg <= 64'd0;
      end
    end
  end

  assign m_tbl_rvalid = rd_pending_reg;
  assign m_tbl_rdata  = rd_lut_reg ? (lut_snap_reg ? ram_rdata : 64'd0) : rd_data_reg;

  // Match every allow entry at once
  genvar w;
  genvar e;
  generate
    for (w = 0; w < `MKB_WIN_N; w = w + 1) begin : g_win
      wire [`MKB_ALLOW_N-1:0] entry_hit;
      for (e = 0; e < `MKB_ALLOW_N; e = e + 1) begin : g_entry
        assign entry_hit[e] = allow_valid_reg[w*`MKB_ALLOW_N+e] &
            (allow_rid_reg[w*`MKB_ALLOW_N+e] == allow_rid);
      end
      assign allow_hit[w] = |entry_hit;
    end
  endgenerate

endmodule
