// Flop models with a random start state

// The start bit enters the table as an input that leaves X at time 0. An always block
// per flop would be simpler, but Icarus then spends more than 20 minutes unlinking
// events from the clock net and does not finish the whole netlist. The clock edge out
// of X at time 0 is not sampled, so that the start state survives it.
`timescale 1ns/10ps

primitive sk_gls_dff_pos (q, clk, d, start);
  output q;
  reg q;
  input clk, d, start;

  table
    ?    ?  (x0) : ? : 0;
    ?    ?  (x1) : ? : 1;
    (01) 0  ?    : ? : 0;
    (01) 1  ?    : ? : 1;
    (10) ?  ?    : ? : -;
    (x?) ?  ?    : ? : -;
    (?x) ?  ?    : ? : -;
    ?    *  ?    : ? : -;
  endtable
endprimitive

primitive sk_gls_dff_neg (q, clk, d, start);
  output q;
  reg q;
  input clk, d, start;

  table
    ?    ?  (x0) : ? : 0;
    ?    ?  (x1) : ? : 1;
    (10) 0  ?    : ? : 0;
    (10) 1  ?    : ? : 1;
    (01) ?  ?    : ? : -;
    (x?) ?  ?    : ? : -;
    (?x) ?  ?    : ? : -;
    ?    *  ?    : ? : -;
  endtable
endprimitive

module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_pos flop (state, CLK, D, start);
  not (QN, state);
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_pos flop (state, CLK, D, start);
  not (QN, state);
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_pos flop (state, CLK, D, start);
  not (QN, state);
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_pos flop (state, CLK, D, start);
  buf (Q, state);
endmodule

module DFFLQNx1_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_neg flop (state, CLK, D, start);
  not (QN, state);
endmodule

module DFFLQNx2_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_neg flop (state, CLK, D, start);
  not (QN, state);
endmodule

module DFFLQNx3_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_neg flop (state, CLK, D, start);
  not (QN, state);
endmodule

module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg start;
  wire state;

  initial start = $random;

  sk_gls_dff_neg flop (state, CLK, D, start);
  buf (Q, state);
endmodule
