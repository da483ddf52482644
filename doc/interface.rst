Abiul-MXU interface
===================

The MXU has one clock (``i_clk``, rising edge) and one synchronous active-low reset
(``i_rst_n``). It talks to the core through an issue port and a set of report outputs, and to the
core's load-store unit (LSU) through a tagged request and response port. A scan enable from the
core's DFT logic opens the clock gates of the array for test. Types are those of ``mxu_pkg``.

Ports
-----

Core side
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_uop_valid``
     - in
     - logic
     - a micro-op is offered
   * - ``o_uop_ready``
     - out
     - logic
     - the queue has room (low when the queue is full and in every reset cycle)
   * - ``i_uop``
     - in
     - ``uop_t``
     - the micro-op
   * - ``i_flush``
     - in
     - logic
     - one-cycle pulse that discards every queued micro-op
   * - ``o_issued_valid``, ``o_issued_id``
     - out
     - logic, ``id_t``
     - a micro-op issued in this cycle
   * - ``o_done_valid``, ``o_done``
     - out
     - logic, ``mem_done_t``
     - a LOAD or STORE has received its last response
   * - ``o_trap_valid``, ``o_trap_id``
     - out
     - logic, ``id_t``
     - one-cycle pulse naming the oldest faulted LOAD or STORE
   * - ``o_result_valid``, ``o_result``
     - out
     - logic, ``result_t``
     - READC row or CSRR value with the op's id
   * - ``o_idle``
     - out
     - logic
     - no op queued or in flight and no trap pending (Issue and completion)
   * - ``i_scan_en``
     - in
     - logic
     - scan enable from the core's DFT logic, low in functional operation (Scan enable)

LSU side
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``o_mem_req_valid``, ``i_mem_req_ready``
     - out, in
     - logic
     - request handshake
   * - ``o_mem_req``
     - out
     - ``mem_req_t``
     - write, 5-bit tag, 64-bit address, 64 bytes of write data
   * - ``i_mem_rsp_valid``
     - in
     - logic
     - a response, which the MXU always takes
   * - ``i_mem_rsp``
     - in
     - ``mem_rsp_t``
     - tag, 64 bytes of read data, fault and 4-bit cause
   * - ``i_mem_idle``
     - in
     - logic
     - the LSU holds no MXU request

Byte n of a row, the byte at the row's address plus n, is bits 8n+7:8n of the data field of
``o_mem_req``, ``i_mem_rsp`` and ``o_result``.

There are no other ports. Every report output is valid-only, and the core must take every report in
the cycle in which it is presented.

Scan enable
~~~~~~~~~~~

``i_scan_en`` drives the test enable of every clock gate in the block. These are the accumulator
gate of every cell and, in mxu_arr, the gates of the A and B operand registers and of the odd-row
drain registers. The core's DFT logic drives it and holds it low in functional operation. While it
is low it changes nothing, and every result and cycle count in this document holds.

While the enable is high, every gated clock runs in every cycle. Every operand register, drain
register and accumulator pair then loads its input in every cycle, so that scan shift can pass
through those flops. An accumulator does not hold in this mode and loses its contents. The C tiles
in mxu_res, the input tiles, the queue and every other register are not gated and are not affected.

- The enable may be raised only while the block is idle (``o_idle`` high), and no op may be in
  flight while it is high. The interface does not define what happens to an op in flight while it
  is high. A chain's accumulator, for example, would be overwritten.
- After the enable drops, the next MMA starts its chain with a load step, so its result is exact.
- The block does not synchronize the enable. It is a synchronous input, sampled on ``i_clk`` like
  the other inputs (Port timing).

Micro-ops
---------

Every micro-op carries an id chosen by the core. The MXU echoes it in every report about the op and
never interprets it.

.. list-table::
   :header-rows: 1

   * - Op
     - Fields used
     - Effect
   * - MMA
     - ``c_tile``, ``a_tile``, ``b_tile``, ``fmt``, ``a_signed``, ``b_signed``
     - C[c] += T[a] x T[b]^T, so C[i][j] += sum over k of A[i][k] x B[j][k]
   * - LOAD
     - ``tile``, ``base``, ``stride``, ``row``
     - row r of tile ``tile`` takes the 64 bytes at base + r x stride, for r = ``row`` .. 15
   * - STORE
     - ``tile``, ``base``, ``stride``, ``row``
     - the 64 bytes at base + r x stride take row r of tile ``tile``, for r = ``row`` .. 15
   * - ZERO
     - ``c_tile``
     - every word of C[c] becomes 0
   * - READC
     - ``c_tile``, ``row``
     - the result port returns row ``row`` of C[c]
   * - CSRR
     - ``csr_addr``
     - the result port returns the register, zero-extended to 512 bits
   * - CSRW
     - ``csr_addr``, ``csr_wdata``
     - writes the register

- Tiles 0 to 7 are the input tiles, 16 rows of 64 bytes each. Tiles 8 to 11 are the accumulator
  tiles C0 to C3, 16 rows of sixteen 32-bit words. Word j of a C row is bytes 4j..4j+3, little-endian.
  LOAD and STORE reach all 12 tiles, so software can save and restore the unit.
- Addresses are 64-bit and wrap modulo 2^64. The LSU handles alignment and translation.
- A LOAD or STORE whose ``tile`` is 12 to 15, and the op code ``OP_RSVD``, are reserved. Such an op
  issues with an issued report and has no other effect (no memory-done report).
- Fields that an op does not use are ignored.

Arithmetic
----------

Formats are INT8 (K = 64 bytes a row), INT4 (K = 128, element 2n in bits 3:0 of byte n and element
2n+1 in bits 7:4) and FP8 in E4M3 and E5M2 (K = 64).

- INT8 and INT4. Each operand is signed (two's complement) or unsigned, as ``a_signed`` and
  ``b_signed`` say. The products and C are summed modulo 2^32, and C holds the result as a 32-bit
  two's complement word.
- FP8. C is read as FP32 and the result is RNE(C + sum of the 64 products), computed exactly and
  rounded once to nearest even into FP32. Subnormal inputs and outputs are kept. ``a_signed`` and
  ``b_signed`` are ignored.
- E4M3 has bias 7, three fraction bits and no infinity. S.1111.111 is its NaN, and S.1111.110 (448) is
  its largest value. E5M2 has bias 15 and two fraction bits. S.11111.00 is infinity and S.11111.xx with
  xx not zero is NaN.

FP8 special values and flags, per output element:

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Flags set
   * - any NaN input among the 64 products
     - 0x7FC00000
     - none (invalid only if another row of this table sets it)
   * - a product of infinity and zero
     - 0x7FC00000
     - invalid
   * - +infinity and -infinity among the products and C
     - 0x7FC00000
     - invalid
   * - C is a signalling NaN (bit 22 clear)
     - 0x7FC00000
     - invalid
   * - C is a quiet NaN
     - 0x7FC00000
     - none
   * - infinite products of one sign, C finite or of the same sign
     - that infinity
     - none
   * - C infinite, the products finite
     - C
     - none
   * - finite, the result differs from the exact sum
     - RNE(C + sum)
     - inexact
   * - exact sum is zero
     - -0 only when every product is -0 and C is -0, otherwise +0
     - none

A product is -0 when it is zero and the signs of its operands differ. A NaN times an infinity is a
NaN product, not an infinite one. Overflow cannot occur with a finite C, because the largest sum of
64 FP8 products is below 2^38, far less than half a unit in the last place of any FP32 value near
the overflow threshold. The OF bit is kept for the register layout. The flags are
sticky bits of FFLAGS, the OR over every output element of every FP op. INT ops set no flag. Tile
operations never trap.

Issue and completion
--------------------

The MXU behaves as if every issued micro-op executed alone in the order in which the core sent it.
The scoreboard holds an op back until that is true, so any two ops that touch one tile (as source,
destination or C) take effect in program order. Independent ops overlap.

- An op is accepted in a cycle in which ``i_uop_valid`` and ``o_uop_ready`` are high and
  ``i_flush`` is low.
- Ops issue in the order in which they were accepted, at most one a cycle, and each issue is shown by
  ``o_issued_valid`` with its id in the issue cycle t. The op at the head of the queue issues in
  the first cycle that the rules below, the fault freeze and a flush allow.
- READC and CSRR return their data on the result port in t+1. Results therefore come in issue order.
- An MMA's C is readable by a STORE or READC that issues at t+22 or later. A READC, STORE, ZERO or
  LOAD of a C behind an MMA on it issues at t+22 when nothing else holds it.
- A STORE of a C tile reads every row of the tile through the C row read port, one a cycle from its
  t and whatever its start row, so a READC behind it issues in t+16 at the earliest (t+ROWS in a
  reduced build).
- MMAs issue at most once every 16 cycles. Back-to-back MMAs issue exactly 16 cycles apart whatever
  their tiles and formats, when their tiles hold no pending load. A STORE of an input tile holds the
  same tile-file ports for 16 cycles from its t, so it issues in t+16 of an older MMA at the
  earliest, and an MMA behind it issues in t+16 of the STORE at the earliest.
- A LOAD or STORE reports ``o_done`` two cycles after the cycle in which its last response
  arrived, so the reports come in the order of the last responses (completion order), which can
  differ from issue order. The report of a LOAD comes no earlier than the cycle in which its last
  row is written, so an op behind it sees the whole tile.
- At most four LOADs and STOREs are in flight, each from its issue to its ``o_done`` report. While
  four are, a LOAD or STORE at the head of the queue waits, and the ops behind it wait with it.
  A context is free again in the ``o_done`` cycle d of its op, so the waiting op issues in d+1.
- A LOAD into a tile that an older MMA still reads issues in that MMA's t+15 at the earliest.
- Memory order. A LOAD waits for every older STORE to complete, and a STORE waits for every older LOAD
  and STORE to complete. MMA, READC and ZERO may issue while older memory ops are incomplete.
- A LOAD or STORE completes in its ``o_done`` cycle d, and its scoreboard entry clears at the end
  of d. An op that waits for its tile, for memory order or as a CSR op therefore issues in d+2 at
  the earliest.
- A STORE is never held by the store buffer. The buffer is free again in the cycle in which the last
  row of the previous STORE is first offered, which is before that STORE completes.
- CSRR and CSRW issue only when every older op is complete, so a CSRR of FFLAGS sees the flags of every
  older MMA, and an MMA behind a CSRW of CFG uses the new value. An MMA is complete in its t+22 and a
  READC, CSRR, ZERO, CSRW or reserved op in its t+1, so a CSR op behind one of them issues no earlier
  than that.

``o_idle`` comes from a register. It is high in a cycle exactly when, in that cycle, no op is queued
or in flight and no trap is pending. An op accepted in cycle a is queued from a+1 until the cycle
before its issue cycle t, which is a+2 at the earliest, and it is in flight in the cycles that the
table gives. An op accepted by an idle block therefore takes ``o_idle`` low in a+1.

.. list-table::
   :header-rows: 1

   * - Op
     - In flight
     - ``o_idle`` can be high from
   * - MMA, every format, chained or not
     - t .. t+21
     - t+22
   * - ZERO, CSRW, reserved op
     - t
     - t+1
   * - READC, CSRR
     - t and the result cycle t+1
     - t+2
   * - LOAD, STORE
     - t .. d, where d is its ``o_done`` cycle
     - d+1
   * - LOAD or STORE with a faulted row
     - t .. p, where p is the trap pulse
     - p+1

A fault response makes the trap pending, and the pending trap holds ``o_idle`` low after the last
``o_done`` report until the trap pulse (Faults, trap and replay).
Note that ``o_idle`` is high from p+1 when the queue is empty, although the freeze lasts until the
core's flush after the trap and no op issues before it. Ops in the queue at the trap, or accepted
after it, wait out the freeze, so in that case ``o_idle`` stays low until the cycle after that flush.

A flush in cycle f discards the queue and the op selected in f, so in f+1 ``o_idle`` follows only
the ops issued in f or earlier. An op offered together with a flush is not accepted and leaves
``o_idle`` unchanged. ``o_idle`` does not follow ``i_mem_idle``, so after a reset it can be high
while the LSU still holds a request from before the reset.

Where requests meet on one address or resource
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two ops on one tile
     - program order
   * - rows of one STORE that overlap in memory (stride below 64, stride 0)
     - the MXU sends them in increasing row order and the LSU applies writes in request order, so the
       highest row wins
   * - a LOAD of bytes that an older STORE writes
     - the LOAD sees the STORE (memory order)
   * - two LOADs into one tile
     - the younger waits for the older, so its rows win
   * - a LOAD into the source tile of an older STORE, or an MMA or ZERO of the C that it stores
     - the op waits until the STORE has completed, so the STORE and its replay from the restart row
       store the tile as it stood before the op
   * - order of requests within one op, and of responses
     - rows go out in increasing order, responses come in any order
   * - order of requests between LOADs and STOREs
     - issue order. Every row of an op is sent before any row of a younger op, whatever their
       addresses
   * - order of ``o_done`` reports between ops
     - free (completion order)
   * - a flush and an offered op in one cycle
     - the op is discarded
   * - a flush and a fault response in one cycle
     - the freeze starts and stays until a flush after the trap

Faults, trap and replay
-----------------------

A response with ``fault`` set marks its row. The data of a faulted LOAD row is not written.

1. A fault response in cycle x starts the fault freeze. An op can still issue in x+1, and none
   issues from x+2 on. Ops that already issued complete.
2. Each LOAD and STORE reports ``o_done`` with ``fault`` set if any row faulted, ``row`` the lowest
   faulting row and ``cause`` that row's cause. Rows below ``row`` are complete. Rows at or above it
   may or may not have been written. Without a fault, ``row`` and ``cause`` are 0.
3. ``o_trap_valid`` pulses once, two cycles after the ``o_done`` report that leaves no issued LOAD or
   STORE outstanding, with the id of the oldest faulted op (in issue order). RESTART and FAULT_INFO
   take its restart row, tile, cause and id.
4. The core then pulses ``i_flush``. Only a flush after the trap pulse lifts the freeze. A flush
   before the trap, or in the trap cycle, empties the queue but keeps the freeze and the pending trap.
5. The core re-sends each faulted LOAD or STORE, oldest first, with ``row`` set to its restart row,
   and then every op that it had sent and that was not reported issued.

Ops that issued are never re-sent, so replay needs no idempotence. Re-running a faulted op after
younger ops completed is safe, because no younger op read or wrote its destination, wrote its STORE
source, or touched memory.

Flush
~~~~~

A flush in cycle f discards every queued op and an op offered in f. The op selected in f, which would
otherwise issue in f+1, does not issue. Every op reported issued in f or earlier completes, and no
discarded op is reported later. A flush does not stop memory ops already issued.

LSU contract
------------

- A request is taken in a cycle with ``o_mem_req_valid`` and ``i_mem_req_ready`` high. Once
  ``o_mem_req_valid`` is high it stays high with the same request until taken.
- At most 32 requests are outstanding, one for each tag. A tag can be sent again from the cycle
  after its response, and a request whose response is on the port counts as outstanding in that
  cycle.
- Requests go out op by op in issue order, and within an op in increasing row order from its
  start row. A faulted row does not stop the rows after it.
- The first row of a LOAD is offered in t+3, of a STORE of a C tile in t+3+r, where r is its start
  row, and of a STORE of an input tile in t+18. The rows follow one a cycle. A row is offered later
  only while an older op still has rows to send, no tag is free or the previous request has not
  been taken, and a row that waits for a tag is offered three cycles after the response that frees
  one.
- Responses come in any order, at most one a cycle, with the tag of their request. The MXU has no
  response ready and takes every response.
- A write carries 64 bytes, all of which are written. Overlapping writes take effect in request order.
- The data of a faulted response is ignored.
- ``i_mem_idle`` is high when the LSU holds no request from the MXU.

Reset
-----

There is one clock domain, so the whole block resets together. Reset clears the queue, the scoreboard,
the slots, the memory contexts, the tags, the chain state and the registers (to the values in the
register table). Tile contents are undefined after reset. A reset of one cycle is complete, and a
longer reset leaves the same state. The scan enable has no effect on reset. Every control flop
resets with it high or low, because the clock gates gate only datapath registers, which have no
reset.

- While ``i_rst_n`` is low, ``o_uop_ready`` and ``o_mem_req_valid`` are low, responses are dropped
  and ``i_flush`` is ignored. Every report output is low from the first reset cycle onward.
- In the first reset cycle ``o_idle`` still shows the state before the reset, so it can be high or
  low. It is high from the second reset cycle, and after reset it stays high until an op is
  accepted.
- ``o_uop_ready`` is high in the first cycle after reset, so an op offered in that cycle is accepted
  in it. A flush in the last reset cycle does not change this.
- After reset, the MXU sends no request and drops every response until it has seen ``i_mem_idle``
  high.
- Ops that were in flight at reset give no further report, and the core treats every op without a
  report as not executed. A request that the LSU took before reset is carried out by the LSU, and
  its response is dropped. A STORE cut by reset has therefore written the rows whose requests were
  taken before the first reset cycle and did not fault, and no other row.

Registers
---------

CSRs are reached by CSRR and CSRW. Unused bits read 0, addresses not listed read 0, and writes to them
or to read-only registers are ignored. The C header ``include/mxu_regs.h`` defines the same
addresses, fields and reset values under the names below (``MXU_CSR_CFG``, ``MXU_CFG_GATE_EN``,
``MXU_CFG_RESET``).

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
   * - 0x000
     - ID
     - RO
     - 0x04101010 at full size
   * - 0x001
     - CFG
     - RW
     - 0
   * - 0x002
     - FFLAGS
     - RW, set by FP ops
     - 0
   * - 0x003
     - RESTART
     - RO
     - 0
   * - 0x004
     - FAULT_INFO
     - RO
     - 0
   * - 0x005
     - STATUS
     - RO
     - 0

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ID
     - [7:0]
     - VERSION
     - release, major in [7:4] and minor in [3:0] (0x10 in release 1.0)
   * - ID
     - [15:8]
     - ROWS
     - array rows
   * - ID
     - [23:16]
     - COLS
     - array columns
   * - ID
     - [31:24]
     - LANES
     - INT8 K pairs a step
   * - CFG
     - [0]
     - GATE_EN
     - accumulator clock gating of a step in which every product has a zero operand
   * - FFLAGS
     - [0]
     - NX
     - inexact
   * - FFLAGS
     - [1]
     - OF
     - overflow, never set by an FP op, written by CSRW
   * - FFLAGS
     - [2]
     - NV
     - invalid
   * - RESTART
     - [3:0]
     - ROW
     - restart row of the last trap
   * - FAULT_INFO
     - [7:0]
     - ID
     - id of the op of the last trap
   * - FAULT_INFO
     - [11:8]
     - TILE
     - tile of that op
   * - FAULT_INFO
     - [12]
     - WRITE
     - the op is a STORE
   * - FAULT_INFO
     - [13]
     - VALID
     - set by a trap, with the other fields
   * - FAULT_INFO
     - [19:16]
     - CAUSE
     - fault cause of its restart row
   * - STATUS
     - [3:0]
     - COUNT
     - younger ops in the queue, as they stand at the start of the issue cycle of the CSRR
   * - STATUS
     - [4]
     - BUSY
     - busy, at the same point
   * - STATUS
     - [5]
     - FREEZE
     - fault freeze, at the same point

A reduced build (ROWS = COLS = 4 or 2), used for layout and proofs, shows its own ROWS and COLS in
ID. Its tiles have ROWS rows, so a LOAD or STORE moves rows ``row`` .. ROWS-1, and every row field
must be below ROWS. A C row keeps only its first COLS words, and the words at or above COLS are not
stored and read as 0.

GATE_EN changes power only. Results and cycle counts are the same with it on or off. A CSRW of
CFG reaches the accumulator clock gates in the second cycle after its issue cycle, which is before
the first array step of any op behind it.

A CSRR issues only when every older op is complete, and it is itself in flight until its result, so
STATUS read by a CSRR always shows busy set and freeze clear. Only the count carries information
there. It holds the ops accepted behind the CSRR before its issue cycle and not flushed by then, so
an op accepted or a flush in the issue cycle itself does not show.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - MMA issue to every C row readable
     - 22 cycles, every format
   * - MMA issue interval
     - 16 cycles
   * - READC and CSRR issue to result
     - 1 cycle
   * - queue depth
     - 8 micro-ops
   * - outstanding LSU requests
     - 32

Port timing
-----------

Every input and output delay is given against a virtual clock, ``port_clock``, with the 2.5 ns
period of ``i_clk``. Its source latency stands for the clock insertion delay of the core flops that
launch the inputs and capture the outputs, which sit on the same balanced tree as the MXU. Before
clock tree synthesis the latency is a budget of 100 ps, and ``i_clk`` carries the same ideal
latency. After clock tree synthesis a unit laid out alone takes its own measured mean insertion
delay, the mean clock arrival at its register and macro clock pins at the slow corner. A source
latency is used because the flow keeps it when it propagates the clocks, where a plain latency on
a virtual clock would be dropped. No delay is given against a pin inside a unit.

The flow times both corners with one set of constraints, so the port clock carries one latency,
the slow-corner mean. Every setup check and the input hold check are then exact at the slow
corner. Output hold binds at the fast corner, where the insertion delay is shorter, so after clock
tree synthesis the minimum output delay of every output is raised from 0 ps by the gap between the
slow- and fast-corner means, which makes that check exact at the fast corner. Two checks are
then lenient by the same gap: output hold at the slow corner and input hold at the fast corner.
A latency per corner needs one constraint mode per corner, which the stock flow does not set up.

An input delay is the time after the port clock edge at which the input settles at the latest
(maximum) and changes at the earliest (minimum). The maximum output delay is the time that the
receiver needs after the port, so the output must settle that long before the next edge. The
minimum output delay of 0 ps means that an output must not change before the port clock edge. The
25 ps minimum input delay is the fast-corner clock to output of a neighbouring flop. Every input is
driven by a BUFx2 cell, and every output drives 3.9 fF, about four buffer inputs.

.. list-table::
   :header-rows: 1

   * - Ports
     - Dir
     - Maximum delay
     - Minimum delay
     - Reason for the maximum
   * - ``i_uop_valid``, ``i_uop``, ``i_flush``
     - in
     - 30% (750 ps)
     - 25 ps
     - driven from the core's commit flops across its wiring
   * - ``o_uop_ready``
     - out
     - 50% (1,250 ps)
     - 0 ps
     - the core folds it into its issue select in the same cycle
   * - ``o_issued_valid``, ``o_issued_id``, ``o_done_valid``, ``o_done``, ``o_trap_valid``,
       ``o_trap_id``, ``o_result_valid``, ``o_result``, ``o_idle``
     - out
     - 30% (750 ps)
     - 0 ps
     - into core flops after a long route
   * - ``o_mem_req_valid``, ``o_mem_req``
     - out
     - 40% (1,000 ps)
     - 0 ps
     - the LSU arbitrates the request before its queue flops
   * - ``i_mem_req_ready``
     - in
     - 50% (1,250 ps)
     - 25 ps
     - the LSU decides it from its queue state in the same cycle
   * - ``i_mem_rsp_valid``, ``i_mem_rsp``, ``i_mem_idle``
     - in
     - 30% (750 ps)
     - 25 ps
     - from LSU flops through its data return multiplexer
   * - ``i_rst_n``
     - in
     - 30% (750 ps)
     - 25 ps
     - from a synchronizer flop in the core, late at the block edge
   * - ``i_scan_en``
     - in
     - 30% (750 ps)
     - 25 ps
     - from a flop of the core's DFT logic, and set to 0 by case analysis
   * - every other port of a unit laid out alone
     - in, out
     - 20% (500 ps)
     - 25 ps in, 0 ps out
     - a neighbouring unit's flop and a long route

The constraints of this document are those of functional operation, in which the scan enable is
held low, so they also set it to 0 by case analysis and no path from it is timed. Its one net
reaches every clock gate of the array (416 at full size) and would not cross the array within a
cycle. Shift runs on the tester's slower clock and capture holds the enable steady, so scan mode
needs no single-cycle path from it. Its scan-mode constraints belong to the chip's DFT flow.

The ports of the decode cycle t+1 (the slices out of mxu_trf, mxu_unpk in and out, the operands
into mxu_arr) take the budgets of the Operand path section of the Abiul-MXU specification instead
of the unit-port delays.
