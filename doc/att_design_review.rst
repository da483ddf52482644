Attention engine design review
==============================

The engine's plan was reviewed before design work with the requirements, the plan and the MXU's
LSU contract at hand, and the reviewer worked concrete cases through it. The first table lists
what that review found, phrased for this design. The plan already carried every fix, and each is
in the Attention engine specification or interface document. The second table lists what the
memory-protocol model and the first runs of the whole engine found later. The last column names
the test or run that covers each row. Tests are those of ``dv/att_tests/tests.list`` (run by
``make att_test``) and the unit benches under ``dv/att_unit``.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - AR-01
     - Scales. A score_scale of +inf with an all-zero Q row gives t = NaN, which no rule covered.
       With finite values, one valid token at t = 2^-12 gives m = 1, p = 1/2 and l = 1/2, and an
       out_scale of 2^127 makes r infinite, so an output whose V is zero comes out NaN instead of
       0.
     - high
     - The descriptor check rejects a score_scale that is not finite and an out_scale that is not
       finite or whose magnitude is 2^126 or more. A t that is not finite makes its row a range
       row.
     - errors, errors_bounds (each rejected scale at its boundary); specials (out_scale just below
       2^126 with l = 1/2 and zero V, and a scale that overflows t to infinity, with the row's
       NaN and the range flag)
   * - AR-02
     - Fence. Command 1 writes O at X over 1,024 tokens, and command 2 with the fence set reads X.
       Its Q, block-table and block reads went out early while command 1 streamed, long before X
       was written, so it reads stale data.
     - high
     - A fenced command sends no read other than its descriptor until every earlier command has
       reported, so every earlier O write has had its response, and it is never started early.
     - fence_q, fence_kv, fence_bt (the LSU model returns memory as it stands in the cycle of
       each read), unfenced_q, unfenced_kv, unfenced_bt, att_fence_write_rsp, att_fence_order
   * - AR-03
     - D = 64 at G = 8. A block is 32 port cycles, but scores became weights two a cycle, 64
       cycles for 128 weights, so the stream fell to about 32 B/cycle.
     - high
     - Scores leave the cells, are rounded and scaled, and become weights four a cycle.
     - stream_d64, latency_one_block (its D = 64 figure)
   * - AR-04
     - Reset with 20 K reads outstanding. After a one-cycle reset the tag table is clear and the
       responses still arrive, so reset-valued entries route them into a buffer or the
       descriptor path.
     - high
     - After reset the engine drops every response until it has seen ``i_mem_idle`` high.
     - reset_traffic, reset_abort, reset_fault, reset_state, att_reset_mid, tb_att_mem
   * - AR-05
     - Budgets and contract. A K slot is held about 160 cycles, because QK of a block waits for the
       one before, and a V slot about 140. The engine interleaves the streams of two commands and
       stops a command's requests on a fault, both outside the MXU's contract as written. A page
       shift below 6 with an odd page number gives a misaligned row.
     - medium
     - Three D = 128 blocks (six at D = 64) per buffer, sized from the final pipeline. The
       interface states the engine's own request order and fault behaviour. A page shift below 6
       is a descriptor error.
     - stream_d128, stream_d64, stream_page16, back_to_back_16 (LSU latency 4 to 30, LSU model
       written from the interface); errors_bounds (page shift 5 and 6)

Later findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - AR-06
     - Model. A fenced command behind a command that is still streaming. In the plain slot order the
       fenced command's first K slot goes ahead of the older command's last V slot, the fence waits
       for the older report, the report waits for that V slot, and the V slot waits behind the K
       slot.
     - high
     - The next command's first K block goes ahead of the current command's last V block only
       when the next command is started and not held by its fence.
     - att_fence_order, fence_kv, tb_att_walk
   * - AR-07
     - Model. Reset without the wait for ``i_mem_idle``. The first request after reset takes tag 0
       while the LSU still holds tag 0, which breaks the LSU contract before any stale response
       arrives.
     - high
     - The engine sends nothing until it has seen ``i_mem_idle`` high (AR-04).
     - att_reset_mid, reset_traffic
   * - AR-08
     - Model. Oldest fault. An age matrix over the outstanding tags cannot tell whether a new fault
       is older than the recorded one, because the recorded request may already have its response.
     - medium
     - Each bank keeps, with its fault record, the set of outstanding tags that are older than the
       recorded request.
     - att_two_faults_younger_first, faults_multi, tb_att_mem
   * - AR-09
     - Model. A tag sent again in the cycle of its own response.
     - medium
     - A tag is free from the cycle after its response has been taken, which in the RTL is the
       third cycle after the response was on the port.
     - att_tag_reuse, tb_att_mem
   * - AR-10
     - First run of the whole engine. A K row of a command is offered to mem in the cycle in which
       the command's read stop rises. mem grants no read of a stopped bank, and the walker held the
       row until a grant, so the K/V stream of every later command hung.
     - high
     - The walker withdraws an offered Q, block-table or K/V row of a stopped bank, does not count
       it in the block's close, and marks a withdrawn block-table entry filled so that the
       command's rows drain.
     - random (seed 16), faults, faults_first, faults_last, tb_att_walk (read-stop and
       block-table fault phases)
   * - AR-11
     - Unit bench of smx. With two weight buffers smx fills the next block in 43 cycles while pv
       takes 32 on the current one at D = 64, so pv idles and the stream falls to about
       53 B/cycle.
     - medium
     - Three weight buffers.
     - stream_d64, tb_att_smx

Review of the port constraints
------------------------------

The engine's own port constraints (Attention engine interface, Port timing) were reviewed with
the engine's documents, the constraints and the netlists of a ``make att_synth`` run, by a
reviewer who had not written them.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - AR-12
     - ``i_mem_req_ready`` listed in the LSU request group beside ``o_mem_req_valid``. The group
       check only asked that each name be a port of the top, and the tool only warns when an
       output delay lands on an input, so the ready kept the unit budget of 500 ps in place of
       1,250 ps and the run passed.
     - medium
     - Each group names its direction, and a port of the other direction stops the run.
     - ``make att_synth``, and its block timing step on a copy of the constraints with that
       misplaced port, which stopped with an error
   * - AR-13
     - The timing run set every path from ``i_rst_n`` false because the reset net is unbuffered
       before placement. Five outputs depend on the reset in the same cycle (``o_cmd_ready``,
       ``o_done_valid``, ``o_reg_ready``, ``o_reg_rvalid``, ``o_mem_req_valid``), and the engine
       has no layout that would time them later, so no run timed them.
     - medium
     - ``make att_synth`` sets only the reset's paths into registers, macros and module models
       false, and times the paths to the outputs on the unbuffered net.
     - ``make att_synth`` (its worst path is the reset into ``o_cmd_ready``)
