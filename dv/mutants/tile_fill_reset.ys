# Tile complete reset value proof
#
# Proves mutant 90 of dv/mutants/mutants.csv equivalent to the design where the arrays read it.
# Run it from the repository root after scripts/mutants.py run --only 90 has left the mutated
# copy in build/mutants/90/rtl:
#   yosys -q -l build/mutwork/tile_fill_reset.log dv/mutants/tile_fill_reset.ys
# The mutant resets the complete flag of each buffer to one. Opening a tile in a buffer clears
# the flag on both sides, so the flags and the slice readiness differ only for a buffer that
# has held no tile since reset. The proof compares them for every buffer that has held a tile.
# The arrays read them only for the buffer of a queued or active tile, and a tile is queued in
# the cycle it opens, so the reads they make are the same.

# Read the design as written
read_slang rtl/sk_pkg.sv rtl/common/sk_fifo.sv rtl/score/sk_tile_fill.sv dv/mutants/tile_fill_observer.sv --top sk_tile_fill
hierarchy -top sk_tile_fill
proc; flatten; memory_map; opt_clean
rename sk_tile_fill gold
design -stash gold

# Read the mutated copy
read_slang rtl/sk_pkg.sv rtl/common/sk_fifo.sv build/mutants/90/rtl/score/sk_tile_fill.sv dv/mutants/tile_fill_observer.sv --top sk_tile_fill
hierarchy -top sk_tile_fill
proc; flatten; memory_map; opt_clean
rename sk_tile_fill gate
design -stash gate

# Match every net except the flags and the readiness of a buffer that has held no tile
design -copy-from gold *
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/tile_fill_blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync

# Prove the matches, the observed flags and readiness by induction
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
