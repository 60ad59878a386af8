// Route error observer for the mutant proof

module route_error_observer (
    input logic route_active,
    input logic route_error
);

  // Keep the guarded error as a matched point, because the proof needs it as an invariant
  (* keep *) logic guarded_error;
  assign guarded_error = route_active && route_error;

endmodule

bind sk_comp_decoder route_error_observer u_observer (
    .route_active(route_active),
    .route_error (route_error)
);
