module tb_att_mem;
  import mxu_att_pkg::*;
  import mxu_att_spec_pkg::*;
  import mxu_pkg::mem_req_t;
  import mxu_pkg::mem_rsp_t;
  import mxu_pkg::addr_t;
  import mxu_pkg::row_data_t;
  import mxu_pkg::tag_t;
  import mxu_pkg::cause_t;

  // Responses and loop indices are read in part.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam longint RUN_CYCLES = 120_000;
  localparam longint DRAIN_CYCLES = 2_000;
  localparam longint EPOCH_CYCLES = 1_500;
  localparam int LAT_MAX = 40;
  localparam int N_SRC = 5;  // O, DESC, Q, BT, KV, highest priority first
  localparam int SRC_O = 0;
  localparam int SRC_DESC = 1;
  localparam int SRC_KV = 4;
  localparam int MAX_ERRORS = 20;

  typedef struct {
    int              src;
    logic            write;
    addr_t           addr;
    row_data_t       data;
    logic            bank;
    att_dest_t       dest;
    request_stream_e stream;
    tag_t            tag;    // expected, the lowest free tag at the grant
    longint          order;  // grant order
  } req_t;

  typedef struct {
    int        id;
    longint    due;
    bit        stale;  // taken before the last reset
    bit        fault;
    cause_t    cause;
    row_data_t data;
  } lsu_ent_t;

  typedef struct {
    int        id;
    bit        stale;
    bit        fault;
    cause_t    cause;
    row_data_t data;
    tag_t      tag;
  } rsp_rec_t;

  typedef struct {
    bit              valid;
    request_stream_e stream;
    addr_t           addr;
    cause_t          cause;
    longint          order;
  } rec_t;

  // DUT PORTS
  logic                      clk;
  logic                      rst_n;
  logic                      mem_req_valid;
  logic                      mem_req_ready;
  mem_req_t                  mem_req;
  logic                      mem_rsp_valid;
  mem_rsp_t                  mem_rsp;
  logic                      mem_idle;
  att_rd_req_t               desc_req;
  att_rd_req_t               q_req;
  att_rd_req_t               bt_req;
  att_rd_req_t               kv_req;
  att_wr_req_t               o_req;
  logic                      desc_gnt;
  logic                      q_gnt;
  logic                      bt_gnt;
  logic                      kv_gnt;
  logic                      o_gnt;
  att_rd_rsp_t               desc_rsp;
  att_rd_rsp_t               q_rsp;
  att_rd_rsp_t               bt_rsp;
  att_rd_rsp_t               kv_rsp;
  logic        [N_BANKS-1:0] bank_busy;
  logic        [N_BANKS-1:0] read_stop;
  att_fault_t  [N_BANKS-1:0] bank_fault;
  logic        [N_BANKS-1:0] bank_clear;
  logic                      stop_all;
  logic                      flush;
  logic                      quiet;
  logic                      kv_issue;

  mxu_att_mem u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_mem_req_valid(mem_req_valid),
      .i_mem_req_ready(mem_req_ready),
      .o_mem_req      (mem_req),
      .i_mem_rsp_valid(mem_rsp_valid),
      .i_mem_rsp      (mem_rsp),
      .i_mem_idle     (mem_idle),
      .i_desc_req     (desc_req),
      .o_desc_gnt     (desc_gnt),
      .i_q_req        (q_req),
      .o_q_gnt        (q_gnt),
      .i_bt_req       (bt_req),
      .o_bt_gnt       (bt_gnt),
      .i_kv_req       (kv_req),
      .o_kv_gnt       (kv_gnt),
      .i_o_req        (o_req),
      .o_o_gnt        (o_gnt),
      .o_desc_rsp     (desc_rsp),
      .o_q_rsp        (q_rsp),
      .o_bt_rsp       (bt_rsp),
      .o_kv_rsp       (kv_rsp),
      .o_bank_busy    (bank_busy),
      .o_read_stop    (read_stop),
      .o_fault        (bank_fault),
      .i_bank_clear   (bank_clear),
      .i_stop_all     (stop_all),
      .i_flush        (flush),
      .o_quiet        (quiet),
      .o_kv_issue     (kv_issue)
  );

  // BENCH STATE
  longint cycle;
  int errors;
  bit running;

  req_t reqs[int];
  int next_id;
  longint next_order;
  bit pend_valid[N_SRC];
  int pend_id[N_SRC];

  bit tag_busy[TAGS];
  int tag_id[TAGS];
  int port_fifo[$];  // granted, not yet taken by the LSU

  lsu_ent_t lsu[TAGS];
  bit lsu_held[TAGS];
  rsp_rec_t rsp_on_port[$];  // on the port this cycle
  rsp_rec_t rsp_routed[$];  // in the response register this cycle
  rsp_rec_t rsp_out_stage[$];  // read responses in the output register this cycle

  rec_t rec[N_BANKS];
  bit stop[N_BANKS];
  bit idle_seen;

  // stimulus knobs, redrawn every epoch
  int p_src[N_SRC];
  int p_ready;
  int p_fault;
  int lat_max;
  int reset_hold;
  int idle_hold;
  int stop_left;
  int clear_wait[N_BANKS];

  // coverage
  int n_grant[N_SRC];
  int n_fault_read;
  int n_fault_write;
  int n_older_replace;  // a record replaced by an older fault
  int n_younger_kept;  // a younger fault that left the record
  int n_retired_compare;  // a fault compared with a record that has answered
  int n_resets;
  int n_dropped;
  int n_flushes;
  int n_stop_drops;
  int n_skid;
  int n_full;
  int n_clears;

  // HELPERS
  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  function automatic row_data_t rand_row();
    row_data_t d;
    for (int w = 0; w < $bits(row_data_t) / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic request_stream_e src_stream(int src, logic v);
    case (src)
      SRC_O: return WRITE_O;
      SRC_DESC: return READ_DESC;
      2: return READ_Q;
      3: return READ_BT;
      default: return v ? READ_V : READ_K;
    endcase
  endfunction

  function automatic bit eligible(int s);
    if (!pend_valid[s]) return 0;
    if (s == SRC_O || s == SRC_DESC) return 1;
    return !read_stop[reqs[pend_id[s]].bank];
  endfunction

  function automatic int n_busy();
    int n = 0;
    for (int t = 0; t < TAGS; t++) n += int'(tag_busy[t]);
    return n;
  endfunction

  function automatic bit bank_outstanding(int b);
    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy[t] && reqs[tag_id[t]].bank == 1'(b)) return 1;
    end
    foreach (rsp_out_stage[i]) begin
      if (reqs[rsp_out_stage[i].id].bank == 1'(b)) return 1;
    end
    return 0;
  endfunction

  function automatic bit lsu_empty();
    for (int t = 0; t < TAGS; t++) begin
      if (lsu_held[t]) return 0;
    end
    return 1;
  endfunction

  function automatic att_rd_rsp_t routed_out(request_stream_e s);
    case (s)
      READ_DESC: return desc_rsp;
      READ_Q: return q_rsp;
      READ_BT: return bt_rsp;
      default: return kv_rsp;
    endcase
  endfunction

  task automatic new_epoch();
    for (int s = 0; s < N_SRC; s++) p_src[s] = rand_range(0, 100);
    p_src[SRC_O] = rand_range(0, 50);
    if ($urandom % 4 == 0) p_src[SRC_KV] = 100;
    p_ready = ($urandom % 3 == 0) ? rand_range(20, 70) : 100;
    p_fault = rand_range(0, 6);
    lat_max = ($urandom % 2 == 0) ? 4 : LAT_MAX;
  endtask

  // DRIVE A REQUEST PORT
  task automatic drive_ports();
    att_rd_req_t rd [N_SRC];
    att_wr_req_t wr;
    wr = '0;
    for (int s = 0; s < N_SRC; s++) rd[s] = '0;
    for (int s = 0; s < N_SRC; s++) begin
      if (pend_valid[s]) begin
        if (s == SRC_O) begin
          wr.valid = 1'b1;
          wr.addr  = reqs[pend_id[s]].addr;
          wr.bank  = reqs[pend_id[s]].bank;
          wr.data  = reqs[pend_id[s]].data;
        end else begin
          rd[s].valid = 1'b1;
          rd[s].addr  = reqs[pend_id[s]].addr;
          rd[s].bank  = reqs[pend_id[s]].bank;
          rd[s].dest  = reqs[pend_id[s]].dest;
        end
      end
    end
    o_req <= wr;
    desc_req <= rd[SRC_DESC];
    q_req <= rd[2];
    bt_req <= rd[3];
    kv_req <= rd[SRC_KV];
  endtask

  task automatic new_request(int s);
    req_t r;
    r.src   = s;
    r.write = s == SRC_O;
    // the id sits in the address, so every request is told apart on the port
    r.addr  = {32'(next_id), 26'($urandom), 6'd0};
    r.data  = r.write ? rand_row() : '0;
    r.bank  = 1'($urandom);
    r.dest  = att_dest_t'($urandom);
    if (r.write) r.dest = '0;
    r.stream = src_stream(s, r.dest.v);
    r.tag = '0;
    r.order = -1;
    // a stopped bank gets no new read, as its command has stopped
    if (!r.write && s != SRC_DESC && stop[r.bank]) return;
    reqs[next_id] = r;
    pend_valid[s] = 1;
    pend_id[s] = next_id;
    next_id++;
  endtask

  task automatic clear_model();
    for (int s = 0; s < N_SRC; s++) pend_valid[s] = 0;
    for (int t = 0; t < TAGS; t++) tag_busy[t] = 0;
    port_fifo.delete();
    rsp_routed.delete();
    rsp_out_stage.delete();
    for (int b = 0; b < N_BANKS; b++) begin
      rec[b]  = '{0, READ_DESC, '0, '0, 0};
      stop[b] = 0;
    end
  endtask

  // CHECKS OF THE CYCLE THAT ENDS AT THIS EDGE
  task automatic check_cycle();
    logic [N_SRC-1:0] gnt;
    int first;
    gnt   = {kv_gnt, bt_gnt, q_gnt, desc_gnt, o_gnt};

    // grants and priority
    first = -1;
    for (int s = N_SRC - 1; s >= 0; s--) if (eligible(s)) first = s;
    if (gnt != 0) begin
      if (!$onehot(gnt)) fail($sformatf("grants %b", gnt));
      else if (first < 0 || !gnt[first])
        fail($sformatf("grant %b, highest eligible %0d", gnt, first));
      if (stop_all) fail("grant under stop_all");
      if (!idle_seen) fail("grant before the LSU was idle");
      if (n_busy() == TAGS) fail("grant with every tag busy");
    end else if (first >= 0 && !stop_all && idle_seen && !mem_req_valid && n_busy() < TAGS) begin
      fail($sformatf("stream %0d not granted with the port empty", first));
    end

    // bank state
    for (int b = 0; b < N_BANKS; b++) begin
      if (bank_busy[b] != bank_outstanding(b))
        fail($sformatf("bank %0d busy %0b", b, bank_busy[b]));
      if (read_stop[b] != stop[b]) fail($sformatf("bank %0d read stop %0b", b, read_stop[b]));
      if (bank_fault[b].valid != rec[b].valid) begin
        fail($sformatf("bank %0d fault valid %0b", b, bank_fault[b].valid));
      end else if (rec[b].valid && (bank_fault[b].stream != rec[b].stream ||
                                    bank_fault[b].addr != rec[b].addr ||
                                    bank_fault[b].cause != rec[b].cause)) begin
        fail($sformatf(
             "bank %0d fault %s %h %0d, expected %s %h %0d",
             b,
             bank_fault[b].stream.name(),
             bank_fault[b].addr,
             bank_fault[b].cause,
             rec[b].stream.name(),
             rec[b].addr,
             rec[b].cause
             ));
      end
    end
    if (quiet != (n_busy() == 0 && rsp_out_stage.size() == 0)) fail($sformatf("quiet %0b", quiet));

    // routed responses
    begin
      bit expect_valid[4];
      request_stream_e rs[4];
      att_rd_rsp_t got;
      rs = '{READ_DESC, READ_Q, READ_BT, READ_K};
      for (int i = 0; i < 4; i++) expect_valid[i] = 0;
      if (rsp_out_stage.size() > 0) begin
        req_t r = reqs[rsp_out_stage[0].id];
        if (!r.write) begin
          got = routed_out(r.stream);
          for (int i = 0; i < 4; i++) begin
            if (rs[i] == r.stream || (rs[i] == READ_K && r.stream == READ_V))
              expect_valid[i] = 1;
          end
          if (got.bank != r.bank || got.dest != r.dest || got.fault != rsp_out_stage[0].fault ||
              (!rsp_out_stage[0].fault && got.data != rsp_out_stage[0].data)) begin
            fail($sformatf(
                 "response of request %0d routed with bank %0b dest %h fault %0b",
                 rsp_out_stage[0].id,
                 got.bank,
                 got.dest,
                 got.fault
                 ));
          end
        end
      end
      if (desc_rsp.valid != expect_valid[0] || q_rsp.valid != expect_valid[1] ||
          bt_rsp.valid != expect_valid[2] || kv_rsp.valid != expect_valid[3]) begin
        fail($sformatf(
             "response valids %b%b%b%b, expected %b%b%b%b",
             desc_rsp.valid,
             q_rsp.valid,
             bt_rsp.valid,
             kv_rsp.valid,
             expect_valid[0],
             expect_valid[1],
             expect_valid[2],
             expect_valid[3]
             ));
      end
    end
  endtask

  // UPDATES AT THIS EDGE
  // The port is handled before the grants, and the grants before the response that frees
  // its tag, as in the registers of the unit.
  task automatic update_model();
    logic [N_SRC-1:0] gnt;
    bit take;
    gnt  = {kv_gnt, bt_gnt, q_gnt, desc_gnt, o_gnt};

    // port
    take = mem_req_valid && mem_req_ready;
    if (kv_issue != (take && port_fifo.size() > 0 && reqs[port_fifo[0]].src == SRC_KV)) begin
      fail("kv_issue does not match the request taken");
    end
    if (mem_req_valid && !mem_req_ready && port_fifo.size() > 1) n_skid++;
    if (take) begin
      if (port_fifo.size() == 0) begin
        fail("request on the port that was never granted");
      end else begin
        int   id = port_fifo.pop_front();
        req_t r = reqs[id];
        if (mem_req.write != r.write || mem_req.addr != r.addr || mem_req.tag != r.tag ||
            (r.write && mem_req.data != r.data)) begin
          fail($sformatf(
               "port request w%0b a%h t%0d, expected request %0d w%0b a%h t%0d",
               mem_req.write,
               mem_req.addr,
               mem_req.tag,
               id,
               r.write,
               r.addr,
               r.tag
               ));
        end
        if (lsu_held[mem_req.tag])
          fail($sformatf("tag %0d sent while the LSU holds it", mem_req.tag));
        lsu_held[mem_req.tag] = 1;
        lsu[mem_req.tag] = '{
            id,
            cycle + longint'(rand_range(1, lat_max)),
            0,
            $urandom % 100 < p_fault,
            cause_t'(rand_range(1, 15)),
            rand_row()
        };
      end
    end

    // grants
    for (int s = 0; s < N_SRC; s++) begin
      if (gnt[s]) begin
        int id = pend_id[s];
        int t = -1;
        for (int u = TAGS - 1; u >= 0; u--) if (!tag_busy[u]) t = u;
        reqs[id].tag = tag_t'(t);
        reqs[id].order = next_order++;
        tag_busy[t] = 1;
        tag_id[t] = id;
        port_fifo.push_back(id);
        pend_valid[s] = 0;
        n_grant[s]++;
      end
    end
    if (n_busy() == TAGS) n_full++;

    // response register: free the tag, merge a fault and pass a read response to the output
    // register
    rsp_out_stage.delete();
    if (rsp_routed.size() > 0) begin
      rsp_rec_t rr = rsp_routed.pop_front();
      req_t r = reqs[rr.id];
      int b = int'(r.bank);
      tag_busy[rr.tag] = 0;
      if (!r.write) rsp_out_stage.push_back(rr);
      if (rr.fault) begin
        if (r.write) n_fault_write++;
        else n_fault_read++;
        if (rec[b].valid) begin
          bit retired = 1;
          for (int t = 0; t < TAGS; t++) begin
            if (tag_busy[t] && reqs[tag_id[t]].order == rec[b].order) retired = 0;
          end
          if (retired) n_retired_compare++;
        end
        if (!rec[b].valid || r.order < rec[b].order) begin
          if (rec[b].valid) n_older_replace++;
          rec[b] = '{1, r.stream, r.addr, rr.cause, r.order};
        end else begin
          n_younger_kept++;
        end
        if (!r.write) stop[b] = 1;
      end
    end

    // the response on the port moves to the response register, or is dropped
    if (rsp_on_port.size() > 0) begin
      rsp_rec_t rr = rsp_on_port.pop_front();
      lsu_held[rr.tag] = 0;
      if (idle_seen) begin
        if (rr.stale) fail("a response from before reset was not dropped by the bench model");
        rsp_routed.push_back(rr);
      end else begin
        n_dropped++;
        if (!rr.stale) fail("a current response arrived before the LSU was idle");
      end
    end

    // the idle input of this cycle
    if (mem_idle) idle_seen = 1;
  endtask

  // NEXT CYCLE'S STIMULUS
  task automatic drive_next();
    int due[$];

    // LSU response, any due entry in any order
    mem_rsp_valid <= 1'b0;
    for (int t = 0; t < TAGS; t++) if (lsu_held[t] && lsu[t].due <= cycle) due.push_back(t);
    // the LSU holds a tag until the end of its response cycle
    if (due.size() > 0 && $urandom % 4 != 0) begin
      int t = due[$urandom%due.size()];
      mem_rsp_t m;
      m.tag   = tag_t'(t);
      m.fault = lsu[t].fault;
      m.cause = lsu[t].fault ? lsu[t].cause : '0;
      m.data  = lsu[t].data;
      mem_rsp_valid <= 1'b1;
      mem_rsp <= m;
      rsp_on_port.push_back('{lsu[t].id, lsu[t].stale, lsu[t].fault, m.cause, lsu[t].data, tag_t'(t)
                            });
      lsu[t].due = longint'(1) << 62;
    end
    mem_idle <= lsu_empty() && idle_hold == 0;
    if (idle_hold > 0) idle_hold--;
    mem_req_ready <= $urandom % 100 < p_ready;

    // reset
    if (reset_hold > 0) begin
      reset_hold--;
      rst_n <= reset_hold == 0;
    end else if (running && $urandom % 9000 == 0) begin
      reset_hold = rand_range(1, 4);
      idle_hold  = rand_range(0, 30);
      rst_n <= 1'b0;
      n_resets++;
    end

    // stop, drain and flush
    flush <= 1'b0;
    if (stop_left > 0) begin
      stop_left--;
      if (stop_left == 0) begin
        if (quiet && stop_all && !flush) begin
          flush <= 1'b1;
          n_flushes++;
        end else begin
          stop_left = 1;
        end
      end
    end else if (stop_all && !flush) begin
      stop_all <= 1'b0;
    end else if (running && !stop_all && $urandom % 5000 == 0) begin
      stop_all <= 1'b1;
      stop_left = rand_range(1, 60);
    end

    // bank clear once the bank is idle, after a stop or now and then
    bank_clear <= '0;
    for (int b = 0; b < N_BANKS; b++) begin
      if (!bank_outstanding(b) && (stop[b] || rec[b].valid || $urandom % 500 == 0)) begin
        if (clear_wait[b] == 0) begin
          clear_wait[b] = rand_range(1, 200);
        end else if (--clear_wait[b] == 0) begin
          bank_clear[b] <= 1'b1;
          n_clears++;
        end
      end
    end

    // requests
    for (int s = 0; s < N_SRC; s++) begin
      // a requester may take a few cycles to drop a read of a stopped bank
      if (pend_valid[s] && s != SRC_O && s != SRC_DESC && stop[reqs[pend_id[s]].bank] &&
          $urandom % 3 == 0) begin
        reqs.delete(pend_id[s]);
        pend_valid[s] = 0;
        n_stop_drops++;
      end
      if (!pend_valid[s] && running && $urandom % 100 < p_src[s]) new_request(s);
    end
    drive_ports();
  endtask

  // CLOCK AND MAIN LOOP
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    cycle = 0;
    errors = 0;
    next_id = 0;
    next_order = 0;
    running = 1;
    idle_seen = 0;
    reset_hold = 3;
    idle_hold = 5;
    stop_left = 0;
    for (int t = 0; t < TAGS; t++) lsu_held[t] = 0;
    for (int b = 0; b < N_BANKS; b++) clear_wait[b] = 0;
    clear_model();
    new_epoch();
    rst_n = 1'b0;
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    mem_idle = 1'b0;
    stop_all = 1'b0;
    flush = 1'b0;
    bank_clear = '0;
    drive_ports();

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        // registers clear at this edge, and requests held by the LSU go stale
        clear_model();
        foreach (rsp_on_port[i]) lsu_held[rsp_on_port[i].tag] = 0;
        rsp_on_port.delete();
        idle_seen = 0;
        for (int t = 0; t < TAGS; t++) lsu[t].stale = 1;
        if (mem_rsp_valid) n_dropped++;
      end else begin
        check_cycle();
        if (flush) clear_model();
        for (int b = 0; b < N_BANKS; b++) begin
          if (bank_clear[b]) begin
            rec[b]  = '{0, READ_DESC, '0, '0, 0};
            stop[b] = 0;
          end
        end
        update_model();
      end
      if (cycle % EPOCH_CYCLES == 0) new_epoch();
      if (cycle == RUN_CYCLES) running = 0;
      drive_next();
      cycle++;
      if (!running && reset_hold == 0 && stop_left == 0 && quiet && lsu_empty() &&
          port_fifo.size() == 0 && cycle > RUN_CYCLES + 100) begin
        break;
      end
      if (cycle > RUN_CYCLES + DRAIN_CYCLES) begin
        fail("the port did not drain");
        break;
      end
    end
    finish();
  end

  // RESULTS AND COVERAGE
  task automatic finish();
    string names[N_SRC] = '{"O", "DESC", "Q", "BT", "KV"};
    for (int s = 0; s < N_SRC; s++) begin
      $display("grants %-4s %0d", names[s], n_grant[s]);
      if (n_grant[s] < 100) fail($sformatf("too few %s grants", names[s]));
    end
    $display("faults read %0d write %0d, older replaced %0d, younger kept %0d, answered record %0d",
             n_fault_read, n_fault_write, n_older_replace, n_younger_kept, n_retired_compare);
    $display("resets %0d, dropped responses %0d, flushes %0d, stop drops %0d, clears %0d",
             n_resets, n_dropped, n_flushes, n_stop_drops, n_clears);
    $display("cycles with every tag busy %0d, with the skid full %0d", n_full, n_skid);
    if (n_fault_read < 20 || n_fault_write < 5) fail("too few faults");
    if (n_older_replace < 5 || n_younger_kept < 5 || n_retired_compare < 5) begin
      fail("too few fault record cases");
    end
    if (n_resets < 3 || n_dropped < 3 || n_flushes < 3 || n_stop_drops < 5 || n_clears < 10) begin
      fail("too few resets, drops, flushes, stop drops or clears");
    end
    if (n_full < 10 || n_skid < 10) fail("every tag busy or the skid full too rarely");
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL %0d errors", errors);
    end
    $finish;
  endtask

endmodule
