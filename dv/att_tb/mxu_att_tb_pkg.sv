package mxu_att_tb_pkg;
  import mxu_pkg::mem_req_t;
  import mxu_pkg::mem_rsp_t;
  import mxu_pkg::addr_t;
  import mxu_pkg::row_data_t;
  import mxu_pkg::tag_t;
  import mxu_pkg::cause_t;
  import mxu_pkg::id_t;
  import mxu_att_pkg::att_cmd_t;
  import mxu_att_pkg::att_done_t;
  import mxu_att_pkg::status_e;
  import mxu_att_pkg::stream_e;
  import mxu_att_pkg::flags_t;
  import mxu_att_pkg::fp32_t;
  import mxu_att_pkg::REG_ADDR_W;
  import mxu_att_pkg::REG_W;
  import mxu_att_spec_pkg::*;
  import mxu_att_ref_pkg::mxu_att_mem;
  import mxu_att_ref_pkg::mxu_att_ref_model;
  import mxu_att_ref_pkg::att_o_row_t;

  `include "mxu_att_tb_util.svh"

  `include "mxu_att_tb_mem.svh"

  `include "mxu_att_tb_lsu.svh"

  `include "mxu_att_tb_cmd.svh"

  `include "mxu_att_tb_stim.svh"

  `include "mxu_att_tb_driver.svh"

  `include "mxu_att_tb_scoreboard.svh"

  `include "mxu_att_tb_env.svh"

  `include "mxu_att_tb_tests.svh"

  `include "mxu_att_tb_tests_flow.svh"

  `include "mxu_att_tb_tests_perf.svh"

  `include "mxu_att_tb_tests_protocol.svh"

  `include "mxu_att_tb_select.svh"

endpackage
