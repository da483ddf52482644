rtl/mxu_seq_queue.sv
rtl/mxu_seq.sv
rtl/mxu_seq_checker.sv
