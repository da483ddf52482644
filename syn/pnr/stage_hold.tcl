# Worst hold slack of one stage of a unit's layout, at each corner, with its endpoint.
source $::env(SCRIPTS_DIR)/load.tcl

# STAGE
# HOLD_STAGE names the database: cts after the repair of syn/pnr/port_latency.tcl, grt after
# the repair of global routing, final after detailed routing with extracted parasitics.
set stage $::env(HOLD_STAGE)
switch -- $stage {
  cts {
    # A unit's hook before clock tree synthesis may set the clock wire estimate of the stage.
    load_design 4_1_cts.odb 4_cts.sdc
    if { [env_var_exists_and_non_empty PRE_CTS_TCL] } {
      source $::env(PRE_CTS_TCL)
    }
    estimate_parasitics -placement
  }
  grt {
    load_design 5_1_grt.odb 5_1_grt.sdc
    estimate_parasitics -global_routing
  }
  final {
    load_design 6_final.odb 6_final.sdc
    read_spef $::env(RESULTS_DIR)/6_final.spef
  }
  default {
    error "stage_hold: unknown stage $stage"
  }
}
set_propagated_clock [all_clocks]

# SLACK
set out [open $::env(REPORTS_DIR)/8_hold_$stage.txt w]
foreach corner $::env(CORNERS) {
  # The timer gives the worst path of each path group, so the worst of those is taken.
  set worst ""
  foreach end [find_timing_paths -path_delay min -scenes $corner -group_path_count 1] {
    set slack [$end slack]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
      set pin [get_full_name [[$end path] pin]]
    }
  }
  if { $worst eq "" } {
    error "stage_hold: no hold path at $corner"
  }
  if { abs($worst - [sta::worst_slack_scene [sta::find_scene $corner] min]) > 1e-13 } {
    error "stage_hold: the worst path of the groups is not the worst hold slack at $corner"
  }
  puts $out [format "%s %s hold %.1f ps at %s" $stage $corner [expr { 1e12 * $worst }] $pin]
}
close $out
