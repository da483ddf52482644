Attention engine specification
==============================

The attention engine computes decode attention over a paged key-value cache. One command computes,
for one KV head, softmax(Q K^T) V for up to 8 query rows against a range of tokens of one sequence,
and streams the K and V rows from memory at the full rate of its LSU port. The engine is a block
of its own beside the MXU (``mxu_att_top``, file list ``rtl/mxu_att.f``), with its own command
port, register port and LSU port, so it can be placed without the MXU. One clock (400 MHz target)
and one synchronous active-low reset cover it. No cycle count depends on the values of Q, K, V or
the block table, only on the descriptor's fields and the memory's latencies.

The ports, descriptor, arithmetic, memory order, faults, abort, reset and registers are given in
the Attention engine interface document. This note covers the inside of the block.

Block diagram
-------------

::

   command port --> mxu_att_cmd (4-entry queue, 2 banks, descriptor fetch and check, abort, reports)
                       | checked command, bank
                       v
                    mxu_att_walk (Q rows, block-table rows, K and V row addresses, masks, slots)
                       | read requests                      ^ block-table rows
                       v                                    |
   LSU port <-----> mxu_att_mem (priority, 32 tags, routing, fault records, drop after reset)
                       | Q rows       | K and V rows                        ^ O rows
                       v              v                                     |
                    mxu_att_qk <-- mxu_att_kvb (K and V, 6 half-slots each) --> mxu_att_pv
                    (Q banks, 8x16 score cells, round, scale)                   (16 lanes, O RAM)
                       | t, 4 a cycle                                          | O, elem NaN
                       v                                                       v
                    mxu_att_smx (max, m, exp2, p, l) -- p blocks -------->   mxu_att_out
                                        \--- l, row NaN ------------------>  (1/l, O x r, format)
   register port <--> mxu_att_csr (ID, capabilities, control, status, counters)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - mxu_att_cmd
     - 4-entry command queue, two command banks, descriptor read and check, in-order launch to the
       walker, in-order done reports, the fence condition, abort
   * - mxu_att_walk
     - per command: Q row reads, block-table rows ahead of use, K and V row addresses block by
       block with K one block ahead of V (the row address pipeline and the closes in
       ``mxu_att_walk_rows``), token masks, half-slot reservation, the stop after a faulted read
   * - mxu_att_mem
     - priority among the request streams, 32 tags, response routing by tag, per-bank busy and
       read-stop state, the oldest fault of each bank, the drop after reset
   * - mxu_att_kvb
     - K and V buffers of 6 half-slots each in 16 skewed 32-bit RAM banks, half-slot bookkeeping,
       the oldest complete block of each buffer for its consumer
   * - mxu_att_qk
     - two Q banks, the 8x16 score cells (``mxu_att_qk_cell``), four round-and-scale lanes
   * - mxu_att_smx
     - block maximum, running maximum, the exp2 table (``mxu_att_exp2``), weights, row sums,
       range rule, double-buffered weight blocks
   * - mxu_att_pv
     - 16 PV lanes (``mxu_att_pv_lane``), the O accumulators in two banks of RAM, the V NaN flags
   * - mxu_att_out
     - reciprocals of the row sums by digit recurrence, the output multiply and rounding, the O
       row writes, the command's flags
   * - mxu_att_csr
     - the registers of the Attention engine interface document

Shared types (descriptor, context, requests, blocks, report, codes and the register map) live in
``rtl/mxu_att_pkg.sv``, and the LSU types come from the MXU's ``mxu_pkg``. The engine reuses the
MXU's RAM wrapper ``mxu_ram_1r1w`` and clock gate ``mxu_clkgate`` by instantiation. The MXU's FP8
decode is a function inside mxu_unpk and its placement (mxu_fpal) and round-once lane
(mxu_res_lane) take one format for both operands and a C operand that cannot carry O_old's
rescale, so the engine has its own score cell, PV lane and rounding.

Commands and banks
------------------

A command taken from the port waits in the queue until one of two banks is free. Its descriptor is
then read into that bank and checked. A command that passes is launched to the walker in command
order, and the bank holds its context until it reports. A command that fails the check, or whose
descriptor read faults, reports from its bank in order and frees it. The bank of a command is
therefore free only once the command has reported, and a command never meets the previous command
of its bank in any unit. qk, smx, pv and out keep their per-command state per bank and start it
afresh on the bank's first block.

Reports are made in command order. A launched command reports in the first cycle in which out has
finished its O rows (or found that none are to be written) and mem holds nothing outstanding for
the bank.

Dataflow
--------

A block is 16 tokens. At D = 128 its K rows are 32 port rows and its V rows 32 more, 64 port
cycles in all, and at D = 64 half of that. Every compute stage keeps this pace at G = 8:

- QK. The 128 score cells (row g x token j) each add two FP8 products a cycle, so a block takes
  64 cycles at D = 128 and 32 at D = 64. The cells read a 4-byte slice of all 16 tokens from
  mxu_att_kvb every second cycle. At the end of a block the sums move into drain registers, and
  the next block starts at once.
- Drain. Scores leave four a cycle in row order (row 0 tokens 0 to 3 first), 32 beats a block,
  and are rounded to FP32 (s), multiplied by ``score_scale`` and rounded again (t).
- Weights. mxu_att_smx takes the 32 beats of a block in 32 cycles, finds each row's block
  maximum, updates m, and makes four weights a cycle. All 128 weights and 8 rescale amounts of a
  block are complete before pv starts the block.
- PV. Lane i computes element d = 16e + i of row g. A block runs group e outer and row g inner,
  16 outputs a cycle, 8 x D/16 cycles a block. Each lane adds 16 products p x v and the rescaled
  O_old exactly and rounds once.
- Output. After the last block, out forms the reciprocals of the eight row sums, multiplies each
  O element by its row's reciprocal, rounds to the output format and writes the O rows.

Buffers
-------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Size
     - Organization
   * - K, V
     - 6 KiB each
     - 6 half-slots of 16 tokens x 64 bytes, in 16 banks of 32-bit RAM; a D = 64 block takes one
       half-slot, a D = 128 block two consecutive ones (mod 6)
   * - Q
     - 2 x 1 KiB
     - one bank per command bank, 8 rows x 128 bytes, in flops
   * - weights
     - 3 x 128 x 17 bits
     - weight blocks in smx; with two, smx fills the next block in 43 cycles while pv spends
       32 on the current one at D = 64, which leaves pv idle
   * - O accumulators
     - 2 x 4 KiB
     - one bank per command bank, 16 lane RAMs of 32-bit words, word 8g + e of lane i holds
       element 16e + i of row g

Slice k of the port row of token j in half-slot h sits in bank (j + k) mod 16 at word 16h + k, so
a row write touches each bank once and a slice read of the 16 tokens does too.

Half-slots are reserved by the walker in ring order before any row of their block is requested,
so every response has a place to go. A half-slot frees when its consumer (qk for K, pv for V)
releases the block. Each half-slot counts its arrivals against the number of rows the walker
requested for its block, which the walker gives once the block's last request is out. A block is
complete when its count is closed and reached.

Memory side
-----------

Priority and tags
~~~~~~~~~~~~~~~~~

mxu_att_mem sends at most one request a cycle. It picks, in order, an O write, the descriptor
read, a Q row, a block-table row and a K or V row, and gives the request the lowest free tag. The
first four streams have a bounded number of requests per command (64 O rows, one descriptor, at
most 16 Q rows, one block-table row per 16 pages), so K and V wait at most that many cycles per
command and no stream starves. The tag table keeps the stream, bank and destination of each
request, and responses are routed by tag.

Faults and stop
~~~~~~~~~~~~~~~

Each bank has a read-stop bit and a fault record. A faulted read sets the bank's read-stop bit in
the cycle of its response. The walker then requests nothing more for the command. It closes every
open block with the count it requested, gives every block that has a K half-slot its V half-slot,
and, if the command's last block was not yet reserved, reserves a stub block with no valid token
and no rows as the command's last, so that the compute units finish the command's blocks in
order. out writes nothing for a stopped bank. The fault record keeps the oldest faulted request of
the bank by request order. mem decides it exactly with an age matrix over the outstanding tags and,
beside each record, the set of outstanding tags older than the recorded request, because the
recorded request has usually answered by the time a later response faults (memory-protocol model,
AR-08 of the design review). mem grants no read of a stopped bank, and the walker withdraws a row
it offers for one, so a command sends at most the two requests already in mem's output stage
after its faulted response.

Block-table reads
~~~~~~~~~~~~~~~~~

The walker reads the aligned 64-byte rows that hold the entries of the pages of tokens in
[start, end), in increasing address order, ahead of the blocks that use them.

Arithmetic widths
-----------------

The definitions are those of the Attention engine interface document (Arithmetic). These are the
widths that make them exact.

- Score. A product of two FP8 values is a multiple of 2^-32 of at most 57344^2 (about 2^31.6) in
  magnitude, and 128 of them sum to less than 2^39, so the cell accumulates in a 72-bit two's
  complement window with its LSB at 2^-32, in carry-save form. s is the window rounded once to
  FP32.
- Scale. t is the exact product of s and ``score_scale`` (two 24-bit significands) rounded once,
  with the round-up of s folded in as one more multiple of the scale.
- Weight. p is a 17-bit unsigned integer in units of 2^-16, at most 65536. A block's 16 weights
  sum to at most 2^20 units.
- PV products. p x v is a multiple of 2^-32 (p's unit 2^-16 times the smallest E5M2 subnormal
  2^-16) and below 2^16 in magnitude, because p is at most 1 and |v| at most 57344, so the 16
  products of a block sum to less than 2^20. The lane's window is 54 bits, signed, with its LSB
  at 2^-32, which holds any 17-bit p. O_old decides the result alone (the window sum cannot reach
  half its unit) once its LSB is at 2^23 or above. A window sum of zero gives O_old x 2^-rescale
  rounded once, so a nonzero O_old that rounds to zero keeps its sign, and an O_old of zero
  gives +0.
- Rescale. m - m_old is at most 2^16, carried as a 16-bit amount. O_old x 2^-(m - m_old) is placed
  against the window, and its bits below the window's guard position fold into a sticky bit.
- Reciprocal. r is formed from the 24-bit significands of ``out_scale`` and l by a restoring
  digit recurrence that forms two quotient bits a cycle, with the quotient bits for the guard and round of
  a correctly rounded FP32 result and the remainder as sticky, subnormal results included. Eight
  dividers, one per row, run side by side.
- Running maximum. A ceiling is clamped to [-32767, 32768] and RNE(t, 2^-10) to +-2^25 in units of
  2^-10, so a range row stays bounded and rescale never exceeds 65,535. A block with no unmasked
  token (the stub block of a stopped command) leaves m and l unchanged and gives every p = 0.

Exp2 table
~~~~~~~~~~

T[r] = RNE(65536 x 2^(-r/1024)) for r = 0 to 1023 is the only generated RTL of the engine.
``rtl/gen_att_exp2.py`` writes ``rtl/mxu_att_exp2.sv`` and decides every rounding with integer
arithmetic, so no float error can move an entry.

Clock gating
------------

The score cells and the PV lanes keep their accumulators and operand registers on clocks gated by
``mxu_clkgate``. With GATE_EN low the gates are always open. With GATE_EN high a gate closes while
its unit holds no block. The scan enable drives every gate's test enable. Control state is never
on a gated clock, so gating changes neither a result nor a cycle count.

Pipelines
---------

The figures are cycles of ``i_clk`` and come from the unit benches and, for the whole engine,
from the one-block test (``latency_one_block``) with a fixed 4-cycle LSU.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pipeline
   * - mxu_att_cmd
     - a command leaves the queue for a free bank and pulses the bank clear, its descriptor request
       follows in the next cycle, and the launch to the walker follows one cycle after a passing
       response; a report is decided in the first cycle its condition holds and shows in the next
   * - mxu_att_walk
     - 4 cycles of set-up per command after the launch, hidden behind the block-table read; a
       block's first row request at least 2 cycles after its reservation, its close in the cycle
       after the grant of its last row, at most one K or V row a cycle; two block-table rows are
       held ahead of use
   * - mxu_att_mem
     - a grant takes the request into an output register, with a skid register behind it so that
       the grant depends on registered state only; a response is registered before the tag table
       read and again after it, so a unit sees it two cycles after the port; a read stop rises
       two cycles after the faulted response, and a tag is sent again at the earliest three
       cycles after its response
   * - mxu_att_kvb
     - a slice read returns its data in the next cycle; a block's head is valid in the cycle after
       its last arrival or its close, and its half-slots free in the cycle after the release
   * - mxu_att_qk
     - K slice register, decode, product and accumulate; the first beat of a block leaves 8 cycles
       after its last accumulate step, and each beat takes 6 stages to t
   * - mxu_att_smx
     - the weights of a block are complete 11 cycles after its last beat, and the final row sums
       16 cycles after the last beat of a command
   * - mxu_att_pv
     - a lane has 7 stages, so the O word of a step is written 8 cycles after the step; the next
       block reads that word at the earliest 32 cycles after it was read
   * - mxu_att_out
     - the reciprocals are ready 17 cycles after the final row sums; the first write request
       leaves 6 cycles after the last O word is in RAM, then one port row a cycle for FP32 or one
       every two cycles for BF16 (two RAM reads a row)

One block
~~~~~~~~~

A one-block command at G = 8, D = 128 with a 4-cycle LSU, cycles after the command was taken:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - descriptor request taken
     - 2
   * - descriptor response, launch
     - 9, 10
   * - first Q row request, first block-table row request
     - 13, 29
   * - first K row request
     - 41
   * - K block complete, V block complete
     - 80, 112
   * - first score beat
     - 155
   * - weights complete
     - 197
   * - last O word in the accumulator RAM
     - 268
   * - first and last O write request taken
     - 274, 338
   * - done report
     - 345

The Q rows go out ahead of the block-table row because mem gives Q the higher priority, and the
first K row waits for the block-table response. The 345 cycles are within the 400 of the target,
and at D = 64 the same command takes 225.
