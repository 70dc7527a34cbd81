rtl/regs/eu_regs_chk.sv
rtl/regs/eu_regs_counter_chk.sv
