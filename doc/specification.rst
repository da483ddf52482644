Abiul-MXU specification
=======================

The MXU is an output-stationary 16x16 dot-product array for a server CPU core. It computes
C += A x B^T on eight 1 KiB input tiles and four 16x16 accumulator tiles. Every tile
operation takes 16 cycles whatever its data. Committed micro-ops from the core enter an
in-order queue, and a scoreboard issues each one into fixed slots. Memory traffic goes through
a tagged, out-of-order port to the core's load-store unit (LSU). One clock (400 MHz target) and
one synchronous active-low reset cover the whole block.

The ports, micro-op encoding, arithmetic, reports and registers are given in the Abiul-MXU interface
document. This note covers the inside of the block.

Block diagram
-------------

::

   core port <--> mxu_seq (queue, scoreboard, slot table, flush, fault freeze, trap)
                    |  array slots          | memory ops          | CSR ops
                    v                       v                     v
   LSU port <---> mxu_ldst (address generation, 32 tags, contexts, faults, store buffer) <-> mxu_csr
                   | load rows      ^ store columns     ^ C rows (store), C load rows
                   v                |                   |
                mxu_trf (8 input tiles, 16 skewed banks) +--> mxu_res (2 halves: C rows, CPA, FP32 round)
                   | A and B K-slices (2 x 16 x 4 B)             ^ 8 x 16 drain buses, two beats
                   v                                             |
                mxu_unpk (decode, Booth encoding) ------------> mxu_arr (operand registers, 16x16 PEs with mxu_fpal)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - mxu_seq
     - 8-entry queue, per-tile scoreboard, slot reservation, chain tracking, in-order issue,
       flush, fault freeze and trap
   * - mxu_trf
     - 8 input tiles in 16 skewed banks, a 32-bit K-slice read of every row of two tiles per
       cycle (A and B ports) and one 512-bit row write per cycle
   * - mxu_ldst
     - row address generation, tag table, four memory-op contexts, fault capture, completion
       reports, store buffer and drain
   * - mxu_unpk
     - per A row and B row, with no register: format decode, FP8 class and exponent split,
       fine pre-shift, Booth encoding of B, and the broadcast of each decoded row to its operand
       register in mxu_arr
   * - mxu_arr
     - the op register for mxu_res, one copy of the step controls and of the CFG gating enable
       per row of PEs, one operand register per A row and per B column, 16x16 PEs, each with the
       Booth partial products of every K pair of a step in one carry-save tree with its
       accumulator, and the drain register and bus of every row pair and column
   * - mxu_fpal
     - one per PE: lane placement into the exact FP window, exponent maximum, special-value
       sticky bits
   * - mxu_res
     - two halves of result lanes, each with the C rows that its lanes write: the single
       carry-propagate add with C, FP32 normalize and round, flags
   * - mxu_csr
     - CFG, FFLAGS, RESTART, FAULT_INFO, STATUS and ID

Shared types live in ``mxu_pkg``. The operand encoding between mxu_unpk and mxu_arr lives in
``mxu_dp_pkg``, and the release number of the ID register in ``mxu_version_pkg``, which only
mxu_csr reads, so that a new release changes the layout inputs of no other unit. RAMs and clock gates sit behind the wrappers ``mxu_ram_1r1w`` and
``mxu_clkgate``.

Array pipeline and slots
------------------------

Cycle t is the issue cycle of an array op, in which the tile file sees the op's first read. The
sequencer decides in t-1, so ``arr_ctl`` reaches the tile file from a register. The only cycle of
the table that crosses units without a register is t+1, from the RAM read in mxu_trf through the decode in
mxu_unpk to the operand registers in mxu_arr. Every format uses the same slots.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t .. t+15
     - mxu_seq drives ``arr_ctl`` with step s = 0..15, and mxu_trf presents the bank addresses
   * - t+1 .. t+16
     - mxu_trf returns K-slice s of the 16 A rows and 16 B rows with ``arr_ctl`` delayed one
       cycle, mxu_unpk decodes it, and the operand registers and step controls in mxu_arr load
       at the end of the cycle
   * - t+2 .. t+17
     - mxu_arr performs step s from its operand registers, and the accumulators load at the end
       of the cycle
   * - t+18
     - beat 0. mxu_seq drives ``drain``. The even row 2p of every row pair p leaves on the pair's
       drain bus straight from its accumulator, and the odd row 2p+1 is copied into the pair's
       drain register. mxu_res reads C row 2p
   * - t+19
     - beat 1. The odd rows leave from the drain registers, and mxu_res reads C row 2p+1
   * - t+18 .. t+20
     - even rows: C placement and the single carry-propagate add, FP normalize and round,
       write-back at the end of t+20
   * - t+19 .. t+21
     - odd rows through the same lanes, write-back at the end of t+21
   * - t+22
     - every row of C and the flags are visible to a STORE, READC or CSRR

The next array op can issue at t+16, so its step 0 runs in t+18, the cycle of beat 0, and its
accumulators load at the end of t+18. The even row can leave straight from its accumulator in
t+18, and only the odd row needs a copy, which is taken in t+18 and sent in t+19. Issue to the
last readable C row is 22 cycles in every format, which is the ceiling, so no stage may be added
to this path. A unit that misses timing retimes within its own slots. Cycle t+1 is shared by
mxu_trf, mxu_unpk and the wire into mxu_arr, and a miss there is met by placement or by moving
logic between them, never by another stage.

A STORE of an input tile takes an array slot. It reads the A port in t..t+15 with
``arr_ctl.store`` set, and mxu_ldst takes each returned K-slice as one 32-bit column of the
store buffer. The slices of a STORE go from mxu_trf straight to the store buffer, and the
operand registers of mxu_arr do not load in its slots, which are not array steps.

Unit interface timing
---------------------

A signal "in cycle x" is high during cycle x and is taken at the clock edge that ends it.

- ``arr_ctl`` (mxu_seq to mxu_trf): in t..t+15, one step a cycle. ``chain_start`` and every
  other field stay constant over the op.
- Tile file read (mxu_trf): the RAM read is synchronous. The slices and ``arr_ctl`` come out in
  t+1..t+16 to mxu_unpk and mxu_arr, and the A slices and ``arr_ctl`` also to mxu_ldst for a
  STORE. A row write in cycle x is seen by a read whose ``arr_ctl`` is in x+1 or later. A read
  and a write of the same row in one cycle never happen, because the scoreboard keeps them apart.
- ``arr_ctl`` (mxu_trf to mxu_arr, mxu_arr to mxu_res): mxu_arr registers the op of each array
  step and drives it to mxu_res in t+2..t+17. Outside array steps, STORE slots included, it is
  zero.
- ``a_opnd``, ``b_opnd`` and ``pe_ctl`` (mxu_unpk to mxu_arr): combinational in t+1..t+16, from
  the slices and ``arr_ctl`` of the same cycle. ``pe_ctl`` is a single valid, load and FP value
  for the step. mxu_arr registers all three at the end of the cycle, so the cells see step s in
  t+2..t+17. It keeps ``pe_ctl`` in one register copy per PE row, because a single flop cannot
  drive all 256 cells within the cycle.
- mxu_res takes the format of a drained op from ``arr_ctl`` in its last step (t+17) into one
  register per row pair, for the same reason. The copies hold through both beats.
- Accumulators (mxu_arr): in step 0 of an op with ``chain_start`` the accumulator loads the
  step's products, otherwise it adds them.
- ``drain`` (mxu_seq to mxu_arr): in t+18 of every MMA that is not continued by a chained op.
  Two drains are always at least 16 cycles apart.
- ``drain_next`` (mxu_seq to mxu_res): the same drain one cycle earlier, in t+17. mxu_res loads
  it into a central beat register and into one copy of the lane controls per row pair (valid,
  odd row, C tile), because a single net from mxu_seq cannot reach all 128 lanes and their C
  row multiplexers in the cycle of beat 0.
- ``drain_bus`` (mxu_arr to mxu_res): one bus per row pair p and column, ROWS/2 x COLS in all,
  each a ``pe_out_t`` of 163 bits (76-bit sum, 76-bit carry, 11 bits of FP side data). In t+18
  (beat 0) it carries row 2p from its accumulator, and in t+19 (beat 1) the copy of row 2p+1
  that the drain register took at the end of t+18. In every other cycle it carries row 2p, and
  mxu_res ignores it.
- mxu_res reads C row 2p of the drained tile in t+18 (every write that landed by the end of
  t+17) and C row 2p+1 in t+19. The later read sees the same C, because no write to that tile
  lands between the op's t+18 and its t+21. Even rows are written back by the end of t+20, odd
  rows by the end of t+21, and ``fflags_set`` carries the op's FP flags no later than t+21.
  Each result lane is three stages deep and takes beat 0 and beat 1 of its bus in consecutive
  cycles, so ROWS/2 x COLS lanes (128 at full size) cover the tile.
- ``crow_rd`` (mxu_seq to mxu_res): a row read in cycle x sees every write that landed by the end
  of x-1. ``crow_rd_data`` is registered and comes out in x+1.
- ``czero`` in cycle x clears the tile at the end of x. ``crow_wr`` in cycle x writes the row at
  the end of x. Writes to different C tiles in one cycle are independent. Two writes to one
  tile in one cycle never happen.
- ``mem_cmd`` (mxu_seq to mxu_ldst): in the issue cycle of a LOAD or STORE. ``ctx_free`` and
  ``sb_free`` already count a command that is present in the same cycle, so the sequencer can
  decide from them directly.
- ``trf_wr`` and ``crow_wr`` (mxu_ldst): one load row a cycle at most, in any row order.
- ``mem_cpl`` (mxu_ldst to mxu_seq and the core): one per LOAD or STORE, once every response of
  the op has arrived and, for a LOAD, no earlier than the cycle of its last row write. At most
  one a cycle.
- ``fault_seen`` (mxu_ldst to mxu_seq): high no later than the ``mem_cpl`` of the faulted op.
- ``fault_rec`` (mxu_ldst): the oldest faulted op, in issue order, since the last trap. It is
  cleared by the trap pulse.
- ``csr_cmd`` (mxu_seq to mxu_csr): in the issue cycle. A CSRW takes effect at the end of that
  cycle. CSRR data is registered and comes out in t+1.
- ``gate_en`` (mxu_csr to mxu_arr): the GATE_EN bit of CFG from its register in mxu_csr. mxu_arr
  loads it in every cycle into one copy per PE row, for the same reason as ``pe_ctl``, so a CSRW
  of CFG issued in cycle x reaches the cells in x+2. An op behind the CSRW issues in x+1 at the
  earliest and runs its first step in x+3, so it sees the new value. Gating never changes a
  result, so the cycle in which a change arrives matters for power only.

Drain and result halves
-----------------------

The two rows of each row pair (2p, 2p+1) share one drain bus per column, so ROWS/2 buses run
along every column (8 at full size). The carry-save pair and side data of the odd row load the
pair's drain register at the end of t+18, and a beat flag of the pair, which is reset, switches
the bus multiplexer to the register for t+19.

The drain register and the multiplexer sit in mxu_arr beside the pair, not in mxu_pe. The cell
then stays one macro for all 256 places, and no even-row cell carries an unused register. The
register takes its clock from ``mxu_clkgate`` with ``drain`` as the enable, so it loads only in
beat 0 and holds in every other cycle. It holds data only and is not reset.

mxu_res holds its lanes in two halves (``mxu_res_half``, two instances) at opposite edges of the
array. A half holds the lanes of its row pairs and, for all four C tiles, the C rows that those
pairs write. The halves are split over row pairs. With P = ROWS/2 pairs, pairs 0 .. P/2-1 (rows 0
to 7 at full size) are in one half and the rest in the other. At P = 1, the 2x2 proof build, one
half is empty. Row reads for STORE and READC, ZERO and load row writes reach both halves. The
result stage keeps no register for beat 1, because the drain registers on the array side take
that place.

Arithmetic
----------

Formats are INT8 (K = 64), INT4 (K = 128, element 2n in bits 3:0 of byte n and element 2n+1 in
bits 7:4) and FP8 in E4M3 and E5M2 (K = 64). Row r of A feeds PE row r, and row c of B feeds PE
column c. K-slice s of a row is bytes 4s..4s+3, so step s of an INT8 op covers K = 4s..4s+3 and
step s of an INT4 op covers K = 8s..8s+7.

Integer operands are each signed or unsigned. The products enter the carry-save tree as radix-4
Booth partial products of B, selected against A. The tree adds every product of the step and the
accumulator pair, and no carry-propagate add happens in the array. INT accumulation wraps
modulo 2^32, so the INT result is the low 32 bits of the pair's sum.

A Booth digit of zero isolates its partial-product row. When CFG enables gating, the accumulator
clock of a PE whose step adds nothing, because every product of the step has a zero
operand in A or in B, is gated through ``mxu_clkgate``. The clock is always
enabled in step 0 of a chain, because the accumulator must load rather than hold, and the fpal
side registers are clocked in every FP step, because a zero product can still change a sticky bit.
Results and timing are identical with gating on and off.

The scan enable ``i_scan_en`` drives the test enable of every ``mxu_clkgate`` in the block, which
are the accumulator gate of each PE and the gates of the operand registers and drain registers in
mxu_arr. It runs from the block port to every gate with no register and no copy per row, which is
why the functional constraints set it to 0 by case analysis rather than time it (Port timing in
the Abiul-MXU interface document). While it is high every gated clock runs in every cycle,
whatever its own enable, and while it is low the gates work as described in this note. Its rule
of use is in Scan enable in the interface document. The proofs of the array harness tie it low and
``make gl`` drives it low, so they cover functional operation only.

FP8 datapath
~~~~~~~~~~~~

mxu_unpk splits each FP8 element into its sign, its integer significand m (hidden bit included,
subnormals use exponent 1) and its effective biased exponent e. With e - 1 = 4q + f it forms the
signed 8-bit operand +-(m << f), at most 120 in magnitude, so the INT8 Booth hardware multiplies
both FP8 formats. The value of the operand is (m << f) x 2^(4q - 9) for E4M3 and
(m << f) x 2^(4q - 16) for E5M2.

mxu_fpal adds the q of the row and column to find each lane's coarse offset (0..6 for E4M3,
0..14 for E5M2) and places the lane's carry-save pair 4 x offset bits up in the window. The
window is 76 bits wide with its LSB at 2^-18 for E4M3 and 2^-32 for E5M2. The largest E5M2 sum of
64 products needs 75 bits with its sign, so the window sum is exact.

mxu_fpal also keeps, per output and per op, the largest ea + eb over products with two nonzero
significands, and the sticky bits NaN input, invalid product (infinity times zero), +infinity
product, -infinity product and every product -0.

mxu_res computes RNE(C + S) exactly, where S is the window sum. C stays exact down to 27 bits
below the window LSB (2^-45 for E4M3, 2^-59 for E5M2), and only lower C bits become sticky,
because a nonzero S is at least one window LSB. When S is exactly zero, a finite nonzero C is
returned unchanged. When C dominates, S becomes sticky. Subnormal inputs and outputs are kept.

Special values, flags and the sign of an exact zero follow the Arithmetic section of the Abiul-MXU
interface document.

Accumulator chains
------------------

The PE accumulator starts at zero for each new chain. C never enters the array, and mxu_res adds
it during resolve, so the one carry-propagate add sees C and the carry-save pair together.

- An INT op that issues exactly 16 cycles after an INT op with the same C and the same format
  (INT8 or INT4) continues that op's chain. Its ``chain_start`` is low, and the earlier op gets no
  drain. Signedness may differ between the two.
- Every other MMA drains at its t+18: an FP op, an INT op with no continuing op, and the last op
  of a chain. A chain never outlives the back-to-back run.
- An MMA that drains writes C back by the end of its t+21. Every MMA, chained or not, is complete
  in its t+22.

Issue rules
-----------

The queue issues in order from its head, at most one op a cycle. An op issues only when every
rule below holds, and nothing issues while the fault freeze holds.

- RAW. Every tile that it reads has no load pending, and every fixed-slot write to it lands before
  the op's own read. An MMA reads its C at its t+18.
- WAR. A LOAD into a tile that an older op still reads issues no earlier than the cycle of that
  op's last read of the tile. A STORE keeps its source read-busy until its last response.
- WAW. No older write to the same tile lands after the op's own first write.
- The slots that it needs are free: the tile file ports for t..t+15, the C row read port and the
  result port.
- Memory order. A LOAD waits until no older STORE is incomplete. A STORE waits until no older LOAD
  or STORE is incomplete. MMA, READC and ZERO may pass incomplete memory ops.
- The store buffer holds one tile, so a STORE waits until the previous one has sent its last row.
- CSR ops issue only when every older op is complete.

Back-to-back MMAs on one C, in any mix of formats, issue every 16 cycles, because the C hazard
compares slots. The older op writes C by its t+21, which is before the younger op's t+18.

Targets
-------

Each target is measured by a top-level test.

- An MMA's last C row is readable by a STORE or READC at most 22 cycles after its issue, in every
  format (``latency_22``).
- The array is busy at least 97% of the cycles over a 512-op random mix of dependent and
  independent MMAs on preloaded tiles (``busy_97``).
- Tile loads sustain at least 60 bytes a cycle with an LSU latency uniform from 4 to 30 cycles
  (``load_bw``).

Memory path and faults
----------------------

mxu_ldst keeps up to four memory-op contexts and 32 tags. Row r of an op is at
base + r x stride, modulo 2^64, for r = start_row .. 15. Requests of consecutive loads follow
with no gap, so with 32 tags and an LSU latency of 4 to 30 cycles the port runs at one row a
cycle.

A fault marks its row. When every response of an op has arrived, the op reports memory done with
its lowest faulting row as the restart row. From the first fault response the sequencer stops
issuing (fault freeze). Ops that issued complete. Once no issued memory op is outstanding, the
unit pulses the trap with the oldest faulted op and sets RESTART and FAULT_INFO from it. Only a
flush that arrives after the trap pulse lifts the freeze. An earlier or same-cycle flush empties
the queue but leaves the freeze and the pending trap.

Storage and reset
-----------------

- mxu_trf splits each 512-bit row into 16 chunks of 32 bits. Bank b holds chunk (b - r) mod 16 of
  row r of every input tile, at address (tile, row). A row write and a K-slice read of all rows
  each touch every bank once, through a rotator. Each bank is a 1R1W RAM of 128 x 32 bits, kept
  twice (one copy per read port, both written by loads).
- mxu_res keeps the four C tiles in flops, split by row over its two halves, with the drain and
  zero ports, a row read port and a separate row write port for load data.
- The store buffer in mxu_ldst holds 16 rows of 64 bytes, written by row (C) or by 32-bit column
  (input tiles) and read by row.
- mxu_arr keeps one operand register per A row and per B column. Each takes its clock from
  ``mxu_clkgate``, enabled in array steps only, and holds data only and is not reset.
- Reset clears control state only. Tile contents are undefined after reset.
- The op register of mxu_arr and its copies of the step controls and of the gating enable run
  on the free clock, are reset and load in every cycle. An idle array therefore holds valid low,
  and every copy is known from the first cycle after reset, whatever the operand registers hold.
- A reset in either beat of a drain clears the beat flags and the valid bits of the result lanes,
  so the cut drain sends no further beat and sets no flag after the reset.

Floorplan
---------

The drain sets the wiring of the array. At full size the array is 16 x 16 placed copies of the
mxu_pe abstract, with one result half at each of the two edges that the columns run to. A leaf
(mxu_pe or mxu_res_lane) routes no signal above M4, so the parent has M5 and M7 (vertical) and M6
(horizontal) over the leaves. The drain buses and the B broadcast run along the columns on M5 and
M7, and the A broadcast and the row controls run along the rows on M6. The drain registers, the
bus multiplexers and the repeaters are placed in a channel beside each pair, because the leaf is
a hard macro. One pair and column needs 163 flops and 163 multiplexers, about 69 um² of cells,
which is a channel about 2 um tall at 60% density.

The operand register of each A row and B column is placed at the middle of its line, 8 PE
pitches from either end at full size. The wire from mxu_unpk into the register is timed in t+1
and the wire from the register to the farthest cell in t+2, so the register splits the line
between the two cycles. A line gets more copies only if the layout figures call for them.
Between the entry edge and the register a line carries the operand twice, decoded on its way in
and registered on its way out, and the track count below takes it once.

Tracks
~~~~~~

We count one column at an array edge, where it carries the buses of the four pairs of its half
and the B broadcast, which runs the full height of the column.

- The pitch comes from the mxu_pe layout of the last layout run (Layout in the README, 866.7 um²
  of cells). The flow sizes the leaf core at the 35% utilization of the layout configuration, and
  we assume the default square core and 1 um core margin. At full size we assume a 2 um halo
  around each macro, enough for the drain register channel. The 4x4 layout leaves an 8 um channel
  between neighbours, which is not counted here.
- The stock ASAP7 flow routes M2 to M7 and derates every layer to 75% of its tracks. The pitches
  are those of the platform technology LEF.
- The power stripes of the parent grid (the leaf-parent grid of ``make pnr``) are taken off as
  they stand, over the whole array: pairs of 0.12 um M5 stripes every 5.4 um and pairs of
  0.288 um M6 stripes every 10.8 um, with no M7 stripes. A pair blocks its own span and the 72 nm
  wide-metal spacing on each side, which is 10 M5 tracks or 13 M6 tracks. We take the stripes off
  after the derating, which is the worse order.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Arithmetic
     - Value
   * - PE core
     - 866.7 um² / 0.35, square
     - 49.8 um side
   * - PE pitch (columns and rows)
     - 49.8 um + 2 x 1 um margin + 2 x 2 um halo
     - 55.8 um
   * - drain wires per column and edge
     - 4 buses x 163 bits
     - 652
   * - B broadcast per column
     - 4 lanes x 28 bits (``b_lane_t``)
     - 112
   * - vertical wires per column and edge
     - 652 + 112
     - 764
   * - usable M5 tracks per column
     - 55.8 um / 48 nm = 1,162, x 0.75 = 872, less 55.8 / 5.4 x 10 = 103
     - 769
   * - usable M7 tracks per column
     - 55.8 um / 64 nm = 871, x 0.75 = 653, no stripes
     - 653
   * - vertical share
     - 764 / (769 + 653), of which the drain 46% and B 8%
     - 54%
   * - horizontal wires per row
     - 4 lanes x 36 bits (``a_lane_t``) + 3 (``pe_ctl_t``) + 1 (gating enable) + 1 (scan enable)
     - 149
   * - usable M6 tracks per row
     - 55.8 um / 64 nm = 871, x 0.75 = 653, less 55.8 / 10.8 x 13 = 67
     - 586
   * - horizontal share
     - 149 / 586
     - 25%

The count fits. The drain and the B broadcast take about half of the usable vertical tracks,
which leaves about 650 tracks per column for the clock tree, the supply vias and the wiring of
the drain registers. The margin depends on the leaf footprint. A leaf packed at 70% has a
41.2 um pitch, and the same wires would then take about 73% of the usable tracks. Should the
count stop fitting, the drain would carry the pair in a narrower redundant form, the sum with one
carry per 4-bit block (106 bits with the side data), in the same two beats.

Far pair
~~~~~~~~

The far pair of a half is about 8 pitches (446 um) from its edge. Its path into mxu_res has the
input budget of a unit port, 20% of the 2.5 ns cycle (500 ps), which must cover the clock to
output of the accumulator flop or drain register, the bus multiplexer and the wire.

The technology LEF gives pitches but no resistance or capacitance, so we take the per-layer
figures that the flow uses for its parasitic estimates (the platform's layer RC table) and the
slow-corner RVT library. We assume a BUFx4 repeater at a 40 ps input slew, with its delay taken
as linear in load (slope Rd, intercept t0, mean of rise and fall). A segment of length L then
takes the Elmore delay t0 + Rd (cL + Cin) + 0.38 rcL² + 0.69 rL Cin, and the best L gives the
delay per mm. Vias, coupling and detours are left out.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Arithmetic
     - Value
   * - M5 wire
     - layer RC table
     - 19.3 Ω/um, 0.172 fF/um
   * - M7 wire
     - layer RC table
     - 12.5 Ω/um, 0.147 fF/um
   * - BUFx4 repeater
     - slow-corner library, 40 ps input slew
     - Rd 1.42 kΩ, t0 49 ps, Cin 0.51 fF
   * - buffered M5
     - 150 ps per 200 um segment
     - 0.75 ns/mm
   * - buffered M7
     - 157 ps per 270 um segment
     - 0.59 ns/mm
   * - far-pair wire on M5
     - 0.446 mm x 0.75 ns/mm
     - 335 ps
   * - far-pair wire on M7
     - 0.446 mm x 0.59 ns/mm
     - 263 ps
   * - source
     - 101 ps clock to output (DFFHQNx1) + 54 ps multiplexer (AO22x1)
     - 155 ps
   * - path to the mxu_res port
     - 155 + 335 ps on M5, 155 + 263 ps on M7, against 500 ps
     - 490 ps, 418 ps

The far pair fits on M7 with about 80 ps to spare. On M5 it would use 490 ps of its 500 ps, so
the buses of the far pairs must take M7, and the near pairs take M5. ``make arr_full`` does not
check these figures on their own. On placement parasitics its worst path to the mxu_res port is
the beat select of pair 6 through its bus multiplexers, with 51.3 ps to spare against the 500 ps
budget, so every far-pair bus has at least that margin.

Operand path
~~~~~~~~~~~~

Cycle t+1 runs from the read of the tile file through the rotation and the decode into the
operand registers of mxu_arr, and t+2 from those registers through the broadcast into the cells.
Neither has a stage to spare, because 22 cycles is the ceiling, so the wire of each line is split
between them by where its register sits.

The rotation takes every bank of a read port for every row, so each read-port copy of mxu_trf
sits in one place with its rotator. The A-port copy sits at the middle of the left edge and the
B-port copy at the middle of the top edge, so that no entry is more than 8 pitches from its copy.
The load port writes both copies through its own registered path, which is not part of t+1.
mxu_unpk decodes each row or column at its entry, so the long wire from the tile file carries the
32 raw bits of a slice rather than the 144 or 112 decoded bits.

The parts of the two cycles come from these runs. ``make arr_full`` laid out mxu_arr at full size
(965 x 990 um, 256 leaves at a pitch of 59.1 x 60.5 um, 248,474 cells) with each operand register
at the middle of its line, and the figures below are from its placed design on placement
parasitics with ideal clocks (Layout in the README gives why). A rate is the delay from the first
data pin of a path to its end over the Manhattan distance between them, so it includes the
repeaters, the pin loads of the cells and any detour.

.. list-table::
   :header-rows: 1

   * - Part
     - Run
     - Figure
   * - RAM clock to output
     - fakeregfile model
     - 218 ps
   * - rotation and output buffer of mxu_trf
     - mxu_trf_4, first layout with the decode-cycle budgets, global route
     - 228 ps, and the RAM clock 28 ps after the mean
   * - decode, mxu_unpk port to port
     - mxu_unpk_4 in the last layout run
     - 853 ps
   * - entry to the A register at the middle of its row
     - ``make arr_full``
     - 444 ps over 529 um (0.84 ns/mm)
   * - entry to the B register at the middle of its column
     - ``make arr_full``
     - 460 ps over 501 um (0.92 ns/mm)
   * - B register to the farthest cell of its column
     - ``make arr_full``
     - 657 ps over 507 um (1.29 ns/mm)
   * - A register to the farthest cell of its row
     - ``make arr_full``
     - 672 ps over 512 um (1.31 ns/mm)
   * - cell input before the clock
     - mxu_pe timing model
     - 1,177 ps

The rates are 0.84 to 1.31 ns/mm, between the estimate of the Far pair section (0.59 to 0.75
ns/mm) and the 1.78 ns/mm of the earlier 4x4 layout. The estimate missed by about 40% on the line
into a register and by about 75% on a broadcast line, which carries the pin load of 16 cells.
For the budgets we take 0.92 ns/mm from the tile file to a register and 1.31 ns/mm from a
register to its cells.

Cycle t+1, farthest line:

.. list-table::
   :header-rows: 1

   * - Part
     - ps
   * - RAM clock to output
     - 218
   * - rotation and buffer, with the later RAM clock
     - 256
   * - tile file copy to the farthest entry, 8 pitches (473 um at 0.92 ns/mm)
     - 435
   * - decode
     - 853
   * - entry to the register, 8 pitches (460 ps measured)
     - 460
   * - register setup
     - 10
   * - total, against 2,500
     - 2,232

Cycle t+2, farthest cell:

.. list-table::
   :header-rows: 1

   * - Part
     - ps
   * - register clock to output (DFFHQx4)
     - 107
   * - register to the farthest cell (672 ps measured)
     - 672
   * - cell input before the clock
     - 1,177
   * - total, against 2,500
     - 1,956

Both cycles close at these rates with the register at the middle of its line, t+1 with 268 ps and
t+2 with 544 ps to spare, so one register per line stays and the Booth recoding stays in
mxu_unpk. The unit budgets of syn/mxu.sdc split t+1 as mxu_trf 500 ps, wire to mxu_unpk 50 ps,
mxu_unpk 1,050 ps and mxu_arr 900 ps. Clock skew is not in the tables. The full-size clock tree
of ``make arr_full`` had a mean insertion delay of 2,451 ps, and its repair did not end (Layout in
the README), so no skew figure was taken from it.
