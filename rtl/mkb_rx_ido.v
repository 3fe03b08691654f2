// Receive IDO fence buckets

`include "mkb_defs.vh"

module mkb_rx_ido (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`MKB_FENCE_W-1:0] retired_cnt,
    // lookups, lane 1 sees the lane 0 write of the same cycle
    input  wire [             3:0] look0_hash,
    output wire [`MKB_FENCE_W-1:0] look0_fence,
    output wire                    look0_done,
    input  wire [             3:0] look1_hash,
    output wire [`MKB_FENCE_W-1:0] look1_fence,
    output wire                    look1_done,
    // posted updates, lane 1 is the later TLP
    input  wire                    write0_en,
    input  wire [             3:0] write0_hash,
    input  wire [`MKB_FENCE_W-1:0] write0_value,
    input  wire                    write1_en,
    input  wire [             3:0] write1_hash,
    input  wire [`MKB_FENCE_W-1:0] write1_value
);

  localparam [`MKB_FENCE_W-1:0] HALF_RANGE = 1 << (`MKB_FENCE_W - 1);

  reg [`MKB_FENCE_W-1:0] bucket_reg[0:`MKB_IDO_BUCKETS-1];
  reg [`MKB_IDO_BUCKETS-1:0] reached_reg;
  reg [3:0] sweep_reg;

  // Look up both lanes
  wire bypass = write0_en && write0_hash == look1_hash;
  assign look0_fence = bucket_reg[look0_hash];
  assign look0_done  = reached_reg[look0_hash];
  assign look1_fence = bypass ? write0_value : bucket_reg[look1_hash];
  assign look1_done  = bypass ? 1'b0 : reached_reg[look1_hash];

  // Sweep one bucket per cycle
  wire [`MKB_FENCE_W-1:0] sweep_age = retired_cnt - bucket_reg[sweep_reg];
  wire sweep_hit = sweep_age < HALF_RANGE;

  integer b;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (b = 0; b < `MKB_IDO_BUCKETS; b = b + 1) bucket_reg[b] <= {`MKB_FENCE_W{1'b0}};
      reached_reg <= {`MKB_IDO_BUCKETS{1'b1}};
      sweep_reg   <= 4'd0;
    end else begin
      sweep_reg <= sweep_reg + 4'd1;
      if (sweep_hit) reached_reg[sweep_reg] <= 1'b1;
      if (write0_en) begin
        bucket_reg[write0_hash]  <= write0_value;
        reached_reg[write0_hash] <= 1'b0;
      end
      if (write1_en) begin
        bucket_reg[write1_hash]  <= write1_value;
        reached_reg[write1_hash] <= 1'b0;
      end
    end
  end

endmodule
