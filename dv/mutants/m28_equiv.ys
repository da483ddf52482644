# GOLD
read_slang --top mxu_res_lane gold/rtl/mxu_pkg.sv gold/rtl/mxu_res_lane.sv
prep -top mxu_res_lane
rename mxu_res_lane gold
design -stash gold

# GATE
read_slang --top mxu_res_lane gate/rtl/mxu_pkg.sv gate/rtl/mxu_res_lane.sv
prep -top mxu_res_lane
rename mxu_res_lane gate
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
