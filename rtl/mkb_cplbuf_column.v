// Markab-NTB completion buffer granule column

`include "mkb_defs.vh"

module mkb_cplbuf_column #(
    parameter DEPTH   = 10,
    parameter HOLD_AT = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 1:0] s_wr_hit,
    input  wire [                 1:0] s_wr_count,
    input  wire [    2*`MKB_TAG_W-1:0] s_wr_slot,
    input  wire [   2*`MKB_HALF_W-1:0] s_wr_data,
    input  wire [                 1:0] s_wr_poison,
    input  wire                        rd_valid,
    input  wire [      `MKB_TAG_W-1:0] rd_row,
    input  wire [      `MKB_TAG_W-1:0] rd_row_next,
    input  wire                        rd_row_new,
    output wire                        busy,
    output wire                        near_full,
    output wire                        m_rd_valid,
    output wire [9*`MKB_HALF_W/8-1:0] m_rd_word,
    output wire                        queue_overflow,
    output wire                        queue_writing,
    output wire [           DEPTH-1:0] queue_valid,
    output wire [DEPTH*`MKB_TAG_W-1:0] queue_row
);

  localparam TW = `MKB_TAG_W;
  localparam HW = `MKB_HALF_W;
  localparam ECC_W = HW + HW / 8;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 2);
  // Lane A comes from half 0 and lane B from half 1
  // The two granules a half can close are neighbours, so fill sorts them by
  // column parity, and each half brings this column at most one write.
  localparam A = 0;
  localparam B = 1;

  wire          a_valid = s_wr_hit[A];
  wire          b_valid = s_wr_hit[B];
  wire [TW-1:0] a_row = s_wr_slot[TW*A+:TW];
  wire [TW-1:0] b_row = s_wr_slot[TW*B+:TW];

  // Write queue
  // Every write is queued, and its data goes to the next free row of the RAM
  // bank of its lane. Row, poison and bank of each write stay in flops in
  // arrival order, so two writes can be queued in one cycle and the banks
  // drain in that order. A bank answers one cycle after it is read, so the
  // head is fetched ahead, and a write queued into an empty queue reaches the
  // column two cycles later.
  reg  [DEPTH*TW-1:0] q_row_reg;
  reg  [   DEPTH-1:0] q_valid_reg;
  reg  [   DEPTH-1:0] q_poison_reg;
  reg  [   DEPTH-1:0] q_bank_reg;
  reg  [   PTR_W-1:0] q_head_reg;
  reg  [   PTR_W-1:0] q_tail_reg;
  reg  [   CNT_W-1:0] q_count_reg;
  reg                 q_fetched_reg;
  reg                 q_fetch_bank_reg;
  reg                 q_pop_reg;

  // The column writes the head in every cycle in which it holds one that has
  // been fetched. The flag is registered from the next count and fetch, so
  // that busy leaves a flop.
  wire                q_any = q_count_reg != {CNT_W{1'b0}};
  wire                q_pop = q_pop_reg;
  wire                wr_now = q_pop;
  wire [         1:0] q_pushes = {1'b0, a_valid} + {1'b0, b_valid};
  wire [   CNT_W-1:0] q_total = q_count_reg - {{(CNT_W - 1) {1'b0}}, q_pop} +
      {{(CNT_W - 2) {1'b0}}, q_pushes};
  wire [   CNT_W-1:0] q_next = q_total > DEPTH ? DEPTH[CNT_W-1:0] : q_total;
  integer             e;

  function automatic [PTR_W-1:0] step;
    input [PTR_W-1:0] ptr;
    begin
      step = ptr == DEPTH[PTR_W-1:0] - 1'b1 ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  wire [PTR_W-1:0] tail_second = step(q_tail_reg);
  wire [PTR_W-1:0] pos_b = a_valid ? tail_second : q_tail_reg;

  // Rows of each bank
  reg  [PTR_W-1:0] bank_a_tail_reg;
  reg  [PTR_W-1:0] bank_b_tail_reg;
  reg  [PTR_W-1:0] bank_a_head_reg;
  reg  [PTR_W-1:0] bank_b_head_reg;

  wire             pop_a = q_pop && !q_fetch_bank_reg;
  wire             pop_b = q_pop && q_fetch_bank_reg;
  wire [PTR_W-1:0] bank_a_tail_next = a_valid ? step(bank_a_tail_reg) : bank_a_tail_reg;
  wire [PTR_W-1:0] bank_b_tail_next = b_valid ? step(bank_b_tail_reg) : bank_b_tail_reg;
  wire [PTR_W-1:0] bank_a_head_next = pop_a ? step(bank_a_head_reg) : bank_a_head_reg;
  wire [PTR_W-1:0] bank_b_head_next = pop_b ? step(bank_b_head_reg) : bank_b_head_reg;

  // Fetch the next head, or the head itself after a gap
  wire fetch_next = q_pop && q_count_reg >= 2;
  wire fetch_head = q_any && !q_fetched_reg;
  wire fetch = fetch_next || fetch_head;
  wire [PTR_W-1:0] fetch_pos = q_pop ? step(q_head_reg) : q_head_reg;
  wire fetch_bank = q_bank_reg[fetch_pos];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_a_tail_reg <= {PTR_W{1'b0}};
      bank_b_tail_reg <= {PTR_W{1'b0}};
      bank_a_head_reg <= {PTR_W{1'b0}};
      bank_b_head_reg <= {PTR_W{1'b0}};
    end else begin
      bank_a_tail_reg <= bank_a_tail_next;
      bank_b_tail_reg <= bank_b_tail_next;
      bank_a_head_reg <= bank_a_head_next;
      bank_b_head_reg <= bank_b_head_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_head_reg    <= {PTR_W{1'b0}};
      q_tail_reg    <= {PTR_W{1'b0}};
      q_count_reg   <= {CNT_W{1'b0}};
      q_fetched_reg <= 1'b0;
      q_pop_reg     <= 1'b0;
      q_valid_reg   <= {DEPTH{1'b0}};
    end else begin
      q_head_reg <= q_pop ? step(q_head_reg) : q_head_reg;
      q_tail_reg <= q_pushes == 2'd2 ? step(
          tail_second
      ) : q_pushes == 2'd1 ? tail_second : q_tail_reg;
      q_count_reg <= q_next;
      q_fetched_reg <= fetch;
      q_pop_reg <= q_next != {CNT_W{1'b0}} && fetch;
      for (e = 0; e < DEPTH; e = e + 1) begin
        if ((a_valid && q_tail_reg == e[PTR_W-1:0]) || (b_valid && pos_b == e[PTR_W-1:0])) begin
          q_valid_reg[e] <= 1'b1;
        end else if (q_pop && q_head_reg == e[PTR_W-1:0]) begin
          q_valid_reg[e] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    q_fetch_bank_reg <= fetch_bank;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (a_valid && q_tail_reg == e[PTR_W-1:0]) begin
        q_row_reg[TW*e+:TW] <= a_row;
        q_poison_reg[e]     <= s_wr_poison[A];
        q_bank_reg[e]       <= 1'b0;
      end else if (b_valid && pos_b == e[PTR_W-1:0]) begin
        q_row_reg[TW*e+:TW] <= b_row;
        q_poison_reg[e]     <= s_wr_poison[B];
        q_bank_reg[e]       <= 1'b1;
      end
    end
  end

  // Queued data, one bank per lane
  wire [HW-1:0] bank_a_data;
  wire [HW-1:0] bank_b_data;

  mkb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(HW)
  ) u_queue_a (
      .clk  (clk),
      .we   (a_valid),
      .waddr(bank_a_tail_reg),
      .wdata(s_wr_data[HW*A+:HW]),
      .re   (fetch && !fetch_bank),
      .raddr(bank_a_head_next),
      .rdata(bank_a_data)
  );

  mkb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(HW)
  ) u_queue_b (
      .clk  (clk),
      .we   (b_valid),
      .waddr(bank_b_tail_reg),
      .wdata(s_wr_data[HW*B+:HW]),
      .re   (fetch && fetch_bank),
      .raddr(bank_b_head_next),
      .rdata(bank_b_data)
  );

  wire [TW-1:0] wr_row = q_row_reg[TW*q_head_reg+:TW];
  wire          wr_poison = q_poison_reg[q_head_reg];
  wire [HW-1:0] wr_data = q_fetch_bank_reg ? bank_b_data : bank_a_data;

  // Block a read of a row that still has a write queued
  // A read must not overtake a write to its row. Other rows may be read in
  // any cycle in which the column does not write. A write queued before the
  // cycle before has been fetched, so the column writes and is busy anyway,
  // and only the writes queued in the cycle before are compared. They are
  // compared as they arrive, with both rows that the emitter can read next,
  // and rd_row_new picks one. The emitter itself compares the writes that
  // arrive in the cycle of the read.
  reg pending_same_reg;
  reg pending_next_reg;

  wire held_same = (a_valid && a_row == rd_row) || (b_valid && b_row == rd_row);
  wire held_next = (a_valid && a_row == rd_row_next) || (b_valid && b_row == rd_row_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_same_reg <= 1'b0;
      pending_next_reg <= 1'b0;
    end else begin
      pending_same_reg <= held_same;
      pending_next_reg <= held_next;
    end
  end

  wire row_pending = rd_row_new ? pending_next_reg : pending_same_reg;

  // Encode the head granule
  // A poisoned granule is stored with every check byte inverted. Its words
  // then read back with an all-ones syndrome, which marks the poison without a
  // flag of its own.
  wire [ ECC_W-1:0] ram_wdata;
  wire [ ECC_W-1:0] ram_rdata;

  genvar w;
  generate
    for (w = 0; w < 8; w = w + 1) begin : g_enc
      wire [7:0] check;

      mkb_secded_enc u_enc (
          .data (wr_data[64*w+:64]),
          .check(check)
      );

      assign ram_wdata[64*w+:64]  = wr_data[64*w+:64];
      assign ram_wdata[HW+8*w+:8] = check ^ {8{wr_poison}};
    end
  endgenerate

  // Granule RAM, writes first
  mkb_ram_1rw #(
      .DEPTH(`MKB_TAGS),
      .WIDTH(ECC_W)
  ) u_ram (
      .clk  (clk),
      .ce   (wr_now || rd_valid),
      .we   (wr_now),
      .addr (wr_now ? wr_row : rd_row),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Read response, one cycle after the read
  // The word leaves unchecked, and the emitter corrects it.
  reg rd_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_valid && !wr_now;
    end
  end

  // Flag an overflow a cycle late, because the pushes arrive late
  reg overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg <= 1'b0;
    end else begin
      overflow_reg <= q_total > DEPTH;
    end
  end

  // Hold flags
  // The next count is compared with the levels around HOLD_AT before it is
  // registered, so near_full is a few gates from flops. Bit k of level_reg
  // is set when the queue holds HOLD_AT - 2 + k entries or more.
  reg [3:0] level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= 4'd0;
    end else begin
      level_reg <= {
        q_next >= HOLD_AT + 1, q_next >= HOLD_AT, q_next >= HOLD_AT - 1, q_next >= HOLD_AT - 2
      };
    end
  end

  // Compare the level after this cycle's pushes and write with HOLD_AT
  // Every term needs a queue that is not empty, so the write is taken from
  // the fetch flag alone. The pushes come from their own count, because the
  // lane hits drive the whole queue and reach here late.
  wire both_push = s_wr_count == 2'd2;
  wire any_push = s_wr_count != 2'd0;
  wire grow_two = both_push && !q_fetched_reg;
  wire grow_one = (any_push && !q_fetched_reg) || both_push;
  wire grow_any = any_push || !q_fetched_reg;

  assign busy = wr_now || row_pending;
  assign m_rd_valid = rd_valid_reg;
  assign m_rd_word = ram_rdata;
  assign near_full = level_reg[3] || (level_reg[2] && grow_any) || (level_reg[1] && grow_one) ||
      (level_reg[0] && grow_two);
  assign queue_overflow = overflow_reg;
  assign queue_writing = wr_now;

  assign queue_valid = q_valid_reg;
  assign queue_row = q_row_reg;

endmodule
