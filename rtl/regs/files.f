rtl/regs/eu_regs_pkg.sv
rtl/regs/eu_regs_apb.sv
rtl/regs/eu_regs_info.sv
rtl/regs/eu_regs_irq.sv
rtl/regs/eu_regs_cfg.sv
rtl/regs/eu_regs_soft.sv
rtl/regs/eu_regs_stripe.sv
rtl/regs/eu_regs_patrol.sv
rtl/regs/eu_regs_time.sv
rtl/regs/eu_regs_rec.sv
rtl/regs/eu_regs_counter.sv
rtl/regs/eu_regs_stat.sv
rtl/regs/eu_regs.sv
