Design review
=============

The plan was reviewed before design work with only the requirements and the plan at hand. Concrete
cases were worked through it, and the faults that they showed are listed below. Every fix below is
carried by the Abiul-MXU specification or interface document, except the layout approach of DR-11
(Layout section of the README), the proof build of DR-12 (Formal proofs section of the verification
plan) and the port clock latency of DR-21, which belongs to ``make pnr``. A second reading of the
plan found five more cases, listed after the first table. The first layout runs then showed that the
drain from the array to the result stage would not route and that the port delays broke hold at the
LSU response register. The drain and the port timing were changed, and the change was reviewed once
more in the same way. Its rows are in the third table. The 4x4 layout of mxu_arr then missed on the
B broadcast, and the operand registers moved from mxu_unpk into mxu_arr. The findings on the
broadcast and on that move are in the fourth table. The placement of the full-size array in
``make arr_full`` then showed the CFG gating enable missing the cycle, and that row is in the
Full-size array table. The scan enable came next, and its review is in the Scan enable table. The fast-corner hold of the
two parents came last, and its rows are in the Layout hold table. The last column names the test or run that covers each row. A test on the known-issues list
beside the test list runs but does not yet pass. A row covered by ``make pnr`` stays open until the
units that it names pass that run, and the Layout section of the README gives the state of each unit
and the figures of ``make arr_full``. The layout of this tree there ran the script of ``make pnr``
unit by unit, and the rows that name it say which units it covered. ``make gl``
passed from unknown state on the commit that added the scan enable, whose synthesized RTL is that
of this tree, and covers its part of DR-20.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-01
     - Gating on. An MMA on C1 follows one on C0 and the first K-slice of its A tile is zero. Step 0
       sees only zero digits, so the gated accumulator keeps the C0 pair instead of loading zero.
     - high
     - The accumulator clock is forced on in step 0 of every chain, and the fpal side registers are
       clocked in every FP step.
     - ``int_corners`` and ``fp_gating`` (zero first slice of A, gating on and off),
       ``review_gating`` (zero first slice of B, of both and an all-zero A or B, every format,
       gating on and off), the gate probe of these three tests, which requires the accumulator
       clock of every cell in step 0 of every chain, ``tb_arr`` (gated and ungated arrays
       compared every cycle, with the same cases on the B side)
   * - DR-02
     - Two MMAs on one C. A rule that waits for the older write to finish holds the second until
       t+22, six idle cycles each time, and a random mix falls below 97% busy.
     - high
     - The C hazard compares slots. An MMA may issue once every older write to its C lands before
       its own t+18.
     - ``busy_97``, ``b2b_same_c``
   * - DR-03
     - A LOAD into C1 is in flight while a READC of C2 reads the C row port. The load row has no
       ready, so the row or the read is lost.
     - high
     - The C tiles have a separate row write port for load data, independent per tile.
     - ``review_c_port`` (a READC of another C tile in every cycle around the load rows of
       each C tile), ``tb_res`` (a row read and a load row write to another tile in one cycle)
   * - DR-04
     - E4M3 with one product at the window LSB and C = 2^-19 or 2^-30. Turning every C bit below
       the window into sticky gives the wrong result where the exact sum is representable.
     - high
     - C is kept exact down to 27 bits below the window LSB, and only lower bits become sticky.
     - ``tb_model``, ``tb_res_lane`` and ``fp_vectors`` (generated vectors for each quoted case)
   * - DR-05
     - A streaming loop that prefetches the next tiles while computing on the current ones. With
       MMAs held behind every incomplete memory op the array is about 39% busy.
     - medium
     - MMA, READC and ZERO may pass incomplete memory ops. Faulted memory ops are re-sent with a
       start row, and issued ops never are.
     - ``review_mem_pass`` (MMA, READC and ZERO behind slow LOADs and STOREs, and a
       double-buffered loop in which each MMA issues before the LOAD just ahead of it is done),
       ``dbuf_stream`` (figure in the README)
   * - DR-06
     - Two loads in flight both fault. The older is trapped and flushed, then the younger fault
       arrives during the replay and the unit hangs or reports out of order.
     - high
     - The trap waits until no issued memory op is outstanding, and every memory op reports its own
       completion with fault and restart row.
     - ``fault_two`` (younger fault last), ``fault_soak``, Murphi model ``mxu_mem_msgs``
   * - DR-07
     - A faulting LOAD, then a READC and a ZERO of C0 that passed it. Replaying everything from the
       LOAD runs the READC after the ZERO and returns 0.
     - high
     - Issued ops are never re-sent, and the issued report tells the core which ops issued.
     - ``fault_pass_readc`` (each READC result checked once)
   * - DR-08
     - A fault on row 15 sets RESTART = 15. A later, unrelated STORE or LOAD would start at row 15 if
       the restart row were global state.
     - high
     - The start row is a field of the LOAD and STORE micro-op. RESTART only reports the last trap.
     - ``fault_restart_row``
   * - DR-09
     - E5M2 infinity times zero and a quiet NaN times one reach res with one merged sticky bit, so one
       of them gets the wrong invalid flag.
     - high
     - fpal keeps separate NaN input, invalid product, +infinity, -infinity and all -0 bits.
     - ``tb_model`` and ``fp_vectors`` special-value vectors, ``tb_fpal``
   * - DR-10
     - An INT MMA with no op behind it, then a STORE of its C at t+20. A chain drained only on demand
       makes C visible at t+25.
     - high
     - A chain drains at t+18 unless a continuing op issued at t+16.
     - ``latency_22``
   * - DR-11
     - The cell estimate. A PE is about 4,000 cells, so the 4x4 array, a flop tile file and 16 FP
       lanes each exceed what one layout run can route here.
     - high
     - The tile file uses 1R1W RAM wrappers mapped to fakeregfile macros. Layout runs unit by unit at
       4x4 (2x2 where needed), and synthesis keeps the PE and the FP lane hierarchical.
     - the layout of this tree in the README's Layout section (the script of ``make pnr``, unit by
       unit at 4x4), where every unit passes with a record, the two parents with the fixes of DR-26 and DR-27, and ``make synth`` (cell count and slack in the README)
   * - DR-12
     - Proofs at K = 2 with one step an op run a schedule that the 16-step design never runs.
     - medium
     - The proof build keeps 16 steps with 2 K pairs a step at a 2x2 array, to a depth that covers
       two chained ops or by induction.
     - ``make formal``, in CI (Formal proofs section of the verification plan)

Cases that held for the plan: a full queue, 32 outstanding tags, four busy contexts, load faults on
rows 0 and 15 with a dependent MMA queued, a format switch inside an INT chain, ZERO or LOAD of a C
behind a chain, reset in mid-traffic gated on the LSU idle input, the FP window widths, E5M2 overflow,
the 22-cycle slot sum and the load bandwidth by Little's law.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - SR-1
     - E4M3 with C = 2^-60 and two products +448x448 and -448x448, so S = 0. Choosing the C path from
       exponents alone makes C sticky and returns 0 with inexact.
     - high
     - S = 0 is detected from the resolved sum, and a finite C is then returned unchanged.
     - ``tb_model``, ``tb_res_lane`` and ``fp_vectors`` (C = 2^-60, C = 2^-40 x (1 + 2^-23), zero
       tile)
   * - SR-2
     - A flush before the trap lifts the freeze, and a dependent MMA issues on a partly loaded tile.
     - high
     - Only a flush after the trap pulse lifts the freeze.
     - ``flush_fault`` (flush after a fault response, before the trap), ``tb_seq``, both Murphi
       models
   * - SR-3
     - Gating on. An E5M2 step with an infinity or NaN in A and all-zero B digits is gated, and the
       fpal sticky bits miss the special value.
     - high
     - Only the accumulator is gated. The fpal side registers are clocked in every FP step.
     - ``tb_arr`` directed cases: NaN and infinity in A against an all-zero K-slice of B, and one +0
       product among -0 products in an all-zero step, gating on, against the model and the ungated
       array
   * - SR-4
     - A flush in the issue-decision cycle. The core re-sends an op that the sequencer had already
       selected, and the op runs twice.
     - high
     - A flush in cycle f cancels the selection made in f. Ops reported issued up to f complete, and
       no discarded op is reported later.
     - ``flush_issue``, ``tb_seq``, Murphi model ``mxu_seq_ldst``
   * - SR-5
     - A STORE whose rows overlap in memory (stride 0 or 32). The outcome depends on the LSU's order.
     - medium
     - Rows go out in increasing order and the LSU applies writes in request order, so the highest
       row wins.
     - ``store_overlap``

Drain and port-timing review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-13
     - Full-size floorplan. Every PE drives the result stage in t+18 with 163 bits, about 42,000
       wires, so a column takes about 2,600 of them past the array edge. A leaf that routes up to
       M6 leaves only M7, about 410 to 540 usable tracks a column. The full array cannot be
       routed, and mxu_arr and mxu_res already overflow in global routing at 4x4.
     - high
     - The two rows of a pair share one bus per column, the even row in beat 0 from its
       accumulator and the odd row in beat 1 from a drain register beside the pair in mxu_arr.
       The result lanes sit in two halves at opposite edges, and the leaves route no signal above
       M4.
     - - the wiring count in the Floorplan section of the specification
       - the layouts of the README's Layout section, where mxu_res_4 and mxu_arr_4 route to the
         end with no DRC violation and no unrouted net and pass
       - ``drain_reuse``, ``reset_beat0`` and ``reset_beat1``
       - the ``tb_arr`` and ``tb_res`` directed drain cases
       - the ``make formal`` tasks drain0, drain1, drainfp0, drainfp1 and drain_cover
       - ``latency_22``, ``busy_97`` and ``b2b_same_c``, unchanged
   * - DR-14
     - Port timing at clock tree synthesis. The flow makes every clock propagated and drops a
       plain latency on a virtual clock. Hold repair then buffers every input bit by about the
       insertion delay (mxu_ldst stops at the buffer limit on its LSU response register), and
       output hold and input setup read optimistic by the same amount. One latency for every
       unit also times a unit with a short tree against a longer one.
     - high
     - Every port delay is given against a virtual port clock with a source latency, the 100 ps
       budget before clock tree synthesis and the unit's own measured mean insertion delay after
       it, set by a post-CTS hook before the repair. No delay refers to a pin inside a unit.
     - the complete ``make pnr`` of the tree before the operand registers moved (the mxu_ldst_4
       row of the README's Layout section before it), where mxu_ldst passes at both corners with
       no hold buffer and shows its worst input and output paths with their port clock latency.
       In the layout of this tree mxu_ldst_4 passes again with the same figures, and mxu_seq_4,
       mxu_csr_4, mxu_unpk_4, mxu_trf_4, the leaves and the two parents pass with the measured
       latency, the parents with the fixes of DR-26 and DR-27. The latency is measured on
       placement parasitics, and the routed trees are faster (Known issues in the README).
   * - DR-15
     - Track budget. The first count of the fix took M9 as a routing layer. The stock ASAP7 flow
       routes M2 to M7 at 75% of the tracks, so the 650 drain wires of a column at each edge had
       only M7 and did not fit.
     - medium
     - The count takes the routed layers only, with the power stripes off, and the leaves stop at
       M4 so that M5 and M7 carry the drain. If it did not fit, the drain would carry a narrower
       redundant form in the same two beats, never in fewer.
     - the wiring count in the Floorplan section of the specification, from the LEF pitches and
       the mxu_pe layout footprint, and the layouts of mxu_arr_4 and mxu_res_4 in the README's
       Layout section. mxu_arr_4 has no routed figure, so the row stays open
   * - DR-16
     - The 2x2 proof build has a single row pair. Halves split over rows would put its two rows
       at opposite edges, on one shared bus.
     - low
     - The halves are split over row pairs, and with one pair one half is empty.
     - ``make formal`` (``mxu_arr`` at 2x2), ``tb_arr_2`` and ``tb_res_2`` (``tb_arr`` and
       ``tb_res`` at 2x2, in every ``make test``), and the 2x2 builds of ``make lint`` and
       ``make elab``
   * - DR-17
     - A flush in t+15, the cycle that selects a chained MMA into the same C. If the selection
       survives, the re-sent op runs twice. If the selection is cancelled but its chain bit
       stays, the earlier op is never drained and its products are lost.
     - high
     - A flush cancels the selection made in its cycle (SR-4), and the chain bit and the drain
       decision follow the selection that stands.
     - ``flush_chain_int8`` and ``flush_chain_e4m3``

Cases that held for the change: back-to-back MMAs on one C in INT chains, FP chains and format
switches, step 0 of an op issued at t+16 running in beat 0, the drain register loaded again by the
next drain 16 cycles later, the C read of the odd beat, READC, STORE and CSRR at t+22, and a reset
in the middle of a drain.

Operand path
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-18
     - The B broadcast of mxu_arr at 4x4. From the unit edge the path takes six buffers and
       580 ps over 326 um into a PE whose timing model needs ``i_b`` about 1,180 ps before the
       clock, and it misses by 48 ps. At full size one register at the array edge drives 16
       cells over about 900 um, and at the same rate that path misses by about 400 ps.
     - high
     - The operand registers move from mxu_unpk into mxu_arr, one per A row and per B column,
       placed along their lines. mxu_unpk keeps the decode and has no register. The slot table
       is unchanged.
     - - mxu_arr_4 in the layouts of the README's Layout section, which have no routed figure
         (global route +120.1 ps worst setup in the run before the scan enable, and B broadcast
         +644.8 ps in the one before that)
       - ``make arr_full``, with the t+2 broadcast path
   * - DR-19
     - Cycle t+1 after the move. The RAM read (218 ps), the rotation (about 216 ps) and the
       decode (up to about 1,100 ps) leave about 940 ps for the wire into the operand registers.
       With four copies per line the farthest copy sits 670 um past the entry, which takes
       1,190 ps at the 4x4 rate and misses by about 250 ps.
     - high
     - The buffered delay per mm is measured at full size before the copies are chosen, and each
       line has one register at its middle unless those figures call for more. If t+1 still
       misses, the Booth recoding moves behind the registers. mxu_trf and mxu_unpk are placed
       against both entry edges of the array, and the specification gives the t+1 budget in ps.
     - - ``make arr_full``, with the buffered delay per mm, the t+2 broadcast path and the part
         of t+1 in mxu_arr
       - the t+1 budget in the Operand path part of the Floorplan section of the specification
   * - DR-20
     - Step controls on a gated clock. After an INT8 MMA with no op behind it, the copies keep
       the valid of step 15, so every cell adds its products again in every idle cycle. A
       reset with no step during it never clocks the copies, and they leave reset unknown.
     - medium
     - The op register and the step controls run on the free clock, are reset and load in every
       cycle, with one copy per row of PEs. Only the operand registers are gated.
     - - the assertions ``a_idle_array_quiet`` (mxu_top), ``a_idle_valid_low`` (mxu_arr) and
         ``a_idle_holds`` (mxu_pe) in every test
       - ``reset_sweep`` and ``reset_sweep_1``
       - ``tb_arr``
       - the array proofs ``controls`` and ``idle`` in ``make formal``
       - ``make gl``, from unknown state
   * - DR-21
     - mxu_unpk has no register after the move, so its layout has no clock pin with an
       insertion delay. The post-CTS hook that sets the unit's measured delay as the port clock
       latency then stops the layout of the unit.
     - medium
     - For a unit without registers the hook keeps the port clock budget of the block
       constraints and reports that it did. The layout report names the latency used for each
       unit.
     - the last layout of the README's Layout section, where mxu_unpk_4 passes with the 100 ps
       budget as its port latency and the report marks it as the budget

Full-size array
---------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-22
     - The CFG gating enable at 16x16. One flop in mxu_csr drives the accumulator clock gate of
       all 256 cells. On the placement parasitics of ``make arr_full`` the repair before clock
       tree synthesis drives the net through a chain of more than 30 buffers (1,735 ps), and the
       path into g_row[15].g_col[15] misses the 2.5 ns cycle by 2,517 ps.
     - high
     - mxu_arr keeps one copy of the enable per row of PEs beside the step-control copies, reset,
       on the free clock and loaded in every cycle, so one flop drives the 16 cells of its row. A
       CSRW of CFG reaches the cells one cycle later, in the second cycle after its issue, which
       is before the first step of any op behind it. Gating never changes a result, so an enable
       that changes between two steps of one op is also harmless.
     - - the assertion ``a_row_gate_en`` (mxu_arr) in every test
       - ``tb_arr`` and ``tb_arr_2``, with the gating enable switched at random, also between two
         steps of one op, against the model and the free-running array, and the enable at every
         cell checked against the cycle before
       - the array proofs of ``make formal``, where the enable is a free input in every cycle
       - ``fp_gating`` and ``int_corners`` (gating off and on)
       - ``make arr_full``, not rerun after the change, so the row stays open

Scan enable
-----------

The scan enable was added to every clock gate of the array after the block was complete, and the
change was then reviewed in the same way, with the requirements and the change at hand.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-23
     - The full-size array with the enable timed as a core input. One net from the port of
       mxu_arr reaches 416 clock gates (256 accumulator, 32 operand and 128 drain gates) with 70%
       of the cycle. The CFG gating enable of DR-22 had the same shape with 256 loads and missed
       by 2,517 ps, so the scan enable would miss by about as much.
     - high
     - The enable is constant in functional operation, so the constraints set it to 0 by case
       analysis. Shift runs on the tester's slower clock and capture holds the enable steady, so
       scan mode needs no single-cycle path from it. Its scan-mode timing belongs to the chip's
       DFT constraints.
     - - ``make synth`` and ``make pnr`` with the case analysis in syn/mxu.sdc
       - no scan-mode timing run, which the block does not own
   * - DR-24
     - Nothing checks the enable. Every bench and proof ties it low, so a clock gate whose test
       enable is tied back to 0 passes every test.
     - medium
     - Concurrent assertions state that every operand register, drain copy and accumulator pair
       loads its input after a cycle with the enable high, and the array bench and one
       top-level test raise the enable.
     - - the assertions ``a_scan_loads`` (mxu_pe) and ``a_a_opnd_scan``, ``a_b_opnd_scan`` and
         ``a_odd_scan`` (mxu_arr)
       - ``tb_arr`` and ``tb_arr_2``, which count every gated clock edge
       - ``scan_idle``
       - mutants m39 and m43
   * - DR-25
     - The mutant m32 names the text ``.i_test_en(1'b0),``, which the change removed, so
       ``make mutants`` reports it without a verdict and fails.
     - medium
     - The row leaves the table because its line is gone, and a new draw takes the test enables
       of the array and the cell.
     - ``make mutants``

Layout hold
-----------

The hold of the two parents at the fast corner was reviewed after their layouts missed it, with
the requirements, the layout flow and the failing runs at hand.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-26
     - The C row read outputs of mxu_res_4 at the fast corner. The port clock keeps the mean
       insertion delay measured on placement parasitics (302.6 ps at BC), the global route of
       the same tree has 218.7 ps, and the C read flops take their clock between 257 and 373 ps
       on the estimate. After the last repair the outputs lose hold again in detailed routing,
       and o_crow_rd_data[56] ends at -4.2 ps with a hold margin of 60 ps, while a margin of
       150 ps runs the repair into the buffer limit on the hold-mux loops.
     - high
     - Smaller sink clusters in mxu_res (CTS_ARGS) add a level to the tree of the C tile band
       and cut the spread of the C read flops to 30 ps. The repair after global routing sees the
       outputs with a minimum output delay lower by 60 ps, which is restored before the stage
       writes its constraints, so the signoff times the unchanged SDC.
     - ``make pnr``, mxu_res_4 (Layout in the README, with the worst hold after each stage)
   * - DR-27
     - The drain outputs of mxu_arr_4 with the same repair. The estimate put the mean insertion
       delay at 645.4 ps (WC) against 553.6 ps on the global route, the outputs stood at -7.1 ps
       before the repair, and covering 60 ps more on 1,325 outputs took 3,393 hold buffers, the
       most the repair may insert, which stopped the run.
     - high
     - mxu_arr estimates its clock wires with the RC of M5 during clock tree synthesis, which
       put the latency at 510.3 ps against 477.5 ps on the extracted final tree. The stricter
       output delay of the last repair stays, because the outputs still lost about 64 ps in
       detailed routing.
     - ``make pnr``, mxu_arr_4 (Layout in the README)
