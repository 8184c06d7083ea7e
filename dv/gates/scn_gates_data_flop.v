// Simulation models of an ASAP7 flop that the RTL never resets, powering up at 0 or at 1 as in silicon.
`timescale 1ns / 10ps
primitive scn_gates_flop_zero(q, clk, d);
  output q;
  reg q;
  input clk, d;
  initial q = 1'b0;
  table
    // clk d : q : next
    (01) 0 : ? : 0;
    (01) 1 : ? : 1;
    (0x) 0 : 0 : 0;
    (0x) 1 : 1 : 1;
    (x1) 0 : 0 : 0;
    (x1) 1 : 1 : 1;
    (?0) ? : ? : -;
    (1x) ? : ? : -;
    ? (??) : ? : -;
  endtable
endprimitive

module scn_gates_data_flop_zero (
    output Q,
    input  D,
    input  CLK
);
  scn_gates_flop_zero u_flop (Q, CLK, D);
endmodule

// The flop holds the inverse of its data, so it powers up at 1
module scn_gates_data_flop_one (
    output Q,
    input  D,
    input  CLK
);
  wire data_n;
  wire state_n;
  not u_data (data_n, D);
  scn_gates_flop_zero u_flop (state_n, CLK, data_n);
  not u_state (Q, state_n);
endmodule
