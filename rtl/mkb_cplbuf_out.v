// Markab-NTB completion buffer output queues

`include "mkb_defs.vh"

module mkb_cplbuf_out #(
    parameter PL_DEPTH = 8,
    parameter CP_DEPTH = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   ingress_down,
    input  wire                   s_line_valid,
    input  wire [4*`MKB_HALF_W-1:0] s_line_banks,
    input  wire [            5:0] s_line_rot,
    input  wire                   s_line_ones,
    input  wire                   s_line_last,
    input  wire                   s_push_valid,
    input  wire [            1:0] s_push_lines,
    input  wire [  `MKB_CP_W-1:0] s_push_rec,
    output wire [            4:0] pl_count,
    output wire [            4:0] cp_count,
    output wire                   m_cp_valid,
    input  wire                   m_cp_ready,
    output wire [  `MKB_CP_W-1:0] m_cp_rec,
    output wire                   m_pl_valid,
    input  wire                   m_pl_ready,
    output wire [`MKB_DATA_W-1:0] m_pl_data,
    output wire                   m_pl_last,
    output wire                   rec_cor,
    output wire                   rec_uncor
);

  localparam DW = `MKB_DATA_W;
  localparam CW = `MKB_CP_W;
  localparam PL_W = $clog2(PL_DEPTH);
  localparam CP_W = $clog2(CP_DEPTH);

  // Record word: two copies, each of two SECDED code words
  localparam LOW_W = 64;
  localparam HIGH_W = CW - LOW_W;
  localparam COPY_W = LOW_W + 8 + HIGH_W + 8;
  localparam WORD_W = 2 * COPY_W;
  localparam ROWS = 64;

  // Rotate the staged banks so that the line starts at bit 0
  // Three steps of four ways, each narrowed to the DWs that the later steps
  // can still reach. An all-ones piece sets every bit in the last step.
  localparam DWORD = 32;
  localparam A_W = 47 * DWORD;
  localparam B_W = 35 * DWORD;

  wire [95*DWORD-1:0] twice = {s_line_banks[0+:31*DWORD], s_line_banks};
  wire [          3:0] sel_a = 4'b0001 << s_line_rot[5:4];
  wire [          3:0] sel_b = 4'b0001 << s_line_rot[3:2];
  wire [          3:0] sel_c = 4'b0001 << s_line_rot[1:0];
  wire [      A_W-1:0] rot_a = ({A_W{sel_a[0]}} & twice[0+:A_W]) |
      ({A_W{sel_a[1]}} & twice[16*DWORD+:A_W]) | ({A_W{sel_a[2]}} & twice[32*DWORD+:A_W]) |
      ({A_W{sel_a[3]}} & twice[48*DWORD+:A_W]);
  wire [      B_W-1:0] rot_b = ({B_W{sel_b[0]}} & rot_a[0+:B_W]) |
      ({B_W{sel_b[1]}} & rot_a[4*DWORD+:B_W]) | ({B_W{sel_b[2]}} & rot_a[8*DWORD+:B_W]) |
      ({B_W{sel_b[3]}} & rot_a[12*DWORD+:B_W]);
  wire [       DW-1:0] line = ({DW{sel_c[0]}} & rot_b[0+:DW]) |
      ({DW{sel_c[1]}} & rot_b[DWORD+:DW]) | ({DW{sel_c[2]}} & rot_b[2*DWORD+:DW]) |
      ({DW{sel_c[3]}} & rot_b[3*DWORD+:DW]) | {DW{s_line_ones}};

  // Payload line FIFO
  // Line data sits in a RAM, and the head line is fetched a cycle ahead.
  reg     [ PL_DEPTH-1:0] pl_last_reg;
  reg     [ PL_DEPTH-1:0] pl_skip_reg;
  reg     [     PL_W-1:0] pl_head_reg;
  reg     [     PL_W-1:0] pl_tail_reg;
  reg     [          4:0] pl_count_reg;
  reg     [          4:0] pl_unsent_reg;
  reg     [          4:0] pl_released_reg;
  reg                     pl_fetched_reg;
  reg                     pl_head_last_reg;

  wire                    line_push = s_line_valid && !ingress_down;
  reg                     head_skip_reg;
  wire                    head_skip = head_skip_reg;
  // Offer only lines whose record has left, so that a discard never withdraws one
  // The released lines are counted in a register of their own, equal to
  // pl_count_reg - pl_unsent_reg, to keep the subtraction off m_pl_valid.
  wire                    pl_any = pl_released_reg != 5'd0;
  wire                    pl_pop = pl_any && (head_skip || (pl_fetched_reg && m_pl_ready));
  wire    [          4:0] pl_kept = pl_count_reg - {4'd0, pl_pop};
  wire    [          4:0] pl_cut = pl_unsent_reg > pl_kept ? pl_kept : pl_unsent_reg;
  integer                 i;

  function automatic [PL_W-1:0] step;
    input [PL_W-1:0] ptr;
    begin
      step = ptr == PL_DEPTH[PL_W-1:0] - 1'b1 ? {PL_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Go back n entries, n at most PL_DEPTH
  function automatic [PL_W-1:0] back;
    input [PL_W-1:0] ptr;
    input [4:0] n;
    reg [5:0] wide;
    begin
      wide = {{(6 - PL_W) {1'b0}}, ptr} + PL_DEPTH[5:0] - {1'b0, n};
      if (wide >= PL_DEPTH[5:0]) begin
        wide = wide - PL_DEPTH[5:0];
      end
      back = wide[PL_W-1:0];
    end
  endfunction

  // Record store and its read skid
  reg  [           6:0] wr_n_reg;
  reg  [           6:0] issue_n_reg;
  reg  [           6:0] pop_n_reg;
  reg  [           6:0] left_n_reg;
  reg                   inflight_reg;
  reg                   inflight_bank_reg;
  reg  [  2*WORD_W-1:0] skid_word_reg;
  reg                   skid_head_reg;
  reg  [           1:0] skid_count_reg;
  reg  [CP_DEPTH*2-1:0] lines_reg;

  wire                  head_valid = skid_count_reg != 2'd0;
  wire [    WORD_W-1:0] head_word = skid_word_reg[WORD_W*skid_head_reg+:WORD_W];
  wire [           1:0] head_lines = lines_reg[2*pop_n_reg[CP_W-1:0]+:2];

  // Check both copies of the head record
  wire [   2*LOW_W-1:0] low_fixed;
  wire [  2*HIGH_W-1:0] high_fixed;
  wire [           1:0] copy_single;
  wire [           1:0] copy_double;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_copy
      wire [COPY_W-1:0] copy = head_word[COPY_W*g+:COPY_W];
      wire [63:0] high_out;
      wire low_single;
      wire low_double;
      wire high_single;
      wire high_double;

      mkb_secded_dec u_low (
          .data      (copy[0+:LOW_W]),
          .check     (copy[LOW_W+:8]),
          .data_out  (low_fixed[LOW_W*g+:LOW_W]),
          .single_err(low_single),
          .double_err(low_double)
      );

      mkb_secded_dec u_high (
          .data      ({{(64 - HIGH_W) {1'b0}}, copy[LOW_W+8+:HIGH_W]}),
          .check     (copy[LOW_W+8+HIGH_W+:8]),
          .data_out  (high_out),
          .single_err(high_single),
          .double_err(high_double)
      );

      // Flips of the padding bits cannot happen, so their corrections are dropped
      wire unused_pad = ^high_out[63:HIGH_W];

      assign high_fixed[HIGH_W*g+:HIGH_W] = high_out[HIGH_W-1:0];
      assign copy_single[g] = low_single || high_single;
      assign copy_double[g] = low_double || high_double;
    end
  endgenerate

  wire use_second = copy_double[0];
  wire both_bad = copy_double[0] && copy_double[1];
  wire [CW-1:0] head_rec = use_second ? {high_fixed[HIGH_W+:HIGH_W], low_fixed[LOW_W+:LOW_W]} :
      {high_fixed[0+:HIGH_W], low_fixed[0+:LOW_W]};
  reg [CW-1:0] checked_rec;

  always @(*) begin
    checked_rec = head_rec;
    if (copy_double != 2'b00 && head_rec[`MKB_CP_DATA]) begin
      checked_rec[`MKB_CP_POISON] = 1'b1;
    end
  end

  // Output register
  // A record with both copies bad passes through it to be discarded, so its
  // lines are skipped in order and its error is counted when it leaves.
  reg          out_valid_reg;
  reg          out_dead_reg;
  reg [CW-1:0] out_rec_reg;
  reg [   1:0] out_lines_reg;
  reg          out_cor_reg;
  reg          out_uncor_reg;
  reg          rec_cor_reg;
  reg          rec_uncor_reg;

  wire live = !ingress_down && rst_n;
  wire cp_pop = out_valid_reg && live && (out_dead_reg || m_cp_ready);
  wire cp_drop = cp_pop && out_dead_reg;
  wire head_move = head_valid && live && (!out_valid_reg || cp_pop);

  always @(posedge clk) begin
    if (!rst_n || ingress_down) begin
      out_valid_reg <= 1'b0;
    end else if (!out_valid_reg || cp_pop) begin
      out_valid_reg <= head_move;
    end
  end

  always @(posedge clk) begin
    if (head_move) begin
      out_dead_reg  <= both_bad;
      out_rec_reg   <= checked_rec;
      out_lines_reg <= head_lines;
      out_cor_reg   <= copy_double == 2'b00 && copy_single != 2'b00;
      out_uncor_reg <= copy_double != 2'b00;
    end
  end

  // Report record errors a cycle after the record leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_cor_reg   <= 1'b0;
      rec_uncor_reg <= 1'b0;
    end else begin
      rec_cor_reg   <= cp_pop && out_cor_reg;
      rec_uncor_reg <= cp_pop && out_uncor_reg;
    end
  end

  // Encode a pushed record twice
  wire [7:0] push_low_check;
  wire [7:0] push_high_check;

  mkb_secded_enc u_enc_low (
      .data (s_push_rec[0+:LOW_W]),
      .check(push_low_check)
  );

  mkb_secded_enc u_enc_high (
      .data ({{(64 - HIGH_W) {1'b0}}, s_push_rec[LOW_W+:HIGH_W]}),
      .check(push_high_check)
  );

  wire [COPY_W-1:0] push_copy = {
    push_high_check, s_push_rec[LOW_W+:HIGH_W], push_low_check, s_push_rec[0+:LOW_W]
  };

  // Schedule the banks
  // A write takes its bank first, so a read of the same bank waits one cycle.
  wire rec_push = s_push_valid && live;
  wire write_bank = wr_n_reg[0];
  wire read_bank = issue_n_reg[0];
  wire [1:0] skid_room = 2'd2 - skid_count_reg + {1'b0, head_move};
  wire issue = live && issue_n_reg != wr_n_reg && skid_room > {1'b0, inflight_reg} &&
      !(rec_push && write_bank == read_bank);

  wire even_we = rec_push && !write_bank;
  wire odd_we = rec_push && write_bank;
  wire even_ce = even_we || (issue && !read_bank);
  wire odd_ce = odd_we || (issue && read_bank);
  wire [5:0] even_addr = even_we ? wr_n_reg[6:1] : issue_n_reg[6:1];
  wire [5:0] odd_addr = odd_we ? wr_n_reg[6:1] : issue_n_reg[6:1];
  wire [WORD_W-1:0] even_rdata;
  wire [WORD_W-1:0] odd_rdata;

  mkb_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_rec_even (
      .clk  (clk),
      .ce   (even_ce),
      .we   (even_we),
      .addr (even_addr),
      .wdata({push_copy, push_copy}),
      .rdata(even_rdata)
  );

  mkb_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_rec_odd (
      .clk  (clk),
      .ce   (odd_ce),
      .we   (odd_we),
      .addr (odd_addr),
      .wdata({push_copy, push_copy}),
      .rdata(odd_rdata)
  );

  // Move read records into the skid
  wire capture = inflight_reg && live;
  wire skid_tail = skid_head_reg ^ skid_count_reg[0];

  always @(posedge clk) begin
    if (!rst_n || ingress_down) begin
      inflight_reg   <= 1'b0;
      skid_count_reg <= 2'd0;
      skid_head_reg  <= 1'b0;
    end else begin
      inflight_reg   <= issue;
      skid_count_reg <= skid_count_reg + {1'b0, capture} - {1'b0, head_move};
      skid_head_reg  <= skid_head_reg ^ head_move;
    end
    inflight_bank_reg <= read_bank;
  end

  always @(posedge clk) begin
    if (capture) begin
      skid_word_reg[WORD_W*skid_tail+:WORD_W] <= inflight_bank_reg ? odd_rdata : even_rdata;
    end
  end

  // Count records and keep each one's line count
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_n_reg    <= 7'd0;
      issue_n_reg <= 7'd0;
      pop_n_reg   <= 7'd0;
      left_n_reg  <= 7'd0;
    end else begin
      wr_n_reg <= wr_n_reg + {6'd0, rec_push};
      if (ingress_down) begin
        issue_n_reg <= wr_n_reg;
        pop_n_reg   <= wr_n_reg;
        left_n_reg  <= wr_n_reg;
      end else begin
        issue_n_reg <= issue_n_reg + {6'd0, issue};
        pop_n_reg   <= pop_n_reg + {6'd0, head_move};
        left_n_reg  <= left_n_reg + {6'd0, cp_pop};
      end
    end
  end

  always @(posedge clk) begin
    if (rec_push) begin
      lines_reg[2*wr_n_reg[CP_W-1:0]+:2] <= s_push_lines;
    end
  end

  // Register the record count from the next counts, so that cp_count leaves a flop
  wire [4:0] wr_n_next = wr_n_reg[4:0] + {4'd0, rec_push};
  wire [4:0] left_n_next = ingress_down ? wr_n_reg[4:0] : left_n_reg[4:0] + {4'd0, cp_pop};
  reg  [4:0] cp_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cp_count_reg <= 5'd0;
    end else begin
      cp_count_reg <= wr_n_next - left_n_next;
    end
  end

  // Lines of a discarded record sit right behind the lines already released
  // The unreleased lines end at the tail, so the record's lines start as many
  // entries before the tail as there are unreleased lines.
  wire [PL_W-1:0] skip_at = back(pl_tail_reg, pl_unsent_reg);
  wire [PL_W-1:0] skip_next = step(skip_at);

  // Fetch the line behind a popped head, or the head itself after a gap
  // Only lines written before this cycle are fetched, and a link down drops
  // the fetch, because it can cut the head.
  wire            pl_have_next = pl_count_reg >= 5'd2;
  wire            pl_have_head = pl_count_reg != 5'd0;
  wire            pl_fetch = !ingress_down && (pl_pop ? pl_have_next : pl_have_head && !pl_fetched_reg);
  wire [PL_W-1:0] pl_fetch_at = pl_pop ? step(pl_head_reg) : pl_head_reg;
  wire [  DW-1:0] pl_head_data;

  always @(posedge clk) begin
    if (!rst_n || ingress_down) begin
      pl_fetched_reg <= 1'b0;
    end else if (pl_pop || pl_fetch) begin
      pl_fetched_reg <= pl_fetch;
    end
  end

  // Follow the last flag of the head line
  // The flag is taken in every cycle, not with the fetch, because the fetch
  // enable drives the RAM and is slow. A flag written in the cycle before is
  // caught a cycle before its line can be offered.
  wire pl_this_last = pl_last_reg[pl_head_reg];
  wire pl_next_last = pl_last_reg[step(pl_head_reg)];

  always @(posedge clk) begin
    pl_head_last_reg <= pl_pop ? pl_next_last : pl_this_last;
  end

  mkb_ram_1r1w #(
      .DEPTH(PL_DEPTH),
      .WIDTH(DW)
  ) u_lines (
      .clk  (clk),
      .we   (line_push),
      .waddr(pl_tail_reg),
      .wdata(line),
      .re   (pl_fetch),
      .raddr(pl_fetch_at),
      .rdata(pl_head_data)
  );

  // Release the lines of a record that leaves
  wire [4:0] pl_leaving = cp_pop ? {3'd0, out_lines_reg} : 5'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pl_head_reg     <= {PL_W{1'b0}};
      pl_tail_reg     <= {PL_W{1'b0}};
      pl_count_reg    <= 5'd0;
      pl_unsent_reg   <= 5'd0;
      pl_released_reg <= 5'd0;
    end else if (ingress_down) begin
      // Drop the lines of unreleased pieces from the tail
      pl_head_reg     <= pl_pop ? step(pl_head_reg) : pl_head_reg;
      pl_tail_reg     <= back(pl_tail_reg, pl_cut);
      pl_count_reg    <= pl_kept - pl_cut;
      pl_unsent_reg   <= 5'd0;
      pl_released_reg <= pl_released_reg - {4'd0, pl_pop};
    end else begin
      pl_head_reg     <= pl_pop ? step(pl_head_reg) : pl_head_reg;
      pl_tail_reg     <= line_push ? step(pl_tail_reg) : pl_tail_reg;
      pl_count_reg    <= pl_kept + {4'd0, line_push};
      pl_unsent_reg   <= pl_unsent_reg + {4'd0, line_push} - pl_leaving;
      pl_released_reg <= pl_released_reg - {4'd0, pl_pop} + pl_leaving;
    end
  end

  reg [PL_DEPTH-1:0] pl_skip_next;

  always @(*) begin
    for (i = 0; i < PL_DEPTH; i = i + 1) begin
      if (line_push && pl_tail_reg == i[PL_W-1:0]) begin
        pl_skip_next[i] = 1'b0;
      end else if (cp_drop && out_lines_reg != 2'd0 && (skip_at == i[PL_W-1:0] ||
                   (out_lines_reg == 2'd2 && skip_next == i[PL_W-1:0]))) begin
        pl_skip_next[i] = 1'b1;
      end else begin
        pl_skip_next[i] = pl_skip_reg[i];
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PL_DEPTH; i = i + 1) begin
      if (line_push && pl_tail_reg == i[PL_W-1:0]) begin
        pl_last_reg[i] <= s_line_last;
      end
    end
    pl_skip_reg <= pl_skip_next;
  end

  // Follow the skip flag of the head line from the next state
  // Both heads that the pop can leave are looked up, and the pop only picks,
  // so that m_pl_valid is a few gates from flops. Reset moves the head to
  // entry 0.
  wire skip_after_pop = pl_skip_next[step(pl_head_reg)];
  wire skip_after_stay = pl_skip_next[pl_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      head_skip_reg <= pl_skip_next[0];
    end else begin
      head_skip_reg <= pl_pop ? skip_after_pop : skip_after_stay;
    end
  end

  assign pl_count = pl_count_reg;
  assign cp_count = cp_count_reg;
  assign m_cp_valid = out_valid_reg && !out_dead_reg && live;
  assign m_cp_rec = out_rec_reg;
  assign m_pl_valid = pl_any && pl_fetched_reg && !head_skip && rst_n;
  assign m_pl_data = pl_head_data;
  assign m_pl_last = pl_head_last_reg;
  assign rec_cor = rec_cor_reg;
  assign rec_uncor = rec_uncor_reg;

endmodule
