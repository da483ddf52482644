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
  are due and inside the reorder window, so responses are reordered. Writes land in request order
  when they are taken, and a faulted write lands nowhere. Faults come from a per-address list (one
  access each, with an optional latency) or at a random rate on chosen rows. ``i_mem_idle`` is
  high when no request is held. Responses to requests taken before a reset are still sent, as a
  real LSU would, and the unit must drop them.
- The scoreboard feeds the reference model every issue and done report in the order the unit
  shows them. It matches every LSU request to the oldest issued LOAD or STORE whose next row has
  that address, and from the responses it computes the fault, restart row and cause that the done
  report must carry. Results are due exactly one cycle after the issue of their READC or CSRR and
  are compared on the bytes the model knows. At the end of each test every tile is stored to
  memory and FFLAGS is read, and every memory row written by the test or the unit is compared
  with the model.

Stimulus classes
~~~~~~~~~~~~~~~~

The random tests draw micro-ops, tile images and the behaviour of both models from three classes.
``mxu_tb_env`` holds one object of each (``item``, ``payload`` and ``cfg``), so covergroups can
sample the last draw. The older tests call ``$urandom`` directly and never randomize these
objects, and under the default configuration the LSU and core models make the same ``$urandom``
calls as before.

.. list-table::
   :header-rows: 1

   * - Class
     - Drawn by the solver
     - Filled afterwards
   * - ``mxu_tb_item``
     - op kind, format, signedness, tiles, start row, stride class, base class, dependency shape
     - the ``uop_t``, its base and stride, CSR address and write data, unused fields at random
   * - ``mxu_tb_payload``
     - fill kind and the rate of each FP class
     - the 16 rows of a tile image, in ``post_randomize`` with ``$urandom``
   * - ``mxu_tb_cfg``
     - LSU latency, reorder window, ready rate and bursts, fault rate and rows, core gaps and
       flush rate
     - nothing

Each mix in ``mxu_tb_item`` is a roll from 0 to 99, drawn with ``$urandom`` in ``pre_randomize``
and cut by percentages that a test can change. In a standalone run of 500 draws in Verilator
5.052 on a loaded machine, a call took about 150 ms with the rolls as rand fields and about 6 ms
with them drawn this way, and the rand rolls also skewed the mix. Each mix lives in its
own constraint block, and a test that constrains a field inline must turn that block off with
``constraint_mode(0)``, because the two would contradict each other and the call would fail. A
failed call fails the test.

.. list-table::
   :header-rows: 1

   * - Field
     - Default mix
     - Block
   * - ``kind``
     - MMA 40%, LOAD 18%, STORE 12%, ZERO 5%, READC 12%, CSRR 5%, CSRW 4%, reserved 4%
     - ``c_kind_mix``
   * - ``fmt``
     - INT8 35%, INT4 25%, E4M3 20%, E5M2 20%, for an MMA that does not follow the previous C
     - ``c_fmt_mix``
   * - ``dep``
     - of MMAs, 25% ``DEP_CHAIN`` (C and format of the previous MMA), 10% ``DEP_FMT_SWITCH`` (its
       C in another format), 15% ``DEP_READ_LOAD`` (A or B is the tile of the previous LOAD); of
       LOADs, 30% ``DEP_LOAD_READ`` (into the A or B of the previous MMA or the source of the
       previous STORE) and 10% ``DEP_C_ACCESS`` (into the C of the previous MMA); of READCs, ZEROs
       and STOREs, 35% ``DEP_C_ACCESS``. ``DEP_NONE`` excludes every one of these relations.
     - ``c_dep_mix``, ``c_dep_rules``
   * - ``a_tile``, ``b_tile``
     - A = B in 12% of MMAs
     - ``c_ab_mix``
   * - ``tile``
     - reserved tiles 12 to 15 in 3% of LOADs and STOREs, otherwise all 12 tiles
     - ``c_tile_mix``
   * - ``row``
     - LOAD and STORE from row 0 in 75%, otherwise any start row
     - ``c_row_mix``
   * - ``stride_class``
     - 0 (6%), 32 (10%), 64 (52%), wide of 96 to 1024 bytes or -64 and -128 (17%), page of 4032
       to 16,384 bytes or -4096 (15%)
     - ``c_stride_mix``
   * - ``base_class``
     - row-aligned (70%), 32 bytes off a row (10%), one to four rows below a 4 KiB boundary
       (15%), just below 2^64 so the rows wrap to 0 (5%)
     - ``c_base_mix``

Before a drawn LOAD is pushed, the test draws a payload and writes it into every byte of the
LOAD's rows that the model does not yet know. Known bytes are left alone, because a STORE that has
issued may still be on its way to them. ``mxu_tb_payload`` fills input tiles with random bytes,
the INT extremes (0x80, 0x7F, 0xFF, 0x00 and neighbours), zero K-slices or FP8 bytes by class, and
C tiles with random words, FP32 words by class or zeros. The FP classes are zero, subnormal,
largest finite (FP32 exponent 250 to 254), NaN and infinity, at rates of at most 25%, 20%, 8%,
0.2% and 0.3%.

The defaults of ``mxu_tb_cfg`` are the fixed values of the older tests. When it is randomized it
draws:

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Drawn range
   * - ``lat_shape``, ``lat_min``, ``lat_max``
     - uniform 4 to 30
     - uniform 4 to 30, or skewed with ``long_pct`` (5% to 25%) of responses over 4..6 to 40..80
       and the rest within 4 cycles of the minimum
   * - ``reorder_window``
     - 32
     - 1 (in order), 2, 4, 8 or 32 oldest open requests may answer
   * - ``req_ready_pct``, ``ready_burst_max``
     - 100%, 1
     - 40% to 100%, ready held for runs of 1 to 12 cycles
   * - ``fault_per_mille``, ``fault_rows``
     - 0, every row
     - 0 to 20 per 1000 requests on a random set of rows
   * - ``gap_pct``, ``flush_per_mille``
     - 0, 0
     - 0% to 30% gaps, 0 to 6 flushes per 1000 cycles

The block ``c_clean`` holds faults and flushes at zero, and the fault and reset tests turn it off.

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
   * - crand_mix
     - 500 drawn ops of every kind and format under a drawn LSU configuration, three seeds
     - every dependency shape, stride class and base class, INT and FP in one stream
   * - crand_fp
     - 400 drawn ops with E4M3 and E5M2 MMAs only, FP8 tiles and FP32 C tiles by class, two seeds
     - FP chains, format switches and special values under reordering
   * - crand_mem
     - 300 drawn MMAs, LOADs, STOREs and READCs, no 64-byte stride
     - zero, overlapping, negative and page-crossing strides, bases that wrap at 2^64
   * - crand_dense
     - 500 drawn MMAs, LOADs, STOREs, READCs and ZEROs with no gaps, a ready LSU and raised
       dependency shares (chain 40%, C access 60%), two seeds
     - slot and hazard timing when most ops depend on the one before
   * - crand_fault_flush
     - 400 drawn ops with faults (6 to 20 per 1000 requests on drawn rows) and random flushes,
       two seeds
     - replay, freeze and flush in random combinations
   * - crand_reset
     - four rounds of 120 drawn ops with a reset at a random point in all but the last, each round
       with its own LSU configuration, two seeds
     - reset under traffic with old responses still arriving, an op offered in the first cycle
       after reset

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
