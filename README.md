# Abiul-MXU

Abiul-MXU is a tightly coupled matrix unit for a server CPU core, in synthesizable SystemVerilog. It
computes C += A x B^T on eight 1 KiB input tiles and four 16x16 accumulator tiles with a 16x16
output-stationary array of Booth carry-save dot-product cells. Every tile operation takes 16 cycles
whatever its data. Micro-ops from the core enter an 8-entry queue with a tile scoreboard, and tiles
move through a 64-byte tagged, out-of-order port to the core's load-store unit.

```
 core port <--> mxu_seq (queue, scoreboard, slot table, flush, fault freeze, trap)
                  |  array slots          | memory ops          | CSR ops
                  v                       v                     v
 LSU port <---> mxu_ldst (addr gen, 32 tags, contexts, faults, store buffer) <-> mxu_csr
                 | load rows      ^ store columns     ^ C rows, C load rows
                 v                |                   |
              mxu_trf (8 input tiles, 16 skewed banks) +--> mxu_res (2 halves: C rows, CPA, FP32 round)
                 | A and B K-slices (2 x 16 x 4 B)            ^ 8 x 16 drain buses, two beats
                 v                                            |
              mxu_unpk (decode, Booth encode) -------------> mxu_arr (operand registers, 16x16 mxu_pe with mxu_fpal)
```

## Features

- 1,024 INT8 or 2,048 INT4 multiply-accumulates a cycle, each operand signed or unsigned, with
  INT32 accumulation that wraps.
- 1,024 FP8 products a cycle in E4M3 and E5M2, summed exactly with the FP32 C element and rounded
  once to nearest even. Subnormals are kept, special values give the canonical NaN, and invalid and
  inexact are sticky flags in FFLAGS.
- Radix-4 Booth partial products of every K pair of a step and the accumulator pair in one
  carry-save tree per cell. The single carry-propagate add happens in the result stage.
- INT chains into one C stay in carry-save form and issue back to back. FP rounding of one op
  overlaps the products of the next. MMAs on one C issue every 16 cycles in any format mix.
- LOAD and STORE of all 12 tiles with a base, a row stride and a start row, up to 32 rows in flight,
  precise faults with a restart row, trap and replay, and flush.
- The two rows of each row pair share one drain bus per column and leave the array in two beats,
  the odd row from a register beside the pair, into result lanes in two halves at opposite edges
  of the array. The specification counts the full-size wiring against the routing tracks.
- The operands of a step are decoded in mxu_unpk, which has no register, and held in one
  register per A row and per B column in mxu_arr, placed at the middle of its line.
- Accumulator clock gating on zero Booth digits, switched by CFG, with identical results and timing.
- CSRs (ID, CFG, FFLAGS, RESTART, FAULT_INFO, STATUS) and a C register header in
  include/mxu_regs.h.

## Documents

The documents in doc/ are:

- Abiul-MXU specification, with the design, pipeline and slot table, chains, issue rules and targets.
- Abiul-MXU interface, with the ports, micro-ops, arithmetic, ordering, faults, reset and registers.
- Design review, with the review findings and the tests that cover them.
- Abiul-MXU verification plan, with the testbench and the test plan.
- Memory-port protocol models, with the Murphi models of the memory-port protocol.

## Running

The test command is `make ci`, which CI runs through .ci/run. Its closing line counts every test
run, coverage check, proof task and mutant.

| target | what it does |
|---|---|
| make ci | lint, coverage (which runs the tests), elab, formal and mutants |
| make lint | Verilator -Wall and slang on the full-size, 4x4 and 2x2 builds |
| make test | every unit testbench and every top-level run of dv/tests/tests.list |
| make coverage | the runs of make test built with line and user coverage, failing on a failed test, on less than 90% of the lines or branches of rtl/, or on a cover point of the test plan that is neither hit nor waived |
| make elab | Yosys reads the design at 4x4 and 2x2 and checks for latches, loops, undriven and multiply driven nets |
| make formal | SymbiYosys proofs at a 2x2 array, and the same properties as concurrent assertions in Verilator |
| make mutants | the 32 one-line RTL faults of dv/mutants/mutants.tsv against their unit tests, and the proof of the waived row |
| make model | the two Murphi models (needs the Debian package rumur), outside CI |
| make synth | full-size synthesis for ASAP7 and OpenSTA at the slow corner, outside CI |
| make pnr | routed layout unit by unit at a 4x4 array in the OpenROAD flow for ASAP7, then make gl, outside CI |
| make arr_full | mxu_arr at full size through global routing, with its wire figures, outside CI |
| make gl | the 4x4 netlist from unknown state in Icarus with one INT8 tile multiply, outside CI |

.ci/run calls `make -k -j N --output-sync=target ci`, where N is the number of cores. The five
targets run side by side, and every build, C++ compile, test run, sby process and mutant job inside
them takes one of the same N job slots. The top-level build starts first, and each test run starts
as soon as its own build is done. A target run alone takes `JOBS` slots (make test and
make coverage), `FORMAL_JOBS` (make formal) or `PARALLEL` (make mutants), every core by default, or
the caller's slots under `make -j`.

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices and abc,
OpenSTA, Icarus Verilog and the OpenROAD flow's ASAP7 platform. The vector generators need numpy
and ml-dtypes, and randomize() in the top-level testbench needs the z3 solver. .ci/run installs
these three.

## Measured results

Targets are the specification's. The test figures come from the runs of the last `.ci/run`
(`make ci`, in which `make coverage` runs the tests).

| figure | target | measured | measured by |
|---|---|---|---|
| MMA issue to last C row readable by a STORE or READC | at most 22 cycles | 22 cycles in INT8, INT4, E4M3 and E5M2 | `make coverage`, latency_22 |
| array busy, 512-op random MMA mix on preloaded tiles | at least 97% | 100.0% | `make coverage`, busy_97 |
| back-to-back MMAs on one C, every format pair | every 16 cycles | 16 cycles | `make coverage`, b2b_same_c |
| back-to-back MMAs on different C tiles, drains reusing the drain registers | every 16 cycles | 16 cycles in every format | `make coverage`, drain_reuse |
| tile load bandwidth, LSU latency uniform 4 to 30 cycles | at least 60 B/cycle | 62.4 B/cycle | `make coverage`, load_bw |
| double-buffered load and compute loop | none (figure only) | 50.4% array busy, 32.2 B/cycle | `make coverage`, dbuf_stream |
| tests | all pass | 85 of 85 (9 unit testbenches, with tb_arr and tb_res also at 2x2, and 74 top-level runs) | `make coverage` |
| lines of rtl/ with a coverage point | at least 90% | 100.0% (1,032 of 1,032) with the two listed exclusions | `make coverage` |
| branches of rtl/ | at least 90% | 100.0% (352 of 352) with the two listed exclusions | `make coverage` |
| cover bins of the test plan | every bin hit or waived | 192 of 194 hit, 2 waived | `make coverage` |
| proof tasks and harness simulations | all pass | 26 of 26 (24 tasks, 2 harness simulations) | `make formal` |
| mutants | every row killed, at most two waived | 31 killed, 1 waived (m28, proved equivalent) | `make mutants` |
| .ci/run wall time | about 30 minutes | 33 min 48 s, beside four layout and synthesis runs at lower priority | `.ci/run` |
| worst setup slack at 2.5 ns, slow corner, before placement | 0 ps or more | +864.7 ps (TNS 0), hold +44.0 ps | `make synth` |
| cells, full size | none (about 2 million estimated before the RTL) | about 3.04 million (PE 6,272, FP lane 7,242, drain registers 20,864 flops) | `make synth` |
| 4x4 netlist from unknown state: outputs inactive in reset and known after it, LOAD, INT8 MMA and STORE against the vectors | pass | pass, idle 67 cycles after reset | `make gl` |
| cells, 4x4 netlist | none | 227,528 (32 RAM black boxes) | `make gl` |

That .ci/run, on a clean clone with an empty HOME, printed 147 passed, 0 failed. It ran on 8
cores beside the full-size mxu_arr layout, two 4x4 unit layouts and a synthesis run, all at a
lower scheduling priority, and it took 33 min 48 s, past the half hour. Its longest step was the
full-size top-level build with coverage (1,703 s, against 1,027 s in the run before on a quieter
machine). The checker loops of tb_arr and the row and column loops of tb_res are kept rolled,
because unrolled they made one C++ function that took 16 of the 17 minutes of the tb_arr build in
an earlier run.

`make synth` times the block with ideal clocks and no wire load, and the PE and FP lane are timed in
their own runs and stand in the block run as timing models. Its first run on the drain design
missed by 97.0 ps on the lane valid of mxu_res, one gate that drove all 128 lanes from the drain
flop of mxu_seq. mxu_res now takes the drain a cycle early into one copy of the lane controls per
row pair, and the figures above are from the run after that change. The worst path of the block is
`i_mem_req_ready` into the tag table of mxu_ldst. The dbuf_stream figure is bounded by the port,
because each 16-cycle MMA needs two 1 KiB tiles while the port moves 1 KiB in 16 cycles.

`make coverage` runs 9 unit testbenches (tb_arr and tb_res at full size and at 2x2) and 74 top-level
runs at fixed seeds from random initial
state. Thirteen of the top-level runs are constrained-random tests (crand_*), which draw micro-ops,
tile images and the behaviour of the core and LSU models from classes with constraints. Verilator
places coverage points only in procedural code, so continuous assignments (most of the array
wiring and of the input tile file) are not measured. The two exclusions and their reasons are in
dv/tests/coverage_exclusions.txt, and the two waived cover bins in dv/tests/cover_waivers.txt.

`make formal` proves at a 2x2 array with 2 K pairs a step and 16 steps. The carry-save pair of every
cell equals the product sum modulo 2^32 in INT8 and INT4, and the placed product sum modulo 2^WIN_W
in E4M3 and E5M2 (k-induction). The drain bus of a column carries the even row's pair in beat 0 and
the odd row's pair as it stood in the drain cycle in beat 1, so the drained sum is exact under the
same moduli (k-induction, drain0, drain1, drainfp0 and drainfp1), and a cover task reaches a drain
whose odd cells move on while the copy holds and a second drain that reloads it. The queue issues in
order with nothing lost or doubled (k-induction). No read sees a tile with a write in flight, and
every issued op runs in its fixed slot (PDR, unbounded). In every array step each cell sees the
operands decoded from its own row's and column's slices of the cycle before, the step controls of
every row equal the registered op, and the controls are low from reset to the first step and
after the last, with every accumulator holding (k-induction, operands, controls and idle). Every
proved property also runs as a concurrent assertion in a Verilator simulation of the same harness,
in the same target, and all but three (Known issues) stand as assertions in the RTL, which every
test runs. The proof list is in
the Formal proofs section of the verification plan.

`make mutants` applies each row of dv/mutants/mutants.tsv to its own copy of the tree and builds and
runs the row's unit testbench from that copy. The array and result-stage testbenches are built at a
4x4 array and the C++ at -O0, and the builds share the target's job slots. Every catching test must
first pass on an unmutated copy built the same way. A build error or a run past its wall-clock limit
is no kill. Rows were only added to the table after it was committed, and the old text of every row is still
in the RTL. When the operand registers moved into mxu_arr, the script drew three more rows on
that file by the same rule (m32 to m34). m33 cut an index in half and did not build, so it left
the table. The m28 row changes `<` to `<=` in the C shift clamp of mxu_res_lane, where both branches
give a shift of 0 at the boundary. It is waived in dv/mutants/waivers.tsv, and its Yosys proof
(dv/mutants/m28_equiv.ys, equiv_make, equiv_simple and equiv_induct) runs in every `make mutants`
and fails the target if a cell stays unproven. The drawing rule of dv/mutants/draw.sh put the first 15 rows
in control logic and 15 in the datapath by file and keyword. Read line by line, m10 (the row address
adder), m12 (an ID field shift) and m14 (a rotator mux, which the rule counts as control because the
word stage contains tag) are datapath, and m20 (a side-register enable) is control, so by that
reading 13 rows are in control logic and 17 in the datapath.

`make gl` synthesizes the 4x4 top flat for ASAP7 with the RAM wrapper kept as a black box, and runs
the netlist in Icarus Verilog with the platform's cell models and the behavioural RAM, from unknown
state. Its last synthesis, of this RTL beside the layout runs, took 1,549 s, and the Icarus compile
and run took 34 s and 34 s. The testbench then changed in form only (one per-cycle task), and
`make gl GL_STEPS=sim` on this tree ran it against the same netlist and passed.
`make gl GL_STEPS=rtl` runs the same testbench on the RTL in Verilator.

`make model` checks the two Murphi models of the memory-port protocol.

## Layout

`make pnr` takes the block to routed layout in the stock OpenROAD flow for ASAP7 ($FLOW_HOME).
The 4x4 array is past 40,000 cells, so we lay it out unit by unit from one configuration,
syn/pnr/config.mk, which takes the unit in MXU_UNIT and the array size in MXU_SIZE. Each unit is
timed with the block SDC (syn/mxu.sdc, as in make synth) at a 2.5 ns clock, at the slow (WC) and
fast (BC) corners.

Every port delay is given against a virtual clock, port_clock, whose source latency stands for
the insertion delay of the core's flops on the same tree (Port timing in the interface document).
A unit port has no block-level constraint, so it takes the unit-port delays of the SDC (20% of
the cycle at most, 25 ps in and 0 ps out at least). Before clock tree synthesis the latency is a
100 ps budget. After it, syn/pnr/port_latency.tcl runs in place of the stock repair. It sets the
unit's own mean insertion delay at the slow corner as the latency, raises the minimum output delay
by the gap to the fast-corner mean, and then repairs. Each unit's signoff writes one input and one
output path with the latency, and report.py fails without them.

- mxu_pe (with its mxu_fpal) and mxu_res_lane are laid out alone with no signal above M4, a power
  grid of their own up to M4 (syn/pnr/pdn_leaf.tcl) and pins on the edges that face their buses
  (syn/pnr/pins.tcl). Their abstracts are placed as macros in mxu_arr (16) and mxu_res (8)
  with an 8 um halo, so that the parent's own cells (drain registers, C tiles) sit in channels
  between them. The parent grid (syn/pnr/pdn_leaves.tcl) feeds the leaves' M4 pins from sparse M5
  stripes and leaves M7 free for signals.
- mxu_trf places its 32 banks as fakeregfile_32x46 macros through the RAM wrapper of make synth.
- syn/pnr/pins.tcl also puts the B operands of mxu_arr on its top edge, the A operands and the
  controls on its left edge and the drain buses on its bottom edge. mxu_arr is laid out at 50%
  utilization, the leaves at 35% and the other units at 40%.
- mxu_seq, mxu_ldst, mxu_unpk and mxu_csr are laid out flat.
- The reset port is a false path during the floorplan repair, because its net has no buffers
  before placement. The exception is removed before the floorplan SDC is written, so every later
  stage times the reset.
- `make pnr` lays out PNR_JOBS units at once (3 by default), each on at most MXU_CORES cores (4
  by default) and from its own copy of rtl/ and syn/. The default unit list puts the longest run
  first and each leaf before the unit that places it, which starts only when the leaf's run has
  ended.

A unit passes when every net is routed, the router reports no DRC violation, the worst setup and
hold slack are 0 ps or more at WC and BC, and every data port has an input or output delay.
syn/pnr/report.py prints the figures below from the flow's reports and fails on a missing report,
an unparsed line or any missed criterion. The cell count and area leave out fillers and tap cells,
the port latency is the slow-corner mean insertion delay set after clock tree synthesis, and
slacks are in ps.

The figures below are from one complete `make pnr` (PNR_JOBS=3, MXU_CORES=4) on this tree, with
one difference. In that run the release field of the ID register read 0x10, a constant of
mxu_csr only, and it reads 0x01 here because the block is not released. The run failed on
mxu_arr_4, so its closing `make gl` did not run. `make gl` was run on its own on this tree and
passes (Measured results).

| unit | cells | macros | area (um2) | port latency | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | no delay | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mxu_pe | 7,101 | 0 | 866.7 | 216.4 | +603.5 | +105.8 | +1254.8 | +39.2 | 0 | 0 | 0 | pass |
| mxu_res_lane | 6,995 | 0 | 858.8 | 138.7 | +277.1 | +81.9 | +1110.5 | +50.3 | 0 | 0 | 0 | pass |
| mxu_ldst_4 | 30,595 | 0 | 4,246.0 | 296.7 | +391.0 | +82.4 | +641.7 | +0.5 | 0 | 0 | 0 | pass |
| mxu_unpk_4 | 8,680 | 0 | 1,154.5 | 162.1 | +873.6 | +85.5 | +1374.4 | +38.1 | 0 | 0 | 0 | pass |
| mxu_seq_4 | 9,402 | 0 | 1,420.4 | 200.8 | +336.8 | +84.6 | +426.5 | +34.4 | 0 | 0 | 0 | pass |
| mxu_csr_4 | 306 | 0 | 38.3 | 86.1 | +1505.4 | +76.0 | +1596.2 | +52.2 | 0 | 0 | 0 | pass |
| mxu_arr_4 | - | 16 | - | - | - | - | - | - | - | - | - | fail (global placement diverged) |
| mxu_res_4 | - | 8 | - | - | - | - | - | - | - | - | - | no figure (stopped in detailed routing) |
| mxu_trf_4 | 12,713 | 32 | 4,406.8 | 253.7 | +891.2 | +83.7 | +1331.2 | +4.3 | 0 | 0 | 0 | pass |

- mxu_trf_4 has the thinnest BC hold margin after mxu_ldst_4 (+4.3 ps).
- mxu_ldst_4 met hold at both corners with no hold buffer: the repair after clock tree synthesis
  and the one after global routing found no hold violation. Its BC hold margin is +0.5 ps.
  Detailed routing took 1 h 55 min and seven passes (8,178 violations after the first, 0 after
  the last) with a peak of 10.7 GB.
- Every unit that passes shows one input and one output path with the port clock latency in its
  signoff report (7_port_paths.txt).
- The mxu_pe abstract is 51.05 um square, and it blocks M1 to M4 only.
- mxu_arr_4 misses after two attempts. The first, at 40% utilization with the pins left to the
  flow, had no overflow in global routing (M5 11.7%, M6 11.0%, M7 1.2%), and the repair after
  global routing ended at -48.0 ps WC setup on 9 endpoints, worst at
  g_row[3].g_col[1].u_pe/i_b[33]. That path is the B broadcast from i_b_opnd at the unit edge
  through six buffers (580 ps) across a 326 um core, into a PE whose timing model needs i_b
  1,177 ps before the clock. That run was stopped after global routing, and its slack is the best
  figure. The second, in this run, put the B operands on the top edge (syn/pnr/pins.tcl) at 50%
  utilization. Its global placement diverged (GPL-0305) after 4,130 iterations, with 938 um2 of
  the unit's own cells between the 16 PE macros and their halos, inflated by 65% for routability
  and 33% for timing.
- mxu_res_4 did not finish in two attempts. The first was stopped in detailed routing in an
  earlier run. In this run its detailed routing was killed when the machine ran out
  of memory, at 20% of the first pass and 13.7 GB, beside the detailed routing of mxu_ldst_4. It
  was started again from its global route with two threads, reached 30% of the first pass with
  1,099 violations at 15.1 GB, and was stopped to leave the machine to the test runs, so it has no
  figure. It had no setup or hold violation after clock tree synthesis and no overflow in global
  routing (M2 10.4%), and the repair after global routing started from 22 hold endpoints. Why its
  router needs half again the memory of mxu_ldst_4 (10.7 GB) was not looked into.

## Known issues

The block has these open items. No test in the suite fails, and the known-issues test list is empty.

- `make pnr` does not pass for every unit, so the block is not released and the ID register's
  release field reads 0x01. mxu_arr_4 misses after two attempts (-48.0 ps WC setup on the B
  broadcast after global routing, then a global placement that diverged at 50% utilization).
  The B broadcast needs an RTL change, a register on the broadcast or a shorter path from the PE's
  i_b to its first flops (1,177 ps of the 2,500 ps cycle in the PE timing model), and neither was
  made. mxu_res_4 has no figure (see Layout).
- The flow times both corners with one set of constraints, so the port clock carries the
  slow-corner mean insertion delay, and the minimum output delay is raised by the gap to the
  fast-corner mean (108 ps in mxu_ldst). Input hold at the fast corner and output hold at the slow
  corner are then lenient by that gap. A latency per corner needs a constraint mode per corner,
  which the stock flow does not set up.
- The formal and mutant targets have wall-clock limits (900 s a proof task, 480 s a mutant run),
  so on a machine busy with other jobs they can fail a run that passes alone.
- STATUS read through a CSRR always shows busy set and freeze clear, because a CSRR waits for every
  older op and is in flight itself (Registers in the interface document). Only its queue count
  carries information, and there is no other way to read the register.
- The top-level testbench builds only at the full size, because it takes the array size from
  mxu_pkg. The 4x4 and 2x2 builds are covered by the unit testbenches, lint, elab and the proofs.
- The interface document does not say what o_idle shows in reset (it keeps its value for the
  first reset cycle and is high from the second), whether a one-cycle reset is allowed (the
  reset tests use it and pass), that i_flush is ignored in reset, or whether the rows of a STORE
  cut by reset were written (the reference model treats them as unknown).
- No test sends two ops with the same id while both are in flight. The interface says the id is
  never interpreted, and the core model never reuses a live id.
- The full-size wiring count and the far-pair delay in the Floorplan section of the specification
  are estimates. No run checks them, because `make synth` has no wires and the 4x4 layout has one
  pair per half, next to its edge. The far pairs' buses must take M7, because on M5 the path would
  use 490 ps of its 500 ps budget.
- The FP32 overflow flag is never set, because no sum of 64 FP8 products can overflow a finite
  FP32 C (see the Arithmetic section of the interface document).
- `i_mem_req_ready` drives the request register enable and the context updates directly. It is
  the worst path of the block (+864.7 ps before placement) and would want a skid buffer if the LSU's
  ready arrives late.
- The lane and placement lemmas under the carry-save proofs are checked by exhaustive simulation
  of the harness rather than by a solver.
- Every proved property stands as a concurrent assertion in the RTL (in mxu_seq_queue, mxu_pe,
  mxu_arr and mxu_seq_checker, which is bound into mxu_seq) and so runs in every test, except three.
  The 3:2 level lemma of the window tree (`f_csa_exact`) states the sum of free rows that the
  design never feeds on its own. The step controls being low from reset to the first step
  (`f_controls_reset`) falls in the reset cycles that the RTL assertions leave out. The FP side
  data holding in an idle cell (part of `f_idle_holds`) has no RTL assertion. Their twins run only
  in the Verilator simulation of the array harness, and the array unit testbench also checks the
  controls after reset.
- No mutant reaches the registers that moved into mxu_arr (the step-control copies, the op
  register and the operand registers). The fixed operator list has no fault for a plain register
  assignment or a reset to '0, so the draw found no eligible line there. They are covered by the
  array unit testbench, the array proofs and the RTL assertions.
- The synthesis flop mapping overstates sequential area, and the macro pin polarities of the
  fakeregfile wrapper are assumed from the Liberty file, which has no function.
- The FP vectors and the reference model share no code. The generator decodes FP8 with ml-dtypes,
  sums the products in Python fractions and rounds with its own code, while the model decodes the
  bit fields itself and sums in wide integers. Both follow the Arithmetic section of the interface
  document, so a misreading of that section (special values, flags, the canonical NaN) would be in
  both and would not show when they are compared.
- The Murphi models leave out the C tiles, drains, chains, READC, ZERO, CSR ops and request
  backpressure.
