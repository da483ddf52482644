Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
Each worked concrete cases through it and reported the faults that they could show. The
Abiul-MXU specification carries every fix below. A second reading of the plan found five more cases,
listed after the first table. The last column names the test or run that covers each row. A test on
the known-issues list of the README runs but does not yet pass.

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
     - ``int_corners`` and ``fp_gating`` (zero first slice, gating on and off), ``tb_arr`` (gated and
       ungated arrays compared every cycle)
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
     - ``int_corners`` (LOAD into C under READC and STORE of other C tiles), ``tb_res``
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
     - ``dbuf_stream`` (figure in the README)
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
     - ``make synth`` (cell count and slack in the README), and ``make pnr`` unit by unit at 4x4
       with the result of each unit in the Layout section of the README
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
