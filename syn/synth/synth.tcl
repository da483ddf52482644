yosys -import

# SETTINGS
# SYN_TOP is the module to map, SYN_BLACKBOXES the modules mapped in their own runs,
# SYN_KEEP the modules kept as one shared level inside this run, and SYN_FILES the file
# list (the MXU's by default).
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set blackboxes [expr {[info exists ::env(SYN_BLACKBOXES)] ? $::env(SYN_BLACKBOXES) : ""}]
set keep [expr {[info exists ::env(SYN_KEEP)] ? $::env(SYN_KEEP) : ""}]
set libs $::env(SYN_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
foreach lib [concat $libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# LIBRARY CELLS AS BLACKBOXES
read_liberty -overwrite -setattr liberty_cell -lib {*}[concat $libs $macro_libs]

# ELABORATION
set files [expr {[info exists ::env(SYN_FILES)] ? $::env(SYN_FILES) : "syn/synth/mxu_syn.f"}]
set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $top -f $files]
foreach module $blackboxes {
  lappend slang_args --blackboxed-module $module
}
read_slang {*}$slang_args
setattr -unset init
hierarchy -check -top $top
opt_clean -purge

# COARSE SYNTHESIS
# The kept modules are the only hierarchy left under the top, and each takes its
# plain name so that the runs can be stitched into one netlist.
synth -run :fine
foreach module $keep {
  set found [tee -q -s result.string select -list-mod "$module\$*"]
  foreach name [split [string trim $found] "\n"] {
    if {$name eq ""} {
      continue
    }
    setattr -mod -set keep_hierarchy 1 $name
    yosys rename $name $module
    chtype -map $name $module
  }
}
set flow_args [list -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]
synth -flatten -top $top -run coarse:fine {*}$flow_args
synth -top $top -run fine: {*}$flow_args
chformal -remove
delete t:\$print
yosys rename -wire -suffix _reg t:*DFF*
opt -purge

# CELL MAPPING
source syn/synth/map_cells.tcl
mxu_map_cells $out $lib_args $dont_use_args
if {$top eq "mxu_top" || $top eq "mxu_att_top"} {
  insbuf -buf BUFx2_ASAP7_75t_R A Y
}

# REPORTS AND NETLIST
tee -o $out.stat.txt stat -top $top {*}$lib_args
check -assert -mapped
write_verilog -noexpr -nohex -nodec -noattr $out.v

# The black boxes were mapped with these parameters in their own runs, and the timer
# reads no parameter overrides, so they are dropped from the instances.
set netlist [open $out.v]
set text [read $netlist]
close $netlist
regsub -all {#\(\s*(\.\w+\([^()]*\),?\s*)+\)\s*} $text {} text
set netlist [open $out.v w]
puts -nonewline $netlist $text
close $netlist
