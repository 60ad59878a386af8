# Score bank read valid reset value proof
#
# Proves mutant 119 of dv/mutants/mutants.csv equivalent to the design where the softmax reads
# it. Run it from the repository root after scripts/mutants.py run --only 119 has left the
# mutated copy in build/mutants/119/rtl:
#   yosys -q -l build/mutwork/sbuf_read_reset.log dv/mutants/sbuf_read_reset.ys
# The mutant raises the read valid in reset, so the unreset sigma register loads a bank word in
# the first cycle after reset. The softmax takes sigma only three cycles after a read, and every
# read loads it again the cycle before. The proof therefore compares sigma only in the cycle it
# is due, and the wrapper keeps reads out of reset as the softmax does. The bank RAMs are cut
# out as shared free signals.

# Read the design as written
read_slang rtl/sk_pkg.sv dv/mutants/sk_ram_1r1w_stub.sv rtl/softmax/sk_softmax_sbuf.sv dv/mutants/sbuf_read_observer.sv dv/mutants/sbuf_read_top.sv --top sbuf_read_top --empty-blackboxes
hierarchy -top sbuf_read_top
proc; flatten; opt_clean
expose -evert sbuf_read_top/t:sk_ram_1r1w*
rename sbuf_read_top gold
design -stash gold

# Read the mutated copy
read_slang rtl/sk_pkg.sv dv/mutants/sk_ram_1r1w_stub.sv build/mutants/119/rtl/softmax/sk_softmax_sbuf.sv dv/mutants/sbuf_read_observer.sv dv/mutants/sbuf_read_top.sv --top sbuf_read_top --empty-blackboxes
hierarchy -top sbuf_read_top
proc; flatten; opt_clean
expose -evert sbuf_read_top/t:sk_ram_1r1w*
rename sbuf_read_top gate
design -stash gate

# Match every net except the read valid and sigma, which differ until the first read
design -copy-from gold *
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/sbuf_read_blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync

# Prove the matches, the observed valid and sigma by induction
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
