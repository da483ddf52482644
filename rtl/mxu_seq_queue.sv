// In-order micro-op queue of the sequencer, read at its head.
module mxu_seq_queue
  import mxu_pkg::*;
#(
    parameter int DEPTH = QUEUE_DEPTH,  // a power of two, so the pointers wrap
    localparam int PTR_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  uop_t               i_push_uop,
    input  logic               i_pop,
    input  logic               i_flush,
    output uop_t               o_head,
    output logic               o_head_valid,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  uop_t               entry_r       [DEPTH];
  logic [  PTR_W-1:0] read_ptr_r;
  logic [  PTR_W-1:0] write_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [  PTR_W-1:0] read_ptr_nxt;
  logic [  PTR_W-1:0] write_ptr_nxt;
  logic [COUNT_W-1:0] count_nxt;

  // POINTERS
  // A flush leaves the head where it is and drops everything behind it.
  always_comb begin
    read_ptr_nxt  = read_ptr_r + PTR_W'(i_pop);
    write_ptr_nxt = write_ptr_r + PTR_W'(i_push);
    count_nxt     = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    if (i_flush) begin
      write_ptr_nxt = read_ptr_nxt;
      count_nxt     = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r  <= '0;
      write_ptr_r <= '0;
      count_r     <= '0;
    end else begin
      read_ptr_r  <= read_ptr_nxt;
      write_ptr_r <= write_ptr_nxt;
      count_r     <= count_nxt;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_ptr_r] <= i_push_uop;
    end
  end

  assign o_head       = entry_r[read_ptr_r];
  assign o_head_valid = count_r != '0;
  assign o_full       = count_r == COUNT_W'(DEPTH);
  assign o_count      = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_flush_stands_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_push && !i_pop);

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> count_r == '0);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_count_matches_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_full |-> write_ptr_r == read_ptr_r + PTR_W'(count_r));

  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid |-> !$isunknown(o_head.op));

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_ptr_r == read_ptr_r + PTR_W'(count_r));

  // Watched entry
  // The first op pushed while no entry is watched is followed to its pop.
  logic             watch_valid_r;
  logic [PTR_W-1:0] watch_slot_r;
  uop_t             watch_uop_r;
  logic [PTR_W-1:0] watch_position;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_valid_r <= 1'b0;
      watch_slot_r  <= '0;
      watch_uop_r   <= '0;
    end else if (!watch_valid_r) begin
      watch_valid_r <= i_push;
      watch_slot_r  <= write_ptr_r;
      watch_uop_r   <= i_push_uop;
    end else if (i_flush || (i_pop && (read_ptr_r == watch_slot_r))) begin
      watch_valid_r <= 1'b0;
    end
  end

  assign watch_position = watch_slot_r - read_ptr_r;

  a_watched_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_valid_r |-> COUNT_W'(watch_position) < count_r);

  a_watched_entry_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_valid_r && (read_ptr_r == watch_slot_r) |-> o_head == watch_uop_r);
`endif

endmodule
