# Event counter loop bound proof
#
# Proves mutant 36 of dv/mutants/mutants.csv equivalent to the design. Run it from the repository
# root after scripts/mutants.py run --only 36 has left the mutated copy in build/mutants/36/rtl:
#   eqy -f -d build/mutwork/event_loop_bound dv/mutants/event_loop_bound.eqy

[gold]
read_slang rtl/sk_pkg.sv rtl/regs/sk_regs_counters.sv --top sk_regs_counters
prep -top sk_regs_counters

[gate]
read_slang rtl/sk_pkg.sv build/mutants/36/rtl/regs/sk_regs_counters.sv --top sk_regs_counters
prep -top sk_regs_counters

[strategy sat]
use sat
depth 2
