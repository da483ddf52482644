// Top-level testbench: clock, reset, the matrix unit and the selected test.
module tb_top;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_csr_tests_pkg::*;
  import mxu_tb_replay_tests_pkg::*;
  import mxu_tb_order_tests_pkg::*;
  import mxu_tb_cover_tests_pkg::*;
  import mxu_tb_crand_tests_pkg::*;
  import mxu_tb_drain_tests_pkg::*;
  import mxu_tb_meet_tests_pkg::*;
  import mxu_tb_corner_tests_pkg::*;
  import mxu_tb_reset_tests_pkg::*;
  import mxu_tb_num_tests_pkg::*;
  import mxu_tb_review_tests_pkg::*;
  import mxu_tb_hazard_tests_pkg::*;
  import mxu_tb_meet_port_tests_pkg::*;
  import mxu_tb_scan_tests_pkg::*;
  import mxu_tb_lsu_edge_tests_pkg::*;
  import mxu_tb_csr_map_tests_pkg::*;
  import mxu_tb_idle_tests_pkg::*;


  logic clk = 1'b0;
  always #5 clk = ~clk;

  mxu_tb_if bus (.clk(clk));

  // ACCUMULATOR CLOCK GATE PROBE
  // The enable of every cell's gate, read through the hierarchy, because the gates change
  // nothing at the ports.
  logic [ROWS-1:0][COLS-1:0] acc_gate_open;

  for (genvar row = 0; row < ROWS; row++) begin : g_gate_row
    for (genvar col = 0; col < COLS; col++) begin : g_gate_col
      assign acc_gate_open[row][col] =
          u_dut.u_arr.g_row[row].g_col[col].u_pe.u_acc_gate.i_en ||
          u_dut.u_arr.g_row[row].g_col[col].u_pe.u_acc_gate.i_test_en;
    end
  end

  // SCAN REGISTER PROBE
  // Every operand register, odd-row drain copy and accumulator pair of the array against its
  // D input and its gated clock, for the scan tests.
  logic [ROWS-1:0] a_loaded;
  logic [ROWS-1:0] a_changed;
  logic [ROWS-1:0][7:0] a_edges;
  logic [COLS-1:0] b_loaded;
  logic [COLS-1:0] b_changed;
  logic [COLS-1:0][7:0] b_edges;
  logic [ROWS/2-1:0][COLS-1:0] odd_loaded;
  logic [ROWS/2-1:0][COLS-1:0] odd_changed;
  logic [ROWS/2-1:0][COLS-1:0][7:0] odd_edges;
  logic [ROWS-1:0][COLS-1:0] sum_loaded;
  logic [ROWS-1:0][COLS-1:0] sum_changed;
  logic [ROWS-1:0][COLS-1:0][7:0] sum_edges;
  logic [ROWS-1:0][COLS-1:0] carry_loaded;
  logic [ROWS-1:0][COLS-1:0] carry_changed;
  logic [ROWS-1:0][COLS-1:0][7:0] carry_edges;
  logic scan_widths_match;

  // The drain and accumulator probes take their widths from the package, because Verilator
  // takes no parameter from a name inside a generate block of the unit. The scan tests fail
  // if they differ.
  initial begin
    scan_widths_match = $bits(u_dut.u_arr.g_pair[0].g_col[0].odd_r) == $bits(pe_out_t);
    scan_widths_match &= $bits(u_dut.u_arr.g_row[1].g_col[0].u_pe.o_pe) == $bits(pe_out_t);
    scan_widths_match &= $bits(u_dut.u_arr.g_row[0].g_col[0].u_pe.sum_r) == WIN_W;
    scan_widths_match &= $bits(u_dut.u_arr.g_row[0].g_col[0].u_pe.sum_nxt) == WIN_W;
    scan_widths_match &= $bits(u_dut.u_arr.g_row[0].g_col[0].u_pe.carry_r) == WIN_W;
    scan_widths_match &= $bits(u_dut.u_arr.g_row[0].g_col[0].u_pe.carry_nxt) == WIN_W;
    scan_widths_match &= $bits(u_dut.u_arr.g_a_reg[0].opnd_r) == $bits(u_dut.u_arr.i_a_opnd[0]);
    scan_widths_match &= $bits(u_dut.u_arr.g_b_reg[0].opnd_r) == $bits(u_dut.u_arr.i_b_opnd[0]);
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_scan_a
    mxu_tb_reg_probe #(
        .WIDTH($bits(u_dut.u_arr.i_a_opnd[row]))
    ) u_probe (
        .i_clk    (clk),
        .i_reg_clk(u_dut.u_arr.g_a_reg[row].opnd_clk),
        .i_d      (u_dut.u_arr.i_a_opnd[row]),
        .i_q      (u_dut.u_arr.g_a_reg[row].opnd_r),
        .o_loaded (a_loaded[row]),
        .o_changed(a_changed[row]),
        .o_edges  (a_edges[row])
    );
  end

  for (genvar col = 0; col < COLS; col++) begin : g_scan_b
    mxu_tb_reg_probe #(
        .WIDTH($bits(u_dut.u_arr.i_b_opnd[col]))
    ) u_probe (
        .i_clk    (clk),
        .i_reg_clk(u_dut.u_arr.g_b_reg[col].opnd_clk),
        .i_d      (u_dut.u_arr.i_b_opnd[col]),
        .i_q      (u_dut.u_arr.g_b_reg[col].opnd_r),
        .o_loaded (b_loaded[col]),
        .o_changed(b_changed[col]),
        .o_edges  (b_edges[col])
    );
  end

  for (genvar pair = 0; pair < ROWS / 2; pair++) begin : g_scan_pair
    for (genvar col = 0; col < COLS; col++) begin : g_scan_col
      mxu_tb_reg_probe #(
          .WIDTH($bits(pe_out_t))
      ) u_probe (
          .i_clk    (clk),
          .i_reg_clk(u_dut.u_arr.g_pair[pair].g_col[col].drain_clk),
          .i_d      (u_dut.u_arr.g_row[2*pair+1].g_col[col].u_pe.o_pe),
          .i_q      (u_dut.u_arr.g_pair[pair].g_col[col].odd_r),
          .o_loaded (odd_loaded[pair][col]),
          .o_changed(odd_changed[pair][col]),
          .o_edges  (odd_edges[pair][col])
      );
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_scan_row
    for (genvar col = 0; col < COLS; col++) begin : g_scan_col
      mxu_tb_reg_probe #(
          .WIDTH(WIN_W)
      ) u_sum_probe (
          .i_clk    (clk),
          .i_reg_clk(u_dut.u_arr.g_row[row].g_col[col].u_pe.acc_clk),
          .i_d      (u_dut.u_arr.g_row[row].g_col[col].u_pe.sum_nxt),
          .i_q      (u_dut.u_arr.g_row[row].g_col[col].u_pe.sum_r),
          .o_loaded (sum_loaded[row][col]),
          .o_changed(sum_changed[row][col]),
          .o_edges  (sum_edges[row][col])
      );

      mxu_tb_reg_probe #(
          .WIDTH(WIN_W)
      ) u_carry_probe (
          .i_clk    (clk),
          .i_reg_clk(u_dut.u_arr.g_row[row].g_col[col].u_pe.acc_clk),
          .i_d      (u_dut.u_arr.g_row[row].g_col[col].u_pe.carry_nxt),
          .i_q      (u_dut.u_arr.g_row[row].g_col[col].u_pe.carry_r),
          .o_loaded (carry_loaded[row][col]),
          .o_changed(carry_changed[row][col]),
          .o_edges  (carry_edges[row][col])
      );
    end
  end

  mxu_tb_gate_if gate_bus (
      .clk          (clk),
      .acc_gate_open(acc_gate_open),
      .scan_en      (bus.scan_en),
      .widths_match (scan_widths_match),
      .a_loaded     (a_loaded),
      .a_changed    (a_changed),
      .a_edges      (a_edges),
      .b_loaded     (b_loaded),
      .b_changed    (b_changed),
      .b_edges      (b_edges),
      .odd_loaded   (odd_loaded),
      .odd_changed  (odd_changed),
      .odd_edges    (odd_edges),
      .sum_loaded   (sum_loaded),
      .sum_changed  (sum_changed),
      .sum_edges    (sum_edges),
      .carry_loaded (carry_loaded),
      .carry_changed(carry_changed),
      .carry_edges  (carry_edges)
  );

  mxu_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (bus.rst_n),
      .i_scan_en      (bus.scan_en),
      .i_uop_valid    (bus.uop_valid),
      .o_uop_ready    (bus.uop_ready),
      .i_uop          (bus.uop),
      .i_flush        (bus.flush),
      .o_issued_valid (bus.issued_valid),
      .o_issued_id    (bus.issued_id),
      .o_done_valid   (bus.done_valid),
      .o_done         (bus.done),
      .o_trap_valid   (bus.trap_valid),
      .o_trap_id      (bus.trap_id),
      .o_result_valid (bus.result_valid),
      .o_result       (bus.result),
      .o_idle         (bus.idle),
      .o_mem_req_valid(bus.mem_req_valid),
      .i_mem_req_ready(bus.mem_req_ready),
      .o_mem_req      (bus.mem_req),
      .i_mem_rsp_valid(bus.mem_rsp_valid),
      .i_mem_rsp      (bus.mem_rsp),
      .i_mem_idle     (bus.mem_idle)
  );

  mxu_tb_env  env;
  mxu_tb_test test;
  string      test_name;
  int         seed;
  int         watchdog;

  function automatic string one_line(string text);
    string line = text;
    foreach (line[n]) if (line[n] == "\n") line[n] = " ";
    return line;
  endfunction

  // TEST SELECTION
  function automatic mxu_tb_test make_test(mxu_tb_env env, string name);
    case (name)
      "smoke_int8": return mxu_tb_maker#(smoke_int8_test)::make(env);
      "rand_int8": begin
        rand_stream_test t = new(env, name, 300, 1'b1, 1'b0);
        return t;
      end
      "rand_int": begin
        rand_stream_test t = new(env, name, 400, 1'b0, 1'b1);
        return t;
      end
      "reset_mid": return mxu_tb_maker#(reset_mid_test)::make(env);
      "latency_22": return mxu_tb_maker#(latency_22_test)::make(env);
      "busy_97": return mxu_tb_maker#(busy_97_test)::make(env);
      "b2b_same_c": return mxu_tb_maker#(b2b_same_c_test)::make(env);
      "dbuf_stream": return mxu_tb_maker#(dbuf_stream_test)::make(env);
      "load_bw": return mxu_tb_maker#(load_bw_test)::make(env);
      "int_corners": return mxu_tb_maker#(int_corners_test)::make(env);
      "fault_row15": begin
        fault_row_test t = new(env, name, 15);
        return t;
      end
      "fault_row0": begin
        fault_row_test t = new(env, name, 0);
        return t;
      end
      "fault_two": return mxu_tb_maker#(fault_two_test)::make(env);
      "fault_pass_readc": return mxu_tb_maker#(fault_pass_readc_test)::make(env);
      "fault_restart_row": return mxu_tb_maker#(fault_restart_row_test)::make(env);
      "flush_offer": return mxu_tb_maker#(flush_offer_test)::make(env);
      "flush_fault": return mxu_tb_maker#(flush_fault_test)::make(env);
      "flush_issue": return mxu_tb_maker#(flush_issue_test)::make(env);
      "fault_soak": return mxu_tb_maker#(fault_soak_test)::make(env);
      "store_overlap": return mxu_tb_maker#(store_overlap_test)::make(env);
      "fp_random": begin
        fp_random_test t = new(env, name, 300);
        return t;
      end
      "fp_vectors": return mxu_tb_maker#(fp_vectors_test)::make(env);
      "fp_gating": return mxu_tb_maker#(fp_gating_test)::make(env);
      "fp_format_switch": return mxu_tb_maker#(fp_format_switch_test)::make(env);
      "csr_reset": return mxu_tb_maker#(csr_reset_test)::make(env);
      "csr_access": return mxu_tb_maker#(csr_access_test)::make(env);
      "csr_fflags": return mxu_tb_maker#(csr_fflags_test)::make(env);
      "csr_order": return mxu_tb_maker#(csr_order_test)::make(env);
      "csr_status": return mxu_tb_maker#(csr_status_test)::make(env);
      "replay_flush_early": return mxu_tb_maker#(replay_flush_early_test)::make(env);
      "replay_war_short": return mxu_tb_maker#(replay_war_short_test)::make(env);
      "replay_store_load": return mxu_tb_maker#(replay_store_load_test)::make(env);
      "replay_two_faults_younger_first":
      return mxu_tb_maker#(replay_two_faults_younger_first_test)::make(env);
      "order_two_loads": return mxu_tb_maker#(order_two_loads_test)::make(env);
      "order_load_store": return mxu_tb_maker#(order_load_store_test)::make(env);
      "cover_all_tags": return mxu_tb_maker#(cover_all_tags_test)::make(env);
      "cover_reserved_tiles": return mxu_tb_maker#(cover_reserved_tiles_test)::make(env);
      "cover_flush_trap": return mxu_tb_maker#(cover_flush_trap_test)::make(env);
      "crand_mix": return mxu_tb_named_maker#(crand_mix_test)::make(env, name);
      "crand_fp": return mxu_tb_named_maker#(crand_fp_test)::make(env, name);
      "crand_mem": return mxu_tb_named_maker#(crand_mem_test)::make(env, name);
      "crand_dense": return mxu_tb_named_maker#(crand_dense_test)::make(env, name);
      "crand_status": return mxu_tb_named_maker#(crand_status_test)::make(env, name);
      "crand_fault_flush": return mxu_tb_named_maker#(crand_fault_flush_test)::make(env, name);
      "crand_reset": return mxu_tb_named_maker#(crand_reset_test)::make(env, name);
      "drain_reuse": return mxu_tb_maker#(drain_reuse_test)::make(env);
      "reset_beat0": begin
        reset_beat_test t = new(env, name, 0);
        return t;
      end
      "reset_beat1": begin
        reset_beat_test t = new(env, name, 1);
        return t;
      end
      "flush_chain_int8": begin
        flush_chain_test t = new(env, name, FMT_INT8);
        return t;
      end
      "flush_chain_e4m3": begin
        flush_chain_test t = new(env, name, FMT_E4M3);
        return t;
      end
      "meet_store_source": return mxu_tb_maker#(meet_store_source_test)::make(env);
      "meet_c_order": return mxu_tb_maker#(meet_c_order_test)::make(env);
      "meet_two_loads": return mxu_tb_maker#(meet_two_loads_test)::make(env);
      "meet_queue_full": return mxu_tb_maker#(meet_queue_full_test)::make(env);
      "meet_flush_issue": return mxu_tb_maker#(meet_flush_issue_test)::make(env);
      "meet_freeze_chain_int8": begin
        meet_freeze_chain_test t = new(env, name, FMT_INT8);
        return t;
      end
      "meet_freeze_chain_e4m3": begin
        meet_freeze_chain_test t = new(env, name, FMT_E4M3);
        return t;
      end
      "meet_csr_fault": return mxu_tb_maker#(meet_csr_fault_test)::make(env);
      "meet_drain_neighbour": return mxu_tb_maker#(meet_drain_neighbour_test)::make(env);
      "meet_done_port": return mxu_tb_maker#(meet_done_port_test)::make(env);
      "corner_booth_min": return mxu_tb_maker#(corner_booth_min_test)::make(env);
      "corner_chain_switch": return mxu_tb_maker#(corner_chain_switch_test)::make(env);
      "corner_fault_row15": return mxu_tb_maker#(corner_fault_row15_test)::make(env);
      "corner_latency_data": return mxu_tb_maker#(corner_latency_data_test)::make(env);
      "reset_sweep": begin
        reset_sweep_test t = new(env, name, '{2, 3, 4});
        return t;
      end
      "reset_sweep_1": begin
        reset_sweep_test t = new(env, name, '{1});
        return t;
      end
      "reset_mma_t1_int8": begin
        reset_mma_test t = new(env, name, 1, FMT_INT8, FIRST_LOAD);
        return t;
      end
      "reset_mma_t1_e4m3": begin
        reset_mma_test t = new(env, name, 1, FMT_E4M3, FIRST_CSRW);
        return t;
      end
      "reset_mma_t9_int8": begin
        reset_mma_test t = new(env, name, 9, FMT_INT8, FIRST_ZERO);
        return t;
      end
      "reset_mma_t9_e5m2": begin
        reset_mma_test t = new(env, name, 9, FMT_E5M2, FIRST_CSRR);
        return t;
      end
      "num_model": return mxu_tb_maker#(num_model_test)::make(env);
      "num_vectors": return mxu_tb_maker#(num_vectors_test)::make(env);
      "num_chain": return mxu_tb_maker#(num_chain_test)::make(env);
      "num_gating": return mxu_tb_maker#(num_gating_test)::make(env);
      "num_random": begin
        num_random_test t = new(env, name, 300);
        return t;
      end
      "review_gating": return mxu_tb_maker#(review_gating_test)::make(env);
      "review_c_port": return mxu_tb_maker#(review_c_port_test)::make(env);
      "review_mem_pass": return mxu_tb_maker#(review_mem_pass_test)::make(env);
      "hazard_queue_edge": return mxu_tb_maker#(hazard_queue_edge_test)::make(env);
      "hazard_drain_edge": return mxu_tb_maker#(hazard_drain_edge_test)::make(env);
      "hazard_store_war": return mxu_tb_maker#(hazard_store_war_test)::make(env);
      "hazard_fault_edge": return mxu_tb_maker#(hazard_fault_edge_test)::make(env);
      "hazard_after_flush": return mxu_tb_maker#(hazard_after_flush_test)::make(env);
      "hazard_chain_edge": return mxu_tb_maker#(hazard_chain_edge_test)::make(env);
      "hazard_mem_stall": return mxu_tb_maker#(hazard_mem_stall_test)::make(env);
      "hazard_csr_flight": return mxu_tb_maker#(hazard_csr_flight_test)::make(env);
      "hazard_replay_load": begin
        hazard_replay_test t = new(env, name, 1'b0);
        return t;
      end
      "hazard_replay_store": begin
        hazard_replay_test t = new(env, name, 1'b1);
        return t;
      end
      "hazard_rand": return mxu_tb_named_maker#(hazard_rand_test)::make(env, name);
      "hazard_rand_fault": return mxu_tb_named_maker#(hazard_rand_fault_test)::make(env, name);
      "reset_sweep_long": begin
        reset_sweep_test t = new(env, name, '{5, 16});
        return t;
      end
      "reset_cut_int8": begin
        reset_cut_sweep_test t = new(env, name, FMT_INT8, '{1, 2, 3, 5, 16});
        return t;
      end
      "reset_cut_int4": begin
        reset_cut_sweep_test t = new(env, name, FMT_INT4, '{1, 2, 3, 5, 16});
        return t;
      end
      "reset_cut_e4m3": begin
        reset_cut_sweep_test t = new(env, name, FMT_E4M3, '{1, 2, 3, 5, 16});
        return t;
      end
      "reset_cut_e5m2": begin
        reset_cut_sweep_test t = new(env, name, FMT_E5M2, '{1, 2, 3, 5, 16});
        return t;
      end
      "reset_mem": begin
        reset_mem_test t = new(env, name, '{1, 2, 3, 5, 16}, 40);
        return t;
      end
      "scan_idle": return mxu_tb_maker#(scan_idle_test)::make(env);
      "fast_lsu": return mxu_tb_maker#(fast_lsu_test)::make(env);
      "addr_bits": return mxu_tb_maker#(addr_bits_test)::make(env);
      "csr_map": return mxu_tb_maker#(csr_map_test)::make(env);
      "idle_timing": return mxu_tb_maker#(idle_timing_test)::make(env);
      default: return null;
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_int8";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 200000;
    void'($urandom(seed));

    env = new(bus, gate_bus);
    env.trace = $test$plusargs("TRACE");
    test = make_test(env, test_name);
    if (test == null) begin
      $display("RESULT: FAIL %s unknown test", test_name);
      $fatal(1, "unknown test");
    end else if (test.name != test_name) begin
      $display("RESULT: FAIL %s selects the test %s", test_name, test.name);
      $fatal(1, "wrong test");
    end else begin
      $display("test %s seed %0d", test_name, seed);
    end

    fork
      env.run();
    join_none
    fork
      test.run();
      begin
        while (env.cycle < watchdog) @(env.tick);
        env.error($sformatf("watchdog expired after %0d cycles", watchdog));
      end
      begin
        while (env.sb.errors < 20) @(env.tick);
      end
    join_any

    env.rules.report();
    $display("cycles %0d, issued %0d, done reports %0d, results %0d, traps %0d, rows compared %0d",
             env.cycle, env.sb.issues, env.sb.dones, env.sb.results, env.sb.traps,
             env.sb.compared_rows);
    if (env.sb.errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s %s", test_name, one_line(env.sb.first_error));
      $fatal(1, "test failed");
    end
  end

endmodule
