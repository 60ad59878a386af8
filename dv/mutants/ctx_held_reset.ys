# Context hold reset value proof
#
# Proves mutant 15 of dv/mutants/mutants.csv equivalent to the design. Run it from the repository
# root after scripts/mutants.py run --only 15 has left the mutated copy in build/mutants/15/rtl:
#   yosys -q -l build/mutwork/ctx_held_reset.log dv/mutants/ctx_held_reset.ys
# The job table reads ctx_held only for an entry in use, and the allocation that sets in_use
# also writes ctx_held, so the reset value is never read. The observer net in_use & ctx_held
# carries the invariant that equiv_induct needs, since ctx_held itself differs after every reset.

# Read the design as written
read_slang rtl/sk_pkg.sv rtl/queue/sk_queue_pkg.sv rtl/queue/sk_queue_table.sv dv/mutants/ctx_held_observer.sv --top sk_queue_table
hierarchy -top sk_queue_table
proc; flatten; opt_clean
rename sk_queue_table gold
design -stash gold

# Read the mutated copy
read_slang rtl/sk_pkg.sv rtl/queue/sk_queue_pkg.sv build/mutants/15/rtl/queue/sk_queue_table.sv dv/mutants/ctx_held_observer.sv --top sk_queue_table
hierarchy -top sk_queue_table
proc; flatten; opt_clean
rename sk_queue_table gate
design -stash gate

# Match every net except the flipped register
design -copy-from gold *
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/ctx_held_blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync

# Prove the matches, the hold flags by induction
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
