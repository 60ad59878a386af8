# Adder exponent tie proof
#
# Proves mutant 69 of dv/mutants/mutants.csv equivalent to the design. Run it from the repository
# root after scripts/mutants.py run --only 69 has left the mutated copy in build/mutants/69/rtl:
#   yosys -q -l build/mutwork/add_swap_tie.log dv/mutants/add_swap_tie.ys
# With equal exponents the mutant orders the operands the other way. The sum magnitude and the
# sign of a nonzero sum come out the same, and only the first-stage sign of an exact cancellation
# differs, which the output ignores because a zero result takes the sign of both operands. The
# blacklist names the nets that differ, and the observer net s1_sign && s1_magnitude != 0 is the
# invariant that equiv_induct needs.

# Read the design as written
read_slang rtl/arith/sk_arith_pkg.sv rtl/arith/sk_arith_lzc.sv rtl/arith/sk_arith_valid_pipe.sv rtl/arith/sk_fp32_add.sv dv/mutants/add_swap_observer.sv --top sk_fp32_add
hierarchy -top sk_fp32_add
proc; flatten; opt_clean
rename sk_fp32_add gold
design -stash gold

# Read the mutated copy
read_slang rtl/arith/sk_arith_pkg.sv rtl/arith/sk_arith_lzc.sv rtl/arith/sk_arith_valid_pipe.sv build/mutants/69/rtl/arith/sk_fp32_add.sv dv/mutants/add_swap_observer.sv --top sk_fp32_add
hierarchy -top sk_fp32_add
proc; flatten; opt_clean
rename sk_fp32_add gate
design -stash gate

# Match every net except those the operand order changes
design -copy-from gold *
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/add_swap_blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync

# Prove the matches, the first-stage sign by induction
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
