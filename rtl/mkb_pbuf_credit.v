// Markab-NTB posted credit counter

module mkb_pbuf_credit #(
    parameter FREE_W  = 11,
    parameter ADV_W   = 12,
    parameter RET_W   = 7,
    parameter RESERVE = 32,
    parameter MINIMUM = 32,
    parameter MAXIMUM = 992
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              down,
    input  wire              reopen,
    input  wire              taken,
    input  wire [FREE_W-1:0] free,
    input  wire [FREE_W-1:0] consume,
    input  wire [FREE_W-1:0] give_back,
    input  wire [FREE_W-1:0] withheld,
    input  wire [FREE_W-1:0] dropped,
    output wire [ RET_W-1:0] ret,
    output wire [ ADV_W-1:0] adv,
    output wire [ ADV_W-1:0] start,
    output wire [      13:0] owed,
    output wire [      13:0] allowed,
    output wire              exposed,
    output wire              init
);

  localparam VALUE_W = 14;
  localparam signed [VALUE_W-1:0] RESERVE_VALUE = RESERVE;
  localparam signed [VALUE_W-1:0] MIN = MINIMUM;
  localparam signed [VALUE_W-1:0] MAX = MAXIMUM;
  localparam signed [VALUE_W-1:0] PORT_MAX = (1 << RET_W) - 1;

  reg down_prev_reg;
  reg open_reg;
  reg signed [VALUE_W-1:0] owed_reg;
  reg [ADV_W-1:0] adv_reg;
  reg [RET_W-1:0] ret_reg;
  reg signed [VALUE_W-1:0] debt_reg;

  wire signed [VALUE_W-1:0] free_ext = $signed({{(VALUE_W - FREE_W) {1'b0}}, free});
  wire signed [VALUE_W-1:0] consume_ext = $signed({{(VALUE_W - FREE_W) {1'b0}}, consume});
  wire signed [VALUE_W-1:0] spare = free_ext - RESERVE_VALUE;

  // Clamp the advertisement to the space left after this cycle's allocations
  // Only the old link allocates while the advertisement is recomputed, and its writes were
  // never counted by the next link's partner, so they lower the advertisement and not owed.
  wire signed [VALUE_W-1:0] spare_init = spare - consume_ext;
  wire signed [VALUE_W-1:0] spare_capped = (spare_init > MAX) ? MAX : spare_init;
  wire signed [VALUE_W-1:0] clamped = (spare_capped < MIN) ? MIN : spare_capped;

  // Returns also hold back what TLPs with a pending end consumed. A nullified
  // end hands that consumption back to the partner while its space stays
  // occupied until the slot is freed, so it must not be granted twice.
  wire signed [VALUE_W-1:0] withheld_ext = $signed({{(VALUE_W - FREE_W) {1'b0}}, withheld});
  wire signed [VALUE_W-1:0] usable = spare - withheld_ext;
  wire signed [VALUE_W-1:0] capped = (usable > MAX) ? MAX : usable;

  // Return what the cap allows above what the partner already holds
  wire signed [VALUE_W-1:0] headroom = capped - owed_reg;
  wire signed [VALUE_W-1:0] give = (headroom <= 0) ? {VALUE_W{1'b0}} : ((headroom > PORT_MAX) ? PORT_MAX : headroom);

  wire signed [VALUE_W-1:0] give_back_ext = $signed({{(VALUE_W - FREE_W) {1'b0}}, give_back});

  // Charge TLPs dropped at ingress
  // The partner counted them, so owed falls by their credits. The charge is taken only down to
  // zero and the rest waits as debt, because owed can dip below zero for a few cycles after a
  // nullified TLP until its give-back arrives.
  wire signed [VALUE_W-1:0] dropped_ext = $signed({{(VALUE_W - FREE_W) {1'b0}}, dropped});
  wire signed [VALUE_W-1:0] debt_total = debt_reg + dropped_ext;
  wire signed [VALUE_W-1:0] owed_floor = (owed_reg < 0) ? {VALUE_W{1'b0}} : owed_reg;
  wire signed [VALUE_W-1:0] charge = (debt_reg > owed_floor) ? owed_floor : debt_reg;

  // Hold returns while down and in the cycle down falls
  assign init = down || down_prev_reg;

  // Fix the advertisement once the partner can have taken it
  // The data link layer may take the values in any cycle in which init_valid is high, so they
  // stay as they are from the first such cycle until the side goes down again. Space freed after
  // that is returned once the flush has ended, and not while the advertisement is still open.
  // rx loads owed in every cycle of down and in the cycle after, so the values are recomputed
  // only while down and owed holds still in that last cycle.
  wire open_next = reopen || (open_reg && !taken);
  wire refresh = down && open_next;
  wire signed [VALUE_W-1:0] give_now = open_reg ? {VALUE_W{1'b0}} : give;

  // Reset to the advertisement of an empty buffer. A link that stays up across rst_n keeps the
  // partner's credits, and the buffer is empty after reset, so the partner holds exactly that.
  // A link that is down at reset recomputes both from the free space before it comes up.
  always @(posedge clk) begin
    if (!rst_n) begin
      down_prev_reg <= 1'b1;
      open_reg      <= 1'b1;
      owed_reg      <= MAX;
      debt_reg      <= {VALUE_W{1'b0}};
      adv_reg       <= MAX[ADV_W-1:0];
      ret_reg       <= {RET_W{1'b0}};
    end else begin
      down_prev_reg <= down;
      open_reg      <= open_next;
      if (refresh) begin
        owed_reg <= clamped;
        adv_reg  <= clamped[ADV_W-1:0];
        ret_reg  <= {RET_W{1'b0}};
        debt_reg <= {VALUE_W{1'b0}};
      end else if (init) begin
        ret_reg  <= {RET_W{1'b0}};
        debt_reg <= {VALUE_W{1'b0}};
      end else begin
        owed_reg <= owed_reg + give_now - consume_ext + give_back_ext - charge;
        ret_reg  <= give_now[RET_W-1:0];
        debt_reg <= debt_total - charge;
      end
    end
  end

  // Flag credits that reach into the reserve
  // Returns keep owed within the free space less the reserve. A nullified TLP breaks that, because
  // its space stays held while its credits go back to the partner.
  assign exposed = !init && owed_reg > spare;

  // Drive returns straight from the register
  // The register is cleared from the first cycle of down, so a return computed in the cycle
  // before can still show in that cycle. The data link layer ignores it while the link is down,
  // and the next advertisement is computed from the free space, so no credit is lost. Gating it
  // with down would put the flush on the path to the chip's credit return port.
  assign ret = ret_reg;
  assign adv = adv_reg;
  assign start = owed_reg[ADV_W-1:0];
  assign owed = owed_reg;
  assign allowed = capped;

endmodule
