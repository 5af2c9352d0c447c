// ASAP7 flop models for Verilator

// The platform's flop models are UDP tables, which Verilator 5.052 evaluates in the same step as the
// clock edge, so a flop can take the new output of the flop before it (three DFFHQx4 in a chain
// shifted two stages on one edge). These update through nonblocking assignments instead, as the
// platform's own dff.v does for DFFHQN. Only the flop types that synthesis uses are given.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);

  // Reset wins over set, as in the platform's table
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!RESETN) QN <= 1'b1;
    else if (!SETN) QN <= 1'b0;
    else QN <= ~D;

endmodule
