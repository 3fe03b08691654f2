// Markab-NTB non-posted receive credits

`include "mkb_defs.vh"

module mkb_xlat_npc (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           quiet,
    input  wire                           push_valid,
    input  wire [                    1:0] push_npd,
    input  wire                           lcpl_done,
    input  wire                           npret_valid,
    input  wire                           direct_valid,
    input  wire [                    1:0] direct_npd,
    input  wire [                    1:0] drop_valid,
    input  wire [                    1:0] drop_posted,
    input  wire [2*`MKB_DROP_UNITS_W-1:0] drop_units,
    output wire [     `MKB_FC_HRET_W-1:0] nph_ret,
    output wire [     `MKB_FC_DRET_W-1:0] npd_ret,
    output wire                           empty,
    output wire                           full
);

  localparam DEPTH = 32;
  localparam PTR_W = 5;
  localparam OWED_H_W = 8;
  localparam OWED_D_W = 12;
  localparam [OWED_H_W-1:0] NPH_RET_MAX = (1 << `MKB_FC_HRET_W) - 1;
  localparam [OWED_D_W-1:0] NPD_RET_MAX = (1 << `MKB_FC_DRET_W) - 1;

  reg [1:0] npd_fifo_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W:0] count_reg;
  reg [OWED_H_W-1:0] owed_nph_reg;
  reg [OWED_D_W-1:0] owed_npd_reg;
  reg [`MKB_FC_HRET_W-1:0] nph_ret_reg;
  reg [`MKB_FC_DRET_W-1:0] npd_ret_reg;

  wire pop = lcpl_done & (count_reg != 0);
  wire push = push_valid & (count_reg != DEPTH);
  wire [1:0] pop_npd = npd_fifo_reg[head_reg];

  // Queue the data credits of each completion handed to edit
  always @(posedge clk) begin
    if (push) begin
      npd_fifo_reg[tail_reg] <= push_npd;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
    end
  end

  // Add up what is owed this cycle
  wire drop0 = drop_valid[0] & ~drop_posted[0];
  wire drop1 = drop_valid[1] & ~drop_posted[1];
  // A forwarded read returns its header credit when it leaves the read queue, and it has no data
  wire [OWED_H_W-1:0] add_nph = {{(OWED_H_W - 1) {1'b0}}, pop} +
      {{(OWED_H_W - 1) {1'b0}}, direct_valid} + {{(OWED_H_W - 1) {1'b0}}, drop0} +
      {{(OWED_H_W - 1) {1'b0}}, drop1} + {{(OWED_H_W - 1) {1'b0}}, npret_valid};
  wire [OWED_D_W-1:0] add_npd = {{(OWED_D_W - 2) {1'b0}}, pop ? pop_npd : 2'd0} +
      {{(OWED_D_W - 2) {1'b0}}, direct_valid ? direct_npd : 2'd0} +
      {{(OWED_D_W - `MKB_DROP_UNITS_W) {1'b0}}, drop0 ? drop_units[`MKB_DROP_UNITS_W-1:0] :
       {`MKB_DROP_UNITS_W{1'b0}}} +
      {{(OWED_D_W - `MKB_DROP_UNITS_W) {1'b0}}, drop1 ?
       drop_units[2*`MKB_DROP_UNITS_W-1:`MKB_DROP_UNITS_W] : {`MKB_DROP_UNITS_W{1'b0}}};
  wire [OWED_H_W-1:0] total_nph = owed_nph_reg + add_nph;
  wire [OWED_D_W-1:0] total_npd = owed_npd_reg + add_npd;
  wire [OWED_H_W-1:0] give_nph = (total_nph > NPH_RET_MAX) ? NPH_RET_MAX : total_nph;
  wire [OWED_D_W-1:0] give_npd = (total_npd > NPD_RET_MAX) ? NPD_RET_MAX : total_npd;

  // Return at most a port's worth per cycle and carry the rest
  // Returns that belong to a link that went down are swallowed, because the
  // partner restarts its accounting at the next initialization.
  always @(posedge clk) begin
    if (!rst_n || quiet) begin
      owed_nph_reg <= {OWED_H_W{1'b0}};
      owed_npd_reg <= {OWED_D_W{1'b0}};
      nph_ret_reg  <= {`MKB_FC_HRET_W{1'b0}};
      npd_ret_reg  <= {`MKB_FC_DRET_W{1'b0}};
    end else begin
      owed_nph_reg <= total_nph - give_nph;
      owed_npd_reg <= total_npd - give_npd;
      nph_ret_reg  <= give_nph[`MKB_FC_HRET_W-1:0];
      npd_ret_reg  <= give_npd[`MKB_FC_DRET_W-1:0];
    end
  end

  assign nph_ret = nph_ret_reg;
  assign npd_ret = npd_ret_reg;
  assign empty   = (count_reg == 0);
  assign full    = (count_reg == DEPTH);

  // Only the low bits of a capped return reach the port
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, give_nph[OWED_H_W-1:`MKB_FC_HRET_W], give_npd[OWED_D_W-1:`MKB_FC_DRET_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
