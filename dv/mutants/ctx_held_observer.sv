// Job table context hold observer for the mutant proof

module ctx_held_observer
  import sk_pkg::*;
(
    input logic [JOBS-1:0] in_use,
    input logic [JOBS-1:0] ctx_held
);

  // Keep the hold flags of entries in use as a matched point, because the proof needs it as an invariant
  (* keep *) logic [JOBS-1:0] held_in_use;
  assign held_in_use = in_use & ctx_held;

endmodule

bind sk_queue_table ctx_held_observer u_observer (
    .in_use  (in_use),
    .ctx_held(ctx_held)
);
