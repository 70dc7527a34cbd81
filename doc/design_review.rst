=========================
Eupheme-LDPC Design Review
=========================

1 Findings
----------

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and a recomputation of the budgets. Each finding below
was shown with a failing case or with arithmetic, and the architecture was
changed to fix it. The last column names the test or run that covers the fix,
or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With ingress writes winning the slot banks, gaps in input TVALID put the
       clean reader behind the writer, so the last clean beat left near cycle
       97 at 75 % input and near 140 at 50 %, against a target of 80.
     - High
     - Reads win the banks (clean port, then bulk port). Ingress writes wait
       in a two-beat queue for each bank, and a plane is readable only when
       all its beats are in the banks.
     - ``top_large_bypass_latency`` and ``top_small_bypass_latency`` (bursty,
       every-other-cycle and random TVALID while decoders load)
   * - R2
     - Decoder status went to the sequencer while the output unit built the
       completion, so TUSER lacked iteration and corrected counts, and the
       record was updated on decoder success before the CRC guard could fail.
     - High
     - Each decoder sends a header before its beats to ``eu_out``, which
       returns exactly one outcome per decode. ``eu_seq`` acts only on it.
     - In part. ``top_*_zero_syndrome`` checks that a zero-syndrome error
       pattern fails the guard and moves the job to its next rung, and every
       top-level test checks the status fields of each decoded completion. A
       check of the best offset after a guard failure is not written yet.
   * - R3
     - The error count rose once per job with a first read that was not clean,
       so healthy blocks crossed the threshold after a few reads.
     - High
     - The count is the number of pages with errors found by the last complete
       patrol pass, written with the detected flag. Host reads never change
       it.
     - Not covered yet: patrol is not built (verification plan, known issues)
   * - R4
     - A patrol read of a block over the threshold took the Hard rung with two
       sensings, so a host read waited behind three sensings.
     - High
     - Patrol reads are always one hard sensing at offset 0.
     - Not covered yet: patrol is not built
   * - R5
     - A deadline freed a job entry that a queue still referenced, and the
       stale work later ran under the entry's next owner.
     - Critical
     - An expired job is marked ended, every structure discards ended jobs
       when it reaches them, and the entry is freed only when nothing
       references the job.
     - ``top_*_deadline`` (expiry in each waiting place, then reuse) and
       ``top_*_deadline_blocked`` (expiry of queued jobs while the channel
       holds ``desc_ready`` low)
   * - R6
     - Soft reads reserved a soft slot at descriptor issue, blocking the die
       queue and capping soft reads near 160 k a second.
     - High
     - Slots are bound at transfer time through per-pool transfer credits.
     - The idle check that ends every top-level test (slot credits back to
       the pool sizes) and the credit assertions of ``eu_ingress``. The case
       with more soft reads than soft slots waits for the soft rung.
   * - R7
     - With a zero initial value the CRC was linear, so a codeword plus a
       valid codeword, and an all-zero read, passed both CRCs.
     - Critical
     - Initial value 0xFFFF, and a rebuilt codeword of an odd member count gets
       K in both CRC fields.
     - ``top_*_zero_syndrome`` (codeword-equal error pattern),
       ``top_*_all_zero`` and ``model_selftest``. The rebuild case waits for
       ``eu_xor``
   * - R8
     - Min-sum forwarding looked one layer back, but layer l + 2 starts reading
       while layer l still has writes pending.
     - High
     - A pending-write scoreboard over all 145 columns forwards or stalls
       against every write in flight.
     - Not covered yet: ``eu_ms`` is not built
   * - R9
     - Two 512-bit bit-flipping buffers could not form the corrected-bit
       count, and decode, unload and the next load needed three buffers.
     - High
     - Buffers of 73 words of 1,024 bits (decision and changed bit), the next
       load into the idle buffer after its unload.
     - ``bf_array`` and ``bf_array_single`` (bit-exact against the model with
       flips and flips back, corrected bits and iterations, unloads stalled by
       random backpressure, and the cycles a codeword)

A further point from the budget review is kept as a requirement rather than a
fault. Reads of blocks over the threshold carry three planes, so their rate is
bounded by the read input at about 1.8 million codewords a second, and the
throughput target is measured on blocks below the threshold.
