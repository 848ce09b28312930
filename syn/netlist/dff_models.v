// Flops of the ASAP7 library for Verilator, in place of the platform's UDP models

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule
