// Command queue, descriptor fetch and check, banks, abort and done reports.
module mxu_att_cmd
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COMMAND PORT
    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  att_cmd_t  i_cmd,
    input  logic      i_abort,
    output logic      o_done_valid,
    output att_done_t o_done,

    // DESCRIPTOR READ
    output att_rd_req_t o_desc_req,
    input  logic        i_desc_gnt,
    // The descriptor read has one destination, so the response's dest is not looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    input  att_rd_rsp_t i_desc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // BANKS
    output logic          [N_BANKS-1:0] o_bank_clear,
    output att_ctx_t      [N_BANKS-1:0] o_ctx,
    output logic                        o_launch_valid,
    output logic                        o_launch_bank,
    input  logic                        i_launch_ready,
    output logic          [N_BANKS-1:0] o_older_busy,
    input  att_out_done_t               i_out_done,
    input  logic          [N_BANKS-1:0] i_bank_busy,
    input  att_fault_t    [N_BANKS-1:0] i_fault,

    // ABORT AND STATUS
    output logic       o_stop_all,
    output logic       o_flush,
    input  logic       i_quiet,
    output logic       o_idle,
    output logic       o_aborting,
    output logic [2:0] o_queue_count
);

  localparam int QUEUE_PTR_W = $clog2(CMD_QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(CMD_QUEUE_DEPTH + 1);
  localparam int ROW_ALIGN_W = 6;  // 64-byte rows
  localparam int BT_ALIGN_W = 2;  // 4-byte entries
  localparam int FP32_EXP_LSB = 23;
  localparam int FP32_EXP_W = 8;
  localparam logic [FP32_EXP_W-1:0] FP32_EXP_SPECIAL = 8'd255;
  localparam logic [FP32_EXP_W-1:0] OUT_SCALE_EXP_LIMIT = 8'd253;  // 2^126
  localparam logic [G_W-1:0] G_LIMIT = G_W'(G_MAX);

  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_FETCH,  // read waiting for its grant or its response
    BANK_CHECK,  // rule results registered
    BANK_READY,  // passed, not yet launched
    BANK_RUN,
    BANK_ERROR,
    BANK_FAULT   // the descriptor read faulted
  } bank_state_e;

  typedef enum logic [2:0] {
    ABORT_IDLE,
    ABORT_STOP,
    ABORT_DRAIN,
    ABORT_FLUSH,
    ABORT_REPORT
  } abort_state_e;

  // Descriptor rules after the address alignment, in cause order.
  typedef struct packed {
    logic g;
    logic d;
    logic format;
    logic page;
    logic shift;
    logic range;
    logic align;
    logic stride;
    logic reserved;
    logic score_scale;
    logic out_scale;
  } rules_t;

  // COMMAND QUEUE
  att_cmd_t queue_r[CMD_QUEUE_DEPTH];
  queue_ptr_t queue_rd_ptr_r;
  queue_ptr_t queue_wr_ptr_r;
  queue_count_t queue_count_r;
  queue_count_t queue_count_nxt;
  att_cmd_t queue_head;
  logic queue_full;
  logic push;
  logic pop;
  logic head_misaligned;

  // BANKS
  bank_state_e bank_state_r[N_BANKS];
  bank_state_e bank_state_nxt[N_BANKS];
  mxu_pkg::id_t bank_id_r[N_BANKS];
  mxu_pkg::addr_t bank_desc_addr_r[N_BANKS];
  cause_e bank_cause_r[N_BANKS];
  cause_e check_cause[N_BANKS];
  rules_t bank_rules_r[N_BANKS];
  logic [N_BANKS-1:0] bank_out_done_r;
  flags_t bank_flags_r[N_BANKS];
  att_ctx_t ctx_r[N_BANKS];
  logic [N_BANKS-1:0] occupied;
  logic [N_BANKS-1:0] passing;
  logic [N_BANKS-1:0] launchable;
  logic [N_BANKS-1:0] past_launch;
  logic [N_BANKS-1:0] out_done_now;
  logic head_bank_r;  // bank of the oldest unreported command
  logic take;
  logic take_bank;
  logic launch_fire;

  // DESCRIPTOR
  att_rd_req_t desc_req_r;
  att_desc_t desc;
  rules_t rules;
  att_ctx_t ctx_load;

  // REPORTS
  logic report_fire;
  logic report_from_queue;
  att_done_t report;
  logic done_valid_r;
  att_done_t done_r;

  // ABORT
  abort_state_e abort_state_r;
  abort_state_e abort_state_nxt;
  logic aborting;
  logic abort_last;

  // QUEUE CONTROL
  assign queue_head      = queue_r[queue_rd_ptr_r];
  assign queue_full      = queue_count_r == QUEUE_COUNT_W'(CMD_QUEUE_DEPTH);
  assign aborting        = abort_state_r != ABORT_IDLE;
  assign push            = i_cmd_valid && o_cmd_ready;
  assign pop             = take || (report_fire && report_from_queue);
  assign head_misaligned = queue_head.desc_addr[ROW_ALIGN_W-1:0] != '0;
  assign queue_count_nxt = queue_count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_rd_ptr_r <= '0;
      queue_wr_ptr_r <= '0;
      queue_count_r  <= '0;
    end else begin
      queue_rd_ptr_r <= queue_rd_ptr_r + QUEUE_PTR_W'(pop);
      queue_wr_ptr_r <= queue_wr_ptr_r + QUEUE_PTR_W'(push);
      queue_count_r  <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[queue_wr_ptr_r] <= i_cmd;
    end
  end

  // BANK SELECTION
  // Banks are taken and released in command order, so they alternate and the
  // younger command, if any, sits in the bank after the head.
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      occupied[b] = bank_state_r[b] != BANK_FREE;
      passing[b] = bank_rules_r[b] == '0;
      launchable[b]   = (bank_state_r[b] == BANK_READY) ||
          ((bank_state_r[b] == BANK_CHECK) && passing[b]);
      past_launch[b]  = (bank_state_r[b] == BANK_RUN) || (bank_state_r[b] == BANK_ERROR) ||
          (bank_state_r[b] == BANK_FAULT) || ((bank_state_r[b] == BANK_CHECK) && !passing[b]);
      out_done_now[b] = i_out_done.valid && (i_out_done.bank == 1'(b));
    end
  end

  // A misaligned command needs no read, so it does not wait for the request register.
  assign take_bank = occupied[head_bank_r] ? !head_bank_r : head_bank_r;
  assign take = !aborting && (queue_count_r != '0) && !occupied[take_bank] &&
      (head_misaligned || !desc_req_r.valid);

  always_comb begin
    o_bank_clear = '0;
    o_bank_clear[take_bank] = take;
  end

  // DESCRIPTOR REQUEST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_req_r.valid <= 1'b0;
    end else if (o_flush) begin
      desc_req_r.valid <= 1'b0;
    end else if (take && !head_misaligned) begin
      desc_req_r.valid <= 1'b1;
    end else if (i_desc_gnt) begin
      desc_req_r.valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !head_misaligned) begin
      desc_req_r.addr <= queue_head.desc_addr;
      desc_req_r.bank <= take_bank;
      desc_req_r.dest <= '0;
    end
  end

  assign o_desc_req = desc_req_r;

  // DESCRIPTOR CHECK, STAGE 1
  assign desc = att_desc_t'(i_desc_rsp.data);

  always_comb begin
    rules.g = (desc.cfg.g == '0) || (desc.cfg.g > G_LIMIT);
    rules.d = desc.cfg.d_code > D_CODE_128;
    rules.format      = (desc.cfg.q_fmt > FP8_E5M2) || (desc.cfg.k_fmt > FP8_E5M2) ||
        (desc.cfg.v_fmt > FP8_E5M2);
    rules.page = desc.cfg.page_code > PAGE_CODE_MAX;
    rules.shift = desc.cfg.page_shift < PAGE_SHIFT_MIN;
    rules.range = desc.end_token <= desc.start_token;
    rules.align       = (desc.q_addr[ROW_ALIGN_W-1:0] != '0) ||
        (desc.o_addr[ROW_ALIGN_W-1:0] != '0) || (desc.k_base[ROW_ALIGN_W-1:0] != '0) ||
        (desc.v_base[ROW_ALIGN_W-1:0] != '0) || (desc.bt_addr[BT_ALIGN_W-1:0] != '0);
    rules.stride = desc.token_stride[ROW_ALIGN_W-1:0] != '0;
    rules.reserved = desc.cfg.reserved != '0;
    rules.score_scale = desc.score_scale[FP32_EXP_LSB+:FP32_EXP_W] == FP32_EXP_SPECIAL;
    rules.out_scale = desc.out_scale[FP32_EXP_LSB+:FP32_EXP_W] >= OUT_SCALE_EXP_LIMIT;
  end

  always_comb begin
    ctx_load              = '0;
    ctx_load.valid        = 1'b1;
    ctx_load.id           = bank_id_r[i_desc_rsp.bank];
    ctx_load.g            = desc.cfg.g;
    ctx_load.d128         = desc.cfg.d_code == D_CODE_128;
    ctx_load.q_e5m2       = desc.cfg.q_fmt == FP8_E5M2;
    ctx_load.k_e5m2       = desc.cfg.k_fmt == FP8_E5M2;
    ctx_load.v_e5m2       = desc.cfg.v_fmt == FP8_E5M2;
    ctx_load.out_bf16     = desc.cfg.out_bf16;
    ctx_load.page_code    = desc.cfg.page_code;
    ctx_load.page_shift   = desc.cfg.page_shift;
    ctx_load.fence        = desc.cfg.fence;
    ctx_load.q_addr       = desc.q_addr;
    ctx_load.o_addr       = desc.o_addr;
    ctx_load.bt_addr      = desc.bt_addr;
    ctx_load.k_base       = desc.k_base;
    ctx_load.v_base       = desc.v_base;
    ctx_load.start_token  = desc.start_token;
    ctx_load.end_token    = desc.end_token;
    ctx_load.token_stride = desc.token_stride;
    ctx_load.score_scale  = desc.score_scale;
    ctx_load.out_scale    = desc.out_scale;
  end

  always_ff @(posedge i_clk) begin
    if (i_desc_rsp.valid && !i_desc_rsp.fault) begin
      ctx_r[i_desc_rsp.bank]        <= ctx_load;
      bank_rules_r[i_desc_rsp.bank] <= rules;
    end
  end

  // DESCRIPTOR CHECK, STAGE 2
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      if (bank_rules_r[b].g) check_cause[b] = CAUSE_G;
      else if (bank_rules_r[b].d) check_cause[b] = CAUSE_D;
      else if (bank_rules_r[b].format) check_cause[b] = CAUSE_FORMAT;
      else if (bank_rules_r[b].page) check_cause[b] = CAUSE_PAGE;
      else if (bank_rules_r[b].shift) check_cause[b] = CAUSE_SHIFT;
      else if (bank_rules_r[b].range) check_cause[b] = CAUSE_RANGE;
      else if (bank_rules_r[b].align) check_cause[b] = CAUSE_ALIGN;
      else if (bank_rules_r[b].stride) check_cause[b] = CAUSE_STRIDE;
      else if (bank_rules_r[b].reserved) check_cause[b] = CAUSE_RESERVED;
      else if (bank_rules_r[b].score_scale) check_cause[b] = CAUSE_SCORE_SCALE;
      else if (bank_rules_r[b].out_scale) check_cause[b] = CAUSE_OUT_SCALE;
      else check_cause[b] = CAUSE_NONE;
    end
  end

  // CONTEXTS
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      o_ctx[b]       = ctx_r[b];
      o_ctx[b].valid = launchable[b] || (bank_state_r[b] == BANK_RUN);
    end
  end

  // LAUNCH
  // An abort withdraws an offered launch, because the flush clears the walker anyway.
  assign o_launch_valid = !aborting &&
      (launchable[head_bank_r] || (past_launch[head_bank_r] && launchable[!head_bank_r]));
  assign o_launch_bank = launchable[head_bank_r] ? head_bank_r : !head_bank_r;
  assign launch_fire = o_launch_valid && i_launch_ready;

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      o_older_busy[b] = occupied[1-b] && (head_bank_r == 1'(1 - b));
    end
  end

  // REPORT SELECTION
  // Normal reports end with the abort pulse, and from the flush on every command
  // still held reports ABORTED, banks first, then the queue.
  always_comb begin
    report_fire       = 1'b0;
    report_from_queue = 1'b0;
    report            = '0;
    report.id         = bank_id_r[head_bank_r];
    unique case (abort_state_r)
      ABORT_IDLE: begin
        unique case (bank_state_r[head_bank_r])
          BANK_RUN: begin
            report_fire = (bank_out_done_r[head_bank_r] || out_done_now[head_bank_r]) &&
                !i_bank_busy[head_bank_r];
            if (i_fault[head_bank_r].valid) begin
              report.status = STATUS_FAULT;
              report.cause  = i_fault[head_bank_r].cause;
              report.stream = i_fault[head_bank_r].stream;
              report.addr   = i_fault[head_bank_r].addr;
            end else begin
              report.status = STATUS_OK;
              report.flags  = bank_out_done_r[head_bank_r] ? bank_flags_r[head_bank_r] :
                  i_out_done.flags;
            end
          end
          BANK_ERROR: begin
            report_fire   = !i_bank_busy[head_bank_r];
            report.status = STATUS_ERROR;
            report.cause  = bank_cause_r[head_bank_r];
            report.addr   = bank_desc_addr_r[head_bank_r];
          end
          BANK_FAULT: begin
            report_fire   = !i_bank_busy[head_bank_r] && i_fault[head_bank_r].valid;
            report.status = STATUS_FAULT;
            report.cause  = i_fault[head_bank_r].cause;
            report.stream = i_fault[head_bank_r].stream;
            report.addr   = i_fault[head_bank_r].addr;
          end
          default: ;
        endcase
      end
      ABORT_REPORT: begin
        report.status = STATUS_ABORTED;
        if (occupied[head_bank_r]) begin
          report_fire = 1'b1;
        end else if (queue_count_r != '0) begin
          report_fire       = 1'b1;
          report_from_queue = 1'b1;
          report.id         = queue_head.id;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= report_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_fire) begin
      done_r <= report;
    end
  end

  // BANK STATE
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      bank_state_nxt[b] = bank_state_r[b];
      unique case (bank_state_r[b])
        BANK_FREE: begin
          if (take && (take_bank == 1'(b))) begin
            bank_state_nxt[b] = head_misaligned ? BANK_ERROR : BANK_FETCH;
          end
        end
        BANK_FETCH: begin
          if (i_desc_rsp.valid && (i_desc_rsp.bank == 1'(b))) begin
            bank_state_nxt[b] = i_desc_rsp.fault ? BANK_FAULT : BANK_CHECK;
          end
        end
        BANK_CHECK: begin
          if (!passing[b]) begin
            bank_state_nxt[b] = BANK_ERROR;
          end else if (launch_fire && (o_launch_bank == 1'(b))) begin
            bank_state_nxt[b] = BANK_RUN;
          end else begin
            bank_state_nxt[b] = BANK_READY;
          end
        end
        BANK_READY: begin
          if (launch_fire && (o_launch_bank == 1'(b))) begin
            bank_state_nxt[b] = BANK_RUN;
          end
        end
        default: ;
      endcase
      if (report_fire && !report_from_queue && (head_bank_r == 1'(b))) begin
        bank_state_nxt[b] = BANK_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_bank_r     <= 1'b0;
      bank_out_done_r <= '0;
      for (int b = 0; b < N_BANKS; b++) begin
        bank_state_r[b] <= BANK_FREE;
      end
    end else begin
      if (report_fire && !report_from_queue) begin
        head_bank_r <= !head_bank_r;
      end
      for (int b = 0; b < N_BANKS; b++) begin
        bank_state_r[b] <= bank_state_nxt[b];
        if (take && (take_bank == 1'(b))) begin
          bank_out_done_r[b] <= 1'b0;
        end else if (out_done_now[b]) begin
          bank_out_done_r[b] <= 1'b1;
        end
      end
    end
  end

  // BANK RECORDS
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < N_BANKS; b++) begin
      if (take && (take_bank == 1'(b))) begin
        bank_id_r[b]        <= queue_head.id;
        bank_desc_addr_r[b] <= queue_head.desc_addr;
        bank_cause_r[b]     <= CAUSE_DESC_ALIGN;
      end else if (bank_state_r[b] == BANK_CHECK) begin
        bank_cause_r[b] <= check_cause[b];
      end
      if (out_done_now[b]) begin
        bank_flags_r[b] <= i_out_done.flags;
      end
    end
  end

  // ABORT
  // The drain starts one cycle after the stop, so that a request granted in the
  // cycle of the abort pulse is already outstanding when quiet is looked at.
  assign abort_last = (32'(occupied[0]) + 32'(occupied[1]) + 32'(queue_count_r)) <= 1;

  always_comb begin
    abort_state_nxt = abort_state_r;
    unique case (abort_state_r)
      ABORT_IDLE:   if (i_abort) abort_state_nxt = ABORT_STOP;
      ABORT_STOP:   abort_state_nxt = ABORT_DRAIN;
      ABORT_DRAIN:  if (i_quiet) abort_state_nxt = ABORT_FLUSH;
      ABORT_FLUSH:  abort_state_nxt = ABORT_REPORT;
      ABORT_REPORT: if (abort_last) abort_state_nxt = ABORT_IDLE;
      default:      abort_state_nxt = ABORT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_state_r <= ABORT_IDLE;
    end else begin
      abort_state_r <= abort_state_nxt;
    end
  end

  // OUTPUTS
  assign o_cmd_ready   = i_rst_n && !aborting && !queue_full;
  assign o_done_valid  = i_rst_n && done_valid_r;
  assign o_done        = done_r;
  assign o_stop_all    = aborting;
  assign o_flush       = abort_state_r == ABORT_FLUSH;
  assign o_aborting    = aborting;
  assign o_queue_count = 3'(queue_count_r);
  assign o_idle        = !aborting && (queue_count_r == '0) && (occupied == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Order tags follow every command from the queue to its report.
  logic [7:0] tag_push_r;
  logic [7:0] tag_report_r;
  logic [7:0] tag_queue_r[CMD_QUEUE_DEPTH];
  logic [7:0] tag_bank_r[N_BANKS];
  logic [7:0] tag_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_push_r   <= '0;
      tag_report_r <= '0;
    end else begin
      if (push) begin
        tag_queue_r[queue_wr_ptr_r] <= tag_push_r;
        tag_push_r                  <= tag_push_r + 8'd1;
      end
      if (take) begin
        tag_bank_r[take_bank] <= tag_queue_r[queue_rd_ptr_r];
      end
      if (report_fire) begin
        tag_done_r   <= report_from_queue ? tag_queue_r[queue_rd_ptr_r] : tag_bank_r[head_bank_r];
        tag_report_r <= tag_report_r + 8'd1;
      end
    end
  end

  a_reports_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> tag_done_r == tag_report_r - 8'd1);

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_cmd_ready && !o_done_valid);

  a_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r <= QUEUE_COUNT_W'(CMD_QUEUE_DEPTH));

  a_pop_with_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> queue_count_r != '0);

  a_one_pop_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take && report_fire && report_from_queue));

  a_banks_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      occupied[!head_bank_r] |-> occupied[head_bank_r]);

  a_clear_free_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> bank_state_r[take_bank] == BANK_FREE);

  a_desc_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req.valid && !i_desc_gnt && !o_flush |=> o_desc_req.valid && $stable(
      o_desc_req
  ));

  a_desc_gnt_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_gnt |-> o_desc_req.valid);

  a_desc_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req.valid |-> o_desc_req.addr[ROW_ALIGN_W-1:0] == '0);

  a_desc_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_rsp.valid |-> bank_state_r[i_desc_rsp.bank] == BANK_FETCH);

  a_launch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_launch_valid && !i_launch_ready && !i_abort |=> o_launch_valid && $stable(
      o_launch_bank
  ));

  a_launch_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_launch_valid |-> o_ctx[o_launch_bank].valid && passing[o_launch_bank]);

  a_out_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_done.valid |-> bank_state_r[i_out_done.bank] == BANK_RUN);

  a_report_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !$isunknown(o_done));

  a_normal_report_before_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && (o_done.status != STATUS_ABORTED) |-> $past(
      abort_state_r
  ) == ABORT_IDLE);

  a_aborted_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && (o_done.status == STATUS_ABORTED) |-> $past(
      abort_state_r
  ) == ABORT_REPORT);

  a_flush_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |=> !o_flush);

  a_flush_after_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> $past(
      i_quiet
  ) && o_stop_all);

  a_no_take_while_aborting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_clear != '0 |-> !o_aborting);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> (o_queue_count == '0) && !o_launch_valid && !o_desc_req.valid);
`endif

endmodule
