`verilator_config

// This testbench builds only finalize, so constants that other units use stay unused here
lint_off -rule UNUSEDPARAM -file "*/sk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/sk_arith_pkg.sv"

// The harness drives only the context, store and status signals that finalize reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// The harness and the checkers start from an initial value so they stay quiet until the first reset
lint_off -rule PROCASSINIT -file "*/sk_finalize_tb.sv"
lint_off -rule PROCASSINIT -file "*rtl/checkers/*"

// The completion record field "queue" is fixed by the shared package
lint_off -rule SYMRSVDWORD -file "*/sk_pkg.sv" -match "*queue*"
