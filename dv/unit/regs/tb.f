-f rtl/mxu_csr.f
dv/unit/regs/regs_dpi.c
dv/unit/regs/tb_regs.sv
