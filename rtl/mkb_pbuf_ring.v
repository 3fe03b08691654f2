// Markab-NTB posted payload ring

`include "mkb_defs.vh"

module mkb_pbuf_ring (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_pw_valid,
    input  wire [ `MKB_PB_DWP_W-1:0] s_pw_ptr,
    input  wire [               5:0] s_pw_count,
    input  wire [   `MKB_DATA_W-1:0] s_pw_data,
    output wire [ `MKB_PB_DWP_W+1:0] write_pos,
    output wire                      merge_valid,
    output wire [ `MKB_PB_DWP_W-1:0] merge_ptr,
    output wire [               5:0] merge_count,
    output wire                      queue_overflow,
    output wire                      ready,
    input  wire                      rd_accept,
    input  wire [`MKB_PB_LINE_W-1:0] rd_line,
    input  wire                      rd_bad,
    output wire                      m_rd_valid,
    output wire [   `MKB_DATA_W-1:0] m_rd_data,
    output wire [              15:0] m_rd_uncor,
    output wire                      m_rd_bad,
    output wire                      ecc_cor,
    output wire                      ecc_uncor
);

  localparam LINE_DW = 32;
  localparam WORDS = 16;
  localparam QUEUE_DEPTH = 3;

  // Write pipeline, first rotate stage (by eight DWs)
  reg                     a_valid_reg;
  reg [`MKB_PB_DWP_W-1:0] a_ptr_reg;
  reg [              5:0] a_count_reg;
  reg [  `MKB_DATA_W-1:0] a_data_reg;
  reg [  `MKB_DATA_W-1:0] a_data_next;

  always @(*) begin
    case (s_pw_ptr[4:3])
      2'd0: a_data_next = s_pw_data;
      2'd1: a_data_next = {s_pw_data[767:0], s_pw_data[1023:768]};
      2'd2: a_data_next = {s_pw_data[511:0], s_pw_data[1023:512]};
      default: a_data_next = {s_pw_data[255:0], s_pw_data[1023:256]};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_pw_valid;
    end
  end

  always @(posedge clk) begin
    if (s_pw_valid) begin
      a_ptr_reg   <= s_pw_ptr;
      a_count_reg <= s_pw_count;
      a_data_reg  <= a_data_next;
    end
  end

  // Second rotate stage (by two DWs)
  reg                     b_valid_reg;
  reg [`MKB_PB_DWP_W-1:0] b_ptr_reg;
  reg [              5:0] b_count_reg;
  reg [  `MKB_DATA_W-1:0] b_data_reg;
  reg [  `MKB_DATA_W-1:0] b_data_next;

  always @(*) begin
    case (a_ptr_reg[2:1])
      2'd0: b_data_next = a_data_reg;
      2'd1: b_data_next = {a_data_reg[959:0], a_data_reg[1023:960]};
      2'd2: b_data_next = {a_data_reg[895:0], a_data_reg[1023:896]};
      default: b_data_next = {a_data_reg[831:0], a_data_reg[1023:832]};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_ptr_reg   <= a_ptr_reg;
      b_count_reg <= a_count_reg;
      b_data_reg  <= b_data_next;
    end
  end

  // Merge stage: last rotate step and DW masks
  wire    [   `MKB_DATA_W-1:0] rotated;
  wire    [               4:0] offset;
  wire    [               6:0] end_dw;
  wire    [`MKB_PB_LINE_W-1:0] line;
  reg     [       LINE_DW-1:0] mask_low;
  integer                      p;

  assign rotated = b_ptr_reg[0] ? {b_data_reg[991:0], b_data_reg[1023:992]} : b_data_reg;
  assign offset = b_ptr_reg[4:0];
  assign end_dw = {2'b00, offset} + {1'b0, b_count_reg};
  assign line = b_ptr_reg[`MKB_PB_DWP_W-1:5];

  always @(*) begin
    for (p = 0; p < LINE_DW; p = p + 1) begin
      mask_low[p] = (p >= offset) && (p < end_dw);
    end
  end

  // Tail line register
  reg                       tail_valid_reg;
  reg                       tail_dirty_reg;
  reg  [`MKB_PB_LINE_W-1:0] tail_line_reg;
  reg  [   `MKB_DATA_W-1:0] tail_data_reg;
  reg  [ `MKB_PB_DWP_W+1:0] write_pos_reg;

  wire                      jump;
  wire                      span;
  reg  [   `MKB_DATA_W-1:0] merged;

  assign jump = !tail_valid_reg || (line != tail_line_reg);
  assign span = end_dw > LINE_DW;

  always @(*) begin
    for (p = 0; p < LINE_DW; p = p + 1) begin
      merged[32*p+:32] = mask_low[p] ? rotated[32*p+:32] : tail_data_reg[32*p+:32];
    end
  end

  // Lines leaving the tail: the old tail on a jump, the merged line on a span
  wire push_old;
  wire push_merged;

  assign push_old = b_valid_reg && jump && tail_valid_reg && tail_dirty_reg;
  assign push_merged = b_valid_reg && span;

  // Write position with two lap bits, so a slot start ahead of it compares as negative
  wire [`MKB_PB_DWP_W-1:0] skip;
  wire [`MKB_PB_DWP_W+1:0] write_pos_next;

  assign skip = b_ptr_reg - write_pos_reg[`MKB_PB_DWP_W-1:0];
  assign write_pos_next = write_pos_reg + {2'b00, skip} + {8'd0, b_count_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_reg <= 1'b0;
      tail_dirty_reg <= 1'b0;
      write_pos_reg  <= {(`MKB_PB_DWP_W + 2) {1'b0}};
    end else if (b_valid_reg) begin
      tail_valid_reg <= 1'b1;
      tail_dirty_reg <= 1'b1;
      write_pos_reg  <= write_pos_next;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      tail_line_reg <= span ? line + 1'b1 : line;
      tail_data_reg <= span ? rotated : merged;
    end
  end

  // Clear every line after reset, so a line that rx skips over still holds a
  // valid code word and a read of it raises no false ECC error.
  reg  [`MKB_PB_LINE_W:0] sweep_reg;
  wire                    sweeping = !sweep_reg[`MKB_PB_LINE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= {(`MKB_PB_LINE_W + 1) {1'b0}};
    end else if (sweeping) begin
      sweep_reg <= sweep_reg + 1'b1;
    end
  end

  // Queue of lines waiting for the RAM write port
  // Entries are flat vectors rather than an array, so synthesis builds flops, not a memory.
  reg     [QUEUE_DEPTH*`MKB_PB_LINE_W-1:0] queue_line_reg;
  reg     [   QUEUE_DEPTH*`MKB_DATA_W-1:0] queue_data_reg;
  reg     [                           1:0] queue_count_reg;
  wire                                     queue_pop;
  wire    [                           1:0] queue_kept;
  wire    [                           1:0] queue_pushes;
  integer                                  i;

  assign queue_pop = (queue_count_reg != 2'd0) && !sweeping;
  assign queue_kept = queue_count_reg - {1'b0, queue_pop};
  assign queue_pushes = {1'b0, push_old} + {1'b0, push_merged};
  assign queue_overflow = ({1'b0, queue_kept} + {1'b0, queue_pushes}) > QUEUE_DEPTH;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= 2'd0;
    end else begin
      queue_count_reg <= queue_kept + queue_pushes;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      if (i < queue_kept) begin
        if (queue_pop && i < QUEUE_DEPTH - 1) begin
          queue_line_reg[`MKB_PB_LINE_W*i+:`MKB_PB_LINE_W] <= queue_line_reg[`MKB_PB_LINE_W*(i+1)+:`MKB_PB_LINE_W];
          queue_data_reg[`MKB_DATA_W*i+:`MKB_DATA_W] <= queue_data_reg[`MKB_DATA_W*(i+1)+:`MKB_DATA_W];
        end
      end else if (i == {30'd0, queue_kept} && push_old) begin
        queue_line_reg[`MKB_PB_LINE_W*i+:`MKB_PB_LINE_W] <= tail_line_reg;
        queue_data_reg[`MKB_DATA_W*i+:`MKB_DATA_W] <= tail_data_reg;
      end else if (i == {30'd0, queue_kept} + {31'd0, push_old} && push_merged) begin
        queue_line_reg[`MKB_PB_LINE_W*i+:`MKB_PB_LINE_W] <= line;
        queue_data_reg[`MKB_DATA_W*i+:`MKB_DATA_W] <= merged;
      end
    end
  end

  // Encode the head line
  wire [`MKB_PB_ECC_W-1:0] ram_wdata;
  wire [`MKB_PB_ECC_W-1:0] ram_rdata;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_enc
      wire [7:0] check;
      mkb_secded_enc u_enc (
          .data (queue_data_reg[64*w+63:64*w]),
          .check(check)
      );
      assign ram_wdata[72*w+71:72*w] = {check, queue_data_reg[64*w+63:64*w]};
    end
  endgenerate

  mkb_ram_1r1w #(
      .DEPTH(`MKB_PB_LINES),
      .WIDTH(`MKB_PB_ECC_W)
  ) u_ram (
      .clk  (clk),
      .we   (queue_pop || sweeping),
      .waddr(sweeping ? sweep_reg[`MKB_PB_LINE_W-1:0] : queue_line_reg[`MKB_PB_LINE_W-1:0]),
      .wdata(sweeping ? {`MKB_PB_ECC_W{1'b0}} : ram_wdata),
      .re   (rd_accept),
      .raddr(rd_line),
      .rdata(ram_rdata)
  );

  // Read bypass from the tail and the queue, newest first
  reg                   bypass_hit;
  reg [`MKB_DATA_W-1:0] bypass_data;

  always @(*) begin
    bypass_hit  = 1'b0;
    bypass_data = tail_data_reg;
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      if (i < queue_count_reg && queue_line_reg[`MKB_PB_LINE_W*i+:`MKB_PB_LINE_W] == rd_line) begin
        bypass_hit  = 1'b1;
        bypass_data = queue_data_reg[`MKB_DATA_W*i+:`MKB_DATA_W];
      end
    end
    if (tail_valid_reg && tail_line_reg == rd_line) begin
      bypass_hit  = 1'b1;
      bypass_data = tail_data_reg;
    end
  end

  // Read stage one: RAM access and bypass capture
  reg                   r1_valid_reg;
  reg                   r1_bypass_reg;
  reg                   r1_bad_reg;
  reg [`MKB_DATA_W-1:0] r1_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= rd_accept;
    end
  end

  // Capture every cycle, because the stage is read only behind r1_valid_reg and an enable from
  // the late read admission would have to drive every data flop
  always @(posedge clk) begin
    r1_bypass_reg <= bypass_hit;
    r1_bad_reg    <= rd_bad;
    r1_data_reg   <= bypass_data;
  end

  // Read stage two: correct each word
  wire [`MKB_DATA_W-1:0] corrected;
  wire [      WORDS-1:0] single_err;
  wire [      WORDS-1:0] double_err;

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_dec
      mkb_secded_dec u_dec (
          .data      (ram_rdata[72*w+63:72*w]),
          .check     (ram_rdata[72*w+71:72*w+64]),
          .data_out  (corrected[64*w+63:64*w]),
          .single_err(single_err[w]),
          .double_err(double_err[w])
      );
    end
  endgenerate

  reg                   r2_valid_reg;
  reg [`MKB_DATA_W-1:0] r2_data_reg;
  reg [           15:0] r2_uncor_reg;
  reg                   r2_bad_reg;
  reg                   r2_cor_reg;
  reg                   r2_uncor_evt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r2_valid_reg     <= 1'b0;
      r2_cor_reg       <= 1'b0;
      r2_uncor_evt_reg <= 1'b0;
    end else begin
      r2_valid_reg     <= r1_valid_reg;
      r2_cor_reg       <= r1_valid_reg && !r1_bypass_reg && (|single_err);
      r2_uncor_evt_reg <= r1_valid_reg && !r1_bypass_reg && (|double_err);
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_data_reg  <= r1_bypass_reg ? r1_data_reg : corrected;
      r2_uncor_reg <= r1_bypass_reg ? 16'd0 : double_err;
      r2_bad_reg   <= r1_bad_reg;
    end
  end

  assign write_pos = write_pos_reg;
  assign ready = !sweeping;
  assign merge_valid = b_valid_reg;
  assign merge_ptr = b_ptr_reg;
  assign merge_count = b_count_reg;
  assign m_rd_valid = r2_valid_reg;
  assign m_rd_data = r2_data_reg;
  assign m_rd_uncor = r2_uncor_reg;
  assign m_rd_bad = r2_bad_reg;
  assign ecc_cor = r2_cor_reg;
  assign ecc_uncor = r2_uncor_evt_reg;

endmodule
