// PV testbench: the lane against generated vectors, then the unit over whole commands.
module tb_att_pv;
  import mxu_att_pkg::*;
  import mxu_att_spec_pkg::*;

  localparam int TIMEOUT = 200_000;
  localparam int MAX_REPORTS = 10;
  localparam int MAX_BLOCKS = 32;
  localparam int MAX_COMMANDS = 16;
  localparam int FAST_COMMANDS = 2;  // fed ahead, so their blocks must run back to back

  logic clk;
  logic rst_n = 1'b0;
  logic gate_en;
  int cycle;
  int errors;
  string dir;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Gate enable toggles now and then, which must change nothing
  always @(posedge clk) begin
    if ($urandom_range(0, 199) == 0) gate_en <= !gate_en;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [31:0] next_hex(int fd);
    logic [31:0] value;
    value = '0;
    void'($fscanf(fd, "%h", value));
    return value;
  endfunction

  // LANE
  typedef struct {
    logic                             e5m2;
    logic                             first;
    token_mask_t                      mask;
    logic [RESCALE_W-1:0]             rescale;
    fp32_t                            o_old;
    logic [BLOCK_TOKENS-1:0][P_W-1:0] p;
    logic [BLOCK_TOKENS-1:0][7:0]     v;
    fp32_t                            result;
    logic                             bad;
  } lane_case_t;

  logic                                    lane_valid;
  logic                                    lane_e5m2;
  logic                                    lane_first;
  token_mask_t                             lane_mask;
  logic        [BLOCK_TOKENS-1:0][P_W-1:0] lane_p;
  logic        [BLOCK_TOKENS-1:0][    7:0] lane_v;
  logic        [   RESCALE_W-1:0]          lane_rescale;
  fp32_t                                   lane_o_old;
  logic                                    lane_out_valid;
  fp32_t                                   lane_result;
  logic                                    lane_bad;
  lane_case_t                              lane_cases     [$];
  lane_case_t                              lane_pending   [$];
  int                                      lane_checked;

  mxu_att_pv_lane u_lane (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_scan_en(1'b0),
      .i_gate_en(gate_en),
      .i_flush  (1'b0),
      .i_valid  (lane_valid),
      .i_e5m2   (lane_e5m2),
      .i_first  (lane_first),
      .i_mask   (lane_mask),
      .i_p      (lane_p),
      .i_v      (lane_v),
      .i_rescale(lane_rescale),
      .i_o_old  (lane_o_old),
      .o_valid  (lane_out_valid),
      .o_result (lane_result),
      .o_bad    (lane_bad)
  );

  // A vector file, past the generator's line
  function automatic int open_cases(string path);
    int fd;
    string header;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL tb_att_pv cannot open %s", path);
      $fatal(1);
    end
    void'($fgets(header, fd));
    return fd;
  endfunction

  task automatic read_lane_cases(string path);
    int fd;
    lane_case_t c;
    fd = open_cases(path);
    while (!$feof(
        fd
    )) begin
      logic [31:0] e5m2;
      if ($fscanf(fd, "%h", e5m2) != 1) break;
      c.e5m2 = e5m2 != 0;
      c.first = next_hex(fd) != 0;
      c.mask = 16'(next_hex(fd));
      c.rescale = 16'(next_hex(fd));
      c.o_old = next_hex(fd);
      for (int j = 0; j < BLOCK_TOKENS; j++) c.p[j] = P_W'(next_hex(fd));
      for (int j = 0; j < BLOCK_TOKENS; j++) c.v[j] = 8'(next_hex(fd));
      c.result = next_hex(fd);
      c.bad = next_hex(fd) != 0;
      lane_cases.push_back(c);
    end
    $fclose(fd);
  endtask

  task automatic lane_idle();
    lane_valid   = 1'b0;
    lane_e5m2    = 1'($urandom);
    lane_first   = 1'($urandom);
    lane_mask    = 16'($urandom);
    lane_rescale = 16'($urandom);
    lane_o_old   = $urandom;
    for (int j = 0; j < BLOCK_TOKENS; j++) begin
      lane_p[j] = 17'($urandom);
      lane_v[j] = 8'($urandom);
    end
  endtask

  task automatic lane_check();
    lane_case_t c;
    if (!lane_out_valid) return;
    if (lane_pending.size() == 0) begin
      fail("lane output with no case in flight");
      return;
    end
    c = lane_pending.pop_front();
    lane_checked++;
    if (lane_result !== c.result || lane_bad !== c.bad) begin
      fail($sformatf(
           "lane e5m2 %0d first %0d mask %h rescale %0d old %h: got %h bad %0d, expected %h bad %0d",
           c.e5m2,
           c.first,
           c.mask,
           c.rescale,
           c.o_old,
           lane_result,
           lane_bad,
           c.result,
           c.bad
           ));
    end
  endtask

  task automatic run_lane();
    int index;
    index = 0;
    while (index < lane_cases.size()) begin
      @(negedge clk);
      lane_check();
      if ($urandom_range(0, 9) < 8) begin
        lane_case_t c;
        c            = lane_cases[index];
        lane_valid   = 1'b1;
        lane_e5m2    = c.e5m2;
        lane_first   = c.first;
        lane_mask    = c.mask;
        lane_rescale = c.rescale;
        lane_p       = c.p;
        lane_v       = c.v;
        // old output garbage on a first block, as the RAM gives
        lane_o_old   = c.first ? $urandom : c.o_old;
        lane_pending.push_back(c);
        index++;
      end else begin
        lane_idle();
      end
    end
    repeat (10) begin
      @(negedge clk);
      lane_check();
      lane_idle();
    end
    if (lane_pending.size() != 0)
      fail($sformatf("%0d lane cases never came out", lane_pending.size()));
  endtask

  // UNIT
  typedef struct {
    int                                          command;
    logic                                        bank;
    logic                                        d128;
    logic                                        first;
    logic                                        last;
    logic [HALF_SLOT_W-1:0]                      start;
    token_mask_t                                 mask;
    logic [G_MAX-1:0][RESCALE_W-1:0]             rescale;
    logic [G_MAX-1:0][BLOCK_TOKENS-1:0][P_W-1:0] p;
    logic [BLOCK_TOKENS-1:0][D_MAX-1:0][7:0]     v;
  } block_t;

  typedef struct {
    logic             bank;
    logic             d128;
    logic             e5m2;
    int               first_block;
    int               blocks;
    fp32_t            expected[G_MAX][D_MAX];
    logic [D_MAX-1:0] elem_nan;
  } command_t;

  att_ctx_t      [ N_BANKS-1:0]             ctx;
  logic                                     pblk_valid;
  att_pblk_t                                pblk;
  logic                                     pblk_release;
  att_head_t                                v_head;
  logic                                     v_release;
  att_slice_rd_t                            v_rd;
  att_slice_t                               v_rd_data;
  logic          [ N_BANKS-1:0]             obank_busy;
  att_bank_evt_t                            obank_done;
  att_o_rd_t                                out_rd;
  logic          [PV_LANES-1:0][FP32_W-1:0] out_rd_data;
  logic          [ N_BANKS-1:0][ D_MAX-1:0] elem_nan;
  logic          [ N_BANKS-1:0]             v_invalid;

  mxu_att_pv u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_scan_en     (1'b0),
      .i_gate_en     (gate_en),
      .i_flush       (1'b0),
      .i_ctx         (ctx),
      .i_pblk_valid  (pblk_valid),
      .i_pblk        (pblk),
      .o_pblk_release(pblk_release),
      .i_v_head      (v_head),
      .o_v_release   (v_release),
      .o_v_rd        (v_rd),
      .i_v_rd_data   (v_rd_data),
      .i_obank_busy  (obank_busy),
      .o_obank_done  (obank_done),
      .i_out_rd      (out_rd),
      .o_out_rd_data (out_rd_data),
      .o_elem_nan    (elem_nan),
      .o_v_invalid   (v_invalid)
  );

  block_t   blocks     [  MAX_BLOCKS];
  command_t commands   [MAX_COMMANDS];
  int       n_blocks;
  int       n_commands;

  task automatic read_unit_cases(string path);
    int fd;
    int ring;
    fd = open_cases(path);
    n_commands = int'(next_hex(fd));
    n_blocks = 0;
    ring = 0;
    for (int c = 0; c < n_commands; c++) begin
      int depth;
      commands[c].bank = next_hex(fd) != 0;
      commands[c].d128 = next_hex(fd) != 0;
      commands[c].e5m2 = next_hex(fd) != 0;
      commands[c].blocks = int'(next_hex(fd));
      depth = commands[c].d128 ? 128 : 64;
      commands[c].first_block = n_blocks;
      for (int b = 0; b < commands[c].blocks; b++) begin
        block_t blk;
        blk.command = c;
        blk.bank = commands[c].bank;
        blk.d128 = commands[c].d128;
        blk.first = b == 0;
        blk.last = b == commands[c].blocks - 1;
        blk.start = HALF_SLOT_W'(ring);
        ring = (ring + (blk.d128 ? 2 : 1)) % HALF_SLOTS;
        blk.mask = 16'(next_hex(fd));
        for (int g = 0; g < G_MAX; g++) blk.rescale[g] = RESCALE_W'(next_hex(fd));
        for (int g = 0; g < G_MAX; g++) begin
          for (int j = 0; j < BLOCK_TOKENS; j++) blk.p[g][j] = P_W'(next_hex(fd));
        end
        for (int j = 0; j < BLOCK_TOKENS; j++) begin
          for (int d = 0; d < depth; d++) blk.v[j][d] = 8'(next_hex(fd));
          // stale bytes past D
          for (int d = depth; d < D_MAX; d++) blk.v[j][d] = 8'($urandom);
        end
        blocks[n_blocks++] = blk;
      end
      for (int g = 0; g < G_MAX; g++) begin
        for (int d = 0; d < depth; d++) commands[c].expected[g][d] = next_hex(fd);
      end
      commands[c].elem_nan = '0;
      for (int d = 0; d < depth; d++) begin
        int bit_value;
        void'($fscanf(fd, "%d", bit_value));
        commands[c].elem_nan[d] = bit_value != 0;
      end
    end
    $fclose(fd);
  endtask

  // Weight and V queues, each block ready at its own cycle
  int v_queue[$];
  int v_ready[$];
  int p_queue[$];
  int p_ready[$];
  int released_cycle[$];
  bit command_checked[MAX_COMMANDS];

  always_comb begin
    v_head = '0;
    if (v_queue.size() != 0 && cycle >= v_ready[0]) begin
      v_head.valid = 1'b1;
      v_head.start = blocks[v_queue[0]].start;
      v_head.blk.bank = blocks[v_queue[0]].bank;
      v_head.blk.d128 = blocks[v_queue[0]].d128;
      v_head.blk.mask = blocks[v_queue[0]].mask;
      v_head.blk.first = blocks[v_queue[0]].first;
      v_head.blk.last = blocks[v_queue[0]].last;
    end
    pblk_valid = p_queue.size() != 0 && cycle >= p_ready[0];
    pblk = '0;
    if (p_queue.size() != 0) begin
      pblk.blk.bank = blocks[p_queue[0]].bank;
      pblk.blk.d128 = blocks[p_queue[0]].d128;
      pblk.blk.mask = blocks[p_queue[0]].mask;
      pblk.blk.first = blocks[p_queue[0]].first;
      pblk.blk.last = blocks[p_queue[0]].last;
      pblk.rescale = blocks[p_queue[0]].rescale;
      pblk.p = blocks[p_queue[0]].p;
    end
  end

  // V slices, the cycle after the read
  always @(posedge clk) begin
    if (rst_n && v_rd.valid) begin
      if (v_queue.size() == 0 || cycle < v_ready[0]) begin
        fail("V read with no head block");
      end else begin
        block_t blk;
        int half;
        int slice;
        blk  = blocks[v_queue[0]];
        half = (int'(v_rd.slot) - int'(blk.start) + HALF_SLOTS) % HALF_SLOTS;
        if (half > (blk.d128 ? 1 : 0))
          fail($sformatf("V read of half-slot %0d outside the block", v_rd.slot));
        slice = SLICES_PER_ROW * half + int'(v_rd.slice);
        for (int j = 0; j < BLOCK_TOKENS; j++) begin
          v_rd_data[j] <= {
            blk.v[j][4*slice+3], blk.v[j][4*slice+2], blk.v[j][4*slice+1], blk.v[j][4*slice]
          };
        end
      end
    end else begin
      v_rd_data <= att_slice_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
    end
  end

  // Queues pop at the negative edge, so the unit takes its last operands at the positive
  // edge of the release before they change.
  logic pop_v;
  logic pop_p;

  always @(posedge clk) begin
    pop_v <= rst_n && v_release;
    pop_p <= rst_n && pblk_release;
    if (rst_n && pblk_release) begin
      if (!pblk_valid) fail("weights released while not valid");
      released_cycle.push_back(cycle);
    end
  end

  always @(negedge clk) begin
    if (rst_n && pop_v) begin
      if (v_queue.size() == 0) fail("V release with no block");
      else begin
        void'(v_queue.pop_front());
        void'(v_ready.pop_front());
      end
    end
    if (rst_n && pop_p && p_queue.size() != 0) begin
      void'(p_queue.pop_front());
      void'(p_ready.pop_front());
    end
  end

  // Reader of finished banks, with the element flags checked before the rows
  int done_queue[$];

  task automatic read_bank(int c);
    logic bank;
    int   words;
    bank  = commands[c].bank;
    words = commands[c].d128 ? 8 : 4;
    if (elem_nan[bank] !== commands[c].elem_nan) begin
      fail($sformatf(
           "command %0d element flags %h, expected %h", c, elem_nan[bank], commands[c].elem_nan));
    end
    if (v_invalid[bank] !== |commands[c].elem_nan) fail($sformatf("command %0d v_invalid", c));
    for (int g = 0; g < G_MAX; g++) begin
      for (int e = 0; e < words; e++) begin
        @(negedge clk);
        while ($urandom_range(
            0, 3
        ) == 0) begin
          out_rd = '0;
          @(negedge clk);
        end
        out_rd.valid = 1'b1;
        out_rd.bank  = bank;
        out_rd.addr  = O_ADDR_W'(8 * g + e);
        @(negedge clk);
        out_rd = '0;
        for (int i = 0; i < PV_LANES; i++) begin
          if (out_rd_data[i] !== commands[c].expected[g][16*e+i]) begin
            fail($sformatf(
                 "command %0d O[%0d][%0d] = %h, expected %h",
                 c,
                 g,
                 16 * e + i,
                 out_rd_data[i],
                 commands[c].expected[g][16*e+i]
                 ));
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && obank_done.valid) done_queue.push_back(int'(obank_done.bank));
  end

  task automatic run_unit();
    obank_busy = '0;
    out_rd = '0;
    for (int c = 0; c < n_commands; c++) command_checked[c] = 0;

    fork
      // feeder: a command waits for its bank's previous command to be checked
      begin
        for (int c = 0; c < n_commands; c++) begin
          int ready;
          for (int prev = 0; prev < c; prev++) begin
            if (commands[prev].bank == commands[c].bank) begin
              while (!command_checked[prev]) @(negedge clk);
            end
          end
          @(negedge clk);
          ctx[commands[c].bank].v_e5m2 = commands[c].e5m2;
          ready = cycle;
          for (int b = 0; b < commands[c].blocks; b++) begin
            int index;
            index = commands[c].first_block + b;
            if (c >= FAST_COMMANDS) ready += $urandom_range(0, 80);
            v_queue.push_back(index);
            v_ready.push_back(ready + (c >= FAST_COMMANDS ? $urandom_range(0, 20) : 0));
            p_queue.push_back(index);
            p_ready.push_back(ready + (c >= FAST_COMMANDS ? $urandom_range(0, 20) : 0));
          end
        end
      end
      // reader: banks in command order
      begin
        for (int c = 0; c < n_commands; c++) begin
          logic bank;
          bank = commands[c].bank;
          while (done_queue.size() == 0) @(negedge clk);
          if (done_queue.pop_front() != int'(bank))
            fail($sformatf("command %0d done out of order", c));
          obank_busy[bank] = 1'b1;
          repeat ($urandom_range(0, 5)) @(negedge clk);
          read_bank(c);
          @(negedge clk);
          obank_busy[bank]   = 1'b0;
          command_checked[c] = 1;
        end
      end
    join

    // blocks fed ahead run back to back
    for (
        int b = 1; b < commands[FAST_COMMANDS-1].first_block + commands[FAST_COMMANDS-1].blocks; b++
    ) begin
      int length;
      length = blocks[b].d128 ? 64 : 32;
      if (released_cycle[b] - released_cycle[b-1] != length) begin
        fail($sformatf(
             "block %0d took %0d cycles, expected %0d",
             b,
             released_cycle[b] - released_cycle[b-1],
             length
             ));
      end
    end
    if (released_cycle.size() != n_blocks) fail("not every block released its weights");
  endtask

  // STIMULUS
  initial begin
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/att_tests/cases";
    read_lane_cases({dir, "/pv_lane.hex"});
    read_unit_cases({dir, "/pv_unit.hex"});
    errors = 0;
    cycle = 0;
    lane_checked = 0;
    gate_en = 1'b1;
    ctx = '0;
    rst_n = 1'b0;
    lane_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_lane();
    run_unit();

    if (lane_checked != lane_cases.size()) fail("lane case count");
    if (errors != 0) begin
      $display("RESULT: FAIL tb_att_pv %0d errors", errors);
      $fatal(1);
    end
    $display("checked %0d lane cases, %0d commands of %0d blocks", lane_checked, n_commands,
             n_blocks);
    $display("RESULT: PASS tb_att_pv");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("RESULT: FAIL tb_att_pv watchdog after %0d cycles", TIMEOUT);
    $fatal(1);
  end

endmodule
