// Transmit credit ledger of one class

`include "mkb_defs.vh"

module mkb_order_ledger #(
    parameter [`MKB_CLASS_W-1:0] CLASS = `MKB_CLASS_P
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire [ `MKB_FC_HDR_W-1:0] s_limit_hdr,
    input  wire [`MKB_FC_DATA_W-1:0] s_limit_data,
    input  wire                      s_inf_hdr,
    input  wire                      s_inf_data,
    input  wire                      refund_valid,
    input  wire [  `MKB_CLASS_W-1:0] refund_class,
    input  wire [ `MKB_FC_HDR_W-1:0] refund_hdr,
    input  wire [`MKB_FC_DATA_W-1:0] refund_data,
    input  wire [`MKB_FC_DATA_W-1:0] need_quot,
    input  wire                      need_rem,
    input  wire                      charge,
    input  wire [`MKB_FC_DATA_W-1:0] charge_data,
    output wire                      hdr_ok,
    output wire                      data_ok,
    output wire [ `MKB_FC_HDR_W-1:0] limit_hdr,
    output wire [`MKB_FC_DATA_W-1:0] limit_data,
    output wire                      inf_hdr,
    output wire                      inf_data,
    output wire [ `MKB_FC_HDR_W-1:0] consumed_hdr,
    output wire [`MKB_FC_DATA_W-1:0] consumed_data
);

  reg  [ `MKB_FC_HDR_W-1:0] limit_hdr_reg;
  reg  [`MKB_FC_DATA_W-1:0] limit_data_reg;
  reg                       inf_hdr_reg;
  reg                       inf_data_reg;
  reg  [ `MKB_FC_HDR_W-1:0] consumed_hdr_reg;
  reg  [`MKB_FC_DATA_W-1:0] consumed_data_reg;
  wire                      refund_own;
  wire [ `MKB_FC_HDR_W-1:0] refund_hdr_own;
  wire [`MKB_FC_DATA_W-1:0] refund_data_own;

  // Register the limits
  // Limits only grow while the link is up, so a one-cycle-old limit is safe
  // and keeps the port off the selection path.
  always @(posedge clk) begin
    limit_hdr_reg  <= s_limit_hdr;
    limit_data_reg <= s_limit_data;
    inf_hdr_reg    <= s_inf_hdr;
    inf_data_reg   <= s_inf_data;
  end

  // Check the head
  mkb_order_credit #(
      .WIDTH(`MKB_FC_HDR_W)
  ) u_credit_hdr (
      .limit(limit_hdr_reg),
      .consumed(consumed_hdr_reg),
      .need_quot({`MKB_FC_HDR_W{1'b0}}),
      .need_rem(1'b1),
      .infinite(inf_hdr_reg),
      .ok(hdr_ok)
  );

  mkb_order_credit #(
      .WIDTH(`MKB_FC_DATA_W)
  ) u_credit_data (
      .limit(limit_data_reg),
      .consumed(consumed_data_reg),
      .need_quot(need_quot),
      .need_rem(need_rem),
      .infinite(inf_data_reg),
      .ok(data_ok)
  );

  // Charge at selection, take back refunds
  assign refund_own = refund_valid & (refund_class == CLASS);
  assign refund_hdr_own = refund_own ? refund_hdr : {`MKB_FC_HDR_W{1'b0}};
  assign refund_data_own = refund_own ? refund_data : {`MKB_FC_DATA_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      consumed_hdr_reg  <= {`MKB_FC_HDR_W{1'b0}};
      consumed_data_reg <= {`MKB_FC_DATA_W{1'b0}};
    end else begin
      consumed_hdr_reg <= consumed_hdr_reg + {{(`MKB_FC_HDR_W - 1) {1'b0}}, charge}
          - refund_hdr_own;
      consumed_data_reg <= consumed_data_reg
          + (charge ? charge_data : {`MKB_FC_DATA_W{1'b0}})
          - refund_data_own;
    end
  end

  assign limit_hdr = limit_hdr_reg;
  assign limit_data = limit_data_reg;
  assign inf_hdr = inf_hdr_reg;
  assign inf_data = inf_data_reg;
  assign consumed_hdr = consumed_hdr_reg;
  assign consumed_data = consumed_data_reg;

endmodule
