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
              mxu_unpk (decode, Booth encode, broadcast) --> mxu_arr (16x16 mxu_pe, each with mxu_fpal)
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
- Accumulator clock gating on zero Booth digits, switched by CFG, with identical results and timing.
- CSRs (ID, CFG, FFLAGS, RESTART, FAULT_INFO, STATUS) and a C register header in
  include/mxu_regs.h.

## Documents

- doc/specification.rst: the design, pipeline and slot table, chains and issue rules.
- doc/interface.rst: ports, micro-ops, arithmetic, ordering, faults, reset and registers.
- doc/design_review.rst: review findings and the tests that cover them.
- doc/verification.rst: the testbench and the test plan.
- doc/protocol_model.rst: the Murphi models of the memory-port protocol.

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
| make mutants | the 30 one-line RTL faults of dv/mutants/mutants.tsv against their unit tests, and the proof of the waived row |
| make model | the two Murphi models (needs the Debian package rumur), outside CI |
| make synth | full-size synthesis for ASAP7 and OpenSTA at the slow corner, outside CI |
| make pnr | routed layout unit by unit at a 4x4 array in the OpenROAD flow for ASAP7, then make gl, outside CI |
| make gl | the 4x4 netlist from unknown state in Icarus with one INT8 tile multiply, outside CI |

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
| tile load bandwidth, LSU latency uniform 4 to 30 cycles | at least 60 B/cycle | 62.4 B/cycle | `make coverage`, load_bw |
| double-buffered load and compute loop | none (figure only) | 50.4% array busy, 32.2 B/cycle | `make coverage`, dbuf_stream |
| tests | all pass | 58 of 58 (9 unit testbenches, 49 top-level runs) | `make coverage` |
| lines of rtl/ with a coverage point | at least 90% | 100.0% (1,004 of 1,004), 99.8% without exclusions | `make coverage` |
| branches of rtl/ | at least 90% | 100.0% (344 of 344), 99.4% without exclusions | `make coverage` |
| cover bins of the test plan | every bin hit or waived | 192 of 194 hit, 2 waived | `make coverage` |
| proof tasks | all proved | 17 of 17 | `make formal` |
| mutants | every row killed, at most two waived | 29 killed, 1 waived (m28, proved equivalent) | `make mutants` |
| .ci/run wall time | about 30 minutes | 8 min 19 s on an idle 8-core machine | `.ci/run` |
| worst setup slack at 2.5 ns, slow corner, before placement | 0 ps or more | +850.5 ps (TNS 0), hold +44.0 ps | `make synth` |
| cells, full size | none (plan: about 2 million) | about 3.07 million (PE 6,272, FP lane 7,242) | `make synth` |
| 4x4 netlist from unknown state: outputs inactive in reset and known after it, LOAD, INT8 MMA and STORE against the vectors | pass | pass, idle 67 cycles after reset | `make gl` |
| cells, 4x4 netlist | none | 234,800 (17,577 flops, 32 RAM black boxes) | `make gl` |

The same .ci/run took 13 min 57 s while two layout runs used about six of the eight cores.

The `make synth` figures come from its last run, which was before the unit-input hold budget of
syn/mxu.sdc moved to a reference pin (a change to minimum delays of unit ports only). It was not run
again. `make synth` times the block with ideal clocks and no wire load, and the PE and FP lane are timed
in their own runs and stand in the block run as timing models. The dbuf_stream figure is bounded by
the port, because each 16-cycle MMA needs two 1 KiB tiles while the port moves 1 KiB in 16 cycles.

`make coverage` runs 9 unit testbenches and 49 top-level runs at fixed seeds from random initial
state. Twelve of the top-level runs are constrained-random tests (crand_*), which draw micro-ops,
tile images and the behaviour of the core and LSU models from classes with constraints. Verilator
places coverage points only in procedural code, so continuous assignments (the array wiring and
most of the input tile file) are not measured. The two exclusions and their reasons are in
dv/tests/coverage_exclusions.txt, and the two waived cover bins in dv/tests/cover_waivers.txt.

`make formal` proves at a 2x2 array with 2 K pairs a step and 16 steps. The carry-save pair of every
cell equals the product sum modulo 2^32 in INT8 and INT4, and the placed product sum modulo 2^WIN_W
in E4M3 and E5M2 (k-induction). The queue issues in order with nothing lost or doubled
(k-induction). No read sees a tile with a write in flight, and every issued op runs in its fixed
slot (PDR, unbounded). k-induction at length 24 closes for the slot properties but not for the
ordering ones, so PDR proves both. Every proved property also runs as a concurrent assertion in a
Verilator simulation of the same harness, in the same target, and all but the 3:2 level lemma
stand as assertions in the RTL, which every test runs. The proof list is in the Formal
proofs section of the verification plan.

`make mutants` applies each row of dv/mutants/mutants.tsv to its own copy of the tree and builds
and runs the row's unit testbench from that copy. The array and result-stage testbenches are built
at a 4x4 array and the C++ at -O0, one build per core. Every catching test must first pass on an
unmutated copy built the same way. A build error or a run past its wall-clock limit is no kill.
The m28 row changes `<` to `<=` in the C shift clamp of mxu_res_lane, where both branches give a
shift of 0 at the boundary. It is waived in dv/mutants/waivers.tsv, and its Yosys proof
(dv/mutants/m28_equiv.ys, equiv_make, equiv_simple and equiv_induct) runs in every `make mutants`
and fails the target if a cell stays unproven. The drawing rule of dv/mutants/draw.sh puts 15 rows
in control logic and 15 in the datapath by file and keyword. Read line by line, m10 (the row
address adder), m12 (an ID field shift) and m14 (a rotator mux, which the rule counts as control
because the word stage contains tag) are datapath, and m20 (a side-register enable) is control,
so by that reading 13 rows are in control logic and 17 in the datapath.

`make gl` synthesizes the 4x4 top flat for ASAP7 with the RAM wrapper kept as a black box, and
runs the netlist in Icarus Verilog with the platform's cell models and the behavioural RAM, from
unknown state. Synthesis took 655 s with little else on the machine, and the Icarus compile and run
took 12 s each. `make gl GL_STEPS=rtl` runs the same testbench on the RTL in Verilator.

`make model` checks the two Murphi models of the memory-port protocol.

## Layout

`make pnr` takes the block to routed layout in the stock OpenROAD flow for ASAP7 ($FLOW_HOME).
The 4x4 array is past 40,000 cells, so we lay it out unit by unit from one configuration,
syn/pnr/config.mk, which takes the unit in MXU_UNIT and the array size in MXU_SIZE. Each unit is
timed with the block SDC (syn/mxu.sdc, as in make synth) at a 2.5 ns clock. A unit port has no
block-level constraint, so it takes the default unit-port delays of the SDC (20% of the cycle at
most, 25 ps in and 0 ps out at least).

Inside the block, such a unit input is launched by a flop of a neighbouring unit on the same clock
tree. Its 25 ps minimum delay is therefore measured from the propagated clock at a register clock
pin of the unit (the first in name order), so the hold check sees about the same insertion delay
on both sides. The block ports of mxu_top keep their own values. Note that the flow writes the
SDC back after every stage, and OpenSTA then keeps one reference pin per port and clock for both
delays. In layout the 500 ps maximum delay of these inputs is also launched from that pin, which
makes setup tighter by the insertion delay at the pin.

- mxu_pe (with its mxu_fpal) and mxu_res_lane are laid out alone, with signal routing up to M6.
  Their abstracts (a LEF and a timing model per corner) are placed as macros in mxu_arr
  (16 instances) and mxu_res (8 lanes).
- An abstract blocks every layer the leaf uses over its whole area, so the leaf can only take
  supply from above. mxu_arr and mxu_res use the grid of syn/pnr/pdn_leaves.tcl, which is the
  platform grid without its ring plus M7 stripes that connect to the M6 power pins of the leaves.
- mxu_trf places its 32 banks as fakeregfile_32x46 macros through the RAM wrapper of make synth.
- mxu_seq, mxu_ldst, mxu_unpk and mxu_csr are laid out flat.
- The reset port is a false path during the floorplan repair, because its net has no buffers
  before placement. The exception is removed before the floorplan SDC is written, so every later
  stage times the reset.
- Layout takes at most 4 cores (MXU_CORES), and every unit runs on its own copy of rtl/ and syn/.

A unit passes when every net is routed, the router reports no DRC violation, the worst setup and
hold slack are 0 ps or more at the slow (WC) and fast (BC) corners, and every data port has an
input or output delay. syn/pnr/report.py prints the figures below from the flow's reports and
fails on a missing report, an unparsed line or any missed criterion. The cell count and area
leave out fillers and tap cells, and slacks are in ps.

The figures were measured by the run and report scripts of `make pnr` (with 2 or 3 cores each) on
the units that completed. A complete `make pnr` has not been run. Not every unit was laid out
with the current scripts:

- mxu_csr_4, mxu_unpk_4 and mxu_seq_4 were laid out before the unit-input hold change and have
  not been run again.
- mxu_trf_4, mxu_pe and mxu_res_lane were laid out with the current scripts. An earlier run of
  mxu_pe with routing up to M6 but with the earlier SDC missed WC hold by 0.3 ps on an input path
  (i_a into u_fpal.o_side), and mxu_arr_4 below placed its abstract.

| unit | cells | macros | area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | no delay | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| mxu_csr_4 | 319 | 0 | 41.1 | +1555.4 | +11.1 | +1667.7 | +19.8 | 0 | 0 | 0 | pass |
| mxu_pe | 7,092 | 0 | 864.6 | +652.5 | +71.7 | +1387.1 | +41.5 | 0 | 0 | 0 | pass |
| mxu_res_lane | 6,985 | 0 | 856.3 | +160.1 | +47.6 | +1017.3 | +23.1 | 0 | 0 | 0 | pass |
| mxu_unpk_4 | 9,819 | 0 | 1,237.0 | +978.9 | +38.7 | +1502.3 | +17.1 | 0 | 0 | 0 | pass |
| mxu_seq_4 | 11,005 | 0 | 1,538.8 | +295.7 | +50.7 | +407.2 | +20.5 | 0 | 0 | 0 | pass |
| mxu_trf_4 | 12,781 | 32 | 4,411.0 | +802.2 | +49.4 | +1433.7 | +7.0 | 0 | 0 | 0 | pass |

The remaining units were not finished:

- mxu_ldst_4 still stops in clock tree synthesis at the flow's buffer limit (6,422 hold buffers).
  With the unit inputs launched from the clock tree, the hold violations before repair fall from
  3,688 to 952 endpoints, and no store buffer endpoint appears in the repair log. Every endpoint the
  log names is in the response register (rsp_r), which takes i_mem_rsp straight from the block port.
  That port keeps the 25 ps minimum delay of the LSU response at an ideal clock, while rsp_r sees
  the clock tree of the unit. Repair took the worst hold slack from -242.7 ps to -29.4 ps before it
  stopped. The same path exists at block level, so it needs a decision on the block-port hold budget
  (the clock latency at which the LSU launches) or a change in the RTL. Neither was made here.
- mxu_arr_4 now passes power grid generation. After clock tree synthesis the worst setup slack is
  -24.3 ps (WC) and the worst hold slack +2.1 ps (BC). The one failing path runs from i_a_opnd at
  the unit edge through about 900 ps of long-wire buffers to i_a of g_row[3].g_col[1].u_pe. Its 500
  ps input delay is launched from the reference pin g_row[0].g_col[0].u_pe/i_clk at 526 ps, 66 ps
  later than the capturing pin, because of the written-back SDC described above. Global routing ran
  with overflow for six of its 30 extra iterations and was stopped to free the cores, so the unit
  was not finished. This run placed the abstract of the earlier mxu_pe run.
- mxu_res_4 passes power grid generation with the new mxu_res_lane abstract. After clock tree
  synthesis the worst setup slack is +84.9 ps (WC) and the worst hold slack +0.1 ps (BC). It was
  started last, and global routing had run with overflow for ten of its 30 extra iterations when
  it was stopped, so it was not finished.

## Known issues

Work that lands with these open items. No test in the suite fails.

- `make pnr` has not passed for every unit, so the block is not released. Two attempts were made at
  the units that missed (see Layout). mxu_csr, mxu_unpk, mxu_seq, mxu_trf (at 4x4), mxu_pe and
  mxu_res_lane pass. mxu_ldst stops in clock tree synthesis at -29.4 ps hold on the response
  register, whose input comes straight from the i_mem_rsp block port. mxu_arr was stopped in global
  routing with overflow at -24.3 ps WC setup after clock tree synthesis, and mxu_res in global
  routing with overflow at +84.9 ps WC setup and +0.1 ps BC hold.
- In unit layout the flow writes the SDC back after each stage, and the reference pin of the
  unit-input hold budget then also moves the launch of the maximum input delay, which costs mxu_arr
  its setup slack on i_a_opnd. A separate clock-latency figure for unit inputs would avoid it. It has
  not been tried.
- The block-port hold budget assumes an ideal clock at the LSU's launching flops (25 ps minimum
  input delay). A flop that takes a block input directly, such as the ldst response register,
  then sees the whole insertion delay of its own clock tree as hold margin to find. The budget
  should name the LSU's clock latency. It has not been changed.
- The FP32 overflow flag is never set, because no sum of 64 FP8 products can overflow a finite
  FP32 C (see the Arithmetic section of the interface document).
- `i_mem_req_ready` drives the request register enable and the context updates directly. It is
  the worst path of the block (+850.5 ps before placement) and would want a skid buffer if the LSU's
  ready arrives late.
- The lane and placement lemmas under the carry-save proofs are checked by exhaustive simulation
  of the harness rather than by a solver.
- Every proved property stands as a concurrent assertion in the RTL (mxu_seq, mxu_seq_queue and
  mxu_pe) and so runs in every test, except the 3:2 level lemma of the window tree
  (`f_csa_exact`). Its twin `s_csa_exact` runs only in the Verilator simulation of the array
  harness, because it states the sum of free rows that the design never feeds on its own.
- The synthesis flop mapping overstates sequential area, and the macro pin polarities of the
  fakeregfile wrapper are assumed from the Liberty file, which has no function.
- The FP vectors and the reference model share no code. The generator decodes FP8 with ml-dtypes,
  sums the products in Python fractions and rounds with its own code, while the model decodes the
  bit fields itself and sums in wide integers. Both follow the Arithmetic section of the interface
  document, so a misreading of that section (special values, flags, the canonical NaN) would be in
  both and would not show when they are compared.
- The Murphi models leave out the C tiles, drains, chains, READC, ZERO, CSR ops and request
  backpressure.
