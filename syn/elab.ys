hierarchy -check
proc
flatten

# LATCHES
# The clock-gate wrapper holds the only intended latch, one per gate.
select -assert-none t:$*latch* t:$_DLATCH* %u t:$sr %u t:$_SR_* %u a:src=rtl/mxu_clkgate.sv:* %d

# LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
check -assert

# UNASSIGNED VARIABLES
# read_slang ties a variable that is never assigned to x, which check accepts. After
# this cleanup such a variable is a module-level connection to x, which the caller
# looks for in the written netlist.
opt_clean -purge
