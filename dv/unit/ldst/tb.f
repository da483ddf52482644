dv/unit/ldst/tb_ldst.sv
