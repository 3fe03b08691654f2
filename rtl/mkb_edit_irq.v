// Interrupt and error message source

`include "mkb_defs.vh"

module mkb_edit_irq (
    input wire clk,
    input wire rst_n,
    input wire down,
    input wire usable,
    input wire [15:0] own_id,
    input wire [`MKB_FENCE_W-1:0] retired_cnt,
    input wire s_msi_valid,
    output wire s_msi_ready,
    input wire [63:0] s_msi_addr,
    input wire [31:0] s_msi_data,
    input wire s_msi_fenced,
    input wire [`MKB_FENCE_W-1:0] s_msi_fence,
    input wire [4:0] s_msi_vector,
    input wire s_msg_valid,
    output wire s_msg_ready,
    input wire [7:0] s_msg_code,
    output wire m_valid,
    input wire m_take,
    output wire [`MKB_Q_W-1:0] m_rec
);

  // Table addresses are DW aligned.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] unused_addr = s_msi_addr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Holding registers
  reg msg_valid_reg;
  reg [7:0] msg_code_reg;
  reg msi_valid_reg;
  reg msi_reached_reg;
  reg [61:0] msi_addr_reg;
  reg [31:0] msi_data_reg;
  reg [`MKB_FENCE_W-1:0] msi_fence_reg;
  reg [4:0] msi_vector_reg;
  reg msi_fenced_reg;

  // Accept one of each kind, and everything while down
  assign s_msg_ready = down || !msg_valid_reg;
  assign s_msi_ready = down || !msi_valid_reg;

  wire msg_fire = s_msg_valid && s_msg_ready;
  wire msi_fire = s_msi_valid && s_msi_ready;

  // Register usable where it enters
  // It reaches the posted ready of mkb_edit otherwise. A write taken in the
  // cycle in which the side stops being usable is discarded by mkb_order,
  // which hands its vector back to mkb_db.
  reg  usable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      usable_reg <= 1'b0;
    end else begin
      usable_reg <= usable;
    end
  end

  // Alternate messages with writes whose fence is reached
  // An MSI-X write waits here while its side is not usable, so it is sent
  // once the side is usable again. Error messages are not held.
  reg  msi_turn_reg;

  wire msi_go = msi_valid_reg && msi_reached_reg && usable_reg;
  wire pick_msg = msg_valid_reg && !(msi_go && msi_turn_reg);
  wire take_msg = m_take && pick_msg;
  wire take_msi = m_take && !pick_msg;

  always @(posedge clk) begin
    if (!rst_n) begin
      msi_turn_reg <= 1'b0;
    end else if (m_take) begin
      msi_turn_reg <= pick_msg;
    end
  end

  // Leave the down gate to the caller, so that no ready above waits on it
  assign m_valid = msg_valid_reg || msi_go;

  // A down drops whatever is held or offered
  always @(posedge clk) begin
    if (!rst_n) begin
      msg_valid_reg <= 1'b0;
      msi_valid_reg <= 1'b0;
    end else begin
      msg_valid_reg <= !down && (msg_fire || (msg_valid_reg && !take_msg));
      msi_valid_reg <= !down && (msi_fire || (msi_valid_reg && !take_msi));
    end
  end

  // Capture the offered record
  always @(posedge clk) begin
    if (msg_fire) msg_code_reg <= s_msg_code;
    if (msi_fire) begin
      msi_addr_reg   <= s_msi_addr[63:2];
      msi_data_reg   <= s_msi_data;
      msi_fence_reg  <= s_msi_fence;
      msi_vector_reg <= s_msi_vector;
      msi_fenced_reg <= s_msi_fenced;
    end
  end

  // Latch the fence once reached
  // Only the sign of the distance is used. The flag stays set, so a write held
  // past half the count range cannot fall back to waiting.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MKB_FENCE_W-1:0] msi_age = retired_cnt - msi_fence_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      msi_reached_reg <= 1'b0;
    end else if (msi_fire) begin
      msi_reached_reg <= !s_msi_fenced;
    end else if (msi_valid_reg && !msi_age[`MKB_FENCE_W-1]) begin
      msi_reached_reg <= 1'b1;
    end
  end

  // Build error message header
  wire [31:0] msg_dw0 = {`MKB_FMT_4DW, `MKB_TYPE_MSG_RC, 24'd0};
  wire [31:0] msg_dw1 = {own_id, 8'd0, msg_code_reg};

  // Build MSI-X write header
  wire msi_wide = |msi_addr_reg[61:30];
  reg [31:0] msi_dw0;
  always @(*) begin
    msi_dw0 = 32'd0;
    msi_dw0[`MKB_H_FMT] = msi_wide ? `MKB_FMT_4DW_D : `MKB_FMT_3DW_D;
    msi_dw0[`MKB_H_TYPE] = `MKB_TYPE_MEM;
    msi_dw0[`MKB_H_LEN] = 10'd1;
  end

  wire [31:0] msi_dw1 = {own_id, 8'd0, 4'b0000, 4'b1111};
  wire [31:0] msi_dw2 = msi_wide ? msi_addr_reg[61:30] : {msi_addr_reg[29:0], 2'b00};
  wire [31:0] msi_dw3 = msi_wide ? {msi_addr_reg[29:0], 2'b00} : 32'd0;

  // Put data byte 0 first on the wire, as a register read returns it
  wire [31:0] msi_wire = {
    msi_data_reg[7:0], msi_data_reg[15:8], msi_data_reg[23:16], msi_data_reg[31:24]
  };

  // Assemble the entry
  reg [`MKB_Q_W-1:0] entry;
  always @(*) begin
    entry = {`MKB_Q_W{1'b0}};
    entry[`MKB_Q_KIND] = `MKB_KIND_TLP;
    entry[`MKB_Q_FDONE] = 1'b1;
    if (pick_msg) begin
      entry[`MKB_Q_HDR]  = {64'd0, msg_dw1, msg_dw0};
      entry[`MKB_Q_HPAR] = {2'b00, ^msg_dw1, ^msg_dw0};
      entry[`MKB_Q_SRC]  = `MKB_SRC_NONE;
    end else begin
      entry[`MKB_Q_HDR] = {msi_dw3, msi_dw2, msi_dw1, msi_dw0};
      entry[`MKB_Q_HPAR] = {^msi_dw3, ^msi_dw2, ^msi_dw1, ^msi_dw0};
      entry[`MKB_Q_DATA] = {32'd0, msi_wire};
      entry[`MKB_Q_MSI_VECTOR] = msi_vector_reg;
      entry[`MKB_Q_MSI_FENCED] = msi_fenced_reg;
      entry[`MKB_Q_SRC] = `MKB_SRC_INLINE;
    end
  end

  assign m_rec = entry;

endmodule
