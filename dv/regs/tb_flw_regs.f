dv/regs/tb_flw_regs.sv
