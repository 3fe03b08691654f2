// ASAP7 flip-flops for Verilator

// Replace the UDP flip-flops of the cell library, which Verilator updates ahead of the
// nonblocking assignments of the RTL around a netlist, so RTL flops would capture a value
// one cycle early.

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);

  always @(negedge CLK) begin
    QN <= ~D;
  end

endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(negedge CLK) begin
    Q <= D;
  end

endmodule
