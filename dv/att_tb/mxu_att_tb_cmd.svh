// ONE COMMAND
// The descriptor, what the reference model expects of it and what the ports showed.
class mxu_att_tb_cmd;
  int number;  // position in the test
  id_t id;
  addr_t desc_addr;
  descriptor_t desc;
  string label;  // what the stimulus was built for

  // expectation
  bit predicted;
  done_status_e exp_status;
  cause_t exp_cause;
  flags_t exp_flags;
  row_data_t exp_o[addr_t];  // every O row of an OK command
  logic [7:0] streams_of[addr_t];  // rows the command may read, a bit per stream
  longint order_key[addr_t];  // position of a row in its stream's request order
  int k_rows_of_block[int unsigned];
  int k_seen_of_block[int unsigned];
  longint last_key[8];

  // progress
  int accept_cycle = -1;
  int report_cycle = -1;
  int first_req_cycle = -1;
  int first_input_cycle = -1;  // first read after the descriptor, as shown
  int last_rsp_cycle = -1;
  int last_write_rsp_cycle = -1;
  int outstanding;
  int reads;
  int kv_reads;
  int writes;
  bit o_seen[addr_t];
  bit read_fault;  // a read of the command faulted
  int fault_cycle = -1;  // its response
  request_stream_e first_fault_stream;  // of the first faulted read response
  bit any_fault;
  longint fault_seq;
  att_done_t fault_report;  // the oldest faulted request, as a report
  bit cut;  // in the engine at a reset, so never reported
  bit aborted;  // an abort came before the report
  int abort_cycle = -1;
  att_done_t seen;
  int after_stop;  // requests first shown after its read fault

  // inputs that an older command writes
  bit fence_wait;  // fenced behind an older command, predicted again once it is the oldest
  bit late;  // not fenced, predicted again from the data its reads returned
  bit refreshed;
  bit o_changed;  // the second prediction differs from the first
  row_data_t got[addr_t];  // data returned to its reads

  function int g();
    return int'(desc.cfg.g);
  endfunction

  function int d();
    return desc.cfg.d_code == D128_CODE ? 128 : 64;
  endfunction

  function int tokens_per_page();
    return 16 << desc.cfg.page_code;
  endfunction

  function int o_row_count();
    return g() * d() * (desc.cfg.out_bf16 ? 2 : 4) / ROW_BYTES;
  endfunction

  function addr_t o_row_addr(int n);
    return desc.o_addr + addr_t'(n) * ROW_BYTES;
  endfunction

  function bit in_o(addr_t a);
    addr_t offset = a - desc.o_addr;
    return offset < addr_t'(o_row_count() * ROW_BYTES);
  endfunction

  // Row of token t, half h, in the cache at base
  function addr_t kv_row(mxu_att_tb_mem mem, addr_t base, int unsigned t, int h);
    int n = 4 + int'(desc.cfg.page_code);
    int unsigned page = t >> n;
    addr_t ppn = addr_t'(mem.read_word(desc.bt_addr + addr_t'(page) * 4));
    addr_t offset = (ppn << desc.cfg.page_shift) +
        addr_t'(t & ((1 << n) - 1)) * addr_t'(desc.token_stride);
    return base + offset + addr_t'(h * ROW_BYTES);
  endfunction

  function void add_read(addr_t a, request_stream_e s, longint key = 0);
    addr_t r = mxu_att_tb_mem::row_of(a);
    if (!streams_of.exists(r)) streams_of[r] = '0;
    streams_of[r][s] = 1'b1;
    order_key[r] = key;
  endfunction

  function void clear_map();
    streams_of.delete();
    order_key.delete();
    k_rows_of_block.delete();
    k_seen_of_block.delete();
  endfunction

  // Rows a command that passed the descriptor check reads, from the address rules. With
  // extra set the rows are added to the map and the counts are left alone.
  function void map_reads(mxu_att_tb_mem mem, bit extra = 1'b0);
    int n = 4 + int'(desc.cfg.page_code);
    int halves = d() / ROW_BYTES;
    int unsigned first_page = desc.start_token >> n;
    int unsigned last_page = (desc.end_token - 1) >> n;
    for (int i = 0; i < g() * halves; i++) begin
      add_read(desc.q_addr + addr_t'(i * ROW_BYTES), READ_Q, i);
    end
    for (longint unsigned p = first_page; p <= last_page; p++) begin
      add_read(desc.bt_addr + addr_t'(p * 4), READ_BT, longint'((desc.bt_addr + addr_t'(p * 4)) >> 6));
    end
    for (longint unsigned t = desc.start_token; t < desc.end_token; t++) begin
      int unsigned block = int'(t >> 4);
      for (int h = 0; h < halves; h++) begin
        add_read(kv_row(mem, desc.k_base, int'(t), h), READ_K, longint'(2 * t + h));
        add_read(kv_row(mem, desc.v_base, int'(t), h), READ_V, longint'(2 * t + h));
      end
      if (extra) continue;
      if (!k_rows_of_block.exists(block)) k_rows_of_block[block] = 0;
      k_rows_of_block[block] += halves;
    end
    if (!extra) foreach (last_key[s]) last_key[s] = -1;
  endfunction

  function bit may_read(addr_t a);
    return streams_of.exists(mxu_att_tb_mem::row_of(a));
  endfunction

  function request_stream_e stream_of(addr_t a);
    logic [7:0] bits = streams_of[mxu_att_tb_mem::row_of(a)];
    for (int s = 0; s < 5; s++) if (bits[s]) return request_stream_e'(s);
    return WRITE_O;
  endfunction

  function bit is_kv(addr_t a);
    return may_read(a) && stream_of(a) inside {READ_K, READ_V};
  endfunction

  // The same descriptor sent again as a new command
  function mxu_att_tb_cmd copy(int number, id_t id);
    mxu_att_tb_cmd c = new();
    c.number    = number;
    c.id        = id;
    c.desc_addr = desc_addr;
    c.desc      = desc;
    c.label     = label;
    return c;
  endfunction

  function string fmt_name(bit e5m2);
    return FP8_NAME[e5m2];
  endfunction

  function string show();
    return $sformatf("cmd %0d (id %0d, %s)", number, id, label);
  endfunction

  // The descriptor as a designer needs it to rebuild the case
  function string desc_text();
    string fields;
    string config_text;
    fields = $sformatf("desc_addr 0x%0h: q 0x%0h o 0x%0h bt 0x%0h k 0x%0h v 0x%0h tokens [%0d, %0d) stride %0d",
                       desc_addr, desc.q_addr, desc.o_addr, desc.bt_addr, desc.k_base, desc.v_base,
                       desc.start_token, desc.end_token, desc.token_stride);
    config_text = $sformatf("score_scale 0x%08h out_scale 0x%08h config 0x%08h (G %0d D %0d Q %s K %s V %s out %s page %0d shift %0d fence %0d)",
                            desc.score_scale, desc.out_scale, desc.cfg, desc.cfg.g, d(),
                            fmt_name(desc.cfg.q_fmt[0]), fmt_name(desc.cfg.k_fmt[0]),
                            fmt_name(desc.cfg.v_fmt[0]), desc.cfg.out_bf16 ? "BF16" : "FP32",
                            tokens_per_page(), desc.cfg.page_shift, desc.cfg.fence);
    return {fields, " ", config_text};
  endfunction
endclass

function automatic string show_done(att_done_t r);
  return $sformatf("id %0d status %s cause %0d stream %s flags 0x%0h addr 0x%0h", r.id,
                   STATUS_NAME[r.status], r.cause, STREAM_NAME[r.stream], r.flags, r.addr);
endfunction
