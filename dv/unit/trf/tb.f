dv/unit/trf/tb_trf.sv
