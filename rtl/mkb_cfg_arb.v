// Register access arbiter

module mkb_cfg_arb (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [3:0] s_request,
    input  wire       hold,
    output reg  [3:0] m_grant
);

  reg     [1:0] last_reg;
  reg     [1:0] last_next;
  reg           found;
  reg     [1:0] index;
  integer       offset;

  // Pick the first requester after the last one served
  always @(*) begin
    m_grant = 4'b0000;
    last_next = last_reg;
    found = 1'b0;
    index = 2'd0;
    for (offset = 1; offset <= 4; offset = offset + 1) begin
      index = last_reg + offset[1:0];
      if (!found && s_request[index]) begin
        found = 1'b1;
        last_next = index;
      end
    end
    if (found && !hold) begin
      m_grant[last_next] = 1'b1;
    end else begin
      last_next = last_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= 2'd3;
    end else begin
      last_reg <= last_next;
    end
  end

endmodule
