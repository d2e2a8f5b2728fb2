// random power-up value in place of the platform model's X
module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input D, CLK;

  initial Q = $urandom;

  always @(posedge CLK) Q <= D;
endmodule
