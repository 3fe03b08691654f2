// Markab-NTB tracker region-then-block search

module mkb_tag_search #(
    parameter TAGS = 256
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [TAGS-1:0] candidates,
    input  wire         enable,
    output wire         pick_valid,
    output wire [  7:0] pick_index
);

  integer i;

  // Pad to the full tag space
  wire [255:0] candidates_wide;
  genvar g;

  generate
    for (g = 0; g < 256; g = g + 1) begin : g_pad
      if (g < TAGS) begin : g_used
        assign candidates_wide[g] = candidates[g];
      end else begin : g_unused
        assign candidates_wide[g] = 1'b0;
      end
    end
  endgenerate

  // Summarize every block of 8
  reg [31:0] block_any_reg;
  reg [31:0] block_any;

  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      block_any[i] = |candidates_wide[8*i+:8];
    end
  end

  // Mask the blocks whose picks are still in flight. Their summary can be
  // two picks stale, so a block with one candidate left would otherwise be
  // chosen again and come up empty. A block chosen without a pick stays open,
  // because picks enabled every third cycle would otherwise always land on
  // the same block of the rotation and starve the two below it.
  reg        stage_valid_reg;
  reg [ 4:0] stage_block_reg;
  reg        prior_valid_reg;
  reg [ 4:0] prior_block_reg;
  reg [31:0] open_blocks;

  always @(*) begin
    open_blocks = block_any_reg;
    if (pick_valid) open_blocks[stage_block_reg] = 1'b0;
    if (prior_valid_reg) open_blocks[prior_block_reg] = 1'b0;
  end

  // Pick a region, then a block inside it
  reg [3:0] region_any;
  reg [1:0] region;
  reg       region_found;
  reg [7:0] region_blocks;
  reg [2:0] block;

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      region_any[i] = |open_blocks[8*i+:8];
    end
    region_found = |region_any;
    region = 2'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      if (region_any[i]) region = i[1:0];
    end
    region_blocks = open_blocks[8*region+:8];
    block = 3'd0;
    for (i = 7; i >= 0; i = i - 1) begin
      if (region_blocks[i]) block = i[2:0];
    end
  end

  // Pick the entry from the live candidates of the chosen block
  wire [7:0] block_bits = candidates_wide[8*stage_block_reg+:8];
  reg  [2:0] entry;

  always @(*) begin
    entry = 3'd0;
    for (i = 7; i >= 0; i = i - 1) begin
      if (block_bits[i]) entry = i[2:0];
    end
  end

  assign pick_valid = stage_valid_reg && enable && |block_bits;
  assign pick_index = {stage_block_reg, entry};

  // Advance the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      block_any_reg   <= 32'd0;
      stage_valid_reg <= 1'b0;
      stage_block_reg <= 5'd0;
      prior_valid_reg <= 1'b0;
      prior_block_reg <= 5'd0;
    end else begin
      block_any_reg   <= block_any;
      stage_valid_reg <= region_found;
      stage_block_reg <= {region, block};
      prior_valid_reg <= pick_valid;
      prior_block_reg <= stage_block_reg;
    end
  end

endmodule
