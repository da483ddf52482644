// Output: reciprocals of the row sums, normalization, formatting and O row writes.
module mxu_att_out
  import mxu_att_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input att_ctx_t [N_BANKS-1:0] i_ctx,

    // ROW STATE
    input att_bank_evt_t               i_lfin,
    input att_rows_t     [N_BANKS-1:0] i_rows,

    // O BANKS
    input  att_bank_evt_t                            i_obank_done,
    output logic          [ N_BANKS-1:0]             o_obank_busy,
    output att_o_rd_t                                o_out_rd,
    input  logic          [PV_LANES-1:0][FP32_W-1:0] i_out_rd_data,
    input  logic          [ N_BANKS-1:0][ D_MAX-1:0] i_elem_nan,
    input  logic          [ N_BANKS-1:0]             i_v_invalid,

    // WRITES
    input  logic          [N_BANKS-1:0] i_read_stop,
    input  logic                        i_stop_all,
    output att_wr_req_t                 o_o_req,
    input  logic                        i_o_gnt,
    output att_out_done_t               o_out_done
);

  localparam int GROUPS_MAX = D_MAX / PV_LANES;
  localparam int GROUP_W = $clog2(GROUPS_MAX);
  localparam int ROW_BYTES = mxu_pkg::ROW_BYTES;
  localparam int WRITE_W = 7;  // port rows of one command, 0..64
  localparam int BF16_W = 16;
  localparam int HALF_W = PV_LANES * BF16_W;

  // RECIPROCALS
  // The eight rows divide side by side, all started together.
  logic                                       div_bank_r;
  logic [  G_MAX-1:0]                         div_valid;
  logic [  G_MAX-1:0][FP32_W-1:0]             div_quotient;
  logic [N_BANKS-1:0][ G_MAX-1:0][FP32_W-1:0] recip_r;
  logic [N_BANKS-1:0]                         recip_ready_r;

  for (genvar row = 0; row < G_MAX; row++) begin : g_div
    mxu_att_div u_div (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (i_flush),
        .i_start   (i_lfin.valid),
        .i_num     (i_ctx[i_lfin.bank].out_scale),
        .i_den     (i_rows[i_lfin.bank].l[row]),
        .o_valid   (div_valid[row]),
        .o_quotient(div_quotient[row])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_lfin.valid) begin
      div_bank_r <= i_lfin.bank;
    end
    if (div_valid[0]) begin
      recip_r[div_bank_r] <= div_quotient;
    end
  end

  // JOBS
  // A bank's rows wait in pending until the reader is free and its reciprocals are done.
  logic           [N_BANKS-1:0] pending_r;
  logic                         oldest_r;
  logic                         job_r;
  logic                         job_bank_r;
  logic           [    G_W-1:0] job_rows_r;
  logic                         job_d128_r;
  logic                         job_bf16_r;
  mxu_pkg::addr_t               job_addr_r;
  logic                         cand_valid;
  logic                         cand_bank;
  logic                         cand_ready;
  logic                         job_start;
  logic                         job_end;

  always_comb begin
    if (pending_r[oldest_r]) begin
      cand_valid = 1'b1;
      cand_bank  = oldest_r;
    end else if (pending_r[!oldest_r]) begin
      cand_valid = 1'b1;
      cand_bank  = !oldest_r;
    end else begin
      cand_valid = i_obank_done.valid;
      cand_bank  = i_obank_done.bank;
    end
  end

  assign cand_ready = recip_ready_r[cand_bank] || i_read_stop[cand_bank];
  assign job_start  = cand_valid && cand_ready && !job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pending_r <= '0;
      oldest_r  <= 1'b0;
      job_r     <= 1'b0;
    end else begin
      for (int b = 0; b < N_BANKS; b++) begin
        if (job_start && cand_bank == 1'(b)) begin
          pending_r[b] <= 1'b0;
        end else if (i_obank_done.valid && i_obank_done.bank == 1'(b)) begin
          pending_r[b] <= 1'b1;
        end
      end
      if (i_obank_done.valid && !pending_r[!i_obank_done.bank]) begin
        oldest_r <= i_obank_done.bank;
      end
      if (job_start) begin
        job_r <= 1'b1;
      end else if (job_end) begin
        job_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_start) begin
      job_bank_r <= cand_bank;
      job_rows_r <= i_ctx[cand_bank].g;
      job_d128_r <= i_ctx[cand_bank].d128;
      job_bf16_r <= i_ctx[cand_bank].out_bf16;
      job_addr_r <= i_ctx[cand_bank].o_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      recip_ready_r <= '0;
    end else begin
      for (int b = 0; b < N_BANKS; b++) begin
        if (div_valid[0] && div_bank_r == 1'(b)) begin
          recip_ready_r[b] <= 1'b1;
        end else if (job_end && job_bank_r == 1'(b)) begin
          recip_ready_r[b] <= 1'b0;
        end
      end
    end
  end

  // READS
  // Rows g < G, element groups in order, stalled with the rest of the pipeline.
  logic                 stall;
  logic                 advance;
  logic                 reading_r;
  logic [ROW_SEL_W-1:0] rd_row_r;
  logic [  GROUP_W-1:0] rd_group_r;
  logic                 rd_issue;
  logic                 rd_last;

  // A job with nothing to read still shows its bank busy for one cycle
  logic                 fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= job_start;
    end
  end

  assign advance = !stall;
  assign rd_issue = reading_r && advance;
  assign rd_last = rd_group_r == (job_d128_r ? GROUP_W'(GROUPS_MAX - 1) : GROUP_W'(GROUPS_MAX / 2 - 1))
      && G_W'(rd_row_r) == job_rows_r - G_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reading_r  <= 1'b0;
      rd_row_r   <= '0;
      rd_group_r <= '0;
    end else if (job_start) begin
      reading_r  <= !i_read_stop[cand_bank];
      rd_row_r   <= '0;
      rd_group_r <= '0;
    end else if (rd_issue) begin
      if (rd_last) begin
        reading_r <= 1'b0;
      end
      if (rd_group_r == (job_d128_r ? GROUP_W'(GROUPS_MAX - 1) : GROUP_W'(GROUPS_MAX / 2 - 1))) begin
        rd_group_r <= '0;
        rd_row_r   <= rd_row_r + ROW_SEL_W'(1);
      end else begin
        rd_group_r <= rd_group_r + GROUP_W'(1);
      end
    end
  end

  assign o_out_rd.valid = rd_issue;
  assign o_out_rd.bank  = job_bank_r;
  assign o_out_rd.addr  = {rd_row_r, rd_group_r};

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      o_obank_busy[b] = pending_r[b] || (job_r && job_bank_r == 1'(b) && (reading_r || fresh_r));
    end
  end

  // PIPELINE
  // Stage 0 is the RAM read, stages 1 to 3 are in the lanes, stage 4 is the request.
  typedef struct packed {
    logic valid;
    logic high;   // second half of a BF16 port row
    logic last;
  } beat_t;

  localparam int LANE_STAGES = 3;

  beat_t [LANE_STAGES:0]             beat_r;
  fp32_t                             rd_recip_r;
  logic  [ PV_LANES-1:0]             rd_nan_r;
  logic  [ PV_LANES-1:0][FP32_W-1:0] lane_result;
  logic  [ PV_LANES-1:0]             lane_overflow;
  beat_t                             beat_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r <= '0;
    end else if (advance) begin
      beat_r[0].valid <= rd_issue;
      beat_r[0].high <= rd_group_r[0];
      beat_r[0].last <= rd_last;
      beat_r[LANE_STAGES:1] <= beat_r[LANE_STAGES-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_recip_r <= recip_r[job_bank_r][rd_row_r];
      for (int i = 0; i < PV_LANES; i++) begin
        rd_nan_r[i] <= i_rows[job_bank_r].row_nan[rd_row_r]
            || i_elem_nan[job_bank_r][PV_LANES*rd_group_r+i];
      end
    end
  end

  for (genvar lane = 0; lane < PV_LANES; lane++) begin : g_lane
    mxu_att_out_lane u_lane (
        .i_clk     (i_clk),
        .i_en      (advance),
        .i_o       (i_out_rd_data[lane]),
        .i_r       (rd_recip_r),
        .i_nan     (rd_nan_r[lane]),
        .i_bf16    (job_bf16_r),
        .o_result  (lane_result[lane]),
        .o_overflow(lane_overflow[lane])
    );
  end

  assign beat_out = beat_r[LANE_STAGES];

  // WRITE REQUESTS
  // A BF16 port row takes two reads, the first held in half_r.
  att_wr_req_t                            req_r;
  logic                                   req_last_r;
  logic        [  HALF_W-1:0]             half_r;
  logic        [ WRITE_W-1:0]             write_count_r;
  logic                                   req_load;
  logic        [PV_LANES-1:0][BF16_W-1:0] lane_bf16;
  logic                                   overflow_r;
  logic                                   done_r;
  flags_t                                 done_flags_r;

  always_comb begin
    for (int i = 0; i < PV_LANES; i++) begin
      lane_bf16[i] = lane_result[i][BF16_W-1:0];
    end
  end

  assign stall = (req_r.valid && !i_o_gnt) || i_stop_all;
  assign req_load = advance && beat_out.valid && (!job_bf16_r || beat_out.high);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      req_r.valid   <= 1'b0;
      req_last_r    <= 1'b0;
      write_count_r <= '0;
      overflow_r    <= 1'b0;
    end else begin
      if (req_load) begin
        req_r.valid   <= 1'b1;
        req_last_r    <= beat_out.last;
        write_count_r <= write_count_r + WRITE_W'(1);
      end else if (i_o_gnt) begin
        req_r.valid <= 1'b0;
      end
      if (job_start) begin
        write_count_r <= '0;
        overflow_r    <= 1'b0;
      end else if (advance && beat_out.valid) begin
        overflow_r <= overflow_r || |lane_overflow;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && beat_out.valid && job_bf16_r && !beat_out.high) begin
      half_r <= lane_bf16;
    end
    if (req_load) begin
      req_r.addr <= job_addr_r + mxu_pkg::addr_t'({write_count_r, $clog2(ROW_BYTES)'(0)});
      req_r.bank <= job_bank_r;
      req_r.data <= job_bf16_r ? {lane_bf16, half_r} : lane_result;
    end
  end

  assign o_o_req = req_r;

  // DONE
  // After the last grant, or at once when a faulted command writes nothing.
  assign job_end = done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_r <= 1'b0;
    end else begin
      done_r <= (req_r.valid && i_o_gnt && req_last_r) || (job_start && i_read_stop[cand_bank]);
    end
  end

  always_comb begin
    done_flags_r = '0;
    done_flags_r[FLAG_INVALID] = i_rows[job_bank_r].invalid || i_v_invalid[job_bank_r];
    done_flags_r[FLAG_RANGE] = i_rows[job_bank_r].range;
    done_flags_r[FLAG_OVERFLOW] = overflow_r;
  end

  assign o_out_done.valid = done_r;
  assign o_out_done.bank  = job_bank_r;
  assign o_out_done.flags = done_flags_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lfin_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_lfin.valid |-> !g_div[0].u_div.state_r[0] && !g_div[0].u_div.state_r[1]);

  a_div_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      div_valid == '0 || div_valid == '1);

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      req_r.valid && !i_o_gnt |=> req_r.valid && $stable(
      req_r
  ));

  a_gnt_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_o_gnt |-> req_r.valid);

  a_done_known_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_obank_done.valid |-> !pending_r[i_obank_done.bank]
      && !(job_r && job_bank_r == i_obank_done.bank));

  a_rows_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      job_start |-> i_ctx[cand_bank].g >= G_W'(1) && i_ctx[cand_bank].g <= G_W'(G_MAX));
`endif

endmodule
