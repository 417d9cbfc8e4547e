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
requirements. The extension of the plan for UCI on PUSCH was reviewed in
the same way before its design work (rows 27 and 28), and so were the plans
for a second decoder core (section 4) and for compressed soft-buffer
storage (section 5). Each row gives the
failing case, its severity, the fix now in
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
     - rr: back_to_back_on_one_context; job_ctrl: fill_waits_for_earlier_write_back; out_dma: record_waits_for_writeback;
       top_harq_random (several jobs on one context in flight, each job's
       write-back compared with the model); top_harq_multi_cb (the same
       with TBs of four and five CBs, ``make perf``); formal: alm_harq_table
   * - 2
     - A new TB on a context with a stale, longer buffer; its RV2
       retransmission raises the high-water column and reads columns the new
       TB never wrote.
     - serious
     - The slot keeps hw_old and hw_new; fill reads to hw_old only.
     - rr: stale_context_after_ndi_toggle; top_e2e: retransmissions_and_corner_cases;
       top_harq_random
   * - 3
     - The output DMA wins AW for a burst whose data depends on the next CB,
       holds W, and starves the write-back that would free that CB's buffer.
     - serious
     - AW only with the whole burst buffered; the partial beat stays in the
       output DMA's buffer; round-robin AW.
     - out_dma: payload_and_records; axi_wr_mux: both_busy; top_e2e_small:
       in_flight_with_backpressure; checker assertions on WVALID after AW
   * - 4
     - HARQ state indexed by a process number that repeats across UEs.
     - serious
     - Block-wide HARQ context chosen by software, RNTI stored and compared.
     - job_ctrl: harq_classes
   * - 5
     - An abort or write-back error of an earlier job clears the context
       after a later job was classed, or clears a later new-data job's
       context.
     - serious
     - The class is final at the first fill; the readable state follows the
       last job that passed its first fill.
     - job_ctrl: harq_classes; rr: prefetch_and_write_back_errors and
       abort_mid_job; top_axi_errors: write_back_error; top_abort:
       retransmission on every aborted context; top_recovery_multi_cb (perf);
       top_abort_four_cb; top_harq_errors_four_cb
   * - 6
     - Units sampling an abort at different CB boundaries shift one CB's LLRs
       into the next job.
     - serious
     - A flag never changes how much data a token carries; every unit samples
       abort at its own boundary.
     - rr: abort_mid_job; out_dma: aborted_before_first_cb; top_abort:
       abort_one_job_at_random_cycles and abort_all_at_random_cycles;
       top_recovery_multi_cb (abort of three-CB jobs, perf); top_abort_four_cb
       (abort of four- and five-CB jobs on both graphs)
   * - 7
     - Chaining fixed powers of the CRC matrix gives A^(a + 2^j), so the CB
       CRC fails at all but one lifting size.
     - serious
     - A^Zc computed at setup and applied as one programmable stage.
     - crc_deseg (every lifting size); job_ctrl: slot_contents_every_lifting_size
   * - 8
     - Without layer overlap a layer costs 2d + 8 cycles and both throughput
       targets are missed; the hazard from layer L to L+2 through columns 0
       and 1 was not counted.
     - serious
     - Two layers in flight with a pending-write scoreboard; column order
       puts recently written columns last.
     - ldpc (cycles per iteration against the schedule script); top_throughput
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
     - top_e2e_small: reset_in_mid_traffic; top_regs; reset_in_traffic in
       every unit test
   * - 11
     - LLR_CLIP and MS_OFFSET read live change results in the middle of a job.
     - minor
     - Both are copied into the slot at setup.
     - job_ctrl: registers_sampled_at_setup; top_e2e_small: llr_registers_written_in_flight
   * - 12
     - A soft-buffer burst could cross 4 KB at Zc = 384.
     - minor
     - CB_STRIDE rounded up to 512 bytes and the base 512-byte aligned.
     - checker assertions on AR and AW; axi_rd_mux, axi_wr_mux, rr
   * - 13
     - When E/Qm is a multiple of Zc every row flushes to one bank in the same
       cycle.
     - minor
     - Rate recovery must sustain one beat per cycle for every E.
     - rr: input_stalls_at_largest_lifting_size
   * - 14
     - A queued retransmission becomes the context owner before the earlier
       job's write-back fails, so the failure leaves the context valid and
       the retransmission combines an incomplete buffer.
     - serious
     - Readability is decided at the first fill from the last job that
       passed its own first fill, not from the setup-time owner.
     - job_ctrl: harq_classes; rr: prefetch_and_write_back_errors;
       top_harq_errors_four_cb (write-back error in the first, a middle and
       the last CB with a queued retransmission)
   * - 15
     - A context reassigned to another process with equal NDI and geometry
       is taken as a retransmission.
     - serious
     - Descriptor bit NEW_CTX forces new data; software sets it on the first
       job after assigning a context.
     - job_ctrl: harq_classes
   * - 16
     - N_RE smaller than C gives CBs with no LLRs, which never end and stall
       every later job.
     - serious
     - PARAM_ERR when N_RE < C.
     - job_ctrl: parameter_errors; top_e2e_small: parameter_errors_then_good_jobs
   * - 17
     - No defined restart after a descriptor read error, and resuming at the
       next index pairs every later job with the previous packet.
     - serious
     - CTRL.RESUME refetches the failed index; CTRL.SKIP writes it off and
       drops its packet.
     - job_ctrl: descriptor_read_error_resume_and_skip; top_regs;
       top_out_errors_four_cb
   * - 18
     - An output address without alignment lets a 16-beat payload burst
       cross 4 KB.
     - minor
     - OUT_ADDR must be 32-byte aligned (PARAM_ERR otherwise), payload
       bursts split at 4 KB, record addresses forced to 256-byte alignment.
     - out_dma: four_kb_boundaries; checker assertion on AW

2. Four-layer reception
=======================

The four-layer extension was reviewed against the requirements before
design work. Its findings are listed in the next table, numbered on from
the first table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - The largest four-layer TB (273 PRBs, N'_RE = 156, 256-QAM at
       R = 948/1024, TBS 1,277,992) has 152 CBs, above the CB limit of 128,
       so setup rejects it.
     - serious
     - CB_MAX raised to 160, with every structure sized by it grown to
       match. A record of 32 + 160 bytes still fits its 256-byte alignment.
     - top_four_layer_largest (perf): largest_tb_decodes and
       one_cb_above_the_limit_rejected; job_ctrl; model tests
   * - 20
     - At carrier pace the input of four layers above 16-QAM outruns one
       decoder core, so the latency target does not hold for that case.
     - minor
     - None in the design. The target stays measured on two layers in
       16-QAM, and the four-layer 64-QAM figure at rate 1/3 is reported
       beside it.
     - top_four_layer_perf (perf):
       four_layers_64qam_latency_at_carrier_pace; top_latency (perf)
   * - 21
     - A TLAST on the first beat of an RE at or past N_RE was both short
       and long by the two packet rules.
     - serious
     - Only a packet that ends below RE N_RE is short. A first beat at RE
       N_RE or later is dropped with the rest of the packet.
     - fe; top_four_layer: packets_one_beat_short_and_long;
       top_four_layer_multicb: noisy_and_short_multi_cb; model tests
   * - 22
     - A 1.0 descriptor with its reserved bit 23 set reads as three or four
       layers and fails as INPUT_SHORT.
     - minor
     - Compatibility holds only for reserved bits written as zero, which the
       interface specification now requires.
     - interface specification, descriptor section; model test of bit 23
   * - 23
     - The rate-0.9 throughput case (E = 9,392) is no multiple of NL Qm on
       four layers, and three layers carry 12 LLRs per beat on average.
     - minor
     - Throughput on three and four layers is measured at 256-QAM with E of
       9,384 and 9,408.
     - top_four_layer_perf (perf): three_layers_rate_090_target and
       four_layers_rate_090_target

3. RTL reading after release 1.1
================================

The RTL of release 1.1 was read against the interface specification, and
each failing case was confirmed by a top-level test. The findings are listed
in the next table, numbered on from the second table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - A rejected or written-off job has no CBs, so it can retire, and its
       slot be reused, before its packet reaches the layer demapper. The
       demapper marked the next eight tags as it saw them live, but a job
       that took a reused slot while the demapper still waited on an
       earlier tag was never marked. With ten rejected jobs posted at once
       and their packets sent 5,000 cycles later, the demapper waited on
       the ninth forever, TREADY stayed low and the block hung.
     - serious
     - A slot is freed only when its job has retired and the layer
       demapper has finished its packet. Slots held in this way keep the
       jobs ahead of the stream to eight. The record, COMPLETED_COUNT and
       IRQ_STATUS.DONE of such a job are unchanged, and the demapper waits
       on a live tag alone.
     - top_rejected_ahead: ten_rejected_jobs_before_their_packets,
       seven_rejected_jobs_before_their_packets and
       long_rejected_packet_then_nine_rejected; job_ctrl:
       retired_slot_held_until_its_packet_end; fe:
       rejected_job_set_up_long_before_its_packet
   * - 25
     - The row set-up of the rate recovery compared q + E/Qm with Ncb - F in
       15 bits, so a sum of 2^15 or more wrapped and the row started at the
       wrong position. At Zc = 288 on four layers (16-QAM, N_RE = 4,500,
       RV0) rows 2 and 3 started at 3,232 and 2,224 instead of 16,992 and
       15,984, and the soft buffer was corrupted while the TB CRC still
       passed. Any Ncb - F above 16,384 can reach it.
     - serious
     - The sum is formed one bit wider than the circular buffer. The row
       set-up's checker now checks every row start against the previous one.
     - top_rr_row_wrap: row_step_past_two_to_fifteen_rv0 and
       row_step_past_two_to_fifteen_rv3; rr_row_start checker a_row_step
   * - 26
     - LLR_CLIP and MS_OFFSET were specified as copied in the cycle after
       the descriptor's last read beat, but the read data passes the
       response slice first, so a write taken one cycle after that beat
       still reached the job.
     - minor
     - The interface specification names the second edge after the last
       beat at the port. The RTL is unchanged.
     - top_clip_boundary
   * - 27
     - The UCI writer's buffer deadlocks when HARQ-ACK of more than two bits,
       CSI part 1 and CSI part 2 share a symbol. Type B, DMRS on symbol 0
       only, 120 REs per symbol, two layers, 256-QAM, Q'_ACK = 40,
       Q'_CSI1 = 40 and Q'_CSI2 = 120: on symbol 1 the classes arrive in
       turn, each RE half a beat, and after about 64 REs a 32-beat buffer
       holds about 10.7 beats of each class, none with a whole 16-beat burst
       and none ended. No AW can rise, and TREADY stays low for good.
     - serious
     - The buffer holds 64 beats as four 16-beat segments, one filling per
       class and one more that always drains, with a 32-byte word register
       per class so that every burst starts on a beat boundary. A segment
       is queued when it is full, when its class ends or at a 4 KB
       boundary.
     - top_uci_traffic: interleaved_classes_under_backpressure; uci_out:
       interleave_one_one_one and interleave_full_rate; uci_out checker
       a_full_raises_aw; formal: alm_uci_out (a full buffer always holds a
       segment on its way to W, unbounded) and alm_uci_out_progress (input
       progress, bounded at depth 28)
   * - 28
     - Planning one symbol ahead leaves no planning time after a DMRS symbol
       without data. With FH, 30 PRBs, two layers and 256-QAM, all four
       steps divide on symbol 8 (l_ACK and l_CSI of the second hop) right
       after the empty DMRS symbol 7, which stalls the input about 50
       cycles, and symbol 3 about 26 more.
     - minor
     - The RE map plans the next symbol that carries REs while the current
       one streams, with one divider per step, and keeps two plans queued.
       The claim is one beat per cycle wherever the symbol before has at
       least 64 beats, and only the planning share of the input stalls is
       held to zero. A job's first tag, when its packet comes as the job is
       set up, and a UCI writer class that takes the segment still being
       read while that read waits on W behind a HARQ write-back burst are
       accepted waits, reported with their counts.
     - top_uci_input_stall and top_uci_stall_sweep (``make perf``, every
       input stall cycle traced to one cause through the top's stream
       interfaces, no planning share, first-tag and UCI writer waits
       reported, and a job of 2-RE symbols in which planning stalls must be
       found); top_uci_stall_small (no stall at all); uci_map:
       planning_stalls and plan_timing (every record against its planning
       time, symbols of any length)

4. Second decoder core
======================

The plan for a second decoder core behind the shared front end was reviewed
in the same way before its design work, with the budgets recomputed from
the schedule measured on the decoder. Its findings are listed in the next
table, numbered on from the third table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - A skipped token never commits, so the unpacker hangs. A rate-1/3 CB
       of job J decodes on core 0 when J is aborted. The next, skipped CB
       of J goes to core 1, which sends a done only, while the order FIFO
       already names core 1. The unpacker waits for a committed entry that
       never comes, and J's record is never written.
     - serious
     - A skipped done takes an entry of its core's queue with its status
       only, and the unpacker gives that status without a bit-buffer read.
     - top_dec2_two_cb: skipped_cb_beside_older_cb_of_its_job;
       top_dec2_abort: abort_with_both_cores_busy; crc_deseg (skipped
       tokens on two cores in random finishing orders); formal:
       alm_dec_order (skipped tokens included, unbounded); checker
       alm_dec_order_sva a_take_order
   * - 30
     - Two bit-buffer entries per core cannot hold two committed CBs and the
       next readout. The last CB of a rate-1/3 TB decodes on core 0 while
       core 1 commits two early-terminating rate-0.9 CBs, takes a third and
       reads it out with no free entry, which overwrites an entry not yet
       unpacked.
     - serious
     - A core's readout waits on ``col_ready`` while both its entries are
       full. A core then holds at most three tokens, so the order FIFO of
       eight never stalls the dispatch.
     - top_dec2_order: both_entries_full_behind_long_cb; top_dec2_abort:
       abort_with_queue_entries_full; crc_deseg checker a_write_free;
       formal: alm_dec_order a_no_overwrite and a_order_room; checker
       alm_dec_order_sva a_tokens_held and a_oldest_room
   * - 31
     - The two-core rate-1/3 figures rested on a time per CB that the
       budget sections contradicted (3,750 against 4,700 and 4,790 cycles).
       At 4,790 cycles two cores give about 1.13 Gb/s, below the 1.2 Gb/s
       target, and the four-layer 256-QAM input at carrier pace would stall.
     - serious
     - The times per CB come from the schedule measured on the decoder
       (446 cycles per iteration at 46 rows, 119 at five), about 3,700 and
       1,070 cycles, in every budget.
     - top_throughput and top_four_layer_carrier (``make perf``, both
       builds); ldpc: the schedule's cycles per iteration against the
       generated tables
   * - 32
     - A proof with an order FIFO of four checks a stall-on-full path that
       the shipped depth of eight never takes, because two cores hold at
       most six tokens.
     - minor
     - The proof runs at the design's own depths: two cores, the order FIFO
       of eight and two entries per core.
     - formal: alm_dec_order (unbounded) and alm_dec_order_cover (six
       tokens in flight reached)
   * - 33
     - Three layers cannot reach 4.0 Gb/s. At 12 LLRs per beat a rate-0.9
       CB takes 782 beats, a cap of about 3.45 Gb/s.
     - minor
     - The two-core target of 4.0 Gb/s applies to two and four layers, and
       three layers are reported beside it.
     - top_four_layer_perf (``make perf``)

5. Compressed soft-buffer storage
=================================

The plan for 6- and 4-bit soft-buffer storage was reviewed in the same way
before its design work. The review checked the quantizer for every 8-bit
value at both formats and all four shifts, the accumulator bound, the
strides at several Zc, beat counts and strobes for odd line counts, a 6-bit
line across a burst boundary, hw_old below hw_new, G = 1, format and shift
changes, NDI toggles, NEW_CTX, reset, abort and prefetch errors, and found
them consistent. Its findings are listed in the next table, numbered on from
the fourth table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 34
     - The retransmission throughput target cannot hold at rate 0.9 in any
       format. On graph 1 at Zc = 384 with E = 9,392, RV 0 reaches column
       26 and RV 2 starts at k0 = 12,672 and reaches column 59, so the
       decoder schedules 38 rows instead of 5, about 3,180 cycles per CB
       per core, which is 0.85 Gb/s on one core and 1.7 Gb/s on two.
     - serious
     - The throughput targets hold for first transmissions in every format
       and for RV 2 retransmissions at rate 1/3, where RV 0 already covers
       every column. At rate 0.9 the 6- and 4-bit retransmission figures
       must equal the 8-bit figure of the same RV sequence within 2 %, and
       the figure is reported.
     - top_sb_throughput and top_sb_throughput_one_third (``make perf``):
       first transmissions, RV 2 retransmissions and beats per CB in each
       format
   * - 35
     - A half-written 6-bit line could be read. With a context in 6 bits,
       job A (RV 2) and then job B (RV 3) are set up, and A's write-back
       fails on its second burst. A took ownership at setup, so the owner
       rule keeps the context valid, and B would combine lines of an older
       TB and a spliced code.
     - serious
     - The block architecture cites the readable rule of the interface
       specification (section 6.3), under which the last job past its first
       fill must have written back completely, so B is new data with
       HARQ_LOST and issues no prefetch.
     - top_sb_errors: queued_retransmission_after_failed_second_burst and
       write_back_error_on_a_cut_line; rr_stop; model:
       test_write_error_then_retransmission_is_lost
   * - 36
     - The memory saving was given as three quarters and one half, but
       CB_STRIDE rounds up to 512 bytes, so at G = 1 the 6- and 4-bit
       strides of graph 1 are 2,048 and 1,536 bytes against 2,560.
     - minor
     - The traffic ratios and the memory per CB are given separately, the
       memory through the stride rule and a table of strides (interface
       specification, section 6.5).
     - model: test_strides; job_ctrl: cb_stride_every_group_count_and_format
