# SETTINGS
# STA_TOP and STA_NETLISTS name the design, STA_SDC its constraints, STA_OUT the report
# stem, and STA_GROUPS pairs a group name with an instance path pattern for the endpoints.
set top $::env(STA_TOP)
set out $::env(STA_OUT)
if {![info exists ::env(STA_SDC)] || ![file isfile $::env(STA_SDC)]} {
  error "STA_SDC names no constraints file"
}
set sdc $::env(STA_SDC)
set groups [expr {[info exists ::env(STA_GROUPS)] ? $::env(STA_GROUPS) : ""}]

suppress_msg 1212
set model_libs [expr {[info exists ::env(STA_MODEL_LIBS)] ? $::env(STA_MODEL_LIBS) : ""}]
foreach lib [concat $::env(SYN_LIBS) $::env(SYN_MACRO_LIBS) $model_libs] {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc $sdc

# MACROS AND MODELS
set model_cells [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile*"]
foreach model $model_libs {
  set model_cells [concat $model_cells [get_cells -quiet -hierarchical \
    -filter "ref_name == [file rootname [file tail $model]]"]]
}

# PRE-PLACEMENT EXCEPTION
# The reset net is not buffered before placement, so its single driver into every flop
# gives a meaningless delay. It is timed again after buffering in the layout flow. A block
# without a layout flow sets STA_RESET_OUTPUTS, which keeps the paths from the reset to its
# outputs timed here on the unbuffered net, because no later run would time them.
set reset_port [get_ports -quiet i_rst_n]
if {[info exists ::env(STA_RESET_OUTPUTS)]} {
  set_false_path -from $reset_port -to [concat [all_registers] $model_cells]
} else {
  set_false_path -from $reset_port
}

# PATH GROUPS
# mxu_unpk has no register, so it has the in2out group only.
set data_inputs [all_inputs -no_clocks]
if {[llength [all_registers]] > 0} {
  group_path -name in2reg -from $data_inputs -to [all_registers]
  group_path -name reg2out -from [all_registers] -to [all_outputs]
  group_path -name reg2reg -from [all_registers] -to [all_registers]
}
group_path -name in2out -from $data_inputs -to [all_outputs]

# WHOLE DESIGN
report_worst_slack -max -digits 1 > $out.timing.txt
report_tns -max -digits 1 >> $out.timing.txt
report_worst_slack -min -digits 1 >> $out.timing.txt
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $out.timing.txt

# GROUPS BY ENDPOINT
# Flop data pins and the inputs of macros and module timing models are sorted by the
# instance that holds them.
set endpoints [all_registers -data_pins]
foreach block $model_cells {
  foreach pin [get_pins -of_objects $block -filter "direction == input"] {
    if {![string match *clk [get_full_name $pin]]} {
      lappend endpoints $pin
    }
  }
}
set summary [open $out.groups.txt w]
foreach {name pattern} $groups {
  set pins {}
  foreach pin $endpoints {
    if {[string match $pattern [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  if {$pins eq {}} {
    puts $summary [format "%-10s no endpoints" $name]
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -to $pins] 0]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set levels [expr {[llength [get_property $path points]] / 2}]
  puts $summary [format "%-10s slack %8.1f ps  levels %3d  %s -> %s" $name \
    [get_property $path slack] $levels $start $end]
  report_checks -path_delay max -to $pins -fields {fanout} -digits 1 >> $out.group_$name.txt
}
close $summary

# TIMING MODEL
# A repeated module is timed alone and stands in the block run as an extracted model.
# It carries no clock latency, because the block run applies its own at the cell's clock pin.
if {[info exists ::env(STA_MODEL)] && $::env(STA_MODEL) ne ""} {
  set_clock_latency 0 [get_clocks core_clock]
  write_timing_model -library_name ${top}_model -cell_name $top $::env(STA_MODEL)
}
