// ============================================================================
// asap7_seq.v : behavioural models of the ASAP7 flip-flops for make gls
// ============================================================================
// The Verilator 5.052 model of the sequential UDP tables of the ASAP7 flops
// runs on both clock edges with the clock level as the condition and writes
// the flop state at once, so one clock edge can carry a value through
// two flops in series (a three-flop chain shows it; Icarus runs the same
// chain correctly). make gls therefore reads these models in place of the
// vendor's flip-flops. Each follows the function of the cell in the liberty
// view: the clock samples D on the rising edge, and the asynchronous set
// (SETN low) wins over the asynchronous reset (RESETN low), as the vendor
// table does. Release of one asynchronous input while the other is still
// low is not modelled: the netlist ties one of the two on every such flop.
// The combinational cells still come from the vendor models, and make
// xcheck runs the vendor flip-flops in Icarus.

module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input D, CLK;
  always @(posedge CLK) Q <= D;
endmodule

module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output reg QN;
  input D, RESETN, SETN, CLK;
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
endmodule
