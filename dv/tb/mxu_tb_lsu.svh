typedef struct {
  tag_t      tag;
  bit        write;
  addr_t     addr;
  row_data_t data;
  bit        fault;
  cause_t    cause;
  int        due;
  bit        stale;  // sent before the last reset
} lsu_entry_t;

class mxu_tb_lsu;
  mxu_tb_cfg cfg;
  logic [7:0] mem[addr_t];
  cause_t fault_once[addr_t];  // next access to the row address faults
  int latency_once[addr_t];  // latency of the next access to the row address
  lsu_entry_t open_q[$];
  bit tag_open[N_TAGS];
  int hold_until = -1;  // no response before this cycle
  bit ready_state;  // value of the current ready burst
  int ready_left;  // cycles left in the current ready burst

  // drive for the next cycle
  bit ready;
  bit rsp_valid;
  mem_rsp_t rsp;
  bit rsp_stale;
  bit rsp_write;
  bit idle = 1'b1;

  // statistics
  int requests;
  int reads;
  int writes;
  int faults;
  int max_open;
  int first_read_cycle = -1;
  int last_read_rsp_cycle = -1;
  int latency_count[int];  // requests by drawn latency

  function new(mxu_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function logic [7:0] fill_byte(addr_t a);
    return a[7:0] ^ a[15:8] ^ a[23:16] ^ 8'h5A;
  endfunction

  function row_data_t read_row(addr_t a);
    row_data_t d;
    for (int n = 0; n < ROW_BYTES; n++) begin
      addr_t byte_addr = a + addr_t'(n);
      d[8*n+:8] = mem.exists(byte_addr) ? mem[byte_addr] : fill_byte(byte_addr);
    end
    return d;
  endfunction

  function void write_row(addr_t a, row_data_t d);
    for (int n = 0; n < ROW_BYTES; n++) mem[a+addr_t'(n)] = d[8*n+:8];
  endfunction

  function void add_fault(addr_t a, cause_t cause);
    fault_once[a] = cause;
  endfunction

  function int draw_latency();
    if (cfg.lat_shape == LAT_SKEWED && $urandom_range(99, 0) >= cfg.long_pct) begin
      return $urandom_range(cfg.lat_min + 3, cfg.lat_min);
    end
    return $urandom_range(cfg.lat_max, cfg.lat_min);
  endfunction

  // A request taken at the end of this cycle, for the given row of its op (-1 when
  // unknown). Returns a contract violation or "".
  function string take(mem_req_t q, int cycle, int row = -1);
    lsu_entry_t e;
    if (tag_open[q.tag]) return $sformatf("tag %0d reused while outstanding", q.tag);
    if (open_q.size() + int'(rsp_valid) >= OUTSTANDING_REQUESTS)
      return $sformatf("more than %0d requests outstanding", OUTSTANDING_REQUESTS);

    e.tag   = q.tag;
    e.write = q.write;
    e.addr  = q.addr;
    e.stale = 1'b0;
    e.due   = cycle + draw_latency();
    if (latency_once.exists(q.addr)) begin
      e.due = cycle + latency_once[q.addr];
      latency_once.delete(q.addr);
    end
    if (latency_count.exists(e.due - cycle)) latency_count[e.due-cycle]++;
    else latency_count[e.due-cycle] = 1;
    e.fault = 1'b0;
    e.cause = '0;
    if (fault_once.exists(q.addr)) begin
      e.fault = 1'b1;
      e.cause = fault_once[q.addr];
      fault_once.delete(q.addr);
    end else if (cfg.fault_per_mille > 0 && (row < 0 || cfg.fault_rows[row]) &&
                 $urandom_range(999, 0) < cfg.fault_per_mille) begin
      e.fault = 1'b1;
      e.cause = cause_t'($urandom_range(15, 1));
    end

    // Writes land in request order, a faulted write lands nowhere.
    if (q.write) begin
      if (!e.fault) write_row(q.addr, q.data);
      e.data = rand_row();
      writes++;
    end else begin
      e.data = e.fault ? rand_row() : read_row(q.addr);
      reads++;
      if (first_read_cycle < 0) first_read_cycle = cycle;
    end
    if (e.fault) faults++;

    tag_open[q.tag] = 1'b1;
    open_q.push_back(e);
    requests++;
    if (open_q.size() > max_open) max_open = open_q.size();
    return "";
  endfunction

  // The response driven in the cycle that just ended was taken
  function void retire(int cycle);
    if (!rsp_valid) return;
    tag_open[rsp.tag] = 1'b0;
    if (!rsp_write && !rsp_stale) last_read_rsp_cycle = cycle;
  endfunction

  function void mark_stale();
    foreach (open_q[n]) open_q[n].stale = 1'b1;
    rsp_stale = 1'b1;
  endfunction

  function void plan(int next_cycle);
    int due_q[$];
    rsp_valid = 1'b0;
    rsp_stale = 1'b0;
    if (next_cycle >= hold_until) begin
      foreach (open_q[n]) begin
        if (n < cfg.reorder_window && open_q[n].due <= next_cycle) due_q.push_back(n);
      end
    end

    // Any due response may go first, which reorders them.
    if (due_q.size() > 0) begin
      int n = due_q[$urandom_range(due_q.size()-1, 0)];
      rsp_valid = 1'b1;
      rsp.tag   = open_q[n].tag;
      rsp.data  = open_q[n].data;
      rsp.fault = open_q[n].fault;
      rsp.cause = open_q[n].cause;
      rsp_stale = open_q[n].stale;
      rsp_write = open_q[n].write;
      open_q.delete(n);
    end
    if (cfg.ready_burst_max <= 1) begin
      ready = ($urandom_range(99, 0) < cfg.req_ready_pct);
    end else begin
      if (ready_left <= 0) begin
        ready_state = ($urandom_range(99, 0) < cfg.req_ready_pct);
        ready_left  = $urandom_range(cfg.ready_burst_max, 1);
      end
      ready_left--;
      ready = ready_state;
    end
    idle  = (open_q.size() == 0) && !rsp_valid;
  endfunction
endclass
