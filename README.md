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

The repository also holds an attention engine with a paged key-value cache (`mxu_att_top`), a
companion block that can be placed without the MXU. It has its own file list, documents, tests and
section below (Attention engine).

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
- Accumulator clock gating of steps that add nothing, switched by CFG, with identical results and timing.
- A scan enable (`i_scan_en`) from the core's DFT logic that runs every gated clock of the array
  in scan shift. The functional constraints set it to 0 by case analysis.
- CSRs (ID, CFG, FFLAGS, RESTART, FAULT_INFO, STATUS) and a C register header in
  include/mxu_regs.h.

## Documents

The documents in doc/ are:

- Abiul-MXU specification, with the design, pipeline and slot table, chains, issue rules and targets.
- Abiul-MXU interface, with the ports, micro-ops, arithmetic, ordering, faults, reset and registers.
- Design review, with the review findings and the tests that cover them.
- Abiul-MXU verification plan, with the testbench and the test plan.
- Memory-port protocol models, with the Murphi models of the memory-port protocol.
- Attention engine specification, interface, design review, verification plan and
  memory-protocol model, the documents of the attention engine (doc/att_*.rst).

## Running

The test command is `make ci`, which CI runs through .ci/run. Its closing line counts every test
run, coverage check, proof task and mutant.

| target | what it does |
|---|---|
| make ci | lint, coverage (which runs the tests), elab, formal and mutants, and the attention engine's att_lint, att_test, att_elab and att_mutants |
| make lint | Verilator -Wall and slang on the full-size, 4x4 and 2x2 builds |
| make test | every unit testbench and every top-level run of dv/tests/tests.list |
| make coverage | the runs of make test built with line and user coverage, failing on a failed test, on less than 90% of the lines or branches of rtl/, or on a cover point of the test plan that is neither hit nor waived |
| make elab | Yosys reads the design at 4x4 and 2x2 and checks for latches, loops, undriven and multiply driven nets |
| make formal | SymbiYosys proofs on reduced builds (the array at 2x2 and 1x1, the sequencer at two rows), and the same properties as concurrent assertions in Verilator |
| make mutants | the 40 one-line RTL faults of dv/mutants/mutants.tsv against their unit tests, and the proof of the waived row |
| make model | the three Murphi models, two of the MXU's memory port and one of the attention engine's memory protocol (needs the Debian package rumur), outside CI |
| make synth | full-size synthesis for ASAP7 and OpenSTA at the slow corner of both blocks (the MXU's run, then make att_synth), failing when either fails, outside CI |
| make pnr | routed layout of every unit of both blocks in the OpenROAD flow for ASAP7, the MXU at a 4x4 array and the engine at full size, then the check of every unit's record, make gl and make att_gl, outside CI |
| make arr_full | mxu_arr at full size through global routing, with its wire figures, outside CI |
| make gl | the 4x4 netlist from unknown state in Icarus with one INT8 tile multiply and the scan enable low, outside CI |
| make att_gl | the attention engine's full-size netlist from unknown state in Icarus with one two-block command against the reference model, outside CI (the compile needs about 10 GB) |
| make att_lint | Verilator -Wall and slang on the attention engine (rtl/mxu_att.f) |
| make att_test | the engine's unit testbenches (dv/att_unit) and every top-level run of dv/att_tests/tests.list |
| make att_elab | Yosys reads the engine and checks for latches, loops, undriven and multiply driven nets |
| make att_mutants | the 30 one-line RTL faults of dv/mutants/att_mutants.tsv against the engine's unit testbenches, and the proof of the waived row |
| make att_synth | synthesis of the whole engine for ASAP7 and OpenSTA at the slow corner, outside CI |

.ci/run calls `make -k -j N --output-sync=target ci`, where N is the number of cores. Lint, elab,
mutants and the top-level build with coverage start together, and every build, C++ compile, test
run, sby process and mutant job takes one of the same N job slots. The proofs and the coverage runs
start once the top-level build is done, because long proof tasks would otherwise hold most of the
slots through its C++ compile, and the coverage runs take that build. Each test run starts as soon
as its own build is done. The unit builds of the coverage runs go one at a time and the mutant jobs
two at a time, so that they leave most slots to the top-level build and the proofs. A target run alone takes `JOBS` slots (make test and
make coverage), `FORMAL_JOBS` (make formal) or `PARALLEL` (make mutants), every core by default, or
the caller's slots under `make -j`.

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices, bitwuzla and abc,
OpenSTA, Icarus Verilog and the OpenROAD flow's ASAP7 platform. The vector generators need numpy
and ml-dtypes, and randomize() in the top-level testbench needs the z3 solver. .ci/run installs
these three.

## Measured results

This tree is release 1.0 of the MXU, and the VERSION field of the ID register reads 0x10. No MXU
RTL file has changed since the release commit. Every MXU unit was laid out again on this tree and
has a passing layout record of it, with the figures of its record before. `make pnr` fails,
because four of the attention engine's twelve units have no passing record (Layout, and Known
issues of the engine). `make synth` passed on this tree before the engine's gate-level fixes in
mxu_att_pv_lane, mxu_att_smx and mxu_att_qk, which no MXU unit reads, and `make att_synth`
passed after them. `make gl` passed with the engine's changes to its scripts. `make att_gl` fails (Known issues of the engine). The last .ci/run ran on
this tree before this README took its figures.

The targets are those of the specification. Each figure names the target that measured it and
the run in which it did. The last `.ci/run` ran `make ci`, in which `make coverage` runs the tests.
The last `make synth` ran on this tree before the engine's gate-level fixes, and the engine's
figures come from the `make att_synth` after them. The layout records come from the layouts of this tree's
units (Layout). `make model` ran on
this tree.

| figure | target | measured | measured by | run |
|---|---|---|---|---|
| MMA issue to last C row readable by a STORE or READC | at most 22 cycles | 22 cycles in INT8, INT4, E4M3 and E5M2 | `make coverage`, latency_22 | last .ci/run |
| array busy, 512-op random MMA mix on preloaded tiles | at least 97% | 100.0% | `make coverage`, busy_97 | last .ci/run |
| back-to-back MMAs on one C, every format pair | every 16 cycles | 16 cycles | `make coverage`, b2b_same_c | last .ci/run |
| back-to-back MMAs on different C tiles, drains reusing the drain registers | every 16 cycles | 16 cycles in every format | `make coverage`, drain_reuse | last .ci/run |
| tile load bandwidth, LSU latency uniform 4 to 30 cycles | at least 60 B/cycle | 62.4 B/cycle | `make coverage`, load_bw | last .ci/run |
| double-buffered load and compute loop | none (figure only) | 50.4% array busy, 32.2 B/cycle | `make coverage`, dbuf_stream | last .ci/run |
| tests | all pass | 122 of 122 (9 unit testbenches in 11 runs, with tb_arr and tb_res also at 2x2, and 111 top-level runs) | `make coverage` | last .ci/run |
| lines of rtl/ with a coverage point | at least 90% | 100.0% (1,036 of 1,036) with the two listed exclusions | `make coverage` | last .ci/run |
| branches of rtl/ | at least 90% | 100.0% (353 of 353) with the two listed exclusions | `make coverage` | last .ci/run |
| cover bins of the test plan | every bin hit or waived | 192 of 194 hit, 2 waived | `make coverage` | last .ci/run |
| proof tasks and harness simulations | all pass | 26 of 26 (24 tasks, 2 harness simulations) | `make formal` | last .ci/run |
| mutants | every row killed, at most two waived | 39 killed and 1 waived (m28, proved equivalent) of 40 rows | `make mutants` | last .ci/run |
| .ci/run wall time, both blocks | about 30 minutes | 20 min 35 s alone on 8 cores | `.ci/run` | last .ci/run |
| worst setup slack at 2.5 ns, slow corner, before placement | 0 ps or more | +864.7 ps (TNS 0), hold +44.0 ps | `make synth` | last make synth |
| cells, full size | none (about 2 million estimated before the RTL) | about 3.04 million (PE 6,272, FP lane 7,242, drain registers 20,864 flops), from the run before, whose synthesized lines differ only in the VERSION constant | `make synth` | make synth before the release |
| 4x4 netlist from unknown state: outputs inactive in reset and known after it, LOAD, INT8 MMA and STORE against the vectors | pass | pass, idle 67 cycles after reset | `make gl` | last make gl |
| cells, 4x4 netlist | none | 228,497 (32 RAM black boxes) | `make gl` | last make gl |
| engine netlist from unknown state: outputs inactive in reset and known after it, one command against the reference model | pass | fail: control outputs known and the command reported 395 cycles after reset, but unknown address bits in the K and V row requests (657 errors) | `make att_gl` | last make att_gl |
| 4x4 layout, unit by unit: every net routed, no DRC violation, no negative setup or hold slack at WC and BC | pass | 9 of 9 units pass with records of this tree | `make pnr` (syn/pnr/run.sh) | layouts of this tree |
| engine layout at full size, unit by unit, by the same criteria | pass | fail: 8 of 12 units pass with records of this tree, mxu_att_smx misses BC hold by 16.7 ps, and mxu_att_out, mxu_att_pv and mxu_att_qk have no routed layout | `make pnr` (syn/pnr/run.sh) | layouts of this tree |
| Murphi models of the memory port | pass, every rejected rule caught | pass (31,604 and 48,957 states), 9 of 9 rejected rules caught | `make model` | last make model |

That .ci/run, on a clean clone with an empty HOME, printed 288 passed, 0 failed. The MXU's share is
192: lint, elab, the line and branch check, the cover point check, 122 test runs, 26 proof items and
40 mutants. The attention engine's is 96: its lint and elab, 64 test runs and 30 mutants (Attention
engine). It ran alone on 8 cores, from a clean clone with an empty HOME, and took 20 min 35 s.
The mutants of the two blocks took 569 s and 635 s. The checker loops of
tb_arr and the row and column loops of tb_res are kept rolled, because unrolled they made one C++
function that took 16 of the 17 minutes of the tb_arr build in an earlier run.

`make synth` times the block with ideal clocks and no wire load, and the PE and FP lane are timed in
their own runs and stand in the block run as timing models. Its first run on the drain design
missed by 97.0 ps on the lane valid of mxu_res, one gate that drove all 128 lanes from the drain
flop of mxu_seq. mxu_res now takes the drain a cycle early into one copy of the lane controls per
row pair. The slack figures above are from the `make synth` of this tree, which took 32 min 50 s
beside layouts, the MXU's run and then the engine's `make att_synth` (Attention engine), and
they equal those of the runs on the release commit and on the commit that added the scan enable,
whose cell figures stand above, because the three differ at most in the VERSION constant. The worst path of the block is still
`i_mem_req_ready` into the tag table of mxu_ldst. Without wires, the t+1 path into the operand registers has +1,457.3 ps, from the op
register of mxu_trf through the decode of mxu_unpk to an A register of mxu_arr. The dbuf_stream figure is bounded by the port,
because each 16-cycle MMA needs two 1 KiB tiles while the port moves 1 KiB in 16 cycles.

`make coverage` runs 9 unit testbenches (tb_arr and tb_res at full size and at 2x2) and 111 top-level
runs at fixed seeds from random initial
state. Thirteen of the top-level runs are constrained-random tests (crand_*), which draw micro-ops,
tile images and the behaviour of the core and LSU models from classes with constraints. Verilator
places coverage points only in procedural code, so continuous assignments (most of the array
wiring and of the input tile file) are not measured. The two exclusions and their reasons are in
dv/tests/coverage_exclusions.txt. The one line of dv/tests/cover_waivers.txt waives the two E4M3
infinity bins (A and B operands), because E4M3 has no infinity.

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

A later draw was held to the register lines of mxu_arr (`DRAW_LINES=rtl/mxu_arr.sv:41-109`), the
step-control copies, the op register and the operand registers, because no earlier row reached
them and an open draw of the file could have taken any of its lines. It needed two new operators
(a fill of `'0` set to `'1`, and a register that never loads), the word `ctl` among the control
words, and the arr quotas raised to three control and three datapath rows. It took m35 and m36 on
control lines (the idle value of the op register and the reset of the step-control copies) and
m37 and m38 on the A and B operand registers. The rows were committed first and then run alone
with `PARALLEL=2 MUTANT_SIZE=4 bash dv/mutants/run.sh build/mut m35 m36 m37 m38`. All four were
killed in tb_arr (216 s), and with the RTL assertions switched off the bench's own checks kill
m36 to m38 as well. The whole table then ran in the `make mutants` of the last .ci/run, with 35
rows killed and m28 waived. The per-row copies of the gating enable, added after the draw,
realigned the line of m36 (Verible aligns the assignments of a block), so the script takes runs
of blanks as one when it looks for the line of a row.

`make gl` synthesizes the 4x4 top flat for ASAP7 with the RAM wrapper kept as a black box, and runs
the netlist in Icarus Verilog with the platform's cell models and the behavioural RAM, from unknown
state, with the scan enable low. The last run took 654 s to synthesize beside .ci/run and a
layout (228,497 cells, 28,395.2 um2) and 17 s and 16 s to compile and run in Icarus. The netlist left reset with
every control output known, its LOAD, INT8 MMA and STORE matched the vectors, and it was idle 67
cycles after reset.
`make gl GL_STEPS=rtl` runs the same testbench on the RTL in Verilator.

The netlist had 235,015 cells on the tree before the scan enable, and the difference lies in the
flat ABC mapping, not in the design. We synthesized both trees again with syn/gl/run.sh (235,015
and 227,870 cells, the same 17,336 flops and 32 clock gates). Their generic netlists before
mapping are the same, 236,748 cells with the same count of every cell type, and so is the input
of ABC (236,848 gates), which mapped it to 217,205 and 210,060 gates. ABC's cec proves the two
mapped netlists equivalent between registers with the scan enable at 0, and it caught an
inverter planted on one PE register input. The new port only changes the order in which Yosys
hands the network to ABC. Permuting that order alone, six seeds a tree, gave 225,578 to 230,103
cells on the older tree and 221,398 to 227,078 on this one, so a change of a few percent in this
figure says nothing about the RTL. Both netlists passed the simulation step of `make gl`. The release netlist, which differs from
the tree with the scan enable only in the VERSION constant, has 228,497 cells.

`make model` checks the two Murphi models of the memory-port protocol and the attention engine's
model of its memory protocol. It passed on this tree in 113 s, with the state counts of the Sizes
and results section of the Memory-port protocol models, and each of the MXU's nine rejected rules
gave a counterexample, as did each of the engine's seven (Attention engine).

## Layout

`make pnr` takes both blocks to routed layout in the stock OpenROAD flow for ASAP7
($FLOW_HOME). The MXU's 4x4 array and the attention engine are each past 40,000 cells, so we lay
them out unit by unit from one configuration, syn/pnr/config.mk, which takes the unit in MXU_UNIT
and the MXU's array size in MXU_SIZE. The engine has no size parameter, so its units are laid out
at full size. Each MXU unit is timed with the block SDC (syn/mxu.sdc, as in make synth) and each
engine unit with the engine's (syn/mxu_att.sdc, as in make att_synth), at a 2.5 ns clock, at the
slow (WC) and fast (BC) corners.

Every port delay is given against a virtual clock, port_clock, whose source latency stands for
the insertion delay of the core's flops on the same tree (Port timing in the interface document).
A unit port has no block-level constraint, so it takes the unit-port delays of the SDC (20% of
the cycle at most, 25 ps in and 0 ps out at least), except the ports of the decode cycle t+1
(mxu_trf slices out, mxu_unpk in and out, mxu_arr operands in), which take the budgets of the
Operand path section of the specification. Before clock tree synthesis the latency is a 100 ps
budget. After it, syn/pnr/port_latency.tcl runs in place of the stock repair. It sets the unit's
own mean insertion delay at the slow corner as the latency, raises the minimum output delay by the
gap to the fast-corner mean, and then repairs. mxu_unpk has no register since the operand
registers moved into mxu_arr, so it keeps the 100 ps budget, and the report marks its latency as
the budget and every other as measured. Each unit's signoff writes one input and one output path
with the latency, and report.py fails without them.

- mxu_pe (with its mxu_fpal) and mxu_res_lane are laid out alone with no signal above M4, a power
  grid of their own up to M4 (syn/pnr/pdn_leaf.tcl) and pins on the edges that face their buses
  (syn/pnr/pins.tcl). Their abstracts are placed as macros in mxu_arr (16) and mxu_res (8)
  by syn/pnr/grid.tcl, on a grid with an 8 um channel between neighbours and a 2 um halo, each
  origin on the pitch of the leaf's pin layers. The die of these two units follows from the grid.
  The parent grid (syn/pnr/pdn_leaves.tcl) feeds the leaves' M4 pins from sparse M5 stripes and
  leaves M7 free for signals.
- In mxu_arr, syn/pnr/arr_registers.tcl moves each operand register to the middle of its line
  after global placement, because the placer would leave it beside the entry. The B operands and
  the drain buses of the first half of the row pairs are on the top edge, the A operands and the
  controls on the left edge, and the other drain buses on the bottom edge.
- mxu_res places the lanes of each half in a row at the edge where that half's drain buses enter
  (half 1 mirrored), with a 30 um band for the C tiles between the halves, and takes its pins on
  the matching edges.
- mxu_trf places its 32 banks as fakeregfile_32x46 macros through the RAM wrapper of make synth.
- The engine's repeated leaves, mxu_att_qk_cell, mxu_att_pv_lane and mxu_att_out_lane, are laid
  out alone with the leaf settings of mxu_pe, and the stock macro placer places their abstracts
  in mxu_att_qk (128 cells), mxu_att_pv (16 lanes) and mxu_att_out (16 lanes) with an 8 um halo,
  fed by the parent grid of syn/pnr/pdn_leaves.tcl. mxu_att_kvb and mxu_att_pv place their
  buffers as fakeregfile_128x64 macros through the same RAM wrapper. The engine's other units
  (mxu_att_cmd, mxu_att_csr, mxu_att_walk, mxu_att_mem and mxu_att_smx) are laid out flat.
- mxu_seq, mxu_ldst, mxu_unpk, mxu_csr and the engine's flat units are laid out at 40%
  utilization, the leaves at 35%.
- The reset port is a false path during the floorplan repair, because its net has no buffers
  before placement. The exception is removed before the floorplan SDC is written, so every later
  stage times the reset.
- Each unit reads only the sources under its own top (syn/pnr/config.mk takes them from slang
  with --depfile-trim), and a setting of one unit alone goes in its own file under
  syn/pnr/units. Only the two parents have one: mxu_res and mxu_arr set their clock tree,
  their hold margin and the stricter output delay of their last repair (Hold at the fast corner,
  below).
- After a unit passes, run.sh writes its worst hold at each corner after clock tree synthesis,
  global routing and detailed routing (syn/pnr/stage_hold.tcl, reports 8_hold_*.txt), and for
  mxu_arr the path report of syn/pnr/arr_report.tcl after both routings. These figures are not
  part of the record.
- The scan enable is set to 0 by case analysis in syn/mxu.sdc, so no path from it is timed
  (Port timing in the interface document).
- `make pnr` lays out up to PNR_JOBS units at once (3 by default), each on at most MXU_CORES
  cores (4 by default) and from its own copy of rtl/ and syn/. A unit starts only while the
  memory of the units in flight, by the peak that run.sh gives each unit, stays within PNR_MEMORY
  (the machine's memory less 3 GB by default), and a unit above it runs alone. The default unit
  list puts the longest runs first, each leaf before the unit that places it, which starts only
  when the leaf's run has ended, and the engine's two largest parents last. A leaf left out of
  the list is taken from its last passed run in the output folder, and a parent fails unless that
  run had the leaf inputs of the parent's copy. A parent listed before its leaf stops the call.

A unit passes when every net is routed, the router reports no DRC violation, the worst setup and
hold slack are 0 ps or more at WC and BC, and every data port has both a minimum and a maximum
input or output delay (syn/pnr/signoff.tcl reads them back from the constraints as written by
the tool).
syn/pnr/report.py prints the figures below from the flow's reports and fails on a missing report,
an unparsed line or any missed criterion. The cell count and area leave out fillers and tap cells,
the port latency is the slow-corner mean insertion delay set after clock tree synthesis (measured)
or the 100 ps budget (budget), and slacks are in ps.

Layout records. When a unit passes, report.py writes its record to syn/pnr/records (a generated
file, committed). The record holds the unit's figures and the SHA-256 of every input of the run,
as syn/pnr/digest.sh lists them: the unit's sources and include files, syn/mxu.sdc,
syn/pnr/config.mk, the unit's own settings file, every hook that its config names and
syn/pnr/signoff.tcl, the digest of the leaf's inputs for a parent, every file of the flow's
scripts, utilities and ASAP7 platform, and the OpenROAD and Yosys programs with the slang plugin.
The digest of the record is that of the list. `make pnr` lays out every unit it names, whatever
its record, and a unit that misses a criterion gets no record and fails the call. Then `report.py
--check` checks every unit's record against the tree and fails on a missing record, a changed
input or a missed criterion. The target passes only when every unit passed in that call and every
record matches the tree. digest.sh fails when a flow variable or a config setting comes from the
environment or the make command line, except the unit, the size, the thread count (MXU_CORES)
and the leaf folder. The thread count is left out of the digest, on the assumption that it does
not change the layout (Known issues).

The layouts of this tree ran the script of `make pnr` (syn/pnr/run.sh) in copies of the tree,
in several calls, because the machine's 24 GB hold only about two detailed routings of the larger
units at a time. The MXU's units went into one output folder: mxu_pe and mxu_res_lane at
MXU_CORES=3, then mxu_ldst at 3, mxu_arr and mxu_res at 4, and mxu_trf, mxu_unpk, mxu_seq and
mxu_csr at 2 beside them. The engine's units went into another (Attention engine units, below).
When the free memory could not take the peak of a detailed routing that was about to start, the
router was held (SIGSTOP) until it could, which does not change a layout.
`report.py --check` on this tree gives the table below.

| unit | cells | macros | area (um2) | port latency | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | no delay | record | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mxu_pe | 7,096 | 0 | 865.3 | 211.1 measured | +624.4 | +104.0 | +1269.9 | +42.0 | 0 | 0 | 0 | current | pass |
| mxu_res_lane | 6,995 | 0 | 858.8 | 138.7 measured | +277.1 | +81.9 | +1110.5 | +50.3 | 0 | 0 | 0 | current | pass |
| mxu_unpk_4 | 6,709 | 0 | 650.2 | 100.0 budget | +197.0 | +117.2 | +672.0 | +67.6 | 0 | 0 | 0 | current | pass |
| mxu_seq_4 | 9,402 | 0 | 1,420.4 | 200.8 measured | +336.8 | +84.6 | +426.5 | +34.4 | 0 | 0 | 0 | current | pass |
| mxu_csr_4 | 306 | 0 | 38.3 | 86.1 measured | +1505.4 | +76.0 | +1596.2 | +52.2 | 0 | 0 | 0 | current | pass |
| mxu_res_4 | 21,280 | 8 | 23,837.8 | 452.6 measured | +433.5 | +117.9 | +884.5 | +22.1 | 0 | 0 | 0 | current | pass |
| mxu_trf_4 | 12,980 | 32 | 4,452.0 | 254.0 measured | +32.2 | +82.2 | +236.4 | +2.4 | 0 | 0 | 0 | current | pass |
| mxu_ldst_4 | 30,595 | 0 | 4,246.0 | 296.7 measured | +391.0 | +82.4 | +641.7 | +0.5 | 0 | 0 | 0 | current | pass |
| mxu_arr_4 | 8,149 | 16 | 43,199.7 | 510.3 measured | +303.3 | +71.9 | +349.2 | +36.9 | 0 | 0 | 0 | current | pass |

Every MXU unit gave the figures of its record before to the digit, now with the minimum and
maximum delay check of the signoff, although mxu_ldst_4, mxu_arr_4, mxu_res_4 and mxu_trf_4 ran on
fewer threads than before (3, 4, 4 and 2 against 4, 7, 6 and 3). The detailed routing of mxu_arr_4 took
1 h 13 min on four threads in five passes (2,776, 257, 127, 3 and 0 violations, against 1,974
in the first pass on seven threads), with a peak of 12.1 GB, and that of mxu_ldst_4 1 h 9 min on
three threads (8,178, 1,295, 957, 53, 3, 3 and 0), with a peak of 10.5 GB, both beside other
layouts.

Attention engine units. The engine's units are laid out at full size, with the engine's file
list and syn/mxu_att.sdc, in separate output folders, at MXU_CORES=2 to 4. Eight units pass, and
`report.py --check` gives the rows below. mxu_att_smx was routed and missed, and the last row is
from its run's own report.

| unit | cells | macros | area (um2) | port latency | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | no delay | record | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| mxu_att_qk_cell | 2,685 | 0 | 379.2 | 221.0 measured | +1263.9 | +78.4 | +1543.7 | +26.8 | 0 | 0 | 0 | current | pass |
| mxu_att_pv_lane | 20,195 | 0 | 2,638.1 | 337.4 measured | +609.9 | +58.3 | +1182.8 | +25.4 | 0 | 0 | 0 | current | pass |
| mxu_att_out_lane | 5,424 | 0 | 670.5 | 120.0 measured | +944.7 | +100.4 | +1246.8 | +49.3 | 0 | 0 | 0 | current | pass |
| mxu_att_csr | 1,444 | 0 | 224.6 | 126.5 measured | +1296.6 | +89.7 | +1403.7 | +52.8 | 0 | 0 | 0 | current | pass |
| mxu_att_cmd | 8,268 | 0 | 1,207.2 | 166.8 measured | +1210.4 | +93.2 | +1396.3 | +37.1 | 0 | 0 | 0 | current | pass |
| mxu_att_walk | 22,131 | 0 | 2,964.4 | 232.3 measured | +722.4 | +95.4 | +1273.2 | +22.1 | 0 | 0 | 0 | current | pass |
| mxu_att_mem | 32,853 | 0 | 4,602.5 | 301.3 measured | +820.0 | +95.3 | +1252.1 | +5.3 | 0 | 0 | 0 | current | pass |
| mxu_att_kvb | 23,483 | 32 | 11,157.7 | 318.6 measured | +416.5 | +96.4 | +1027.1 | +8.9 | 0 | 0 | 0 | current | pass |
| mxu_att_smx | 60,105 | 0 | 8,223.5 | 386.9 measured | +669.5 | +96.7 | +1358.2 | -16.7 | 0 | 0 | 0 | none | fail (BC hold) |

- mxu_att_kvb gives each RAM macro a clock buffer of its own (syn/pnr/units/mxu_att_kvb.mk). With
  the stock clusters of four clock pins, one buffer drove a V bank macro over a 466.5 ps routed
  wire, and the unit missed hold at BC by 40.5 ps at that macro's write data. A cluster size of
  one crashes clock tree synthesis, so the clusters hold the two clock pins of one macro. The unit
  also repairs hold to a margin of 40 ps. Its detailed routing peaked at 12.1 GB.
- mxu_att_smx misses hold at BC by 16.7 ps at the output `o_rows[275]`, which had +18.5 ps after
  global routing. It is the output hold that detailed routing takes away in mxu_res and mxu_arr,
  whose repair after global routing uses a lower minimum output delay (syn/pnr/port_hold.tcl).
  That setting has not been tried on mxu_att_smx. Its detailed routing took 1 h 54 min on four
  threads with a peak of 18.6 GB.
- The detailed routing of mxu_att_walk peaked at 7.2 GB, that of mxu_att_mem at 11.4 GB, and that
  of mxu_att_pv_lane, laid out again after the gate-level fix (Attention engine), at 6.4 GB.

mxu_att_out has no routed layout. At the stock 40% utilization its core was 91,854 um2 for
3,792 um2 of standard cells, and its detailed routing was stopped by the system at 20.6 GB in its
first pass when the machine's memory ran out. syn/pnr/units/mxu_att_out.mk now sets 60% with a
4 um halo, which leaves channels of 8 um between the lanes. With it the unit reached detailed
routing, which was ended unfinished to free the machine. Its best figures are the flow's metrics
after global routing and its repair (5_1_grt.json), in the table below.

mxu_att_pv has no routed layout. syn/pnr/units/mxu_att_pv.mk and syn/pnr/pv_place.tcl place its
16 lanes on a 4 x 4 grid, each with its two O bank RAMs beside it, on a die of 199,133 um2 (it was
340,160 um2 at 40% utilization, where its clock tree stage ended at -1,610.6 ps of setup before
repair). They take the RC of M5 for the clock wire estimate, as mxu_arr does, and repair hold to
20 ps. With them the unit reached global routing, with the abstract of mxu_att_pv_lane from before
the gate-level fix, and its detailed routing has not been run.

| unit | cells | macros | die (um2) | worst setup slack | worst hold slack | overflow |
|---|---|---|---|---|---|---|
| mxu_att_out | 35,358 | 16 | 62,306.6 | +304.1 ps | +0.0 ps | 0 |
| mxu_att_pv | 56,564 | 48 | 199,133 | +274.3 ps | +19.8 ps | 0 |

mxu_att_qk was not laid out. Its own logic is 173,453 cells beside its 128 score cells in make
att_synth, about three times the cells of mxu_att_smx, whose detailed routing alone peaked at
18.6 GB, so it does not fit this machine as one unit. Its best figure is that of make att_synth
before placement, +644.8 ps on its worst path.

Hold at the fast corner. Every port delay refers to the port clock, whose latency is the unit's
mean insertion delay, measured by syn/pnr/port_latency.tcl right after clock tree synthesis on
placement parasitics. There the platform estimates a clock wire with a resistance per micron
about three times that of M5 to M7, where the trees of the parents run (0.051 against 0.012 to
0.019 in the platform's RC settings). So the
routed tree is faster than the latency that the port clock keeps, and every output, launched by
the routed tree and checked against that latency, loses hold at the fast corner after each
repair. In the run before, mxu_res_4 had a mean of 455.3 ps at WC and 302.6 ps at BC on the
estimate and 352.3 ps and 218.7 ps on the global route of the same tree. That loss, not a short branch, gave the
-4.2 ps of the run before. A second part was skew. The 2,208 flops of mxu_res_4 sit in a band
about 200 um wide and 25 um high between its two rows of lanes, and with the stock clusters the
tree ended after three levels whose last nets ran up to 134 um along the band, so the flops
behind o_crow_rd_data took their clock between 257 and 373 ps (BC estimate). The lanes' own
insertion delay was not the cause. Their abstracts carry their clock tree path (62 to 77 ps at
BC), clock tree synthesis gave the eight lanes a tree of their own, and their pin arrival plus
that delay lands on the register mean.

The fixes are settings of the two parents (syn/pnr/units, which the digest covers):
- mxu_res takes sink clusters of 10 sinks and 20 um (CTS_ARGS), which add a fourth level and
  bring the spread of the C read flops from 116 ps to 30 ps (BC, global route).
- mxu_arr estimates clock wires with the RC of M5 during clock tree synthesis
  (syn/pnr/rc_clock_m5.tcl as PRE_CTS_TCL). Its measured latency became 510.3 ps at WC, against
  645.4 ps with the platform's estimate and 553.6 ps on the global route of that earlier tree.
- In both, the repair after global routing, the last before detailed routing, sees the outputs
  with a minimum output delay lower by 60 ps (syn/pnr/port_hold.tcl). syn/pnr/port_hold_restore.tcl
  puts back the constraints' value before the stage writes its SDC, so 5_1_grt.sdc, every later
  stage and the signoff carry the unchanged constraints, and the minimum output delays of
  4_cts.sdc and 5_1_grt.sdc are the same line for line.
- The hold margin of the repairs is 60 ps in mxu_res, as before, and 40 ps in mxu_arr, whose
  leaves take their clock from a tree of their own.

These are right for a unit inside the block, because the port clock stands for the flops of the
neighbouring units on the same tree, so it stays one latency, the unit's mean. A latency taken
from the port flops alone would move that reference to the unit's earliest flops and hand its
skew to the neighbours. The clusters remove the skew inside mxu_res, where it arises. The
stricter output delay of the last repair budgets, on the outputs alone, the loss from estimated
to routed wires that the flow cannot time before it routes, so the unit's own flops and their
hold-mux loops pay nothing for it. The clock wire estimate of mxu_arr brings its latency toward
the routed tree, which is what the neighbours' flops would see at block level.

mxu_arr_4 took two attempts. The first carried the margin of 40 ps and the stricter output delay
of 60 ps with the platform's clock wire estimate. Its latency was 645.4 ps (WC) and 408.8 ps
(BC), and on its global route the drain outputs stood at -7.1 ps before the repair. The repair
needed 60 ps more than that on 1,325 endpoints, inserted 3,393 hold buffers, the most it may
insert (20% of the instances), and stopped the run (RSZ-0060) with the worst at -20.6 ps in its
stricter frame. A timing of that clock tree stage with clock wires on M5 and on its own global
route (553.6 ps at WC, 329.2 ps at BC) showed the estimate 91 ps high, and the second attempt
took the clock wire estimate of M5. Its repair after global routing inserted one hold buffer.

Worst BC hold after each stage, from syn/pnr/stage_hold.tcl on the run's databases (clock tree
stage on placement parasitics with the unit's own clock wire estimate, global route on its
parasitics, final on the extracted parasitics of the signoff), in ps:

| unit and run | after clock tree synthesis | after global routing | after detailed routing |
|---|---|---|---|
| mxu_res_4, run before (margin 60 ps) | +60.1 | +60.0 by the repair's log (-14.0 before it) | -4.2 on o_crow_rd_data[56] |
| mxu_res_4, this tree | +60.4 on the D pin of the o_crow_rd_data[103] flop | +60.5 on the same pin (the C row read outputs at +120.1 or more by the repair's log) | +22.1 on o_fflags_set[2] (the C row read outputs at +54.4) |
| mxu_arr_4, first attempt | +44.0 on g_row[1].g_col[0].u_pe/i_fp | -7.1 on the drain outputs before the repair, stopped at the buffer limit | - |
| mxu_arr_4, this tree | +77.0 on g_row[1].g_col[0].u_pe/i_fp | +80.9 on g_row[1].g_col[0].u_pe/i_fp | +36.9 on o_drain_bus[1099] |

In mxu_arr_4 the worst drain output went from at least +101 ps after the repair of global
routing to +36.9 ps after detailed routing, and in mxu_res_4 the C row read outputs from +120.1 ps
to +54.4 ps, so both lose about 65 ps there. The stricter output delay covers that loss, although
with the M5 estimate the repair of mxu_arr_4 had nothing to add. The first two columns of the
run before are the figures of the repair's own log, not of stage_hold.tcl.

mxu_arr_4 paths. syn/pnr/arr_report.tcl on the global route and on the extracted final design
gives the worst WC setup path of each group (wire is the delay from the launching pin to the end
pin, rate is that over the Manhattan distance):

| path | earlier tree, global route | this tree, global route | this tree, final |
|---|---|---|---|
| t+1 part in the unit, B (port to register) | +609.7 | +691.2 (169 um, 171 ps) | +595.6 (156 um, 199 ps) |
| t+1 part in the unit, A | not reported | +679.5 (149 um, 174 ps) | +579.2 (170 um, 213 ps) |
| t+2 B broadcast (register to cell) | +644.8 (135 um, 294.7 ps) | +735.2 (143 um, 302 ps) | +786.5 (141 um, 289 ps) |
| t+2 A broadcast | not reported | +879.3 (68 um, 293 ps) | +894.2 (143 um, 98 ps) |
| drain to the mxu_res port | not reported | +964.7 (289 um, 907 ps) | +1,037.5 (292 um, 869 ps) |
| gating enable, port to row copy | no row copy | +1,793.0 (70 um, 193 ps) | +1,768.5 (70 um, 179 ps) |
| gating enable, row copy to cell | no row copy | +1,802.6 (223 um, 144 ps) | +1,814.3 (223 um, 116 ps) |

The CFG gating flop sits in mxu_csr, so its path reaches mxu_arr at the port, with the unit-port
input delay of the SDC (20% of the cycle), and the row copy then drives the four cells of its
row. The earlier tree drove every cell from the port, and its report had no group for that net.
The global route of mxu_arr_4 had no overflow (M5 31.8%, M6 16.2%, M7 3.0%), the same as before.

- The mxu_pe abstract is 51.05 um square and blocks M1 to M4 only. The mxu_res_lane abstract is
  51.5 um square.
- mxu_unpk_4 has no register, so its port clock keeps the 100 ps budget. Its decode takes 853 ps
  of the 1,050 ps that the budget gives it.
- mxu_trf_4 with the decode-cycle budget: the first run with these budgets, at 450 ps for the
  unit, missed by 23.5 ps on the RAM-to-slice path (218 ps RAM, 228 ps rotation and buffer, RAM
  clock 28 ps after the mean), and the budget became 500 ps. Three runs after that did not reach
  the end of their detailed routing, and the run of the tree before is the first that did: 29 min on
  three threads, in seven passes (5,485, 824, 625, 19, 3, 3 and 0 violations), with a peak of
  5.9 GB.
- mxu_arr_4 on the tree before the scan enable, with the operand registers moved in: the first run stopped in global routing on
  "no access point" for the i_b pins of the cells in columns 1 and 2, because the grid placed them
  off the M3 track pitch (the grid now steps by 0.108 um across and 2.16 um up). In the second,
  global routing had no overflow (M5 31.7%, M6 16.2%, M7 3.0%), and after its repair the unit had
  +105.1 ps WC setup, +78.2 ps WC hold, +216.8 ps BC setup and +5.8 ps BC hold
  (syn/pnr/arr_report.tcl on its global route). The B broadcast, which missed by 48.0 ps before,
  has +644.8 ps (register to g_row[3].g_col[0], 135 um, 294.7 ps of wire), and the part of t+1 in
  the unit (port to register) +609.7 ps. Its detailed routing was stopped at 20% of the first
  pass at 7.8 GB, for fear of the memory (below).
- mxu_res_4 places its lanes in rows at two edges with a band for the C tiles (242 x 157 um
  against 245 x 245 um before). Its detailed routing took 1 h 19 min on four threads in the run
  before, in five passes (4,906, 696, 403, 9 and 0 violations), with a peak of 10.8 GB. With the
  hold margin of 60 ps it took 38 min on four threads (4,806, 639, 373, 6 and 0 violations),
  with a peak of 11.1 GB, and the whole unit 52 min. On this tree it took 20 min on six threads
  (4,333, 674, 363, 9, 4, 4 and 0 violations), with a peak of 11.9 GB, and the whole unit 29 min.

Detailed routing memory. The router cuts the die into clips of 7 x 7 global-routing cells (4 um
square) and routes them in four checkerboard groups. A clip that has been routed keeps its working
data until its batch of clips, up to a whole group, is written back. The memory therefore climbs
through the first group, the first quarter of the first pass, at the rate at which clips finish,
and after it rises only slowly as routes are written back. The log of every unit shows this. The
figure after the first group is about the design plus the clips of a group times the memory of
one clip, and the peak, in a later pass, is a third to nine tenths above it:

| unit | clips | first group | memory a clip | memory after the first group | peak |
|---|---|---|---|---|---|
| mxu_unpk_4 | 121 | 36 | 14 MB | 1.0 GB | 1.9 GB |
| mxu_pe | 169 | 49 | 29 MB | 2.0 GB | 3.0 GB |
| mxu_res_lane | 169 | 49 | 30 MB | 2.0 GB | 3.1 GB |
| mxu_seq_4 | 225 | 64 | 31 MB | 2.6 GB | 3.7 GB |
| mxu_trf_4 (run before) | 729 | 196 | 15 MB | 3.6 GB | 5.3 GB in the second pass |
| mxu_res_4 | 2,440 | 620 | 10 MB | 7.4 GB | 10.8 GB |
| mxu_arr_4 (run before) | 4,355 | 1,122 | 8 MB (to 20%) | about 9.7 GB by the same rate | not reached |

A clip of the two parents takes less memory than a clip of the flat units, so neither the supply
rails nor the pins and full-area obstructions of the leaf abstracts inflate it. What makes their
memory large is their die: 2,400 and 4,400 clips against 120 to 730, so 620 and 1,100 clips in
the first group. The earlier runs of both were stopped inside that first quarter, where the
memory rises at about 0.75 GB a minute, and the rise was taken for growth without a bound. The
fix is in the floorplan: the edge-row floorplan of mxu_res_4 gave it 2,440 clips, against about
3,800 by the die of the lanes placed by the macro placer (245 x 245 um), so its first group
shrank from about 960 clips to 620, and the run above peaked at 10.8 GB and routed to the end. A parent must still route alone or
beside small units, because mxu_arr_4 and mxu_res_4 together need about 20 GB of the machine's 23.
On this tree mxu_arr_4 routed to the end at a peak of 12.7 GB on seven threads.

Full-size array. `make arr_full` lays out mxu_arr at 16x16 (256 mxu_pe abstracts at a pitch of
59.1 x 60.5 um, 965 x 990 um, 248,474 cells after placement) toward global routing, outside
`make pnr` and CI, and syn/pnr/arr_report.tcl writes its figures. Its runs on this tree:

- Global placement with the flow's routability and timing modes inflated the cells by half and
  its overflow rose again after iteration 260 (0.57 to 0.80), the pattern of the earlier 4x4
  divergence, so it was stopped and the full-size array now places by wirelength alone, which
  converged in 319 iterations.
- Detailed placement then failed on 143 operand flops that the register hook had put at one
  point of their channel. The hook now spreads each line's register along its channel, and the
  placement passed.
- Clock tree synthesis built a tree with a mean insertion delay of 2,451 ps at the slow corner
  (1,639 ps at the fast corner). The repair after it started from -2,593 ps on 4,448 endpoints,
  stood at -897.8 ps after 1,870 passes, and had not ended when this tree was closed, so the run
  has no global route and no slack after clock tree synthesis.
- syn/pnr/arr_report.tcl with ARR_REPORT_STAGE=place global-routes the placed design itself with
  ideal clocks. Its global routing still had overflow after the first pass and was in its third
  of 50 extra passes at the close, so there is no per-layer congestion figure at full size.
- With ARR_REPORT_STAGE=placement it times the placed design on placement parasitics with ideal
  clocks. Those are the full-size figures of this tree, and the Operand path section of the
  specification builds its budgets on them: A and B into their registers 0.84 and 0.92 ns/mm
  (444 ps over 529 um and 460 ps over 501 um, +415.9 ps), B and A from their registers to the
  farthest cell 1.29 and 1.31 ns/mm (657 ps over 507 um and 672 ps over 512 um, +371.7 ps and
  +497.6 ps), and the drain to the mxu_res port +51.3 ps (the beat select of pair 6). The worst
  WC setup is -2,517.1 ps, on i_gate_en of mxu_csr into g_row[15].g_col[15]: the repair before
  clock tree synthesis drove the enable of all 256 cells from one port through a chain of more
  than 30 buffers (1,735 ps). WC hold is +139.1 ps, BC setup -1,670.6 ps and BC hold +86.5 ps.
  The RTL has since taken a copy of the enable per row of PEs (Known issues).

The full-size run thus reached placement with figures and clock tree synthesis without an end,
in three attempts. It is a miss, with the placement figures above as its best.

## Attention engine

The attention engine computes decode attention over a paged key-value cache. One command
computes softmax(Q K^T) V for one KV head, for up to 8 query rows of 64 or 128 FP8 elements
against a range of tokens of one sequence. It reads its descriptor, Q rows, block table and the
K and V rows of the tokens in range through an LSU port of the MXU's kind, and writes the output
rows in FP32 or BF16. Every result is defined to the bit in the Attention engine interface
document. The block builds from `rtl/mxu_att.f` alone, and it reuses the MXU's RAM wrapper,
clock gate, tile-file rotator (`mxu_trf_rot`) and package types by instantiation, with no MXU
file changed.

```
 command port --> mxu_att_cmd (4-entry queue, 2 banks, descriptor fetch and check, abort, reports)
                     | checked command
                     v
                  mxu_att_walk (Q rows, block-table rows, K and V row addresses, masks, slots)
                     | read requests                        ^ block-table rows
                     v                                      |
 LSU port <-----> mxu_att_mem (priority, 32 tags, routing, oldest-fault records, drop after reset)
                     | Q rows      | K and V rows                          ^ O rows
                     v             v                                       |
                  mxu_att_qk <-- mxu_att_kvb (K and V, 6 half-slots each) --> mxu_att_pv (16 lanes, O RAM)
                  (8x16 score cells, round, scale)                           |
                     | t, 4 a cycle                                          v
                  mxu_att_smx (max, m, exp2, p, l) --> weights, row sums --> mxu_att_out (1/l, O x r)
 register port <--> mxu_att_csr (ID, capabilities, control, status, counters)
```

Features:

- G = 1 to 8 query rows, D = 64 or 128, Q, K and V each in E4M3 or E5M2, output in FP32 or BF16,
  pages of 16 to 256 tokens with a page shift of 6 or more, any token range.
- Scores summed exactly over D and rounded once, scaled and rounded once; an integer running
  maximum, weights from a generated 1,024-entry exp2 table, row sums and O accumulators rounded once
  per block of 16 tokens, reciprocals correctly rounded by digit recurrence, subnormals kept.
- NaN and infinity rules per row, per token and per element, with invalid, range and overflow
  flags in the done report.
- K and V streamed at the port's full rate, K one block ahead of V, with the next command's
  descriptor, Q rows and first block-table row read while the current one streams.
- Descriptor check with a cause per rule, faults reported with the oldest faulted request, a fence
  bit that orders a command after earlier O writes, abort, and a drop of stale responses after
  reset.
- Clock gating of the score cells and PV lanes (CTRL.GATE_EN) with identical results and timing,
  a scan enable, and a register header in include/mxu_att_regs.h.

### Measured results

The targets are those of the Attention engine verification plan (Targets). The test and mutant figures come
from `make att_test` and `make att_mutants` in the last .ci/run, on this tree.

| figure | target | measured | measured by |
|---|---|---|---|
| K and V stream, one 4,096-token command, G = 8, D = 128, LSU latency uniform 4 to 30 | at least 60 B/cycle | 62.56 B/cycle | `make att_test`, stream_d128 |
| the same at D = 64 | at least 60 B/cycle | 61.77 B/cycle | `make att_test`, stream_d64 |
| the same at D = 128 with 16-token pages | at least 60 B/cycle | 62.45 B/cycle | `make att_test`, stream_page16 |
| 16 commands of 1,024 tokens, G = 8, D = 128 | at least 56 B/cycle | 62.44 B/cycle | `make att_test`, back_to_back_16 |
| one-block command (16 tokens, G = 8, D = 128), fixed 4-cycle LSU, taken to done | at most 400 cycles | 345 cycles (225 at D = 64) | `make att_test`, latency_one_block |
| the same command with other data (zeros, NaN, masks, other pages) | equal cycles | 727 cycles for all five | `make att_test`, data_independence |
| tests | all pass | 64 of 64 (10 unit testbenches and 54 top-level runs) | `make att_test` |
| mutants | every row killed, at most two waived | 29 killed and 1 waived (m22, proved equivalent) of 30 rows | `make att_mutants` |
| worst setup slack at 2.5 ns, slow corner, before placement, with the engine's own port constraints | 0 ps or more | +77.2 ps (TNS 0), from `i_rst_n` to `o_cmd_ready`; +528.5 ps on every path that does not start at the reset | `make att_synth` |
| cells | none (a few hundred thousand in the plan) | about 1.08 million (score cell 2,568 x 128, PV lane 19,964 x 16, 64 RAM macros) | `make att_synth` |
| Murphi model of the memory protocol | pass, every rejected rule caught | pass (3,060,403 states, 45 s), 7 of 7 rejected rules caught | `make model` |

`make att_synth` maps each unit once with the score cell and the PV lane as black boxes, times those
two alone, and times the whole engine with their timing models, as `make synth` does for the MXU.
Its ports are timed with the engine's own constraints, syn/mxu_att.sdc (Attention engine interface,
Port timing), and the run stops if a port group names a missing port or one of the other direction,
or leaves a port of the top without a group. The figures are from its run on this tree's RTL and
constraints (two jobs). Its worst path runs from `i_rst_n` to `o_cmd_ready` (+77.2 ps), one of the
five outputs that follow the reset in the same cycle. These paths are timed on the unbuffered reset
net, because the engine's top has no layout that would time them later, while the reset's paths into
registers and macros are left to a layout. The worst path that does not start at the reset is the K
slice read address from qk into the RAM macros of kvb (+528.5 ps). The worst path into the command
queue starts at `i_cmd_valid` (+1,443.9 ps), and the worst path from a register to an output ends at
`o_cmd_ready` (+994.5 ps). The first run on the engine's RTL missed by 130.9 ps (TNS -14,945.1 ps)
on the response routing of mxu_att_mem into the half-slot counters of kvb and the block-table buffer
of the walker, because the tag table read and the consumers' bookkeeping shared a cycle. mem now
registers the routed response once more, which added 3 cycles to the one-block latency (342 before).
The run reports a hold slack of -77.2 ps on the paths from the score cells into the round lanes of
qk, where the cell's extracted timing model gives a clock-to-output of -220.7 ps. The cell's own run
has +47.3 ps of hold. Hold is repaired in layout, where the cell has +26.8 ps at BC and qk has no
layout yet (Layout). The cell
count is well above the plan's estimate, mostly in qk (Q banks and the round lanes, 173,453 cells
besides the score cells), the 16 PV lanes and the 16 output multipliers of mxu_att_out (114,128).

The tests and the two reference models are described in the Attention engine verification plan.
The SystemVerilog model and the Python model (fractions and ml-dtypes) agree bit for bit on the 68
cases of dv/att_tests/cases (`tb_att_ref_check`).

### Known issues of the engine

- No line, branch or cover-point coverage of the engine is collected, and it has no formal proofs.
- `make pnr` fails on the engine (Attention engine units in Layout). Eight of its twelve units
  pass with records of this tree. mxu_att_smx routed but misses hold at the fast corner by
  16.7 ps at an output, and the output hold repair of mxu_res has not been tried on it.
  mxu_att_out (60% utilization) and mxu_att_pv (a 4 x 4 lane grid) reached global routing with
  no setup or hold miss and have no detailed routing, which for mxu_att_out at 40% ran out of
  the machine's memory. mxu_att_qk, with 173,453 cells of its own logic, was not laid out, and
  its layout needs either more memory than this machine has or its Q banks split into units of
  their own.
- The engine's netlist fails `make att_gl`. Before the gate-level fixes in mxu_att_pv_lane,
  mxu_att_smx and mxu_att_qk, every O word and the overflow flag were unknown, from four values
  that silicon never uses but that reached a shift or an add in the netlist. The netlists of
  those units and of mxu_att_out give known values equal to the RTL's when replayed from the RTL
  run. The full netlist after the fixes still fails, with 657 errors: the command is reported 395
  cycles after reset and writes its 32 O rows, but from its second row on, its K and V row
  requests carry unknown address bits (Gate-level check in the Attention engine verification
  plan). Their source has not been found.
- `fp8_rand` of the engine's testbench passes a negative lower exponent bound to
  `$urandom_range`, which takes unsigned bounds, so the random FP8 operands of the top-level tests
  mostly take the largest or the smallest exponent of their range. The gate-level case generator
  uses non-negative bounds. The top-level stimulus has not been changed.
- The engine's synthesis RAMs take 128 words, because the synthesis RAM wrapper of the MXU maps
  only 128-word and 32-word macros and a new mapping would change a layout input of the MXU. The K
  and V buffers use 96 of their words and the O accumulators 64.
- The register model of the top-level scoreboard takes a counter as unknown after a clearing write
  in the cycle of one of its events, although the interface counts that event after the clear. Only
  tb_att_csr checks that case exactly.
- mxu_att_walk keeps 724 lines of logic after its K/V row pipeline moved into mxu_att_walk_rows
  (206), past the house guide of about 600. The rest (command slots, block-table buffer, block
  build, reservation order and Q rows) shares most of its state, and the split that would bring
  it under the guide has not been made.

## Known issues

The block has these open items. No test in the suite fails, and the known-issues test list is empty.

- Every port clock takes the mean insertion delay measured right after clock tree synthesis on
  placement parasitics, and the routed trees are faster. mxu_res_4 measured 452.6 ps (WC) and
  293.1 ps (BC) against 322.6 ps and 183.5 ps on its extracted final tree, and mxu_arr_4, with
  its clock wires estimated on M5, 510.3 ps and 300.9 ps against 477.5 ps and 267.9 ps. Against
  a block tree that matches the routed unit, the signoff of the units that keep the platform's
  estimate is therefore lenient on output setup and input hold, and strict on output hold and
  input setup, by up to about 130 ps, and that of mxu_arr by about 33 ps. A latency from the
  routed tree needs a change of syn/pnr/port_latency.tcl and a new layout of every unit.
- syn/pnr/config.mk sets some hooks (POST_CTS_TCL, SKIP_CTS_REPAIR_TIMING, and for the parents
  PDN_TCL, MACRO_PLACEMENT_TCL and POST_GLOBAL_PLACE_TCL) after it reads a unit's settings file,
  so a unit file that sets one of them is overridden without a message. The CTS_ARGS of mxu_res
  repeats the flow's default options, so an option that a later flow adds to its default would
  be left out. The global-route hold figure of the flow's own metrics (5_global_route.rpt and
  5_1_grt.json) of mxu_res_4 and mxu_arr_4 is timed against the stricter output delay of the
  repair, because the flow writes it before the hook restores the constraints. The figures of
  syn/pnr/stage_hold.tcl in Layout are timed against the constraints.
- The port delay check of syn/pnr/signoff.tcl keys each bound on the port name alone. It does not
  tell an input delay from an output delay, a rising from a falling edge, or one clock from
  another, so a port with a minimum against one clock and a maximum against another, or with
  delays on one edge only, would pass. Both SDC files give every data port both bounds against
  port_clock on both edges, so no port of either block is affected now.
- The digest of a record covers its input lines, not its figure lines, so a figure edited by hand
  is not detected. report.py rejects a repeated figure and one that is not a number.
- A record leaves the thread count (MXU_CORES) out of its digest, on the assumption that the
  thread count does not change a layout. mxu_ldst_4, mxu_arr_4, mxu_res_4 and mxu_trf_4 gave the
  figures of their records to the digit on fewer threads (mxu_arr_4 on four against seven,
  although its router counted other violations in its first pass), mxu_unpk_4, mxu_seq_4 and
  mxu_csr_4 did so before at two and three threads, and no run has checked the engine's units.
- The full-size layout of mxu_arr (`make arr_full`) has figures only from placement. Its clock
  tree repair did not end, and its global route still had overflow when it was stopped, so the
  specification's t+1 and t+2 budgets use placement parasitics and leave out clock skew.
- The CFG gating enable went from one mxu_csr flop to the clock gate of every cell, and at full
  size the repair before clock tree synthesis drove it through a chain of more than 30 buffers and
  missed by 2,517 ps on placement parasitics (Layout). mxu_arr now keeps one copy of the enable
  per row of PEs beside the step-control copies, so one flop drives the 16 cells of its row. A
  CSRW of CFG reaches the cells a cycle later than before, in the second cycle after its issue,
  which is still before the first step of any op behind it, and gating never changes a result.
  The last .ci/run, `make synth` (without wires), `make gl` and the layout of mxu_arr_4 (+1,768.5
  ps from the port to a row copy and +1,814.3 ps from a copy to its cells) ran with the copies
  and passed. `make arr_full` was not rerun with them, so the full-size layout has no figure for
  the new enable path.
- The reference model applies ops in issue order, so it agrees with the unit whichever order a
  faulted op's replay and the ops behind it take. The rule monitor checks that order in every
  top-level test, from the issue of a faulted LOAD or STORE until its replay reports done, and in
  the last runs it met 463 younger ops issued before a faulted op's done report and 281 issued
  while a replay was in flight (Hazard tests in the verification plan). The freeze lets no op
  issue between a done report and its replay, so that part of the rule still meets no case.
  Against a planted LOAD that did not wait for an older LOAD of its tile, the RTL assertion
  `a_load_cmd` stopped the run before the rule fired, and the rule caught the fault only when
  assertions were let run on. No run has shown a replay-order fault that the monitor alone
  catches. The ready rule of the queue and the limit of four memory contexts are checked in
  every top-level test too, and each failed against its own planted fault, but there as well
  an RTL assertion (`a_ready`, `a_cmd_has_context`) stopped the run first.
- Only fp_gating, int_corners, review_gating and num_gating check the accumulator clock gate of
  every cell against the gating rule (Clock gate probe in the verification plan), and the other
  top-level tests do not turn the probe on. fp_gating has no step that the rule gates, because
  its zero K-slices fall in step 0 of FP ops, so it can only catch a cell gated wrongly. The
  probe reads the enable at each gate through the hierarchy, not the gated clock. The gated
  clocks of the operand and drain registers are counted by tb_arr in every cycle, and at the top
  level only by scan_idle, with the scan enable high. The specification does not
  say what a NaN or infinity enters the array as, so a step in which such a value meets a
  nonzero operand is not checked. The unit gates those steps.
- The flow times both corners with one set of constraints, so the port clock carries the
  slow-corner mean insertion delay, and the minimum output delay is raised by the gap to the
  fast-corner mean (108 ps in mxu_ldst). Input hold at the fast corner and output hold at the slow
  corner are then lenient by that gap. A latency per corner needs a constraint mode per corner,
  which the stock flow does not set up.
- The formal and mutant targets have wall-clock limits (1,200 s an array proof task, 900 s a
  sequencer proof task and 480 s a mutant run), so on a machine busy with other jobs they can fail
  a run that passes alone. In the last .ci/run the slowest proof tasks (drain0 and drain1) took
  308 s and 302 s.
- STATUS read through a CSRR always shows busy set and freeze clear, because a CSRR waits for every
  older op and is in flight itself (Registers in the interface document). Only its queue count
  carries information, and there is no other way to read the register.
- The top-level testbench builds only at the full size, because it takes the array size from
  mxu_pkg. At 4x4 and 2x2 the design is checked only by lint and elab, by tb_arr and tb_res (at
  2x2 in every `make test`, and at 4x4 in `make mutants`), by the proofs at 2x2 and smaller, and
  by `make gl` at 4x4.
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
- Some register lines of mxu_arr are still reached by no mutant. The three test enables of its
  clock gates have the same text, so the draw took only the B operand gate (m39), and the A
  operand and drain gates have no row. Planted copies of both were caught in tb_arr (Mutants in
  the verification plan). The clock enables and the assign lines take no operator.
- The functional constraints set the scan enable to 0 by case analysis, so no run times a path
  from it. Its one net reaches 416 clock gates at full size, and its scan-mode timing (shift, and
  capture with the enable held) is left to the chip's DFT constraints.
- No test raises the scan enable while an op is in flight, which the interface leaves undefined,
  and tb_arr raises it only with the array idle.
- idle_timing takes the delay from a trap to the core's flush from the core model (1 to 6 cycles
  by its seed), and no test offers an op between a trap and its flush to check ``o_idle`` there.
- The synthesis flop mapping overstates sequential area, and the macro pin polarities of the
  fakeregfile wrapper are assumed from the Liberty file, which has no function.
- The FP vectors and the reference model share no code. gen_cases.py decodes FP8 with ml-dtypes,
  gen_num_cases.py decodes the bit fields itself without it, both sum in Python fractions and
  round with their own code, and the model sums in wide integers. All three follow the Arithmetic
  section of the interface document, so a misreading of that section (special values, flags, the
  canonical NaN) would be in all of them and would not show when they are compared.
- The Murphi models leave out the C tiles, drains, chains, READC, ZERO, CSR ops and request
  backpressure.
