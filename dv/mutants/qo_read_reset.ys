# Output read valid reset value proof
#
# Proves mutant 94 of dv/mutants/mutants.csv equivalent to the design where the arrays read it.
# Run it from the repository root after scripts/mutants.py run --only 94 has left the mutated copy
# in build/mutants/94/rtl:
#   yosys -q -l build/mutwork/qo_read_reset.log dv/mutants/qo_read_reset.ys
# The mutant raises the read valid in reset, so the unreset output word loads a bank word in the
# first cycle after reset. The arrays take that word only two cycles after a read request, and
# every request loads it again the cycle before. The proof therefore compares the word only in
# the cycle it is due, and the wrapper keeps read requests out of reset as the arrays do. The
# bank RAMs are cut out as shared free signals. The build is the small one (LANES=64,
# MAX_HEAD_DIM=64), because the proof does not depend on the word width.

# Read the design as written
read_slang rtl/sk_pkg.sv rtl/if/sk_orw_if.sv dv/formal/sk_ram_sp_stub.sv rtl/qo/sk_qo_store_o.sv dv/mutants/qo_read_observer.sv dv/mutants/qo_read_top.sv --top qo_read_top --blackboxed-module sk_ram_sp
hierarchy -top qo_read_top
proc; flatten; opt_clean
expose -evert qo_read_top/t:sk_ram_sp*
rename qo_read_top gold
design -stash gold

# Read the mutated copy
read_slang rtl/sk_pkg.sv rtl/if/sk_orw_if.sv dv/formal/sk_ram_sp_stub.sv build/mutants/94/rtl/qo/sk_qo_store_o.sv dv/mutants/qo_read_observer.sv dv/mutants/qo_read_top.sv --top qo_read_top --blackboxed-module sk_ram_sp
hierarchy -top qo_read_top
proc; flatten; opt_clean
expose -evert qo_read_top/t:sk_ram_sp*
rename qo_read_top gate
design -stash gate

# Match every net except the read select and the word, which differ until the first read
design -copy-from gold *
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/qo_read_blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync

# Prove the matches, the observed select and word by induction
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
