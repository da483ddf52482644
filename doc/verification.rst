Abiul-MXU verification plan
===========================

We check the unit at its ports against a transaction-level reference model, written from the
interface specification without reference to the RTL. The top-level testbench is class-based
SystemVerilog run in Verilator, with no UVM. Expected values come only from the model or from the
rules of the interface specification. Unit testbenches exist for the hardest units and are
described with those units.

Testbench
---------

``tb_top`` holds the clock, the reset, the full-size ``mxu_top`` and an interface whose clocking
block samples every output just before the clock edge and drives every input one time unit after
it. One loop in ``mxu_tb_env`` runs once a cycle: it reads the outputs of the cycle that just
ended, hands them to the models in a fixed order (LSU responses, done reports, issue, LSU request,
results, the issue handshake, flush, trap) and then plans the inputs of the next cycle. Tests run
as a second thread that pushes micro-ops and waits on the loop.

- The core model offers micro-ops in program order with random gaps, holds ``i_uop_valid`` until
  the op is taken, and gives every sent op a fresh id. It keeps each op until it is reported
  issued, and each LOAD and STORE until its done report. After a trap it flushes one to four
  cycles later, re-sends the faulted LOADs and STOREs oldest first with ``row`` set to their
  restart row, and then every op that was sent and not issued. A flush at any other time re-sends
  the discarded ops in the same way. Random flushes can be enabled per test.
- The LSU model keeps a byte memory, takes requests under a random ready, and answers each after a
  random latency (uniform 4 to 30 cycles by default), picking a random response among those that
  are due, so responses are reordered. Writes land in request order when they are taken, and a
  faulted write lands nowhere. Faults come from a per-address list (one access each, with an
  optional latency) or at a random rate. ``i_mem_idle`` is high when no request is held.
  Responses to requests taken before a reset are still sent, as a real LSU would, and the unit
  must drop them.
- The scoreboard feeds the reference model every issue and done report in the order the unit
  shows them. It matches every LSU request to the oldest issued LOAD or STORE whose next row has
  that address, and from the responses it computes the fault, restart row and cause that the done
  report must carry. Results are due exactly one cycle after the issue of their READC or CSRR and
  are compared on the bytes the model knows. At the end of each test every tile is stored to
  memory and FFLAGS is read, and every memory row written by the test or the unit is compared
  with the model.

Checks made in every test
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule of the interface specification
   * - each issue names the oldest accepted op that has not issued, and a flushed op never issues
     - in-order issue, flush
   * - every READC and CSRR result arrives in t+1 with its id and the model's data
     - issue and completion
   * - READC or STORE of a C issues no earlier than t+22 of an older MMA on it
     - issue and completion
   * - MMAs issue at least 16 cycles apart
     - issue and completion
   * - a LOAD issues with no older STORE incomplete, a STORE with no older LOAD or STORE incomplete
     - memory order
   * - CSRR and CSRW issue with no older memory op incomplete and no MMA before its t+21
     - issue and completion
   * - every LOAD and STORE sends rows start..15 in increasing order at base + r x stride, and
       store data equals the model's tile row
     - micro-ops, LSU contract
   * - each done report follows its last response and carries the lowest faulting row and its cause
     - faults, trap and replay
   * - nothing issues later than one cycle after the first fault response until a flush that
       follows the trap
     - faults, trap and replay
   * - the trap comes once, with no memory op outstanding, naming the oldest faulted op
     - faults, trap and replay
   * - ``o_idle`` is never high with an op queued or issuing, a memory op or MMA in flight, or a
       trap pending, and it is high at the end
     - ports
   * - request held until taken, no tag reused while outstanding, at most 32 outstanding
     - LSU contract
   * - no ready, request or report during reset, and no request before ``i_mem_idle`` was seen
     - reset

Tests
-----

Every test runs with a fixed seed from the test list, a cycle watchdog, and registers started
at random values (``+verilator+rand+reset+2``). Each prints one closing line,
``RESULT: PASS <test>`` or ``RESULT: FAIL <test> <reason>``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Covers
   * - smoke_int8
     - LOAD A, B and C0, one signed INT8 MMA, STORE C0
     - the INT8 path from issue through load, multiply and store
   * - rand_int8
     - 300 random LOADs, INT8 MMAs and STOREs of C with random strides, 20% issue gaps, 70%
       request ready, latency 4 to 30
     - chaining, tile hazards and memory order under reordering and backpressure
   * - rand_int
     - 400 random ops: INT8 and INT4 in every sign combination, ZERO, READC, CSRR, LOAD and STORE
       of all 12 tiles with random start rows, reserved ops
     - save and restore of every tile, reserved encodings
   * - reset_mid
     - reset while requests are outstanding, a chain is in the array and a STORE is half sent,
       with old responses still arriving; an op is offered in the first cycle after reset
     - reset in mid-traffic, reset gated on ``i_mem_idle``
   * - latency_22
     - per format, an MMA followed at once and late by a STORE of its C and by a READC of row 15
     - the 22-cycle latency (eager drain, design review DR-10)
   * - busy_97
     - 512 MMAs on preloaded tiles, 60% on the C of the previous op, random formats and signs
     - the 97% array-busy target (slot-based C hazard, DR-02)
   * - b2b_same_c
     - 32 MMAs on one C covering every ordered format pair
     - back-to-back issue exactly 16 cycles apart (DR-02)
   * - dbuf_stream
     - double-buffered loop, the next A tile is loaded while the array works on the current one
     - MMAs passing incomplete loads (DR-05), figures for array busy and port bandwidth
   * - load_bw
     - 64 LOADs in a row, latency 4 to 30
     - the 60 bytes per cycle load target
   * - int_corners
     - -128 x -128 across all K in INT8 and INT4 with every signedness, mixed-sign INT4, a format
       switch INT8 to INT4 to INT8 in a chain, a zero first K-slice after a non-zero op in every
       format with gating off and on, LOADs into a C tile under READC and STORE of the others
     - Booth's most negative digit, chain format switch, DR-01, DR-03
   * - fault_row15, fault_row0
     - a LOAD faulting on row 15 or row 0 with a dependent MMA, a STORE and an unrelated LOAD
       queued behind it, then RESTART, FAULT_INFO and STATUS read
     - precise restart, replay from the restart row, dependent op held
   * - fault_two
     - two LOADs fault, the younger fault response arrives last
     - one trap for the oldest, both replayed in order (DR-06)
   * - fault_pass_readc
     - a faulting LOAD, then READC C0, ZERO C0 and READC C0 that pass it
     - ops that issued are not replayed, each result checked once (DR-07)
   * - fault_restart_row
     - LOAD faulting on row 15, with a STORE and a LOAD behind it
     - unrelated memory ops start at row 0 after the trap, the replay at its restart row (DR-08)
   * - flush_offer
     - flushes in cycles with an offered op, with the queue full and with it nearly empty
     - the offered op is discarded and re-sent
   * - flush_fault
     - a flush in the cycle of each fault response, and a flush after a fault and before the trap
     - the freeze holds until a flush after the trap
   * - flush_issue
     - flushes three and two cycles before, in the decision cycle of, and in the issue cycle of a
       STORE behind an MMA
     - no op runs twice, an op reported issued in the flush cycle completes
   * - fault_soak
     - 400 random ops with random faults (1.5% of rows), random flushes and backpressure
     - replay and freeze in random combinations (DR-06, DR-07)
   * - store_overlap
     - STOREs with stride 0 and 32 under reordered responses, and a stride-32 STORE faulting on
       row 9
     - overlapping rows, highest row wins, restart of an overlapping STORE

Cover points
~~~~~~~~~~~~

The interface carries these cover properties. They are read from the coverage data of the
regression, and each must be hit at least once. The regression has not yet been run with coverage,
so the table gives the tests meant to hit each point.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit by
   * - flush with an offered op
     - flush_offer, fault_soak
   * - flush with a fault response
     - flush_fault
   * - flush in an issue cycle
     - flush_issue
   * - op offered to a full queue
     - busy_97, flush_offer
   * - request held by backpressure
     - rand_int8, rand_int, fault_soak
   * - request taken in a response cycle
     - load_bw, rand_int8
   * - trap, faulted done report
     - fault tests
   * - done report in an issue cycle
     - dbuf_stream, rand_int8
   * - reset ends with the LSU busy
     - reset_mid

Results
-------

The suite was run on the full-size design with the seeds of the test list, each test in under
80 seconds of wall time with six running at once. Fifteen tests pass. The other five fail in their
first LOAD after power-on, where the unit sends row 0 again with the same tag in every cycle. This
depends on the random register values at power-on, and all five pass when started from other
initial values (``+verilator+seed+1``). They stay in the suite and in the known-issues list.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - MMA issue to STORE or READC of its C, every format, at once and late
     - 22 cycles at most
     - 22 cycles (latency_22, initial values from ``+verilator+seed+1``)
   * - array busy, 512-op random MMA mix
     - at least 97%
     - 100.0% (busy_97)
   * - load bandwidth, latency uniform 4 to 30
     - at least 60 B/cycle
     - 61.9 B/cycle (load_bw)
   * - double-buffered loop, array busy and port bandwidth
     - none
     - 49.7% and 31.8 B/cycle (dbuf_stream)

Note that busy counts 16 cycles for each MMA over the span from the first MMA issue to 16 cycles
after the last. In dbuf_stream the LOAD of the next A tile may only start at t+15 of the MMA that
last read it, and it must complete before the next MMA on that tile, so two buffers hold the array
near half busy.

The power-on cycle is exempt from the check that report outputs are low in reset, because no
state exists before the first reset. Every later reset is checked from its first cycle.

Running
-------

The test list gives each test and its seed. A test is built and run from the repository root:

::

   verilator --binary --timing --assert -Wno-fatal -j 8 --top-module tb_top \
     -f rtl/mxu.f -f dv/tb/tb.f -Mdir build/top
   build/top/Vtb_top +TEST=smoke_int8 +SEED=1 +verilator+rand+reset+2 +verilator+seed+1

``+TRACE`` prints every port event, one line each. Tests that fail stay in the suite and are listed,
each with a reason, in the known-issues list beside the test list.

Gate-level check
----------------

``make gl`` synthesizes ``mxu_top`` at ROWS = COLS = 4 for ASAP7 and runs the netlist from unknown
state in Icarus Verilog. It belongs to the release run with ``make pnr`` and is not part of CI.

- Yosys reads the design with read_slang, maps it to the slow-corner RVT libraries with the
  settings of ``make synth``, and flattens it. The clock gate is the library ICG cell.
- The RAM wrapper ``mxu_ram_1r1w`` maps to fakeregfile macros in synthesis, and the macros have no
  simulation model. Synthesis therefore keeps the wrapper as a black box, and the simulation puts
  the behavioural model of the wrapper behind it.
- Icarus runs the netlist with the platform's cell models and no delays. No flop or RAM word
  has an initial value, and the testbench drives only the ports.

A 4x4 build has tiles of 4 rows, each still 64 bytes, so K stays 64 and a C tile holds the
top-left 4x4 corner of the full-size result. LOAD and STORE cover rows 0 to 3, and words 0 to 3 of
a C row are its elements.

The testbench ``tb_gl`` checks the following:

- In every reset cycle, the first one before any clock edge included, ``o_uop_ready``,
  ``o_mem_req_valid``, ``o_issued_valid``, ``o_done_valid``, ``o_trap_valid`` and
  ``o_result_valid`` are low.
- In every cycle after reset, those six and ``o_idle`` are known (neither X nor Z).
- One program runs end to end: LOAD A into tile 0, LOAD B into tile 1, LOAD C0, one INT8 MMA and
  STORE C0. The first op is offered in the first cycle after reset. The LSU model answers after
  6 cycles in request order and holds ready low one cycle in five.
- Ops issue in order with their ids, every LOAD and STORE reports done once without a fault, no
  trap or result appears, a held request does not change, and every address falls in the test
  window.
- The stored C words equal the expected rows of the case ``int8_booth_edges_su`` of the INT8
  vector file (signed A, unsigned B, Booth edge digits), taken at rows 0 to 3 and words 0 to 3.

While nothing is offered, ``i_uop`` and ``i_mem_rsp`` are driven unknown, and so is the data of
every STORE response, so that no idle input can hide an X path into control. The test prints one
``RESULT:`` line and ends with a non-zero status on failure. The run script fails on a missing
netlist, a netlist with initial values, a compile error or unexpected compiler message, a crash,
or a time-out (two hours for synthesis and one for the run by default).

Two Icarus limits apply. Icarus cannot parse the concurrent assertions of the behavioural RAM, so
it is compiled with SYNTHESIS defined, and it warns that it ignores three conditional timing paths
of the flop models, which a zero-delay run does not use. Icarus cannot parse the RTL either
(``inside`` and concurrent assertions), so ``make gl GL_STEPS=rtl`` runs the same testbench on the
4x4 RTL in Verilator, with assertions on, as a cross-check outside the default steps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured by ``make gl``
   * - cells of the 4x4 netlist
     - 227,387, of which 17,577 flops, 16 clock gates and 32 RAM black boxes (28,300 µm² of
       cell area without the RAMs)
   * - synthesis time
     - 919 s, with other jobs on the 8-core machine (abc takes about 80%)
   * - Icarus compile and run
     - 14 s and 15 s, 2.3 GB at compile
   * - result
     - RESULT: PASS, every op done and the unit idle 67 cycles after reset

The check has been run with one reset, one MMA case and no faults or flushes. The RTL cross-check
fails at 4x4 on the ``a_read_in_range`` assertion of the store buffer, which is listed in the
known-issues list. A Verilator build of the same testbench with SYNTHESIS defined, which leaves
the RTL assertions out, passes in the same 67 cycles as the netlist.

To make sure that the check can fail, we ran it on two planted faults, each in a copy. A copy of
the netlist whose ``o_idle`` flop holds its own output never leaves X, and the test fails on
``o_idle unknown`` from the first cycle after reset. A copy of the vector file with one expected
word changed fails on that word alone.
