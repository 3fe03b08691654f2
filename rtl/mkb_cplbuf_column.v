// Markab-NTB completion buffer granule column

`include "mkb_defs.vh"

module mkb_cplbuf_column #(
    parameter COLUMN  = 0,
    parameter DEPTH   = 14,
    parameter HOLD_AT = 6
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 3:0] s_wr_valid,
    input  wire [    4*`MKB_TAG_W-1:0] s_wr_slot,
    input  wire [                 7:0] s_wr_granule,
    input  wire [   4*`MKB_HALF_W-1:0] s_wr_data,
    input  wire [                 3:0] s_wr_poison,
    input  wire                        rd_valid,
    input  wire [      `MKB_TAG_W-1:0] rd_row,
    output wire                        busy,
    output wire                        near_full,
    output wire                        m_rd_valid,
    output wire [     `MKB_HALF_W-1:0] m_rd_data,
    output wire                        m_rd_cor,
    output wire                        m_rd_uncor,
    output wire                        m_rd_poison,
    output wire [                 1:0] push_count,
    output wire                        queue_overflow,
    output wire [           DEPTH-1:0] queue_valid,
    output wire [DEPTH*`MKB_TAG_W-1:0] queue_row
);

  localparam TW = `MKB_TAG_W;
  localparam HW = `MKB_HALF_W;
  localparam ECC_W = HW + HW / 8;

  // Every half adds at most one granule to a column, because the two
  // granules a half can close are neighbours, and the column retires one per
  // cycle. A column therefore only grows while both halves of a beat land in
  // it, and the queue grows by at most one entry per cycle once it holds one.
  localparam CNT_W = $clog2(DEPTH + 2);
  localparam QENT_W = TW + 1 + HW;

  // Pick the writes that belong to this column, in lane order
  reg     [       3:0] mine;
  reg                  first_valid;
  reg                  second_valid;
  reg     [QENT_W-1:0] first_entry;
  reg     [QENT_W-1:0] second_entry;
  integer              k;

  always @(*) begin
    first_valid  = 1'b0;
    second_valid = 1'b0;
    first_entry  = {QENT_W{1'b0}};
    second_entry = {QENT_W{1'b0}};
    for (k = 0; k < 4; k = k + 1) begin
      mine[k] = s_wr_valid[k] && (s_wr_granule[2*k+:2] + s_wr_slot[TW*k+:2] == COLUMN[1:0]);
    end
    for (k = 3; k >= 0; k = k - 1) begin
      if (mine[k]) begin
        second_valid = first_valid;
        second_entry = first_entry;
        first_valid  = 1'b1;
        first_entry  = {s_wr_slot[TW*k+:TW], s_wr_poison[k], s_wr_data[HW*k+:HW]};
      end
    end
  end

  // Write queue
  // Entries are flat vectors, so synthesis builds flops rather than a memory.
  reg  [DEPTH*QENT_W-1:0] q_entry_reg;
  reg  [       CNT_W-1:0] q_count_reg;
  wire                    q_pop;
  wire [       CNT_W-1:0] q_kept;
  wire [             1:0] q_pushes;
  wire [       CNT_W-1:0] q_total;

  assign q_pop = q_count_reg != {CNT_W{1'b0}};
  assign q_kept = q_count_reg - {{(CNT_W - 1) {1'b0}}, q_pop};
  assign q_pushes = {1'b0, first_valid} + {1'b0, second_valid};
  assign q_total = q_kept + {{(CNT_W - 2) {1'b0}}, q_pushes};

  always @(posedge clk) begin
    if (!rst_n) begin
      q_count_reg <= {CNT_W{1'b0}};
    end else begin
      q_count_reg <= q_total > DEPTH ? DEPTH[CNT_W-1:0] : q_total;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (k < q_kept) begin
        if (q_pop && k < DEPTH - 1) begin
          q_entry_reg[QENT_W*k+:QENT_W] <= q_entry_reg[QENT_W*(k+1)+:QENT_W];
        end
      end else if (k[CNT_W-1:0] == q_kept && first_valid) begin
        q_entry_reg[QENT_W*k+:QENT_W] <= first_entry;
      end else if (k[CNT_W-1:0] == q_kept + 1'b1 && second_valid) begin
        q_entry_reg[QENT_W*k+:QENT_W] <= second_entry;
      end
    end
  end

  wire [   TW-1:0] head_row = q_entry_reg[HW+1+:TW];
  wire             head_poison = q_entry_reg[HW];
  wire [   HW-1:0] head_data = q_entry_reg[0+:HW];

  // Encode the head granule
  wire [ECC_W-1:0] ram_wdata;
  wire [ECC_W-1:0] ram_rdata;

  genvar w;
  generate
    for (w = 0; w < 8; w = w + 1) begin : g_enc
      mkb_secded_enc u_enc (
          .data (head_data[64*w+:64]),
          .check(ram_wdata[HW+8*w+:8])
      );
      assign ram_wdata[64*w+:64] = head_data[64*w+:64];
    end
  endgenerate

  // Granule RAM, writes first
  mkb_ram_1rw #(
      .DEPTH(`MKB_TAGS),
      .WIDTH(ECC_W)
  ) u_ram (
      .clk  (clk),
      .ce   (q_pop || rd_valid),
      .we   (q_pop),
      .addr (q_pop ? head_row : rd_row),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Poison of each stored granule
  reg [`MKB_TAGS-1:0] poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= {`MKB_TAGS{1'b0}};
    end else if (q_pop) begin
      poison_reg[head_row] <= head_poison;
    end
  end

  // Read response, one cycle after the read
  reg rd_valid_reg;
  reg rd_poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_valid && !q_pop;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_poison_reg <= poison_reg[rd_row];
    end
  end

  // Correct each word
  wire [7:0] single_err;
  wire [7:0] double_err;

  generate
    for (w = 0; w < 8; w = w + 1) begin : g_dec
      mkb_secded_dec u_dec (
          .data      (ram_rdata[64*w+:64]),
          .check     (ram_rdata[HW+8*w+:8]),
          .data_out  (m_rd_data[64*w+:64]),
          .single_err(single_err[w]),
          .double_err(double_err[w])
      );
    end
  endgenerate

  assign busy = q_pop;
  assign m_rd_valid = rd_valid_reg;
  assign m_rd_cor = |single_err;
  assign m_rd_uncor = |double_err;
  assign m_rd_poison = rd_poison_reg;
  assign push_count = q_pushes;
  assign near_full = q_total >= HOLD_AT;
  assign queue_overflow = q_total > DEPTH;

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_view
      assign queue_valid[e] = e < q_count_reg;
      assign queue_row[TW*e+:TW] = q_entry_reg[QENT_W*e+HW+1+:TW];
    end
  endgenerate

endmodule
