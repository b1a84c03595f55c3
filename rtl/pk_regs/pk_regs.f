rtl/pk_regs/pk_regs_pkg.sv
rtl/pk_regs/pk_regs_apb.sv
rtl/pk_regs/pk_regs_cfg.sv
rtl/pk_regs/pk_regs_stats.sv
rtl/pk_regs/pk_regs.sv
