set sdc_version 2.0

# CLOCKS
# ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# The host and LSU flops that launch into the ports and capture from them sit on the same
# balanced tree as ours, so every port delay is given against a virtual clock whose source
# latency stands for their insertion delay. A plain latency on a virtual clock would be
# dropped once the clocks are propagated.
set port_clock_latency 100
set_clock_latency $port_clock_latency [get_clocks core_clock]
create_clock -name port_clock -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks port_clock]

set data_inputs [all_inputs -no_clocks]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# UNIT PORTS
# A unit synthesized alone sees a neighbouring unit's flops plus a long route, 20% of the
# cycle at most. The earliest change is the fast-corner clock-to-output of that flop.
set_input_delay -clock port_clock -max [expr {0.20 * $clock_period}] $data_inputs
set_input_delay -clock port_clock -min 25 $data_inputs
set_output_delay -clock port_clock -max [expr {0.20 * $clock_period}] [all_outputs]
set_output_delay -clock port_clock -min 0 [all_outputs]

# SCAN ENABLE MODE
# The DFT logic holds the scan enable low in operation, so these functional constraints set
# it to 0 wherever it is a port, in the units and leaves as well as the top. Shift runs on
# the tester's slower clock, and scan mode belongs to the chip's DFT flow.
set scan_enable [get_ports -quiet i_scan_en]
if {[llength $scan_enable] > 0} {
  set_case_analysis 0 $scan_enable
}

# PORT GROUPS
# Every name of a group must be a port of the top in the group's direction, so a renamed,
# removed or misplaced port stops the run. The tool only warns when an input delay lands on
# an output or the reverse, and the port would then keep the unit budget.
set grouped_ports {}

proc port_group {group direction names} {
  foreach name $names {
    if {[llength [get_ports -quiet $name]] == 0} {
      error "port group $group: $name is not a port of [current_design]"
    }
  }
  set ports [get_ports $names]
  foreach port $ports {
    if {[get_property $port direction] ne $direction} {
      error "port group $group: [get_full_name $port] is not an $direction"
    }
    lappend ::grouped_ports [get_full_name $port]
  }
  return $ports
}

if {[current_design] eq "mxu_att_top"} {
  # COMMAND PORT
  # The host drives commands and the abort from its own flops across a long route.
  set command_inputs [port_group command input {i_cmd_valid i_cmd i_abort}]
  set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $command_inputs
  set_input_delay -clock port_clock -min 25 $command_inputs

  # The host folds ready into its command select in the same cycle, so it needs half the cycle.
  set command_ready [port_group command_ready output {o_cmd_ready}]
  set_output_delay -clock port_clock -max [expr {0.50 * $clock_period}] $command_ready
  set_output_delay -clock port_clock -min 0 $command_ready

  # DONE REPORTS AND IDLE
  # Reports and idle go straight into host flops after a long route.
  set report_outputs [port_group reports output {o_done_valid o_done o_idle}]
  set_output_delay -clock port_clock -max [expr {0.30 * $clock_period}] $report_outputs
  set_output_delay -clock port_clock -min 0 $report_outputs

  # REGISTER PORT
  # The host drives register requests from its own flops across a long route.
  set register_inputs [port_group register input {i_reg_valid i_reg_write i_reg_addr i_reg_wdata}]
  set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $register_inputs
  set_input_delay -clock port_clock -min 25 $register_inputs

  # The host folds ready into its request select in the same cycle. The engine drives it from
  # the reset alone, so after the reset false path of the timing run no path ends here.
  set register_ready [port_group register_ready output {o_reg_ready}]
  set_output_delay -clock port_clock -max [expr {0.50 * $clock_period}] $register_ready
  set_output_delay -clock port_clock -min 0 $register_ready

  # Read data goes straight into host flops after a long route.
  set register_outputs [port_group register_read output {o_reg_rvalid o_reg_rdata}]
  set_output_delay -clock port_clock -max [expr {0.30 * $clock_period}] $register_outputs
  set_output_delay -clock port_clock -min 0 $register_outputs

  # LSU REQUEST
  # The port follows the MXU's LSU contract, so it faces the same LSU logic and takes the
  # MXU's budgets. The LSU arbitrates the request against other traffic before its queue flops.
  set request_outputs [port_group lsu_request output {o_mem_req_valid o_mem_req}]
  set_output_delay -clock port_clock -max [expr {0.40 * $clock_period}] $request_outputs
  set_output_delay -clock port_clock -min 0 $request_outputs

  # The LSU decides ready from its queue state in the same cycle, so it arrives at mid-cycle.
  set request_ready [port_group lsu_ready input {i_mem_req_ready}]
  set_input_delay -clock port_clock -max [expr {0.50 * $clock_period}] $request_ready
  set_input_delay -clock port_clock -min 25 $request_ready

  # LSU RESPONSE AND IDLE
  # The response and idle leave LSU flops through its data return mux.
  set response_inputs [port_group lsu_response input {i_mem_rsp_valid i_mem_rsp i_mem_idle}]
  set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $response_inputs
  set_input_delay -clock port_clock -min 25 $response_inputs

  # RESET
  # The reset comes from a synchronizer flop and reaches the block edge late.
  set reset_port [port_group reset input {i_rst_n}]
  set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $reset_port
  set_input_delay -clock port_clock -min 25 $reset_port

  # SCAN ENABLE
  # A flop of the DFT logic drives it. The delays keep it constrained like the other inputs.
  set scan_port [port_group scan_enable input {i_scan_en}]
  set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $scan_port
  set_input_delay -clock port_clock -min 25 $scan_port

  # GROUP COVERAGE
  # Every data port of the top is in exactly one group.
  set group_count [dict create]
  foreach name $grouped_ports {
    dict incr group_count $name
  }
  foreach port [concat $data_inputs [all_outputs]] {
    set name [get_full_name $port]
    set count [expr {[dict exists $group_count $name] ? [dict get $group_count $name] : 0}]
    if {$count != 1} {
      error "port $name of mxu_att_top is in $count port groups"
    }
  }
}
