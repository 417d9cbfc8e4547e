.. ============================================================================
.. design_review.rst : faults found in the plan and their fixes
.. ============================================================================

=====================
Design review record
=====================

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by reading the plan against the
requirements. Each row gives the failing case, its severity, the fix now in
the specification (or the reason for none) and the test or run that covers
it. A test named "not yet written" does not exist in the repository.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A retransmission's prefetch is issued while the previous job on the
       same context is still combining, so it reads the soft buffer from
       before that job. The record could also retire before the job's last
       write-back.
     - serious
     - The first fill of a job waits until every earlier job on its context
       has all write-back responses; the record waits for all of the job's
       write-back responses.
     - not yet written (back-to-back jobs on one context at the top level)
   * - 2
     - A new TB on a context with a stale, longer buffer; its RV2
       retransmission raises the high-water column and reads columns the new
       TB never wrote.
     - serious
     - The slot keeps hw_old and hw_new; fill reads to hw_old only.
     - not yet written (NDI toggle on a stale context, then RV2 and RV3)
   * - 3
     - The output DMA wins AW for a burst whose data depends on the next CB,
       holds W, and starves the write-back that would free that CB's buffer.
     - serious
     - AW only with the whole burst buffered; the partial beat stays in the
       output DMA's buffer; round-robin AW.
     - not yet written (CB sizes ending mid-beat under backpressure, with a
       cycle watchdog); checker assertion on WVALID after AW
   * - 4
     - HARQ state indexed by a process number that repeats across UEs.
     - serious
     - Block-wide HARQ context chosen by software, RNTI stored and compared.
     - not yet written (two RNTIs on one context)
   * - 5
     - An abort or write-back error of an earlier job clears the context
       after a later job was classed, or clears a later new-data job's
       context.
     - serious
     - The class is final at the first fill; the readable state follows the
       last job that passed its first fill.
     - not yet written (error injection and abort with a queued job on the
       same context)
   * - 6
     - Units sampling an abort at different CB boundaries shift one CB's LLRs
       into the next job.
     - serious
     - A flag never changes how much data a token carries; every unit samples
       abort at its own boundary.
     - not yet written (abort at random cycles, then jobs that decode)
   * - 7
     - Chaining fixed powers of the CRC matrix gives A^(a + 2^j), so the CB
       CRC fails at all but one lifting size.
     - serious
     - A^Zc computed at setup and applied as one programmable stage.
     - not yet written (CB CRC at every lifting size of both graphs)
   * - 8
     - Without layer overlap a layer costs 2d + 8 cycles and both throughput
       targets are missed; the hazard from layer L to L+2 through columns 0
       and 1 was not counted.
     - serious
     - Two layers in flight with a pending-write scoreboard; column order
       puts recently written columns last.
     - not yet written (throughput runs and per-iteration cycle counts)
   * - 9
     - At full input rate the front end runs three CBs ahead and the last
       record comes about 15,000 cycles after the last input.
     - serious
     - None in the design. The target is measured at the carrier's RE rate;
       the full-rate figure is reported beside it.
     - not yet written (latency at carrier pace and at full rate)
   * - 10
     - Responses left in the memory after a reset shift every later
       descriptor.
     - minor
     - The memory and stream source must be reset with the block.
     - not yet written (reset in mid-traffic, then a register access and a
       job)
   * - 11
     - LLR_CLIP and MS_OFFSET read live change results in the middle of a job.
     - minor
     - Both are copied into the slot at setup.
     - not yet written (register writes with jobs in flight)
   * - 12
     - A soft-buffer burst could cross 4 KB at Zc = 384.
     - minor
     - CB_STRIDE rounded up to 512 bytes and the base 512-byte aligned.
     - checker assertion on AR and AW
   * - 13
     - When E/Qm is a multiple of Zc every row flushes to one bank in the same
       cycle.
     - minor
     - Rate recovery must sustain one beat per cycle for every E.
     - not yet written (E = 9,216 and 24,576 with stall cycles counted)
   * - 14
     - A queued retransmission becomes the context owner before the earlier
       job's write-back fails, so the failure leaves the context valid and
       the retransmission combines an incomplete buffer.
     - serious
     - Readability is decided at the first fill from the last job that
       passed its own first fill, not from the setup-time owner.
     - not yet written (write-back error on job A with its retransmission
       B queued)
   * - 15
     - A context reassigned to another process with equal NDI and geometry
       is taken as a retransmission.
     - serious
     - Descriptor bit NEW_CTX forces new data; software sets it on the first
       job after assigning a context.
     - not yet written (context reuse with equal NDI)
   * - 16
     - N_RE smaller than C gives CBs with no LLRs, which never end and stall
       every later job.
     - serious
     - PARAM_ERR when N_RE < C.
     - not yet written (N_RE < C followed by a good job)
   * - 17
     - No defined restart after a descriptor read error, and resuming at the
       next index pairs every later job with the previous packet.
     - serious
     - CTRL.RESUME refetches the failed index; CTRL.SKIP writes it off and
       drops its packet.
     - not yet written (descriptor read error with RESUME and with SKIP)
   * - 18
     - An output address without alignment lets a 16-beat payload burst
       cross 4 KB.
     - minor
     - OUT_ADDR must be 32-byte aligned (PARAM_ERR otherwise), payload
       bursts split at 4 KB, record addresses forced to 256-byte alignment.
     - not yet written (payload at 0x1F00); checker assertion on AW
