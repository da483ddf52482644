yosys -import

# SETTINGS
set size $::env(GL_SIZE)
set out $::env(GL_OUT)
set libs $::env(GL_LIBS)
set macro_libs $::env(GL_MACRO_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# LIBRARY CELLS AS BLACKBOXES
# The macro cells are read only so that the synthesis wrapper elaborates.
read_liberty -overwrite -setattr liberty_cell -lib {*}[concat $libs $macro_libs]

# ELABORATION
# The RAM wrapper stays a black box, because the fakeregfile macros behind it have
# no simulation model. The testbench puts the behavioural RAM in its place.
read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --top mxu_top \
  -G ROWS=$size -G COLS=$size --blackboxed-module mxu_ram_1r1w -f syn/synth/mxu_syn.f
setattr -unset init
hierarchy -check -top mxu_top
opt_clean -purge

# GENERIC SYNTHESIS
set flow_args [list -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]
synth -flatten -top mxu_top {*}$flow_args
chformal -remove
delete t:\$print
opt -purge

# CELL MAPPING
source syn/synth/map_cells.tcl
mxu_map_cells $out $lib_args $dont_use_args
insbuf -buf BUFx2_ASAP7_75t_R A Y

# REPORTS AND NETLIST
# The black boxes keep only the parameters of the behavioural RAM. The other two are
# local parameters of the synthesis wrapper.
setparam -unset ADDR_W -unset MACRO_W t:mxu_ram_1r1w
tee -o $out.stat.txt stat -top mxu_top {*}$lib_args
check -assert -mapped
write_verilog -noexpr -noattr $out.v
