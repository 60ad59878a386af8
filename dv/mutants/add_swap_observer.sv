// Adder sign observer for the mutant proof

module add_swap_observer #(
    parameter int SUM_WIDTH = 28
) (
    input logic                 s1_sign,
    input logic [SUM_WIDTH-1:0] s1_magnitude
);

  // Keep the sign of a nonzero sum as a matched point, because a zero sum takes its sign elsewhere
  (* keep *) logic guarded_sign;
  assign guarded_sign = s1_sign && s1_magnitude != '0;

endmodule

bind sk_fp32_add add_swap_observer #(
    .SUM_WIDTH(SUM_WIDTH)
) u_observer (
    .s1_sign     (s1_sign),
    .s1_magnitude(s1_magnitude)
);
