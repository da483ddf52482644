Memory-port protocol models
===========================

We checked the memory-port protocol with two Murphi models before the sequencer and load-store RTL
were written. Both run under Rumur through ``make model``, which builds each model, compiles the
generated C with ``-O2 -mcx16`` and runs it. Each model also carries a set of rejected rules
(constants named ``ALT_*``). The run sets each of them in turn and passes only when every one of
them gives a counterexample, so the checks are known to catch each rejected rule. A check that no
rejected rule breaks has not been shown to fail.

Message model
-------------

``model/mxu_mem_msgs.m`` follows the messages between the core, the MXU and the LSU, with no notion
of cycles. The core sends a program of two memory ops, each a LOAD or STORE of two rows on one of
two tiles, so loads overlap, collide on a tile, and meet stores in both orders. The MXU holds a
two-entry queue, an issue register, one context per op and two tags. The LSU holds one request per
tag and answers in any order, with a fault on any row. Core and MXU see each other's reports in the
same step, and the LSU port is asynchronous.

Every step that receives a message it does not expect stops the run with an error. The model
checks the following:

- a tag is never reused while the LSU holds it, and a response is never taken for another request
- every issued op reports memory done exactly once, and an op never issues while it is reported
  issued or done
- the restart row of a faulted op is its lowest faulting row, and an op with a faulting row never
  reports clean
- the trap comes only when no issued memory op is outstanding, and names the oldest faulted op in
  issue order
- after the trap, the flush and the replays, memory and tiles hold exactly what the program gives
  in order (one bit per row)
- no state is left without a way forward (Rumur's stuttering deadlock check)

The core flushes at any time before the trap, in the trap cycle, and after it. A flush returns every
queued op to the core, which sends it again. After the trap the core flushes, re-sends every faulted
op from its restart row, oldest first, and then the rest. One reset can come at any point of a run.
The MXU then drops every response and sends nothing until the LSU idle input is seen, while the LSU
still completes what it holds.

Pipeline model
--------------

``model/mxu_seq_ldst.m`` fires one rule per clock cycle. The rule takes the core inputs (send,
flush) and the LSU response (none or one tag, with or without a fault) as free choices and computes
the next state of the sequencer and load-store tables from registered state only:

- the queue, its head and the issue register (decision in t-1, issue in t)
- per tile, the write-pending flag, the read-busy countdown and the STORE read-busy flag
- the tile-port countdown of the array slot
- two contexts, two tags, the store-buffer busy flag and the registered response stage
- the freeze, the trap-pending state and the oldest-fault record

The program has three ops, each an MMA, LOAD or STORE on one of two tiles (an MMA reads its tile on
both ports). Only the stalls and bypasses of the specification's issue rules are modelled. A LOAD
may issue in the cycle of the last read of its tile, and nothing else is bypassed. A LOAD row is
written in the cycle after its response, and the op completes in the cycle of its last row write.

The model checks the following:

- every read of a tile sees, in every row, the youngest older LOAD into that tile and nothing
  younger (ownership and data together)
- a tile is never read and written in one cycle
- a LOAD's response sees the memory written by the youngest older STORE, and the final memory and
  tiles match program order
- every op issues once per epoch and completes once
- a unit with nothing in flight issues its queue head in the same cycle unless frozen, a freeze
  always has a fault record, and no busy flag is left set when the unit is quiet
- Rumur's stuttering deadlock check

Sizes and results
-----------------

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Check time
   * - mxu_mem_msgs
     - 2 ops of 2 rows, 2 tiles, 2 tags, queue of 2, 2 faults and 1 reset per run, 8 programs
     - 31,604
     - under 1 s
   * - mxu_seq_ldst
     - 3 ops, 2 tiles of 2 rows, 2 tags, 2 contexts, queue of 2, 5-cycle slot, 1 fault per run,
       108 programs
     - 48,957
     - about 1 s

Both models pass in ``make model``, which gives the figures above. We ran it on this tree with
Rumur 2025.02.02 from the Debian package. Both models passed with the state counts above, and each
of the nine rejected rules (five in the message model, four in the pipeline model) gave a
counterexample. The whole target took 86 s, most of it in compiling the generated C.

The slot is five cycles because that is the smallest at which the read-busy rule matters. A LOAD's
first row write comes three cycles after its issue (request, response, write), so with a shorter
slot no LOAD could reach a tile that an earlier op still reads.

What the models leave out
-------------------------

- C tiles, drains, chains, READC, ZERO and CSR ops. They never touch the LSU port.
- Backpressure on the request port (the LSU takes every request at once), addresses, strides and
  the fault cause.
- Reset in the pipeline model. The message model covers it.
- More than one fault per run in the pipeline model, and sizes beyond those above.
- Liveness in general. Progress is checked by the deadlock check and by the local assertions above,
  so a loop in which the core flushes and re-sends forever is not reported.

Decisions
---------

- A flush cancels the op selected in its cycle. The op would otherwise issue in the next cycle,
  after the core has counted it as discarded, and run twice.
- The freeze is set from the registered fault response. A decision made in that cycle still issues
  one cycle later, and the trap waits for it. The sequencer is stricter and makes no decision in
  that cycle, so its last issue is in the cycle after the fault response.
- The trap waits until no context is live, no op sits in the issue register and no response is in
  the registered stage.
- A flush in the trap cycle keeps the freeze. With the core always flushing after it sees the trap,
  lifting the freeze in that cycle would also pass (32,321 states in a copy outside ``make
  model``), but we keep the stricter rule.
- The oldest fault is chosen by issue order within an epoch, and the epoch ends at the flush after
  the trap.
- A LOAD completes in the cycle of its last row write. Because the decision reads registered state,
  a completion one cycle earlier would still pass, so the rule leaves a cycle of margin for a
  sequencer that acts on a completion in its own cycle.
- A STORE keeps its source read-busy until its last response. In these models the memory order
  rule already holds every LOAD behind an incomplete STORE, and a copy of the model without the
  flag, run outside ``make model``, gives the same 48,957 states.

Counterexamples
---------------

Each row is the shortest trace that Rumur gave for a rejected rule. The top-level tests replay
them against the real design, where each must pass.

.. list-table::
   :header-rows: 1

   * - Rejected rule
     - Trace
     - Failure
   * - A flush before the trap lifts the freeze (message model)
     - LOAD op0 and LOAD op1 into tile 0. Op0 issues and sends rows 0 and 1. Row 0 returns, row 1
       faults. The core flushes. Op1 is sent, op0 reports done with restart row 1, op1 issues and
       its row 1 also faults.
     - Op1 wrote tile 0 ahead of op0's replay, and the trap names op1.
   * - A flush before the trap lifts the freeze (pipeline model)
     - LOAD tile 0, MMA tile 0, MMA tile 0. LOAD sent in cycle 0 and issued in 2, rows requested in
       3 and 4. Row 0 faults on the port in 4 while the core sends the MMA. The core flushes in 5
       while row 1 returns. The LOAD completes in 6 and the core re-sends the MMA.
     - The MMA is selected in 7 and reads tile 0 in 8, whose row 0 the faulted LOAD never wrote.
   * - A flush leaves the selected op to issue (both models)
     - An MMA (pipeline) or LOAD (message) is sent in cycle 0 and selected in 1, the cycle in
       which the core flushes.
     - The op issues in 2 although the core counts it as discarded, so it would be sent and run
       again.
   * - Requests start right after reset (message model)
     - LOAD op0 issues and sends row 0 on tag 0. Reset. The old response on tag 0 arrives.
     - The response lands on a free tag, or on the next request given tag 0.
   * - The trap names the first fault to arrive (message model)
     - LOAD op0 into tile 0 and LOAD op1 into tile 1, both issued. Op1's row 1 faults and op1
       reports done. Then op0's row 1 faults and op0 reports done.
     - The trap names op1, but op0 is the oldest faulted op.
   * - The trap waits only for the faulted op (message model)
     - LOAD op0 and LOAD op1 into different tiles, both issued. Op0's row 1 faults and op0 reports
       done while op1 has sent nothing.
     - The trap comes with op1 outstanding, so op1's fault could arrive after the flush.
   * - A LOAD ignores the read-busy countdown (pipeline model)
     - MMA tile 0, LOAD tile 0, MMA tile 0. The MMA issues in 2 and reads in 2 to 6. The LOAD
       issues in 3, requests rows in 4 and 5, and row 0 returns in 5.
     - Row 0 is written in 6, the cycle of the MMA's last read of tile 0.
   * - A LOAD issues past an incomplete STORE (pipeline model)
     - STORE tile 0, LOAD tile 1, MMA tile 1. The STORE issues in 2 and reads its tile until 6.
       The LOAD issues in 3 and requests row 0 in 4, which returns in 5.
     - The LOAD reads memory that the older STORE has not yet written.

Tests that replay these cases:

- a fault on a LOAD with a flush before the trap, a dependent MMA queued behind it, and a second
  load into the same tile (``replay_flush_early``)
- a flush in the cycle in which a LOAD, STORE or MMA is selected, checking that each op is reported
  issued at most once (``flush_issue``)
- reset with a response outstanding, and responses arriving before the LSU idle input rises
  (``reset_mid``)
- faults on two overlapping loads, the younger one arriving first
  (``replay_two_faults_younger_first``)
- a LOAD into a tile that the previous MMA still reads, with the shortest LSU latency
  (``replay_war_short``)
- a STORE followed by a LOAD of the same rows, with the shortest LSU latency
  (``replay_store_load``)
