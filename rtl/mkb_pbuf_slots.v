// Markab-NTB posted slot records

`include "mkb_defs.vh"

module mkb_pbuf_slots (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [                  1:0] s_pa_valid,
    input  wire [ 2*`MKB_PB_SLOT_W-1:0] s_pa_slot,
    input  wire [2*`MKB_PB_UNITS_W-1:0] s_pa_units,
    input  wire [                  1:0] end_valid,
    input  wire [ 2*`MKB_PB_SLOT_W-1:0] end_slot,
    input  wire [     2*`MKB_END_W-1:0] end_status,
    input  wire                         s_pd_valid,
    input  wire [   `MKB_PB_SLOT_W-1:0] s_pd_slot,
    input  wire [        `MKB_PD_W-1:0] s_pd_desc,
    input  wire                         m_slot_pop,
    input  wire                         s_disc_valid,
    input  wire [   `MKB_PB_SLOT_W-1:0] s_disc_slot,
    input  wire                         s_odisc_valid,
    input  wire [   `MKB_PB_SLOT_W-1:0] s_odisc_slot,
    input  wire                         s_rel_valid,
    input  wire [   `MKB_PB_SLOT_W-1:0] s_rel_slot,
    input  wire [   `MKB_PB_SLOT_W-1:0] rd_slot,
    output wire [   `MKB_PB_UNIT_W+1:0] rd_start,
    output wire [       `MKB_END_W-1:0] rd_end,
    output wire                         m_slot_valid,
    output wire [   `MKB_PB_SLOT_W-1:0] m_slot_idx,
    output wire [        `MKB_PD_W-1:0] m_slot_desc,
    output wire [   `MKB_PB_UNIT_W-1:0] m_slot_unit,
    output wire [       `MKB_END_W-1:0] m_slot_end,
    output wire [     `MKB_PB_SLOT_W:0] alloc_cnt,
    output wire [     `MKB_PB_SLOT_W:0] take_cnt,
    output wire [     `MKB_PB_SLOT_W:0] head_cnt,
    output wire [   `MKB_PB_UNIT_W+1:0] unit_tail,
    output wire [   `MKB_PB_UNIT_W+1:0] unit_head,
    output wire [    `MKB_PB_SLOTS-1:0] done_flags,
    output wire                         free_valid,
    output wire [  `MKB_PB_UNITS_W-1:0] free_units,
    output wire [                  1:0] alloc_slots,
    output wire [     `MKB_PB_UNIT_W:0] alloc_units,
    output wire [                  1:0] null_slots,
    output wire [                  1:0] end_slots,
    output wire [     `MKB_PB_UNIT_W:0] end_units,
    output wire [     `MKB_PB_UNIT_W:0] null_units
);

  localparam SLOTS = `MKB_PB_SLOTS;
  localparam SW = `MKB_PB_SLOT_W;
  localparam UW = `MKB_PB_UNIT_W;
  localparam NW = `MKB_PB_UNITS_W;
  localparam EW = `MKB_END_W;

  // Record fields
  reg  [   UW+1:0] start_reg                                                      [0:SLOTS-1];
  reg  [   NW-1:0] units_reg                                                      [0:SLOTS-1];
  reg  [   EW-1:0] end_reg                                                        [0:SLOTS-1];
  reg  [SLOTS-1:0] dvalid_reg;
  reg  [SLOTS-1:0] done_reg;

  // Counters with lap bits
  reg  [     SW:0] alloc_reg;
  reg  [     SW:0] take_reg;
  reg  [     SW:0] head_reg;
  reg  [   UW+1:0] utail_reg;
  reg  [   UW+1:0] uhead_reg;

  // Allocation lanes
  wire [   SW-1:0] pa_slot0 = s_pa_slot[SW-1:0];
  wire [   SW-1:0] pa_slot1 = s_pa_slot[2*SW-1:SW];
  wire [   NW-1:0] pa_units0 = s_pa_valid[0] ? s_pa_units[NW-1:0] : {NW{1'b0}};
  wire [   NW-1:0] pa_units1 = s_pa_valid[1] ? s_pa_units[2*NW-1:NW] : {NW{1'b0}};
  wire [   UW+1:0] start1 = utail_reg + {{(UW + 2 - NW) {1'b0}}, pa_units0};

  assign alloc_slots = {1'b0, s_pa_valid[0]} + {1'b0, s_pa_valid[1]};
  assign alloc_units = {{(UW + 1 - NW) {1'b0}}, pa_units0} + {{(UW + 1 - NW) {1'b0}}, pa_units1};

  // End status lanes
  wire [SW-1:0] end_slot0 = end_slot[SW-1:0];
  wire [SW-1:0] end_slot1 = end_slot[2*SW-1:SW];
  wire [EW-1:0] end_status0 = end_status[EW-1:0];
  wire [EW-1:0] end_status1 = end_status[2*EW-1:EW];
  wire          null0 = end_valid[0] && end_status0 == `MKB_END_NULL;
  wire          null1 = end_valid[1] && end_status1 == `MKB_END_NULL;
  wire [NW-1:0] null_units0 = null0 ? units_reg[end_slot0] : {NW{1'b0}};
  wire [NW-1:0] null_units1 = null1 ? units_reg[end_slot1] : {NW{1'b0}};

  wire [NW-1:0] end_units0 = end_valid[0] ? units_reg[end_slot0] : {NW{1'b0}};
  wire [NW-1:0] end_units1 = end_valid[1] ? units_reg[end_slot1] : {NW{1'b0}};

  assign end_slots = {1'b0, end_valid[0]} + {1'b0, end_valid[1]};
  assign end_units = {{(UW + 1 - NW) {1'b0}}, end_units0} + {{(UW + 1 - NW) {1'b0}}, end_units1};
  assign null_slots = {1'b0, null0} + {1'b0, null1};
  assign null_units = {{(UW + 1 - NW) {1'b0}}, null_units0} + {{(UW + 1 - NW) {1'b0}}, null_units1};

  // Free the head slot once it is done and its end is known
  wire [SW-1:0] head_slot = head_reg[SW-1:0];
  wire          head_live = head_reg != take_reg;

  assign free_valid = head_live && done_reg[head_slot] && end_reg[head_slot] != `MKB_END_PENDING;
  assign free_units = units_reg[head_slot];

  // Slot offered to split
  wire [SW-1:0] take_slot = take_reg[SW-1:0];
  wire [SW-1:0] next_slot = take_slot + 1'b1;
  wire          offer_live = take_reg != alloc_reg;

  assign m_slot_valid = offer_live && dvalid_reg[take_slot];
  assign m_slot_idx   = take_slot;
  assign m_slot_unit  = start_reg[take_slot][UW-1:0];
  assign m_slot_end   = end_reg[take_slot];

  // Counter updates
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= {(SW + 1) {1'b0}};
      take_reg  <= {(SW + 1) {1'b0}};
      head_reg  <= {(SW + 1) {1'b0}};
      utail_reg <= {(UW + 2) {1'b0}};
      uhead_reg <= {(UW + 2) {1'b0}};
    end else begin
      alloc_reg <= alloc_reg + {{(SW - 1) {1'b0}}, alloc_slots};
      utail_reg <= utail_reg + {1'b0, alloc_units};
      if (m_slot_pop) begin
        take_reg <= take_reg + 1'b1;
      end
      if (free_valid) begin
        head_reg  <= head_reg + 1'b1;
        uhead_reg <= uhead_reg + {{(UW + 2 - NW) {1'b0}}, free_units};
      end
    end
  end

  // Descriptor store
  // The RAM is read every cycle at the slot offered in the next cycle. A descriptor written to
  // that slot in the same cycle comes from the bypass register instead, so a descriptor written
  // in one cycle is offered in the next.
  localparam DESC_RAM_W = 256;

  wire [        SW-1:0] desc_raddr = m_slot_pop ? next_slot : take_slot;
  // The macro tiling rounds the width up to 256, and the pad bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESC_RAM_W-1:0] desc_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   desc_byp_valid_reg;
  reg  [ `MKB_PD_W-1:0] desc_byp_reg;

  mkb_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(DESC_RAM_W)
  ) u_desc (
      .clk  (clk),
      .we   (s_pd_valid),
      .waddr(s_pd_slot),
      .wdata({{(DESC_RAM_W - `MKB_PD_W) {1'b0}}, s_pd_desc}),
      .re   (1'b1),
      .raddr(desc_raddr),
      .rdata(desc_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_byp_valid_reg <= 1'b0;
    end else begin
      desc_byp_valid_reg <= s_pd_valid && s_pd_slot == desc_raddr;
    end
  end

  always @(posedge clk) begin
    if (s_pd_valid) begin
      desc_byp_reg <= s_pd_desc;
    end
  end

  assign m_slot_desc = desc_byp_valid_reg ? desc_byp_reg : desc_rdata[`MKB_PD_W-1:0];

  // Record writes
  always @(posedge clk) begin
    if (s_pa_valid[0]) begin
      start_reg[pa_slot0] <= utail_reg;
      units_reg[pa_slot0] <= pa_units0;
    end
    if (s_pa_valid[1]) begin
      start_reg[pa_slot1] <= start1;
      units_reg[pa_slot1] <= pa_units1;
    end
  end

  // Flags, cleared when the slot is freed
  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      dvalid_reg <= {SLOTS{1'b0}};
      done_reg   <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        end_reg[s] <= `MKB_END_PENDING;
      end
    end else begin
      if (free_valid) begin
        dvalid_reg[head_slot] <= 1'b0;
        done_reg[head_slot]   <= 1'b0;
        end_reg[head_slot]    <= `MKB_END_PENDING;
      end
      if (s_pd_valid) begin
        dvalid_reg[s_pd_slot] <= 1'b1;
      end
      if (end_valid[0]) begin
        end_reg[end_slot0] <= end_status0;
      end
      if (end_valid[1]) begin
        end_reg[end_slot1] <= end_status1;
      end
      if (s_disc_valid) begin
        done_reg[s_disc_slot] <= 1'b1;
      end
      if (s_odisc_valid) begin
        done_reg[s_odisc_slot] <= 1'b1;
      end
      if (s_rel_valid) begin
        done_reg[s_rel_slot] <= 1'b1;
      end
    end
  end

  assign rd_start = start_reg[rd_slot];
  assign rd_end = end_reg[rd_slot];
  assign alloc_cnt = alloc_reg;
  assign take_cnt = take_reg;
  assign head_cnt = head_reg;
  assign unit_tail = utail_reg;
  assign unit_head = uhead_reg;
  assign done_flags = done_reg;

endmodule
