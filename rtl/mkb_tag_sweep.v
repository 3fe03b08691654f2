// Markab-NTB tracker timebase and sweep lane

`include "mkb_defs.vh"

module mkb_tag_sweep #(
    parameter TAGS = `MKB_TAGS,
    parameter US_CYCLES = 400,
    parameter TICK_CYCLES = `MKB_TICK_CYCLES
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`MKB_STAMP_W-1:0] timeout_ticks,
    input  wire [            31:0] quarantine_us,
    input  wire [        TAGS-1:0] ent_quar,
    input  wire [        TAGS-1:0] ent_stamped,
    input  wire [      2*TAGS-1:0] ent_gen,
    input  wire                    alloc_fire,
    input  wire [  `MKB_TAG_W-1:0] alloc_tag,
    input  wire [`MKB_STAMP_W-1:0] alloc_stamp,
    output wire [`MKB_STAMP_W-1:0] now_stamp,
    output wire [             1:0] gen_now,
    output reg                     visit_valid,
    output reg  [  `MKB_TAG_W-1:0] visit_tag,
    output reg                     visit_expired,
    output reg                     visit_over,
    output reg                     visit_cor,
    output reg                     visit_uncor
);

  localparam IW = $clog2(TAGS);
  localparam [31:0] INDEX_LAST_WIDE = TAGS - 1;
  localparam [7:0] INDEX_LAST = INDEX_LAST_WIDE[7:0];
  localparam integer TICK_W = TICK_CYCLES > 1 ? $clog2(TICK_CYCLES) : 1;
  localparam [31:0] TICK_LAST_WIDE = TICK_CYCLES - 1;
  localparam [TICK_W-1:0] TICK_LAST = TICK_LAST_WIDE[TICK_W-1:0];
  localparam integer US_W = US_CYCLES > 1 ? $clog2(US_CYCLES) : 1;
  localparam [31:0] US_LAST_WIDE = US_CYCLES - 1;
  localparam [US_W-1:0] US_LAST = US_LAST_WIDE[US_W-1:0];

  // Count ticks
  reg [TICK_W-1:0] tick_reg;
  reg [`MKB_STAMP_W-1:0] stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg  <= {TICK_W{1'b0}};
      stamp_reg <= {`MKB_STAMP_W{1'b0}};
    end else if (tick_reg == TICK_LAST) begin
      tick_reg  <= {TICK_W{1'b0}};
      stamp_reg <= stamp_reg + 1'b1;
    end else begin
      tick_reg <= tick_reg + 1'b1;
    end
  end

  assign now_stamp = stamp_reg;

  // Count microseconds and quarantine generations. A period of 0 us is
  // taken as 1 us, because a generation must outlast one sweep round (TAGS
  // cycles) or the 2-bit age of an entry could wrap before its visit. For the
  // same reason US_CYCLES must be at least TAGS.
  reg [US_W-1:0] prescale_reg;
  reg [31:0] us_count_reg;
  reg [31:0] period_last_reg;
  reg [1:0] gen_reg;
  wire us_tick = prescale_reg == US_LAST;

  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= {US_W{1'b0}};
      us_count_reg <= 32'd0;
      period_last_reg <= 32'd0;
      gen_reg <= 2'd0;
    end else begin
      prescale_reg <= us_tick ? {US_W{1'b0}} : prescale_reg + 1'b1;
      period_last_reg <= quarantine_us == 32'd0 ? 32'd0 : quarantine_us - 32'd1;
      if (us_tick) begin
        if (us_count_reg >= period_last_reg) begin
          us_count_reg <= 32'd0;
          gen_reg <= gen_reg + 2'd1;
        end else begin
          us_count_reg <= us_count_reg + 32'd1;
        end
      end
    end
  end

  assign gen_now = gen_reg;

  // Step down through the entries. The free search hands out tags upward, so a
  // burst of reads that time out together is met within half a round.
  reg [7:0] index_reg;

  always @(posedge clk) begin
    if (!rst_n) index_reg <= 8'd0;
    else index_reg <= index_reg == 8'd0 ? INDEX_LAST : index_reg - 8'd1;
  end

  // Read the stamp copy at the index
  wire [`MKB_STAMP_W-1:0] ram_stamp;
  wire stamp_cor;
  wire stamp_uncor;

  mkb_tag_ram #(
      .DEPTH(TAGS),
      .WIDTH(`MKB_STAMP_W)
  ) u_stamp (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc_fire),
      .waddr(alloc_tag[IW-1:0]),
      .wdata(alloc_stamp),
      .raddr(index_reg[IW-1:0]),
      .rdata(ram_stamp),
      .rd_cor(stamp_cor),
      .rd_uncor(stamp_uncor)
  );

  // Read the entry. The read registers load during reset too, so the first
  // visit after reset is of a defined, idle entry. A flop that only marks the
  // end of reset would take its input from rst_n alone and have no timed path.
  reg [7:0] read_tag_reg;
  reg read_quar_reg;
  reg [1:0] read_gen_reg;
  reg read_kill_reg;
  reg read_stamped_reg;

  always @(posedge clk) begin
    read_tag_reg <= index_reg;
    read_quar_reg <= ent_quar[index_reg[IW-1:0]];
    read_gen_reg <= ent_gen[2*index_reg[IW-1:0]+:2];
    read_kill_reg <= alloc_fire && alloc_tag == index_reg;
    read_stamped_reg <= ent_stamped[index_reg[IW-1:0]];
  end

  // Test the age. A tag handed out again since its stamp was read drops the
  // visit, because the stamp and generation belong to the old owner. A stamp
  // that cannot be corrected expires the entry.
  wire [`MKB_STAMP_W-1:0] age = now_stamp - ram_stamp;
  wire [1:0] gen_age = gen_reg - read_gen_reg;
  wire gen_over = gen_age >= 2'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      visit_valid <= 1'b0;
    end else begin
      visit_valid <= !read_kill_reg && !(alloc_fire && alloc_tag == read_tag_reg);
    end
    visit_tag <= read_tag_reg;
    visit_expired <= age > timeout_ticks || stamp_uncor;
    visit_over <= read_quar_reg && gen_over;
    visit_cor <= read_stamped_reg && stamp_cor;
    visit_uncor <= read_stamped_reg && stamp_uncor;
  end

endmodule
