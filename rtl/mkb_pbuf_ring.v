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
    output wire [ `MKB_PB_DWP_W+1:0] write_pos_after,
    output wire                      merge_valid,
    output wire [ `MKB_PB_DWP_W-1:0] merge_ptr,
    output wire [               5:0] merge_count,
    output wire                      queue_overflow,
    output wire                      ready,
    input  wire                      rd_accept,
    input  wire [`MKB_PB_LINE_W-1:0] rd_line,
    input  wire [               1:0] rd_rotate,
    input  wire                      rd_bad,
    output wire                      rd_queued,
    output wire                      m_rd_valid,
    output wire [   `MKB_DATA_W-1:0] m_rd_data,
    output wire [              15:0] m_rd_uncor,
    output wire                      m_rd_bad,
    output wire                      ecc_cor,
    output wire                      ecc_uncor
);

  localparam LINE_DW = 32;
  localparam WORDS = 16;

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

  // Capture every cycle, because a_valid_reg qualifies the stage and an enable costs a mux per bit
  always @(posedge clk) begin
    a_ptr_reg   <= s_pw_ptr;
    a_count_reg <= s_pw_count;
    a_data_reg  <= a_data_next;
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
    b_ptr_reg   <= a_ptr_reg;
    b_count_reg <= a_count_reg;
    b_data_reg  <= b_data_next;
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
  // The line being written stays here, pending, until the write port is free or the writer moves
  // past it. Reads need no bypass, because a read of a pending line waits (rd_queued).
  reg                       tail_valid_reg;
  reg                       tail_pending_reg;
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

  // Write position with two lap bits, so a slot start ahead of it compares as negative
  wire [`MKB_PB_DWP_W-1:0] skip;
  wire [`MKB_PB_DWP_W+1:0] write_pos_next;

  assign skip = b_ptr_reg - write_pos_reg[`MKB_PB_DWP_W-1:0];
  assign write_pos_next = write_pos_reg + {2'b00, skip} + {8'd0, b_count_reg};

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

  // Spill register
  // Lines leave the tail one a cycle at most (the old tail on a jump, the merged line on a span),
  // except for a jump with a span. rx follows every jump caused by a TLP that did not fill its
  // space with a cycle without writes, and a jump with a span has no other cause, so the spilled
  // line is always written in the next cycle. The register captures every cycle for that reason,
  // and the checker asserts that a spilled line never waits.
  reg spill_valid_reg;
  reg [`MKB_PB_LINE_W-1:0] spill_line_reg;
  reg [`MKB_DATA_W-1:0] spill_data_reg;

  wire old_out = b_valid_reg && jump && tail_valid_reg && tail_pending_reg;
  wire span_out = b_valid_reg && span;
  wire spill_load = old_out && span_out;

  // Pick the line for the write port
  // Leaving lines go first, then the spill, then the tail, which a write that neither jumps from
  // a pending tail nor spans writes through at once.
  wire write_spill = spill_valid_reg;
  wire write_through = b_valid_reg && !old_out && !span_out && !spill_valid_reg;
  wire write_tail = !b_valid_reg && !spill_valid_reg && tail_pending_reg;
  wire write_any = old_out || span_out || spill_valid_reg || write_through || write_tail;
  wire [`MKB_PB_LINE_W-1:0] write_line = old_out ? tail_line_reg :
                                         (span_out || write_through) ? line :
                                         spill_valid_reg ? spill_line_reg : tail_line_reg;
  wire [`MKB_DATA_W-1:0] write_data = old_out ? tail_data_reg :
                                      (span_out || write_through) ? merged :
                                      spill_valid_reg ? spill_data_reg : tail_data_reg;

  assign queue_overflow = (spill_valid_reg && (old_out || span_out)) || (b_valid_reg && sweeping);

  // The testbench corrupts a line in the cycle of its last write
  /* verilator lint_off UNUSEDSIGNAL */
  wire write_final = !sweeping && (old_out || span_out || write_spill);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_reg <= 1'b0;
      tail_pending_reg <= 1'b0;
      spill_valid_reg <= 1'b0;
      write_pos_reg <= {(`MKB_PB_DWP_W + 2) {1'b0}};
    end else begin
      if (b_valid_reg) begin
        tail_valid_reg <= 1'b1;
        tail_pending_reg <= !write_through;
        write_pos_reg <= write_pos_next;
      end else if (write_tail && !sweeping) begin
        tail_pending_reg <= 1'b0;
      end
      spill_valid_reg <= spill_load;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      tail_line_reg <= span ? line + 1'b1 : line;
      tail_data_reg <= span ? rotated : merged;
    end
  end

  always @(posedge clk) begin
    spill_line_reg <= line;
    spill_data_reg <= merged;
  end

  // Encode the written line
  wire [`MKB_PB_ECC_W-1:0] ram_wdata;
  wire [`MKB_PB_ECC_W-1:0] ram_rdata;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_enc
      wire [7:0] check;
      mkb_secded_enc u_enc (
          .data (write_data[64*w+63:64*w]),
          .check(check)
      );
      assign ram_wdata[72*w+71:72*w] = {check, write_data[64*w+63:64*w]};
    end
  endgenerate

  // Gate the read address while sweeping
  // The gate leaves the request port with one load per bit instead of an address pin on every
  // macro, which keeps that load off the path from the request to its ready.
  wire [`MKB_PB_LINE_W-1:0] read_address = sweeping ? {`MKB_PB_LINE_W{1'b0}} : rd_line;

  mkb_ram_1r1w #(
      .DEPTH(`MKB_PB_LINES),
      .WIDTH(`MKB_PB_ECC_W)
  ) u_ram (
      .clk  (clk),
      .we   (write_any || sweeping),
      .waddr(sweeping ? sweep_reg[`MKB_PB_LINE_W-1:0] : write_line),
      .wdata(sweeping ? {`MKB_PB_ECC_W{1'b0}} : ram_wdata),
      .re   (rd_accept),
      .raddr(read_address),
      .rdata(ram_rdata)
  );

  // Hold off a read of a line that is not in the RAM yet
  // A line being written in this cycle counts as not written, because the RAM returns the old
  // word then. A payload write is safe, since its new data is not yet below write_pos.
  assign rd_queued = (tail_pending_reg && tail_line_reg == rd_line) ||
                     (spill_valid_reg && spill_line_reg == rd_line);

  // Read stage one: RAM access
  reg       r1_valid_reg;
  reg       r1_bad_reg;
  reg [1:0] r1_rotate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= rd_accept;
    end
  end

  always @(posedge clk) begin
    r1_bad_reg    <= rd_bad;
    r1_rotate_reg <= rd_rotate;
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
      r2_cor_reg       <= r1_valid_reg && (|single_err);
      r2_uncor_evt_reg <= r1_valid_reg && (|double_err);
    end
  end

  // Rotate by four DWs while the data is corrected, as the first rotate step of mkb_tx
  wire [`MKB_DATA_W-1:0] line_data = corrected;
  reg  [`MKB_DATA_W-1:0] rotated_data;

  always @(*) begin
    case (r1_rotate_reg)
      2'd0: rotated_data = line_data;
      2'd1: rotated_data = {line_data[895:0], line_data[1023:896]};
      2'd2: rotated_data = {line_data[767:0], line_data[1023:768]};
      default: rotated_data = {line_data[639:0], line_data[1023:640]};
    endcase
  end

  // Capture every cycle, because mkb_tx takes the data at a fixed latency
  always @(posedge clk) begin
    r2_data_reg  <= rotated_data;
    r2_uncor_reg <= double_err;
    r2_bad_reg   <= r1_bad_reg;
  end

  assign write_pos = write_pos_reg;
  assign write_pos_after = b_valid_reg ? write_pos_next : write_pos_reg;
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
