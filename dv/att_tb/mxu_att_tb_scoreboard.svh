// Requests that may still appear after a stop (a read fault response or an abort pulse): the
// two that the engine's output stage can hold, whenever the port takes them.
localparam int STOP_SLACK = 2;

class mxu_att_tb_scoreboard;
  mxu_att_tb_mem mem;
  mxu_att_ref_model model;
  int cycle;
  bit trace;
  int errors;
  string first_error = "";

  mxu_att_tb_cmd live[$];  // taken and not reported, in command order
  mxu_att_tb_cmd reported[$];
  mxu_att_tb_cmd tag_cmd[TAGS];
  request_stream_e tag_stream[TAGS];
  longint tag_seq[TAGS];
  int abort_cycle = -1;  // last abort pulse with commands in the engine
  bit aborting;
  int abort_extra;  // requests first shown after that pulse
  int stop_slack = STOP_SLACK;  // +STOP_SLACK=n widens it to look past a known violation
  bit report_now;  // a done report in this cycle

  // REGISTER MODEL
  bit gate_en;
  logic [31:0] busy_cycles;
  logic [63:0] kv_bytes;
  logic [31:0] cmd_count[4];  // by status
  bit counter_unknown[logic [REG_ADDR_W-1:0]];  // cleared in a cycle with an increment
  logic [REG_ADDR_W-1:0] clear_q[$];
  bit read_open;  // a read was taken in the last cycle
  logic [REG_ADDR_W-1:0] read_addr;
  logic [31:0] read_expect;
  logic [31:0] read_mask;
  logic [31:0] last_rdata;
  int reg_reads;
  int reg_writes;

  // statistics
  int reports;
  int status_count[4];
  int o_rows_checked;
  int o_rows_written;
  int kv_requests;
  int reads;
  int overlap_requests;
  bit last_kv;  // the request just checked reads K or V  // requests of a command taken while an older one was unreported
  flags_t flags_seen;  // expected flags of OK reports
  int first_fault_stop = -1;

  function new(mxu_att_tb_mem mem);
    this.mem = mem;
    model    = new(mem);
    void'($value$plusargs("STOP_SLACK=%d", stop_slack));
  endfunction

  function void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // PREDICTION
  function void predict(mxu_att_tb_cmd c, mxu_att_tb_mem image);
    mxu_att_mem saved = model.mem;
    model.mem = image;
    model.run(c.desc_addr);
    model.mem = saved;
    c.predicted  = 1'b1;
    c.exp_status = model.status;
    c.exp_cause  = cause_t'(model.cause);
    c.exp_flags  = model.flags;
    c.exp_o.delete();
    foreach (model.o_rows[n]) c.exp_o[model.o_rows[n].addr] = model.o_rows[n].data;
  endfunction

  // ACCEPTANCE
  // The expectation is taken from memory as it stands when the command is taken. A command
  // whose inputs lie in the O of an older one is predicted again later (refresh_fenced and
  // refresh_late).
  function void accepted(mxu_att_tb_cmd c);
    row_data_t row;
    c.accept_cycle = cycle;
    row = mem.read_row(mxu_att_tb_mem::row_of(c.desc_addr));
    c.desc = descriptor_t'(row);
    predict(c, mem);
    if (trace) begin
      string sums = "";
      for (int g = 0; g < c.g(); g++) sums = {sums, $sformatf(" %0.3f", fp32_real(model.l_bits[g]))};
      $display("%0d expect %s status %0d cause %0d flags 0x%0h l%s", cycle, c.show(), model.status,
               model.cause, model.flags, sums);
    end
    if (c.desc_addr[5:0] == 0) c.add_read(c.desc_addr, READ_DESC);
    if (model.status == DONE_OK) begin
      c.map_reads(mem);
      check_read_set(c);
      if (c.exp_o.size() != c.o_row_count()) begin
        error($sformatf("%s: the model gives %0d O rows, the descriptor %0d", c.show(),
                        c.exp_o.size(), c.o_row_count()));
      end
      if (c.desc.cfg.fence && live.size() > 0) c.fence_wait = 1'b1;
      else if (!c.desc.cfg.fence) map_late(c);
    end
    live.push_back(c);
  endfunction

  // A command without the fence may read an older command's O row before or after it is
  // written, so its map holds the rows of both cases.
  function void map_late(mxu_att_tb_cmd c);
    mxu_att_tb_view after = new(mem);
    foreach (live[n]) begin
      if (live[n].exp_status != DONE_OK) continue;
      foreach (c.streams_of[a]) if (live[n].in_o(a)) c.late = 1'b1;
      foreach (live[n].exp_o[a]) after.write_row(a, live[n].exp_o[a]);
    end
    if (c.late) c.map_reads(after, 1'b1);
    if (c.late && trace) $display("%0d %s reads O of an older command", cycle, c.show());
  endfunction

  function bit same_o(row_data_t a[addr_t], row_data_t b[addr_t]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[r]) if (!b.exists(r) || b[r] != a[r]) return 1'b0;
    return 1'b1;
  endfunction

  // Every older command has reported, so memory holds their O writes.
  function void refresh_fenced(mxu_att_tb_cmd c);
    row_data_t first_o[addr_t] = c.exp_o;
    c.fence_wait = 1'b0;
    c.clear_map();
    predict(c, mem);
    if (c.desc_addr[5:0] == 0) c.add_read(c.desc_addr, READ_DESC);
    if (c.exp_status == DONE_OK) begin
      c.map_reads(mem);
      check_read_set(c);
    end
    c.refreshed = 1'b1;
    c.o_changed = !same_o(first_o, c.exp_o);
    if (trace) $display("%0d %s predicted again, O %s", cycle, c.show(), c.o_changed ? "changed" : "unchanged");
  endfunction

  // Takes the data each read of the command returned, old or new row by row.
  function void refresh_late(mxu_att_tb_cmd c);
    mxu_att_tb_view image = new(mem);
    row_data_t first_o[addr_t] = c.exp_o;
    int missing = 0;
    addr_t example;
    c.late = 1'b0;
    foreach (c.got[a]) image.write_row(a, c.got[a]);
    predict(c, image);
    foreach (model.reads[a]) begin
      if (!c.got.exists(a)) begin
        missing++;
        example = a;
      end
    end
    if (missing > 0) begin
      error($sformatf("%s writes O without having read %0d of its input rows, e.g. 0x%0h", c.show(),
                      missing, example));
    end
    c.refreshed = 1'b1;
    c.o_changed = !same_o(first_o, c.exp_o);
    if (trace) $display("%0d %s predicted from its reads, O %s", cycle, c.show(), c.o_changed ? "changed" : "unchanged");
  endfunction

  // The testbench's own row map against the rows the model read
  function void check_read_set(mxu_att_tb_cmd c);
    int extra;
    int missing;
    addr_t example;
    foreach (model.reads[a]) begin
      if (!c.streams_of.exists(a)) begin
        extra++;
        example = a;
      end
    end
    foreach (c.streams_of[a]) begin
      if (!model.reads.exists(a)) begin
        missing++;
        example = a;
      end
    end
    if (extra + missing > 0) begin
      error($sformatf("%s: row map and reference model disagree, %0d rows only in the model, %0d only in the map, e.g. 0x%0h",
                      c.show(), extra, missing, example));
    end
  endfunction

  // LSU REQUEST
  // A read belongs to the oldest unreported command that may read its row, a write to the
  // oldest one whose O holds the row and has not had it yet.
  function mxu_att_tb_cmd owner(mem_req_t q);
    if (!q.write) begin
      foreach (live[n]) if (live[n].may_read(q.addr)) return live[n];
      return null;
    end
    foreach (live[n]) if (live[n].in_o(q.addr) && !live[n].o_seen.exists(q.addr)) return live[n];
    return null;
  endfunction

  function string live_text();
    string text = "";
    foreach (live[n]) text = {text, "\n    ", live[n].show(), " ", live[n].desc_text()};
    return text == "" ? " none" : text;
  endfunction

  // Checks a request taken in this cycle, first shown on the port in cycle shown
  function void request(mem_req_t q, lsu_entry_t e, int shown);
    mxu_att_tb_cmd c;
    request_stream_e s;
    string kind = q.write ? "write" : "read";
    last_kv = 1'b0;
    if (q.addr[5:0] != 0) error($sformatf("%s at 0x%0h is not 64-byte aligned", kind, q.addr));
    c = owner(q);
    tag_cmd[q.tag] = c;
    tag_seq[q.tag] = e.seq;
    if (c == null) begin
      if (q.write) begin
        bit twice = 1'b0;
        foreach (live[n]) if (live[n].in_o(q.addr)) twice = 1'b1;
        if (twice) error($sformatf("O row 0x%0h written twice", q.addr));
        else error($sformatf("write at 0x%0h outside the O of every unreported command; commands:%s",
                             q.addr, live_text()));
      end else begin
        error($sformatf("read at 0x%0h of a row no unreported command may read; commands:%s",
                        q.addr, live_text()));
      end
      return;
    end

    s = q.write ? WRITE_O : c.stream_of(q.addr);
    tag_stream[q.tag] = s;
    c.outstanding++;
    if (c.first_req_cycle < 0) c.first_req_cycle = cycle;
    if (live[0] != c) overlap_requests++;

    // stop rules
    if (c.read_fault && shown > c.fault_cycle) begin
      c.after_stop++;
      if (c.after_stop > stop_slack) begin
        error($sformatf("%s: %s at 0x%0h sent in cycle %0d, after its read fault response in cycle %0d (%0d such requests)",
                        c.show(), kind, q.addr, shown, c.fault_cycle, c.after_stop));
      end
    end
    if (c.aborted && shown > c.abort_cycle) begin
      abort_extra++;
      if (abort_extra > stop_slack) begin
        error($sformatf("%s: %s at 0x%0h sent in cycle %0d, after the abort in cycle %0d (%0d such requests)",
                        c.show(), kind, q.addr, shown, c.abort_cycle, abort_extra));
      end
    end

    if (e.fault && (!c.any_fault || e.seq < c.fault_seq)) begin
      c.any_fault = 1'b1;
      c.fault_seq = e.seq;
      c.fault_report = done_report(c.id, DONE_FAULT, e.cause, s, '0, q.addr);
    end

    if (q.write) write(c, q, e);
    else begin
      if (c.late) c.got[mxu_att_tb_mem::row_of(q.addr)] = e.data;
      c.reads++;
      reads++;
      if (s inside {READ_K, READ_V}) begin
        last_kv = 1'b1;
        c.kv_reads++;
        kv_requests++;
      end
      if (s != READ_DESC && c.first_input_cycle < 0) c.first_input_cycle = shown;
      if (s != READ_DESC) read_order(c, q.addr, s);
      if (c.exp_status == DONE_ERROR && s != READ_DESC) begin
        error($sformatf("%s: read at 0x%0h after a descriptor that fails the check (cause %0d)",
                        c.show(), q.addr, c.exp_cause));
      end
    end
  endfunction

  // READ ORDER
  // Q rows, block-table rows, K rows and V rows each go out in increasing order, the V rows
  // of a block only after every K row of that block, and a fenced command reads nothing but
  // its descriptor while an older command is unreported.
  function void read_order(mxu_att_tb_cmd c, addr_t a, request_stream_e s);
    addr_t r = mxu_att_tb_mem::row_of(a);
    longint key = c.order_key[r];
    if (c.desc.cfg.fence && older_unreported(c)) begin
      error($sformatf("%s is fenced but read %s row 0x%0h while %s was unreported", c.show(),
                      STREAM_NAME[s], a, live[0].show()));
    end
    if (key <= c.last_key[s]) begin
      error($sformatf("%s: %s row 0x%0h (position %0d) requested after position %0d", c.show(),
                      STREAM_NAME[s], a, key, c.last_key[s]));
    end
    c.last_key[s] = key;
    if (s == READ_K) begin
      int unsigned block = int'(key / 32);
      if (!c.k_seen_of_block.exists(block)) c.k_seen_of_block[block] = 0;
      c.k_seen_of_block[block]++;
    end else if (s == READ_V) begin
      int unsigned block = int'(key / 32);
      int seen = c.k_seen_of_block.exists(block) ? c.k_seen_of_block[block] : 0;
      if (seen != c.k_rows_of_block[block]) begin
        error($sformatf("%s: V row 0x%0h of block %0d requested after %0d of the block's %0d K rows",
                        c.show(), a, block, seen, c.k_rows_of_block[block]));
      end
    end
  endfunction

  // An older command is unreported after the report of this cycle.
  function bit older_unreported(mxu_att_tb_cmd c);
    int older = 0;
    foreach (live[n]) begin
      if (live[n] == c) break;
      older++;
    end
    return older > (report_now ? 1 : 0);
  endfunction

  // O WRITE
  function void write(mxu_att_tb_cmd c, mem_req_t q, lsu_entry_t e);
    addr_t last = '0;
    bit has_last = 1'b0;
    // every read has returned once the command writes
    if (c.late) refresh_late(c);
    c.writes++;
    o_rows_written++;
    foreach (c.o_seen[a]) begin
      if (!has_last || a > last) last = a;
      has_last = 1'b1;
    end
    c.o_seen[q.addr] = 1'b1;
    if (has_last && q.addr < last) begin
      error($sformatf("%s: O row 0x%0h written after row 0x%0h", c.show(), q.addr, last));
    end
    if (c.exp_status != DONE_OK) begin
      error($sformatf("%s: O row 0x%0h written by a command whose descriptor fails with cause %0d",
                      c.show(), q.addr, c.exp_cause));
      return;
    end
    if (c.read_fault) begin
      error($sformatf("%s: O row 0x%0h written after a read of the command faulted", c.show(),
                      q.addr));
    end
    if (!c.exp_o.exists(q.addr)) begin
      error($sformatf("%s: O row 0x%0h has no expected value", c.show(), q.addr));
      return;
    end
    o_rows_checked++;
    if (q.data != c.exp_o[q.addr]) row_mismatch(c, q.addr, c.exp_o[q.addr], q.data);
  endfunction

  function void row_mismatch(mxu_att_tb_cmd c, addr_t a, row_data_t want, row_data_t got);
    int bytes_per = c.desc.cfg.out_bf16 ? 2 : 4;
    int per_row = ROW_BYTES / bytes_per;
    int index = int'((a - c.desc.o_addr) / ROW_BYTES) * per_row;
    int differ = 0;
    string text = "";
    for (int n = 0; n < per_row; n++) begin
      logic [31:0] w = bytes_per == 2 ? 32'(want[16*n+:16]) : want[32*n+:32];
      logic [31:0] s = bytes_per == 2 ? 32'(got[16*n+:16]) : got[32*n+:32];
      if (w != s) begin
        if (differ < 4) begin
          text = {text, $sformatf(" (g %0d, d %0d) expected 0x%0h seen 0x%0h;", (index + n) / c.d(),
                                  (index + n) % c.d(), w, s)};
        end
        differ++;
      end
    end
    error($sformatf("%s: O row 0x%0h, %0d of %0d elements differ:%s stimulus %s", c.show(), a,
                    differ, per_row, text, c.desc_text()));
  endfunction

  // LSU RESPONSE, taken by the engine in this cycle
  function void response(mem_rsp_t r, lsu_entry_t e);
    mxu_att_tb_cmd c = tag_cmd[r.tag];
    tag_cmd[r.tag] = null;
    if (c == null || e.stale) return;
    c.outstanding--;
    c.last_rsp_cycle = cycle;
    if (e.write) c.last_write_rsp_cycle = cycle;
    if (r.fault && !e.write && !c.read_fault) begin
      c.first_fault_stream = tag_stream[r.tag];
      c.read_fault = 1'b1;
      c.fault_cycle = cycle;
      if (first_fault_stop < 0) first_fault_stop = cycle;
    end
  endfunction

  // DONE REPORT
  function void done(att_done_t r);
    mxu_att_tb_cmd c;
    att_done_t want;
    reports++;
    status_count[r.status]++;
    if (live.size() == 0) begin
      error($sformatf("done report (%s) with no command unreported", show_done(r)));
      return;
    end
    c = live.pop_front();
    c.report_cycle = cycle;
    c.seen = r;
    reported.push_back(c);
    // o_cmd_ready may rise with the last ABORTED report
    if (live.size() == 0 || !live[0].aborted) aborting = 1'b0;

    if (c.aborted && cycle > c.abort_cycle) begin
      want = done_report(c.id, DONE_ABORTED);
    end else if (c.any_fault) begin
      want = c.fault_report;
    end else if (c.exp_status == DONE_ERROR) begin
      want = done_report(c.id, DONE_ERROR, c.exp_cause, READ_DESC, '0, c.desc_addr);
    end else begin
      want = done_report(c.id, DONE_OK, '0, READ_DESC, c.exp_flags);
      flags_seen |= c.exp_flags;
    end
    if (r != want) begin
      error($sformatf("%s report: expected %s, seen %s; stimulus %s", c.show(), show_done(want),
                      show_done(r), c.desc_text()));
    end

    if (c.outstanding != 0) begin
      error($sformatf("%s reported with %0d of its requests outstanding", c.show(), c.outstanding));
    end
    if (live.size() > 0 && live[0].fence_wait && !live[0].aborted) refresh_fenced(live[0]);
    if (want.status == DONE_ABORTED) return;
    if (c.read_fault && c.writes != 0) begin
      error($sformatf("%s: %0d O rows written although a read faulted", c.show(), c.writes));
    end
    if (want.status == DONE_OK || (want.status == DONE_FAULT && !c.read_fault)) begin
      if (c.o_seen.size() != c.o_row_count()) begin
        error($sformatf("%s reported %s after %0d of its %0d O rows", c.show(),
                        STATUS_NAME[want.status], c.o_seen.size(), c.o_row_count()));
      end
    end
  endfunction

  // ABORT pulse in this cycle
  function void abort();
    if (live.size() == 0) return;
    abort_cycle = cycle;
    aborting = 1'b1;
    abort_extra = 0;
    foreach (live[n]) begin
      if (!live[n].aborted) begin
        live[n].aborted = 1'b1;
        live[n].abort_cycle = cycle;
      end
    end
  endfunction

  // Commands in the engine at reset get no report.
  function void reset();
    live.delete();
    foreach (tag_cmd[n]) tag_cmd[n] = null;
    aborting = 1'b0;
    gate_en = 1'b0;
    busy_cycles = '0;
    kv_bytes = '0;
    foreach (cmd_count[n]) cmd_count[n] = '0;
    counter_unknown.delete();
    clear_q.delete();
    read_open = 1'b0;
  endfunction

  // REGISTERS
  function logic [31:0] counter_value(logic [REG_ADDR_W-1:0] a);
    case (a)
      BUSY_CYCLES_OFFSET: return busy_cycles;
      KV_BYTES_LO_OFFSET: return kv_bytes[31:0];
      KV_BYTES_HI_OFFSET: return kv_bytes[63:32];
      CMD_OK_OFFSET: return cmd_count[DONE_OK];
      CMD_ERROR_OFFSET: return cmd_count[DONE_ERROR];
      CMD_FAULT_OFFSET: return cmd_count[DONE_FAULT];
      CMD_ABORTED_OFFSET: return cmd_count[DONE_ABORTED];
      default: return '0;
    endcase
  endfunction

  function bit is_counter(logic [REG_ADDR_W-1:0] a);
    return a >= BUSY_CYCLES_OFFSET && a <= CMD_ABORTED_OFFSET;
  endfunction

  // A read taken in this cycle, with o_idle of this cycle
  function void reg_read(logic [REG_ADDR_W-1:0] addr, bit idle);
    logic [REG_ADDR_W-1:0] a = {addr[REG_ADDR_W-1:2], 2'b00};
    reg_reads++;
    read_open = 1'b1;
    read_addr = addr;
    read_mask = '1;
    case (a)
      ID_OFFSET: read_expect = ID_RESET;
      CAPS_OFFSET: read_expect = CAPS_RESET;
      CTRL_OFFSET: read_expect = 32'(gate_en) << GATE_EN_BIT;
      STATUS_OFFSET: begin
        read_expect = 32'(!idle) << BUSY_BIT;
        // ABORTING and the queue count follow internal timing while work is in the engine.
        if (!(idle && live.size() == 0)) begin
          read_mask = ~((32'd1 << ABORTING_BIT) | (32'd7 << QUEUE_COUNT_LSB));
        end
      end
      default: begin
        read_expect = counter_value(a);
        if (counter_unknown.exists(a)) read_mask = '0;
      end
    endcase
  endfunction

  function void reg_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data);
    logic [REG_ADDR_W-1:0] a = {addr[REG_ADDR_W-1:2], 2'b00};
    reg_writes++;
    if (a == CTRL_OFFSET) gate_en = data[GATE_EN_BIT];
    if (is_counter(a)) clear_q.push_back(a);
  endfunction

  // Read data shown in this cycle
  function void reg_rdata(bit rvalid, logic [31:0] data);
    if (rvalid && !read_open) error("o_reg_rvalid without a read taken in the cycle before");
    if (!rvalid && read_open) error($sformatf("no read data in the cycle after the read of 0x%02h", read_addr));
    if (rvalid && read_open) begin
      last_rdata = data;
      if ((data & read_mask) != (read_expect & read_mask)) begin
        error($sformatf("register 0x%02h read 0x%08h, expected 0x%08h (bits checked 0x%08h)",
                        read_addr, data, read_expect, read_mask));
      end
      if ({read_addr[REG_ADDR_W-1:2], 2'b00} == STATUS_OFFSET &&
          int'(data[QUEUE_COUNT_LSB+:3]) > QUEUE_DEPTH) begin
        error($sformatf("STATUS shows %0d queued commands", data[QUEUE_COUNT_LSB+:3]));
      end
    end
    read_open = 1'b0;
  endfunction

  // Counter updates of this cycle, after the reads of this cycle saw the old values
  function void cycle_end(bit busy, bit kv_taken, bit report, logic [1:0] status);
    bit bumped[logic [REG_ADDR_W-1:0]];
    if (busy) begin
      busy_cycles++;
      bumped[BUSY_CYCLES_OFFSET] = 1'b1;
    end
    if (kv_taken) begin
      kv_bytes += 64;
      bumped[KV_BYTES_LO_OFFSET] = 1'b1;
      bumped[KV_BYTES_HI_OFFSET] = 1'b1;
    end
    if (report) begin
      cmd_count[status]++;
      bumped[CMD_OK_OFFSET + 8'(4 * int'(status))] = 1'b1;
    end
    foreach (clear_q[n]) begin
      logic [REG_ADDR_W-1:0] a = clear_q[n];
      case (a)
        BUSY_CYCLES_OFFSET: busy_cycles = '0;
        KV_BYTES_LO_OFFSET: kv_bytes[31:0] = '0;
        KV_BYTES_HI_OFFSET: kv_bytes[63:32] = '0;
        default: cmd_count[(int'(a) - int'(CMD_OK_OFFSET)) / 4] = '0;
      endcase
      // The order of a clear and an increment in one cycle is not defined.
      if (bumped.exists(a)) counter_unknown[a] = 1'b1;
      else if (counter_unknown.exists(a)) counter_unknown.delete(a);
    end
    clear_q.delete();
    if (live.size() == 0 || !live[0].aborted) aborting = 1'b0;
  endfunction

  function string pending_summary();
    string text = $sformatf("%0d commands unreported", live.size());
    if (live.size() > 0) begin
      text = {text, $sformatf(", oldest %s taken in cycle %0d with %0d reads, %0d writes, %0d outstanding",
                              live[0].show(), live[0].accept_cycle, live[0].reads, live[0].writes,
                              live[0].outstanding)};
    end
    return text;
  endfunction
endclass
