// Weighted sum of V: 16 lanes, the O accumulators and the output read port.
module mxu_att_pv
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_en,
    input logic i_gate_en,
    input logic i_flush,

    input att_ctx_t [N_BANKS-1:0] i_ctx,

    // WEIGHTS
    input  logic      i_pblk_valid,
    input  att_pblk_t i_pblk,
    output logic      o_pblk_release,

    // V BLOCKS
    input  att_head_t     i_v_head,
    output logic          o_v_release,
    output att_slice_rd_t o_v_rd,
    input  att_slice_t    i_v_rd_data,

    // O BANKS
    input  logic          [ N_BANKS-1:0]             i_obank_busy,
    output att_bank_evt_t                            o_obank_done,
    input  att_o_rd_t                                i_out_rd,
    output logic          [PV_LANES-1:0][FP32_W-1:0] o_out_rd_data,
    output logic          [ N_BANKS-1:0][ D_MAX-1:0] o_elem_nan,
    output logic          [ N_BANKS-1:0]             o_v_invalid
);

  localparam int GROUPS_MAX = D_MAX / PV_LANES;
  localparam int GROUP_W = $clog2(GROUPS_MAX);
  localparam int SLICES_PER_GROUP = PV_LANES / SLICE_BYTES;
  localparam int SLOT_W = $clog2(SLICES_PER_GROUP);
  localparam int LANE_DEPTH = 7;
  localparam int ROW_LAST = G_MAX - 1;

  typedef struct packed {
    att_blk_t           blk;
    logic               e5m2;
    logic [GROUP_W-1:0] group;
    logic               last_group;
  } group_info_t;

  typedef struct packed {
    logic                valid;
    logic                bank;
    logic [O_ADDR_W-1:0] addr;
    logic                done;   // last word of the command
  } write_info_t;

  typedef logic [SLICES_PER_GROUP-1:0][BLOCK_TOKENS-1:0][SLICE_BYTES*8-1:0] group_data_t;

  typedef enum logic [1:0] {
    FETCH_IDLE    = 2'd0,
    FETCH_READ    = 2'd1,
    FETCH_RELEASE = 2'd2
  } fetch_state_e;

  // V FETCH
  fetch_state_e                 fetch_state_r;
  fetch_state_e                 fetch_state_nxt;
  logic         [  GROUP_W-1:0] fetch_group_r;
  logic         [  GROUP_W-1:0] fetch_group_nxt;
  logic         [   SLOT_W-1:0] fetch_slot_r;
  logic         [   SLOT_W-1:0] fetch_slot_nxt;
  logic                         fetch_last_group;
  logic                         fetch_start;
  logic                         fetch_read;
  logic         [          4:0] slice_index;
  logic         [HALF_SLOT_W:0] half_slot;

  logic                         fill_owned_r;
  logic                         fill_full_r;
  group_info_t                  fill_info_r;
  group_data_t                  fill_data;
  logic                         land_r;
  logic         [   SLOT_W-1:0] land_slot_r;
  logic                         land_last_r;
  logic                         consume;

  assign fetch_last_group = fetch_group_r == (i_v_head.blk.d128 ? GROUP_W'(GROUPS_MAX - 1)
      : GROUP_W'(GROUPS_MAX / 2 - 1));
  assign fetch_start = fetch_state_r == FETCH_IDLE && i_v_head.valid && (!fill_owned_r || consume);
  assign fetch_read = fetch_start || fetch_state_r == FETCH_READ;

  always_comb begin
    fetch_state_nxt = fetch_state_r;
    fetch_group_nxt = fetch_group_r;
    fetch_slot_nxt  = fetch_slot_r;
    case (fetch_state_r)
      FETCH_IDLE: begin
        if (fetch_start) begin
          fetch_state_nxt = FETCH_READ;
          fetch_slot_nxt  = SLOT_W'(1);
        end
      end
      FETCH_READ: begin
        fetch_slot_nxt = fetch_slot_r + SLOT_W'(1);
        if (fetch_slot_r == '1) begin
          if (fetch_last_group) begin
            fetch_state_nxt = FETCH_RELEASE;
            fetch_group_nxt = '0;
          end else begin
            fetch_state_nxt = FETCH_IDLE;
            fetch_group_nxt = fetch_group_r + GROUP_W'(1);
          end
        end
      end
      default: begin
        fetch_state_nxt = FETCH_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fetch_state_r <= FETCH_IDLE;
      fetch_group_r <= '0;
      fetch_slot_r  <= '0;
    end else begin
      fetch_state_r <= fetch_state_nxt;
      fetch_group_r <= fetch_group_nxt;
      fetch_slot_r  <= fetch_slot_nxt;
    end
  end

  // Slice s of the block sits in half-slot start + s / 16
  assign slice_index = {fetch_group_r, fetch_slot_r};
  always_comb begin
    half_slot = {1'b0, i_v_head.start} + (HALF_SLOT_W + 1)'(slice_index[4]);
    if (half_slot >= (HALF_SLOT_W + 1)'(N_HALF_SLOTS)) begin
      half_slot = half_slot - (HALF_SLOT_W + 1)'(N_HALF_SLOTS);
    end
  end

  assign o_v_rd.valid = fetch_read;
  assign o_v_rd.slot  = half_slot[HALF_SLOT_W-1:0];
  assign o_v_rd.slice = slice_index[SLICE_W-1:0];
  assign o_v_release  = fetch_state_r == FETCH_RELEASE;

  // Fill buffer: owned from the first read of a group until the group is consumed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_owned_r <= 1'b0;
      fill_full_r  <= 1'b0;
      land_r       <= 1'b0;
    end else begin
      land_r <= fetch_read;
      if (fetch_start) begin
        fill_owned_r <= 1'b1;
      end else if (consume) begin
        fill_owned_r <= 1'b0;
      end
      if (land_r && land_last_r) begin
        fill_full_r <= 1'b1;
      end else if (consume) begin
        fill_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    land_slot_r <= fetch_slot_r;
    land_last_r <= fetch_slot_r == '1 && fetch_state_r == FETCH_READ;
    if (fetch_start) begin
      fill_info_r.blk        <= i_v_head.blk;
      fill_info_r.e5m2       <= i_ctx[i_v_head.blk.bank].v_e5m2;
      fill_info_r.group      <= fetch_group_r;
      fill_info_r.last_group <= fetch_last_group;
    end
  end

  for (genvar slot = 0; slot < SLICES_PER_GROUP; slot++) begin : g_fill
    logic fill_clk;

    mxu_clkgate u_gate (
        .i_clk    (i_clk),
        .i_en     (land_r && land_slot_r == SLOT_W'(slot)),
        .i_test_en(i_scan_en),
        .o_gclk   (fill_clk)
    );

    att_slice_t data_r;

    always_ff @(posedge fill_clk) begin
      data_r <= i_v_rd_data;
    end

    assign fill_data[slot] = data_r;
  end

  // STEP ISSUE
  // One row a cycle, rows inner. A group starts once its V is in the fill buffer, and a
  // block also needs its weights and, for a first block, its O bank out of the reader.
  logic        [ROW_SEL_W-1:0] row_r;
  group_info_t                 cur_info_r;
  logic                        info_bank;
  logic                        info_first;
  token_mask_t                 info_mask;
  logic                        info_e5m2;
  logic        [  GROUP_W-1:0] info_group;
  logic                        block_ok;
  logic                        start_ok;
  logic                        issue;
  logic                        block_end;
  logic        [  N_BANKS-1:0] done_pending_r;

  assign block_ok = i_pblk_valid && (!fill_info_r.blk.first
      || (!i_obank_busy[fill_info_r.blk.bank] && !done_pending_r[fill_info_r.blk.bank]));
  assign start_ok = fill_full_r && (fill_info_r.group != '0 || block_ok);
  assign consume = row_r == '0 && start_ok;
  assign issue = row_r != '0 || start_ok;
  assign info_bank = (row_r == '0) ? fill_info_r.blk.bank : cur_info_r.blk.bank;
  assign info_first = (row_r == '0) ? fill_info_r.blk.first : cur_info_r.blk.first;
  assign info_mask = (row_r == '0) ? fill_info_r.blk.mask : cur_info_r.blk.mask;
  assign info_e5m2 = (row_r == '0) ? fill_info_r.e5m2 : cur_info_r.e5m2;
  assign info_group = (row_r == '0) ? fill_info_r.group : cur_info_r.group;
  assign block_end = issue && row_r == ROW_SEL_W'(ROW_LAST) && cur_info_r.last_group;

  assign o_pblk_release = block_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_r <= '0;
    end else if (issue) begin
      row_r <= row_r + ROW_SEL_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume) begin
      cur_info_r <= fill_info_r;
    end
  end

  // LANE OPERANDS
  logic                                    opnd_clk;
  logic                                    v_clk;
  logic                                    lane_valid_r;
  logic                                    lane_e5m2_r;
  logic                                    lane_first_r;
  token_mask_t                             lane_mask_r;
  logic        [BLOCK_TOKENS-1:0][P_W-1:0] lane_p_r;
  logic        [   RESCALE_W-1:0]          lane_rescale_r;
  group_data_t                             lane_v_r;

  mxu_clkgate u_opnd_gate (
      .i_clk    (i_clk),
      .i_en     (issue),
      .i_test_en(i_scan_en),
      .o_gclk   (opnd_clk)
  );

  mxu_clkgate u_v_gate (
      .i_clk    (i_clk),
      .i_en     (consume),
      .i_test_en(i_scan_en),
      .o_gclk   (v_clk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lane_valid_r <= 1'b0;
    end else begin
      lane_valid_r <= issue;
    end
  end

  always_ff @(posedge opnd_clk) begin
    lane_e5m2_r    <= info_e5m2;
    lane_first_r   <= info_first;
    lane_mask_r    <= info_mask;
    lane_p_r       <= i_pblk.p[row_r];
    lane_rescale_r <= i_pblk.rescale[row_r];
  end

  always_ff @(posedge v_clk) begin
    lane_v_r <= fill_data;
  end

  // WRITE PIPELINE
  // Follows the lanes, so the O word, bank and command end meet the result.
  write_info_t [LANE_DEPTH:0] write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_r <= '0;
    end else begin
      write_r[0].valid <= issue;
      write_r[0].bank <= info_bank;
      write_r[0].addr <= {row_r, info_group};
      write_r[0].done <= block_end && cur_info_r.blk.last;
      write_r[LANE_DEPTH:1] <= write_r[LANE_DEPTH-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_pending_r <= '0;
    end else begin
      for (int b = 0; b < N_BANKS; b++) begin
        if (block_end && cur_info_r.blk.last && cur_info_r.blk.bank == 1'(b)) begin
          done_pending_r[b] <= 1'b1;
        end else if (o_obank_done.valid && o_obank_done.bank == 1'(b)) begin
          done_pending_r[b] <= 1'b0;
        end
      end
    end
  end

  assign o_obank_done.valid = write_r[LANE_DEPTH].valid && write_r[LANE_DEPTH].done;
  assign o_obank_done.bank  = write_r[LANE_DEPTH].bank;

  // O BANKS
  logic [ N_BANKS-1:0]                           ram_rd_en;
  logic [ N_BANKS-1:0][O_ADDR_W-1:0]             ram_rd_addr;
  logic [ N_BANKS-1:0]                           ram_wr_en;
  logic [ N_BANKS-1:0][PV_LANES-1:0][FP32_W-1:0] ram_rd_data;
  logic [PV_LANES-1:0][  FP32_W-1:0]             lane_result;
  logic [PV_LANES-1:0]                           lane_bad;
  logic [PV_LANES-1:0]                           lane_out_valid;
  logic                                          pv_rd_bank_r;
  logic                                          out_rd_bank_r;
  logic                                          old_read;

  // First blocks read no old output
  assign old_read = issue && !info_first;

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      if (i_out_rd.valid && i_out_rd.bank == 1'(b)) begin
        ram_rd_en[b]   = 1'b1;
        ram_rd_addr[b] = i_out_rd.addr;
      end else begin
        ram_rd_en[b]   = old_read && info_bank == 1'(b);
        ram_rd_addr[b] = {row_r, info_group};
      end
      ram_wr_en[b] = write_r[LANE_DEPTH].valid && write_r[LANE_DEPTH].bank == 1'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (old_read) begin
      pv_rd_bank_r <= info_bank;
    end
    if (i_out_rd.valid) begin
      out_rd_bank_r <= i_out_rd.bank;
    end
  end

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    for (genvar lane = 0; lane < PV_LANES; lane++) begin : g_ram
      mxu_ram_1r1w #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(FP32_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (ram_rd_en[b]),
          .i_rd_addr(RAM_ADDR_W'(ram_rd_addr[b])),
          .o_rd_data(ram_rd_data[b][lane]),
          .i_wr_en  (ram_wr_en[b]),
          .i_wr_addr(RAM_ADDR_W'(write_r[LANE_DEPTH].addr)),
          .i_wr_data(lane_result[lane])
      );
    end
  end

  assign o_out_rd_data = ram_rd_data[out_rd_bank_r];

  // LANES
  // Lane i takes element 16 e + i: byte i mod 4 of slice i / 4 of every token.
  for (genvar lane = 0; lane < PV_LANES; lane++) begin : g_lane
    logic [BLOCK_TOKENS-1:0][7:0] lane_v;

    always_comb begin
      for (int j = 0; j < BLOCK_TOKENS; j++) begin
        lane_v[j] = lane_v_r[lane/SLICE_BYTES][j][8*(lane%SLICE_BYTES)+:8];
      end
    end

    mxu_att_pv_lane u_lane (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_scan_en(i_scan_en),
        .i_gate_en(i_gate_en),
        .i_flush  (i_flush),
        .i_valid  (lane_valid_r),
        .i_e5m2   (lane_e5m2_r),
        .i_first  (lane_first_r),
        .i_mask   (lane_mask_r),
        .i_p      (lane_p_r),
        .i_v      (lane_v),
        .i_rescale(lane_rescale_r),
        .i_o_old  (ram_rd_data[pv_rd_bank_r][lane]),
        .o_valid  (lane_out_valid[lane]),
        .o_result (lane_result[lane]),
        .o_bad    (lane_bad[lane])
    );
  end

  // V ELEMENT FLAGS
  // Cleared when a bank's first block starts, so they hold one command each.
  logic [N_BANKS-1:0][D_MAX-1:0] elem_nan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      elem_nan_r <= '0;
    end else begin
      for (int b = 0; b < N_BANKS; b++) begin
        if (consume && fill_info_r.blk.first && fill_info_r.group == '0
            && fill_info_r.blk.bank == 1'(b)) begin
          elem_nan_r[b] <= '0;
        end
        if (ram_wr_en[b]) begin
          elem_nan_r[b][PV_LANES*write_r[LANE_DEPTH].addr[GROUP_W-1:0]+:PV_LANES] <=
              elem_nan_r[b][PV_LANES*write_r[LANE_DEPTH].addr[GROUP_W-1:0]+:PV_LANES] | lane_bad;
        end
      end
    end
  end

  assign o_elem_nan = elem_nan_r;
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      o_v_invalid[b] = |elem_nan_r[b];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_same_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      consume && fill_info_r.group == '0 |-> i_pblk.blk == fill_info_r.blk);

  a_head_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      fetch_read |-> i_v_head.valid);

  a_read_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_rd.valid && old_read |-> i_out_rd.bank != info_bank);

  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      lane_out_valid == {PV_LANES{write_r[LANE_DEPTH].valid}});

  a_weights_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) issue |-> i_pblk_valid);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_v_release |=> !o_v_release);

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_obank_done.valid |-> done_pending_r[o_obank_done.bank]);
`endif

endmodule
