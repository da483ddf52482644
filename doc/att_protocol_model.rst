Attention engine memory-protocol model
======================================

We checked the memory protocol of the attention engine with a Murphi model before the RTL of
``mxu_att_mem`` was written. The model, ``model/mxu_att_mem_msgs.m``, follows the messages between
the command unit, the walker, the consumers of the K and V buffers, the output unit, the memory
unit and the LSU, with no notion of cycles. It runs under Rumur in ``make model`` beside the MXU's
two models and in the same way (see the memory-port protocol models of the MXU). Each rejected
rule is a constant named ``ALT_*``, and the run passes only when every one of them gives a
counterexample.

What the model covers
---------------------

Two commands sit in the two banks from the start of a run. Each command reads its descriptor,
then one Q row, then its blocks in the walker's slot order (K0, K1, V0, K2, V1, ...), two rows a
block, and after the last block's PV it writes two O rows. A slot is reserved before its first
row request and released when qk (K) or pv (V) has taken the block. The memory unit grants each
request on the lowest free tag and keeps a tag table, a fault record and a read stop per bank.
The LSU holds one request per tag and answers in any order, with a fault on any request.

The rules modelled are the following:

- a tag is free again in the step after its response
- a fenced command sends no read after its descriptor until the older command has reported
- a faulted read stops the command: the walker sends no further read of it, closes the open slot
  with the rows requested so far, and reserves and closes every later slot of the command empty,
  the Q row is closed if it was not sent, and out writes no O row
- a faulted O write does not stop the other rows, and the command reports FAULT
- a descriptor fault skips the command in every unit, and the command reports FAULT in turn
- a command reports when out is done and no request of its bank is outstanding
- abort stops every grant, waits until no tag is busy, flushes, and reports every command not yet
  reported as ABORTED, in order
- reset clears every unit and drops every response until the LSU is seen idle, while the LSU
  still answers what it holds

Any message that a state does not expect stops the run with an error (a descriptor, Q or row
response that nothing waits for, a row for a released slot, a response on a free tag). The model
checks the following:

- a tag is never sent while the LSU holds it, and every response reaches the request it belongs to
- reports come in command order, exactly once, and only when nothing of the command is outstanding
- a FAULT report names the oldest faulted request of the command by request order, and a report
  without a fault is OK
- a command with no read fault has written every O row, and no O row is written after a read fault
- no read of a fenced command is granted before every O write of the older command has its
  response
- out decides whether to write only when no read of its command is outstanding
- the run ends with every slot released, and no state is left without a way forward (Rumur's
  deadlock check)

Sizes and results
-----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Commands and banks
     - 2
   * - Tags
     - 3
   * - Slots per buffer (K and V)
     - 2
   * - Blocks
     - 2 for one command and 1 for the other, both ways round
   * - Rows per K or V block
     - 2
   * - O rows per command
     - 2
   * - Weight buffers between qk and pv
     - 2
   * - Fence on the second command
     - on or off
   * - Faults per run
     - 2 in plain runs, 1 in runs with an abort or a reset
   * - Programs
     - 12 (fence, block split, and plain, one abort or one reset)

The model has 3,060,403 states and took 48 s with two threads in ``make model``. The whole target,
with the MXU's models and the compiles, took 113 s. We ran it with Rumur 2025.02.02 from the
Debian package. With two faults in every run the model reached 7.1 million states in 161 s, so we
kept the second fault to the plain runs, where the oldest-fault rule needs it.

What the model leaves out
-------------------------

- Block-table rows. For the protocol a block-table row behaves as the Q row does, a read of the
  command that returns before its K rows are used.
- The output register of the memory unit. A grant and the send to the LSU are one step, and the
  tag is allocated at the grant, so the register is covered by the busy tag.
- Backpressure, priority, addresses, D = 128 half-slots, token masks and the stub block. A stopped
  command's remaining blocks are closed empty instead of through the stub.
- Bank reuse by a third command, the command queue and the bank clear. Both commands are taken at
  the start of a run.
- An abort and a reset in the same run.

Findings
--------

- A fenced command must not take a K slot ahead of the older command's last V slot. In the
  walker's usual order the next command's first K slot comes before the current command's last V
  slot. When the next command is fenced, its K rows wait for the older command's report, which
  waits for that V slot, and the engine hangs. The walker therefore ends the older command's
  order with its last V slot before it starts a fenced command.
- Without the idle wait after reset, the first request after reset goes out on tag 0 while the LSU
  still holds a request on tag 0. The engine breaks the LSU contract before any stale response
  arrives, so the idle wait is needed for the requests as well as for the drop.
- A tag freed in the cycle of its response can be sent in that cycle, while the LSU still counts
  it as outstanding.
- The oldest fault must be chosen against the recorded fault even when the recorded request has
  already answered. An age matrix among outstanding tags alone cannot compare the two, so each bank
  also keeps the set of outstanding tags that are older than its recorded fault.

Decisions
---------

- A stopped command keeps its slot order. Every slot still to come is reserved and closed empty, so
  qk and pv pass over the command's blocks in order and the next command follows without a gap.
- The Q row of a stopped command is closed when it was not yet sent, because qk waits for Q.
- The memory unit grants no read of a bank once its read stop is set, and the requester drops such
  a request. A read granted before the stop rises still goes out and is drained. The model makes
  the stop in the step of the fault response. The descriptor read is exempt, because the next
  command can present it in the cycle of the bank clear.
- A descriptor fault sets the read stop of its bank, as any read fault does.
- After the abort pulse no report other than ABORTED is made, except a report due in the cycle of
  the pulse. Commands in the queue are reported ABORTED after those in the banks.
- The flush comes only when no tag is busy and the output register is empty. Requests already in
  the output register still go out, and their responses are drained.
- A command reports only when no request of its bank is outstanding, even after out is done, so a
  fault on the last O write is never missed.

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Rejected rule
     - Trace
     - Failure
   * - The fence lifts once the older O writes are sent (``ALT_FENCE_SENT``)
     - Command 1 is fenced. Command 0 runs one block, and out sends both O rows. Command 1's Q row
       is granted before either write has answered.
     - A fenced read goes out ahead of an older write's response.
   * - A fenced command's K slot goes ahead of the older command's last V slot
       (``ALT_FENCE_INTERLEAVE``)
     - Command 0 has one block, command 1 is fenced. Command 0's Q row faults and its K slot is
       closed empty. The walker then waits on command 1's K slot.
     - Deadlock: command 0's V slot is never reserved, so command 0 never reports and the fence
       never lifts. It also occurs without a fault.
   * - A tag is free in the cycle of its response (``ALT_TAG_EARLY``)
     - Command 0's descriptor read returns on tag 0, and command 1's descriptor read is granted
       tag 0 in the same cycle.
     - Tag 0 is sent while the LSU still holds it.
   * - Requests start right after reset (``ALT_NO_IDLE_WAIT``)
     - Command 0's descriptor read is sent on tag 0. Reset. The descriptor read is sent again.
     - Tag 0 is sent while the LSU still holds the read from before the reset.
   * - The fault record keeps the first fault response (``ALT_FAULT_FIRST``)
     - Command 0 sends its Q row and its first K row. The K row faults, then the Q row faults.
     - The report names the K row, but the Q row is older.
   * - An abort flushes without waiting for quiet (``ALT_FLUSH_EARLY``)
     - Command 0's descriptor read is sent. Abort and flush. The read answers.
     - The response arrives on a free tag.
   * - A report waits for out only (``ALT_REPORT_EARLY``)
     - Command 0 runs one block and out sends both O rows. The command reports before the writes
       answer.
     - The report is made with writes outstanding, so a fault on them would be lost.

Tests that replay these cases at the top level:

- a fenced command behind a command whose O write responses are held back by the LSU, checking
  that no read of the fenced command is sent before the last write response
  (``att_fence_write_rsp``)
- a fenced command behind a one-block and a two-block command, with and without a fault on the
  older command's Q row, checking that both report (``att_fence_order``)
- an LSU that answers in the cycle after each request, checking that no request uses a tag in the
  cycle of that tag's response (``att_tag_reuse``)
- reset with a descriptor read outstanding, a command sent right after reset and the idle input
  held low for a few cycles before the old response arrives (``att_reset_mid``)
- two faulted reads of one command, the younger (a K row) answered first, checking that the
  report names the older Q row (``att_two_faults_younger_first``)
- an abort with a descriptor read outstanding and its response held back, checking that no report
  comes before the response and that the response is dropped cleanly (``att_abort_drain``)
- a command whose last O write is held back and then faults, checking that the report waits for it
  and is FAULT with stream O (``att_late_write_fault``)
