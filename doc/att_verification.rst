Attention engine verification plan
==================================

The engine is verified by unit testbenches of its hardest units and by a class-based testbench of
``mxu_att_top``. Both check against models written from the Attention engine interface document
and specification, never from the RTL, and the testbench of the top opens no RTL body. Every test
is self-checking, runs on a fixed seed from random initial state (``+verilator+rand+reset+2``)
with assertions on, has a cycle watchdog and ends with one ``RESULT`` line. ``make att_test`` runs
all of them through the house runner (``dv/scripts/run_tests.sh`` with ``BLOCK=att``), and
``make ci`` runs that target beside the MXU's checks.

The figures that the checks compare with come from those documents, never from the RTL packages.
The reference model, the top-level testbench and the unit benches take them from
``dv/att_tb/mxu_att_spec_pkg.sv``, where each group names the document and section that give it:
the targets, the queue depth, the tag count, the abort bound, the block and half-slot sizes, the
descriptor layout and codes, the report codes and flags, and the register map with its reset
values. tb_att_cmd keeps its own reading of the descriptor layout and the causes. From the RTL
packages the benches take only the types, widths and sizes of ports and the encoding of stimulus.

Reference models
----------------

There are two independent models of the arithmetic, and each checks the other.

- ``dv/att_tb/mxu_att_ref_model.sv`` is the transaction-level model in SystemVerilog (package
  ``mxu_att_ref_pkg``). It takes a descriptor address and a memory image and gives the descriptor
  check, the O rows to be written, the status and flags of a command without memory faults, and
  the set of rows the command may read. Its sums are exact wide integers, and every rounding is
  its own integer code. It builds the exp2 table from bounds and stops if an entry is not decided.
- ``dv/att_scripts/att_ref.py`` is the second model, in Python with fractions, NumPy and
  ml-dtypes for the FP8 decoding. ``dv/att_scripts/gen_att_cases.py`` writes 68 cases into
  ``dv/att_tests/cases/`` (every format combination, G = 1 to 8, both D, every page size, masks,
  special values, the scale and overflow cases, every descriptor error and its precedence) and
  fails if a rounding step never meets a tie.
- ``tb_att_ref_check`` reads those cases and compares the SystemVerilog model with them bit for
  bit: every O element, l and r of every row, the range rows, the flags, the report and the exact
  read set.

Top-level testbench
-------------------

``dv/att_tb/tb_att_top.sv`` holds the engine, an interface with port assertions and the test
classes of ``mxu_att_tb_pkg``.

- The LSU model keeps a sparse memory image, answers after a latency that is uniform in a range
  or fixed, in any order, at most one response a cycle, and drops ``i_mem_req_ready`` at random.
  Reads return memory as it stands in the cycle in which they are taken, and writes take effect in
  that cycle, so both follow request order. It faults chosen rows and drives ``i_mem_idle``.
- Every request is checked: alignment, at most 32 outstanding, no tag reused while outstanding,
  the request held until taken, and only rows that an unreported command may read (its
  descriptor, Q rows, the block-table rows of its pages, and the K and V rows of its tokens in
  range) or write (its O rows).
- The scoreboard predicts each command from the reference model when it is taken (a fenced
  command again once every earlier command has reported) and checks every O row written, that no
  row is written twice, and every report (id, status, cause, stream, address, flags) in order. It
  checks the stop rules of the interface: at most two requests of a command after its faulted
  response or after an abort, none after a reset until ``i_mem_idle``, and no O row of a command
  with a read fault.
- The environment checks the reset rules (outputs low in reset, both ready outputs high in the
  first cycle after it), ``o_idle`` against the commands in flight, and the abort rules (ready low
  until the last ABORTED report, and high again within 16 cycles of the last response).

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - one_block
     - 16 tokens, G = 8, D = 128, E4M3, FP32 output, fixed 4-cycle LSU; prints the latency
   * - many_blocks, within_page, one_token, unaligned
     - many blocks across pages of every size with scattered page numbers, a command inside one
       page, one token, start and end not aligned to 16
   * - g_sweep, d64, formats
     - G = 1 to 8, D = 64, every combination of Q, K and V format with FP32 and BF16 output and
       subnormal inputs
   * - back_to_back
     - 12 commands with the queue full, and requests of a command sent before the one ahead of it
       reported
   * - specials
     - NaN and infinity in Q, K and V rows of tokens in range and masked, a scale that overflows t
       (range flag and NaN row), an output that rounds to infinity (overflow flag), out_scale just
       below 2^126 with l = 1/2 and zero V elements
   * - regs
     - the register table after commands: ID, CAPS, CTRL, STATUS and every counter, with clears
   * - gating
     - the same commands with GATE_EN 0 and 1 give equal results and equal cycles from acceptance
       to report
   * - errors, errors_bounds
     - every descriptor rule alone at its boundary with the valid value beside it, a valid
       command behind each error, and an erroneous command read ahead behind a long one
   * - faults, faults_first, faults_last, faults_multi, faults_write, faults_prefetch
     - a faulted read of each stream on the first and last row, several faults with the oldest
       reported, faulted O writes, a fault while the next command's reads are out
   * - abort_queued, abort_desc, abort_stream, abort_writes, abort_between, abort_fault
     - abort in each phase, with a command taken in the first cycle the port is ready again
   * - fence_q, fence_kv, fence_bt, unfenced_q, unfenced_kv, unfenced_bt
     - a command writes O over the next command's Q rows, K and V rows or block-table row; with the
       fence the reader sees the new data and sends nothing early, without it old or new data is
       accepted row by row
   * - reset_traffic, reset_abort, reset_fault, reset_state
     - reset with many reads and O writes in flight, during an abort's drain and a fault drain,
       ``i_mem_idle`` held low after it, a command offered in the first cycle after it, and the
       reset values of the outputs from random initial state (Verilator is two-state, so this
       stands for the check that every control output is known after reset)
   * - random
     - random commands, latencies and backpressure, two seeds with aborts and a reset in the
       middle of traffic
   * - lsu_edges
     - LSU latencies of 1 to 3 cycles with backpressure, then latencies of 60 to 90 cycles, with
       all 32 tags outstanding at once
   * - stream_d128, stream_d64, stream_page16, back_to_back_16, latency_one_block,
       data_independence
     - the targets of the engine (Targets below)
   * - att_fence_write_rsp, att_fence_order, att_tag_reuse, att_reset_mid,
       att_two_faults_younger_first, att_abort_drain, att_late_write_fault
     - the counterexamples of the memory-protocol model's rejected rules, as the Attention engine
       memory-protocol model document describes them

Targets
~~~~~~~

Each target test fails below its target and prints its figure in a ``FIGURE`` line.

.. list-table::
   :header-rows: 1

   * - Test
     - Target
   * - stream_d128, stream_d64, stream_page16
     - K and V bytes read over the cycles from acceptance to report of one 4,096-token command at
       G = 8 (D = 128, D = 64, and 16-token pages), LSU latency uniform 4 to 30, at least 60 B/cycle
   * - back_to_back_16
     - 16 commands of 1,024 tokens at G = 8, D = 128, from the first acceptance to the last
       report, at least 56 B/cycle
   * - latency_one_block
     - a one-block command at G = 8, D = 128 with a fixed 4-cycle LSU reports at most 400 cycles
       after it is taken; the D = 64 figure is printed
   * - data_independence
     - the same command with zeros, NaNs, masked tokens and other pages takes the same cycles

Unit testbenches
----------------

Each unit bench has its own model of the unit's rules, or vectors from Python with fractions, and
fails if a planned case never occurs.

.. list-table::
   :header-rows: 1

   * - Bench
     - What it checks
   * - tb_att_cmd, tb_att_csr
     - every descriptor rule and cause, report order and timing, queue full, abort in each phase,
       reset in traffic; every register against a cycle model, and every value of the C header
       against the interface
   * - tb_att_walk
     - every request address and destination against a model of the address rule over every page
       size, D, G and unaligned range, the K-ahead-of-V order, block-table rows, slot reservation
       before request, stops, stub blocks, fence and grant backpressure, and the request rate
   * - tb_att_kvb
     - random rows in random order read back as slices, heads, closes, releases and flushes
   * - tb_att_mem
     - routing, tags, priority, the oldest-fault record with its retired-record case, read stop,
       flush and the drop after reset against a random LSU
   * - tb_att_qk
     - score vectors from Python: subnormal and largest inputs of both formats, mixed formats,
       cancellation, ties of s and of t, t overflow and subnormal, NaN and infinity in Q and K,
       masks, back-to-back blocks, gating on and off with equal results and cycles
   * - tb_att_smx
     - every exp2 table entry, ties of x, p and l, n = 16 and 17, range limits, masks, every size
       of m raise, rows at or above G, back-to-back blocks of two banks
   * - tb_att_pv, tb_att_out
     - PV lane vectors (special values, ties, O_old shifted by 0, 1, far and past the window, a
       zero window sum giving a subnormal or a signed zero), the whole unit over several commands
       with gating toggled; reciprocals and output rounding in FP32 and BF16, ties, overflow, the
       read-stop case, a bank finished before its reciprocals are ready, and backpressure
   * - tb_att_ref_check
     - the two reference models against each other

Mutants
-------

``make att_mutants`` plants the 30 one-line faults of ``dv/mutants/att_mutants.tsv`` (15 in control
logic, drawn with ``dv/mutants/draw.sh`` and ``BLOCK=att``) one at a time into a copy of the tree and
runs the unit bench named in each row. These are deliberate test bugs, and the RTL never carries
one. m17 and m26 of the first draw did not build and stay in the table as comments, and m31 and m32
replaced them. m22 widens a sign extension that the frame width truncates, and
``dv/mutants/att_m22_equiv.ys`` proves it equivalent, which is its waiver. m32 (a bank that
finishes while out cannot start it is never held) first survived, because tb_att_out always
gave the reciprocals time to finish, and the bench now finishes one bank early.

Gate-level check
----------------

``make att_gl`` is the engine's counterpart of ``make gl``. It runs through the same script
(``syn/gl/run.sh`` with ``BLOCK=att``) and takes the same steps (``GL_STEPS``), with its build in
``build/gl/att``. It is not part of CI.

- Yosys reads the full-size engine with read_slang and maps it to the slow-corner RVT libraries
  with the settings of ``make gl``. The RAM wrapper stays a black box, and the simulation puts the
  behavioural RAM behind it.
- The score cell, the PV lane and the output lane are kept as one module each, shared by their 128,
  16 and 16 instances, so each is mapped once. The rest of the engine is flat.
- Icarus runs the netlist with the platform's cell models and no delays. No flop or RAM word has
  an initial value, and the testbench drives only the ports.

The testbench ``dv/gl/tb_att_gl.sv`` checks the following:

- In every reset cycle, the first one before any clock edge included, ``o_cmd_ready``,
  ``o_done_valid``, ``o_reg_ready``, ``o_reg_rvalid`` and ``o_mem_req_valid`` are low. ``o_idle``
  is known once the reset has been clocked in.
- Both ready outputs are high in the first cycle after reset, and those five outputs and
  ``o_idle`` are known in every cycle after it.
- One command runs end to end, offered in the first cycle after reset: G = 4, D = 128, E4M3 Q and
  K, E5M2 V, FP32 output, tokens 32 to 63 on two 16-token pages, so the second block rescales the
  first. The LSU model answers after 6 cycles in request order and holds ready low one cycle in
  five.
- Every request taken has known fields and a free tag, a held request does not change, and the
  engine reads only the command's rows and writes only its O rows.
- The done report matches in every field, every row of the command is read, and each of the 32 O
  rows is written once and equals the reference model's row bit for bit.

While they are not valid, the command, the register request and the response are driven unknown.
The traffic loop gives up after 5,000 cycles, and the test prints one ``RESULT:`` line.

The command and its expected results are in ``dv/gl/att_gl_case.txt``, which
``dv/gl/gen_att_gl.sh`` writes. The script builds the command with the stimulus class of the
top-level testbench and runs the reference model in Verilator, because Icarus cannot compile the
model's classes. The file lists the command, the report, every row the command may read with its
data, and the O rows. ``make att_gl GL_STEPS=rtl`` runs the testbench on the RTL in Verilator with
assertions on. There the testbench also runs the reference model on the rows of the file, and it
fails if the file differs from the model.

The Icarus compile of the netlist needs about 10 GB. The simulation step stops with an error
unless ``GL_MEM_GB`` (12 by default for the engine) are free, so that it cannot push other jobs on
the machine out of memory.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - cells of the netlist
     - 1,080,496 with 64 RAM black boxes: 339,968 in the top module, and 2,518 in the score cell,
       20,583 in the PV lane and 5,556 in the output lane
   * - synthesis
     - 815 s and 1.3 GB, beside layout runs
   * - Icarus compile and run
     - 96 s and 9.7 GB, 272 s and 4.0 GB
   * - RTL run (``GL_STEPS=rtl``)
     - RESULT: PASS, the command reported 395 cycles after reset
   * - netlist run
     - RESULT: FAIL before the fixes below, every O word unknown

The netlist left reset as the checks require, and every control output stayed known. The command
ran as on the RTL: it was reported 395 cycles after reset, with the same 138 reads and 32 writes,
and every field of the report matched except the overflow flag, which was unknown. Every word of
the 32 O rows was unknown.

The unknown values came from four sources, each a value that silicon never uses but that
reaches a shift, an add or a shared accumulator in the netlist. Verilator, being two-state, cannot
show them, so we found them unit by unit. The ports of each unit were recorded from the RTL run of
``tb_att_gl``, and the unit's own netlist, synthesized with the settings of the check, was replayed
from them in Icarus from unknown state. The replays drove the inputs unknown wherever the full
netlist can hold an unknown value, such as data without a valid, an unwritten RAM word and the Q
rows at or above G.

.. list-table::
   :header-rows: 1

   * - Unit
     - Source
     - Fix
   * - ``mxu_att_pv_lane``
     - The old output of a first block is an unwritten O accumulator word. Its significand was
       cleared, but its exponent and sign still set the placement shift and the direct path.
     - The whole old word is cleared on a first block.
   * - ``mxu_att_smx``
     - ``l_r`` is unwritten before a bank's first block. The exponent of the old sum sets the
       alignment shift of the l update even though the old sum counts as zero.
     - ``l_old`` is zero on a first block.
   * - ``mxu_att_smx``
     - ``sum_r`` has no value before the first beat. The restart at group 0 did not keep it out of
       the first row's sums in the netlist, where the select is merged into the adder.
     - ``sum_r`` is reset.
   * - ``mxu_att_qk``
     - The Q rows at or above G are never loaded and give unknown scores. Their row sums pass
       through the same ``sum_r``, and two of the three smx variants we synthesized let them into
       the next block's first rows.
     - The Q slice of a row at or above G is read as zero.

None of the fixes changes a value at the engine's ports or any cycle timing. The scores, weights
and row sums of rows at or above G change, but they are never read out. With the fixes, the
replays of the PV lane (all 16 lanes), smx, out and the score cells give known values that equal
the RTL run for every row below G, and the out replay writes the 32 O rows of the case with a known
overflow flag. The replay of the qk netlist, with its score cells left out, loads known zero
slices for the rows at or above G from the first block on.

The full netlist with the fixes (1,080,368 cells, synthesis 814 s, compile 81 s and 9.7 GB,
run 165 s) still fails, with 657 errors. The command is reported 395 cycles after reset, as on
the RTL, and writes its 32 O rows, but from the second row of the command on, the K and V row
requests carry unknown address bits (the first at ``000000400X0010c0``), so only 66 of the 138
reads have known fields. The testbench prints the first 20 errors, all of them such requests.
The source of the unknown bits has not been found.

To make sure that the check can fail, we ran the RTL step on a copy of the case file with one bit
of an expected O word flipped. It failed on the comparison with the reference model and on that
word of the written row.

Not yet done
------------

- Line, branch and cover-point coverage of the engine is not collected. ``make coverage`` covers
  the MXU only.
- The engine has no formal proofs.
- Four of the engine's twelve units have no passing layout (Layout in the README).
- The full netlist fails the gate-level check with unknown address bits in its K and V row
  requests, after its four unknown sources on the way to the O words were fixed (Gate-level
  check).
