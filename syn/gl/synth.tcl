yosys -import

# SETTINGS
# GL_TOP, GL_FILES and GL_BLACKBOXES default to the MXU. GL_SIZE sets its array and is left
# empty for the engine. GL_KEEP names leaf modules kept as one shared module each.
set top [expr {[info exists ::env(GL_TOP)] ? $::env(GL_TOP) : "mxu_top"}]
set files [expr {[info exists ::env(GL_FILES)] ? $::env(GL_FILES) : "syn/synth/mxu_syn.f"}]
set blackboxes [expr {[info exists ::env(GL_BLACKBOXES)] ? $::env(GL_BLACKBOXES) : "mxu_ram_1r1w"}]
set keep [expr {[info exists ::env(GL_KEEP)] ? $::env(GL_KEEP) : ""}]
set size [expr {[info exists ::env(GL_SIZE)] ? $::env(GL_SIZE) : ""}]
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
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top $top]
if {$keep ne ""} {
  lappend slang_args --keep-hierarchy
}
if {$size ne ""} {
  lappend slang_args -G ROWS=$size -G COLS=$size
}
foreach module $blackboxes {
  lappend slang_args --blackboxed-module $module
}
lappend slang_args -f $files
read_slang {*}$slang_args
setattr -unset init
hierarchy -check -top $top
opt_clean -purge

# SHARED LEAVES
# The frontend gives every instance a module of its own. The leaves have no parameters, so
# every instance takes the first copy, and the others drop out with the next hierarchy pass.
foreach module $keep {
  set found [tee -q -s result.string select -list-mod "$module\$*"]
  set copies [lsort [split [string trim $found] "\n"]]
  if {[llength $copies] == 0} {
    error "no instance of $module under $top"
  }
  yosys rename [lindex $copies 0] $module
  foreach name $copies {
    chtype -map $name $module
  }
  setattr -mod -set keep_hierarchy 1 $module
}
if {$keep ne ""} {
  hierarchy -check -top $top
}

# GENERIC SYNTHESIS
set flow_args [list -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]
synth -flatten -top $top {*}$flow_args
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
tee -o $out.stat.txt stat -top $top {*}$lib_args
check -assert -mapped
write_verilog -noexpr -noattr $out.v
