# Log2 special-case slice proof
#
# Proves mutant 55 of dv/mutants/mutants.csv equivalent to the design. Run it from the
# repository root after scripts/mutants.py has left the mutated copy in build/mutants/55/rtl:
#   eqy -f -d build/mutwork/log2_special_slice dv/mutants/log2_special_slice.eqy

[gold]
read_slang rtl/arith/sk_arith_pkg.sv rtl/arith/sk_arith_lzc.sv rtl/arith/sk_arith_valid_pipe.sv rtl/arith/sk_arith_poly.sv rtl/arith/sk_log2_table.sv rtl/arith/sk_log2.sv --top sk_log2
prep -top sk_log2
memory_map
opt_clean

[gate]
read_slang rtl/arith/sk_arith_pkg.sv rtl/arith/sk_arith_lzc.sv rtl/arith/sk_arith_valid_pipe.sv rtl/arith/sk_arith_poly.sv rtl/arith/sk_log2_table.sv build/mutants/55/rtl/arith/sk_log2.sv --top sk_log2
prep -top sk_log2
memory_map
opt_clean

[strategy sat]
use sat
depth 2
