# Route error reset value proof
#
# Proves mutant 1 of dv/mutants/mutants.csv equivalent to the design. Run it from the repository
# root after scripts/mutants.py run --only 1 has left the mutated copy in build/mutants/1/rtl:
#   yosys -q -l build/mutwork/route_error_reset.log dv/mutants/route_error_reset.ys
# The submodules are cut out as shared free signals, because only the decoder's own routing
# state differs. The observer net route_active && route_error carries the invariant that
# equiv_induct needs, since route_error itself differs after every reset.

# Read the design as written
read_slang rtl/sk_pkg.sv rtl/common/sk_fifo.sv rtl/common/sk_prefix_count.sv rtl/common/sk_popcount.sv rtl/decoder/sk_rice_sums.sv rtl/decoder/sk_rice_sums.sv rtl/decoder/sk_comp_word_fifo.sv rtl/decoder/sk_comp_lane.sv rtl/decoder/sk_comp_decoder.sv dv/mutants/route_error_observer.sv --top sk_comp_decoder --keep-hierarchy
hierarchy -top sk_comp_decoder
blackbox sk_rice_sums* sk_comp_lane* sk_comp_word_fifo* sk_fifo* sk_prefix_count*
proc; flatten; opt_clean
expose -evert sk_comp_decoder/t:sk_*
rename sk_comp_decoder gold
design -stash gold

# Read the mutated copy
read_slang rtl/sk_pkg.sv rtl/common/sk_fifo.sv rtl/common/sk_prefix_count.sv rtl/common/sk_popcount.sv build/mutants/1/rtl/decoder/sk_rice_sums.sv build/mutants/1/rtl/decoder/sk_rice_sums.sv build/mutants/1/rtl/decoder/sk_comp_word_fifo.sv build/mutants/1/rtl/decoder/sk_comp_lane.sv build/mutants/1/rtl/decoder/sk_comp_decoder.sv dv/mutants/route_error_observer.sv --top sk_comp_decoder --keep-hierarchy
hierarchy -top sk_comp_decoder
blackbox sk_rice_sums* sk_comp_lane* sk_comp_word_fifo* sk_fifo* sk_prefix_count*
proc; flatten; opt_clean
expose -evert sk_comp_decoder/t:sk_*
rename sk_comp_decoder gate
design -stash gate

# Match every net except the flipped register
design -copy-from gold *
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/route_error_blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync

# Prove the matches, the routing state by induction
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
