// Top-level register map test: every CSR address written and read back.
package mxu_tb_csr_map_tests_pkg;
  import mxu_pkg::*;
  import mxu_tb_pkg::*;
  import mxu_tb_tests_pkg::*;
  import mxu_tb_fp_tests_pkg::*;
  import mxu_tb_csr_tests_pkg::*;

  localparam csr_data_t MAP_PATTERN = 32'hA5C3_69E5;
  localparam int MAP_BLOCK = 64;  // unlisted addresses between checks of the listed registers
  localparam int MAP_FAULT_TILE = 3;
  localparam int MAP_FAULT_ROW = 6;
  localparam cause_t MAP_FAULT_CAUSE = 4'h5;
  localparam int N_LISTED = 6;
  localparam csr_addr_t LISTED[N_LISTED] = '{
      CSR_ID, CSR_CFG, CSR_FFLAGS, CSR_RESTART, CSR_FAULT_INFO, CSR_STATUS
  };

  // ADDRESS MAP SWEEP
  class csr_map_test extends mxu_csr_base_test;
    csr_data_t cfg_value = '0;  // CFG as the writes so far leave it
    csr_data_t fflags_value = '0;
    csr_data_t fault_info;
    int reads[$];  // program numbers of the pending reads
    csr_addr_t read_addrs[$];
    csr_data_t expected[$];
    csr_addr_t last_addrs[$];  // last write before each read
    csr_data_t last_values[$];
    csr_addr_t last_addr = '0;
    csr_data_t last_value = '0;
    int writes_at[int];  // per address
    int reads_at[int];
    int checked;

    function new(mxu_tb_env env);
      super.new(env, "csr_map");
    endfunction

    function csr_data_t listed_value(csr_addr_t addr);
      case (addr)
        CSR_ID: return ID_FULL_SIZE;
        CSR_CFG: return cfg_value;
        CSR_FFLAGS: return fflags_value;
        CSR_RESTART: return csr_data_t'(MAP_FAULT_ROW);
        CSR_FAULT_INFO: return fault_info;
        default: return '0;
      endcase
    endfunction

    function void write(csr_addr_t addr, csr_data_t value);
      void'(env.push(mk_csrw(addr, value)));
      if (addr == CSR_CFG) cfg_value = value & 32'h1;
      if (addr == CSR_FFLAGS) fflags_value = value & 32'h7;
      last_addr  = addr;
      last_value = value;
      writes_at[int'(addr)]++;
    endfunction

    function void read(csr_addr_t addr);
      reads.push_back(read_csr(addr));
      read_addrs.push_back(addr);
      expected.push_back(listed_value(addr));
      last_addrs.push_back(last_addr);
      last_values.push_back(last_value);
      reads_at[int'(addr)]++;
    endfunction

    function void read_listed();
      foreach (LISTED[n]) read(LISTED[n]);
    endfunction

    // No more than a full queue of ops can be queued behind a CSRR, so the scan of accepts
    // stops there to keep the sweep fast.
    function csr_data_t status_of(int number);
      csr_data_t value = 32'h10;
      if (!env.issue_of.exists(number)) return value;
      for (int n = number + 1; n <= number + QUEUE_MICRO_OPS && env.accept_of.exists(n); n++) begin
        if (env.accept_of[n] < env.issue_of[number]) value++;
      end
      return value;
    endfunction

    // Compares every pending read and starts a new batch
    task check_reads();
      settle();
      foreach (reads[n]) begin
        row_data_t data;
        csr_data_t want = (read_addrs[n] == CSR_STATUS) ? status_of(reads[n]) : expected[n];
        checked++;
        if (!result_of(reads[n], data)) begin
          fail($sformatf("CSR 0x%03h: no CSRR result", read_addrs[n]));
        end else if (data[ROW_W-1:CSR_W] != '0 || data[CSR_W-1:0] != want) begin
          fail($sformatf("CSR 0x%03h read 0x%08h, expected 0x%08h, after 0x%08h was written to 0x%03h",
                         read_addrs[n], data[CSR_W-1:0], want, last_values[n], last_addrs[n]));
        end
      end
      reads.delete();
      read_addrs.delete();
      expected.delete();
      last_addrs.delete();
      last_values.delete();
    endtask

    // CFG and FFLAGS are first set to the complement of the value, so a write that lands on
    // them through a wrong decode changes every writable bit.
    function void write_and_read(csr_addr_t addrs[$], csr_data_t value);
      write(CSR_CFG, ~value);
      write(CSR_FFLAGS, ~value);
      foreach (addrs[n]) begin
        write(addrs[n], value);
        read(addrs[n]);
      end
      read_listed();
    endfunction

    task body();
      int load;
      id_t load_id;
      csr_addr_t block[$];
      int first_cycle;
      watch_results();

      // one trap, so RESTART and FAULT_INFO hold nonzero fields
      env.lsu.add_fault(CSR_TILE_AREA + 64'(MAP_FAULT_TILE) * 64'h1000 + 64'(MAP_FAULT_ROW) * ROW_BYTES,
                        MAP_FAULT_CAUSE);
      fill_lane0(MAP_FAULT_TILE, 8'h11);
      load = env.core.numbers - 1;
      settle();
      require(env.trap_cycles.size() == 1, "the planted LOAD fault did not trap");
      if (!id_of(load, load_id)) fail("faulted LOAD id not seen");
      fault_info = {12'h0, MAP_FAULT_CAUSE, 2'b00, 1'b1, 1'b0, 4'(MAP_FAULT_TILE), load_id};
      read_listed();
      check_reads();
      first_cycle = env.cycle;

      // unlisted addresses in blocks
      for (int addr = N_LISTED; addr < 4096; addr += MAP_BLOCK) begin
        block.delete();
        for (int a = addr; a < addr + MAP_BLOCK && a < 4096; a++) block.push_back(csr_addr_t'(a));
        write_and_read(block, MAP_PATTERN);
        write_and_read(block, ~MAP_PATTERN);
        check_reads();
      end

      // listed addresses last, one at a time, so a block never hides an alias behind them
      foreach (LISTED[n]) begin
        write_and_read('{LISTED[n]}, MAP_PATTERN);
        write_and_read('{LISTED[n]}, ~MAP_PATTERN);
      end
      check_reads();

      for (int a = 0; a < 4096; a++) begin
        if (!writes_at.exists(a) || !reads_at.exists(a) || writes_at[a] < 2 || reads_at[a] < 2) begin
          fail($sformatf("CSR 0x%03h not written and read twice", a));
        end
      end
      $display("%0d CSR reads compared over 4096 addresses in %0d cycles", checked,
               env.cycle - first_cycle);
    endtask
  endclass

endpackage
