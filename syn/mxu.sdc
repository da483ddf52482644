set sdc_version 2.0

# CLOCK
# ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]

# DRIVE AND LOAD
# Every input is driven by a two-unit buffer, and every output drives four buffer inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# UNIT PORTS
# A unit built alone sees its neighbours' flops plus a long route, 20% of the cycle
# each way. The block ports below override these values, and the minimum input delay
# of the other unit ports is set last.
set_input_delay -clock core_clock -max [expr {0.20 * $clock_period}] $data_inputs
set_output_delay -clock core_clock -max [expr {0.20 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min 0 [all_outputs]

# RESET
# The reset comes from a synchronizer flop in the core and reaches the block edge late.
set reset_port [get_ports -quiet i_rst_n]
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $reset_port
# The earliest it can change is the fast-corner clock-to-output of that flop.
set_input_delay -clock core_clock -min 25 $reset_port

# CORE ISSUE PORT
# The core drives the micro-op and the flush from its commit flops across its own wiring.
set issue_inputs [get_ports -quiet {i_uop_valid i_uop i_flush}]
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $issue_inputs
# Held at least for the fast-corner clock-to-output of the commit flops.
set_input_delay -clock core_clock -min 25 $issue_inputs

# The core folds ready into its issue select in the same cycle, so it needs half the cycle.
set issue_ready [get_ports -quiet o_uop_ready]
set_output_delay -clock core_clock -max [expr {0.50 * $clock_period}] $issue_ready
# The core's issue flops take ready through their own select, which covers their hold time.
set_output_delay -clock core_clock -min 0 $issue_ready

# CORE REPORTS
# Issued, done, trap, result and idle go straight into core flops after a long route.
set report_outputs [get_ports -quiet {o_issued_valid o_issued_id o_done_valid o_done
  o_trap_valid o_trap_id o_result_valid o_result o_idle}]
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] $report_outputs
# The route to the core flops is longer than their hold time.
set_output_delay -clock core_clock -min 0 $report_outputs

# LSU REQUEST
# The LSU arbitrates the request against the core's own traffic before its queue flops.
set request_outputs [get_ports -quiet {o_mem_req_valid o_mem_req}]
set_output_delay -clock core_clock -max [expr {0.40 * $clock_period}] $request_outputs
# The arbiter in front of the LSU queue flops covers their hold time.
set_output_delay -clock core_clock -min 0 $request_outputs

# The LSU decides ready from its queue state in the same cycle, so it arrives at mid-cycle.
set request_ready [get_ports -quiet i_mem_req_ready]
set_input_delay -clock core_clock -max [expr {0.50 * $clock_period}] $request_ready
# Its earliest change is the fast-corner clock-to-output of the LSU queue flops.
set_input_delay -clock core_clock -min 25 $request_ready

# LSU RESPONSE AND IDLE
# The response and idle leave LSU flops through its data return mux.
set response_inputs [get_ports -quiet {i_mem_rsp_valid i_mem_rsp i_mem_idle}]
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $response_inputs
# Held at least for the fast-corner clock-to-output of the LSU return flops.
set_input_delay -clock core_clock -min 25 $response_inputs

# UNIT INPUT HOLD
# A unit input with no block-level constraint above is launched by a flop of a neighbouring
# unit on the same clock tree. Its minimum delay is therefore taken from the propagated clock
# at a register clock pin of the unit, so the launch carries the insertion delay that the
# capture also sees. Note that OpenSTA keeps one reference pin per port and clock when the
# flow writes the SDC back between stages, so from then on the maximum delay is launched from
# the same pin. That adds the insertion delay to the setup launch as well.
set block_inputs {}
foreach port [concat $reset_port $issue_inputs $request_ready $response_inputs] {
  lappend block_inputs [get_full_name $port]
}
set unit_inputs {}
foreach port $data_inputs {
  if {[lsearch -exact $block_inputs [get_full_name $port]] < 0} {
    lappend unit_inputs $port
  }
}
set clock_pin_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pin_names [get_full_name $pin]
}
if {[llength $unit_inputs] > 0} {
  if {[llength $clock_pin_names] > 0} {
    set reference_pin [get_pins [lindex [lsort $clock_pin_names] 0]]
    set_input_delay -clock core_clock -min 25 -reference_pin $reference_pin -add_delay $unit_inputs
  } else {
    set_input_delay -clock core_clock -min 25 $unit_inputs
  }
}
