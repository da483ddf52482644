Abiul-MXU verification plan
===========================

We check the unit at its ports against a transaction-level reference model, written from the
interface document without reference to the RTL. The top-level testbench is class-based
SystemVerilog run in Verilator, with no UVM. Expected values come only from the model or from the
rules of the interface document. The hardest units also have testbenches of their own, listed under
Unit testbenches.

Testbench
---------

``tb_top`` holds the clock, the reset, the full-size ``mxu_top`` and an interface whose clocking
block samples every output just before the clock edge and drives every input one time unit after it.
``i_scan_en`` is driven from ``bus.scan_en`` of the interface, which is low from time 0 and in every
test but scan_idle. One loop in ``mxu_tb_env`` runs once a cycle. It reads the outputs of the cycle
that just ended, hands them to the models in a fixed order (LSU responses, done reports, issue, LSU
request, results, the issue handshake, flush, trap) and then plans the inputs of the next cycle.
Tests run as a second thread that pushes micro-ops and waits on the loop.

- The core model offers micro-ops in program order with random gaps, holds ``i_uop_valid`` until
  the op is taken, and gives every sent op a fresh id. It keeps each op until it is reported
  issued, and each LOAD and STORE until its done report. After a trap it flushes one to four
  cycles later, re-sends the faulted LOADs and STOREs oldest first with ``row`` set to their
  restart row, and then every op that was sent and not issued. A flush at any other time re-sends
  the discarded ops in the same way. Random flushes can be enabled per test. A test can also
  queue a program that the core offers from the next reset on, so that its first op is offered in
  the first cycle after a reset of any length. In crand_reset the core offers the first op after
  a reset without a gap and draws no flush in the first cycle after the reset. It still makes the
  draws of those cycles and counts the ones that it overrode.
- The LSU model keeps a byte memory, takes requests under a random ready, and answers each after a
  random latency (uniform 4 to 30 cycles by default), picking a random response among those that
  are due and inside the reorder window, so responses are reordered. Writes land in request order
  when they are taken, and a faulted write lands nowhere. Faults come from a per-address list (one
  access each, with an optional latency) or at a random rate on chosen rows. ``i_mem_idle`` is
  high when no request is held. Responses to requests taken before a reset are still sent, as a
  real LSU would, and the unit must drop them. Ready is held low in reset unless a test lets the
  model draw it there too.
- The scoreboard feeds the reference model every issue and done report in the order the unit
  shows them. It keeps the issued LOADs and STOREs in issue order, and every LSU request must be
  the next row of the oldest of them that has rows left (the read or write at base + row x stride,
  with the model's tile row as write data). Any other request fails the test with the expected and
  the seen request, each request's tag is given to the op it was checked against, and responses
  are matched to their op by that tag. A reset drops the ops in flight and their tags.
  From the responses it computes the fault, restart row and cause that the done report must
  carry. Results are due exactly one cycle after the issue of their READC or CSRR and
  are compared on the bytes the model knows. The model also counts the ops accepted at the core
  port less those reported issued or flushed, and it gives a STATUS read the count as it stood
  at the start of the CSRR's issue cycle, less the CSRR itself, with busy set and freeze clear.
  The CSRR must be in that count, so a read that finds none is a model error and fails the
  test. Every bit of a STATUS read is compared. At the end of each test every tile is stored to
  memory and FFLAGS is read, and every memory row written by the test or the unit is compared
  with the model. A STORE cut by reset keeps in the model the rows that the LSU took and
  answered without a fault. Its rows that were never sent take back the bytes that they held
  before the STORE issued, and rows sent and not answered become unknown. Every row of such a
  STORE is compared at the end.
- The coverage object ``mxu_tb_cov`` samples the covergroups of the test plan. The scoreboard
  calls it at every issue (before the model takes the op) and every done report, and the loop
  calls it once a cycle with the port samples. Hazard waits are derived by applying the issue
  rules of the specification to the ops seen at the ports, and FP classes and flags come from the
  model's tiles. No RTL signal is read.
- The top-level testbench reads inside the unit in two places, both in ``tb_top``. These are the
  gate probe and the scan register probe, described under Clock gate probe and Scan register
  probe.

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

Each mix in ``mxu_tb_item`` is a roll from 0 to 99, drawn with ``$urandom`` in ``pre_randomize`` and
cut by percentages that a test can change. In a standalone bench of 500 draws in Verilator 5.052 on
a loaded machine, which is not kept in the tree, a call took about 150 ms with the rolls as rand
fields and about 6 ms with them drawn this way, and the rand rolls also skewed the mix. Each mix
lives in its own constraint block, and a test that constrains a field inline must turn that block
off with ``constraint_mode(0)``, because the two would contradict each other and the call would
fail. A failed call fails the test.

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
     - MMAs take 25% ``DEP_CHAIN`` (C and format of the previous MMA), 10% ``DEP_FMT_SWITCH``
       (its C in another format) and 15% ``DEP_READ_LOAD`` (A or B is the tile of the previous
       LOAD). LOADs take 30% ``DEP_LOAD_READ`` (into the A or B of the previous MMA or the source
       of the previous STORE) and 10% ``DEP_C_ACCESS`` (into the C of the previous MMA). READCs,
       ZEROs and STOREs take 35% ``DEP_C_ACCESS``. ``DEP_NONE`` excludes every one of these
       relations.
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

The figures in these checks are constants of ``mxu_spec_pkg`` taken from the interface document
(22 cycles from an MMA to a readable C, the result in t+1, 8 queued ops, four LOADs and STOREs in
flight and 32 outstanding requests), and the tests that aim at a drain beat take t+18 from the slot
table of the specification. No check reads these figures from the RTL packages, so a design that
moves one of them fails. ``tb_seq`` and ``tb_ldst`` take the same package.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule of the interface document
   * - each issue names the oldest accepted op that has not issued, and a flushed op never issues
     - in-order issue, flush
   * - every READC and CSRR result arrives in t+1 with its id and the model's data
     - issue and completion
   * - a STATUS read shows the ops accepted behind its CSRR before its issue cycle,
       busy set and freeze clear
     - registers
   * - READC or STORE of a C issues no earlier than t+22 of an older MMA on it
     - issue and completion
   * - MMAs issue at least 16 cycles apart
     - issue and completion
   * - a LOAD issues with no older STORE incomplete, a STORE with no older LOAD or STORE incomplete
     - memory order
   * - CSRR and CSRW issue with no older memory op incomplete and no MMA before its t+22
     - issue and completion
   * - LOADs and STOREs send their rows op by op in issue order, each op rows start..15 in
       increasing order at base + r x stride, and store data equals the model's tile row
     - micro-ops, LSU contract
   * - each done report follows its last response and carries the lowest faulting row and its cause
     - faults, trap and replay
   * - nothing issues later than one cycle after the first fault response until a flush that
       follows the trap
     - faults, trap and replay
   * - the trap comes once, with no memory op outstanding, naming the oldest faulted op
     - faults, trap and replay
   * - from the issue of a faulted LOAD or STORE until its replay reports done, no younger op
       issues that the replay would change (rule monitor)
     - faults, trap and replay
   * - ``o_uop_ready`` is low only when 8 ops were queued at the start of the cycle (rule
       monitor)
     - ports
   * - at most four LOADs and STOREs are issued and not reported done (rule monitor)
     - memory path and faults in the specification
   * - a LOAD into an input tile issues no earlier than t+15 of the last MMA that reads it, and
       a writer of the source of a STORE after the STORE's last response (rule monitor)
     - issue and completion, where requests meet
   * - ``o_idle`` is never high with an op queued or issuing, a memory op or MMA in flight, or a
       trap pending, and it is high at the end
     - ports
   * - ``o_idle`` follows that rule in the first reset cycle, is high from the second, and stays
       high after reset until an op is accepted
     - reset
   * - request held until taken, no tag reused while outstanding, at most 32 outstanding
     - LSU contract
   * - no ready, request or report during reset, and no request before ``i_mem_idle`` was seen
     - reset

Clock gate probe
~~~~~~~~~~~~~~~~

Gating changes no result and no cycle, so the ports cannot show it. ``tb_top`` therefore reads the
enable of the accumulator clock gate of every cell (``i_en`` or ``i_test_en`` of ``u_acc_gate`` in
each ``mxu_pe``) through the hierarchy, and a second interface, ``mxu_tb_gate_if``, samples the 256
enables just before every clock edge, as the port interface does. A gate is closed in a cycle when
its enable is low at the edge that ends the cycle. Nothing is added to the RTL for the probe.

The monitor ``mxu_tb_gate_monitor`` works out the gate of every cell in every step when an MMA is
reported issued, from the model's A and B tiles and CFG, and never from the unit. The rule comes
from the Arithmetic section of the specification and the CFG register of the interface document:

- With GATE_EN clear, every cell is clocked in every step.
- With GATE_EN set, a cell is gated in a step that adds nothing, where every product of the
  step has a zero operand (an INT8 byte or INT4 element of value zero, or an FP8 +0 or -0). A
  zero Booth digit isolates its row, and DR-01 of the design review counts a zero K-slice of A as
  one with only zero digits, so a zero in either operand gates. A product of two nonzero operands
  keeps the clock running, even when the sum of the step cancels.
- Step 0 of a chain is always clocked. An INT op that issues exactly 16 cycles after an INT op of
  the same format on the same C continues that chain (Accumulator chains), and every other MMA
  starts one.
- Step s of an MMA issued in t runs in t+2+s (Array pipeline and slots), so the sample at the edge
  that ends t+2+s is compared.
- A CSRW of CFG reaches the gates before the first step of any op behind it, so the CFG of the
  model at the MMA's issue applies to all of its steps.

The specification does not say what a NaN or infinity enters the array as. A step whose products
are all zero except ones that pair such a value with a nonzero operand is therefore left
unchecked and only counted. The same holds for a byte that the model does not know.

Every sample of a step is compared cell by cell, and the first cell that is closed where it should
be open, and the first that is open where it should be closed, each fail the test. The monitor
also counts, per cell, the steps in which the gate was closed and the steps in which the rule
closes it, and the pass summary requires the two counts to agree for all 256 cells and prints
them. The tests turn the probe on and read its counts per pass:

.. list-table::
   :header-rows: 1

   * - Test
     - Required of each pass, besides the cell-by-cell comparison
   * - fp_gating, int_corners, review_gating, num_gating
     - some step of some cell was clocked. With gating off no cell was gated and none was due
   * - review_gating
     - with gating on some cell step was due to be gated (the A zero and B zero cases)
   * - num_gating
     - with gating on at least 14 x 256 cell steps were due to be gated, and the unchecked steps
       are exactly the diagonal cells whose A holds a NaN or infinity in their own step (3 in
       E4M3 and 5 in E5M2)

The four tests keep their comparisons of results and cycles between gating off and on.

To show that the check can fail, we planted a deliberate test bug in a copy of the tree, never in
the product. In the copy, the ``i_gate_en`` connection of the cells in ``mxu_arr`` is tied high
for PE row 0 and low for PE row 1. The row copies of the enable are untouched, so the assertion
``a_row_gate_en`` does not fire, and no result or cycle changes. We built the copy with the test
script and ran the four tests at their listed seeds. The copy was taken before a last change to
the wording of the failure messages.

.. list-table::
   :header-rows: 1

   * - Run
     - Gating off, cell steps gated against expected
     - Gating on, cell steps gated against expected
     - Result
   * - fp_gating.33
     - 0 against 0
     - 0 against 0
     - pass
   * - int_corners.19
     - 32 against 0
     - 480 against 512
     - fail
   * - review_gating.121
     - 3,040 against 0
     - 45,600 against 48,640
     - fail
   * - num_gating.116, E4M3 (E5M2 alike)
     - 240 against 0
     - 3,478 against 3,717
     - fail

Each failing run named a cell of row 0 that was gated with gating off and a cell of row 1 that was
clocked in a step that adds nothing, and only those two rows differed from the rule. fp_gating
cannot see the fault, because every zero K-slice of its stimulus falls in step 0 of an FP op,
which always loads. Its probe checks only that no cell is gated there or in a step with a
product.

Scan register probe
~~~~~~~~~~~~~~~~~~~

While ``i_scan_en`` is high, every gated register of the array must load its D input in every
cycle (Scan enable in the interface document). The ports cannot show this either, so ``tb_top``
places one ``mxu_tb_reg_probe`` beside every such register. The probe reads the D input, the
register and its gated clock through the hierarchy, and for each clock edge it gives three flags:
the register holds the D input of that edge, that D input differed from the register, and the
number of rising edges of the gated clock at that edge. The flags and ``bus.scan_en`` are carried
on ``mxu_tb_gate_if`` and sampled just before every clock edge, like the gate enables. Nothing is
added to the RTL for the probe.

.. list-table::
   :header-rows: 1

   * - Register
     - At full size
     - D input
     - Gated clock
   * - A operand register (``g_a_reg[row].opnd_r``)
     - 16
     - ``i_a_opnd[row]`` of ``mxu_arr``
     - ``opnd_clk`` of the row
   * - B operand register (``g_b_reg[col].opnd_r``)
     - 16
     - ``i_b_opnd[col]`` of ``mxu_arr``
     - ``opnd_clk`` of the column
   * - odd-row drain copy (``odd_r``)
     - 128
     - ``o_pe`` of the odd cell of its pair
     - ``drain_clk``
   * - ``sum_r`` of each cell
     - 256
     - ``sum_nxt``
     - ``acc_clk``
   * - ``carry_r`` of each cell
     - 256
     - ``carry_nxt``
     - ``acc_clk``, shared with ``sum_r``

That makes 672 registers on 416 gated clocks. The drain and accumulator probes take their widths
from ``mxu_pkg``, because Verilator takes no parameter from a name inside a generate block of the
unit. ``tb_top`` therefore compares those widths with the registers at time 0, and a scan test
fails if one differs. Only scan_idle (Scan test) reads the flags.

Tests
-----

Every test runs with a fixed seed from the test list, a cycle watchdog, and registers started
at random values (``+verilator+rand+reset+2``). Each prints one closing line,
``RESULT: PASS <test>`` or ``RESULT: FAIL <test> <reason>``. ``tb_top`` selects the test from one
table, and a name that is not in it, or that builds a test of another name, fails the run.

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
       with old responses still arriving, and an op offered in the last reset cycle
     - reset in mid-traffic, reset gated on ``i_mem_idle``, the op taken in the first cycle after
       reset
   * - latency_22
     - per format, an MMA followed at once and late by a STORE of its C and by a READC of row 15
     - the 22-cycle latency (eager drain, design review DR-10)
   * - busy_97
     - 512 MMAs on preloaded tiles, 60% on the C of the previous op, random formats and signs.
       The test counts the MMAs on the C of the previous op and those that continue an INT chain,
       and fails unless both kinds and independent MMAs are present
     - the 97% array-busy target (slot-based C hazard, DR-02)
   * - b2b_same_c
     - 32 MMAs on one C covering every ordered format pair
     - back-to-back issue exactly 16 cycles apart (DR-02)
   * - dbuf_stream
     - double-buffered loop, the next A tile is loaded while the array works on the current one
     - MMAs passing incomplete loads (DR-05), figures for array busy and port bandwidth
   * - load_bw
     - 64 LOADs in a row, latency 4 to 30. The LSU model counts the latency that it draws for each
       request, and the test fails unless every value from 4 to 30 and no other was drawn, with a
       mean between 16 and 18 cycles
     - the 60 bytes per cycle load target
   * - int_corners
     - -128 x -128 across all K in INT8 with every signedness and -8 x -8 in INT4 signed and
       mixed, mixed-sign INT4, a format switch INT8 to INT4 to INT8 in a chain, a zero first
       K-slice of A after a non-zero op in every format with gating off and on, LOADs into a C
       tile followed by READCs and a STORE of the others. The STORE waits for the LOAD by the
       memory order, and the READCs meet its rows only by chance
     - Booth's most negative digit, chain format switch, DR-01, the clock gate of every cell in
       the gating runs (gate probe)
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
   * - fp_random, fp_vectors
     - random FP8 MMAs in both formats, and every case of the generated vector files run through
       the unit
     - FP8 products, exact sums, rounding, special values and flags
   * - fp_gating, fp_format_switch
     - a zero first K-slice after a non-zero FP op, run once with gating off and once with it on
       (fp_gating), and INT to FP to INT on one C in the middle of a chain
     - identical results and timing with gating (the READC data, the issue cycle of every MMA and
       READC and every result cycle, counted from the first MMA of each run), the clock gate of
       every cell in both runs (gate probe), chain breaks on a format change
   * - csr_reset, csr_access, csr_fflags, csr_order
     - register values after reset, access to every register and read-only field, sticky flags,
       and CSR ops behind older work
     - registers, CSR issue order, and in csr_reset the first CSRR after a reset under traffic
       taken in the first cycle after it
   * - csr_status
     - STATUS read alone, behind an MMA, with one op and with seven ops behind it, with the
       queue full and two more offered, four reads in a row, one op offered so that it is taken
       before, in and after the issue cycle of the read, and a flush before, in and after that
       cycle
     - the STATUS count at the start of the issue cycle
   * - replay_flush_early, replay_war_short, replay_store_load, replay_two_faults_younger_first
     - the protocol-model counterexamples replayed at the ports
     - flush before the trap, WAR with the shortest LSU latency, STORE then LOAD of one row set,
       two faults with the younger first
   * - order_two_loads
     - pairs of LOADs from one base (same stride, strides 64 and 128, start rows 0 and 8, stride 0
       beside stride 64, an input tile beside a C tile, stride 0 on both), and three LOADs from one
       base with one access to a shared row faulting
     - requests that are the next row of two ops, fault attribution among them
   * - order_load_store
     - a LOAD, a STORE and a LOAD on one base with equal and with different strides, a STORE of a C
       tile followed by LOADs from its base, and the STORE faulting on row 3
     - memory order on one address, replay of the STORE before the younger LOAD
   * - cover_all_tags
     - six LOADs under an LSU latency of 60 to 90 cycles
     - all 32 tags in flight, no tag reused while outstanding
   * - cover_reserved_tiles
     - LOAD and STORE of tiles 12 to 15 at several start rows between ordinary ops
     - reserved tiles issue and have no other effect
   * - cover_flush_trap
     - a LOAD faulting on row 15, with a flush placed 0 to 9 cycles after the faulting response
     - a flush in the trap cycle keeps the freeze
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
     - 500 drawn MMAs, LOADs, STOREs, READCs and ZEROs with no gaps, request ready in at least
       90% of cycles and raised dependency shares (chain 40%, C access 60%), two seeds
     - slot and hazard timing when most ops depend on the one before
   * - crand_fault_flush
     - 400 drawn ops with faults (6 to 20 per 1000 requests on drawn rows) and random flushes,
       two seeds
     - replay, freeze and flush in random combinations
   * - crand_reset
     - four rounds of 120 drawn ops with a reset at a random point in all but the last, each round
       with its own LSU configuration, two seeds. The first op of a round is offered in the first
       cycle after the reset
     - reset under traffic with old responses still arriving, the first op after reset taken in
       the first cycle after it
   * - crand_status
     - 400 drawn ops with CSRRs at 15%, every one of them a STATUS read, under a drawn LSU
       configuration with up to 6 faults per 1000 requests and up to 3 flushes per 1000 cycles
     - STATUS at every queue depth in traffic, at least 30 reads over at least three counts
   * - drain_reuse
     - rounds of MMAs issued exactly 16 cycles apart, each C tile read back by READC or STORE
       after the round: per format, one op on each C tile and then C0 again, INT8 and INT4 chains
       whose drains fall 16 cycles apart, and a round of mixed formats. Operands are drawn so that
       no two rows of a result column are equal.
     - every drain register loaded again 16 cycles after its last use, both beats written to
       their own C rows (DR-13)
   * - reset_beat0, reset_beat1
     - reset asserted in beat 0 (t+18) or beat 1 (t+19) of an INT8 drain, with a LOAD whose
       responses (one faulted) arrive after reset and an MMA, a STORE and a READC queued, then a
       program offered from the first cycle after reset: every CSR read, ZERO C1, LOAD C2, an
       INT8 chain on C1 and an INT4 op on C2, C1 read, C2 stored and FFLAGS read
     - CSRs at their reset values, no trap or flag from the cut drain or from dropped responses,
       ``i_mem_idle`` honoured, a correct next drain (DR-13)
   * - reset_sweep, reset_sweep_1, reset_sweep_long
     - a fixed program cut by a reset at every cycle from its first offer to four cycles past its
       end, with resets of 2 to 4 cycles (reset_sweep), of one cycle (reset_sweep_1) or of 5 and
       16 cycles in turn (reset_sweep_long). The
       program writes and reads CFG, runs an E4M3 MMA on a C of 2^24 and signalling NaNs, reads
       C0, stores an input tile, loads a tile with a faulted row and a slow row, and reads FFLAGS
       and the MMA's C. The LSU draws ready in reset, every second round holds the
       old responses until the last reset cycle, and some rounds flush in every reset cycle (the
       last one included) or in the first cycle after it. The next program is offered from the reset on and starts with
       a CSRR of FFLAGS, a CSRW of CFG, a LOAD, or a ZERO and a STORE of that C, in turn.
     - the first op after reset taken in the first cycle after it, no report of a cut op after
       reset, every register at its reset value and no trap after reset, whatever was in flight.
       The test fails unless its rounds hit a request held across the reset edge, a result due in
       the first reset cycle, a fault freeze and an open trap, a half-sent STORE, the MMA in the
       array and in its drain, a flush in the last reset cycle, and old responses in reset and in
       the first cycle after it
   * - reset_mma_t1_int8, reset_mma_t1_e4m3, reset_mma_t9_int8, reset_mma_t9_e5m2
     - an MMA on C0, with a second MMA on C0 and a READC queued behind it, cut by a two-cycle
       reset from t+1 (the cycle after its issue report) or from t+9, in INT8 and in an FP8
       format, with CFG and FFLAGS set and, in FP8, a signalling NaN in every row of C0. The
       program after the reset is offered from its first cycle and starts with a LOAD, a CSRW of
       CFG, a ZERO or a CSRR of FFLAGS, in the order of the names. It reads every register,
       loads new images into tiles 0, 1, C0 and C2, runs the same MMA, reads every row of C0,
       stores C0 and reads FFLAGS
     - the first op after reset taken in the first cycle after it, no cut op issued, every
       register at its reset value, no trap or flag from the cut MMA, the first READC behind the
       new MMA at its t+22, and C0 of the new MMA against the model, which must know every word
       of it
   * - reset_cut_int8, reset_cut_int4, reset_cut_e4m3, reset_cut_e5m2
     - the cut of reset_mma in one format, once for every first reset cycle from the MMA's issue
       cycle t to t+22 (23 rounds). The reset lasts 1, 2, 3, 5 or 16 cycles, and the first op
       after it is a LOAD, a CSRW of CFG, a ZERO or a CSRR of FFLAGS, both in turn, shifted by
       the format so that the four tests give every offset four lengths. A ZERO offered first
       clears C0, the tile of the cut MMA, and a STORE and a READC of C0 follow it. From t+17
       the chained MMA has issued as well, so the reset also cuts it in the array
     - the checks of reset_mma at every cycle of the 22-cycle latency in every format. A reset in
       the issue cycle leaves the MMA unreported, and the chained MMA issues at exactly t+16 when
       the reset comes after that cycle and never otherwise
   * - reset_mem
     - three overlapping LOADs, one with a faulted row, and two STOREs behind them, under request
       ready in 40% of cycles (bursts of up to 6) and latencies of 4 to 40 cycles, cut by a reset
       in each of about 40 rounds. Resets last 1, 2, 3, 5 or 16 cycles in turn. The LSU
       answers as drawn, holds every response from the first offer to the first cycle after the
       reset (so that all 32 tags are outstanding), or holds them from the first reset cycle to
       8 cycles after the reset, also in turn. The first reset meets the first offer. Rounds that
       hold every response are cut at points spread over the traffic and placed by the seed, two
       rounds are cut two cycles after the faulted response, and the others 2 to 22 cycles
       after the first STORE request, drawn by the seed. The STORE destinations hold known bytes. The program after the reset starts as in
       reset_sweep, then loads the three cut tiles from new data and stores them and C0. When it
       starts with a ZERO of C1, the tile of a cut LOAD, the STORE of C1 behind the ZERO reads
       the tile while old responses of that LOAD still arrive. Two seeds
     - no request before ``i_mem_idle`` is seen after reset, no old response taken (no report
       from one, and the stored tiles match the model, which must know every stored row), the
       first op taken in the first cycle after reset, every register at its reset value and no
       trap after reset, and the rows of a cut STORE against the model. The test fails unless its
       rounds hit a request held across the reset edge, all tags outstanding, a LOAD and a STORE
       partly sent, a fault freeze, responses in reset and in the first cycle after it,
       ``i_mem_idle`` both high and low in that cycle, old responses of C1 behind a ZERO of C1,
       every reset length and every first op. It also fails unless more than half of its rounds
       cut a STORE inside its rows and some row that a cut STORE never sent was compared
   * - flush_chain_int8, flush_chain_e4m3
     - two MMAs on C0 offered back to back, run once without a flush and then once for each
       flush cycle from the first offer to four cycles past the second issue, with C0 read back
       after every run
     - every op reported issued exactly once, nothing issues in the cycle after a flush, a flush
       in the cycle that selects the second op delays it, and C0 matches the model whether the
       chain is cut or not (DR-17)
   * - meet_store_source
     - a STORE of C0, C1, C2 and of an input tile whose last response faults, with an MMA, a ZERO
       or a LOAD into its source queued right behind it
     - the writer waits for the STORE, and the replay from the restart row stores the tile as it
       was before the writer
   * - meet_c_order
     - on one C tile: a LOAD at the shortest latency behind an MMA or a chain, of all rows and from
       row 8, a ZERO behind an MMA, and a ZERO, an MMA and a READC behind a slow LOAD, then a LOAD
       into another C whose rows land during an MMA's write-back
     - program order on an accumulator tile, load rows beside a drain
   * - meet_two_loads
     - two LOADs into one tile, the older with slow rows and the younger at the shortest latency,
       into an input tile and a C tile, with the younger from row 8, from row 15 or at stride 0
     - the younger waits for the older, and its rows win
   * - meet_queue_full
     - an MMA held at the head by a LOAD of 200-cycle rows, with 12 ops offered behind it
     - the queue holds exactly 8 ops, and ready is low only when it is full
   * - meet_flush_issue
     - READC, CSRR, ZERO, CSRW, LOAD and STORE each behind an MMA on C0, run without a flush and
       with a flush in the cycle before, of and after their issue
     - an op reported issued in the flush cycle runs once, and a selection in the flush cycle is
       cancelled
   * - meet_freeze_chain_int8, meet_freeze_chain_e4m3
     - two MMAs on one C beside a LOAD of another tile whose last response faults, placed in each
       cycle from t+11 to t+18 of the first MMA
     - the freeze against the issue of a chained op, C whether the chain is cut or not
   * - meet_csr_fault
     - CSRRs of STATUS, RESTART, FAULT_INFO and FFLAGS right behind a LOAD whose last response
       faults, on four restart rows
     - a register read behind a faulted op returns the registers of that fault
   * - meet_drain_neighbour
     - an INT8 MMA, an E4M3 MMA or an INT4 chain on C0, with a ZERO, STORE, LOAD or READC of C1
       placed so that it issues, or its rows arrive, from t+12 to t+25 of the last MMA, and both
       C tiles read back. The test fails unless every kind met both drain beats
     - ops on another C tile in the drain beats, C1 checked against the rows the test wrote as
       well as against the model
   * - meet_done_port
     - two LOADs into input and C tiles, each waiting for its last row, with the two last
       responses in one cycle (the LSU model sends one of them a cycle later), up to four
       cycles apart with the older first or up to two with the younger first, and a fault on
       neither, either or both of them
     - both done reports arrive in the order of the last responses, one trap for the older
       faulted op, both tiles stored and checked against their images
   * - corner_booth_min
     - -128 x -128 over all K in INT8 and -8 x -8 in INT4, in all four signedness modes on C tiles
       whose words sit next to 2^31, then a chain of six such ops on one C with the signedness
       changing at every op and the format twice
     - Booth's most negative digit and INT32 wrap, checked against the closed-form sum as well as
       the model, the chain issued 16 cycles apart
   * - corner_chain_switch
     - three back-to-back runs on one C: INT8 chain, INT4 chain, INT8 chain, then a format switch
       at every op, then an INT8 chain broken by one E4M3 op
     - a format switch in the middle of a chain, each run issued 16 cycles apart, every C row
       known to the model and read back
   * - corner_fault_row15
     - a LOAD of an input tile faulting on row 15 with two MMAs that read the tile as A and as B, a
       STORE of the tile and an unrelated LOAD queued, and a LOAD of a C tile faulting on row 15
       with a READC of row 15, an MMA on that C and its STORE queued, each once at random latency
       and once with row 15 answered last
     - no reader of the tile issues before the replayed LOAD is done, RESTART and FAULT_INFO
       against the specification, the dependent results known to the model
   * - corner_latency_data
     - per format, a READC of row 15 and a STORE of C pushed right behind an MMA whose finite
       operands change at least 12 words of row 15
     - the 22-cycle latency with data that would show a row read before its write-back
   * - review_gating
     - gating off and then on, in every format, an MMA on C1 right behind a nonzero MMA on C0,
       where C1's op has a zero first K-slice in A, in B or in both, or an all-zero A or B, and
       in INT a chained op behind it. Every row of C1 is read after each case
     - step 0 loads zero whatever its digits (DR-01), results and cycles equal with gating on,
       the clock gate of every cell in both passes (gate probe)
   * - review_c_port
     - a LOAD into each C tile, and one from row 8, with 48 READCs of the other C tiles behind
       it. The test fails unless a READC issued in every cycle from the first load response to
       three cycles past the last
     - load row writes and C row reads of other tiles in the same cycles (DR-03)
   * - review_mem_pass
     - MMAs, READCs and ZEROs behind a LOAD of an input tile and behind STOREs of an input and
       a C tile whose rows take 60 cycles, then a double-buffered loop of 16 MMAs at a fixed
       LSU latency of 20 cycles
     - each of those ops, and each MMA of the loop, issues before the older memory op just
       ahead of it reports done (DR-05)
   * - scan_idle
     - ``i_scan_en`` raised for 32 clock edges in four idle windows, after the power-on reset,
       after a reset in the steps of an MMA, after an MMA and after a LOAD, then INT8, INT4 and
       E4M3 MMAs, some on tiles written before a window, a READC of every C row and a STORE of
       C2
     - every gated register of the array loads its D input on one edge of its gated clock at
       every scan edge (scan register probe), the outputs held and ``o_idle`` high through each
       window, and exact results after it (DR-24)
   * - fast_lsu
     - every LSU response, the preload included, 1 to 3 cycles after its request: seven LOADs
       into a C right behind an MMA or chain on it (all four formats, first rows 0, 8 and 15),
       at each latency a LOAD into the A tile of an MMA, a one-row LOAD with its reader behind
       it, two LOADs into one tile, a STORE then a LOAD of the same rows, six one-row LOADs in a
       row and a LOAD and a STORE faulting on row 0, then two drawn streams of 120 ops, the
       second with faults and flushes
     - every C row against the loaded image and the model, tag and context reuse at the
       shortest latencies, and latencies 1, 2 and 3 all seen and no other
   * - addr_bits
     - twelve fixed shapes (odd bases, strides of 1, -1, 2^31, 2^32 +/- 64, 2^40 and 2^63, rows
       crossing 2^47 and wrapping past 2^64) and three batches of 12 random 64-bit shapes, each
       batch loading every tile and storing it 1 GiB higher
     - the stored bytes against rows at base + r x stride modulo 2^64, a later row and a later
       STORE winning, and every request address
   * - csr_map
     - after one LOAD fault (tile 3, row 6, cause 5), CSRW of 0xA5C369E5 and then of its
       complement to every address from 0x000 to 0xFFF, each followed by a CSRR of that address.
       The unlisted addresses go in blocks of 64, with CFG and FFLAGS set to the complement of
       the value before each block and all six registers read after it. The registers of the
       table come last, one at a time, with all six read after every write
     - every read against the model and against the register table: 0 at an unlisted address,
       ID at 0x04101010, CFG and FFLAGS as their own last write left them, RESTART and
       FAULT_INFO from the trap, STATUS with busy and its count, and every address written and
       read twice
   * - idle_timing
     - one case at a time on a unit idle for at least four cycles: an MMA in each format, two
       chained MMAs on C1, a ZERO, a CSRW of CFG, a CSRR of ID and a READC, a LOAD and a STORE
       at fixed LSU latencies of 4 and 25 cycles, a LOAD faulting on row 9 with nothing behind
       it, a LOAD faulting on row 2 with a CSRR queued behind it, and an MMA with a CSRR behind
       it that is flushed while queued at t+5 and at t+21
     - ``o_idle`` low from the cycle after the accept and high first in exactly the cycle that
       the table of Issue and completion gives (t+22 of the last MMA, t+1, t+2, one cycle after
       the last done report, one cycle after the trap, and one cycle after the flush when an op
       was queued at the trap), high from the trap to the cycle after the core's flush when
       nothing is queued, issue no earlier than two cycles after the accept, and the flushed
       CSRR never issued

Every drain test checks its C tiles against the reference model and first requires that the
model knows every word it compares.

Arithmetic tests
~~~~~~~~~~~~~~~~

The num tests aim at the corners of the Arithmetic section of the interface document. The expected
values of num_model and num_vectors come from ``dv/scripts/gen_num_cases.py``, another
implementation of that section, written apart from both the reference model and ``gen_cases.py``. It
decodes FP8 and FP32 from their bit fields alone, without ml-dtypes, sums the products and C exactly
in Python fractions and rounds once to nearest even with its own rounding code. The other num tests
compare the unit with the model, whose dot products num_model checks against the script, and check
their key words against closed forms as well. The script writes two files into ``dv/tests/cases``:

- ``num_elements.txt``, one output element a line (A row, B row, C word, expected word and
  flags), 1,992 elements in all formats
- ``num_mma.txt``, 32 whole-tile cases in the format of the other vector files

The elements cover every mix of NaN input, infinity times zero, infinities of one or both signs and
NaN times infinity against C of each class, exact zeros from -0 products and from cancelled maxima
against C of +0 and -0, sums that fall exactly half a unit from an FP32 value and just off it, C at
a power of two or one unit below it with a sum that crosses the binade edge, a sum of a power of two
and half a unit with a C wholly below the rounding point, C at the largest finite and the smallest
normal and subnormal values, random rows, and INT8 and INT4 extremes in every signedness against C
next to 2^31. ``gen_num_cases.py --check`` recomputes any vector file. On this tree it agreed with
every case of the four MMA vector files of ``gen_cases.py`` (75 cases) and of ``num_mma.txt`` (32
cases), and the script run with its defaults wrote both of its files again byte for byte.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Covers
   * - num_model
     - every line of ``num_elements.txt`` through the model's FP and INT dot products
     - the reference model against the specification, apart from the unit
   * - num_vectors
     - every case of ``num_mma.txt`` through the unit with FFLAGS cleared before it, the stored C
       and FFLAGS compared with the file: rows of one class each crossed with C by class, ties
       to even across a tile, binade edges, sticky C, sparse and dense random tiles, tiles of
       drawn element cases, and INT extremes in all four signedness modes
     - the unit against the independent file, and against the model through the scoreboard
   * - num_chain
     - 16 back-to-back E4M3 and E5M2 ops on one C, each adding exactly 1 to C of 2^24 plus an
       even offset, an INT result read as FP32 by an FP op (sums that land on +inf, -inf, a
       signalling and a quiet NaN, -0 and the smallest normal), FP results read by INT ops in
       a chain, zero signs across ops, and 1,040 chained unsigned 255 x 255 INT8 ops
     - one rounding per FP op (closed form 2^24 rounded to even, not 2^24 + 16), C handed
       between formats, NaN in C, exact zero signs, an INT chain that wraps 2^32 inside the
       accumulator (closed form)
   * - num_gating
     - per FP format, one op run with gating off and on, where B row c is zero outside K-slice
       c and A row r holds infinity, NaN, +0 among -0, or its largest value in K-slice r
     - special values, the sign of zero and the exponent maximum from products in gated steps,
       results equal with gating on and off, the clock gate of every cell (gate probe)
   * - num_random
     - 300 ops, 60% MMAs (80% FP8) that stay on the C of the previous MMA 65% of the time,
       sparse and dense corner rows, C words by class with many at 2^24 times a power of two,
       READC, FFLAGS reads and clears, and CFG gating toggled, two seeds
     - format switches and FP chains on one C with corner operands, against the model

We ran the six num runs of the test list at their listed seeds, each passing, and besides them:

- the model's dot products against 55,176 elements of seeds 11 to 13 and 15,784 further
  elements of the binade and sticky kinds, through a standalone build of the model package with
  the same reader as num_model, with no difference
- ``gen_cases.py``'s element function against the committed elements and the 15,784 further ones,
  with no difference
- num_vectors on two files of 144 tile cases each (seeds 21 and 22, ``--tiles 120``), given by
  ``+cases=``, num_random at seeds 200 to 211 and 300 to 309, and num_gating at seeds 401 to 403,
  all passing
- num_model and num_vectors on copies of the files with one expected word changed, which failed
  on that word, so both checks can fail

No run found a difference between the model and the specification, or between the unit and
either. The known-issues list therefore gains no entry. We did not run the rest of the test
list, ``make test``, ``make coverage`` or ``make ci`` at first, apart from smoke_int8, fp_vectors
and fp_random on the build with the num tests, which passed. All num runs then passed in the last
``.ci/run``, whose figures in the Results section include them.

Hazard tests
~~~~~~~~~~~~

The hazard tests place ops in the cycles where the issue rules meet: the cycle in which the queue
fills or empties, the end of a drain, the cycle of a fault response, the cycle after the flush that
ends a freeze, the replay of a faulted op, and long stalls of the LSU port. They use the core and
LSU models, the scoreboard and the reference model as they stand. Besides these, a rule monitor
(``mxu_tb_rules``) applies the rules below. The environment steps it at the end of every cycle of
every top-level test, after the models have taken the cycle's events, and every test prints the
cases that each rule met (``rule case`` lines) before its closing line.

- ``o_uop_ready`` is low only when 8 ops were queued at the start of the cycle.
- At most four LOADs and STOREs are issued and not reported done, one for each context.
- A CSRR or CSRW issues no earlier than t+22 of the MMA before it, as the scoreboard also checks.
- A LOAD into an input tile issues no earlier than t+15 of the last MMA that reads the tile.
- A writer of the source of a STORE (a LOAD into the tile, an MMA or ZERO of the C) issues after
  the last response of the STORE.
- From the issue of a LOAD or STORE that faults until its replay reports done, no younger op
  issues that the replay would change: a reader or writer of the tile of a faulted LOAD, a STORE
  behind a faulted LOAD, a LOAD or STORE behind a faulted STORE, or a writer of the source of a
  faulted STORE. A READC of a row below the restart row reads a complete row, so it is free.

The replay rule learns of a fault from the done report. It then checks the younger ops that
issued while the faulted op was in flight, and every later op as it issues. When the core re-sends
the op after the trap, the rule follows the replay until its done report. A test that takes the op
off the core's replay list and sends it as a new op (hazard_after_flush does this) ends the watch
at that flush, because the unit cannot tell such a program from a replay. The reference model
applies ops in issue order, so it agrees with the unit whichever order the replay and the ops
behind it take, and only this rule sees that order.

Each rule counts the cases that it met, and a hazard test fails when the cases that it aims at
were not met. Other tests run the rules without such a requirement.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Covers
   * - hazard_queue_edge
     - every ordered pair of op kinds on C0 and tiles 0 and 1, the second accepted from one cycle
       before to two cycles after the first issues from an idle unit (512 pairs), then a head MMA
       held by the last row of a LOAD with 12 ops behind it, the row released 2 to 9 cycles after
       the queue holds 7 ops
     - an op accepted in the cycle the queue empties or fills, the head leaving a full queue
   * - hazard_drain_edge
     - after an INT8 MMA, an E4M3 MMA and an INT4 chain, a READC of row 15 or 0, STORE, ZERO,
       LOAD from row 0 or 15 at the shortest latency, MMA, CSRR or CSRW of FFLAGS on the drained
       C, or a READC of another C, accepted at t+14 to t+23, and rows 0, 1, 14 and 15 read back
     - a READC or STORE held by the C hazard issues at t+22 exactly, ops at the end of the drain
   * - hazard_store_war
     - a STORE of C0, C2, tile 4 or tile 6 with its last row 0 to 40 cycles late or the request
       port held low for 30 cycles, with an MMA, ZERO or LOAD writing its tile, a reader of it, or
       an MMA on both sides of a STORE of an input tile
     - the STORE source read-busy until its last response, the array slot of a STORE
   * - hazard_fault_edge
     - replays that fault again, two faulting rows answered in reverse order, a faulted LOAD or
       STORE whose faulting row (15 or 0) answers last at the shortest latency with each of 17
       related or unrelated ops right behind, and a faulting last row placed from t+12 to t+26 of
       an MMA with a READC, ZERO, LOAD or MMA behind it
     - the freeze in the cycle after a fault response, the order of the replay against the ops
       behind it, RESTART behind a faulted op
   * - hazard_after_flush
     - a full queue when the trap comes, then every op kind offered in the cycle after the flush,
       ahead of the replay when it does not touch the faulted tile and behind it when it does,
       and once more first offered in the flush cycle
     - the first issue after a freeze, ready in the cycle after a flush
   * - hazard_chain_edge
     - an INT8 or INT4 MMA held at the head by a LOAD of its A tile with the last row after 4 to
       46 cycles, behind one MMA or a chain of two on the same C, and every op kind between two
       MMAs that would chain
     - a chain kept at exactly 16 cycles and cut at 17 or more, C read back after each round
   * - hazard_mem_stall
     - every response held for 3000 cycles with four LOADs in flight, the request port held low
       for 3000 cycles in the middle of a STORE, and one response held for 5000 cycles beside
       other LOADs, with independent MMAs throughout
     - all 32 tags and 4 contexts in use, MMAs 16 cycles apart through a stall, a held request,
       the unit idle within 1000 cycles of the end of each of the first two stalls
   * - hazard_csr_flight
     - CSRR and CSRW of FFLAGS, CFG and STATUS right behind one MMA, two MMAs and a chain in every
       format, CFG written inside an INT8 chain, FFLAGS cleared or set between FP MMAs, and CSR
       ops behind READC, ZERO, LOAD, STORE and reserved ops
     - CSR ops behind work in flight
   * - hazard_replay_load, hazard_replay_store
     - a LOAD of tile 3 or C1 (a STORE of tile 4 or C2) whose row 0, 9 or 15 faults after 60
       cycles, with independent ops behind it (six MMAs on other C tiles, a READC, a ZERO, and a
       LOAD of another tile or a READC of the stored C, and for C1 a READC of the row below the
       faulting one) and dependent ones (a LOAD into its tile, then readers of it and a STORE,
       or writers of the source and memory ops) in either order,
       a replay answered after 4 or 40 cycles, and more of both kinds pushed in the trap cycle
       (24 rounds each)
     - younger ops issued before the done report, while the replay is in flight and after it,
       against the replay rule, which must meet cases of each
   * - hazard_rand, hazard_rand_fault
     - 500 drawn ops of every kind on tiles 0 to 2, C0 and C1 and two 8 KiB memory slots under a
       drawn LSU configuration, and the same with 6 to 20 faults per 1000 requests and random
       flushes, two seeds each
     - hazards of every kind in random order, replay and flush among them

We ran each hazard test at its seed of the test list on the full-size build. On the build before
the last change to the monitor we also ran hazard_rand and hazard_rand_fault at seeds 201 to 206.
Every run passed, so no hazard test is in the known-issues list. In these runs an op accepted by
an idle unit issued 2 cycles later, a CSR op behind an MMA issued at t+22, a READC or STORE held
by the C hazard issued at t+22, and the trap came 2 cycles after the done report of the faulted
LOAD. A held INT MMA issued exactly 16 cycles after the MMA before it when its LOAD was done in
time and 17 to 47 cycles after it otherwise, and C matched the model in every round. A STORE of an
input tile between two MMAs moved the second MMA to t+32, and a STORE of a C tile did not move it.

The hazard runs then passed in the last ``.ci/run``, whose figures include them, before the monitor
ran in every test.

With the monitor in every test and the two replay tests added, we ran the 104 top-level runs of
the test list at their seeds on one full-size build
(``JOBS=2 bash dv/scripts/run_tests.sh build/test`` and the names of the runs), and every run
passed. The unit testbenches, ``make coverage`` and ``make ci`` were left to the last
``.ci/run`` (Results), where every run passed. Summed over the 104 logs:

.. list-table::
   :header-rows: 1

   * - Rule case
     - Runs
     - Cases
   * - faulted op watched
     - 38
     - 630
   * - younger op issued before the done report of a faulted op
     - 20
     - 463
   * - op issued between a done report and the replay
     - 0
     - 0
   * - op issued while a replay is in flight
     - 16
     - 281
   * - issue of an op that a replay would change, after the replay reported done
     - 32
     - 3,661
   * - replay faulted again
     - 5
     - 17
   * - watch ended by a test that sent the replay as a new op
     - 1
     - 16
   * - ``o_uop_ready`` low with the queue full
     - 104
     - 287,477
   * - every context in use
     - 91
     - 48,845

hazard_replay_load (seed 123) had 56 independent ops issue before the done report of their
faulted LOAD and 48 while its replay was in flight, and hazard_replay_store (seed 124) the same
numbers for STOREs. No op issued between a done report and its replay in any run, because the
freeze allows none, so that part of the replay rule still meets no case. At the start of every
hazard test the monitor applies the replay rule to 20 fixed pairs of ops and fails unless it
rejects exactly the 11 pairs that break it.

Planted faults of the rule monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rule below was run against its own copy of the tree, in which one line of ``rtl/`` was
changed, built by ``run_tests.sh`` inside the copy with ``CXX_OPT=-O0``. The product was not
changed.

.. list-table::
   :header-rows: 1

   * - Rule
     - Line changed in the copy
     - Run
     - Result
   * - replay order
     - ``mxu_seq.sv``: the term ``!load_pending_r[head.tile]`` left out of the issue condition
       of a LOAD, so that a LOAD no longer waits for an older LOAD of its tile
     - hazard_replay_load, seed 123
     - fail. The RTL assertion ``a_load_cmd`` of ``mxu_seq_checker`` fired first, in the
       issue cycle of the younger LOAD, and stopped the run. Run again with
       ``+verilator+error+limit+100000``, the rule reported in cycle 781 that the LOAD into tile
       3 issued in cycle 716 had issued before the done report of the faulted LOAD ahead of it
       and writes its tile. The reference model found
       no difference in that round, and its first one came in cycle 1,910, in a later round.
       hazard_fault_edge (seed 114) stopped on the same assertion.
   * - ready
     - ``mxu_seq_queue.sv``: ``o_full`` set from 7 ops instead of 8
     - rand_int8, seed 11
     - fail. The RTL assertion ``a_ready`` of ``mxu_seq_checker`` stopped the run first, and so
       it did in meet_queue_full (seed 94). Run again with ``+verilator+error+limit+100000``,
       the rule reported ``o_uop_ready`` low with 7 ops queued in cycle 23, as the first error
       of the testbench. rand_int8 did not run the rule before it ran in every test.
   * - contexts
     - ``mxu_ldst.sv``: ``o_ctx_free`` no longer counts the context that a command takes in the
       same cycle
     - hazard_mem_stall, seed 116
     - fail. The RTL assertion ``a_cmd_has_context`` of ``mxu_ldst`` stopped the run first, and
       so it did in rand_int (seed 12). Run again with ``+verilator+error+limit+100000``, the
       rule reported five LOADs and STOREs in flight in cycle 14, during the preload, three
       cycles before the scoreboard saw a request out of order.

In each copy the design's own assertion caught the fault before the testbench did, so these runs
show that each rule can fail, and not that it catches a fault that nothing else sees.

Meeting rules
~~~~~~~~~~~~~

We went through the interface specification and took every rule that says what happens when two
requests meet on one tile, one address, one port or one cycle. For each rule the table names the
top-level tests that drive that meeting and check its outcome, as read in the test code. Where a
test reaches the case only by chance, it is not named. Checks that every test makes (Checks made
in every test) are named only where a test aims at the case. Sections are those of the interface
specification, and "Where requests meet" stands for its table of that name.

.. list-table::
   :header-rows: 1

   * - Rule
     - Section
     - Tests
   * - two ops on one tile take effect in program order
     - Where requests meet, Issue and completion
     - hazard_queue_edge (every ordered pair of kinds), meet_c_order, hazard_drain_edge,
       hazard_chain_edge, replay_war_short, hazard_rand
   * - rows of one STORE that overlap in memory go out in increasing order, and the highest row
       wins
     - Where requests meet
     - store_overlap
   * - a LOAD of bytes that an older STORE writes sees the STORE
     - Where requests meet
     - order_load_store, replay_store_load
   * - a younger LOAD into one tile waits for the older, and its rows win
     - Where requests meet
     - meet_two_loads
   * - a LOAD into the source of an older STORE, or an MMA or ZERO of the C that it stores, waits
       until the STORE has completed, and the STORE and its replay store the old tile
     - Where requests meet
     - meet_store_source (with a replay), hazard_store_war (rule monitor)
   * - rows of one op go out in increasing order, and its responses may come in any order
     - Where requests meet, LSU contract
     - store_overlap, order_two_loads, load_bw (reordering window of 32)
   * - every row of an op goes out before any row of a younger op, whatever the addresses
     - Where requests meet, LSU contract
     - order_two_loads, order_load_store
   * - done reports come in completion order, which is free against issue order
     - Where requests meet, Issue and completion
     - replay_two_faults_younger_first, hazard_mem_stall, meet_done_port
   * - a flush and an offered op in one cycle: the op is discarded
     - Where requests meet, Flush
     - flush_offer, hazard_after_flush (offered in the flush cycle)
   * - a flush and a fault response in one cycle: the freeze starts and holds until a flush
       after the trap
     - Where requests meet, Faults, trap and replay
     - flush_fault, cover_flush_trap
   * - a flush before the trap or in its cycle keeps the freeze and the pending trap
     - Faults, trap and replay
     - replay_flush_early, flush_fault, cover_flush_trap
   * - a READC or STORE of a C issues at t+22 of an older MMA on it, and not earlier
     - Issue and completion
     - latency_22, hazard_drain_edge, corner_latency_data
   * - MMAs on one C, or on any tiles, issue at least 16 cycles apart, and exactly 16 when no
       load is pending
     - Issue and completion
     - b2b_same_c, drain_reuse, hazard_chain_edge
   * - an op behind a LOAD of its tile sees every row of it
     - Issue and completion
     - meet_c_order, meet_two_loads, corner_fault_row15, hazard_chain_edge
   * - a LOAD into a tile that an older MMA still reads issues at t+15 of that MMA or later
     - Issue and completion
     - replay_war_short, hazard_rand (rule monitor)
   * - a LOAD waits for older STOREs, and a STORE for older LOADs and STOREs
     - Issue and completion
     - order_load_store, replay_store_load
   * - MMA, READC and ZERO pass incomplete memory ops
     - Issue and completion
     - review_mem_pass, fault_pass_readc
   * - ops on other tiles overlap with an MMA in its drain beats
     - Issue and completion
     - meet_drain_neighbour, meet_c_order (LOAD into another C), hazard_drain_edge (READC of
       another C)
   * - a CSR op waits for every older op, so a CSRR of FFLAGS sees the flags of an older MMA and
       a CSRW of FFLAGS lands after them
     - Issue and completion
     - csr_order, hazard_csr_flight, csr_fflags
   * - an MMA behind a CSRW of CFG uses the new value
     - Issue and completion, Registers
     - hazard_csr_flight (CFG written inside a chain), fp_gating, review_gating
   * - a fault response in cycle x lets one op issue in x+1 and none from x+2, and issued ops
       complete
     - Faults, trap and replay
     - hazard_fault_edge, meet_freeze_chain_int8, meet_freeze_chain_e4m3
   * - two faulted ops give one trap, named after the older in issue order, with its restart
       row and cause
     - Faults, trap and replay
     - fault_two, replay_two_faults_younger_first, meet_done_port
   * - a register read behind a faulted op returns the registers of that fault
     - Faults, trap and replay, Registers
     - meet_csr_fault, hazard_fault_edge
   * - a faulted op and a queued op that depends on it: the dependent op runs after the replay
     - Faults, trap and replay
     - fault_row15, fault_row0, corner_fault_row15, hazard_fault_edge, meet_store_source,
       order_load_store
   * - a flush discards the op selected in its cycle, and an op reported issued in its cycle or
       earlier completes
     - Flush
     - flush_issue, meet_flush_issue, flush_chain_int8, flush_chain_e4m3
   * - a full queue drops ready, and only then
     - Ports, Latency and throughput
     - meet_queue_full, hazard_queue_edge
   * - at most 32 requests are outstanding, and a tag is not sent again before its response
     - LSU contract
     - cover_all_tags, hazard_mem_stall
   * - a faulted row does not stop the rows after it
     - LSU contract
     - fault_row0, hazard_fault_edge (row 0 faulting)
   * - STATUS counts the ops taken behind the CSRR before its issue cycle, whatever is taken or
       flushed in that cycle
     - Registers
     - csr_status
   * - a reset cuts every op in flight, and old responses are dropped until ``i_mem_idle``
     - Reset
     - reset_mid, reset_mem

Two rows have no test that can fail on them. The data of a faulted LOAD row is never seen,
because the replay starts at the lowest faulting row and loads that row again before any reader
of the tile can issue. A CSRW of CFG reaching the clock gates before the first step of the next op
changes neither results nor timing, so the tests named compare only those.

Three meetings that can happen were not given by the interface specification when the table was
drawn up, and it now gives them in Issue and completion:

- Memory contexts. At most four LOADs and STOREs are in flight, and a fifth waits at the queue
  head with every younger op behind it. hazard_mem_stall shows the wait, and the rule monitor of
  the hazard tests checks at most four in flight.
- Completion order. A LOAD or STORE reports done two cycles after its last response, so two done
  reports come in the order of the last responses. The scoreboard checks the two cycles at every
  done report of every test, and meet_done_port checks the order.
- ``o_idle`` after the trap. The trap is no longer pending once it has pulsed, so ``o_idle`` can
  be high while the freeze waits for the core's flush. The scoreboard allows it.

Two meetings had no directed test before this table was drawn up, and each now has one. In
meet_drain_neighbour a ZERO, STORE, LOAD or READC of C1 meets the drain of an MMA on C0, and C1 is
checked against the rows that the test wrote as well as against the model. In meet_done_port the
last responses of two LOADs are placed close together in either order, so that their done
reports meet on the port, with faults on neither, either or both. The test asks for the younger
response up to four cycles early, but the LSU model sends a response no sooner than two cycles
after the test places it, so the younger came at most two cycles early. Both tests extend the
hazard tests, so the rule monitor runs in them too.

We built the top-level testbench with the C++ at -O0 and ran the two tests with
``CXX_OPT=-O0 TEST_TIMEOUT=2400 bash dv/scripts/run_tests.sh build/test meet_drain_neighbour.99
meet_done_port.100``. Both passed:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Measured
   * - meet_drain_neighbour
     - pass, 21,573 cycles, 362 s
     - every kind taken so that it could issue in both drain beats, ZERO, STORE and READC issued
       from t+14 to t+25 with no cycle skipped, LOAD responses in both beats
   * - meet_done_port
     - pass, 28,521 cycles, 418 s
     - 128 rounds with the order checked, first done reports in adjacent cycles in 48 rounds,
       108 traps. Every done report followed its last response by 2 cycles, for input and C
       tiles alike. The test prints 3 and 4 cycles for the rounds that asked for the younger
       response three or four cycles early, because it counts from the placed cycle

No planted fault was run against either test, so neither is shown to fail on a wrong unit. Both
passed in the last ``.ci/run``, and the figures in Results count them. After these tests were
written, the interface document gave the done report two cycles after the last response, and the
scoreboard now checks those two cycles at every done report of every test.

Reset tests
~~~~~~~~~~~

The reset tests check the Reset section of the interface specification. Each of its rules is
checked by at least these tests:

.. list-table::
   :header-rows: 1

   * - Rule
     - Checked by
   * - ready, requests and reports low in every reset cycle, responses dropped
     - every test, through the checks of the loop in reset cycles
   * - a reset of one cycle is complete
     - reset_sweep_1, and the one-cycle rounds of reset_cut and reset_mem, which read every
       register after the reset and require no trap and no report of a cut op
   * - ``i_flush`` ignored in reset
     - reset_sweep and reset_sweep_1, whose flushing rounds hold ``i_flush`` high in every reset
       cycle, the last one included, and still require the first op taken in the first cycle
       after the reset
   * - ``o_idle`` in reset and until the first accept after it
     - every test
   * - ``o_uop_ready`` high in the first cycle after reset
     - reset_mid, csr_reset, reset_beat0, reset_beat1, reset_sweep, reset_mma, reset_cut,
       reset_mem and crand_reset, which require the first op after every reset taken in that
       cycle
   * - no request and no response taken before ``i_mem_idle`` is seen
     - every test, and reset_mem with ``i_mem_idle`` low and old responses after the reset
   * - the rows of a STORE cut by reset
     - every test that cuts a STORE, through the final memory comparison, and reset_mem, which
       requires rows left unsent to be compared

We ran the reset tests at their listed seeds from one build without coverage, built with
``CXX_OPT=-O0`` by the test script and run from its binary: reset_mid, csr_reset, reset_beat0,
reset_beat1, the four reset_mma runs, reset_sweep, reset_sweep_1, reset_sweep_long, the four
reset_cut runs and crand_reset, with smoke_int8 beside them. All passed. reset_mem ran at both
seeds on a second build with its final cut schedule (below), and passed. The whole test list
then passed with these changes in the last ``.ci/run`` (Results).

- crand_reset took the first op after every reset in the first cycle after it. At seed 69 no
  draw was overridden, so it draws the same configurations and ops as before. At seed 70 two
  draws were overridden, so its draws differ from the first of them on.
- reset_mem cut a STORE inside its rows in 26 of 39 and 23 of 41 rounds (seeds 116 and 117),
  against 3 and 1 before. 27 and 28 rounds were aimed at the STORE. It compared 291 and 306 rows
  that a cut STORE never sent with their old bytes. On the build before its last change, which
  aimed fewer rounds at the STORE, the counts were 21 of 39 and 20 of 41, and seed 117 failed on
  the check for more than half.
- In reset_sweep the flushing rounds met the last reset cycle 35 times.

To show that the checks catch reset faults, we planted faults in copies of the tree, never in the
product, and ran reset tests against each copy. Each copy took the testbench of the first build,
which differs from the final one only in the cut schedule of reset_mem, and was built with the
same options. Line numbers are those of the product files.

.. list-table::
   :header-rows: 1

   * - Fault
     - File and line
     - Tests that failed
     - How they failed
   * - ``o_idle`` register reset to low
     - ``rtl/mxu_seq.sv``, 423
     - reset_mid, reset_sweep_1, reset_mem, crand_reset and smoke_int8
     - ``o_idle low in reset cycle 2``, in the power-on reset
   * - the LSU idle gate set by reset, so requests and responses pass before ``i_mem_idle``
     - ``rtl/mxu_ldst.sv``, 185
     - reset_mid, reset_mem, reset_beat0 and crand_reset (csr_reset passed)
     - ``LSU request before i_mem_idle was seen after reset`` in reset_mid and reset_mem, and
       the RTL assertion ``a_rsp_has_owner`` of ``mxu_ldst`` on an old response in the others
   * - ``o_uop_ready`` not gated by reset, so it is high in reset
     - ``rtl/mxu_seq.sv``, 78
     - reset_mid, csr_reset, reset_beat0 and smoke_int8
     - the RTL assertion ``a_ready_low_in_reset`` of ``mxu_seq`` in the first cycle of the
       power-on reset, which stopped the run before the testbench check of the same rule

The faults were caught within the first reset in every run except the LSU idle gate, which
showed only after a reset with requests outstanding. Two more copies, with the C visibility
counters of ``mxu_seq`` and the tag map of ``mxu_ldst_tags`` kept over reset, were prepared but
not built, so no run shows whether the tests catch them. An earlier copy that held
``o_uop_ready`` low in the first cycle after reset needed a new register and a full build, and
was not built either.

Scan test
~~~~~~~~~

scan_idle checks the rule of use in Scan enable of the interface document. The enable is raised only
while the unit is idle, and the MMA after it starts its chain with a load step. Each window waits
until the unit is idle and then holds ``i_scan_en`` high for 32 clock edges. At each of these scan
edges every probed register must see exactly one rising edge of its gated clock and hold the D input
that it had before the edge. Over the four windows that makes 128 scan edges and 86,016 checks of
each kind. Through each window and the 8 cycles after it (160 cycles in all) every output must keep
the value that it had before the window, so no request, done report, issue report, trap or result
appears and ``o_idle`` stays high.

The windows come after the power-on reset, after a two-cycle reset in the steps of an INT8 MMA,
after an MMA and after a LOAD. The datapath registers have no reset, so the operand registers
keep a K-slice of the cut MMA through the reset into the second window. The LOAD before the last
window writes new images into the A and B tiles of the MMA before it. After the windows the test
runs INT8, INT4 and E4M3 MMAs, some on tiles and C tiles written before a window, compares 128
READC rows with the model and stores C2. The end-of-test comparison covers 352 memory rows, and
the run takes 1,609 cycles.

Note that the load check can fail only at an edge where D differs from the register. The
accumulators and drain copies differ at almost every edge, but the operand registers differ only
at the first edge of windows 1 and 2. In windows 3 and 4 only the clock count guards the operand
registers. The test fails if any register never sees its D input differ from its value, or if
a probe is not as wide as its register.

We ran scan_idle at its seed of the test list (131), and it passed. With the new testbench,
smoke_int8, rand_int8, reset_mid and int_corners gave the same logs line for line as on the tree
before it.

To show that the check can fail, we planted a deliberate test bug in a copy of the tree, never in
the product. In the copy the test enable of the B operand gates was tied to 0. The RTL assertion
``a_b_opnd_scan`` stopped the run in the first window. With assertions off, the testbench caught
the fault at the first scan edge. It counted 512 clock and 512 load failures in windows 1 and 2,
and 512 clock and no load failures in windows 3 and 4.

Unit testbenches
~~~~~~~~~~~~~~~~

Each unit testbench runs once in ``make test`` and prints the same closing line as a top-level
test. ``tb_arr`` and ``tb_res`` take the array size, so they run twice, at the size of the build
(full size by default) and at 2x2 as ``tb_arr_2`` and ``tb_res_2``. The 2x2 array is the smallest
with a row pair, and its result stage has one empty half.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Design
     - Checked against
   * - ``tb_seq``
     - ``mxu_seq`` with ``mxu_csr`` and an LSU stand-in
     - a reference of the issue rules on every output, and directed cases
   * - ``tb_trf``
     - ``mxu_trf``
     - a plain array of rows
   * - ``tb_ldst``
     - ``mxu_ldst``
     - memory and LSU models in random and directed phases with faults, resets and backpressure
   * - ``tb_arr``
     - ``mxu_unpk`` and two ``mxu_arr``, one with gating switched at random and one free-running
     - ``mxu_dp_model_pkg`` and each other
   * - ``tb_fpal``
     - ``mxu_unpk`` and one ``mxu_pe``, with the step control and operand registers of
       ``mxu_arr`` kept in the testbench and the scan enable tied low
     - ``mxu_dp_model_pkg``, with special values, placement sweeps and random ops
   * - ``tb_res``
     - ``mxu_res``
     - an array model under random tile port traffic and drains
   * - ``tb_res_lane``
     - ``mxu_res_lane``
     - the generated FP8 and INT vectors
   * - ``tb_model``
     - the reference model
     - the generated MMA vectors and the register map
   * - ``tb_regs``
     - ``mxu_csr``
     - ``mxu_pkg`` and ``mxu_version_pkg`` for every field of the register header, and the
       header for the values read after reset

The four MMA vector files in ``dv/tests/cases`` (``mma_int8.txt``, ``mma_int4.txt``,
``mma_e4m3.txt`` and ``mma_e5m2.txt``) are written by ``dv/scripts/gen_cases.py``, and the
result-lane vectors of ``tb_res_lane`` (``res_lane_directed.txt`` and ``res_lane_random.txt``) by
``dv/scripts/gen_res_lane.py``. Each file names its generator in its first line, and on this tree
both scripts, run with their defaults, wrote every one of these files again byte for byte.
gen_cases.py computes the INT results as NumPy integer matrix products, and the FP results by
decoding FP8 with ml-dtypes, summing every product and C exactly in Python fractions and rounding
once to FP32. ``tb_model`` checks the reference model against every case of the four MMA files, and
``fp_vectors`` runs every case through the unit and compares the stored C and FFLAGS with the file.
Among the FP cases in both formats are maxima that cancel to an exact zero against C of +0, -0 and
nonzero values (``max_cancel_exact`` and ``max_cancel_zero_c``), C at the largest finite FP32 value
of either sign under a sum that nearly cancels (``c_near_overflow`` and ``largest_sum_largest_c``),
and a sum half a unit above an FP32 value, which a subnormal C of either sign must round up or down
(``tie_broken_by_c``). The E4M3 file also takes every value of the top binade (S.1111.000 to
S.1111.110) times zero and times one, which must give zero products and finite sums with no flag,
because E4M3 has no infinity (``e4m3_top_binade_finite``).

The unit testbenches carry directed drain cases:

- ``tb_arr`` checks every drained op on the bus in both beats against ``mxu_dp_model_pkg``, row
  2p in beat 0 and row 2p+1 in beat 1 for every pair and column. It runs back-to-back drains in
  every format with operands whose even and odd rows differ, so a beat that carried the wrong row
  would be seen, and drains followed at once by step 0 of a chained or a new op. It also runs a
  gated and a free-running array side by side and compares their cells and buses every cycle.
  After the random mix, each format has an op with a zero first K-slice of B (only zero Booth
  digits in step 0) and one with an all-zero B, each straight after a nonzero op.
  The gating enable of the gated array is on most of the time and is switched at random, also
  between two steps of one op, and the run fails unless it switches both ways inside an op and
  some cell of a step has its accumulator clock gated.
- In every cycle ``tb_arr`` also checks the step controls at the ports of every cell and the op
  at ``o_arr_ctl`` against the tile file beat of the cycle before, and the gating enable at every
  cell against the enable of the cycle before (low after a reset edge). A cell whose enable is low
  must clock its accumulator in every step, in either array. In a cycle with no step, every
  accumulator must still hold the model result of the last op. Twice the array is reset while
  idle, for one cycle and for three, with the tile file presenting steps that set valid, load and
  fp, and the step controls and the op must be zero after every reset edge. The next op starts in
  the first cycle after the reset. Outside beat 1 every bus must carry its even row, and the drain
  registers must hold the model's odd rows of the last drain until the next one, while the odd
  cells move on. The operand registers must not change after a clock edge with no step and no
  scan. These last checks read the drain and operand registers inside ``mxu_arr``, because their
  clock gates save power only and change nothing at the ports.
- After the random mix, ``tb_arr`` shifts both arrays in scan. It leaves 3 idle cycles, holds
  ``i_scan_en`` high for 10 cycles and leaves 2 more idle, and the op after that is a load step
  checked against the model. The scan cycles have valid low and random slices and op fields, so
  every D input changes. Before each scan edge ``check_scan`` takes the D input of every
  register, and after the edge the register must hold it. These are the A and B operand
  registers against ``i_a_opnd`` and ``i_b_opnd``, the drain copies against ``o_pe`` of the odd
  cell, and the accumulator pairs against ``sum_nxt`` and ``carry_nxt``. That makes 832 registers
  a cycle over both arrays at full size and 20 at 2x2. The bench never raises the enable during a
  step or a drain.
- In every cycle, scan or not, ``check_clocks`` counts the rising edges of every register clock
  (``opnd_clk``, ``drain_clk`` and ``acc_clk``). It expects exactly one edge where the scan
  enable or the clock's own enable was high before the edge, and none otherwise. The run fails
  unless all 10 scan cycles were checked and each register kind took a new value at least once.
- ``tb_res`` drives the bus as the array does, the even rows in t+18 and the odd rows in t+19.
  It runs two coded back-to-back drains into two tiles, whose words carry their tile, row and
  column so that a swapped row, pair or half changes the result, with a load row write to another
  tile in each beat. It ends by reading every row of all four tiles.

To show that the scan checks of ``tb_arr`` can fail, we planted three deliberate test bugs in copies
of the tree at 2x2, never in the product. Each copy sets one ``.i_test_en(i_scan_en)`` to
``.i_test_en(1'b0)``, at the A operand gate, the drain gate or the accumulator gate. The clock count
caught each of them in the first scan cycle. The drain fault passed the value check in that cycle
because its D input equalled the old value, which is why the bench also counts edges. With the scan
phase, both sizes of ``tb_arr`` passed. The 2x2 build took 23 s and the full-size build 108 to 133
s, and the runs took under 1 s and 10 to 12 s. Later random draws moved with the scan phase, so two
summary counts of the full-size run moved slightly (held copies from 172 to 171, idle checks from
747 to 750). The op, chain and drain counts are unchanged.

Cover points
~~~~~~~~~~~~

The cover points are the covergroups of ``mxu_tb_cov`` and the cover properties of the testbench
interface. Every bin must be hit at least once over the regression, or be listed with its reason
in ``dv/tests/cover_waivers.txt``. Covergroups use plain crosses only, because Verilator ignores
``binsof`` and returns 0 from ``get_coverage()``. The counts are therefore read from the coverage
data files by ``dv/scripts/cover_points.py``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Sampled
     - Bins
   * - ``cg_op``
     - every issue
     - each op code, reserved included
   * - ``cg_mma``
     - every MMA issue
     - format x A signedness x B signedness, format x CFG.GATE_EN
   * - ``cg_mem``
     - every LOAD and STORE issue
     - kind x tile class (input, C, reserved), kind x start row (0, 1 to 14, 15), stride (0,
       below 64, 64, above 64, negative)
   * - ``cg_chain``
     - the issue after an INT MMA
     - INT8 and INT4 x outcome: continued, format change, other C, gap, READC or STORE of its C
       next
   * - ``cg_wait``
     - every cycle in which the oldest queued op waits and no freeze holds
     - WAR on an operand tile, LOAD pending on A, B or C, STORE pending, STORE behind a LOAD, C not
       yet visible
   * - ``cg_fault``
     - every faulted done report
     - kind, restart row (0, 1 to 14, 15) x a dependent op queued or not
   * - ``cg_trap``
     - a trap after two or more faulted ops
     - older op reported done first, younger first
   * - ``cg_flush``
     - every flush
     - fault state (no fault, before the trap, in the trap cycle, after the trap), issue state (in
       an issue cycle, in the cycle after one, with ops queued, with the queue empty) and offer
       (with and without an offered op)
   * - ``cg_port``
     - every cycle out of reset
     - op offered to a full queue, request held by backpressure, tags in flight (below 16, 16 to
       31, 32), memory ops in flight (0, 1 to 3, 4)
   * - ``cg_fp_operand``
     - every FP MMA issue
     - format x operand x FP8 class present (zero, subnormal, normal, largest finite, infinity,
       NaN)
   * - ``cg_fp_c``
     - every FP MMA issue
     - FP32 class present in C (zero, subnormal, normal, infinity, quiet NaN, signalling NaN)
   * - ``cg_fp_flags``
     - every FP MMA issue
     - format x inexact x invalid, as the op sets them
   * - ``cg_reset``
     - first cycle of every reset
     - LSU idle or holding requests
   * - ``cg_reset_exit``
     - first cycle after every reset
     - op offered or not, ``i_mem_idle`` high or low
   * - ``c_flush_with_offer``
     - cover property
     - flush with an offered op
   * - ``c_flush_with_fault``
     - cover property
     - flush with a fault response
   * - ``c_flush_with_issue``
     - cover property
     - flush in an issue cycle
   * - ``c_queue_full``
     - cover property
     - op offered to a full queue
   * - ``c_req_backpressure``
     - cover property
     - request held by backpressure
   * - ``c_req_with_rsp``
     - cover property
     - request taken in a response cycle
   * - ``c_trap``
     - cover property
     - trap
   * - ``c_done_fault``
     - cover property
     - faulted done report
   * - ``c_done_with_issue``
     - cover property
     - done report in an issue cycle
   * - ``c_req_while_lsu_busy_after_reset``
     - cover property
     - reset ends with the LSU busy

Results
-------

The last ``.ci/run`` (``make ci``, in which ``make coverage`` runs the tests) ran the 9 unit
testbenches in 11 runs and the 111 top-level runs of the test list at their listed seeds, built
with line and user coverage, on the eight job slots that the targets of ``make ci`` share. Every
run passed, and the known-issues list is empty. ``dv/scripts/cover_points.py`` read the 111
top-level data files and found 194 bins, of which 192 were hit. The other 2, the E4M3 infinity
bins of the A and B operands, are waived by the one line of ``dv/tests/cover_waivers.txt``,
because E4M3 has no infinity. The rule monitor, the reset checks, the clock gate probe and the
done-report latency check ran in that run, and so did the scan phase of ``tb_arr``, scan_idle,
fast_lsu, addr_bits, csr_map, idle_timing and the mutant rows m39 to m43. The figures below come from it.

.. list-table::
   :header-rows: 1

   * - Figure (``make coverage``)
     - Target
     - Measured in the last ``.ci/run``
   * - MMA issue to STORE or READC of its C, every format, at once and late
     - 22 cycles at most
     - 22 cycles (latency_22)
   * - array busy, 512-op random MMA mix
     - at least 97%
     - 100.0% (busy_97)
   * - load bandwidth, latency uniform 4 to 30
     - at least 60 B/cycle
     - 62.4 B/cycle (load_bw)
   * - double-buffered loop, array busy and port bandwidth
     - none
     - 50.4% and 32.2 B/cycle (dbuf_stream)

Note that busy counts 16 cycles for each MMA over the span from the first MMA issue to 16 cycles
after the last. In dbuf_stream the LOAD of the next A tile may only start at t+15 of the MMA that
last read it, and it must complete before the next MMA on that tile, so two buffers hold the array
near half busy.

The figures above come from ``make coverage`` in the last ``.ci/run``, on the release commit,
in which all 122 runs passed, the four reset_mma runs and the cycle comparison of fp_gating among them. At their listed
seeds, crand_fault_flush, crand_reset and crand_status draw the same configurations and ops as
before their fault and flush bounds moved into ``crand_test``.

review_gating, review_c_port and review_mem_pass, and the B-side cases of ``tb_arr``, were added
after an earlier ``.ci/run`` to cover DR-01, DR-03 and DR-05 of the design review, whose earlier
tests reached the failing case only by chance or checked no outcome. We first ran them with
``dv/scripts/run_tests.sh`` at their listed seeds, and all passed, as did ``tb_arr_2`` and the tests
that the review table names for the rows that they share. review_mem_pass gives a streamed array
busy of 56.1% at its fixed LSU latency. They then passed in the last ``.ci/run``, and the figures
above include them.

The gate probe came after that run. We built the top-level testbench once with
``JOBS=2 bash dv/scripts/run_tests.sh build/test fp_gating.33 num_gating.116 review_gating.121
int_corners.19`` and ran the four tests at their listed seeds, and all four passed. In every
checked cell step the gate agreed with the rule:

.. list-table::
   :header-rows: 1

   * - Run
     - Gating off, cell steps checked and gated
     - Gating on, cell steps checked and gated
     - Gating on, left to no rule (gated)
   * - fp_gating.33
     - 40,960 and 0
     - 40,960 and 0
     - 0
   * - int_corners.19
     - 49,152 and 0
     - 49,148 and 512
     - 4 (4)
   * - review_gating.121
     - 204,800 and 0
     - 204,800 and 48,640
     - 0
   * - num_gating.116, E4M3
     - 4,096 and 0
     - 4,093 and 3,717
     - 3 (3)
   * - num_gating.116, E5M2
     - 4,096 and 0
     - 4,091 and 3,715
     - 5 (5)

Every top-level test hands the probe samples to the monitor, and only these four turn the check
on. The whole test list passed with the probe in the last ``.ci/run``.

The power-on cycle is exempt from the check that report outputs are low in reset, because no
state exists before the first reset. Every later reset is checked from its first cycle.

The block has one clock and one reset, so every reset test resets the whole block. The interface
document allows a reset of one cycle, and we use resets of 1, 2, 3, 4, 5, 6 and 16 cycles.
reset_mid and csr_reset offer their first op in the last reset cycle, reset_beat0 and reset_beat1
in the first cycle after it, and all four require the op to be taken in the first cycle after the
reset. They used to pass it in any later cycle. crand_reset now requires the same (Reset tests).

The reset tests reset_sweep_long, the four reset_cut tests and reset_mem at seeds 116 and 117 were
first run with the 12 earlier reset runs in one build without coverage, and all 19 passed. They
then passed in the last ``.ci/run``, and the figures above count them.

A helper that requires the model to know every row of a tile now lives in the base test, in
place of copies in the corner, meet, num and review test files. It ran in the last ``.ci/run``.

Line and branch coverage
------------------------

``make coverage`` is the regression of ``make test`` built with Verilator line and user coverage
(``--coverage-line --coverage-user``). It builds every unit testbench and the top-level testbench,
runs the same tests at the same seeds, and prints the same per-test lines and closing line. Each
run writes its own data file in ``build/coverage/dat/``, named after the run (``tb_seq.dat``,
``smoke_int8.1.dat``). The target fails when a test fails or when the lines or the branches of
``rtl/`` fall below 90%. Testbench files are not counted.

``dv/scripts/line_coverage.py`` merges the data with ``verilator_coverage`` and counts:

- Lines. A line is a source line of ``rtl/`` that carries a line or branch point, and it is
  covered when any point on it was hit in any run. These are the DA records of
  ``verilator_coverage --write-info``.
- Branches. A branch is one arm of a decision: an if, its else (written or not), an else-if, a
  case item or one side of a ternary. An arm counts once, hit when any instance of its module took
  it. Verilator 5.052 files some arms as line points and its BRDA records also list plain blocks
  that share a line, so the arms are read from the merged data by their kind rather than from
  the BRDA records.

The target also fails on a run that left no data file, a data line that cannot be parsed, and an
exclusion that has no reason or matches no point. A test in the known-issues list that stops
before it writes its data is named and left out of the figures.

Exclusions sit in ``dv/tests/coverage_exclusions.txt``, one line each as ``file:line[-line]
reason``, and remove every point on those lines from both counts. There are two. The default arm
of the sequencer freeze case cannot be reached, because the four states fill the two-bit encoding
and the state is reset. The other is an if arm in the operand decoder that leaves through
``return``, which Verilator 5.052 never counts, even when it runs.

Note that Verilator places points only in procedural code. Continuous assignments, and so the
array wiring and most of the input tile file, carry none, and a case without a default has no
point for the case where no item matches. Expression and toggle coverage are not collected.

.. list-table::
   :header-rows: 1

   * - Figure (``make coverage``)
     - Target
     - Measured in the last ``.ci/run``
   * - lines of ``rtl/``
     - at least 90%
     - 100.0% (1,036 of 1,036) after the two exclusions
   * - branches of ``rtl/``
     - at least 90%
     - 100.0% (353 of 353) after the two exclusions

In the last ``.ci/run`` every file with points was therefore at 100% of lines and branches after
the exclusions. The two packages have no points. The functions that size the PE tree sit in
``mxu_dp_pkg`` and run only at elaboration, so they carry none either. The counts include the
shadow model of the sequencer checks in ``mxu_seq_checker.sv``, which is procedural code under
``ifndef SYNTHESIS``. No test was added for coverage, because no unit was below 90%.

Formal proofs
-------------

``make formal`` runs SymbiYosys on two proof harnesses and then simulates the same harnesses in
Verilator, where every proved property is checked again as a concurrent assertion under random
stimulus. It is part of ``make ci``. A task passes only when sby exits with PASS and its status file
agrees. A failed, undecided or timed-out task, a crash, or a task that leaves no result fails the
target. Every sby process (a prove task runs two, base case and induction) takes one job
slot. The slots are ``FORMAL_JOBS`` (every core by default) when the target runs alone, and the
caller's under ``make -j``. In ``make ci`` the target starts once the top-level bench is built.
When every slot is taken, the induction of a task waits for its base case to end, so on a full
machine a prove task takes the sum of the two. An array task has a limit of 1,200 seconds and a
sequencer task 900 seconds (the sby files, and ``FORMAL_TIMEOUT`` for the wall clock around
them), and ``PROOFS`` selects tasks by name. The array limit was raised from
900 seconds when the operand registers moved into mxu_arr, because the drain proofs then took
about a fifth longer.

The INT drain tasks (drain0 and drain1) run smtbmc with bitwuzla, and every other prove task with
yices. One sby process at a time beside a layout (load average near 20), drain0 took 351 s in
bitwuzla (base case 22 s, induction 324 s) against 512 s in yices (91 s and 413 s). With base
case and induction side by side, as ``dv/formal/run.sh`` runs them, drain0 passed in 353 s and
drain1 in 365 s in bitwuzla at the same load. The base case of drainfp0 had not ended after six
minutes in bitwuzla, so the FP drain tasks stay in yices.

Both harnesses are reduced builds that keep 16 steps an op. The sequencer harness builds
``mxu_seq`` at ROWS = 2. It drives the core port freely and passes on a load-store completion or a
fault report only when an outstanding op can produce it. One accepted op, chosen by the solver, is
watched from acceptance to issue. The array harness builds ``mxu_unpk`` and ``mxu_arr`` at a 2x2
array with 2 K pairs a step (LANES = 2) and keeps a shadow sum of every cell from the raw operand
bytes. Every trace starts in reset, and all other inputs but the scan enable are free. The
gating enable is one of them, so the pair and drain proofs hold whatever cycle it changes in,
between two steps of one op included. The harness ties ``i_scan_en`` low, so the proofs cover
functional operation only.

The array tasks run under the multiclock flow with one clock edge per solver step, so a depth of
6 is three clock cycles.

The array harness also drives the drain. A drain falls in the cycle after the last step of an op
whose chain does not continue, under a free enable, so the proofs also see ops that end without a
drain. The harness keeps its own copy of the odd rows and of their shadow sums from each drain
cycle, because step 0 of the next op can change both at the end of that cycle. Each drain task
takes one column (drain0 and drainfp0 column 0, drain1 and drainfp1 column 1) and proves both of
its cells, its drain register and its bus. The pair checks of the cell tasks are proved again
there, so the drained sums rest only on the lemmas of those tasks. The INT tasks assume the lane
lemma, and the FP tasks the placement and carry-save lemmas with the placed rows cut as in the fp
tasks.

Every drain task also assumes ``m_drain_spacing`` (no drain in beat 1). The control inputs of the
harness are free and need not step in order, so without it two drains could fall in adjacent
cycles. The sequencer never drives that, and ``a_drain_spacing`` in ``mxu_arr`` and
``s_drain_spacing`` in the harness simulation check it. The cover task drain_cover instead
assumes that ops step in order, as the sequencer drives them.

The clock gate of the drain register only saves power. Beat 1 always follows the drain cycle, so a
copy loaded in every cycle would put the same value on the bus, and no proof or check at the ports
can tell the two apart. Only ``tb_arr`` sees the difference, because it reads the drain registers
themselves and counts the edges of their gated clocks.

mxu_unpk is combinational, and the operand registers and the step controls sit in mxu_arr. They
take the decode in the cycle after the tile read, so step s still runs in t+2+s and every arr
task kept its depth. Three tasks prove this register stage at the 2x2 array with no lemma
assumed:

- operands, the A and B operands at the ports of every cell in each step
- controls, the step controls of every row and the op on ``o_arr_ctl``, in every cycle and from
  reset until the first step
- idle, the valid of every row and the pair and side data of every cell in a cycle without a step

The harness holds the raw slices and the op of the cycle before each step, and a second
``mxu_unpk`` decodes the held slices, so each cell is compared with the decode of its own row and
column. The task checks the register stage and its wiring, not the decoder, which the pair proofs
cover. The expected step controls are built from the held op, not from that decoder. The initial
state is free, so the controls are proved known and low after reset from any start. In the
simulation twin the start values are random, because Verilator has no unknown state. The tile
file register still presents a step in the first cycle of a reset, so the simulation keeps the
drawn step in that cycle for half of its resets.

The RTL assertions of ``mxu_arr`` compare the operand registers with the decoder output of the
cycle before, and they are disabled in reset. The zero controls after reset and the hold of the
side data are therefore checked only by the proofs and the harness simulation.

Scan shift has RTL assertions and no proof. After a cycle with ``i_scan_en`` high,
``a_scan_loads`` in ``mxu_pe`` requires ``sum_r`` and ``carry_r`` to equal the ``sum_nxt`` and
``carry_nxt`` of that cycle, and ``a_a_opnd_scan``, ``a_b_opnd_scan`` and ``a_odd_scan`` in
``mxu_arr`` require the operand registers and drain copies to equal their inputs of the cycle
before. Two twins of the proof list allow for the enable. ``a_idle_holds`` has ``!i_scan_en`` in
its antecedent, and the reference-sum check ``a_pair_exact`` stops after an idle cycle with the
enable high and starts again at the next load step. Only ``tb_arr`` and scan_idle raise the
enable.

Every proved sequencer property also stands as a concurrent assertion in the RTL, so it is checked
in ``tb_seq``, in the sequencer harness simulation and in every top-level test. The twins of the
queue properties sit at the end of ``mxu_seq_queue``. The others sit in ``mxu_seq_checker``, with
the small shadow model from which they rebuild the expected port traffic out of the ports and the
op taken at the queue head. A bind statement places the checker in every ``mxu_seq``. It is
compiled out under ``SYNTHESIS``, so synthesis, ``make gl`` and ``make pnr`` never read it, and
the seq proof tasks do not read it either. ``mxu_seq`` keeps its own handshake and state
assertions. Where the harness watches one op chosen by the solver, the RTL twins watch the first
op accepted while none is watched, then the next.

Proof list
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Task
     - Method
     - Result
     - Simulation twin
   * - the queue pointers, count and watched-op slot agree (``f_queue_consistent``)
     - seq queue_prove
     - k-induction, depth 6
     - proved
     - ``s_queue_consistent``, and ``a_pointers_agree``, ``a_watched_entry_live`` and
       ``a_watched_entry_popped`` in ``mxu_seq_queue``
   * - the watched op issues once, after exactly the ops accepted ahead of it, with its own fields
       (``f_in_order``, ``f_watch_fields``)
     - seq queue_prove
     - k-induction, depth 6
     - proved
     - ``s_watched_once``, ``s_watched_not_passed``, and ``a_in_order`` and
       ``a_watched_fields`` in ``mxu_seq_checker``
   * - nothing is lost or doubled, because the queue count equals the accepted ops less those
       issued or flushed, and ready follows the count (``f_count``, ``f_ready``)
     - seq queue_prove
     - k-induction, depth 6
     - proved
     - ``s_count``, and ``a_count`` and ``a_ready`` in ``mxu_seq_checker``
   * - no array, C row, drain or ZERO access sees a tile with a write in flight
       (``f_arr_read``, ``f_crow_read``, ``f_drain_read``, ``f_zero``)
     - seq order_prove
     - PDR, unbounded
     - proved
     - ``s_arr_read``, ``s_crow_read``, ``s_drain_read``, ``s_zero``, and ``a_arr_read``,
       ``a_crow_read``, ``a_drain_read`` and ``a_zero`` in ``mxu_seq_checker``
   * - a LOAD or STORE is sent only when the memory order allows it (``f_load_cmd``,
       ``f_store_cmd``)
     - seq order_prove
     - PDR, unbounded
     - proved
     - ``s_load_cmd``, ``s_store_cmd``, and ``a_load_cmd`` and ``a_store_cmd`` in
       ``mxu_seq_checker``
   * - every issued op uses the array, drain, C row, result, memory, ZERO and CSR ports in its
       fixed slots (drain at t+18, result at t+1) and in no other cycle (``f_arr_slot``,
       ``f_arr_ctl``, ``f_drain``, ``f_crow_slot``, ``f_crow``, ``f_result``, ``f_mem_cmd``,
       ``f_zero_cmd``, ``f_csr_cmd``)
     - seq slots_prove
     - PDR, unbounded
     - proved
     - ``s_array_start``, ``s_array_steps``, ``s_array_no_stray``, ``s_array_stop``,
       ``s_drain_slot``, ``s_drain_fields``, ``s_crow``, ``s_crow_slot``, ``s_result``,
       ``s_commands``, and ``a_arr_slot``, ``a_arr_ctl``, ``a_drain``, ``a_crow_slot``,
       ``a_crow``, ``a_result``, ``a_mem_cmd``, ``a_zero_cmd`` and ``a_csr_cmd`` in
       ``mxu_seq_checker``
   * - five sequencer cover points, among them a chained op that drains once
     - seq cover
     - cover, depth 40
     - all reached
     - event counts of ``tb_fv_seq``
   * - the INT pair of every cell equals the product sum modulo 2^32 (``f_pair_exact``)
     - arr cell00 to cell11, pe_prove (1x1)
     - k-induction, depth 6
     - proved
     - ``s_pair_exact``, ``s_pair_loads``, ``s_pair_adds``, ``s_pair_holds``, and
       ``a_pair_exact`` in ``mxu_pe``
   * - every 3:2 level of the window tree and both accumulator levels keep the sum of their rows
       modulo 2^WIN_W, for any rows (``f_csa_exact``)
     - arr csa_prove
     - k-induction, depth 1
     - proved
     - ``s_csa_exact``
   * - the pair of every cell in E4M3 and E5M2 equals the placed product sum modulo 2^WIN_W
       (``f_pair_fp_exact``)
     - arr fp00 to fp11
     - k-induction, depth 6
     - proved
     - ``s_pair_fp_exact``, and ``a_pair_exact`` in ``mxu_pe``
   * - in every cycle but beat 1 the bus of each pair of the column carries the even row's pair
       and side data, in beat 1 it carries the odd row as it stood in the drain cycle, and the
       beat 1 flag of every pair follows the drain cycle (``f_drain_even``, ``f_drain_odd``,
       ``f_drain_beat1``)
     - arr drain0, drain1, drainfp0, drainfp1
     - k-induction, depth 6
     - proved
     - ``s_drain_even``, ``s_drain_odd``, ``s_drain_beat1``, and ``a_bus_even_row``,
       ``a_bus_odd_row`` and ``a_beat1_after_drain`` in ``mxu_arr``
   * - both INT pairs of the column are exact, and the bus sum equals the even row's shadow sum
       in beat 0 and the odd row's shadow sum from the drain cycle in beat 1, modulo 2^32
       (``f_pair_exact``, ``f_drain_exact``)
     - arr drain0, drain1
     - k-induction, depth 6
     - proved
     - ``s_pair_exact``, ``s_drain_exact``
   * - the same in E4M3 and E5M2 modulo 2^WIN_W (``f_pair_fp_exact``, ``f_drain_fp_exact``)
     - arr drainfp0, drainfp1
     - k-induction, depth 6
     - proved
     - ``s_pair_fp_exact``, ``s_drain_fp_exact``
   * - in every step each cell sees the A operand of its own row and the B operand of its own
       column, decoded from the slices of the cycle before (``f_operands_step``)
     - arr operands
     - k-induction, depth 6
     - proved
     - ``s_operands_step``, and ``a_a_opnd_step`` and ``a_b_opnd_step`` in ``mxu_arr``
   * - the valid, load and FP controls at every cell equal those of the held op, so every row
       has the same controls, and ``o_arr_ctl`` carries the held op in a step and zero in any
       other cycle (``f_controls_step``)
     - arr controls
     - k-induction, depth 6
     - proved
     - ``s_controls_step``, and ``a_row_ctl_equal`` and ``a_row_ctl_decode`` in ``mxu_arr``
   * - from the reset edge until the first step, the controls at every cell and ``o_arr_ctl``
       are zero (``f_controls_reset``)
     - arr controls
     - k-induction, depth 6
     - proved
     - ``s_controls_reset``
   * - in a cycle without a step, valid is low at every cell and in ``o_arr_ctl``, and every cell
       keeps its pair and side data across the edge (``f_idle_valid_low``, ``f_idle_holds``)
     - arr idle
     - k-induction, depth 6
     - proved
     - ``s_idle_valid_low``, ``s_idle_holds``, and ``a_idle_valid_low`` in ``mxu_arr`` and
       ``a_idle_holds`` in ``mxu_pe`` (with the scan enable low)
   * - the idle cycle after the last step of an op that started in view (``c_idle_after_last``)
     - arr stage_cover
     - cover, depth 20
     - reached
     - event counts of ``tb_fv_arr``
   * - three drain cover points: the odd cells of an INT and of an FP op move on while the copy
       holds (``c_drain_next_int``, ``c_drain_next_fp``), and a second drain one op later reloads
       the copy with a new value (``c_drain_reuse``)
     - arr drain_cover
     - cover, depth 80
     - all reached
     - event counts of ``tb_fv_arr``
   * - three array cover points: an INT4 chain, a gated step, an FP product placed 48 bits up or
       more
     - arr cover
     - cover, depth 80
     - all reached
     - event counts of ``tb_fv_arr``

``make formal`` has 26 items: the 24 tasks of the table and the two harness simulations. The
last full run was the ``make formal`` of the last ``.ci/run``, on the job slots of ``make ci``
beside the other targets, and it passed 26 of 26. drain0 and drain1 now run in bitwuzla and took
399 s and 398 s, and drainfp0 in yices took 363 s, against the limit of 1,200 s. In the run
before, drain0 took 988 s in yices.

The full run before it, made before the operand registers moved into mxu_arr with
``FORMAL_JOBS=3`` on the 8-core machine beside other runs at a load average near 10, passed 22 of
22 (20 tasks then) in 14 min 14 s of wall time, and the five drain tasks took 270 to 370 seconds
each.

After the move we ran the 20 arr tasks and both harness simulations with ``FORMAL_JOBS=2`` beside
layout runs, at a load average near 15. All 22 items passed in 32 min 25 s of wall time. The seq
tasks read nothing that changed and were not run again. With two slots the induction of a task
waits for its base case, so drain0 took 780 seconds (223 s and 546 s), which is 120 seconds short
of the task limit. The other drain tasks took 329 to 582 seconds, the cell and fp tasks 107 to
179 seconds, and the four register stage tasks 9 to 23 seconds. Run by itself at a similar load,
with base case and induction side by side, drain0 took 491 seconds against 414 seconds before the
move, so the register stage costs it about a fifth more time. The harness simulation was run again after its reset stimulus
changed, and passed.

Lemmas
~~~~~~

The pair proofs assume two lemmas that the solver would take too long to carry, and the harness
simulation checks both for every input. Its first phase steps every operand byte pair through
every lane of every cell in each format and sign mode (16 x 65,536 steps).

- The lane lemma (``m_lane_exact``, checked by ``s_lane_exact``) says that the lane pair sums to
  the plain lane product plus LANE_BIAS. The INT proofs assume it.
- The placement lemma (``m_placed_exact``, checked by ``s_placed_exact``) says that the two placed
  rows of a lane sum to the lane product at its offset, and that a lane with a zero operand has a
  zero product. The FP proofs assume it.

The FP proofs also cut the placed rows of every cell loose (Yosys ``cutpoint``), so the solver sees
the window tree and the accumulator with free rows, bounded only by the placement lemma and by the
carry-save lemma of csa_prove. We split the FP proof this way because a first version that left
the 76-bit tree to the solver did not finish within five minutes in yices, nor within four minutes
in bitwuzla or boolector, while each level alone takes seconds.

The harness decodes every FP8 operand by itself as a significand times 2^(e - 1) and splits each
product at a multiple of four bits, as the window places it. The offsets (0 to 14 units of four
bits) follow from the operand bytes and are otherwise free. ``s_fp_split`` holds the split product
to the whole product.

Induction attempt
~~~~~~~~~~~~~~~~~

We ran k-induction with yices at length 24 on the ordering and the slot properties (seq tasks
order_kind and slots_kind). The slot properties close, in 597 seconds on a loaded machine. The
ordering properties do not, because the induction step finds a start state that reset never
reaches, in which ``f_crow_read`` fails. PDR (``abc pdr``) proves both sets without further
invariants, so ``make formal`` uses it. The induction tasks run with
``make formal PROOFS="seq:order_kind seq:slots_kind" FORMAL_TIMEOUT=1800``. The bounded tasks
order_bmc and slots_bmc (``abc bmc3``, depth 64, which covers two chained ops of 54 cycles) are
kept in the same file and are not run by default.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv``, a one-line fault, to its own copy
of the tree and runs the row's unit testbench on that copy, built at a 4x4 array with the C++ at
-O0. Under ``make -j`` two rows are built and run at a time. A row is killed when its test
fails, and the test must first pass on an unchanged copy. A build error or a run past the
wall-clock limit is no kill. At most two rows are waived, each with a reason and an equivalence
proof that runs every time.

``dv/mutants/draw.sh`` draws the rows. For each quota of a unit and a class it shuffles the
eligible lines of the unit's files with a fixed seed and applies the first operator of
``dv/mutants/operators.txt`` that changes the line, starting at the operator whose index is the
row number modulo the number of operators. A row leaves the table only when it does not build or
its line is gone, and a later draw only adds rows. A quota may also name one file with no file list
of its own (``arr`` for ``rtl/mxu_arr.sv``), and its rows come on top of those of the unit that
holds the file. When a row leaves the table, its quota drops by one, so that the line is not drawn
again. The first line of the table marks the rows as deliberate test bugs, which are planted only
in copies of the tree.

When the step controls, the op register and the operand registers moved from ``mxu_unpk`` into
``mxu_arr``, the old text of every row was still in the RTL, exactly once, so no row left the
table. The rows on ``mxu_unpk`` kept their line numbers. The line numbers of rows in several other
files are older than their files, and ``dv/mutants/run.sh`` places such a row at the nearest line
with its old text. We then drew three rows on ``rtl/mxu_arr.sv`` (quotas ``arr control 2`` and
``arr datapath 1``):

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - m32
     - test enable of the drain register clock gate tied high, so the register loads every cycle
     - survived the first run, killed once ``tb_arr`` checked the drain registers. The row left
       the table when the scan enable replaced the constant of its line (DR-25)
   * - m33
     - the two inputs of the drain bus multiplexer swapped
     - does not build, because the operator cut ``pe_out[2*pair][col]`` inside its index. The row
       left the table, and the control quota of ``arr`` dropped to 1
   * - m34
     - beat flag reset to 1
     - killed in ``tb_arr`` by the assertion ``a_beat1_after_drain``. With assertions off, a
       planted copy fails the check of the even rows

Note that no operator of that draw changed a line of the step control copies, the op register
or the operand registers. Those lines are plain register transfers, reset values of ``'0`` and a
multiplexer with ``'0`` on one side. The only line within reach was the test enable of the operand
clock gates, and its text is the same as that of the drain register gate, so the draw took it
once, at the drain gate.

After the move we ran the rows of ``tb_arr`` and ``tb_fpal`` and the new rows with
``PARALLEL=2 MUTANT_SIZE=4 bash dv/mutants/run.sh build/mut`` and the row names:

.. list-table::
   :header-rows: 1

   * - Rows
     - Result
   * - m16, m17, m19 to m25, m31 to m34
     - 11 killed, m32 survived, m33 does not build
   * - m16, m22, m24, m25, m31 to m34, with the drain register checks
     - 7 killed, m33 does not build
   * - m16, m22, m24, m25, m31, m32, m34, with the operand register check as well
     - 7 killed

The other rows were not run after the move until the last ``.ci/run``.

Register draw
~~~~~~~~~~~~~

To reach those registers we made three changes to the draw and then drew four more rows:

- Two operators were added at the end of the list, ``zero_to_ones`` (a fill or reset value of
  ``'0`` becomes ``'1``) and ``hold_register`` (a register assignment keeps the register's own
  value, so it never loads). The older operators keep their indices.
- ``ctl`` joined the control words, so that the step control copies and the op register count as
  control. No earlier row of ``trf``, ``res`` or ``arr`` names it, so no earlier class changed.
- ``DRAW_LINES`` (``file:first-last``) holds a draw to one line range. The ``arr`` quotas rose to
  ``arr control 3`` and ``arr datapath 3``.

The draw was run as ``DRAW_LINES=rtl/mxu_arr.sv:41-109 bash dv/mutants/draw.sh``, which covers the
step control block, the operand registers and the op register output. We held it to that range
because an open draw of ``arr`` would have taken its rows from any line of the file, the drain
buses included, and the gap to close was the registers. The rows were committed before they ran.

.. list-table::
   :header-rows: 1

   * - Row
     - Class
     - Fault
     - Result
   * - m35
     - control
     - the op register for ``mxu_res`` takes all ones, not zero, when no step is valid
     - killed in ``tb_arr`` by the op register check in the first cycle after reset
   * - m36
     - control
     - the step control copy of every row resets to all ones
     - killed in ``tb_arr`` by the assertion ``a_row_ctl_decode``
   * - m37
     - datapath
     - the A operand registers never load
     - killed in ``tb_arr`` by the assertion ``a_a_opnd_step``
   * - m38
     - datapath
     - the B operand registers never load
     - killed in ``tb_arr`` by the assertion ``a_b_opnd_step``

We ran them with ``PARALLEL=2 MUTANT_SIZE=4 bash dv/mutants/run.sh build/mut m35 m36 m37 m38``.
The unmutated ``tb_arr`` passed, and all four rows were killed in 216 s. Because m36 to m38 were
killed by assertions of ``mxu_arr`` itself, we also ran their planted copies with
``+verilator+noassert``. The ``tb_arr`` checks then fail as well (m36 on the step control check
after the one-cycle reset of the script, m37 and m38 on the result of the first op), and the
unmutated bench passes with the same setting. No row survived, so no test was added and no waiver
was used.

The whole table of 36 rows then ran in the ``make mutants`` of the ``.ci/run`` before the scan
enable, and 35 rows were killed and m28 was waived with its proof. The per-row copies of the gating enable came after
the draw and changed the spacing of the line of m36 (Verible aligns the assignments of a block), so
``dv/mutants/run.sh`` takes a run of blanks as one when it looks for the line of a row.

Scan draw
~~~~~~~~~

After m32 left the table, we held a draw with ``DRAW_LINES`` to the lines that no row reached: the
test enables of the array and the cell, the reset of the op register, and the loads of the step
control copies and the gating copies. It needed three changes to ``dv/mutants/draw.sh`` and one
operator:

- ``DRAW_LINES`` takes several ranges, separated by blanks.
- A quota takes a fourth field that names the catching test. The ``pe`` quota names ``tb_arr``,
  because ``tb_fpal`` ties the scan enable of its cell low.
- The ``arr`` control quota is 6, and a quota of ``pe control 1`` was added.
- ``tie_low`` was added at the end of ``dv/mutants/operators.txt``. It ties a port connection of one
  signal name to ``1'b0``.

The three test enables of ``mxu_arr`` have the same text, and a text is drawn only once, so the
draw took the B operand gate. The table now has 40 rows.

.. list-table::
   :header-rows: 1

   * - Row
     - Class
     - Fault
     - Result
   * - m39
     - control
     - the test enable of the B operand clock gates of ``mxu_arr`` tied to ``1'b0``
     - killed in ``tb_arr`` by the clock count
   * - m40
     - control
     - the op register for ``mxu_res`` resets to all ones
     - killed in ``tb_arr`` by the assertion ``a_no_store_step``, and with assertions compiled
       out by the op register check
   * - m41
     - control
     - the step control copies never load
     - killed in ``tb_arr`` by the step control check
   * - m42
     - control
     - the copies of the gating enable never load
     - killed in ``tb_arr`` by the gating enable check
   * - m43
     - control
     - the test enable of the accumulator clock gate of ``mxu_pe`` tied to ``1'b0``
     - killed in ``tb_arr`` by the clock count

We first ran the five rows alone with ``PARALLEL=2 MUTANT_SIZE=4 bash dv/mutants/run.sh
build/mutants m39 m40 m41 m42 m43``, and all five were killed in 142 s. The whole table of 40 rows
then ran in the ``make mutants`` of the last ``.ci/run``, where 39 rows were killed, m39 to m43
among them, and m28 was waived with its proof.

Some register lines are still reached by no row. The test enables of the A operand gates and of
the drain gates carry the text of m39's line. The planted faults of ``tb_arr`` (Unit testbenches)
show that its clock count catches either of them tied to 0. The clock enables of the gates and the
``assign`` lines have no row either.

Running
-------

``make test`` and ``make coverage`` take these settings from the environment:

- ``JOBS``, the builds and runs at once (every core by default)
- ``TEST_TIMEOUT``, the limit of one run in seconds (300 by default)
- ``UNIT_SIZE``, the array size (ROWS = COLS) of ``tb_arr`` and ``tb_res``, full size by default.
  Their 2x2 runs ``tb_arr_2`` and ``tb_res_2`` are built whatever the setting
- ``CXX_OPT``, the C++ optimization of every build (for example ``-O0``)
- ``STEPS``, ``top`` to make the top-level build alone and ``run`` to run the tests on the build
  that a ``top`` step left in the same folder. ``make ci`` uses the two steps, so that the proofs
  can wait for the top-level build.

Every build compiles the fast code of the model at -O1 (``OPT_FAST``) instead of the -Os of
Verilator's make file. At -Os the largest function of the top-level bench with coverage, the
nonblocking updates of the design in one function of about 20,000 lines, took 238 s to compile,
and at -O1 it took 18 s. We verilated the bench once with coverage and compiled the same sources
both ways (``make -j2 -f Vtb_top.mk``, with ``OPT_FAST=-O1`` for the second) beside a layout, at
a load average of 15 to 20 on 8 cores. The 287 fast files took 1,532 s of compile time at -Os and
1,068 s at -O1, and the 496 slow files, at -O0 in both, 913 s. The longest file at -O1 is a test
class of 59 s. The runs did not get slower: side by side on the two builds, ``crand_mem.66`` took
78.3 s at -Os and 66.8 s at -O1, and ``reset_sweep.86`` 129.3 s and 109.2 s, with identical
coverage data files. ``tb_res_lane`` was then built through ``run_tests.sh`` with the new option
and passed.

The test list gives each test and its seed. A test is built and run from the repository root:

::

   verilator --binary --timing --assert -Wno-fatal -j 8 --top-module tb_top \
     -f rtl/mxu.f -f dv/tb/tb.f -Mdir build/top
   build/top/Vtb_top +TEST=smoke_int8 +SEED=1 +verilator+rand+reset+2 +verilator+seed+1

For the cover points the same build takes ``--coverage-user``, and each run writes its own data
file, which the script then reads (it also takes a folder of data files):

::

   build/top/Vtb_top +TEST=smoke_int8 +SEED=1 +verilator+rand+reset+2 +verilator+seed+1 \
     +verilator+coverage+file+build/cover/smoke_int8.dat
   python3 dv/scripts/cover_points.py build/cover

The script merges the counts by bin and prints every bin with its count. It fails on a missing
or unreadable data file, a point of the plan that is not in the data or the reverse, a zero bin
without a waiver, and a waiver that matches no bin.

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
     - Measured by ``make gl`` on the commit that added the scan enable, whose synthesized RTL is that of this tree
   * - cells of the 4x4 netlist
     - 227,870, with 32 RAM black boxes (235,015 before the scan enable, from the mapping alone, as the README says)
   * - synthesis time
     - 970 s beside a layout
   * - Icarus compile and run
     - 26 s and 25 s
   * - result
     - RESULT: PASS, every op done and the unit idle 67 cycles after reset

The check has been run with one reset, one MMA case and no faults or flushes. The RTL cross-check
(``make gl GL_STEPS=rtl``, Verilator with the RTL assertions on) passed in the same 67 cycles as
the netlist in the run recorded when the check was added, before the operand registers moved into
``mxu_arr``. It is not one of the default steps, and no later run of it is recorded.

To make sure that the check can fail, we ran it on two planted faults, each in a copy. A copy of
the netlist whose ``o_idle`` flop holds its own output never leaves X, and the test fails on
``o_idle unknown`` from the first cycle after reset. A copy of the vector file with one expected
word changed fails on that word alone.
