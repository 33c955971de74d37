rtl/regs/ori_regs_pkg.sv
rtl/regs/ori_regs.sv
rtl/regs/ori_chain_master.sv
rtl/regs/ori_chain_stop.sv
rtl/regs/ori_cfg.sv
