// Request walker: Q rows, block-table rows, K and V rows block by block, slot reservation.
module mxu_att_walk
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COMMANDS
    input  att_ctx_t [N_BANKS-1:0] i_ctx,
    input  logic                   i_launch_valid,
    input  logic                   i_launch_bank,
    output logic                   o_launch_ready,
    input  logic     [N_BANKS-1:0] i_older_busy,
    input  logic     [N_BANKS-1:0] i_read_stop,
    input  logic                   i_stop_all,
    input  logic                   i_flush,

    // READ REQUESTS
    output att_rd_req_t o_q_req,
    input  logic        i_q_gnt,
    output att_rd_req_t o_bt_req,
    input  logic        i_bt_gnt,
    output att_rd_req_t o_kv_req,
    input  logic        i_kv_gnt,
    input  att_rd_rsp_t i_bt_rsp,

    // Q BANKS AND BUFFER SLOTS
    output att_q_close_t                    o_q_close,
    input  logic         [     N_BANKS-1:0] i_q_free,
    output att_alloc_t                      o_alloc,
    output att_close_t                      o_close,
    input  logic         [N_HALF_SLOTS-1:0] i_k_free,
    input  logic         [N_HALF_SLOTS-1:0] i_v_free
);

  localparam int ADDR_W = mxu_pkg::ADDR_W;
  localparam int ROW_SHIFT = 6;  // 64-byte port rows
  localparam int ROW_ADDR_W = ADDR_W - ROW_SHIFT;
  localparam int BLOCK_W = TOKEN_IDX_W - TOKEN_W;  // block index of a token
  localparam int BT_WORDS = 16;  // page numbers in a block-table row
  localparam int BT_WORD_W = $clog2(BT_WORDS);
  localparam int PAGE_WORD_W = BLOCK_W + 1;  // word of a page counted from the row of bt_addr
  localparam int ROW_REL_W = PAGE_WORD_W - BT_WORD_W;
  localparam int PAGE_NUM_W = 32;
  localparam int STRIDE_W = 32;
  localparam int OFFSET_W = STRIDE_W + 8;  // (tokens per page - 1) x token_stride
  localparam int CODE_W = 3;
  localparam int MULT_STEPS = 4;
  localparam int STEP_W = $clog2(MULT_STEPS);
  localparam int N_CMDS = 2;  // commands held, the current one and the next
  localparam int BT_ENTRIES = 2;  // block-table rows held ahead of use
  localparam int BT_IDX_W = $clog2(BT_ENTRIES);
  localparam int BT_COUNT_W = $clog2(BT_ENTRIES + 1);
  localparam int FIFO_DEPTH = 4;  // blocks between the builder and the V reservation
  localparam int FIFO_IDX_W = $clog2(FIFO_DEPTH);
  localparam int Q_COUNT_W = $clog2(G_MAX * 2 + 1);
  localparam int LAST_TOKEN = BLOCK_TOKENS - 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BT_WORDS-1:0][PAGE_NUM_W-1:0] bt_row_t;

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_RUN,
    BUILD_DRAIN
  } build_state_e;

  // Block between the builder and its reservations
  typedef struct packed {
    logic     cmd;          // command slot
    att_blk_t blk;
    token_t   first_token;
    token_t   last_token;
    addr_t    page_base;    // BT[page] << page_shift
    offset_t  offset;       // in-page offset of first_token
  } block_entry_t;

  function automatic logic slots_free(input logic [N_HALF_SLOTS-1:0] free, input half_slot_t slot,
                                      input logic two);
    return free[slot] && (!two || free[ring_next(slot, 1'b0)]);
  endfunction

  logic clear;
  assign clear = !i_rst_n || i_flush;

  // STOP AND FENCE PER BANK
  // A faulted block-table row stops its bank at once, ahead of the read-stop from mem, so that
  // no page number of a faulted row reaches an address.
  logic [N_BANKS-1:0] bt_fault_r;
  logic [N_BANKS-1:0] bank_stop;

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank_stop
    assign bank_stop[b] = i_read_stop[b] || i_stop_all || bt_fault_r[b];
  end

  // COMMAND SLOTS
  logic     [N_CMDS-1:0] cmd_valid_r;
  logic     [N_CMDS-1:0] cmd_bank_r;
  logic     [N_CMDS-1:0] prepped_r;
  logic     [N_CMDS-1:0] q_done_r;
  logic     [N_CMDS-1:0] fetch_done_r;
  logic     [N_CMDS-1:0] build_done_r;
  logic     [N_CMDS-1:0] k_done_r;
  logic     [N_CMDS-1:0] v_done_r;
  logic                  launch_cmd_r;
  // Each reader takes a few fields of the shared context.
  /* verilator lint_off UNUSEDSIGNAL */
  att_ctx_t [N_CMDS-1:0] cmd_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [N_CMDS-1:0] cmd_stop;
  logic     [N_CMDS-1:0] cmd_fenced;
  logic     [N_CMDS-1:0] cmd_retire;
  logic                  launch;

  for (genvar s = 0; s < N_CMDS; s++) begin : g_cmd
    assign cmd_ctx[s] = i_ctx[cmd_bank_r[s]];
    assign cmd_stop[s] = bank_stop[cmd_bank_r[s]];
    assign cmd_fenced[s] = cmd_ctx[s].fence && i_older_busy[cmd_bank_r[s]];
    assign cmd_retire[s] = cmd_valid_r[s] && q_done_r[s] && fetch_done_r[s] &&
        build_done_r[s] && k_done_r[s] && v_done_r[s];
  end

  assign o_launch_ready = i_rst_n && !i_flush && !cmd_valid_r[launch_cmd_r];
  assign launch = i_launch_valid && o_launch_ready;

  // Per-command values
  block_t [N_CMDS-1:0] cmd_blocks_m1_r;
  token_t [N_CMDS-1:0] cmd_last_token_r;
  logic [N_CMDS-1:0][BT_WORD_W-1:0] cmd_word0_r;
  row_addr_t [N_CMDS-1:0] cmd_bt_row_r;
  logic [N_CMDS-1:0][ROW_REL_W-1:0] cmd_bt_rows_m1_r;
  offset_t [N_CMDS-1:0] cmd_block_offset_r;  // in-page offset of the first block's token 0
  offset_t [N_CMDS-1:0] cmd_token_offset_r;  // (start mod 16) x token_stride

  // PREPARATION
  // Both offsets are token_stride times a 4-bit factor. They are summed one bit a cycle over
  // four cycles, which the block-table read hides, so no multiplier is needed.
  logic prep_cmd_r;
  logic [STEP_W-1:0] prep_step_r;
  logic [TOKEN_IDX_W-1:0] prep_end_m1_r;
  logic [PAGE_WORD_W-1:0] prep_first_word_r;
  logic [ROW_REL_W-1:0] prep_last_row_r;
  offset_t prep_block_acc_r;
  offset_t prep_token_acc_r;
  /* verilator lint_off UNUSEDSIGNAL */
  att_ctx_t prep_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic prep_busy;
  logic [CODE_W-1:0] prep_code;
  logic [BLOCK_W-1:0] prep_first_page;
  logic [BLOCK_W-1:0] prep_last_page;
  offset_t prep_block_term;
  offset_t prep_token_term;

  assign prep_ctx = cmd_ctx[prep_cmd_r];
  assign prep_busy = cmd_valid_r[prep_cmd_r] && !prepped_r[prep_cmd_r];
  assign prep_code = prep_ctx.page_code;
  assign prep_first_page = block_t'(prep_ctx.start_token >> (TOKEN_W + int'(prep_code)));
  assign prep_last_page = block_t'(prep_end_m1_r >> (TOKEN_W + int'(prep_code)));

  always_comb begin
    prep_block_term = '0;
    prep_token_term = '0;
    if (prep_ctx.start_token[TOKEN_W+int'(prep_step_r)] &&
        int'(prep_step_r) < int'(prep_code)) begin
      prep_block_term = offset_t'(prep_ctx.token_stride) << (TOKEN_W + int'(prep_step_r));
    end
    if (prep_ctx.start_token[int'(prep_step_r)]) begin
      prep_token_term = offset_t'(prep_ctx.token_stride) << prep_step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      prep_cmd_r  <= 1'b0;
      prep_step_r <= '0;
    end else if (prep_busy) begin
      prep_step_r <= prep_step_r + 1'b1;
      if (int'(prep_step_r) == MULT_STEPS - 1) begin
        prep_cmd_r <= !prep_cmd_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_busy) begin
      prep_block_acc_r <= (prep_step_r == '0 ? '0 : prep_block_acc_r) + prep_block_term;
      prep_token_acc_r <= (prep_step_r == '0 ? '0 : prep_token_acc_r) + prep_token_term;
      case (prep_step_r)
        2'd0: begin
          prep_end_m1_r <= prep_ctx.end_token - 1'b1;
        end
        2'd1: begin
          prep_first_word_r <= PAGE_WORD_W'(prep_ctx.bt_addr[ROW_SHIFT-1:2]) + prep_first_page;
          prep_last_row_r <= ROW_REL_W'((PAGE_WORD_W'(prep_ctx.bt_addr[ROW_SHIFT-1:2]) +
              prep_last_page) >> BT_WORD_W);
          cmd_blocks_m1_r[prep_cmd_r] <= block_t'(prep_end_m1_r >> TOKEN_W) -
              block_t'(prep_ctx.start_token >> TOKEN_W);
          cmd_last_token_r[prep_cmd_r] <= prep_end_m1_r[TOKEN_W-1:0];
        end
        2'd2: begin
          cmd_bt_row_r[prep_cmd_r] <= prep_ctx.bt_addr[ADDR_W-1:ROW_SHIFT] +
              row_addr_t'(prep_first_word_r[PAGE_WORD_W-1:BT_WORD_W]);
          cmd_bt_rows_m1_r[prep_cmd_r] <= prep_last_row_r -
              prep_first_word_r[PAGE_WORD_W-1:BT_WORD_W];
          cmd_word0_r[prep_cmd_r] <= prep_first_word_r[BT_WORD_W-1:0];
        end
        default: begin
          cmd_block_offset_r[prep_cmd_r] <= prep_block_acc_r + prep_block_term;
          cmd_token_offset_r[prep_cmd_r] <= prep_token_acc_r + prep_token_term;
        end
      endcase
    end
  end

  // BLOCK-TABLE ROW BUFFER
  logic    [BT_ENTRIES-1:0] bt_cmd_r;  // command slot of the row
  logic    [BT_ENTRIES-1:0] bt_filled_r;
  bt_row_t [BT_ENTRIES-1:0] bt_data_r;
  logic    [  BT_IDX_W-1:0] bt_head_r;
  logic    [  BT_IDX_W-1:0] bt_tail_r;
  logic    [BT_COUNT_W-1:0] bt_count_r;
  logic                     bt_push;
  logic                     bt_pop;
  logic                     bt_head_live;

  assign bt_head_live = bt_count_r != '0;

  // BLOCK-TABLE FETCH
  logic                      fetch_cmd_r;
  logic                      fetch_run_r;
  row_addr_t                 fetch_row_r;
  logic      [ROW_REL_W-1:0] fetch_left_r;
  logic                      bt_req_valid_r;
  addr_t                     bt_req_addr_r;
  logic                      bt_req_bank_r;
  logic      [ BT_IDX_W-1:0] bt_req_entry_r;
  logic                      fetch_go;
  logic                      fetch_free;
  logic                      bt_drop;

  assign fetch_go = cmd_valid_r[fetch_cmd_r] && prepped_r[fetch_cmd_r] &&
      !fetch_done_r[fetch_cmd_r];
  // mem grants no read of a stopped bank, so a request offered for it is withdrawn, and its
  // entry is marked filled so that the drain of the command's rows can pass it.
  assign bt_drop = bt_req_valid_r && bank_stop[bt_req_bank_r];
  assign fetch_free = !bt_req_valid_r || i_bt_gnt || bt_drop;
  assign bt_push = fetch_run_r && !cmd_stop[fetch_cmd_r] && fetch_free &&
      int'(bt_count_r) < BT_ENTRIES;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      fetch_cmd_r   <= 1'b0;
      fetch_run_r    <= 1'b0;
      bt_req_valid_r <= 1'b0;
    end else begin
      if (bt_push) begin
        bt_req_valid_r <= 1'b1;
      end else if (i_bt_gnt || bt_drop) begin
        bt_req_valid_r <= 1'b0;
      end

      if (!fetch_run_r) begin
        if (fetch_go && !cmd_stop[fetch_cmd_r] && !cmd_fenced[fetch_cmd_r]) begin
          fetch_run_r <= 1'b1;
        end else if (fetch_go && cmd_stop[fetch_cmd_r]) begin
          fetch_cmd_r <= !fetch_cmd_r;
        end
      end else if (cmd_stop[fetch_cmd_r] || (bt_push && fetch_left_r == '0)) begin
        fetch_run_r <= 1'b0;
        fetch_cmd_r <= !fetch_cmd_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fetch_run_r) begin
      fetch_row_r  <= cmd_bt_row_r[fetch_cmd_r];
      fetch_left_r <= cmd_bt_rows_m1_r[fetch_cmd_r];
    end else if (bt_push) begin
      fetch_row_r  <= fetch_row_r + 1'b1;
      fetch_left_r <= fetch_left_r - 1'b1;
    end
    if (bt_push) begin
      bt_req_addr_r  <= {fetch_row_r, ROW_SHIFT'(0)};
      bt_req_bank_r  <= cmd_bank_r[fetch_cmd_r];
      bt_req_entry_r <= bt_tail_r;
    end
  end

  always_comb begin
    o_bt_req           = '0;
    o_bt_req.valid     = bt_req_valid_r && !bank_stop[bt_req_bank_r];
    o_bt_req.addr      = bt_req_addr_r;
    o_bt_req.bank      = bt_req_bank_r;
    o_bt_req.dest.slot = half_slot_t'(bt_req_entry_r);
  end

  // Rows are taken into the buffer when requested and filled by their response.
  always_ff @(posedge i_clk) begin
    if (clear) begin
      bt_head_r <= '0;
      bt_tail_r <= '0;
      bt_count_r <= '0;
      bt_filled_r <= '0;
      bt_cmd_r <= '0;
      bt_fault_r <= '0;
    end else begin
      if (bt_push) begin
        bt_tail_r              <= bt_tail_r + 1'b1;
        bt_cmd_r[bt_tail_r]    <= fetch_cmd_r;
        bt_filled_r[bt_tail_r] <= 1'b0;
      end
      if (i_bt_rsp.valid) begin
        bt_filled_r[BT_IDX_W'(i_bt_rsp.dest.slot)] <= 1'b1;
        if (i_bt_rsp.fault) begin
          bt_fault_r[i_bt_rsp.bank] <= 1'b1;
        end
      end
      if (bt_drop) begin
        bt_filled_r[bt_req_entry_r] <= 1'b1;
      end
      if (launch) begin
        bt_fault_r[i_launch_bank] <= 1'b0;
      end
      if (bt_pop) begin
        bt_head_r <= bt_head_r + 1'b1;
      end
      bt_count_r <= bt_count_r + BT_COUNT_W'(bt_push) - BT_COUNT_W'(bt_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bt_rsp.valid) begin
      bt_data_r[BT_IDX_W'(i_bt_rsp.dest.slot)] <= bt_row_t'(i_bt_rsp.data);
    end
  end

  // BLOCK FIFO
  // Entries run from the builder through the K reservation (k_ptr) to the V reservation
  // (v_ptr). The builder keeps at most one entry not yet reserved for K.
  block_entry_t [FIFO_DEPTH-1:0] fifo_r;
  logic         [FIFO_IDX_W-1:0] wr_ptr_r;
  logic         [FIFO_IDX_W-1:0] k_ptr_r;
  logic         [FIFO_IDX_W-1:0] v_ptr_r;
  logic                          k_pending;

  assign k_pending = k_ptr_r != wr_ptr_r;

  // BLOCK BUILDER
  build_state_e                  build_state_r;
  logic                          build_cmd_r;
  block_t                        build_left_r;  // blocks after the current one
  token_t                        build_low_r;  // block index mod 16
  logic         [ BT_WORD_W-1:0] build_word_r;
  offset_t                       build_offset_r;
  logic                          build_first_r;
  /* verilator lint_off UNUSEDSIGNAL */
  att_ctx_t                      build_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          build_go;
  logic                          build_row_ready;
  logic                          build_head_mine;
  logic                          build_stub;
  logic                          build_block;
  logic                          build_push;
  logic                          build_last;
  logic                          build_page_end;
  logic         [PAGE_NUM_W-1:0] build_page;
  block_entry_t                  build_entry;
  token_t                        build_page_mask;

  assign build_ctx = cmd_ctx[build_cmd_r];
  assign build_go = cmd_valid_r[build_cmd_r] && prepped_r[build_cmd_r] &&
      !build_done_r[build_cmd_r];
  assign build_head_mine = bt_head_live && bt_cmd_r[bt_head_r] == build_cmd_r;
  assign build_row_ready = build_head_mine && bt_filled_r[bt_head_r];
  assign build_last = build_left_r == '0;
  assign build_page_mask = token_t'((1 << build_ctx.page_code) - 1);
  assign build_page_end = &(build_low_r | ~build_page_mask);

  // A stopped command gets one stub block unless its last block is already reserved for K.
  assign build_stub = build_state_r == BUILD_RUN && cmd_stop[build_cmd_r] &&
      !k_done_r[build_cmd_r] && !k_pending;
  assign build_block = build_state_r == BUILD_RUN && !cmd_stop[build_cmd_r] &&
      !cmd_fenced[build_cmd_r] && !k_pending && build_row_ready;
  assign build_push = build_stub || build_block;
  assign build_page = bt_data_r[bt_head_r][build_word_r];

  always_comb begin
    build_entry = '0;
    build_entry.cmd = build_cmd_r;
    build_entry.blk.bank = cmd_bank_r[build_cmd_r];
    build_entry.blk.d128 = build_ctx.d128;
    build_entry.blk.first = build_first_r;
    build_entry.blk.last = build_stub || build_last;
    build_entry.first_token = build_first_r ? build_ctx.start_token[TOKEN_W-1:0] : '0;
    build_entry.last_token = build_last ? cmd_last_token_r[build_cmd_r] : token_t'(LAST_TOKEN);
    build_entry.page_base = addr_t'(build_page) << build_ctx.page_shift;
    build_entry.offset           = build_first_r ?
        build_offset_r + cmd_token_offset_r[build_cmd_r] : build_offset_r;
    for (int j = 0; j < BLOCK_TOKENS; j++) begin
      build_entry.blk.mask[j] = !build_stub && token_t'(j) >= build_entry.first_token &&
          token_t'(j) <= build_entry.last_token;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      build_state_r <= BUILD_IDLE;
      build_cmd_r   <= 1'b0;
    end else begin
      case (build_state_r)
        BUILD_IDLE: begin
          if (build_go) begin
            build_state_r <= BUILD_RUN;
          end
        end
        BUILD_RUN: begin
          if (build_stub || (build_block && build_last) ||
              (cmd_stop[build_cmd_r] && k_done_r[build_cmd_r])) begin
            build_state_r <= BUILD_DRAIN;
          end
        end
        default: begin
          if (fetch_done_r[build_cmd_r] && !build_head_mine) begin
            build_state_r <= BUILD_IDLE;
            build_cmd_r   <= !build_cmd_r;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_state_r == BUILD_IDLE) begin
      build_left_r   <= cmd_blocks_m1_r[build_cmd_r];
      build_low_r    <= build_ctx.start_token[2*TOKEN_W-1:TOKEN_W];
      build_word_r   <= cmd_word0_r[build_cmd_r];
      build_offset_r <= cmd_block_offset_r[build_cmd_r];
      build_first_r  <= 1'b1;
    end else if (build_block) begin
      build_left_r  <= build_left_r - 1'b1;
      build_low_r   <= build_low_r + 1'b1;
      build_first_r <= 1'b0;
      if (build_page_end) begin
        build_offset_r <= '0;
        build_word_r   <= build_word_r + 1'b1;
      end else begin
        build_offset_r <= build_offset_r + (offset_t'(build_ctx.token_stride) << TOKEN_W);
      end
    end
  end

  // A row is dropped when the walk leaves its last page, or when its command is done.
  assign bt_pop = (build_block && !build_last && build_page_end && &build_word_r) ||
      (build_state_r == BUILD_DRAIN && build_row_ready);

  // RESERVATION ORDER
  // K of the next block goes ahead of V of the current one, unless the next block belongs to a
  // command that is not held or still fenced, so a command never waits for its successor.
  half_slot_t                    k_ring_r;
  half_slot_t                    v_ring_r;
  block_entry_t                  k_entry;
  block_entry_t                  v_entry;
  att_blk_t                      k_blk;
  logic         [FIFO_IDX_W-1:0] ahead;
  logic                          next_cmd;
  logic                          next_ready;
  logic                          k_first;
  logic                          pick_k;
  logic                          pick_v;
  logic                          k_slots_free;
  logic                          v_slots_free;
  logic                          k_stub;
  logic                          start_k;
  logic                          start_v;
  logic                          start_job;
  logic                          advance;
  logic                          job_free;

  assign k_entry = fifo_r[k_ptr_r];
  assign v_entry = fifo_r[v_ptr_r];
  assign ahead = k_ptr_r - v_ptr_r;
  assign next_cmd = !v_entry.cmd;
  assign next_ready = cmd_valid_r[next_cmd] && !k_done_r[next_cmd] && !cmd_fenced[next_cmd];
  assign k_first = k_pending || !v_entry.blk.last || next_ready;
  assign pick_k = k_pending && (ahead == '0 || (ahead == FIFO_IDX_W'(1) && k_first));
  assign pick_v = ahead == FIFO_IDX_W'(2) || (ahead == FIFO_IDX_W'(1) && !k_first);

  // A block of a stopped command that is not yet reserved becomes the command's stub.
  assign k_stub = bank_stop[k_entry.blk.bank];

  always_comb begin
    k_blk = k_entry.blk;
    if (k_stub) begin
      k_blk.mask = '0;
      k_blk.last = 1'b1;
    end
  end

  assign k_slots_free = slots_free(i_k_free, k_ring_r, k_entry.blk.d128);
  assign v_slots_free = slots_free(i_v_free, v_ring_r, v_entry.blk.d128);
  assign start_k = advance && job_free && pick_k && k_slots_free;
  assign start_v = advance && job_free && pick_v && v_slots_free;
  assign start_job = start_k || start_v;

  // BLOCK FIFO UPDATE
  always_ff @(posedge i_clk) begin
    if (clear) begin
      wr_ptr_r <= '0;
      k_ptr_r  <= '0;
      v_ptr_r  <= '0;
      k_ring_r <= '0;
      v_ring_r <= '0;
    end else begin
      if (build_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (start_k) begin
        k_ptr_r  <= k_ptr_r + 1'b1;
        k_ring_r <= ring_next(k_ring_r, k_entry.blk.d128);
      end
      if (start_v) begin
        v_ptr_r  <= v_ptr_r + 1'b1;
        v_ring_r <= ring_next(v_ring_r, v_entry.blk.d128);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_push) begin
      fifo_r[wr_ptr_r] <= build_entry;
    end
    if (start_k) begin
      fifo_r[k_ptr_r].blk <= k_blk;
    end
  end

  // RESERVATIONS
  logic       alloc_valid_r;
  logic       alloc_v_r;
  half_slot_t alloc_start_r;
  att_blk_t   alloc_blk_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      alloc_valid_r <= 1'b0;
    end else begin
      alloc_valid_r <= start_job;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_job) begin
      alloc_v_r     <= pick_v;
      alloc_start_r <= pick_k ? k_ring_r : v_ring_r;
      alloc_blk_r   <= pick_k ? k_blk : v_entry.blk;
    end
  end

  assign o_alloc = '{
          valid: alloc_valid_r,
          v: alloc_v_r,
          start: alloc_start_r,
          blk: alloc_blk_r
      };

  // ROW JOB
  /* verilator lint_off UNUSEDSIGNAL */
  block_entry_t job_entry;  // the command slot is not needed past the reservation
  att_ctx_t     job_ctx;  // the stride and the two bases are read
  /* verilator lint_on UNUSEDSIGNAL */
  half_slot_t   job_slot;
  logic         job_empty;
  addr_t        job_base;

  assign job_entry = pick_k ? k_entry : v_entry;
  assign job_ctx   = i_ctx[job_entry.blk.bank];
  assign job_slot  = pick_k ? k_ring_r : v_ring_r;
  assign job_empty = pick_k ? k_blk.mask == '0 : v_entry.blk.mask == '0;
  assign job_base  = pick_k ? job_ctx.k_base : job_ctx.v_base;

  mxu_att_walk_rows #(
      .ROW_SHIFT(ROW_SHIFT),
      .STRIDE_W (STRIDE_W),
      .OFFSET_W (OFFSET_W)
  ) u_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_bank_stop  (bank_stop),
      .i_start      (start_job),
      .o_free       (job_free),
      .o_advance    (advance),
      .i_v          (pick_v),
      .i_bank       (job_entry.blk.bank),
      .i_d128       (job_entry.blk.d128),
      .i_empty      (job_empty),
      .i_slot       (job_slot),
      .i_first_token(job_entry.first_token),
      .i_last_token (job_entry.last_token),
      .i_page_base  (job_entry.page_base),
      .i_offset     (job_entry.offset),
      .i_stride     (job_ctx.token_stride),
      .i_base       (job_base),
      .o_kv_req     (o_kv_req),
      .i_kv_gnt     (i_kv_gnt),
      .o_close      (o_close)
  );

  // Q ROWS
  logic                      q_cmd_r;
  logic                      q_run_r;
  logic      [Q_COUNT_W-1:0] q_sent_r;
  logic      [Q_COUNT_W-1:0] q_total_r;
  row_addr_t                 q_row_r;
  logic                      q_req_valid_r;
  addr_t                     q_req_addr_r;
  logic                      q_req_bank_r;
  token_t                    q_req_token_r;
  logic                      q_close_valid_r;
  logic                      q_close_bank_r;
  count_t                    q_close_count_r;
  /* verilator lint_off UNUSEDSIGNAL */
  att_ctx_t                  q_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      q_go;
  logic                      q_begin;
  logic                      q_push;
  logic                      q_finish;
  logic                      q_drop;

  assign q_ctx = cmd_ctx[q_cmd_r];
  assign q_go = cmd_valid_r[q_cmd_r] && !q_done_r[q_cmd_r];
  assign q_begin = !q_run_r && q_go && i_q_free[cmd_bank_r[q_cmd_r]] &&
      (cmd_stop[q_cmd_r] || !cmd_fenced[q_cmd_r]);
  assign q_push = q_run_r && !cmd_stop[q_cmd_r] && q_sent_r != q_total_r &&
      (!q_req_valid_r || i_q_gnt);
  assign q_finish = q_run_r && !q_req_valid_r && (q_sent_r == q_total_r || cmd_stop[q_cmd_r]);
  assign q_drop = q_req_valid_r && cmd_stop[q_cmd_r];

  always_ff @(posedge i_clk) begin
    if (clear) begin
      q_cmd_r         <= 1'b0;
      q_run_r         <= 1'b0;
      q_req_valid_r   <= 1'b0;
      q_close_valid_r <= 1'b0;
    end else begin
      q_close_valid_r <= q_finish;
      if (q_begin) begin
        q_run_r <= 1'b1;
      end else if (q_finish) begin
        q_run_r <= 1'b0;
        q_cmd_r <= !q_cmd_r;
      end
      if (q_push) begin
        q_req_valid_r <= 1'b1;
      end else if (i_q_gnt || q_drop) begin
        q_req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_begin) begin
      q_sent_r  <= '0;
      q_total_r <= Q_COUNT_W'(q_ctx.g) << q_ctx.d128;
      q_row_r   <= q_ctx.q_addr[ADDR_W-1:ROW_SHIFT];
    end else if (q_push) begin
      q_sent_r <= q_sent_r + 1'b1;
      q_row_r  <= q_row_r + 1'b1;
    end else if (q_drop) begin
      q_sent_r <= q_sent_r - 1'b1;
    end
    if (q_push) begin
      q_req_addr_r  <= {q_row_r, ROW_SHIFT'(0)};
      q_req_bank_r  <= cmd_bank_r[q_cmd_r];
      q_req_token_r <= q_ctx.d128 ? token_t'(q_sent_r) : token_t'({q_sent_r, 1'b0});
    end
    if (q_finish) begin
      q_close_bank_r  <= cmd_bank_r[q_cmd_r];
      q_close_count_r <= COUNT_W'(q_sent_r);
    end
  end

  always_comb begin
    o_q_req            = '0;
    o_q_req.valid      = q_req_valid_r && !cmd_stop[q_cmd_r];
    o_q_req.addr       = q_req_addr_r;
    o_q_req.bank       = q_req_bank_r;
    o_q_req.dest.token = q_req_token_r;
  end

  assign o_q_close = '{valid: q_close_valid_r, bank: q_close_bank_r, count: q_close_count_r};

  // COMMAND SLOT STATE
  always_ff @(posedge i_clk) begin
    if (clear) begin
      cmd_valid_r  <= '0;
      cmd_bank_r   <= '0;
      prepped_r    <= '0;
      q_done_r     <= '0;
      fetch_done_r <= '0;
      build_done_r <= '0;
      k_done_r     <= '0;
      v_done_r     <= '0;
      launch_cmd_r <= 1'b0;
    end else begin
      for (int s = 0; s < N_CMDS; s++) begin
        if (cmd_retire[s]) begin
          cmd_valid_r[s] <= 1'b0;
        end
      end
      if (prep_busy && int'(prep_step_r) == MULT_STEPS - 1) begin
        prepped_r[prep_cmd_r] <= 1'b1;
      end
      if (q_finish) begin
        q_done_r[q_cmd_r] <= 1'b1;
      end
      if ((!fetch_run_r && fetch_go && cmd_stop[fetch_cmd_r]) ||
          (fetch_run_r && (cmd_stop[fetch_cmd_r] || (bt_push && fetch_left_r == '0)))) begin
        fetch_done_r[fetch_cmd_r] <= 1'b1;
      end
      if (build_state_r == BUILD_DRAIN && fetch_done_r[build_cmd_r] && !build_head_mine) begin
        build_done_r[build_cmd_r] <= 1'b1;
      end
      if (start_k && k_blk.last) begin
        k_done_r[k_entry.cmd] <= 1'b1;
      end
      if (start_v && v_entry.blk.last) begin
        v_done_r[v_entry.cmd] <= 1'b1;
      end
      if (launch) begin
        cmd_valid_r[launch_cmd_r]  <= 1'b1;
        cmd_bank_r[launch_cmd_r]   <= i_launch_bank;
        prepped_r[launch_cmd_r]    <= 1'b0;
        q_done_r[launch_cmd_r]     <= 1'b0;
        fetch_done_r[launch_cmd_r] <= 1'b0;
        build_done_r[launch_cmd_r] <= 1'b0;
        k_done_r[launch_cmd_r]     <= 1'b0;
        v_done_r[launch_cmd_r]     <= 1'b0;
        launch_cmd_r               <= !launch_cmd_r;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Half-slots the walker has reserved and not yet closed, per buffer
  logic [1:0][N_HALF_SLOTS-1:0] open_r;
  logic [1:0][N_HALF_SLOTS-1:0] open_d128_r;  // by start half-slot

  always_ff @(posedge i_clk) begin
    if (clear) begin
      open_r      <= '0;
      open_d128_r <= '0;
    end else begin
      if (o_close.valid) begin
        open_r[o_close.v][o_close.start] <= 1'b0;
        if (open_d128_r[o_close.v][o_close.start]) begin
          open_r[o_close.v][ring_next(o_close.start, 1'b0)] <= 1'b0;
        end
      end
      if (o_alloc.valid) begin
        open_r[o_alloc.v][o_alloc.start] <= 1'b1;
        open_d128_r[o_alloc.v][o_alloc.start] <= o_alloc.blk.d128;
        if (o_alloc.blk.d128) begin
          open_r[o_alloc.v][ring_next(o_alloc.start, 1'b0)] <= 1'b1;
        end
      end
    end
  end

  a_q_req_stable :
  assert property (@(posedge i_clk) disable iff (clear)
      o_q_req.valid && !i_q_gnt |=> (o_q_req.valid && $stable(
      o_q_req
  )) || cmd_stop[q_cmd_r]);

  a_bt_req_stable :
  assert property (@(posedge i_clk) disable iff (clear)
      o_bt_req.valid && !i_bt_gnt |=> (o_bt_req.valid && $stable(
      o_bt_req
  )) || bank_stop[bt_req_bank_r]);

  a_gnt_with_req :
  assert property (@(posedge i_clk) disable iff (clear)
      (!i_q_gnt || o_q_req.valid) && (!i_bt_gnt || o_bt_req.valid));

  a_kv_req_reserved :
  assert property (@(posedge i_clk) disable iff (clear)
      o_kv_req.valid |-> open_r[o_kv_req.dest.v][o_kv_req.dest.slot]);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (clear) o_alloc.valid |-> slots_free(
      o_alloc.v ? i_v_free : i_k_free, o_alloc.start, o_alloc.blk.d128
  ));

  a_alloc_not_open :
  assert property (@(posedge i_clk) disable iff (clear)
      o_alloc.valid |-> !open_r[o_alloc.v][o_alloc.start] &&
      (!o_alloc.blk.d128 || !open_r[o_alloc.v][ring_next(
      o_alloc.start, 1'b0
  )]));

  a_close_open :
  assert property (@(posedge i_clk) disable iff (clear)
      o_close.valid |-> open_r[o_close.v][o_close.start]);

  a_q_close_count :
  assert property (@(posedge i_clk) disable iff (clear)
      o_q_close.valid |-> int'(o_q_close.count) <= 2 * G_MAX);

  a_bt_rsp_expected :
  assert property (@(posedge i_clk) disable iff (clear)
      i_bt_rsp.valid |-> int'(i_bt_rsp.dest.slot) < BT_ENTRIES &&
      !bt_filled_r[BT_IDX_W'(i_bt_rsp.dest.slot)]);

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (clear)
      int'(FIFO_IDX_W'(wr_ptr_r - v_ptr_r)) < FIFO_DEPTH && int'(ahead) <= 2);

  a_launch_bank_free :
  assert property (@(posedge i_clk) disable iff (clear)
      launch && cmd_valid_r[!launch_cmd_r] |-> cmd_bank_r[!launch_cmd_r] != i_launch_bank);
`endif

endmodule
