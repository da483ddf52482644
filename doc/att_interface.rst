Attention engine interface
==========================

The attention engine (``mxu_att_top``) has one clock (``i_clk``, rising edge) and one synchronous
active-low reset (``i_rst_n``). The host sends commands through a command port and gets one done
report per command. A 32-bit register port reaches the registers, and the engine reads and writes
memory through its own LSU port, of the same kind as the MXU's. Types are those of ``mxu_att_pkg``,
and the LSU types ``mem_req_t`` and ``mem_rsp_t`` are those of ``mxu_pkg``. The C header
``include/mxu_att_regs.h`` gives the register map, the descriptor layout and the report codes under
the names used below.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_scan_en``
     - in
     - logic
     - scan enable from the DFT logic, opens every clock gate, low in operation
   * - ``i_cmd_valid``, ``o_cmd_ready``
     - in, out
     - logic
     - command handshake, a command is taken in a cycle with both high
   * - ``i_cmd``
     - in
     - ``att_cmd_t``
     - ``id`` (8 bits, echoed in the report) and ``desc_addr`` (64 bits)
   * - ``i_abort``
     - in
     - logic
     - one-cycle pulse that aborts every command not yet reported
   * - ``o_done_valid``, ``o_done``
     - out
     - logic, ``att_done_t``
     - one done report, valid for one cycle, always taken by the host
   * - ``o_idle``
     - out
     - logic
     - no command queued, running or unreported (Reset)
   * - ``i_reg_valid``, ``o_reg_ready``
     - in, out
     - logic
     - register request handshake
   * - ``i_reg_write``, ``i_reg_addr``, ``i_reg_wdata``
     - in
     - logic, 8 bits, 32 bits
     - write or read, byte offset, write data
   * - ``o_reg_rvalid``, ``o_reg_rdata``
     - out
     - logic, 32 bits
     - read data, in the cycle after the read is taken
   * - ``o_mem_req_valid``, ``i_mem_req_ready``
     - out, in
     - logic
     - LSU request handshake
   * - ``o_mem_req``
     - out
     - ``mem_req_t``
     - write, 5-bit tag, 64-bit address, 64 bytes of write data
   * - ``i_mem_rsp_valid``, ``i_mem_rsp``
     - in
     - logic, ``mem_rsp_t``
     - a response (tag, 64 bytes of read data, fault, 4-bit cause), always taken
   * - ``i_mem_idle``
     - in
     - logic
     - the LSU holds no request of the engine

Payload outputs (``o_done``, ``o_mem_req``, ``o_reg_rdata``) are undefined in cycles in which
their valid is low.

Commands
--------

A command is a pair (``id``, ``desc_addr``). The engine queues up to four commands that have not
started. It reads the command's 64-byte descriptor at ``desc_addr``, checks it, runs it and reports
it. Commands run and report in the order in which they were taken, and every taken command gets
exactly one report, unless a reset cuts it off. ``o_cmd_ready`` is high when the queue has room,
outside reset and while no abort is in progress.

Two commands can be past the queue at once: one streams its blocks while the next one has its
descriptor, Q rows and first block-table row read, and the next one's blocks start as soon as the
current command's last block has been requested.

Descriptor
~~~~~~~~~~

The descriptor is one 64-byte row, little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0-7
     - ``q_addr``
     - G query rows of D FP8 bytes each, packed, 64-byte aligned
   * - 8-15
     - ``o_addr``
     - G output rows of D elements, FP32 or BF16, packed, 64-byte aligned
   * - 16-23
     - ``bt_addr``
     - block table, one 32-bit page number per page, 4-byte aligned
   * - 24-31
     - ``k_base``
     - base of the K cache, 64-byte aligned
   * - 32-39
     - ``v_base``
     - base of the V cache, 64-byte aligned
   * - 40-43
     - ``start``
     - first token of the range
   * - 44-47
     - ``end``
     - end of the range, which is [start, end)
   * - 48-51
     - ``token_stride``
     - bytes between consecutive tokens of a page, a multiple of 64
   * - 52-55
     - ``score_scale``
     - FP32, multiplies every score
   * - 56-59
     - ``out_scale``
     - FP32, multiplies every output
   * - 60-63
     - ``config``
     - the fields below

.. list-table::
   :header-rows: 1

   * - Config bits
     - Field
     - Values
   * - 3:0
     - G
     - query rows, 1 to 8
   * - 5:4
     - D
     - 0 for D = 64, 1 for D = 128, 2 and 3 are errors
   * - 7:6, 9:8, 11:10
     - Q, K and V format
     - 0 for E4M3, 1 for E5M2, 2 and 3 are errors
   * - 12
     - output format
     - 0 for FP32, 1 for BF16
   * - 15:13
     - page code
     - 2^(4 + code) tokens per page, code 0 to 4 (16 to 256 tokens)
   * - 21:16
     - page shift
     - 6 to 63
   * - 22
     - fence
     - see Memory order
   * - 31:23
     - reserved
     - must be zero

Token t of the sequence lies in page t >> n, where n = 4 + page code. Its K row is at
``k_base + (BT[t >> n] << page_shift) + (t mod 2^n) x token_stride`` and its V row at the same
offset from ``v_base``. ``BT[p]`` is the 32-bit word at ``bt_addr + 4p``, zero-extended, and the
shift is taken in 64 bits. A row is D bytes, one 64-byte port row for D = 64 and two consecutive
ones for D = 128. All address arithmetic wraps at 2^64.

A block is 16 consecutive tokens aligned to 16, so a block never crosses a page. The engine works
block by block in increasing token order, from the block of ``start`` to the block of ``end - 1``.
Tokens outside [start, end) in the first and last block are masked.

Descriptor check
~~~~~~~~~~~~~~~~

A descriptor that breaks a rule ends its command with status ERROR and the cause of the first
broken rule in the order of the table. Nothing of the command is read after its descriptor, and a
command whose ``desc_addr`` is misaligned does not read its descriptor either.

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - Rule broken
   * - 1
     - DESC_ALIGN
     - ``desc_addr`` is a multiple of 64
   * - 2
     - G
     - G is 1 to 8
   * - 3
     - D
     - D code is 0 or 1
   * - 4
     - FORMAT
     - every format code is 0 or 1
   * - 5
     - PAGE
     - page code is 0 to 4
   * - 6
     - SHIFT
     - page shift is 6 or more
   * - 7
     - RANGE
     - ``end`` is above ``start`` (unsigned)
   * - 8
     - ALIGN
     - ``q_addr``, ``o_addr``, ``k_base`` and ``v_base`` are multiples of 64, ``bt_addr`` of 4
   * - 9
     - STRIDE
     - ``token_stride`` is a multiple of 64
   * - 10
     - RESERVED
     - config bits 31:23 are zero
   * - 11
     - SCORE_SCALE
     - ``score_scale`` is finite
   * - 12
     - OUT_SCALE
     - ``out_scale`` is finite and its magnitude is below 2^126

Done report
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``id``
     - 8
     - the command's id
   * - ``status``
     - 2
     - 0 OK, 1 ERROR, 2 FAULT, 3 ABORTED
   * - ``cause``
     - 4
     - ERROR: the rule of the check; FAULT: the LSU's cause of the reported request; else 0
   * - ``stream``
     - 3
     - FAULT: 0 descriptor, 1 Q, 2 block table, 3 K, 4 V, 5 O write; else 0
   * - ``flags``
     - 3
     - OK only: bit 0 invalid, bit 1 range, bit 2 overflow (Arithmetic); else 0
   * - ``addr``
     - 64
     - FAULT: the address of the reported request; ERROR: ``desc_addr``; else 0

Arithmetic
----------

Every result is defined exactly, and the engine matches these definitions bit for bit. E4M3 has bias
7, no infinity and S.1111.111 as its NaN. E5M2 has bias 15, infinities and NaNs. FP32 and BF16
are the IEEE formats, and every rounding below is to nearest with ties to even, with subnormal
results kept.

.. list-table::
   :header-rows: 1

   * - Step
     - Definition
   * - score
     - s = RNE_FP32 of the exact sum over the D elements of q x k, with +0 for an exact zero
   * - scaled score
     - t = RNE_FP32(s x ``score_scale``), an IEEE multiply, overflowing to an infinity
   * - block maximum
     - M = the largest ceil(t) over the unmasked tokens of the row in the block
   * - running maximum
     - m = M on the command's first block, else max(m_old, M), an integer
   * - weight
     - x = RNE(t, 2^-10) - m, where RNE(t, 2^-10) rounds t to a multiple of 2^-10 with ties to
       an even multiple; -x = n + r/1024 with integer n >= 0 and 0 <= r < 1024;
       p = RNE(T[r] / 2^n) in units of 2^-16, or 0 for n >= 17 and for a masked token
   * - table
     - T[r] = RNE(65536 x 2^(-r/1024)), 1,024 integers from T[0] = 65536 down
   * - row sum
     - l = RNE_FP32(l_old x 2^(m_old - m) + sum of the block's p), exact, l_old = 0 on the first
       block
   * - accumulator
     - O[g][d] = RNE_FP32(O_old x 2^(m_old - m) + sum over the block's tokens of p x v[d]),
       exact, O_old = 0 on the first block
   * - reciprocal
     - r[g] = RNE_FP32(``out_scale`` / l[g])
   * - output
     - out[g][d] = RNE_fmt(O[g][d] x r[g]) in FP32 or BF16

- A NaN or infinity element of Q or K counts as zero in the score, and one of V counts as zero in
  O. The rules below then make the affected outputs NaN.
- An exact zero sum gives +0. A nonzero exact value that rounds to zero keeps its sign, and the sign
  of a product follows IEEE.
- l is at least 1/2 after a row's first block, because the block that sets m has a token with
  x >= -1.

Special values and flags
~~~~~~~~~~~~~~~~~~~~~~~~

Output element (g, d) of a row g < G is the canonical NaN of the output format (FP32 0x7FC00000,
BF16 0x7FC0) when any of these holds:

- Q row g has a NaN or infinity element.
- The K row of an unmasked token has a NaN or infinity element.
- Element d of the V row of an unmasked token is a NaN or infinity.
- Row g is a range row: some unmasked token of the row has a t that is not finite or whose
  magnitude is 2^15 or more. The running maximum, l and O of a range row are then undefined.

The flags of an OK report are:

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - invalid (bit 0)
     - a NaN or infinity is in a Q row below G, or in the K or V row of an unmasked token
   * - range (bit 1)
     - some row below G is a range row
   * - overflow (bit 2)
     - an output that is not NaN rounds to an infinity

Masked tokens are not read. Their buffer slots hold stale data, which never reaches a result or a
flag. Rows at or above G are not read and not written.

Output layout
~~~~~~~~~~~~~

Row g of O starts at ``o_addr + g x D x B``, with B = 4 for FP32 and 2 for BF16, and holds the D
elements in order, little-endian. Only rows below G are written. The engine writes each 64-byte
row of O exactly once in a command that ends OK, in increasing address order.

Memory access
-------------

Requests
~~~~~~~~

The engine follows the MXU's LSU contract (Abiul-MXU interface, LSU contract) for the handshake,
the tags, the responses and the reuse of a tag, with the order rules of this section in place of
the MXU's. At most one request is sent a cycle, at most 32 are outstanding, responses come in any
order and are always taken, and a write's 64 bytes are all written.

A command reads, in this order of first use:

- its descriptor (one row),
- its Q rows, G x D / 64 rows from ``q_addr`` upward,
- the block-table rows that hold entries of the pages of tokens in [start, end), each the aligned
  64-byte row that contains the entries, in increasing address order, ahead of their use,
- per block, the K rows and then the V rows of the block's unmasked tokens, in increasing token
  order and, at D = 128, the two port rows of a token back to back. Within a command the K rows
  of block i + 1 go out before the V rows of block i. The first K rows of the next command go
  out before the V rows of the current command's last block when the next command has been
  started and is not held by its fence, and after them otherwise.

It writes its O rows after its last block, in increasing address order.

Only the rows above are read, so memory past the end of the sequence, pages outside the range and
the block-table entries of other pages may be unmapped.

The request streams of two commands interleave. While one command streams K and V, the next one
reads its descriptor, its Q rows and its first block-table row, and the O writes of a finished
command go out while the next one streams. Between streams the engine gives priority to O writes,
then descriptor reads, then Q rows, then block-table rows, and then K and V rows. The order of
requests of different commands is otherwise free.

Memory order
~~~~~~~~~~~~

- A command's reads after its descriptor are not ordered after the O writes of earlier commands,
  unless its fence bit is set. A read of memory that an earlier command writes may then return the
  old or the new data, row by row.
- With the fence bit set, no read of the command other than its descriptor is sent before the
  cycle in which the last earlier command is reported, so every earlier O write has had its
  response. A fenced command is therefore never started early.
- The descriptor read of a command is never ordered after earlier writes. Software that writes a
  descriptor with the engine's own O must wait for the report of the writing command.
- Two O rows of one command never share an address. The O rows of two commands with overlapping
  outputs are written in command order, and the LSU applies writes in request order, so the later
  command's data stands.

Faults
~~~~~~

A response with ``fault`` set carries no data for the engine.

- A faulted read stops its command. After the cycle in which the faulted response arrives, the
  command sends at most two more requests, which the engine had already taken into its output
  stage, and none after them. Its outstanding responses are taken and dropped, no O row is
  written, and it reports FAULT.
- A faulted O write does not stop the command's other writes. The command reports FAULT.
- A FAULT report names the oldest faulted request of the command, by the order in which the
  requests were sent, with its stream, address and the LSU's cause. A faulted descriptor read is
  reported the same way, with stream 0.
- Later commands run normally. A command reads only its inputs and writes only O, so software
  restarts a faulted command by sending it again.

Abort
-----

A pulse on ``i_abort`` stops every request, waits until every outstanding response has arrived,
clears the engine, and then reports every command not yet reported as ABORTED, oldest first, one a
cycle. ``o_cmd_ready`` is low from the cycle after the pulse and rises in the cycle in which the
last ABORTED report is shown, at most 16 cycles after the last outstanding response. A command
taken in the cycle of the pulse is aborted too. After the pulse at most two requests that the
engine had already taken into its output stage are sent. An aborted command may have written any
subset of its O rows. A report decided in the cycle of the pulse is shown in the next cycle and
stands, and an abort with nothing in the engine reports nothing. A second pulse during an abort
has no effect.

Reset
-----

Reset clears the queue, the command banks, the tags, the buffers' bookkeeping and the registers (to
the values of the register table). Buffer and accumulator contents are undefined after reset. A
reset of one cycle is complete, and a longer one leaves the same state. The scan enable has no
effect on reset.

- While ``i_rst_n`` is low, ``o_cmd_ready``, ``o_reg_ready``, ``o_mem_req_valid``,
  ``o_done_valid`` and ``o_reg_rvalid`` are low, and responses are dropped.
- After reset the engine sends no request and drops every response until it has seen
  ``i_mem_idle`` high, because requests taken before the reset still get their responses.
  Commands taken meanwhile wait in the queue.
- ``o_cmd_ready`` and ``o_reg_ready`` are high in the first cycle after reset.
- ``o_idle`` does not follow ``i_mem_idle``, so after a reset it can be high while the LSU still
  holds a request from before the reset. At any other time a request of the engine belongs to an
  unreported command, so ``o_idle`` high means that nothing is outstanding.
- Commands in the engine at reset get no report. A request taken by the LSU before the reset is
  carried out, so a command cut by reset may have written any subset of its O rows.

Scan enable
-----------

``i_scan_en`` drives the test enable of every clock gate of the engine (the score cells and the PV
lanes). While it is high every gated clock runs. It must be low in functional operation, and the
functional constraints set it to 0.

Registers
---------

Registers are 32 bits at byte offsets. Address bits 1:0 are ignored, unused bits read 0, addresses
not listed read 0, and writes to them and to read-only registers are ignored. A read returns its
data in the cycle after it is taken. A read in the cycle of a counter's increment returns the old
value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x00
     - ID
     - RO
     - 0x41540001
     - bits 7:0 version (0x01), bits 31:16 0x4154
   * - 0x04
     - CAPS
     - RO
     - 0x00047FF8
     - bits 3:0 largest G (8), bit 4 D = 64, bit 5 D = 128, bit 6 E4M3, bit 7 E5M2, bit 8 FP32
       output, bit 9 BF16 output, bits 14:10 page sizes (bit 10 + i for 2^(4 + i) tokens),
       bits 19:16 queue depth (4)
   * - 0x08
     - CTRL
     - RW
     - 0
     - bit 0 GATE_EN, clock gating of the score cells and PV lanes
   * - 0x0C
     - STATUS
     - RO
     - 0
     - bit 0 BUSY (``o_idle`` low), bit 1 ABORTING, bits 4:2 commands in the queue
   * - 0x10
     - BUSY_CYCLES
     - RW, write clears
     - 0
     - cycles with BUSY set, wraps at 2^32
   * - 0x14, 0x18
     - KV_BYTES_LO, KV_BYTES_HI
     - RW, write clears
     - 0
     - K and V bytes read, 64 per request taken by the LSU, a 64-bit count
   * - 0x1C
     - CMD_OK
     - RW, write clears
     - 0
     - reports with status OK
   * - 0x20
     - CMD_ERROR
     - RW, write clears
     - 0
     - reports with status ERROR
   * - 0x24
     - CMD_FAULT
     - RW, write clears
     - 0
     - reports with status FAULT
   * - 0x28
     - CMD_ABORTED
     - RW, write clears
     - 0
     - reports with status ABORTED

A write of any value to a counter clears that register alone, and an event in the cycle of the
write counts after the clear. GATE_EN changes power only: results
and cycle counts are the same with it on or off.

Port timing
-----------

The engine's ports are timed with constraints of its own (syn/mxu_att.sdc), which
``make att_synth`` reads for the engine's top, its units and its two leaves. Every input and
output delay is given against a virtual clock, ``port_clock``, with the 2.5 ns period of ``i_clk``.
Both clocks carry a latency of 100 ps, the budget that the Abiul-MXU interface (Port timing)
gives before clock tree synthesis, and the maximum and minimum delays mean what they mean there.
After clock tree synthesis a unit laid out alone takes its own measured mean insertion delay.
Every input is driven by a BUFx2 cell, and every output drives 3.9 fF, about four buffer inputs.

The command and register ports face the host, which we take to be logic of the same kind as the
core that drives the MXU. The LSU port follows the MXU's LSU contract, so it faces the same LSU
logic and takes the MXU's budgets.

.. list-table::
   :header-rows: 1

   * - Ports
     - Dir
     - Maximum delay
     - Minimum delay
     - Reason for the maximum
   * - ``i_cmd_valid``, ``i_cmd``, ``i_abort``
     - in
     - 30% (750 ps)
     - 25 ps
     - driven from host flops across a long route
   * - ``o_cmd_ready``
     - out
     - 50% (1,250 ps)
     - 0 ps
     - the host folds it into its command select in the same cycle
   * - ``o_done_valid``, ``o_done``, ``o_idle``
     - out
     - 30% (750 ps)
     - 0 ps
     - into host flops after a long route
   * - ``i_reg_valid``, ``i_reg_write``, ``i_reg_addr``, ``i_reg_wdata``
     - in
     - 30% (750 ps)
     - 25 ps
     - driven from host flops across a long route
   * - ``o_reg_ready``
     - out
     - 50% (1,250 ps)
     - 0 ps
     - the host folds it into its request select in the same cycle
   * - ``o_reg_rvalid``, ``o_reg_rdata``
     - out
     - 30% (750 ps)
     - 0 ps
     - into host flops after a long route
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
     - from a synchronizer flop, late at the block edge
   * - ``i_scan_en``
     - in
     - 30% (750 ps)
     - 25 ps
     - from a flop of the DFT logic, and set to 0 by case analysis
   * - every port of a unit or leaf timed alone
     - in, out
     - 20% (500 ps)
     - 25 ps in, 0 ps out
     - a neighbouring unit's flop and a long route

Every port of ``mxu_att_top`` other than ``i_clk`` is named in exactly one row of the table. The
constraints stop with an error when a row names a port that the top does not have or one of the
other direction, or when a port of the top is in no row or in two, so a renamed or misplaced port
cannot fall back to the unit budget.

Five outputs depend on ``i_rst_n`` in the same cycle, because no port accepts or reports anything
while the engine is in reset (Reset): ``o_cmd_ready``, ``o_done_valid``, ``o_reg_ready``,
``o_reg_rvalid`` and ``o_mem_req_valid``. ``o_reg_ready`` follows ``i_rst_n`` alone. The reset
net is not buffered before placement, so ``make att_synth`` does not time the reset into
registers, macros and module models. It does time the paths from the reset to these outputs, on
the unbuffered net, because the engine has no later run that would.

The scan enable is set to 0 by case analysis wherever it is a port, in the units and leaves as
well as the top, for the reason given in the Abiul-MXU interface (Port timing).
