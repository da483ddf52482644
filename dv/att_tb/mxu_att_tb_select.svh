// TEST SELECTION
function automatic mxu_att_tb_test make_test(mxu_att_tb_env env, string name);
  case (name)
    "one_block": begin
      one_block_test t = new(env);
      return t;
    end
    "many_blocks": begin
      many_blocks_test t = new(env);
      return t;
    end
    "unaligned": begin
      unaligned_test t = new(env);
      return t;
    end
    "one_token": begin
      one_token_test t = new(env);
      return t;
    end
    "within_page": begin
      within_page_test t = new(env);
      return t;
    end
    "g_sweep": begin
      g_sweep_test t = new(env);
      return t;
    end
    "d64": begin
      d64_test t = new(env);
      return t;
    end
    "formats": begin
      formats_test t = new(env);
      return t;
    end
    "back_to_back": begin
      back_to_back_test t = new(env);
      return t;
    end
    "specials": begin
      specials_test t = new(env);
      return t;
    end
    "regs": begin
      regs_test t = new(env);
      return t;
    end
    "gating": begin
      gating_test t = new(env);
      return t;
    end
    "errors": begin
      errors_test t = new(env);
      return t;
    end
    "faults": begin
      faults_test t = new(env);
      return t;
    end
    "random": begin
      random_test t = new(env);
      return t;
    end
    "lsu_edges": begin
      lsu_edges_test t = new(env);
      return t;
    end
    "fence_q", "fence_kv", "fence_bt", "unfenced_q", "unfenced_kv", "unfenced_bt": begin
      fence_test t = new(env, name, name.substr(name.len() - 2, name.len() - 1) == "kv" ? "kv" :
                         name.substr(name.len() - 1, name.len() - 1) == "q" ? "q" : "bt",
                         name.substr(0, 4) == "fence");
      return t;
    end
    "reset_traffic", "reset_abort", "reset_fault", "reset_state": begin
      reset_test t = new(env, name, name.substr(6, name.len() - 1));
      return t;
    end
    "abort_queued", "abort_desc", "abort_stream", "abort_writes", "abort_between", "abort_fault": begin
      abort_test t = new(env, name, name.substr(6, name.len() - 1));
      return t;
    end
    "faults_first", "faults_last": begin
      faults_edge_test t = new(env, name, name == "faults_last");
      return t;
    end
    "faults_multi": begin
      faults_multi_test t = new(env);
      return t;
    end
    "faults_write": begin
      faults_write_test t = new(env);
      return t;
    end
    "faults_prefetch": begin
      faults_prefetch_test t = new(env);
      return t;
    end
    "errors_bounds": begin
      errors_bounds_test t = new(env);
      return t;
    end
    "stream_d128", "stream_d64", "stream_page16": begin
      stream_test t = new(env, name, name != "stream_d64", name == "stream_page16" ? 0 : 4);
      return t;
    end
    "back_to_back_16": begin
      back_to_back_16_test t = new(env);
      return t;
    end
    "latency_one_block": begin
      latency_one_block_test t = new(env);
      return t;
    end
    "data_independence": begin
      data_independence_test t = new(env);
      return t;
    end
    "att_fence_write_rsp", "att_fence_order", "att_tag_reuse", "att_reset_mid",
    "att_two_faults_younger_first", "att_abort_drain", "att_late_write_fault": begin
      protocol_test t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
