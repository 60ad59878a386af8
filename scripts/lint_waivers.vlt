`verilator_config

// Lint waivers, each with the reason it is safe

// The package lists every register offset and format constant, mirrored by the C header
// and the testbench, and not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/sk_pkg.sv"
