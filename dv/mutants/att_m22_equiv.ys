# GOLD
read_slang --top mxu_att_pv_lane gold/rtl/mxu_pkg.sv gold/rtl/mxu_att_pkg.sv gold/rtl/mxu_clkgate.sv gold/rtl/mxu_att_csa.sv gold/rtl/mxu_att_pv_lane.sv
prep -top mxu_att_pv_lane
# The clock-gate latch is the same on both sides, and the SAT proof takes no latch.
async2sync
rename mxu_att_pv_lane gold
design -stash gold

# GATE
read_slang --top mxu_att_pv_lane gate/rtl/mxu_pkg.sv gate/rtl/mxu_att_pkg.sv gate/rtl/mxu_clkgate.sv gate/rtl/mxu_att_csa.sv gate/rtl/mxu_att_pv_lane.sv
prep -top mxu_att_pv_lane
# The clock-gate latch is the same on both sides, and the SAT proof takes no latch.
async2sync
rename mxu_att_pv_lane gate
design -stash gate

# MITER
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
select -assert-min 1 t:$equiv

# PROOF
equiv_simple -seq 2
equiv_induct
equiv_status -assert
