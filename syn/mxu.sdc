set sdc_version 2.0

# CLOCKS
# ASAP7 libraries count time in picoseconds and capacitance in femtofarads.
set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# The flops in the core that launch into the ports and capture from them sit on the same
# balanced tree as ours. Every port delay is given against a virtual clock whose source
# latency stands for their insertion delay. A source latency survives set_propagated_clock,
# where a plain latency on a virtual clock is dropped. Before clock tree synthesis both
# clocks carry the budget below, so port paths see equal insertion at both ends. After it,
# syn/pnr/port_latency.tcl sets the unit's own mean insertion delay on port_clock.
set port_clock_latency 100
set_clock_latency $port_clock_latency [get_clocks core_clock]
create_clock -name port_clock -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks port_clock]

set data_inputs [all_inputs -no_clocks]

# DRIVE AND LOAD
# Every input is driven by a two-unit buffer, and every output drives four buffer inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# UNIT PORTS
# A unit built alone sees its neighbours' flops plus a long route, 20% of the cycle at
# most. The earliest change is the fast-corner clock-to-output of a neighbouring flop.
# The block ports below override these values.
set_input_delay -clock port_clock -max [expr {0.20 * $clock_period}] $data_inputs
set_input_delay -clock port_clock -min 25 $data_inputs
set_output_delay -clock port_clock -max [expr {0.20 * $clock_period}] [all_outputs]
set_output_delay -clock port_clock -min 0 [all_outputs]

# RESET
# The reset comes from a synchronizer flop in the core and reaches the block edge late.
set reset_port [get_ports -quiet i_rst_n]
set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $reset_port
set_input_delay -clock port_clock -min 25 $reset_port

# SCAN ENABLE
# The core's DFT logic holds the scan enable low in operation, so these functional
# constraints set it to 0 by case analysis. Its one net reaches every clock gate of the array
# (416 at full size) and would not cross the array within a cycle. Shift runs on the
# tester's slower clock and capture holds the enable steady, so scan mode needs no
# single-cycle path from it, and its constraints belong to the chip's DFT flow. The input
# delays keep the port constrained like the core's other inputs.
set scan_enable [get_ports -quiet i_scan_en]
if {[llength $scan_enable] > 0} {
  set_case_analysis 0 $scan_enable
}
set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $scan_enable
set_input_delay -clock port_clock -min 25 $scan_enable

# CORE ISSUE PORT
# The core drives the micro-op and the flush from its commit flops across its own wiring.
set issue_inputs [get_ports -quiet {i_uop_valid i_uop i_flush}]
set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $issue_inputs
set_input_delay -clock port_clock -min 25 $issue_inputs

# The core folds ready into its issue select in the same cycle, so it needs half the cycle.
set issue_ready [get_ports -quiet o_uop_ready]
set_output_delay -clock port_clock -max [expr {0.50 * $clock_period}] $issue_ready
set_output_delay -clock port_clock -min 0 $issue_ready

# CORE REPORTS
# Issued, done, trap, result and idle go straight into core flops after a long route.
set report_outputs [get_ports -quiet {o_issued_valid o_issued_id o_done_valid o_done
  o_trap_valid o_trap_id o_result_valid o_result o_idle}]
set_output_delay -clock port_clock -max [expr {0.30 * $clock_period}] $report_outputs
set_output_delay -clock port_clock -min 0 $report_outputs

# LSU REQUEST
# The LSU arbitrates the request against the core's own traffic before its queue flops.
set request_outputs [get_ports -quiet {o_mem_req_valid o_mem_req}]
set_output_delay -clock port_clock -max [expr {0.40 * $clock_period}] $request_outputs
set_output_delay -clock port_clock -min 0 $request_outputs

# The LSU decides ready from its queue state in the same cycle, so it arrives at mid-cycle.
set request_ready [get_ports -quiet i_mem_req_ready]
set_input_delay -clock port_clock -max [expr {0.50 * $clock_period}] $request_ready
set_input_delay -clock port_clock -min 25 $request_ready

# LSU RESPONSE AND IDLE
# The response and idle leave LSU flops through its data return mux.
set response_inputs [get_ports -quiet {i_mem_rsp_valid i_mem_rsp i_mem_idle}]
set_input_delay -clock port_clock -max [expr {0.30 * $clock_period}] $response_inputs
set_input_delay -clock port_clock -min 25 $response_inputs

# OPERAND DECODE CYCLE
# The tile file read, the decode in mxu_unpk and the wire to the operand registers in
# mxu_arr share t+1 with no register between them (Operand path in the specification).
# mxu_trf gives its slices out 500 ps after the clock, mxu_unpk takes 50 ps of wire and
# 1,050 ps of decode, and mxu_arr has the remaining 900 ps to its registers.
set slice_outputs [get_ports -quiet {o_a_slice o_b_slice}]
set_output_delay -clock port_clock -max [expr {$clock_period - 500}] $slice_outputs
set_output_delay -clock port_clock -min 0 $slice_outputs

set decode_inputs [get_ports -quiet {i_a_slice i_b_slice}]
set_input_delay -clock port_clock -max 550 $decode_inputs
set_input_delay -clock port_clock -min 25 $decode_inputs

set decode_outputs [get_ports -quiet {o_pe_ctl o_a_opnd o_b_opnd}]
set_output_delay -clock port_clock -max [expr {$clock_period - 1600}] $decode_outputs
set_output_delay -clock port_clock -min 0 $decode_outputs

set operand_inputs [get_ports -quiet {i_pe_ctl i_a_opnd i_b_opnd}]
set_input_delay -clock port_clock -max 1600 $operand_inputs
set_input_delay -clock port_clock -min 25 $operand_inputs
