# Drain pop bound proof
#
# Proves mutant 67 of dv/mutants/mutants.csv equivalent to the design. Run it from the
# repository root after scripts/mutants.py has left the mutated copy in build/mutants/67/rtl:
#   yosys -q -l build/mutwork/drain_pops_bound.log dv/mutants/drain_pops_bound.ys
# The submodules are the same on both sides and are cut out as shared free signals. The
# mutant only clamps drain_pops to beat_count when the two are already equal.

# Read the design as written
read_slang rtl/sk_pkg.sv rtl/common/sk_fifo.sv rtl/common/sk_prefix_count.sv rtl/common/sk_popcount.sv rtl/decoder/sk_rice_sums.sv rtl/decoder/sk_comp_word_fifo.sv rtl/decoder/sk_comp_lane.sv rtl/decoder/sk_comp_decoder.sv --top sk_comp_decoder --keep-hierarchy
hierarchy -top sk_comp_decoder
blackbox sk_rice_sums* sk_comp_lane* sk_comp_word_fifo* sk_fifo* sk_prefix_count*
proc; flatten; opt_clean
expose -evert sk_comp_decoder/t:sk_*
rename sk_comp_decoder gold
design -stash gold

# Read the mutated copy
read_slang rtl/sk_pkg.sv rtl/common/sk_fifo.sv rtl/common/sk_prefix_count.sv rtl/common/sk_popcount.sv build/mutants/67/rtl/decoder/sk_rice_sums.sv build/mutants/67/rtl/decoder/sk_comp_word_fifo.sv build/mutants/67/rtl/decoder/sk_comp_lane.sv build/mutants/67/rtl/decoder/sk_comp_decoder.sv --top sk_comp_decoder --keep-hierarchy
hierarchy -top sk_comp_decoder
blackbox sk_rice_sums* sk_comp_lane* sk_comp_word_fifo* sk_fifo* sk_prefix_count*
proc; flatten; opt_clean
expose -evert sk_comp_decoder/t:sk_*
rename sk_comp_decoder gate
design -stash gate

# Match every net, merge the structurally equal ones and prove the rest in one cycle
design -copy-from gold *
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple
equiv_status -assert
