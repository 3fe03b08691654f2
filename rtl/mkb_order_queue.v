// Fenced egress queue

`include "mkb_defs.vh"

module mkb_order_queue #(
    parameter DEPTH  = 8,
    parameter PTR_W  = 3,
    parameter BODY_W = 134
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    enable,
    input  wire                    s_valid,
    output wire                    s_ready,
    input  wire [      BODY_W-1:0] s_body,
    input  wire [`MKB_FENCE_W-1:0] s_fence,
    input  wire                    s_fdone,
    input  wire [`MKB_FENCE_W-1:0] retired,
    output wire                    head_valid,
    output wire [      BODY_W-1:0] head_body,
    output wire [`MKB_FENCE_W-1:0] head_fence,
    output wire                    head_fdone,
    output wire                    head_reached,
    input  wire                    pop,
    output wire                    write
);

  localparam [`MKB_FENCE_W-1:0] HALF_RANGE = 16'h8000;

  // Keep the header apart from the rest of the body, so that no array passes
  // the 4096-bit limit of synthesis at 32 entries.
  reg     [       `MKB_HDR_W-1:0] hdr_reg       [0:DEPTH-1];
  reg     [BODY_W-`MKB_HDR_W-1:0] rest_reg      [0:DEPTH-1];
  reg     [     `MKB_FENCE_W-1:0] fence_reg     [0:DEPTH-1];
  reg     [            DEPTH-1:0] fdone_reg;
  reg     [            PTR_W-1:0] head_reg;
  reg     [            PTR_W-1:0] tail_reg;
  reg     [              PTR_W:0] level_reg;
  reg     [            PTR_W-1:0] sweep_reg;
  wire    [            PTR_W-1:0] sweep_offset;
  wire                            sweep_queued;
  wire    [     `MKB_FENCE_W-1:0] sweep_age;
  wire                            sweep_reached;
  wire    [     `MKB_FENCE_W-1:0] head_age;
  integer                         slot;

  // Accept while there is room
  assign s_ready = enable & (level_reg != DEPTH[PTR_W:0]);
  assign write = s_valid & s_ready;

  // Present the head
  assign head_valid = level_reg != {(PTR_W + 1) {1'b0}};
  assign head_body = {rest_reg[head_reg], hdr_reg[head_reg]};
  assign head_fence = fence_reg[head_reg];
  assign head_fdone = fdone_reg[head_reg];
  assign head_age = retired - head_fence;
  assign head_reached = head_fdone | (head_age < HALF_RANGE);

  // Move the pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      level_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (write) begin
        tail_reg <= tail_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (pop) begin
        head_reg <= head_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (write && !pop) begin
        level_reg <= level_reg + {{PTR_W{1'b0}}, 1'b1};
      end else if (!write && pop) begin
        level_reg <= level_reg - {{PTR_W{1'b0}}, 1'b1};
      end
    end
  end

  // Store entries
  always @(posedge clk) begin
    if (write) begin
      hdr_reg[tail_reg]   <= s_body[`MKB_HDR_W-1:0];
      rest_reg[tail_reg]  <= s_body[BODY_W-1:`MKB_HDR_W];
      fence_reg[tail_reg] <= s_fence;
    end
  end

  // Sweep one slot per cycle and mark reached fences
  // A slot is seen every DEPTH cycles, far less than the time the retired
  // count needs to run half its range, so an old fence never looks new.
  assign sweep_offset = sweep_reg - head_reg;
  assign sweep_queued = {1'b0, sweep_offset} < level_reg;
  assign sweep_age = retired - fence_reg[sweep_reg];
  assign sweep_reached = sweep_queued & (sweep_age < HALF_RANGE);

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= {PTR_W{1'b0}};
    end else begin
      sweep_reg <= sweep_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (write && tail_reg == slot[PTR_W-1:0]) begin
        fdone_reg[slot] <= s_fdone;
      end else if (sweep_reached && sweep_reg == slot[PTR_W-1:0]) begin
        fdone_reg[slot] <= 1'b1;
      end
    end
  end

endmodule
