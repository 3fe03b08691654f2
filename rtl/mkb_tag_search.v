// Markab-NTB tracker region-then-block search

module mkb_tag_search #(
    parameter TAGS   = 256,
    parameter ROUNDS = 0
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [TAGS-1:0] candidates,
    input  wire            enable,
    output wire            pick_valid,
    output wire [     7:0] pick_index
);

  integer i;

  // Hold back the candidates already picked in this round. A round ends when
  // every candidate left has been picked in it, so no candidate waits for a
  // second pick of any other tag.
  wire [TAGS-1:0] eligible;
  genvar g;

  generate
    if (ROUNDS != 0) begin : g_rounds
      reg  [TAGS-1:0] served_reg;
      reg             round_end_reg;
      wire [    31:0] pick_block_hit;
      wire [     7:0] pick_entry_hit;
      wire [TAGS-1:0] pick_hit;

      assign eligible = candidates & ~served_reg;

      // Decode the pick
      for (g = 0; g < 32; g = g + 1) begin : g_block_hit
        assign pick_block_hit[g] = pick_valid && pick_index[7:3] == g;
      end
      for (g = 0; g < 8; g = g + 1) begin : g_entry_hit
        assign pick_entry_hit[g] = pick_index[2:0] == g;
      end
      for (g = 0; g < TAGS; g = g + 1) begin : g_pick_hit
        assign pick_hit[g] = pick_block_hit[g/8] && pick_entry_hit[g%8];
      end

      // Start a new round one cycle after the eligible set ran empty
      always @(posedge clk) begin
        if (!rst_n) begin
          served_reg    <= {TAGS{1'b0}};
          round_end_reg <= 1'b0;
        end else begin
          served_reg    <= (round_end_reg ? {TAGS{1'b0}} : served_reg) | pick_hit;
          round_end_reg <= ~|eligible;
        end
      end
    end else begin : g_plain
      assign eligible = candidates;
    end
  endgenerate

  // Pad to the full tag space
  wire [255:0] candidates_wide;

  generate
    for (g = 0; g < 256; g = g + 1) begin : g_pad
      if (g < TAGS) begin : g_used
        assign candidates_wide[g] = eligible[g];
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
