# TABLES
# The four exp2 tables are constant 1024 x 17 case tables, which Yosys infers as read-only
# memories and then maps to logic. The flow's memory check is meant for RAMs built from
# flops, so it is raised to the size of one table. The other arrays of the unit (the beat
# pipeline, up to 3 x 2,324 bits) are flops in make att_synth as well.
export SYNTH_MEMORY_MAX_BITS = 17408
