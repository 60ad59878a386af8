rtl/regs/sk_regs_slot.sv
rtl/regs/sk_regs_counters.sv
rtl/regs/sk_regs.sv
