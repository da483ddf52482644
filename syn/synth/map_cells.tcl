# CELL MAPPING
# Shared by make synth and make gl. The adder map is left out, as in the platform flow,
# so adders reach abc as parallel-prefix logic.
proc mxu_map_cells {out lib_args dont_use_args} {
  set platform $::env(FLOW_HOME)/platforms/asap7
  set clock_period 2500

  techmap -map $platform/yoSys/cells_latch_R.v
  dfflibmap {*}$lib_args {*}$dont_use_args
  opt
  setundef -zero

  set constr [open $out.abc.constr w]
  puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
  puts $constr "set_load 3.898"
  close $constr
  abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
    -constr $out.abc.constr -D $clock_period

  splitnets
  opt_clean -purge
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
}
