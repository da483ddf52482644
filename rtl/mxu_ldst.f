rtl/mxu_ldst_agen.sv
rtl/mxu_ldst_tags.sv
rtl/mxu_ldst_sbuf.sv
rtl/mxu_ldst.sv
