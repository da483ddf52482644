typedef struct {
  tag_t      tag;
  bit        write;
  addr_t     addr;
  row_data_t data;
  bit        fault;
  cause_t    cause;
  int        due;
  bit        stale;  // taken before the last reset
  longint    seq;  // request order
  int        taken;  // cycle
} lsu_entry_t;

// LSU MODEL
// Reads take the memory contents of the cycle in which they are taken and writes land in
// that cycle too, so both follow request order.
class mxu_att_tb_lsu;
  mxu_att_tb_cfg cfg;
  mxu_att_tb_mem mem;
  cause_t fault_rows[addr_t];  // every access to the row faults
  cause_t fault_once[addr_t];  // the next access to the row faults
  int delay_rows[addr_t];  // cycles added to the latency of every access to the row
  int write_delay;  // cycles added to the latency of every write
  lsu_entry_t open_q[$];
  bit tag_open[TAGS];
  longint seq;
  bit ready_state;
  int ready_left;

  // driven in the next cycle
  bit ready;
  bit rsp_valid;
  mem_rsp_t rsp;
  lsu_entry_t rsp_entry;
  bit idle = 1'b1;

  // statistics
  int requests;
  int reads;
  int writes;
  int faults;
  int max_open;
  int stalls;

  function new(mxu_att_tb_cfg cfg, mxu_att_tb_mem mem);
    this.cfg = cfg;
    this.mem = mem;
  endfunction

  function void add_fault(addr_t a, cause_t cause, bit once = 1'b0);
    if (once) fault_once[mxu_att_tb_mem::row_of(a)] = cause;
    else fault_rows[mxu_att_tb_mem::row_of(a)] = cause;
  endfunction

  function void clear_faults();
    fault_rows.delete();
    fault_once.delete();
  endfunction

  function void hold_row(addr_t a, int cycles);
    delay_rows[mxu_att_tb_mem::row_of(a)] = cycles;
  endfunction

  function int draw_latency();
    return $urandom_range(cfg.lat_max, cfg.lat_min);
  endfunction

  function int outstanding();
    return open_q.size() + int'(rsp_valid);
  endfunction

  // A request taken at the end of this cycle. Returns its entry and a port rule it breaks,
  // or "".
  function string take(mem_req_t q, int cycle, output lsu_entry_t e);
    string violation = "";
    addr_t row = mxu_att_tb_mem::row_of(q.addr);
    if (tag_open[q.tag]) violation = $sformatf("tag %0d reused while outstanding", q.tag);
    else if (outstanding() >= TAGS) violation = $sformatf("more than %0d requests outstanding", TAGS);

    e.tag   = q.tag;
    e.write = q.write;
    e.addr  = q.addr;
    e.stale = 1'b0;
    e.seq   = seq++;
    e.taken = cycle;
    e.due   = cycle + draw_latency() + (q.write ? write_delay : 0) +
        (delay_rows.exists(row) ? delay_rows[row] : 0);
    e.fault = 1'b0;
    e.cause = '0;
    if (fault_once.exists(row)) begin
      e.fault = 1'b1;
      e.cause = fault_once[row];
      fault_once.delete(row);
    end else if (fault_rows.exists(row)) begin
      e.fault = 1'b1;
      e.cause = fault_rows[row];
    end

    // A faulted write lands nowhere, and faulted read data is garbage.
    if (q.write) begin
      if (!e.fault) mem.write_row(row, q.data);
      e.data = rand_row();
      writes++;
    end else begin
      e.data = e.fault ? rand_row() : mem.read_row(row);
      reads++;
    end
    if (e.fault) faults++;

    tag_open[q.tag] = 1'b1;
    open_q.push_back(e);
    requests++;
    if (open_q.size() > max_open) max_open = open_q.size();
    return violation;
  endfunction

  // The response shown in the cycle that just ended was taken, so its tag is free again.
  function void retire();
    if (rsp_valid) tag_open[rsp.tag] = 1'b0;
  endfunction

  // A request of the engine since the last reset, taken before this cycle, still waits for
  // its response.
  function bit engine_open(int cycle);
    foreach (open_q[n]) if (!open_q[n].stale && open_q[n].taken < cycle) return 1'b1;
    return 1'b0;
  endfunction

  function void mark_stale();
    foreach (open_q[n]) open_q[n].stale = 1'b1;
    rsp_entry.stale = 1'b1;
  endfunction

  // Any due response may go first, so responses come in any order.
  function void plan(int next_cycle);
    int due_q[$];
    rsp_valid = 1'b0;
    foreach (open_q[n]) if (open_q[n].due <= next_cycle) due_q.push_back(n);
    if (due_q.size() > 0) begin
      int n = due_q[$urandom_range(due_q.size() - 1, 0)];
      rsp_valid = 1'b1;
      rsp_entry = open_q[n];
      rsp.tag   = open_q[n].tag;
      rsp.data  = open_q[n].data;
      rsp.fault = open_q[n].fault;
      rsp.cause = open_q[n].cause;
      open_q.delete(n);
    end

    if (cfg.ready_pct >= 100) begin
      ready = 1'b1;
    end else begin
      if (ready_left <= 0) begin
        ready_state = ($urandom_range(99, 0) < cfg.ready_pct);
        ready_left  = $urandom_range(cfg.ready_burst_max, 1);
      end
      ready_left--;
      ready = ready_state;
    end
    if (!ready) stalls++;
    idle = (open_q.size() == 0) && !rsp_valid;
  endfunction
endclass
