.. ============================================================================
.. test_plan.rst : verification plan, tests and cover points
.. ============================================================================

==================
Verification plan
==================

1. Approach
===========

One transaction-level NumPy model (``dv/model/alm_model``) is written from
the interface specification and is bit-exact to the block at the level of
LLRs, soft buffers, hard decisions, iteration counts, payload bytes and
records. Test vectors come from py3gpp's encoder, rate matcher, layer mapper
and modulator, and py3gpp's rate recovery and decoder check the model where
they apply. py3gpp has no limited-buffer input, so limited-buffer cases are
checked against the model's own implementation only.

The cocotb testbenches use cocotbext-axi for the AXI4-Lite, AXI4 memory and
AXI4-Stream interfaces, run on fixed seeds with random backpressure, and end
on a cycle watchdog. Assertions in the bound checkers are enabled in every
run. Most tests run at small lifting sizes, several in a reduced build with
P = 64.

2. Tests
========

The testbenches are listed in the next table. ``make test`` runs them all and
``make test T=<name>`` runs one.

==========================  =========================================================
Test                        Scope
==========================  =========================================================
fifo, skid,                 common blocks
seq_div, ram
job_ctrl                    registers, ring fetch, derived parameters on one to four
                            layers, parameter errors, the 160-CB limit, HARQ
                            classification, retirement, slots held after retirement
                            until the packet end, descriptor read errors with
                            RESUME and SKIP, every parameter read port on its own
                            slot index against the model, and across a slot that is
                            freed and set up again, four-beat reads of 128-byte
                            descriptors, the UCI section's derived values and
                            parameter errors, both UCI store ports against the
                            model
descrambler                 descrambler alone, jump-ahead across the offset range,
                            one tag per beat with tags early and late, placeholders
                            of kinds 1 and 2 at every Qm and layer count against a
                            testbench computation
uci_demux                   UCI demultiplexer alone: class routing, punctured UL-SCH
                            and CSI part 2 beats, independent backpressure on both
                            outputs, one beat per cycle, punctured CSI part 2
                            beats included
fe                          layer demapper to CB splitter with the UCI RE map and
                            demultiplexer: every modulation on one to four layers,
                            zero scale, clip levels, short and long packets
                            (2 N_RE - 1 and 2 N_RE + 1 beats on three and four
                            layers), mixed layer counts, backpressure, packet ends
                            reported once and in order, UCI sections with and
                            without FH whose UL-SCH and UCI streams are compared
                            with the model, a short UCI packet
uci_map                     UCI RE map alone against the model's tags: random UCI
                            sections with and without FH on 1 to 14 symbols, DMRS
                            of type A and B with and without data, every ACK mode,
                            counts that fill a hop, jobs without UCI and rejected
                            jobs back to back under backpressure, reset in mid-job,
                            and with every tag taken at once, the first tag of every
                            record against its planning time (Architecture, section
                            4.3) on random symbols of 1 to 72 beats, back to back
                            and with each job set up after the one before
rr                          rate recovery, CB buffers and HARQ manager against the
                            model's circular buffer and soft-buffer memory, in
                            every stored format and shift, with seeded memory whose
                            bytes past each CB's last line must keep their content,
                            stale bytes past line K_old - 1, a 6-bit write-back
                            error on the burst that splits line 21 and a one-beat
                            prefetch error in mid-CB
rr_stop                     the rr bench with a compressed CB whose write-back is
                            stopped by an error response while its lines are still
                            being read, while a later burst waits behind a full
                            write-sharing queue, and while the response waits
                            behind the end marker of the job before, with no burst
                            of the CB granted from the cycle the response is shown,
                            and CB 1's waiting request resumed after CB 0's error
sb_codec                    soft-buffer packer and unpacker alone and back to back
                            against a reference written from the packing and
                            read-back rules: every value at both formats and all
                            shifts, line counts 1 to 9, 17, 33, 792 and random,
                            formats mixed back to back, random R gaps, full-rate
                            8-bit timing and the R rate at 6 and 4 bits
tp_engine                   deprecoder engine on banks modelled in the testbench,
                            against the stage arithmetic of the specification
                            written in the test: every size on random 16-bit
                            symbols (eight up to 120 points, three above), an
                            impulse at every position up to 36 points, full-scale
                            and limit-constant symbols with done_sat and a quiet
                            symbol after them, a start in the cycle after done,
                            reset in mid-transform with a start in the first cycle
                            after it, and every size's cycles from start to done
                            against 3.5 M_sc - 4 and 12 per stage
ldpc                        decoder against the bit-exact model, cycles per iteration
dec_dispatch                decoder dispatch against a model of its rules: hand-off
                            to the lowest-numbered idle core, one copy at a time,
                            the owner's reads, responses and release, order FIFO
                            entries, with random decoding times, skipped tokens,
                            a slow unpacker, full core queues and reset in traffic
                            (seeds 1 to 3)
crc_deseg                   CB CRC at every lifting size, TB CRC, payload packing,
                            and two cores' readouts in random finishing orders
                            against the model's dispatch order: decoding times of
                            0 to 1,500 cycles, skipped tokens and jobs aborted part
                            way, discarded readouts, order entries up to 40 cycles
                            late, full queues, payload stalls of up to 1,500
                            cycles, reset in traffic (seeds 1 to 3)
crc_deseg_one_core          the crc_deseg bench on the one-core build (seeds 1
                            and 2)
out_dma                     payload bursts, strobes, 4 KB splits, records of up to
                            160 CBs, errors, records and retirements held for late
                            UCI reports, UCI_WR_ERR from the report
uci_out                     UCI buffer layout of every class against the
                            specification's rule, HARQ-ACK, CSI part 1 and CSI
                            part 2 in turn at one beat per cycle, punctured CSI
                            part 2 beats taken in one cycle at full rate with
                            their HARQ-ACK LLRs and CSI part 2 zeros, class ends on
                            partial beats, 4 KB crossings, a write error in each
                            class, abort in mid-job, jobs without UCI and rejected
                            jobs reported in order, AW, W and B backpressure, an
                            error and an abort while a later request waits behind
                            a full write-sharing queue, and aborts while a waiting
                            request's first line is already on W
top_regs                    register access through the top, first cycle after reset
gate_sb                     one TB sent at RV 0 and RV 2 in 6-bit storage with shift
                            1, payload, record, soft-buffer bytes and strobes
                            against the model, sized for the synthesized netlist,
                            which ``make pnr`` runs it on (section 4.1 of the
                            README); it also runs on the RTL in ``make test``
top_e2e_small               top level at P = 64: noiseless TBs of both graphs at
                            every modulation, RV and layer count, noisy TBs, jobs
                            in flight with AXI and stream backpressure, short and
                            long packets, parameter errors, zero scale, register
                            writes in flight, reset in mid-traffic
top_e2e_large               top level at P = 384 under ``make perf``: TBs of two and
                            three CBs with two E sizes, noisy multi-CB TBs,
                            segmentation rejections
top_e2e_random              top level at P = 64, and at 96 under ``make perf``
                            (``top_e2e_random_p96``):
                            random TB shapes, one to four layers, noise, decoder
                            settings, ring sizes, memory latency and backpressure,
                            on fixed seeds, with slow jobs (low rate, every
                            iteration run) and quick ones (high rate, noiseless,
                            early termination) mixed in, so that CBs end on the
                            two cores out of token order
top_four_layer              top level at P = 64 on three and four layers: noiseless
                            TBs at every modulation and RV, noisy TBs, all four RVs
                            combined with the layer count and the modulation
                            changing between transmissions, one layer at zero
                            scale, packets of 2 N_RE - 1, 2 N_RE - 2, 2 N_RE + 1
                            and 2 N_RE + 3 beats, jobs of one to four layers back
                            to back under AXI and stream backpressure, parameter
                            errors whose two-beat REs are dropped
top_four_layer_multicb      top level at P = 288: TBs of two and three CBs with two
                            E sizes on three and four layers, noisy, one beat short,
                            and retransmitted on four, three and two layers with
                            each write-back compared with the model
top_four_layer_largest      top level at P = 384 (perf suite): the four-layer TB of
                            152 CBs (TBS 1,277,992) decoded with its TB CRC passing,
                            and a TB of 161 CBs rejected
top_cb_max                  top level at P = 384 (perf suite): a four-layer TB of
                            exactly 160 CBs (TBS 1,347,816, K' = Kcb) with two E
                            sizes, decoded with its TB CRC passing
top_four_layer_perf         top level at P = 384 (perf suite): payload rate on three
                            and four layers at rate 0.9 against the targets of the
                            build's decoder cores, and the four-layer latency of
                            four CBs at carrier pace
top_four_layer_carrier      top level at P = 384 (perf suite): input stall cycles
                            and latency of a four-layer TB of 16 CBs at rate 1/3
                            in 64-QAM and in 256-QAM at carrier pace, against the
                            two-core targets
top_rejected_ahead          top level at P = 64: seven and ten rejected jobs whose
                            packets come 5,000 cycles after the descriptors, and a
                            rejected packet of 8,000 REs before nine more rejected
                            jobs, each followed by a good job
top_rr_row_wrap             top level at P = 288: graph 1 at Zc = 288 with interleaver
                            row starts whose step q + E/Qm stays below 2^15, and
                            reaches it at RV0 and RV3 on four layers
top_max_repetition          top level at P = 64: E1 of 14 to 15 times Ncb - F, every
                            LLR at the clip level, retransmissions onto the stored
                            buffer, so each position reaches the accumulator's top
top_full_size_buffers       top level at P = 384 (perf): graph 1 at Zc = 384 with
                            E1 = 380,160 at RV0 and RV3, and graph 2 at Zc = 384 with
                            K' = 2 Zc at RV1 and RV3
top_abort_same_index        top level at P = 64: ABORT of an index held by two jobs
                            in slots at once with a four-entry ring
top_w1c_race                top level at P = 64: a write of 1 to IRQ_STATUS taken in
                            the cycle DONE is set, and one cycle later
top_et_bad_crc              top level at P = 64: codewords that meet every parity
                            check but fail their CRC run to ITER_MAX with early
                            termination on, between jobs that stop early
top_clip_boundary           top level at P = 64: LLR_CLIP written from three cycles
                            before to three cycles after the descriptor's last read
                            beat, each job compared with the model at both clip
                            values
top_abort                   top level at P = 64: ABORT of one index and of all jobs
                            at random cycles, at the end of a packet and after a
                            payload burst, and while the ring is halted, under AXI
                            and stream backpressure, with records, payloads and
                            every soft-buffer region checked against the model,
                            queued and later retransmissions on the aborted
                            contexts (combined exactly when the job wrote its
                            buffer back in full), later jobs bit-exact, and ABORT
                            of retired and unfetched indices
top_axi_errors              top level at P = 64: SLVERR and DECERR on descriptor
                            reads (RESUME and SKIP), HARQ prefetch reads, write-back,
                            payload and record writes, alone and together, beside
                            traffic on other contexts, with records, STATUS, the
                            interrupt, queued retransmissions and every soft-buffer
                            region checked against the model
top_axi_resp                top level at P = 64: OKAY, EXOKAY, SLVERR and DECERR on
                            descriptor reads, HARQ prefetch reads, write-back,
                            payload and record writes, on one beat, one burst or
                            every burst, and read bursts that mix EXOKAY with an
                            error on one beat, with records, STATUS, the
                            interrupt, RING_HEAD, descriptor refetches and every
                            soft-buffer region checked against the model
top_recovery_multi_cb       under ``make perf``, top level at P = 288 with TBs of
                            three CBs: ABORT
                            while the CBs are streaming, combining, being written
                            back and being written out, with the per-CB record
                            status, whole-CB write-back and the context's
                            readable state checked, SLVERR on the second
                            write-back burst of the middle CB with the last CB
                            still written back and a queued retransmission
                            becoming HARQ_LOST, DECERR on one CB's prefetch, and
                            DECERR on a payload of several bursts
top_abort_four_cb           top level at P = 320 with TBs of four and five CBs on
                            both graphs: ABORT of one index or of every slot at a
                            random cycle after the victim's first input beat, on
                            first transmissions and retransmissions, with the
                            per-CB record status, each CB prefetched and written
                            back in full or not at all as a leading run, every
                            soft-buffer region and the context's readable state
                            checked, then a retransmission on every aborted
                            context and a fresh four-CB job
top_harq_errors_four_cb     top level at P = 320 with TBs of four and five CBs:
                            SLVERR and DECERR on a HARQ prefetch and on a
                            write-back burst in the first, a middle and the last
                            CB, on both graphs, with the other CBs read and
                            written in full, the failing CB's later bursts held
                            back past the stop bound after the error response,
                            queued
                            retransmissions becoming HARQ_LOST, later
                            retransmissions combining, and every soft-buffer
                            region checked against the model
top_out_errors_four_cb      top level at P = 320 with TBs of four CBs: SLVERR and
                            DECERR on a payload line of the first, a middle and
                            the last CB, a record error on a two-beat record, and
                            descriptor read errors with RESUME and SKIP while
                            four-CB jobs of both graphs run, with the
                            retransmissions after them combining
top_harq_combine            top level at P = 64: TBs that fail their TB CRC at RV0
                            and pass after combining, on both graphs at a low and a
                            high rate, with a modulation change and a limited buffer
                            that the retransmissions wrap, each job's soft-buffer
                            write-back compared with the model
top_sb_formats              top level at P = 64: noiseless first transmissions in
                            every stored format and shift on both graphs at G = 1
                            with odd line counts and at G = 2, one iteration with the
                            TB CRC passing, once as is and once with stalls and a
                            clip level of 50, every context compared byte for byte
                            with the model after each round, bytes past the last
                            line included, and the beats and last strobes checked
                            against the layout rule
top_sb_formats_p384         the same at P = 384: Zc = 384 on graph 1 and a two-CB
                            TB on graph 2 in every format
top_sb_harq                 top level at P = 64: RV 0, 2, 3, 1 in every format and
                            shift, TBs that fail at RV 0 and pass after RV 2 in each
                            format, hw_old below hw_new with nonzero bytes past
                            line K_old - 1 and codes of an older TB there, format
                            and shift changes (HARQ_LOST and no prefetch, an 8-bit
                            shift change still combined), SB_FMT = 3 rejected
top_sb_errors               top level at P = 64 in 6 bits: two queued
                            retransmissions on one context, the first failing its
                            write-back on the second burst (the second becomes
                            HARQ_LOST with no prefetch), a write-back error on the
                            burst that cuts a line, a prefetch error inside a CB,
                            and abort during a compressed write-back, with the
                            half-written line and every region against the model
top_sb_errors_multi_cb      top level at P = 320 with four-CB jobs in compressed
                            formats: a prefetch error inside one CB and abort
                            during write-back
top_sb_reset                reset during a 6-bit and a 4-bit write-back, an access
                            in the first cycle after reset, and a compressed job
                            that then decodes bit-exact
top_sb_axi_errors           every top_axi_errors case with each job in a 6- or
                            4-bit format drawn by seed
top_harq_random             top level at P = 64: random HARQ traffic on 18 contexts
                            in every stored format and shift, with about one job in
                            eight changing its context's format or shift, seeded
                            soft-buffer memory compared whole,
                            on one to four layers, with the layer count changing
                            between transmissions, random RV orders, NDI toggles,
                            NEW_CTX reuse, limited buffer on and off, eight jobs in
                            flight and random memory latency and backpressure, each
                            job's soft-buffer write-back compared with the model,
                            with a quarter of the jobs running every iteration and
                            a quarter stopping early, so that CBs end on the two
                            cores out of token order
top_harq_multi_cb           top level at P = 320 under ``make perf``: TBs of four and
                            five CBs on both
                            graphs that fail their TB CRC at RV0 and pass after
                            combining, over all four RVs with a modulation change
                            and a limited buffer that the retransmissions wrap,
                            interleaved with eight jobs in flight, each job's
                            write-back checked in CB and address order against
                            the model's buffer after that job
top_recovery_four_cb_long   top level at P = 320 (perf suite, seeds 2 and 3):
                            twelve random abort trials on four- and five-CB jobs,
                            and every error class of ``top_harq_errors_four_cb``
                            and ``top_out_errors_four_cb`` at the first, a middle
                            and the last CB on each graph
top_lifting_sweep           top level at P = 384 (perf suite): noiseless TBs at all
                            51 lifting sizes on both graphs, decoded in one
                            iteration, and with early termination in one or two
top_scr_offset              top level at P = 64: SCR_OFFSET from 0 to 2^24 - 1 on
                            noiseless and noisy TBs and on retransmissions
top_throughput              top level at P = 384 (perf suite): decoded payload rate
                            at rate 0.90 and 1/3 on two layers against the targets
                            of the build's decoder cores
top_latency                 top level at P = 384 (perf suite): last input beat to
                            last record, at carrier pace against the target and at
                            full rate
<name>_one_core             the folders top_throughput, top_latency,
                            top_four_layer_perf and top_four_layer_carrier in the
                            one-core build (``ALM_DEC_CORES=1``), each running the
                            test module of the folder it is named after, held to
                            the one-core targets (perf suite)
top_dec2_order              top level at P = 64: a noisy CB with early termination
                            ahead of noiseless CBs, the last CB of a rate-1/3 TB
                            with early termination ahead of six rate-0.9 TBs, so
                            that the other core fills both queue entries and its
                            readout waits (review finding 22), and 24 pairs of CBs
                            with the first one's rows growing, until both cores
                            read out in one cycle, every job bit-exact to the model
top_dec2_abort              top level at P = 64: ABORT of the job behind a long CB,
                            of the long CB's own job while the next decodes on the
                            other core, of a job whose skipped token goes to the
                            idle core while the other decodes an older job's CB,
                            and of all jobs, and ABORT of one index and of all
                            while one core's queue entries are full and its
                            readout waits, judged by the rules of top_abort,
                            with later jobs exact
top_dec2_two_cb             top level at P = 288 with two-CB jobs at Zc = 208: ABORT
                            of a job after its first CB has gone to a core and
                            before its second has (review finding 21), alone and
                            with ALL, judged by the rules of top_abort, with later
                            jobs exact, and jobs whose first CB takes more
                            iterations than the second, so the second ends first
top_dec2_errors             top level at P = 64: SLVERR and DECERR on a HARQ
                            prefetch, on a write-back burst and on a payload burst
                            while two long CBs occupy both cores, with records,
                            queued retransmissions and every soft-buffer region
                            checked against the model
top_dec2_reset              top level at P = 64: reset while one core holds a long
                            CB and the other's readout waits on full queue entries,
                            a read of ID or LLR_CLIP offered in the first cycle
                            after reset, then jobs that decode as new data
top_reset_power_up          top level at P = 64: rst_n low at the first rising edge
                            only, from the random power-up state, an ID read in
                            the first cycle after it, then jobs of one to three
                            layers checked in full
top_reset_short             top level at P = 64: resets of one, two and three
                            cycles while a packet streams, CBs decode and a
                            payload is written, a register read in the first cycle
                            after each, then jobs checked in full, with no write of
                            a discarded job after the reset
top_reset_running           top level at P = 64: resets of four to eight cycles
                            while idle 20 to 100 cycles after an earlier reset, in
                            traffic posted just after one, and on the input,
                            transform or output of a TP job and a job with UCI,
                            each followed by jobs checked in full with their UCI
                            regions
top_packet_tag_wrap         top level at P = 64: a short three-layer packet as job 0
                            and a short 8-PRB TP packet as job 16, which share a
                            tag, with exact packets between, and the same with two
                            long packets, every record's input flags against the
                            model
top_one_core_e2e,           the one-core build (``ALM_DEC_CORES=1``) at P = 64,
top_one_core_harq,          running the tests of top_e2e_small, top_harq_combine,
top_one_core_abort,         top_abort, top_four_layer, top_regs and top_dec2_order,
top_one_core_four_layer,    with CONFIG.DEC_CORES read as 1
top_one_core_regs,
top_one_core_order
top_uci_noiseless           top level at P = 64, three seeds: noiseless TBs with UCI
                            at every modulation on one to four layers, HARQ-ACK of
                            more than two bits with CSI1 and CSI2, one- and two-bit
                            HARQ-ACK on reserved REs with Q'_ACK below Q'_RVD and
                            with Q'_ACK = 0, FH on and off, DMRS symbols with and
                            without data, type A with data ahead of the first DMRS,
                            type B with DMRS on symbol 0, one-PRB allocations, UCI
                            buffers ending next to 4 KB
top_uci_params              top level at P = 64: each step of the UCI mapping
                            exactly filling its hop, with and without FH, then one
                            RE more, every other UCI rejection, and UCI fields that
                            a job ignores, each job's record checked, and the
                            testbench's UCI mapping against the model's on random
                            sections
top_uci_traffic             top level at P = 64: jobs with and without UCI
                            alternating back to back, HARQ-ACK, CSI1 and CSI2 in
                            turn on one symbol (two layers, 256-QAM) under AW, W and
                            B stalls, packets ending inside a UCI symbol and inside
                            a four-layer RE, long packets, reset while UCI bursts
                            are written
top_uci_recovery            top level at P = 64: ABORT while a job writes its UCI
                            bursts, against the stop bound, and SLVERR and DECERR
                            on a burst of the HARQ-ACK, CSI1 and CSI2 region in
                            turn, with the other jobs, the TB and the soft buffers
                            exact
top_stop_slow_w             top level at P = 64 with WREADY high in 15 to 40 % of
                            cycles: SLVERR and DECERR on 20 to 40 % of the UCI
                            responses and 5 to 15 % of the write-back responses,
                            and ABORT of a UCI job while four bursts wait for W,
                            each later burst of the job's UCI or of the failing CB
                            judged at the port against the stop bound and the
                            growth the port shows, every job against the model
top_stop_slow_w_one_core    the same in the one-core build
top_uci_harq                top level at P = 64: TBs whose UCI, and so E, changes
                            between transmissions, with and without UCI, FH and a
                            change of layers and modulation, failing at RV0 and
                            passing after combining, each write-back compared with
                            the model
top_uci_random              top level at P = 64, two seeds: random UCI sections,
                            allocations and UCI kinds among random plain jobs, with
                            random registers, memory latency and backpressure
top_uci_corners             top level at P = 64: UCI sections at their corners among
                            rejected jobs and a HARQ pair over more than two rounds
                            of the job slots, every other job with its reserved
                            descriptor bits set, then short packets and LLR_CLIP = 0;
                            write responses of IDs 2 to 4 out of AW order with stalls
                            of hundreds of cycles; B held until 16 UCI bursts wait,
                            then W held inside a burst; twenty small UCI jobs back to
                            back with fifteen in flight; ABORT of the job after a UCI
                            job, and ABORT with ALL; errors on a job's last UCI
                            burst, its slot then reused; EXOKAY on UCI writes and an
                            error early in a 9,600-byte class; a descriptor written
                            off between UCI jobs; reset inside a UCI burst
top_uci_soak                top level at P = 64 (perf suite), ten seeds: 60 jobs per
                            seed of random and corner UCI sections and plain jobs,
                            with registers, ring depth, latency, backpressure and
                            response order drawn per seed or per batch
top_uci_waits               top level at P = 64: the first beat of UCI packets
                            behind set-up jobs, one cycle after the TLAST before
                            and at once into an idle input, and each record's AW
                            within six cycles of its job's last UCI write response,
                            with the UCI responses held 3,000 cycles
top_uci_throughput          top level at P = 384 (perf suite): the rate-0.9
                            payload rate with two-bit HARQ-ACK on reserved REs and
                            CSI1 and CSI2 of 5 % of the REs each, with and without
                            FH, reported beside the target
top_uci_input_stall         top level at P = 384 (perf suite): input stall cycles
                            by cause of a job whose four UCI steps all divide on
                            the symbol after an empty DMRS symbol, sent as the job
                            is set up, and of the same TB without UCI, with no
                            planning share; a job of 2-RE symbols outside the
                            claim, whose planning stalls the tracing must find
top_uci_stall_sweep         top level at P = 384 (perf suite): input stall cycles
                            by cause inside every packet, with no planning share
                            in a UCI packet and no stall in a packet without UCI,
                            on noiseless UCI jobs with and without FH, one to four
                            layers, QPSK to 256-QAM, HARQ-ACK of at most two bits
                            puncturing UL-SCH and CSI2 and of more than two bits,
                            CB starts inside UCI symbols, one to four CBs, jobs
                            back to back with and without UCI, each TB again
                            without UCI, and the job of top_uci_input_stall set
                            up ahead
top_uci_stall_small         top level at P = 288: input stall cycles of one UCI job
                            of two CBs at Zc = 208 with punctured CSI2 REs, whose
                            CB 1 starts in the symbol after an empty DMRS symbol,
                            which must be zero
tp_deprecode                transform deprecoder bench: all 53 sizes bit-exact to
                            the model on a random symbol and a py3gpp symbol of
                            each modulation in turn, the first-sample spacing of
                            back-to-back symbols against 3.5 M_sc, input at one RE
                            per 3.5 cycles never held, TP_SAT exactly where the
                            model saturates and never from a padded symbol, mixed
                            sizes back to back across jobs, input gaps and output
                            backpressure, the one-register bypass in both orders,
                            packets ending inside a symbol, scale and gain from
                            the last RE only, reset in mid-transform with a beat
                            offered in the first cycle after it, symbols of 12 to
                            36 REs whose buffer hand-overs meet in one cycle with
                            pads, saturation and output stalls, and reset at
                            random cycles of that traffic
tp_deprecode_unknown_start  transform deprecoder bench started from unknown values
                            in four states (START = unknown): the first symbol
                            after reset at 1, 27 and 270 PRBs, mixed and dense
                            streams and reset at random cycles, with the bank
                            checkers' known-address checks live
tp_deprecode_latency        transform deprecoder bench: one symbol of each of the
                            53 sizes into an idle unit, last RE in to first sample
                            out against 3.5 M_sc
tp_deprecode_sweep          transform deprecoder bench (perf suite): all 53 sizes
                            with a py3gpp symbol of every modulation, and with
                            input gaps and output backpressure
top_tp_noiseless            top level at P = 64: noiseless TP jobs at pi/2-BPSK and
                            every QAM order on both graphs, at sizes that take
                            radices 4, 3, 2 and 5, decoded with ITER_MAX = 1
top_tp_noiseless_large      top level at P = 64 (perf suite): the same at 270 PRBs
top_tp_pi2_parity           top level at P = 64: noiseless pi/2-BPSK from even and
                            odd SCR_OFFSET up to 2^24 - 1 (review finding 30)
top_tp_noisy                top level at P = 64, two seeds: noisy TP jobs near
                            each modulation's threshold, random sizes, graphs and
                            offsets, under memory backpressure, and gains that
                            saturate the output, with TP_SAT in the record, beside
                            a full-scale symbol that the packet cuts short
top_tp_params               top level at P = 64: every TP rejection of sections
                            4.2 and 4.3 (TP_MRB 0, 7, 11, 14, 271, 288, 300, 511,
                            NL above 1, MOD = 0 without TP_EN, N_RE not whole
                            symbols, the UCI symbol counts of review finding 31)
                            beside valid neighbours
top_tp_mixed                top level at P = 64: TP jobs and one- to four-layer
                            jobs back to back in both orders under backpressure,
                            TP packets ending inside a symbol, on a symbol boundary
                            and past N_RE, ABORT while a TP packet streams, reset
                            while a 270-PRB symbol is transformed with an ID read
                            in the first cycle after it
top_tp_harq                 top level at P = 64: retransmissions from 16-QAM to
                            pi/2-BPSK and between TP and plain jobs, one in 4-bit
                            soft buffers, combined without HARQ_LOST
top_tp_uci                  top level at P = 64: UCI on TP jobs at pi/2-BPSK with
                            one- and two-bit HARQ-ACK on reserved REs, and at
                            16-QAM with FH, noiseless, noisy and with packets
                            ending inside a symbol
top_tp_mmse                 top level at P = 64: 16-QAM and 256-QAM through a
                            selective channel and MMSE equalization with the gain
                            away from 1.0, and the same transmissions with the gain
                            held at 1.0, which the model fails (review finding 29)
top_tp_carrier              top level at P = 384 (perf suite): input stall cycles of
                            270-PRB TP jobs at the carrier pace, 256-QAM near rate
                            0.9 and pi/2-BPSK near rate 1/3, which must be zero
top_tp_latency              top level at P = 384 (perf suite): last input beat to
                            last record of the latency TB on one layer, with TP at
                            50 PRBs against the target, and at 270 PRBs against the
                            same TB without TP plus T(M_sc) + M_sc + 100 cycles
top_tp_throughput           top level at P = 384 (perf suite): payload rate of four
                            270-PRB TP TBs at 256-QAM near rate 0.9 at full input
                            rate, reported
top_tp_boundary             top level at P = 384 (perf suite): the input wait from a
                            270-PRB TP job to a two-layer job, at the carrier pace
                            and at full rate, reported (review finding 33)
==========================  =========================================================

The deprecoder bench takes every expected sample from the model's fixed-point
inverse transform (interface specification, section 6.10), symbol by symbol,
and checks the scale, pad and last fields and the TP_SAT pulse from the rules
of that section. A wrapper in the test folder stands in for job control, and
every case runs with the unit's bound checkers. The transform-precoded top
tests build their packets with py3gpp's modulator and transform precoding
through the model's channel, and every record, payload and soft buffer is
compared with the model.

The UCI tests build their packets with the testbench's own UCI mapping
(``dv/tb/uci.py``), written from the four steps of the interface
specification (section 6.8) apart from the model's set form, and
``top_uci_params`` checks the two against each other on random sections.
Every UCI region is compared with the model byte for byte, and the bytes
around and between the regions must keep their guard value. For a noiseless
job each UCI LLR must also have the sign of the coded bit that was sent, be
zero at an x placeholder and at a punctured RE, and have the sign of the bit
before it at a y placeholder. Every UCI burst is checked for its length, its
start on a beat, its strobes and its place in its class's region, its W beats
for WVALID held to WLAST, and each record for its place after the job's last
UCI write response.

The input-stall tests count the cycles with TVALID high and TREADY low from a
packet's first beat to its TLAST, with the input offered at one beat per
cycle and the next packet queued behind the last beat of the one before. The
cycles before a packet's first beat are logged but not judged, because TREADY
is low for at least one cycle after each TLAST. ``top_uci_stall_sweep`` and
``top_uci_stall_small`` send their packets 300 cycles after the last of their
descriptors has been fetched. A packet that arrives as its job is set up
waits inside its first symbol for the job's first tag (Architecture, section
4.4), and that symbol has no symbol before it, so the claim does not cover
it. ``top_uci_input_stall`` sends its packet at once and counts that wait.
Each case must lie inside the claim of one beat per cycle (Architecture,
section 4.3), which the test checks before it runs: every symbol that
streams while the next symbol with REs is planned has at least 64 beats, the
last symbol of a packet included when another packet follows, and Zc is at
least 4 Qm NL, twice the size below which the rate recovery is known to
slow. Each stall is logged with its symbol, the class of the beat that waits,
its distance from the start of its CB and its cause.

``top_uci_input_stall`` and ``top_uci_stall_sweep`` charge every stall cycle
to exactly one cause, traced through the stream interfaces of ``alm_top``
alone. A stall is traced down the front end through blocked handshakes
(valid high and ready low), and at each step the latest block within 16
cycles at or before the cycle reached is taken, which covers the registered
readies and buffers between two boundaries. The steps are given in the next
table.

====  =============================  ==========================================
Step  Boundary taken                 Result
====  =============================  ==========================================
1     ``sym`` blocked                step 2, or other
2     ``llr_demapped`` blocked       step 3, or other
3     the descrambler's wait:        a missing tag is a first tag when the
      ``llr_demapped`` offered with  waiting beat is its job's first at
      no tag, or ``llr_tagged``      ``llr_demapped``, and planning otherwise.
      blocked                        A blocked ``llr_tagged`` goes to step 4.
                                     Neither gives other.
4     ``uci_llr`` blocked (the       UCI writer or UL-SCH path, for the
      beat's tag sends it to the     outputs that the tag of the beat on
      UCI writer) or                 ``llr_tagged`` needs, or other
      ``llr_descrambled`` blocked
      (it goes to the CB splitter)
====  =============================  ==========================================

At step 3 a missing tag wins a tie, because it holds the beat whatever the
output does, and at step 4 the UCI writer wins a tie. The UL-SCH path covers
the CB splitter, the rate recovery and everything behind them. Each test
prints a table of the cycles of every cause per packet with their totals,
and fails when a stall cycle of any packet is charged to other, or one of a
packet within the claim to planning. The first-tag and UCI-writer waits are
accepted (Architecture, section 4.3) and are reported with their counts. The
tracing cannot tell the accepted UCI writer wait from another wait of that
unit, so each UCI writer stall is also logged with the ID of the burst at
the head of the W channel when ``uci_llr`` was blocked, which is 2 for a
HARQ write-back burst. A packet without UCI in the sweep must take no stall
at all. So that the tracing is seen to find planning,
``top_uci_input_stall`` also sends a job of twelve 2-RE symbols carrying CSI
part 1, well below 64 beats a symbol, and fails unless planning stalls are
counted in it.

The segmentation rule gives C from Kcb alone, so no TB has two CBs below
Zc = 208 and every TB at P = 64 or 96 has one CB. Four CBs need
K' above 2,886 on graph 2 and above 6,342 on graph 1, which Zc = 320 is the
first lifting size to hold, so the four-CB tests run at P = 320.

Every top-level test that streams TBs drives the stream fields that the
layer count leaves unused (Interface specification, section 5) with seeded
random data, so each top-level run checks that they are ignored. The model
reads only the other fields.

Folders marked ``SUITE = perf`` in their ``test.cfg`` take longer than the
per-landing budget and run under ``make perf`` instead of ``make test``.

The two-core tests (``top_dec2_*``) and the random tests watch each core's
token stream and readout in the top (``core_token[c]`` and ``readout[c]``)
and the CB status after the unpacker, which gives token order. From these
they tell which cores held CBs at a given cycle, which tokens ended on one
core before an older token ended on the other, which skipped tokens ended
beside an older CB, when a readout waited on ``col_ready`` and when both
cores passed a readout column in one cycle. On a two-core build a test fails
when its scenario was not reached, or when the top does not show every
core's interfaces or their packed fields have changed width. The Verilator
builds of the top (``make coverage``) make only its ports public, so the
scenario checks run under ``make test`` alone, and each run logs when it
leaves them out. Records, payloads and soft buffers are judged against the
model alone, under both simulators. The
``top_one_core_*`` folders build the same top with ``ALM_DEC_CORES=1`` and
run the named tests' own modules (the ``MODULE`` key of ``test.cfg``).

The unit testbench wrappers take their job-slot table and their flat AXI
ports from shared testbench modules in ``dv/tests/tb_helpers``, which the
Python tests write and read through the same handles as before. Each wrapper
answers the read ports of its units from the whole table that the shared
slot table shows, with the projections of the design's package. The
``job_ctrl`` wrapper brings out the 15 parameter read ports of job control
and the two read ports of the UCI store instead, each with its own slot index,
and the test compares every field with the model's value for the job in that
slot. Of the decoder and CB CRC ports, which job control has once per decoder
core, the wrapper brings out those of core 0; every other core's port reads
the same slot, and the wrapper asserts that it gives the same fields. The registered ports are sampled
one cycle after their index.

The shared AXI ports issue one fixed ID each, and their assertions fail the
run on an R beat or a B response with any other ID. In ``rr``, ``out_dma``
and ``tb_helpers`` a monitor of the memory port (``ResponseIds`` in
``dv/tb/axi.py``) also checks that every R beat and B response carries the ID
of the burst it answers, taking the bursts in the order in which the memory
model answers them. ``tb_helpers`` checks that monitor against a memory that
answers with a wrong ID, and the progress check of section 8.2 against a
stalled port.

The RAM tests ``ram_1rw`` and ``ram_1r1w`` run every build of their wrapper.
``CONTROL_STAGE`` in the folder's ``PARAMS`` sets the cycle by which the
write data trails the controls (zero, or one with registered controls), and
the ``_macro``, ``_stage`` and ``_stage_flops`` folders run the same module
on other builds.

3. Directed cases
=================

The corner cases and review cases are listed in the next table with the test
that carries each. A case whose test is not yet written is marked so.

=================================================  ==============================================
Case                                               Test
=================================================  ==============================================
Smallest lifting sizes with fillers on graph 2     rr, ldpc, top_e2e_small
Limited buffer with k0 wrapping                    rr, top_e2e, top_harq_combine, top_harq_random,
                                                   top_harq_multi_cb (perf)
Retransmission changing the modulation order       rr, top_e2e, top_harq_combine, top_harq_random
NDI toggle on a context holding stale data         rr, top_e2e, top_harq_random
One layer at zero SINR (scale 0)                   fe, top_e2e_small
N_RE < C rejected, followed by a good job          job_ctrl, top_e2e_large (perf)
Context reuse with equal NDI and NEW_CTX           job_ctrl, top_harq_random
RV0 failure passing after combining                top_harq_combine, top_four_layer_multicb,
                                                   top_harq_multi_cb (perf)
Every lifting size on both graphs, noiseless       top_lifting_sweep (perf)
SCR_OFFSET from 0 to 2^24 - 1                      descrambler, top_scr_offset
Descriptor read error, RESUME and SKIP             job_ctrl, top_axi_errors,
                                                   top_out_errors_four_cb
Payload starting 32 to 512 bytes below 4 KB        out_dma
Write-back error with a queued retransmission      job_ctrl, rr, top_axi_errors,
                                                   top_recovery_multi_cb,
                                                   top_harq_errors_four_cb
Abort in mid-job, later jobs bit-exact             rr, top_abort,
                                                   top_recovery_multi_cb,
                                                   top_abort_four_cb
Reset in mid-traffic, access in the first cycle    top_regs, top_e2e_small, top_dec2_reset,
                                                   top_reset_short, top_reset_running
Reset of one cycle at power-up and of one, two     top_reset_power_up, top_reset_short
and three cycles in traffic
Rate-recovery beats of two and one symbols in      rr
turn, and of one symbol throughout, at any slot
layer count, and at one beat per cycle
Rate-recovery input at Zc = 384 with no stall      rr
over packets of several CBs and of two jobs
back to back, after the packet's first four beats
One of four layers at zero SINR (scale 0)          fe, top_four_layer
Packets of 2 N_RE - 1 and 2 N_RE + 1 beats         fe, top_four_layer
Retransmission changing the layer count            job_ctrl, top_four_layer,
                                                   top_four_layer_multicb, top_harq_random
Four-layer TB of 152 CBs, and 161 CBs rejected     job_ctrl, top_four_layer_largest (perf)
Rejected jobs retiring before their late packets   job_ctrl, fe, top_rejected_ahead
Row start step q + E/Qm of 2^15 or more            top_rr_row_wrap
LLR_CLIP written next to a descriptor fetch        top_clip_boundary
Fifteen-fold repetition onto a stored buffer       top_max_repetition
Largest E and Ncb at Zc = 384                      top_full_size_buffers (perf)
ABORT of an index held by two jobs                 top_abort_same_index
Status clear in the cycle the bit is set           top_w1c_race
Parity met but CRC failed with early termination   top_et_bad_crc
A later CB ending first on the other core          top_dec2_order, top_e2e_random,
                                                   top_harq_random, top_dec2_two_cb
Both queue entries of a core full behind a long    top_dec2_order, top_dec2_reset
CB, its readout waiting (review finding 22)
Both cores reading out in one cycle                top_dec2_order
Skipped CB on one core beside an older CB of its   top_dec2_two_cb
job on the other (review finding 21)
Skipped CB on one core beside an older job's CB    top_dec2_abort
Skipped CBs behind full queue entries              top_dec2_abort
HARQ and payload errors with both cores busy       top_dec2_errors
One-core build                                     top_one_core_e2e, top_one_core_harq,
                                                   top_one_core_abort,
                                                   top_one_core_four_layer,
                                                   top_one_core_regs, top_one_core_order
TB of exactly 160 CBs decoded                      job_ctrl, top_cb_max (perf)
Ignored stream fields carrying random data         every top-level test that streams TBs
Read port on a slot freed and set up again         job_ctrl
UCI section rules, each capacity at and one past   job_ctrl
its limit in either hop
UCI mapping worked by hand (section 3.1)           ``make model``
UCI mapping set form against the step table        ``make model``
UCI regions and the guard bytes around them        every top-level test with a UCI job
HARQ-ACK, CSI1 and CSI2 in turn on one symbol      top_uci_traffic
under AW, W and B stalls
Every UCI step dividing after an empty DMRS        top_uci_input_stall (perf),
symbol, input stalls counted by cause              top_uci_stall_small
Input stalls by cause across FH, layers,           top_uci_stall_sweep (perf)
modulations, HARQ-ACK modes, CB starts and
back-to-back jobs
Planning stalls found below 64 beats a symbol      top_uci_input_stall (perf)
UCI map records after symbols of fewer than 64     uci_map
beats, judged against their planning time
First beat of a UCI packet behind a set-up job     top_uci_waits
Record AW after a job's last UCI write response    top_uci_waits
held past its payload and write-back
UCI step exactly filling its hop, one RE more      top_uci_params
Abort in mid-UCI, UCI write error per region       top_uci_recovery
Retransmission whose UCI changes E                 top_uci_harq
Reset while UCI bursts are written                 top_uci_traffic
One RE per class, regions back to back at 32       top_uci_corners
bytes per RE, classes over 4 KB and over 64 KB
Every RE of a symbol punctured, the last RE of     top_uci_corners
the packet punctured or of a UCI class
Empty symbols at l_CSI and l_ACK, a symbol of      top_uci_corners
4,095 REs, N_SYMB of 1 and 14, every class empty
One UL-SCH RE, first or last in the packet         top_uci_corners
UCI capacity sums of exactly 2^16 rejected         top_uci_corners
UCI buffer across 4 GB and with address bits       top_uci_corners
39:32 set, reserved descriptor bits set
UCI write responses out of AW order against IDs    top_uci_corners
2 and 3, 16 UCI bursts awaiting a response, W
held for 12,000 cycles inside a UCI burst
ABORT of the job after a UCI job, also with the    top_uci_corners
UCI job's bursts waiting on AW, and ABORT of all
Error on a job's last UCI burst, also with the     top_uci_corners
next job's bursts waiting on AW, the slot reused
Twenty small UCI jobs back to back, fifteen in     top_uci_corners
flight, with rejected jobs among them
Descriptor written off between UCI jobs            top_uci_corners
Reset inside a UCI burst's W beats                 top_uci_corners
HARQ-ACK, CSI part 1 and CSI part 2 in turn, one   uci_out
RE of 16 LLRs each, with memory backpressure
UCI regions starting 1 to 17 lines below 4 KB      uci_out
UCI write error in each class, abort in mid-job    uci_out
EXOKAY taken as OKAY by every requester            top_axi_resp, top_uci_corners (UCI
                                                   writes)
An error on one beat of a read burst                top_axi_errors, top_axi_resp
Every stored format and shift, noiseless, one      sb_codec, rr, top_sb_formats,
iteration, odd line counts at G = 1 and G = 2      top_sb_formats_p384
Bytes past a CB's last line keeping their content  rr, top_sb_formats, top_sb_harq,
                                                   top_harq_random
Nonzero bytes past line K_old - 1 in the last      rr, top_sb_harq
prefetched beat, read as zero
Format or compressed shift changed between         job_ctrl, top_sb_harq, top_harq_random
transmissions, and SB_FMT = 3
Two queued retransmissions on a 6-bit context,     top_sb_errors
the first failing its second burst (review
finding 27)
Write-back error on a burst that splits a 6-bit    rr, rr_stop, top_sb_errors
line
Prefetch error inside a compressed CB              rr, top_sb_errors, top_sb_errors_multi_cb
Abort during a compressed write-back               top_sb_errors, top_sb_errors_multi_cb
Reset during a compressed write-back               top_sb_reset
RV 2 retransmissions in each format at rate 1/3    top_sb_throughput_one_third (perf),
and 0.90 (review finding 26)                       top_sb_throughput (perf)
Short or long packets of two jobs sixteen apart,   top_packet_tag_wrap
which share a job tag
Write error or abort while a later request of the  rr_stop, uci_out, top_stop_slow_w,
CB or job waits behind a full write-sharing queue  top_stop_slow_w_one_core
=================================================  ==============================================

3.1 UCI mapping cases
---------------------

The model maps UCI in the set form of TS 38.212 section 6.2.7, with the sets
of UCI, reserved and UL-SCH REs per symbol and the counters of the standard
in bits. ``make model`` compares it with the step table of interface
specification section 6.8 on 400 random sections, and with the three cases
below, which were worked by hand from the standard's text. Each RE is one
letter in packet order: S for UL-SCH, A for HARQ-ACK, P for CSI part 1 and Q
for CSI part 2, in lower case where HARQ-ACK of at most two bits punctures
the RE.

The first case checks the spacing d. It has four symbols, DMRS on symbol 0
with 6 data REs and 12 REs on each other symbol, no hopping, HARQ-ACK of more
than two bits with Q'_ACK = 5, Q'_CSI1 = 4 and Q'_CSI2 = 10. On symbol 1
HARQ-ACK takes every second RE (d = floor(12 / 5) = 2), CSI part 1 takes the
first four of the seven REs left (d = 1) and CSI part 2 the last three.
Symbol 2 holds the other seven CSI part 2 REs (d = floor(12 / 7) = 1). The
map is the same for NL = 1, 2 and 4 with Qm = 2, 4 and 8, because d depends
on RE counts only. The map is given in the following table.

======  ====  ==============
Symbol  DMRS  REs
======  ====  ==============
0       yes   SSSSSS
1       no    APAPAPAPAQQQ
2       no    QQQQQQQSSSSS
3       no    SSSSSSSSSSSS
======  ====  ==============

The second case checks the start symbols. It has ten symbols, DMRS on
symbols 2 and 6 with 4 data REs each and 8 REs on every other symbol, and
HARQ-ACK of more than two bits with Q'_ACK = 9 and Q'_CSI1 = 7. With hopping
the hops are symbols 0 to 4 and 5 to 9, so CSI part 1 starts on symbols 0 and
5, ahead of each hop's DMRS, and HARQ-ACK on symbols 3 and 7. The counts
split as 4 and 5 REs for HARQ-ACK and 3 and 4 for CSI part 1. Without hopping
CSI part 1 takes seven of the eight REs of symbol 0 (d = 1), and HARQ-ACK all
of symbol 3 and RE 0 of symbol 4. The maps are given in the following table.

======  ====  ==========  ==========
Symbol  DMRS  With FH     Without FH
======  ====  ==========  ==========
0       no    PSPSPSSS    PPPPPPPS
1       no    SSSSSSSS    SSSSSSSS
2       yes   SSSS        SSSS
3       no    ASASASAS    AAAAAAAA
4       no    SSSSSSSS    ASSSSSSS
5       no    PSPSPSPS    SSSSSSSS
6       yes   SSSS        SSSS
7       no    AAAAASSS    SSSSSSSS
8, 9    no    SSSSSSSS    SSSSSSSS
======  ====  ==========  ==========

The derived values of the hopping map, with two layers and 16-QAM, are given
in the next table and are checked the same way. N_RE is 72 and N_RE_SCH is
56.

============================  ==========  ==========
Value                         Hop 1       Hop 2
============================  ==========  ==========
Symbols                       0 to 4      5 to 9
l_ACK, l_CSI                  3, 0        7, 5
Q'_A, Q'_CSI1                 4, 3        5, 4
Capacity of steps A, B and C  16, 28, 25  24, 27, 23
============================  ==========  ==========

The third case checks puncturing by HARQ-ACK of at most two bits. It has
three symbols, DMRS on symbol 0 without data REs and 12 REs on symbols 1 and
2, with Q'_RVD = 6, Q'_ACK = 4, Q'_CSI1 = 4 and Q'_CSI2 = 2. The reserved REs
of symbol 1 are REs 0, 2, 4, 6, 8 and 10 (d = 2). CSI part 1 takes REs 1, 3,
5 and 7, the first four REs outside the reserved ones. CSI part 2 chooses
among the eight UCI REs left, reserved ones included, at d = floor(8 / 2) = 4,
which gives REs 0 and 8. HARQ-ACK then takes reserved REs 0, 2, 4 and 6
(d = floor(6 / 4) = 1), so it punctures CSI part 2 at RE 0 and UL-SCH at REs
2, 4 and 6. N_RE_SCH is 24 - 4 - 2 = 18, and the four punctured REs carry
ACK_KIND. The map is given in the following table.

======  ====  ==============
Symbol  DMRS  REs
======  ====  ==============
0       yes   (none)
1       no    qPsPsPsPQSSS
2       no    SSSSSSSSSSSS
======  ====  ==============

The same tests check the placeholders of TS 38.211 section 6.3.1.1 with
py3gpp's ``nrPRBS`` as the sequence. Coded bits of one- and two-bit payloads
at every Qm are scrambled bit by bit as the standard writes it, and the
model's descrambled LLRs must favour each coded bit, be zero at each x and
favour the bit before at each y. Noiseless jobs of every modulation on one to
four layers, with and without hopping and in both HARQ-ACK modes, must give
UCI LLRs that pass the same check, which does not use the model's
demultiplexer.

4. Coverage
===========

``make coverage`` runs every test folder of the regular suite under Verilator
with line, branch and user coverage and merges the runs that pass. The
perf folders, the three UCI perf folders included, are left out because of
their length. The regular folders at
P = 288 and P = 320 (the four-CB recovery folders,
``top_four_layer_multicb`` and ``top_uci_stall_small``) are left out for CI time, because each needs a
build of its own and nearly twice its simulator time under Verilator, so the
coverage figures do not include them. The list with reasons is
``dv/coverage_skips.txt``. Of the eight folders that run more than one seed
in ``make test``, seven run seed 1 alone under coverage and
``top_uci_noiseless`` runs seeds 1 and 2, because the seeds left out add no
hit to the figures (section 8.6). Their list with reasons is
``dv/coverage_seeds.txt``. Every run starts
from a random state (``+verilator+rand+reset+2``), as the simulator runs of
``make test`` do. Each distinct build is compiled once and shared by the runs
that use it. The step fails when line or branch coverage of the shipped RTL
is below 90 %, when a shipped file has no data, or when a cover point is
missed that is not listed as a known issue.

4.1 Line and branch coverage
----------------------------

The shipped RTL is every ``rtl/**/*.sv`` file except the checkers
(``*_sva.sv``), their bind files and the macro models. A line counts as hit
when a line or branch point whose statements include it was hit. Branches
are the arms of ``if``, ``else``, ``case`` items and ``?:``. Continuous
assignments carry no points in Verilator and are not counted. The exclusions
are listed with their reasons in ``dv/coverage_waivers.txt`` and given in the
next table.

=================================================  ================================
Excluded code                                      Reason
=================================================  ================================
``tile_cost`` and ``pick_macro`` of both RAM       run only to choose the macro
wrappers                                           localparam at elaboration
``column_matrix``, ``word_matrix`` and             run only to build the CRC and
``state_matrix`` of the output package             packer localparam matrices
Default arms of the UCI map's walk and symbol      every state has an arm of its
plan, the UCI writer's job intake, the             own, and the register takes no
descriptor fetch and the output DMA's burst        other value after reset
issue
End of the UCI map's walk at a symbol with no      a UCI job that passes setup has
REs after it                                       at least C REs in its symbols,
                                                   so the walk always ends on a
                                                   planned last symbol
Default arms of the T_729 and T_125 twiddle        the ROM folds every exponent of
tables                                             a stage into the stored entries
=================================================  ================================

Only the two lines below the walk's ``else if`` are excluded. The branch
point on that line stays counted as missed, because the line also holds a
hit ``else`` point that a line exclusion would remove too.

The twiddle tables' default arms show one hit in most runs, top-level runs
that never start a transform among them. The ROM reads in every cycle, so
these hits are taken to come from the random start values of its unreset
exponent pipeline before reset, which was reasoned from the code and not
traced in a waveform.

Verilator records no hits in the bodies of ``symbol_bit`` (descrambler),
``k0_numerator`` (job setup) and ``times_layers`` (job package), although
the cover points show every modulation, RV and layer count in use. Their
lines stay counted as missed and are not excluded.

4.2 Cover points
----------------

The cover points are ``cover property`` statements, counted from Verilator's
user coverage and reported by name. The job-level points sit in a module bound
into ``alm_top`` and are taken when a job that passed the parameter checks
retires, so only top-level runs hit them. The error, record and decoder points
are bound into their units, so unit and top-level runs both count. The points
are given in the next table.

==============================  ===============================================
Point (module)                  Hit when
==============================  ===============================================
``c_<mod>_<n>_layer(s)``        a job of each modulation on each layer count
(top)                           from one to four retires (16 points)
``c_bg1_zc_2``,                 a job of each base graph at its smallest
``c_bg2_zc_3``,                 usable lifting size and at Zc = 384 retires
``c_bg<g>_zc_384`` (top)
                                (4 points). Graph 2 starts at Zc = 3, because
                                K = 10 Zc must hold the 24 bits of the
                                smallest TB with its CRC16.
``c_bg<g>_set_<i>`` (top)       a job of each base graph in each of the eight
                                lifting sets retires (16 points)
``c_rv<r>_full``,               a job of each RV without and with limited-buffer
``c_rv<r>_lbrm`` (top)          rate matching retires (8 points)
``c_repetition`` (top)          a job with E1 > Ncb - F retires
``c_cb_in_beat`` (top)          a job of two or more CBs with K' - 24 not a
                                multiple of 64 retires, so the first CB
                                boundary falls inside a 64-bit payload beat
``c_fill_waits`` (top)          a HARQ fill request is held while an earlier
                                job on the same context owes write-back
``c_flag_<name>`` (output DMA)  a record is issued with each of the ten status
                                flags set (10 points)
``c_desc_read_error``           a descriptor read beat returns SLVERR or DECERR
(descriptor fetch)
``c_harq_read_error``,          a prefetch read beat or a write-back response
``c_harq_write_error`` (HARQ)   returns an error
``c_payload_write_error``,      a payload or record write response returns an
``c_record_write_error`` (DMA)  error
``c_scoreboard_stall``          the decoder's next layer read waits for a
(LDPC sequencer)                pending write of its column
==============================  ===============================================

The UCI points are given in the next table with a test of the regular suite
that reaches each. The top-level points watch the tags that the UCI map
hands to the descrambler and the jobs that the map takes. The map points are
bound into the map, and the writer points into the writer's segment module
(page end, four segments) and issue module (the other three).

============================  ==========================================  ==================
Point (module)                Hit when                                    Reached by
============================  ==========================================  ==================
``c_re_sch``, ``c_re_ack``,   an unpunctured RE of each class passes      top_uci_noiseless
``c_re_csi1``,                from the UCI map to the descrambler
``c_re_csi2`` (top)           (4 points)
``c_punct_sch_re``,           a punctured RE whose zeros go to UL-SCH,    top_uci_noiseless
``c_punct_csi2_re`` (top)     and one whose zeros go to CSI part 2
``c_kind_<k>_<mod>`` (top)    an RE with one-bit and with two-bit         top_uci_noiseless
                              placeholders on each modulation (8 points)
``c_uci_fh_off``,             the map takes a UCI job without and with    top_uci_noiseless
``c_uci_fh_on`` (top)         frequency hopping
``c_plain_among_uci`` (top)   the map takes a UCI job after a job         top_uci_traffic
                              without UCI that followed a UCI job
``c_map_divide_all_steps``    a symbol's plan is queued after a division  uci_map
(UCI map)                     in each of the four steps
``c_uci_page_end``            a burst is cut short at the last line of a  uci_out
(UCI writer)                  4 KB page while its class goes on
``c_uci_partial_line``        the last line of a class is written with    top_uci_noiseless
(UCI writer)                  fewer than 32 byte strobes
``c_uci_four_segments``       all four buffer segments are in use         top_uci_noiseless
(UCI writer)
``c_uci_write_error``         a UCI burst's response is SLVERR or DECERR  top_uci_recovery
(UCI writer)
``c_uci_abort_pending``       a job is aborted while one of its UCI       top_uci_recovery
(UCI writer)                  segments or bursts is outstanding
============================  ==========================================  ==================

The soft-buffer points are given in the next table with a test of the
regular suite that reaches each. They are bound into the write-back, the
prefetch, the HARQ table and job setup, so the rate recovery benches count as
well as the top-level runs. A format point is taken when a CB's write-back is
set up or its prefetch reads start, and the beat points when the packer forms
the CB's last beat. The two HARQ points need a retransmission whose NDI and
geometry (RNTI, BG, Zc, C, Ncb) match its context entry, so the stored format
alone makes it new data.

=================================  ==========================================  ==================
Point (module)                     Hit when                                    Reached by
=================================  ==========================================  ==================
``c_wb_fmt_<b>``,                  a CB is written back, and a CB is           top_sb_harq
``c_prefetch_fmt_<b>``             prefetched, in each stored format b of 8,
(write-back, prefetch)             6 and 4 bits (6 points)
``c_wb_line_split_6``              a 6-bit line is read whose bytes straddle   top_sb_formats
(write-back)                       a 512-byte burst boundary
``c_wb_partial_beat_6``            a 6-bit CB ends a quarter or half into its  top_sb_formats
(write-back)                       last beat, so its last line also completes
                                   the beat before and the partial beat is
                                   flushed a cycle later
``c_wb_three_quarter_beat_6``      a 6-bit CB ends three quarters into its     top_sb_formats
(write-back)                       last beat
``c_wb_partial_beat_4``            a 4-bit CB ends half into its last beat     top_sb_formats
(write-back)
``c_wb_stop_compressed``           an error response stops the write-back of   top_sb_errors
(write-back)                       a 6- or 4-bit CB that still has bursts to
                                   start
``c_prefetch_error_compressed``    a prefetch read beat of a 6- or 4-bit CB    top_sb_errors
(prefetch)                         returns SLVERR or DECERR
``c_prefetch_r_held`` (prefetch)   RVALID waits while the unpacker holds a     top_sb_harq
                                   beat and a whole line and keeps RREADY low
``c_lost_for_format``,             a retransmission is classed as new data     top_sb_harq
``c_lost_for_shift``               with HARQ_LOST because SB_FMT differs from
(HARQ table)                       its entry, or because SB_SHIFT differs at
                                   the same compressed format
``c_sb_fmt_rejected`` (setup)      a job with SB_FMT = 3 is rejected with      top_sb_harq
                                   PARAM_ERR
=================================  ==========================================  ==================

The transform-precoding points are given in the next table with a test of
the regular suite that reaches each. The engine points are bound into the
engine and the others into the deprecoder, so the deprecoder and engine
benches count as well as the top-level runs. The size and dimension points
are taken when the output side takes a transformed symbol for readout. The
pi/2-BPSK points are bound into the soft demapper and taken when it accepts
a pi/2-BPSK beat.

=============================  ==========================================  ==================
Point (module)                 Hit when                                    Reached by
=============================  ==========================================  ==================
``c_tp_radix_<r>`` (engine)    a butterfly of a radix-2, 3, 4 and 5 stage  tp_engine
                               is issued (4 points)
``c_tp_dim_<d>`` (engine)      a butterfly of a stage of dimension 1, 2    tp_engine
                               and 3 is issued (3 points)
``c_tp_engine_sat`` (engine)   a transform ends with a saturated           tp_engine
                               butterfly output
``c_tp_reset_while_busy``      reset arrives while the engine is busy,     tp_engine
(engine)                       after the first reset of the run
``c_tp_two_dimensions``,       a symbol of a size without and with a       tp_deprecode
``c_tp_three_dimensions``      factor of 5 is taken for readout
(deprecoder)
``c_tp_smallest_size``,        a symbol of 12 and of 3,240 samples is      tp_deprecode
``c_tp_largest_size``          taken for readout
(deprecoder)
``c_tp_back_to_back_sizes``    a symbol is taken in the cycle after the    tp_deprecode
(deprecoder)                   last sample of one of another size was
                               issued
``c_tp_padded_symbol``         a padded symbol is taken for readout        tp_deprecode
(deprecoder)
``c_tp_output_sat``            a sample saturates in the final             tp_deprecode
(deprecoder)                   multiplication
``c_tp_sat_flag``              TP_SAT is raised for a job                  tp_deprecode
(deprecoder)
``c_tp_out_backpressure``      the output is valid and not ready during    tp_deprecode
(deprecoder)                   a symbol's readout
``c_tp_bypass_waits``          a beat of a job without transform           tp_deprecode
(deprecoder)                   precoding waits while a transform-precoded
                               sample is still inside
``c_tp_all_buffers_busy``      none of the three symbol buffers is free    tp_deprecode
(deprecoder)
``c_pi2_offset_even``,         a pi/2-BPSK beat is accepted from a job of  fe
``c_pi2_offset_odd``           even and of odd SCR_OFFSET
(soft demapper)
``c_pi2_beat_odd_start``       a pi/2-BPSK beat is accepted whose first    fe
(soft demapper)                symbol is odd within its packet
=============================  ==========================================  ==================

The checkers carry cover points of their own (stalls, short and long
packets, skipped CBs, punctured REs in the UCI demultiplexer and others),
which are reported and judged the same way.
A point that no test reaches is listed with its reason in
``dv/coverage_missed.txt`` and reported as a known issue. The list is empty.

4.3 Results
-----------

The figures of the last ``make coverage`` run on the current RTL are given
in the next table. The run was made with four jobs and merged 94 passing
runs. One run failed, ``top_uci_corners``, whose case
``corner_sections_on_every_slot`` also fails in the simulator of ``make
test``: a job that the model rejects with PARAM_ERR is decoded by the RTL.
That run's data is not merged, so its eight passing cases add nothing to the
figures. The run also failed on two perf folders of transform precoding
that were missing from ``dv/coverage_skips.txt``. They were added there
afterwards, and the report step alone (``dv/coverage.py --report-only``)
then gave the same figures with only the failed run against it.

=====================  ==================  ==========  ==============
Measure                Result              Target      Make target
=====================  ==================  ==========  ==============
Line coverage          97.8 % (6191/6330)  90 %        make coverage
Branch coverage        96.9 % (3573/3686)  90 %        make coverage
Cover points           192 of 192 hit      all         make coverage
=====================  ==================  ==========  ==============

The transform deprecoder's own files reach 97.5 % of their lines
(1700/1743) and 97.4 % of their branches (1019/1046) in the same run, as the
next table gives. The files not listed have no procedural code.

==========================  ==================  ==================
File                        Lines               Branches
==========================  ==================  ==================
``alm_tp_address.sv``       100 % (15/15)       100 % (8/8)
``alm_tp_buffers.sv``       100 % (92/92)       100 % (44/44)
``alm_tp_butterfly.sv``     100 % (180/180)     100 % (32/32)
``alm_tp_digits_pkg.sv``    90.1 % (100/111)    63.3 % (19/30)
``alm_tp_engine.sv``        100 % (58/58)       100 % (21/21)
``alm_tp_input.sv``         100 % (47/47)       100 % (18/18)
``alm_tp_locate.sv``        100 % (76/76)       100 % (16/16)
``alm_tp_output.sv``        97.1 % (102/105)    95.1 % (39/41)
``alm_tp_sequencer.sv``     100 % (245/245)     100 % (75/75)
``alm_tp_table_pkg.sv``     96.2 % (742/771)    98.1 % (726/740)
``alm_tp_twiddle.sv``       100 % (43/43)       100 % (21/21)
==========================  ==================  ==================

The deprecoder's missed lines fall in three groups.

* Verilator records no hit in a ``case`` or ``if`` arm that holds a
  ``return``, although the function runs. This was reproduced on a small
  module, where the same case with an assignment in each arm counted every
  arm. It leaves the arms of ``tp_n2_of`` and ``tp_n3_of`` (digits package,
  all 11 missed lines) and the saturating arms of ``round_saturate`` (output
  side, three lines) counted as missed, although ``c_tp_output_sat`` shows the
  saturation taken. The lines are not excluded.
* ``tp_size_info`` of the table package is called nowhere in the RTL, so
  its 17 lines are missed.
* Twelve PRB counts (24, 40, 60, 120, 125, 135, 144, 150, 162, 180, 192 and
  225) are never set up as a transform-precoded job, so their arms of
  ``tp_size_of`` are missed. The deprecoder bench runs those sizes from the
  size index, which does not pass through that function.

Verilator also records no hits inside the small width functions of the HARQ
write-back (``line_bytes`` and ``group_bytes``) and of the package
(``sb_line_words`` and ``sb_beat_count``), which are in use, and those lines
are counted as missed, not excluded.

5. Measurements
===============

Every measurement of this section runs under ``make perf`` in both builds
of the block. The default build has two decoder cores, and the folders whose
names end in ``_one_core`` run the same test modules in the one-core build
(``ALM_DEC_CORES=1``). Each test reads DEC_CORES from CONFIG bits 27:24,
fails if it differs from the count that its build defines, and holds its
figures to the targets of that count. The targets are given in the next
table, from the requirements and Block architecture, sections 12, 14 and 16.
A figure marked reported is logged and not judged.

======================================  ============  ==================
Measurement                             One core      Two cores
======================================  ============  ==================
Rate 0.90, two and four layers          2.0 Gb/s      4.0 Gb/s
Rate 0.90, three layers                 2.0 Gb/s      2.0 Gb/s
Rate 1/3, two layers                    0.4 Gb/s      1.2 Gb/s
Latency at carrier pace, two layers,    8,000 cycles  8,000 cycles
16-QAM
Four layers at carrier pace, 16 CBs     reported      no stall cycle,
at rate 1/3, 64-QAM and 256-QAM                       8,000 cycles
======================================  ============  ==================

Three layers average 12 LLRs per beat, which caps them at about 3.45 Gb/s
with two cores. Their figure is therefore held to the 2.0 Gb/s of the
release that added them and reported beside the 4.0 Gb/s target.

The payload rate is measured at P = 384 on base graph 1 with Zc = 384, for
four TBs of eight CBs (TBS 67,368) in 256-QAM on two layers, with eight
fixed iterations, a 200-cycle memory latency on reads and writes, and input
at one beat per cycle. The SNR of each TB lies near the decoding threshold,
and payloads and records are compared bit-exact with the model. The rate is
the payload bits over the cycles from the first input beat to the last
record's write response, at 320 MHz. The results are given in the next
table (``top_throughput`` and ``top_throughput_one_core``).

=========  ========  ================  ================  ==============
Code rate  E per CB  One core          Two cores         Targets, one
                                                         and two cores
=========  ========  ================  ================  ==============
0.90       9,392     2.52 Gb/s         4.22 Gb/s         2.0, 4.0 Gb/s
                     (34,214 cycles)   (20,422 cycles)
1/3        25,344    0.72 Gb/s         1.37 Gb/s         0.4, 1.2 Gb/s
                     (120,267 cycles)  (62,811 cycles)
=========  ========  ================  ================  ==============

With two cores the input takes one beat per cycle from the first beat to the
last at rate 0.90 (3 stall cycles in 18,784 beats), so the front end sets
the rate, as Block architecture, section 16 expects at 587 beats per CB. The
rest of the run is the first TB's start and the decoding and writes of the
last TB after its last beat. At rate 1/3 the records of the two-core run
come about 14,760 cycles apart, or about 1,845 cycles per CB, which is half
a core's time per CB, and the input is busy 92 % of the cycles. With one
core the decoder sets the rate in both cases, and the input is busy 62 % and
48 % of the cycles. The runs take 11 to 14 minutes each.

The latency is measured for one TB of four CBs (TBS 33,672) in 16-QAM on two
layers at rate 1/3 (E = 25,344 per CB), with eight fixed iterations, early
termination off and a 200-cycle memory latency. The SNR is 4.0 dB, near the
decoding threshold, where one of the four CBs passes its CRC in the model.
The payload and record are compared bit-exact with the model, including
each CB's iteration count. The latency runs from the TB's last input beat
to the write response of its record. At carrier pace the input carries one
RE every 3.5 cycles, which is the RE rate of one 100 MHz carrier at 30 kHz
spacing at 320 MHz. Only the carrier-pace figure is held to the target. The
results are given in the next table (``top_latency`` and
``top_latency_one_core``).

==============  ============  ============  ============  ============
Input pace      Input cycles  One core      Two cores     Target
==============  ============  ============  ============  ============
carrier pace    44,349        4,291 cycles  4,291 cycles  8,000 cycles
full rate       12,671        5,857 cycles  4,291 cycles  reported
==============  ============  ============  ============  ============

With one core at full rate a CB's input takes about 3,170 cycles in
16-QAM, less than the 3,760 cycles per CB of the decoder, so the front end
is one to two CBs ahead when the last beat arrives. With two cores the
second core takes each CB while the first still decodes, and the full-rate
figure equals the carrier-pace one. The full-rate figure of about 15,000
cycles given in Block architecture, section 12 assumes the full queue of
three CBs, which the one-core 256-QAM case of the four-layer carrier-pace
run below reaches. The latency runs take 2 to 4 minutes.

Three and four layers are measured in ``top_four_layer_perf`` and
``top_four_layer_perf_one_core``. The payload rate uses the conditions of
the two-layer run above, with 256-QAM on three layers at E = 9,384 (782
beats per CB) and on four layers at E = 9,408 (588 beats per CB), so that E
is a multiple of NL * Qm. The four-layer latency is measured as above for
four CBs at rate 1/3 (E = 25,344) in 64-QAM on four layers, with the input
at the carrier's RE rate, which is two beats every 3.5 cycles. It is
reported beside the target, which stays defined by the two-layer 16-QAM
case. The results are given in the next table.

=================================  ============  ============  =============
Case                               One core      Two cores     Targets, one
                                                               and two cores
=================================  ============  ============  =============
Rate 0.9, four layers, E = 9,408   2.52 Gb/s     4.22 Gb/s     2.0, 4.0 Gb/s
Rate 0.9, three layers, E = 9,384  2.51 Gb/s     3.23 Gb/s     2.0 Gb/s
Latency, four layers, 64-QAM       4,299 cycles  4,299 cycles  reported
=================================  ============  ============  =============

With two cores both rate runs take one input beat per cycle from the first
beat to the last (3 stall cycles), so the front end sets the rate. The
three-layer figure is the front end's limit at 782 beats per CB, above the
2.0 Gb/s it is held to and below the 4.0 Gb/s target of two and four
layers. With one core the rate runs are within 1 % of the two-layer run's
cycles, so the decoder sets the rate on every layer count. In the latency
run the input took 14,782 cycles and all four CBs pass in the model. A CB
takes the decoder about 3,760 cycles at rate 1/3 (446 cycles per iteration
at 46 rows of base graph 1, checked by ``make test T=ldpc``, with the
copy-in, the readout and the wait for the CRC result), within 2 % of the
3,696 input cycles of a four-layer 64-QAM CB, so even one core keeps pace.
The run takes 5 to 7 minutes.

A four-layer TB of 16 CBs at the carrier pace is measured in
``top_four_layer_carrier`` and ``top_four_layer_carrier_one_core``: TBS
134,760 on base graph 1 at Zc = 384, every CB at E = 25,344 (rate 1/3),
eight fixed iterations and early termination off, in 64-QAM (N_RE = 16,896,
33,792 beats) and in 256-QAM (N_RE = 12,672, 25,344 beats), with the input
at two beats every 3.5 cycles and a 200-cycle memory latency. The packet is
offered 1,000 cycles after the descriptor has been fetched, so that the job
is set up before its first beat. An input stall cycle has TVALID high and
TREADY low, counted from the first beat offered to TLAST. The latency runs
from the last input beat to the record's write response. The payload and
record are compared bit-exact with the model. The results are given in the
next table.

=======  ===============  ===============  ==================
QAM      One core         Two cores        Two-core target
=======  ===============  ===============  ==================
64-QAM   0 stall cycles,  0 stall cycles,  0 stall cycles,
         4,308 cycles     4,308 cycles     8,000 cycles
256-QAM  5,550 stall      0 stall cycles,  0 stall cycles,
         cycles, 12,522   4,300 cycles     8,000 cycles
         cycles
=======  ===============  ===============  ==================

A CB's write-back starts when its buffer enters DRAIN, so the first
write-back address of each CB at the port shows when the CB left the rate
recovery. A buffer returns to FILL only after a core has copied it, so once
the three buffers are full that pace is the decoder's. With two cores the
CBs enter DRAIN exactly one CB's input time apart (3,696 cycles in 64-QAM,
2,772 in 256-QAM), and the input never stalls. One core keeps pace in
64-QAM. In 256-QAM the first nine CBs enter DRAIN at the input's pace while
the buffers fill, and from then on one every 3,687 to 3,692 cycles, the
core's time per CB. The input then stalls about 918 cycles per CB, 5,550
cycles in all, and the last record comes 12,522 cycles after the last beat,
behind the queue of the CB buffers. These one-core figures are reported, as
Block architecture, section 14 expects of that build. The runs take 8 to 11 minutes.

The largest four-layer TB is decoded by ``make perf`` in
``top_four_layer_largest``: TBS 1,277,992 in 152 CBs on base graph 1 at
Zc = 384, 256-QAM on four layers with N_RE = 42,588 (273 PRBs of 156 REs),
noiseless, at most three iterations with early termination. The record,
payload and soft buffers match the model and the TB CRC passes. A TB of 161
CBs is rejected with PARAM_ERR alone, and the job after it decodes. The run
takes 11 to 23 minutes with the machine quiet or busy, most of it in encoding
the 152 CBs.

A TB of exactly 160 CBs, the limit, is decoded by ``make perf`` in
``top_cb_max``: TBS 1,347,816 on base graph 1 at Zc = 384, so K' equals Kcb
and no CB holds fillers, 256-QAM on four layers, noiseless, at most three
iterations with early termination. N_RE is 47,120, more than the 42,588 REs
of 273 PRBs, to keep the code rate near 0.9, and it gives 80 CBs of
E0 = 9,408 and 80 of E1 = 9,440. The record, payload and soft buffers match
the model and the TB CRC passes, with two iterations on every CB in the
model. The run took 12 to 17 minutes on a busy machine, about 6 of them in
encoding.

The decoder gap is measured by ``make decoder-gap`` in the model alone. Each
block is one TB of one CB in 16-QAM on one layer at Zc = 64, sent over AWGN
and decoded twice with eight fixed iterations: by the bit-exact job model,
and by float layered sum-product decoding of exact LLRs computed from the
same samples. The SNR (Es/N0) at 10% BLER is searched on a 0.125 dB grid
with 100 blocks per point. The two points on either side of each decoder's
crossing, and the next point beyond each, are then run to at least 1,000
blocks. The crossing is interpolated linearly in log10(BLER) between the
points it falls between. Its 95% interval comes from a paired bootstrap,
in which the blocks of every point are resampled and both decoders are
scored on the same resampled blocks. A case passes when the upper end of
the gap's interval is within 0.3 dB. The interval covers block sampling
only, not the interpolation error across one grid step. The results are
given in the next table.

=============  =====  ========  ========  ========================
Graph, rate    TBS    Model     Float     Gap, 95% interval
=============  =====  ========  ========  ========================
1, 1/3         1,000  4.44 dB   4.40 dB   +0.04 (+0.03, +0.07) dB
1, 0.83        1,200  11.94 dB  11.86 dB  +0.08 (+0.05, +0.13) dB
2, 1/5         600    1.64 dB   1.59 dB   +0.05 (+0.01, +0.08) dB
2, 2/3         600    9.55 dB   9.54 dB   +0.01 (-0.01, +0.04) dB
=============  =====  ========  ========  ========================

Every gap is within the 0.3 dB target. The run takes about 22 minutes with
two worker processes, and the seed is fixed, so a rerun gives the same
figures.

The loss of compressed soft-buffer storage is measured by
``make sb-quality`` on the same cases, seeds and demapper scale. Each block
is sent at RV 0. A block whose RV 0 decodes is a success in every variant.
Otherwise the DRAIN values of its CB are stored in each format and shift,
read back, combined with an RV 2 transmission at the same SNR and decoded
again, and the block is an error when that decode fails. Every variant sees
the same blocks, so the gaps to 8-bit storage are paired. The search,
crossing and bootstrap are those of the decoder gap, shared in
``dv/model/bler_search.py``, with 500 blocks at the points next to each
crossing. The quick mode of the script runs under ``make model``, where the
combined buffers of every variant are also checked against two jobs of the
job model. The results and the recommended shift are given in the README,
section 4, and the full run took 68 minutes with two worker processes.

Transform precoding is measured by ``make perf`` at P = 384 in the two-core
build, with eight fixed iterations, early termination off and a 200-cycle
memory latency on reads and writes. Payloads and records are compared
bit-exact with the model. Every job's descriptor is fetched and its packet
offered 1,000 cycles later, so that set-up ends before the first beat, and
an input stall cycle has TVALID high and TREADY low. T(M_sc) is the engine's
budget of Block architecture, section 18, which is one butterfly per cycle
over every stage with 12 cycles of drain per stage and 4 cycles of rotation
per symbol, 7,486 cycles at 270 PRBs. The jobs are:

* ``top_tp_carrier``: 270 PRBs at one RE per 3.5 cycles, four symbols of
  256-QAM at rate 0.90 (TBS 93,288, 12 CBs at Zc = 384) and eight symbols of
  pi/2-BPSK at rate 1/3 (TBS 8,616, two CBs at Zc = 208);
* ``top_tp_latency``: the latency TB of the two-layer run above (TBS 33,672,
  four CBs) in 16-QAM on one layer, on 43 symbols of 50 PRBs (N_RE = 25,800)
  and on eight symbols of 270 PRBs (N_RE = 25,920), and the same TB without
  transform precoding on 25,920 REs of one layer, all at the carrier pace;
* ``top_tp_throughput``: four TBs of three 270-PRB symbols of 256-QAM at
  rate 0.90 (TBS 69,960, nine CBs) back to back at one beat per cycle;
* ``top_tp_boundary``: a 270-PRB job of 256-QAM at rate 0.90 followed by one
  TB of the two-layer rate-0.90 run, at the carrier pace with three symbols
  and at one beat per cycle with three and with six symbols.

The latency's parts are read at the ports. The last CB's first write-back
address marks its buffer entering DRAIN, so the span from the last input
beat to that address holds the last symbol's transform and readout, and the
rest is decoding and output. The readout is taken as M_sc cycles at one
sample per cycle. The boundary wait is the longest run of stall cycles in
the two-layer packet, which falls on its third beat, because two beats enter
the front end before the input stops. The results are given in the next
table.

==================================  =================  ================  =================
Measurement                         Folder             Result            Target
==================================  =================  ================  =================
Input stall cycles, 256-QAM         top_tp_carrier     0 cycles          0
Input stall cycles, pi/2-BPSK       top_tp_carrier     0 cycles          0
Latency, 50 PRBs                    top_tp_latency     5,847 cycles      8,000 cycles
Latency, 270 PRBs                   top_tp_latency     15,017 cycles     at most 15,117
Latency without transform           top_tp_latency     4,291 cycles      reported
precoding, 25,920 REs
Payload rate, 270 PRBs, 256-QAM,    top_tp_throughput  0.915 Gb/s        reported
rate 0.90, full input rate
The same between the first and      top_tp_throughput  0.998 Gb/s        reported
last records
Boundary wait, carrier pace         top_tp_boundary    10,719 cycles     reported
Boundary wait, full rate, three     top_tp_boundary    19,202 cycles     reported
symbols
Boundary wait, full rate, six       top_tp_boundary    19,198 cycles     reported
symbols
==================================  =================  ================  =================

The bound at 270 PRBs is the figure without transform precoding plus
T(M_sc) + M_sc + 100 cycles, 4,291 + 7,486 + 3,240 + 100. Both latency jobs
spend the same 4,178 cycles between the last CB entering DRAIN and the
record, so the whole difference lies in the front end: 10,726 cycles at 270
PRBs, which is 3,240 of readout and 7,486 of transform, and 1,556 cycles at
50 PRBs against T(M_sc) + M_sc = 954 + 600. The 8,000-cycle target is not
met at 270 PRBs, as Block architecture, section 18 expects of any design
that buffers a symbol, and that figure is reported beside it.

At full input rate the transform sets the pace. The four records came 22,434
cycles apart, 7,478 cycles per symbol, so the rate between the first and
last records is the 1.0 Gb/s that Block architecture, section 18 expects.
The whole run, with the first symbol's input and the last TB's decoding,
gives 0.915 Gb/s in 97,853 cycles.

At the carrier pace the boundary wait is T(M_sc) + M_sc within 7 cycles. At
full input rate it is about 1,000 cycles longer than the 18,200 of Block
architecture, section 18 and review finding 33, with three symbols and with
six. The input of the last symbol starts as soon as the readout of the
symbol three before it frees a buffer, so when its last RE is taken the
engine is still inside the transform of the symbol two before the last,
with about T(M_sc) - 2 M_sc cycles left. The wait is therefore 3 T(M_sc) -
M_sc, 19,194 cycles at the measured 7,478 cycles per symbol, rather than two
transforms and a readout. Six symbols stall the input for 12,718 cycles
inside the transform-precoded job while it waits for buffers, and three
symbols do not.

The transform deprecoder's cycles are measured in its own bench for each
of the 53 sizes, with the unit idle at the start of a job, input at one RE
per cycle and the output always ready. The latency runs from a symbol's last
RE in to its first sample out (``make test T=tp_deprecode_latency``), and
the spacing is that of the first samples of two symbols sent back to back
(``make test T=tp_deprecode``), which is the transform's period. Both are
held to the 3.5 M_sc cycles of the interface specification, section 6.10.
Every size passes on the spacing, and input at one RE per 3.5 cycles is
never held at M_RB 1, 2, 3, 5, 27 and 270. The latency passes at every
size, at M_RB 1 with no cycle to spare. The figures are in cycles. The sizes
with the most cycles per point and the largest size are given in the next
table, and both tests log all 53.

======  ======  ========  ========  ========  ==============
M_RB    M_sc    Latency   Spacing   Bound     Latency / M_sc
======  ======  ========  ========  ========  ==============
1       12      42        32        42        3.50
2       24      72        62        84        3.00
6       72      159       149       252       2.21
162     1,944   4,788     4,778     6,804     2.46
216     2,592   6,138     6,128     9,072     2.37
270     3,240   7,488     7,478     11,340    2.31
======  ======  ========  ========  ========  ==============

In those runs the demapper scale was an integer of 1 to 5 and the combined
values seldom passed 31. ``make decoder-gap-full`` and
``make sb-quality-full`` run both measurements again with the scale an
equalizer would set: proportional to the SINR, and such that the sign bit
of an outer 16-QAM level (D = 4A) gets an LLR of 127 at each case's grid
centre. The scale is then about 50 at the centre and changes by about 3 %
per grid step, so the crossings are interpolated between close points, and
the LLRs at the operating point use the upper part of the 8-bit range and
reach the clip. MS_OFFSET is set per case to half a nat at that scale, the
offset that MS_OFFSET = 1 gives at two LLR steps per nat, and is capped at
15 (14, 3, 15 and 4 for the decoder-gap cases in the order of the table
above). Both run at LLR_CLIP = 127 and 63 with the same scale. The float
reference keeps its exact LLRs. While at least half the blocks of the
highest point fail, the search climbs four grid steps at a time, and a
fall between points further apart than one step is split until its points
are neighbours. The decoder gap took 500 blocks at each point next to a
crossing and 100 at a search point, and its results are given in the next
table.

=============  ====  ========  ========  ========================
Graph, rate    Clip  Model     Float     Gap, 95% interval
=============  ====  ========  ========  ========================
1, 1/3         127   4.35 dB   4.40 dB   -0.06 (-0.10, -0.01) dB
1, 1/3         63    4.56 dB   4.40 dB   +0.15 (+0.12, +0.20) dB
1, 0.83        127   11.97 dB  11.85 dB  +0.12 (+0.07, +0.17) dB
1, 0.83        63    11.97 dB  11.85 dB  +0.12 (+0.07, +0.17) dB
2, 1/5         127   1.65 dB   1.59 dB   +0.06 (+0.00, +0.11) dB
2, 1/5         63    1.88 dB   1.59 dB   +0.29 (+0.23, +0.34) dB
2, 2/3         127   9.52 dB   9.54 dB   -0.03 (-0.07, +0.01) dB
2, 2/3         63    9.51 dB   9.54 dB   -0.04 (-0.07, +0.00) dB
=============  ====  ========  ========  ========================

Every gap at LLR_CLIP = 127 is within the 0.3 dB target. At 63, graph 2 at
the low rate is undecided, with the upper end of its interval above the
target. The runs at 127 and 63 took 7.8 and 4.9 minutes with one worker
process each, on the shared machine at low priority. The run at 127 was
first made before the search climbed several steps at a time, and a run
with the current search gave the same figures in 2.1 minutes with two
worker processes.

The storage runs took 300 blocks at each point next to a crossing and 100
at a search point, and searched no variant more than 1.5 dB above 8-bit
storage. Their results and the recommended shifts are given in the README,
section 4, and in the interface specification, section 6.5. At
LLR_CLIP = 63 all eight checks pass. At 127 six pass, and graph 2 at the
low rate is undecided at both formats (6-bit storage at shift 2 +0.00 dB
with an interval of -0.15 to +0.20 dB, 4-bit storage at shift 3
+0.55 dB). The two runs took 46.1 and 44.2 minutes with one worker process
each, side by side at low priority.

6. Planted faults
=================

Thirty one-line faults were drawn once across the units. The line of one
(m06) is gone, and one more fault (m31) was added by a later draw of the same
script in the same unit and class. Eight more (m32 to m39) were drawn later
from the UCI units, two each from the UCI mapper and demultiplexer, three from
the UCI writer and one from the UCI store, which holds no datapath line. Four
of the eight are control logic. The lines of two of them (m34 and m35) went
with the demultiplexer's two-cycle path for punctured CSI part 2 beats, and
two more (m40 and m41) were drawn from the demultiplexer in their place, one
control and one datapath. The line of m30 went with the rate recovery's
one-bit-per-stage row-start divider, and m42 was drawn from the same file in
its place. The line of m21 went with the single readout of the CRC and
desegmentation unit, and no fault was drawn in its place. Six more (m43 to
m48) were drawn later for the second decoder core, two from the decoder
dispatch, one from the core queues and three from the per-core CRC and
desegmentation unit. Three of the six are control logic. Eight more (m49 to
m56) were drawn for the compressed soft-buffer storage, three each from the
soft-buffer packer and unpacker and two from the HARQ write-back. Four of the
eight are control logic. Ten more (m57 to m66) were drawn for transform
precoding, eight from the transform deprecoder and two from the pi/2-BPSK
lines of the soft demapper, and five of the ten are control logic. m60 left
the table when a timing change of the butterfly removed its line, so 60
faults are kept in ``dv/mutants/mutants.tsv`` as old text, new text and the test that should
catch each. They are deliberate test bugs. A row whose text moved to another
line with an RTL change keeps its fault and takes the new line number, as
m31 did with the UCI change of the descrambler and m14 and m15 did when the
UCI section of job setup moved to a module of its own, and as m13, m14 and
m15 did again with the soft-buffer fields of job setup and the HARQ table,
and m14 and m15 once more with the transform-precoding fields and parameter
errors of job setup, and m09, m10, m27, m58, m59, m62 and m66 with the
changes of release 1.5.
A row whose line
moved to another file takes that file too, as m37 and m38 did when the UCI
writer was split (m37 in ``alm_uci_segments``, m38 in ``alm_uci_issue``).
``make mutants`` plants each one in its own copy of the RTL under the build
folder, never in the product, and runs its unit test there, beside the
unmutated run of the same test. A fault is judged only once that unmutated
run has passed, and a mutated run stops at its first failing case. In CI
the unmutated runs are taken from the test step, which ran the same tests
on the same sources just before.
A fault that the last results table shows killed by a case in the second
half of its test runs that case alone first. It is killed if the case fails
there and the same case alone passes on the unmutated copy, and otherwise
the whole test runs. A fault is
killed when a test case fails, a bound checker's assertion fails or the
cycle watchdog fires. A build error, a wall-clock time-out or a run that
leaves no results is not a kill.

A survivor is either proved equivalent or waived. A proof is an eqy run in
the same ``make mutants`` run, comparing the mutated module with the
original. A module with interface ports is compared inside a wrapper that
only flattens its ports. Where the two are equal only under a protocol of the
unit's neighbours, the proof is instead a k-induction run of SymbiYosys on
the mutated copy inside a harness of its own, which states that protocol as
assumptions and asserts that the mutated registers equal the original's
wherever they are read. At most two faults may be waived, each with a
reason, and the reasons are kept in ``dv/mutants/dispositions.tsv``.

The faults that survived the first run or left the table are listed in the
next table with their outcome now.

=====  ===========================  ==========================================
Fault  Change                       Outcome
=====  ===========================  ==========================================
m06    seen flags of the layer      removed from the table: the flags and
       demapper cleared every       their reset line are gone, because a
       cycle                        held slot now stands for them
m09    a zero fold value marked     waived: the LLR of a zero fold is 0 with
       negative                     either sign
m14    classification request       killed by job_ctrl
       held high through reset      (reset_after_setup_forgets_the_context)
m15    CRC length 17 in the         killed by job_ctrl
       segmentation decision        (segmentation_boundary, TBS 3824 on graph 2)
m21    readout ready never high     removed from the table: the readout's
                                    ready is now one of an array, one per
                                    decoder core
m23    crc_ok_q set by reset        waived: never read before a CRC result
                                    under the readout protocol
m24    wider cast of the packer's   proved equivalent by eqy on the packer
       fill count                   with flat ports (sat, depth 5)
m30    divider compare shifted the  removed from the table: the row starts
       wrong way                    now divide two quotient bits per stage,
                                    and m42 was drawn from the same file in
                                    its place
m42    row set-up counter counting  killed by rr
       down                         (input_stalls_at_largest_lifting_size,
                                    once the bench bounded the wait of a
                                    packet's first beats)
m34    punctured CSI2 beat's        removed from the table: the second-cycle
       second-cycle flag toggled    flag is gone, because a punctured CSI2
       on any open cycle            beat now passes in one cycle
m35    first cycle of a punctured   removed from the table, for the same
       CSI2 beat sent as CSI2       reason
m36    UCI writer loads the job     proved equivalent in its own harness:
       entry in every state but     the entry is read only in JOB_SPLIT and
       JOB_READ                     JOB_PLACE and cannot change while the
                                    slot is live
=====  ===========================  ==========================================

The faults drawn for the second decoder core and their results are listed
in the next table. The line of m45 is built only with one decoder core, so
m45 runs against the one-core build of the desegmentation bench
(``crc_deseg_one_core``), and the line of m48 was not changed by the
per-core desegmentation. Each fault was killed in the first case of its
test, in a run of ``make mutants`` with these six rows alone: five by an
assertion of a bound checker, and m46 by the bench's watchdog, which fails a
case after 5,000 cycles without a handshake.

=====  ====================================  ====================  =========================
Fault  Change                                Test                  Caught by
=====  ====================================  ====================  =========================
m43    hand-off taken on a valid or a ready  dec_dispatch          a_pool_req,
                                                                   a_order_count
m44    dispatch reset inverted               dec_dispatch          a_order_never_stalls
m45    one-core unpacker offered a CB on an  crc_deseg_one_core    a_take_matches
       order entry or a queued entry alone
m46    done ready in no readout state but    crc_deseg             watchdog
       the CRC wait
m47    a core's fill half never toggled      crc_deseg             a_write_free
m48    CB CRC length taken off the data      crc_deseg             a_job_bytes
       bits of a single-CB job too
=====  ====================================  ====================  =========================

The faults drawn for the compressed soft-buffer storage and their results
are listed in the next table. The six codec faults run against the codec
bench (``sb_codec``) and the two write-back faults against the rate recovery
bench (``rr``). In a first run of ``make mutants`` with these rows and m13
to m15 alone, seven were killed. The unpacker fault m53 survived, because the
bench held the format and shift on the unpacker's ports until the next
start, and in that case a format register loaded in every cycle but the
start holds the same value whenever it is read. The port contract of the
unpacker has it take the format, shift and line count with start alone, so
the bench gained two cases that drive random values on those ports, the
rejected format included, in every cycle without a start
(``pack_fields_only_at_start`` and ``unpack_fields_only_at_start``). m53 is
killed by the second of them. The table gives the check that failed first in
the whole ``make mutants`` run that followed, in which every row was killed or
proved equivalent except the two waived ones.

=====  ====================================  ====================  =========================
Fault  Change                                Test                  Caught by
=====  ====================================  ====================  =========================
m49    rounding bias of shift 2 given to     sb_codec              a_beat_data
       shift 3
m50    6-bit code limit of 30                sb_codec              a_beat_data
m51    gearbox full at two 64-bit words      sb_codec              a_beat_due
m52    a line from the rest emitted only     sb_codec              a_ready_room
       behind a held beat
m53    format and shift loaded in every      sb_codec              a_line_data
       cycle but the start                                         (unpack_fields_only_at_start)
m54    line valid and last held at zero      sb_codec              a_stream_room
       out of reset
m55    write-back sequence advanced only     rr                    soft-buffer bytes
       for skipped CBs                                             (prefetch_and_write_back_errors)
m56    lane mask read one stage past the     rr                    soft-buffer bytes
       end of its pipeline                                         (new_data_random_geometry)
=====  ====================================  ====================  =========================

The mask pipeline of m56 has two stages, so the mutated index lies outside
the array. The simulator reads such an index as zero, every lane is masked,
and the 8-bit soft buffer is written as zeros. The moved rows m13, m14 and
m15 were killed by job_ctrl in both runs, m13 by a_fill_held, m14 by
``cb_stride_every_group_count_and_format`` and m15 by
``segmentation_boundary``.

That whole run of ``make mutants`` used three jobs and ran its own unmutated
tests, without ``MUTANT_BASE``. It took 977 s of wall time and 1,772 s of CPU
on the eight-core machine while other jobs kept it loaded, so it is not
comparable with the CI figures of section 8.

The faults drawn for transform precoding and their results are listed in
the next table. They are deliberate test bugs, planted only in copies of the
RTL. The deprecoder was drawn as a unit of its own, four control and four
datapath lines, and each of its rows runs against the fastest of its unit
benches that reaches the line (``tp_butterfly``, ``tp_engine`` or
``tp_deprecode``). The two pi/2-BPSK rows were drawn, one control and one
datapath, from the candidate lines of the soft demapper whose text names
``bpsk``, a parity (``_odd``) or one of the two distance sums, and run
against the front-end bench (``fe``). In a run of ``make mutants`` with these
ten rows and the moved rows m14 and m15 alone, with two jobs, eleven were
killed and m63 survived.

=====  ===================================  ===================================  ============  ==========================
Fault  Old text                             New text                             Test          Caught by
=====  ===================================  ===================================  ============  ==========================
m57    ``all_free = 1'b0;``                 ``all_free = 1'b1;``                 tp_deprecode  a_idle_owes_none
m58    ``s2_base[0] <= widen(s1_ab_sum);``  ``s2_base[1] <= widen(s1_ab_sum);``  tp_butterfly  radix-2 outputs
                                                                                               (every_radix_and_shift)
m59    ``s2_base[0] <= '{`` (radix 5)       ``s2_base[1] <= '{``                 tp_butterfly  radix-5 outputs
                                                                                               (every_radix_and_shift)
m60    ``mix(s1_p_diff, TwoFifths.im,       ``mix(s1_p_diff, TwoFifths.im,       tp_butterfly  removed, its line gone
       s1_q_diff, -Fifth.im)``              s1_q_diff, +Fifth.im)``                            (killed by radix-5 outputs
                                                                                               before that)
m61    ``if (!rst_n) begin`` (engine read   ``if (rst_n) begin``                 tp_engine     a_budget
       enables)
m62    ``end else if (issue &&              ``end else if (!(issue &&            tp_deprecode  output beat count
       issue_end) begin`` (readout          issue_end)) begin``                                (sizes_bit_exact_and_timed)
       sample count)
m63    ``param.outer[u] = StageW'(u) <      ``param.outer[u] = StageW'(u) <=     tp_engine     proved equivalent
       t;``                                 t;``
m64    ``skip[u]   = StageW'(u) ==          ``skip[u]   = StageW'(u) !=          tp_engine     a_write_order
       stage;``                             stage;``
m65    ``assign sum = ... + ...``           ``assign sum = ... - ...``           fe            a_out_bpsk
m66    ``if (stage_bpsk[Stages-1]) begin``  ``if (stage_bpsk[Stages+1]) begin``  fe            a_out_lanes
       (output lanes)
=====  ===================================  ===================================  ============  ==========================

m63 adds the digit of the current stage to the sequencer's outer mask, which
is read only in ``SEQ_RUN`` and only where a digit's bump is high. The digit
of the current stage is the butterfly's lane, whose skip holds its bump low,
so the mask bit that the mutant adds is never read. eqy compares the mask
registers themselves, which differ, so the proof is a k-induction run of
SymbiYosys in the row's own harness (``sby/alm_tp_sequencer_m63_formal.sv``).
The harness keeps the original masks beside the mutated ones and asserts
that every masked read matches. Its inputs are free, so it assumes no
protocol of the neighbours, and the same harness fails on the unmutated RTL
at its check that the upcoming mask holds the added bit, which shows that it
reads the mutated registers. The moved rows were killed by ``job_ctrl`` again,
m14 by ``cb_stride_every_group_count_and_format`` and m15 by
``segmentation_boundary``. A whole run of ``make mutants`` with two jobs on
the RTL with transform precoding followed, without ``MUTANT_BASE``. Every
row was killed or proved equivalent there except the two waived ones, each
with the same outcome as in the earlier runs, and the run took about nine
minutes of wall time on the loaded eight-core machine. Its table is
``dv/mutants/results.tsv``.

The timing checks of ``uci_map`` and ``top_uci_waits`` were each run once
against copies of the RTL with a delay planted by hand, in the same way as
the table's faults but outside it. The UCI map's bench failed when every
symbol plan without a division was queued one cycle or two cycles later,
when every symbol plan stayed at least 128 cycles in its queueing state, and
when the divisions were widened to 16 quotient bits.
``top_uci_waits`` failed with the output DMA's record request one cycle
later and with the layer demapper's return to the pass state one cycle
later.

The m36 harness sets up and frees slots in tag order. It assumes that setup
writes only a slot that is not ready, which the job-control checker asserts
in simulation, and that a slot is freed only after the UCI writer has
reported its job, which follows from the output DMA proof that no job retires
before its report. The proof is therefore only as strong as those two
properties, and the first of them is checked by simulation, not proved.

The rate-recovery testbench fails a case when no handshake is seen on any of
the unit's ports for 20,000 cycles while a batch of jobs runs. The longest
quiet stretch in the passing cases is about 200 cycles, one memory round
trip. Before this check, m30 (since removed with its line) left the unit
idle and the test ran into the wall-clock limit before its 3,000,000-cycle
watchdog.

7. Formal proofs
================

``make formal`` runs every SymbiYosys job in ``formal/``, ``FORMAL_JOBS`` at
once (``nproc`` by default), each on one core under a time limit
(``FORMAL_TIMEOUT``, 240 s by default, or a job's own ``# limit`` line).
Continuous integration runs them beside the test step, a quarter of the
cores at once with a limit of 480 s, because the test step keeps every core
busy meanwhile. A job passes only
when the solver reports PASS and the number of assertions in its model
equals the ``# asserts`` line of its ``.sby`` file. A time-out or an
undecided result fails. ``FORMAL_ONLY`` may name some of the jobs (such as
``FORMAL_ONLY="alm_uci_out alm_uci_out_progress"``), and only those run. A
name that matches no job fails. Each harness assumes only on its own
inputs, resets once at the start (the decoder-core order harness in any
cycle) and states the sizes it uses. Unbounded jobs use abc pdr, except the
UCI writer's buffer properties and the decoder-core token order, which
k-induction with bitwuzla proves. The bounded jobs of the output DMA and the
UCI writer use bitwuzla, and the write-sharing beat count uses abc bmc3. The
decoder-core cover job uses bitwuzla in cover mode.

The proven properties are listed in the next table.

=========================  ===============================================  ==========================
Job                        Property                                         Mode
=========================  ===============================================  ==========================
alm_cb_buffer              A CB buffer is filled, combined, drained and     unbounded
                           written back in that order, is refilled only
                           after the decoder has released it and its
                           write-back has ended, is free for refill two
                           cycles after that, and carries its fill token
                           to the combiner and into DRAIN once, in order
alm_harq_table             A job's first HARQ fill is acknowledged only     unbounded
                           after every earlier job on its context has
                           reported its write-back, once per request
alm_out_dma                Jobs retire exactly once, in job order, a job    bounded, depth 18
                           with CBs only after its write-back, and every
                           job only after its UCI report
alm_axi_rd_mux             AR carries the granted request, R leaves the     unbounded
                           response slice in order and is routed by RID,
                           RREADY falls only with the slice full, at most
                           16 reads are outstanding, no read is lost or
                           duplicated
alm_axi_rd_mux_progress    A read request is granted within 10 cycles       unbounded
alm_axi_wr_mux             AW carries the granted request, W follows AW     unbounded
                           order from one requester without interleaving,
                           B leaves the response slice in order and is
                           routed by BID, BREADY falls only with the slice
                           full
alm_axi_wr_mux_beats       Every burst on the master side has exactly its   bounded, depth 10
                           AWLEN + 1 beats
alm_axi_wr_mux_progress    A write request is granted within 15 cycles      unbounded
alm_uci_out                A full UCI buffer always holds a segment on its  unbounded
                           way to W and commits it when AW is free; every
                           used segment is filled by one class or queued
                           for its first read, and a class that fills a
                           segment still being read writes only lines the
                           read has passed
alm_uci_out_progress       The UCI writer's input is never blocked for 16   bounded, depth 28
                           cycles, and blocked cycles not spent waiting
                           for the memory stay within the checker's bound
alm_fifo (two tasks)       Data leaves in order, nothing lost or            unbounded
                           duplicated, for both output styles
alm_dec_order              Every CB token handed to a decoder core leaves   unbounded
                           the unpacker once, in hand-off order, with its
                           job, CB, core and skip decision, skipped tokens
                           included; at most six tokens are in flight, so
                           the order FIFO never fills; the core of the
                           oldest token is never held up by its queue or
                           bit buffer, and its entry is offered to the
                           unpacker as soon as it is queued; a committed
                           bit-buffer half is written by its own readout
                           only, is read only while held and is released
                           once, after its CB was taken
alm_dec_order_cover        The environment of alm_dec_order reaches six     bounded, depth 18
                           tokens in flight, a skipped token at the
                           unpacker, both halves of a core held, and a
                           core with two queued entries while the other
                           core holds the oldest token, and a reset with
                           tokens in flight
alm_sb_codec               The soft-buffer unpacker behind the packer       bounded, depth 20
                           returns every line of every CB once, in order,
                           with the read-back of its codes (one lane),
                           takes exactly the CB's beats and ends with its
                           last line
alm_sb_codec_lanes         The same for every lane                          bounded, depth 12
alm_sb_codec_cover         The environment reaches two CBs of different     bounded, depth 22
                           line counts, a value picked in the second CB,
                           each format, and a start of the next CB while
                           the unpacker still gives lines
alm_tp_deprecode           Every beat leaves the transform deprecoder       bounded, depth 32
                           once and in order. A bypass beat leaves
                           unchanged, and each RE of a transform-precoded
                           job as one sample with its symbol's job, pad
                           mark and scale, with last on the job's last
                           sample only. The input side, the engine and
                           the output side each work only on a buffer in
                           its own role, never two on one buffer, and
                           every bank write and read comes from the side
                           that holds the buffer
alm_tp_deprecode_eager     The same with a beat offered and taken in        bounded, depth 40
                           every cycle
alm_tp_deprecode_cover     With a beat offered and taken in every cycle,    bounded, depth 66
                           three symbols of 12 samples leave, followed by
                           a bypass beat
=========================  ===============================================  ==========================

The sizes and environment of the new jobs are as follows.

* ``alm_sb_codec`` connects the packer's beats to the unpacker through a
  FIFO of ten beats, whose output the unpacker may stall. CBs have one to
  five lines in a format and shift drawn at each start, lines enter at one
  per cycle and both units start as soon as the contract allows. One value
  of a chosen lane and CB is followed through, so the proof at depth 20
  covers one lane and ``alm_sb_codec_lanes`` repeats it for any lane to
  depth 12. An unbounded run proved four of the seven assertions in 15
  minutes and did not close. The job may take up to 600 s (``# limit:`` in
  its ``.sby`` file), because it took 113 s on a quiet machine.

* ``alm_cb_buffer`` is built at P = 32 (one lane group) with three buffers of
  66 words. The banks are replaced by a free read port, because no property
  depends on the stored LLRs. The decoder and the write-back read and let go
  only buffers that have entered DRAIN, which the bound checker asserts in
  simulation.
* ``alm_harq_table`` uses eight slots and jobs on HARQ contexts 0 and 1. The
  harness drives the slot table as job control does: jobs are set up and
  retired in order, a job retires only after its write-back, and the HARQ
  manager asks for one job with CBs at a time and reports each job's
  write-back once, after its fill. The wait logic lives in the context
  table, so the HARQ manager is not part of the proof. The harness frees a
  slot when its job retires and sets up the next job in any later cycle. In
  the block, a retired job without CBs can keep its slot until its packet
  ends, and the table sees that slot as not pending, as it sees a free one,
  so the block's sequences are among those of the harness.
* ``alm_out_dma`` uses eight slots, transport blocks of at most 2,048 bits
  and at most two CBs per job. A rejected or written-off job has no CBs. The
  memory answers only bursts whose data it has taken. The depth of 18 cycles
  is reached in about 65 s, where a second job with CBs and a record already
  retires by cycle 13. Deeper runs were not made part of CI because each
  further cycle roughly doubles the time.
* Both progress jobs assume that ARREADY and AWREADY follow a valid address
  within two stalled cycles, that requesters hold a request until it is
  granted, and that while bursts are outstanding one of them completes (RLAST
  or WLAST taken) at least every four stalled cycles. Under these
  assumptions a read request waits fewer than 10 cycles and a write request,
  among the three write requesters, fewer than 15. Both bounds are tight:
  the jobs fail with bounds of 9 and 14. The write bound was 10 with two
  requesters.
* ``alm_axi_rd_mux`` compares the R data of each beat on its first and last
  byte, with ID, RRESP and RLAST in full. Every data bit takes the same path
  through the response slice, and with the whole 256-bit word the proof took
  over three minutes. The unit test compares every bit.
* The response slices leave the read grant bound at 10 cycles, because a
  read's credit still returns at the RLAST handshake on the port.
* ``alm_uci_out`` and ``alm_uci_out_progress`` build the UCI writer and its
  segment and issue modules with segments of two lines (a buffer of eight
  lines) and two bursts awaiting responses. The harness offers beats for the first two jobs only, in job
  order, of any class, with 1 to 16 LLRs each and no more than the class
  has left. A punctured beat is CSI part 2 and takes as many bytes from
  HARQ-ACK. Every job's class sizes (up to 255 bytes each), region start in
  a 4 KB page, reject flag and UCI flag are free and fixed for the run, so
  jobs without UCI, empty classes and page crossings are included. Abort
  marks rise at any time, and any response may be an error. The LLR values
  are held at zero, because no control decision depends on them.
* ``alm_uci_out`` is proven by k-induction of depth 6 with bitwuzla, in a
  few seconds, for any memory timing. Helper properties make it inductive:
  the queue holds at most four segments, each used segment is filled by one
  class or waits in the queue for its first read and is in exactly one of
  these, no two classes fill one segment, the queue holds distinct segments,
  a burst being read was issued and keeps its length within a segment, the
  class that fills a segment being read has written no line the read has not
  passed, a filling segment has room for a line and a queued one holds at
  least one, pending last lines and the held CSI part 2 line belong to an
  active class in a running job, and the class decoded ahead of the input
  skid buffer matches the class its beat carries.
* ``alm_uci_out_progress`` assumes that AWREADY and WREADY follow a valid
  within two stalled cycles and that, while a burst has its WLAST taken and
  no response, a response arrives within four cycles. At depth 28 the bound
  of 16 cycles is proven in about 90 s on the writer that takes punctured
  beats in one cycle (150 to 170 s beside other jobs), and the bound of 15
  was proven in about 140 s on the earlier writer. A bound of 14 fails: a block of 14 cycles ends at cycle 25
  (found at depth 30 with eight jobs and four responses outstanding). The
  proof covers only blocks that end within 28 cycles of reset, and the
  first block can start at cycle 11, so a longer block that starts later is
  not excluded by it. Depth 30 took 215 s at a bound of 17, abc pdr did not
  close a bound of 20 within 10 minutes, and k-induction of depth 20 did
  not close it.
* ``alm_axi_wr_mux_beats`` stays at depth 10. At depth 12 bmc needs about
  three minutes, and pdr did not close the property within two minutes.

* ``alm_dec_order`` is built as shipped: two decoder cores, the order FIFO
  of eight and two entries per core, at P = 384. It contains the decoder
  dispatch and the whole CRC and desegmentation unit with its readout logic,
  CB CRC checkers, core queues and unpacker. Only the packer and the bit
  buffers are replaced, by a free chunk ready and a free read port, because
  no property depends on the output bytes or the stored bits. The CB buffer
  pool offers any token, holds it until it is taken and answers column
  reads at any time. A core takes a token only while idle, reads columns
  and releases the buffer only while copying, and then sends readouts of
  its token, each of columns 0 upwards ending at column 21 at the latest and
  followed by a done that commits or discards it. A token that sent no
  column may be skipped instead, and a token with its skip flag must be.
  Slots give any lifting size and any CB of up to 22 columns of it. Every
  choice of the pool and the cores is free within these rules, so every
  order of finishing, including a later token finishing first, is covered.
* The harness numbers the tokens at the hand-off with 16 numbers, which is
  more than the six that can be in flight, and keeps each token's core, job
  and CB and, after its core's last done, whether it was skipped. The
  properties compare the unpacker's CB against that record. The bit-buffer
  properties use the harness's own record of the half each committed
  readout wrote, set at the commit and cleared at the unpacker's release.
* k-induction of depth 4 closes in about 30 s with helper properties, which
  are proven with the rest: the order FIFO holds one entry for each token
  not yet taken, in hand-off order, and the popped entry names the oldest
  token's core; every such token is held by its core or queued by it, a
  core's tokens in hand-off order with the queued ones first; the queues
  hold their tokens' fields, and a committed entry's half is held; the
  halves held equal the committed entries plus the one being unpacked, the
  newest of them is the one the core did not fill last, and the half being
  filled is free; the readout state follows the columns sent; and the
  unpacker never has more bits left than the columns left in its half hold.
* ``alm_dec_order_cover`` runs the same harness in cover mode to depth 18
  and fails if a cover is not reached. The five covers are reached at
  cycles 3 to 16, in about 30 s. An earlier cover of the oldest token's
  entry waiting one cycle for the unpacker was not reached in 24 cycles, and
  the offer property is now proven with no wait at all.
* Reset can come in any cycle, also with tokens in flight, and resets the
  pool and the cores with the block. The proof says nothing about the
  packer, the CB CRC values or the data in the bit buffers.

The proof was run against copies of the RTL outside the repository, each
with one fault planted by hand, and failed every time, by a failed base case
or an induction that did not close. A bounded run of depth 20 (24 for the
FIFO depth) of the same harness without the helper properties then named
the first property each fault breaks, as listed in the next table. An order
FIFO of four is shallower than the six tokens that can be in flight, so it
fills and holds up the dispatch.

=========================================  ======================  ========
Planted fault                              First property broken   Cycle
=========================================  ======================  ========
dispatch pushes the other core's index     a_oldest_offer          5
into the order FIFO
unpacker pops the queue of the other core  a_take_order            7
a skipped done takes no queue entry        a_oldest_offer          5
readout ready ignores two held halves      a_no_overwrite          16
fill half never toggled                    a_no_overwrite          10
half released at the end of the first      a_release               12
column instead of the CB
order FIFO of four instead of eight        a_order_room            13
=========================================  ======================  ========

Each new property is also written as concurrent SVA in a labelled group at
the end of the unit's bound checker and runs in every simulation that binds
it: ownership and rotation in the CB-buffer checker, the fill wait against
write-back reports in the job-control checker, the retirement sequence in
the output-DMA checker, fairness and work conservation in the two sharing
checkers, and the full-buffer properties and the bound on blocked cycles not
spent waiting for the memory in the UCI writer's checker. The progress bounds themselves are checked only formally,
because the simulated memory has no bounded response time.

The decoder-core order is written as concurrent SVA in pieces: the dispatch
checker compares the order FIFO with a shadow in hand-off order, the
core-queue checker checks that the unpacker takes the entry that the popped
order entry names and each core's entries in order, and the desegmentation
checker that no held half is written and that reads and releases hit held
halves. The bound of six tokens in flight, the token count from the
hand-off to the unpacker as one count, and the two properties of the
oldest token's core span the dispatch and the desegmentation unit, so they
are in a checker bound at the top (``alm_dec_order_sva``), which keeps the
handed tokens in order and compares each take with the oldest. With the
dispatch and core-queue checkers unbound in a copy of the RTL and a wrong
core pushed into the order FIFO, its order assertion failed in
``top_et_bad_crc``.

``alm_tp_deprecode`` builds the deprecoder with its input side, symbol
buffers, output side, locate pipelines and output FIFO as shipped. Three
parts are replaced, because no property depends on the sample values. The
bank RAMs read as zero, the butterfly is left out, and the engine is a free
stand-in that is busy from the cycle after a start until the cycle after its
done, and raises done and its bank enables in any cycle while busy. Every
transform time of the product engine is therefore among the stand-in's
behaviours, but the engine's own sequencing is checked only by its unit
tests and checker. Each of the eight slots holds TP_EN and a size index of 0
or 1 (M_sc = 12 or 24), free and fixed for the run. Jobs arrive in tag
order, one at a time, and a beat is held until it is taken. A
transform-precoded job has one sample a beat and ends with a whole symbol.
Every other input field, the pad marks, scales and last flags included, is
free, and the output may stall in any cycle. The harness numbers the beats
at both ports, follows one beat picked freely and compares it where it
leaves. It also follows the buffer each side works on (the input's open
symbol and its writes in the locate pipeline, the engine's buffer from start
to done, the output's symbol and its reads in flight) and each bank's write
and read enables.

The proofs are bounded and use abc bmc3. A symbol of 12 REs offered in
every cycle leaves its first sample at cycle 24 and its last at cycle 35.
Three such symbols and a bypass beat behind them need 61 cycles, which
``alm_tp_deprecode_cover`` reaches with bitwuzla and a beat offered and
taken in every cycle. It checks reachability from cycle 55 only (``skip``),
because each earlier cycle would cost a solver call. The proofs stop short
of that point because of their run time. ``alm_tp_deprecode`` reaches
depth 32 with free stalls and ``alm_tp_deprecode_eager`` depth 40 without
stalls, in 155 s and 84 s of CPU time, against 126 s for the cover, and
each further cycle adds 20 to 40 s. They cover the first symbol's samples
(all of them only in the job without stalls), bypass beats ahead of a
transform-precoded job, and the buffer roles while the first symbols are
written, transformed and read. A bypass beat behind a transform-precoded
job and a buffer's second turn through the roles are checked only by the
deprecoder's checker in simulation. The proofs say nothing about the sample
values, the TP_SAT flag, a reset after the first cycle, sizes above 24
points or the engine's bank addresses. With the product engine a transform
of 12 points takes about 35 cycles, so three symbols need about 150, and a
cover run with that engine had reached cycle 49 after 10 minutes.

The proof was run against copies of the RTL outside the repository, each
with one fault planted by hand, with ``alm_tp_deprecode_eager`` at depth
40. These are deliberate test bugs and none is in the product.

=============================================  ==================================  =====
Planted fault                                  First properties broken             Cycle
=============================================  ==================================  =====
a bypass beat is taken while samples of a      a_watch_job, a_tp_count, a_tp_pad   14
transform-precoded job are still inside
a symbol is read out with M_sc - 1 samples     a_tp_last                           34
the output hands its buffer back at the        a_output_role                       20
first read instead of the last
=============================================  ==================================  =====

Each property also exists as concurrent SVA in the deprecoder's bound
checker and runs in every simulation that binds it. The checker queues each
symbol at its last RE and compares every sample with the oldest symbol's
job, pad mark, scale and last flag, counting M_sc samples for it
(``a_sample_symbol``, ``a_sample_last``). It keeps the jobs in input order
and requires every beat out to belong to the oldest unfinished job
(``a_job_order``), and it checks that the input, the engine and the output
each work on a buffer in their own role (``a_input_buffer``,
``a_engine_buffer``, ``a_output_buffer``).

CB tokens are proven to pass the buffer pool once and in order (fill to
combine to DRAIN), from the decoder dispatch through the cores to the
unpacker once and in order, and requests and responses to pass the AXI
sharing blocks once. The other token boundaries (front end to CB splitter,
CB splitter to rate recovery, and the packer on to the output DMA) are
checked only by the order assertions of their checkers in simulation.

8. Run time
===========

8.1 CI steps
------------

A CI run (``bash .ci/run``) is allowed 120 minutes and aims at half an hour
on eight cores and about 70 minutes on two. The make targets take their job
count from ``nproc``, each Verilator model is built once and shared by the
runs that use it, and ``.ci/run`` prints the wall and CPU time of every
step. Lint, elaboration, the model's checks and the proofs run one after
another beside the test step, and the other steps run in turn. The figures
below come from one whole run of ``.ci/run`` from a clean clone with an
empty home folder on the eight-core machine, with nothing else running. A
step's time on two cores is estimated as its CPU time over two, and the
total adds the steps' CPU times.

=========  ========  =======  ========
Step       CPU s     Wall s   2 cores
=========  ========  =======  ========
lint       41        48       0.3 min
test       3,341     518      28 min
elab       2         3        0.0 min
model      26        32       0.2 min
coverage   3,558     443      30 min
formal     869       735      7 min
mutants    665       113      6 min
total      8,507     1,079    71 min
=========  ========  =======  ========

The whole run took 18 minutes on eight cores and every step passed. The
estimate for two cores, about 71 minutes, is inside the 120-minute limit
and about at the 70-minute aim. It is taken from CPU times measured with
eight jobs on eight cores, which run slower per job than two jobs on two
cores would, so it is likely high, but it was not measured on two cores.
The run of release 1.4 took 12,061 s of CPU. Its test step of 7,213 s fell
with the harness changes of section 8.7, and the deprecoder proofs and the
reset, tag-wrap and stop-bound folders were added since. The first run of
release 1.5 in section 8.7 took 5,908 s, and the growth from it to 8,507 s
was not traced step by step. The run of release 1.3 took 7,564 s of
CPU. Release 1.4 added the soft-buffer folders (``sb_codec``, ``rr_stop``,
``gate_sb`` and the eight ``top_sb_*`` folders of the regular suite, about
1,000 s of run CPU with their builds on top), more cases in ``rr``,
``job_ctrl`` and ``top_harq_random``, the codec proofs (about 170 s) and
eight planted faults. The rest of the test step's growth from 4,198 s was
not traced folder by folder. The folders at P = 288 and P = 320 run in the test
step only (section 4), and the three-CB recovery runs, the random runs at
P = 96, the full-size decoder unit run, the UCI measurements
(``top_uci_throughput``, ``top_uci_input_stall`` and
``top_uci_stall_sweep``), the UCI soak (``top_uci_soak``) and every rate,
latency and carrier-pace folder of both builds, the soft-buffer ones
included, are in the perf suite. Section 8.7 moved the multi-CB combining
run at P = 320 (``top_harq_multi_cb``) and the multi-CB runs at P = 384
(``top_e2e_large``) there as well.

8.2 Hangs
---------

Every unit testbench fails a case when none of its channels accepts a
transfer for a stated number of cycles, so a hang ends the run at that limit
and not at the cycle watchdog or the wall-clock limit of the run. A channel
is a valid and ready pair or, where the unit has no ready, a strobe (a RAM
enable, the divider's start and done, the decoder's column reads and
responses). The check counts rising edges and logs the longest quiet
stretch of every case. The limits are given in the next table with the
longest quiet stretch of the passing cases in ``make test``.

======================  =============================================  ========  =========
Testbench               Channels                                       Limit     Longest
======================  =============================================  ========  =========
axi_rd_mux              AR and R of both requesters and of the memory  2,000     165
axi_wr_mux              AW, W and B of the three requesters and of     2,000     22
                        the memory
crc_deseg               columns, CRC results and decisions of every    5,000     1,478
                        core, order entries, payload, status
dec_dispatch            pool tokens, order entries                     3,000     339
descrambler             input, tags and output                         2,000     29
fe                      AXI4-Stream input, CB beats, UCI beats, flags  2,000     54
fifo, skid              input and output                               1,000     21
job_ctrl                AXI4-Lite, descriptor AR and R, HARQ fill      5,000     501
                        request, flags, write-back reports, retire
ldpc, ldpc_full         tokens, column reads and responses, releases,  50,000    9,718
                        readout columns, CRC results, decisions
out_dma                 payload, status, UCI reports, AW, W, B,        10,000    1,299
                        retire
ram_1rw, ram_1r1w       enables                                        100       5
and their builds
rr                      CB beats, decoder tokens, HARQ fill, AXI4      20,000    202
                        channels, column responses
seq_div                 start, done                                    1,000     17
tb_helpers              memory port channels, stream                   2,000     201
uci_demux               input and both outputs                         2,000     41
uci_map                 tags                                           2,000     69
uci_out                 UCI beats, job reports, AW, W, B               2,000     216
======================  =============================================  ========  =========

The decoder's limit covers a CB decoded to the iteration limit, during
which no channel moves. The top-level tests have no progress check and end
a hang at their cycle watchdog.

8.3 Test folders
----------------

The whole CI run is held within 45 minutes on eight cores as test folders
are added. On eight cores the test and coverage steps take at least their
CPU time over eight and at least their longest single run. In the run of
section 8.1 the coverage step repeated every run under Verilator at about
1.8 times the CPU time, so every CPU-minute added to ``make test`` cost
nearly three in CI. Since the changes of section 8.6 a top-level run under
coverage takes about half its former CPU time, and the later seeds of the
multi-seed folders are not repeated. The longest folders of one
``make test`` run of the whole suite with two jobs, on the shared eight-core
machine, are given in the next table. CPU seconds are summed over a folder's
seeds. The machine was loaded by other runs, so wall times are inflated by
about half and only the CPU times compare with section 8.1. All 47 runs
passed, in 2,708 s of CPU. The four-CB folders of section 8.1 were added
later and were not part of that run.

======================  =====  ======  ==================================
Folder                  Runs   CPU s   Longest case
======================  =====  ======  ==================================
top_recovery_multi_cb   1      362     ``abort_of_three_cb_jobs``
top_harq_random         3      273     ``random_harq_traffic``
ldpc                    1      269     ``codewords_across_lifting_sizes``
top_e2e_random          4      219     ``random_first_transmissions``
top_abort               1      196     ``abort_one_job_at_random_cycles``
top_e2e_large           1      166     ``multi_cb_noisy``
top_axi_errors          1      143     ``prefetch_read_error``
top_e2e_small           1      137     ``noiseless_eight_iterations``
top_e2e_random_p96      2      134     ``random_first_transmissions``
rr                      1      127     ``every_lifting_size``
descrambler             1      111     ``long_job_far_offsets``
other 26 folders        30     570
======================  =====  ======  ==================================

The unit folders take 782 s of this. In an earlier run without the
progress checks of section 8.2 and the response-ID monitor, on a less
loaded machine, ``descrambler`` took 106 s, ``crc_deseg`` 30 s and
``job_ctrl`` 24 s of CPU, against 111 s, 36 s and 28 s here. The two runs
differ in load as well, so the share of the checks is not measured apart.

``top_uci_corners`` was added after that run. Run alone with
``make test T=top_uci_corners`` it took 209 s of CPU on the shared machine,
and the coverage step repeats it under Verilator. ``top_uci_soak`` runs in
the perf suite, where its ten seeds took 1,542 s of CPU, 125 to 217 s each
(``make perf T=top_uci_soak``).

The two-core and one-core folders were added later. They were run together
with ``top_regs`` by ``make test`` with two jobs on the shared machine, on the
two-core RTL, and all 19 runs passed in 387 s of wall time and 827 s of CPU.
Their CPU times are given in the next table, with the random folders after
their new draws (seeds summed).

=========================  =====  ======
Folder                     Runs   CPU s
=========================  =====  ======
top_dec2_order             1      35
top_dec2_abort             1      42
top_dec2_two_cb            1      181
top_dec2_errors            1      43
top_dec2_reset             1      18
top_one_core_e2e           1      50
top_one_core_harq          1      37
top_one_core_abort         1      97
top_one_core_four_layer    1      51
top_one_core_regs          1      5
top_one_core_order         1      35
top_e2e_random             4      107
top_harq_random            3      123
=========================  =====  ======

``top_dec2_two_cb`` runs at P = 288, because no TB below Zc = 208 has two
CBs. Under Verilator the four ``top_dec2_*`` folders at P = 64 and
``top_one_core_order`` passed in 88 s of wall time and 160 s of CPU with two
jobs (``make test-verilator``), the one-core model's build included and the
two-core model built before.

8.4 Builds
----------

The simulator compiles the design each time a run starts, and these compiles
are not shared. A whole ``top_regs`` run, whose five cases are short, takes
4.6 s of CPU and the shortest unit runs about 2 s (``make test``, the CI run
of section 8.1). Most of that is Python and cocotb starting up, so compiles
take at most about 5 % of the test step. The rest of the test step is
simulation and the Python testbench.

The coverage step builds one Verilator model for each distinct top, set of
file lists, defines and parameters, 24 in all, and every run of that build
uses it. Runs with different parameters or defines never share a model. The
build CPU time of each model is given in the next table, before and after
the two changes below. Both columns come from the runner's build phase, the
first part of ``make coverage``, run alone with two jobs (as
``make coverage-models`` runs it), largely at the same time on the shared
eight-core machine. The RTL of the two columns differed in one
rate-recovery file.

========================  ====  ========  ========
Model                     Runs  Before s  After s
========================  ====  ========  ========
``alm_top`` at P = 64     17    265       264
``alm_top`` at P = 384    2     417       360
``ldpc``                  1     178       100
``fe``                    1     134       58
``rr``                    1     133       67
``job_ctrl``              1     125       37
``descrambler``           1     110       42
``crc_deseg``             1     107       37
16 other unit builds      20    790       117
total                     45    2,258     1,081
========================  ====  ========  ========

The first change compiles Verilator's own runtime files (the kernel, VPI,
DPI, coverage, covergroup and thread support) once per model cache, where
every model compiled them again, at about 40 s of CPU each time. The runtime
objects are kept under a key made from Verilator's version and their exact
compile commands, so a model is only linked with objects compiled the same
way. The second change has Verilator write the C++ of a large model as four
fast and four slow files (``--output-groups 4``) in place of about 140, each
of which started the compiler and read the precompiled header again. The
code compiled and the optimization levels (``-O1`` for fast code, none for
slow code) are unchanged, and ``-march=native`` is not used. Two and one
groups were tried once each on the top at P = 64 and gave no clear further
saving, and they lengthen the longest single compile.

The first model in the table also compiled the runtime, and the two builds
of the top at P = 64 ran at different loads. Built side by side at the same
load, the top at P = 64 took 288 s before and 221 s after in one pair, and
239 s and 178 s in another, runtime included. ``make coverage-models`` on a
quieter machine later built all 24 models in 887 s.
CPU times on this machine rose by up to a third with its load, so single
figures compare only with others taken at the same time.

Ten folders (``top_regs``, ``rr``, ``skid``, ``seq_div``, ``tb_helpers``,
``axi_rd_mux``, both FIFO folders, ``ram_1rw`` and ``ram_1rw_macro``, 12 runs)
were run under ``make coverage`` on the same RTL with the scripts from before
and after the change. The two coverage reports were identical, hit counts
included.

The reference model also memoizes the CRC zero-step matrix, which ``derive()``
rebuilt for every descriptor, and the last 32 scrambling sequences from
py3gpp, which a retransmission asks for again. The CPU times of three pairs
of ``make test`` runs, each pair side by side with the earlier model, are
given in the next table.

====================  ========  ========  ========
Folder                Pair 1    Pair 2    Pair 3
====================  ========  ========  ========
``top_e2e``           64, 59    62, 62    40, 37
``top_harq_combine``  --        115, 105  62, 62
====================  ========  ========  ========

Each cell gives seconds before and after the change. The saving is within
the spread of single runs, so it is not counted in the estimate of section
8.1.

8.5 Scheduling
--------------

After the run of section 8.1 the runners and ``.ci/run`` were changed to
keep every core busy and to end a killed mutant's run early. The runs,
seeds, cases and checks are the same, and the coverage step measures the
same runs. The changes are listed in the next table.

=================  ===========================================================
Target             Change
=================  ===========================================================
``make test``,     Runs start in order of their time limit (``TIMEOUT_S``),
``make coverage``  longest first. Among equal limits the unit runs go
                   first, then the top-level runs at the largest P. Results
                   are printed as runs end.
``make coverage``  A run starts as soon as its own model is built. Builds
                   take two cores each and go ahead of the runs, the top at
                   P = 384 first.
``make mutants``   A mutant's run stops at its first failing case. A
                   survivor runs every case.
``make mutants``   The unmutated runs and the mutants share one pool. The
                   unmutated runs start first, and a mutant is judged once
                   the unmutated run of its test has passed. The mutants
                   start in order of their seconds in the last results
                   table, and a survivor's equivalence proof runs in the
                   pool on one core.
``.ci/run``        Lint, elab, model and formal run one after another beside
                   the test step, and their reports follow those of the long
                   steps. Every step is still timed alone, and the closing
                   time line gives the elapsed time of the whole run.
=================  ===========================================================

A mutant's test runs with cocotb's failure limit set to one case
(``COCOTB_MAX_FAILURES``), and the runner reports the cases left out as not
run after the failure limit. No verdict changes. cocotb seeds each case from
its own name and the run's seed, so the cases before the first failure run
as they do in a whole run, and one failing case is a kill either way.

The decoder mutants were slow because each of them ran the whole ldpc test.
The decoder testbench collects its errors and fails a case only at the
case's end, and every later case still ran after the first had failed. Run
by the old runner with two jobs, m16 and m20 took 283 s and 245 s of CPU and
the unmutated test 264 s, so the mutants do not slow the test. Neither the ldpc
testbench nor the decoder RTL changed between the two CI runs that section
8.1 compares. The seconds of every unit's mutants grew by a similar factor
(1.75 summed over all rows, 1.9 for m26 in the rate recovery), so the
doubling is not the decoder's own. Its cause was not found. m20 fails only
the ninth of the ten cases and m18 the second and longest, so both still
take most of a whole run.

The paired measurements are given in the next table. Each pair was run one
after the other with two jobs on the shared eight-core machine while other
work loaded it, so wall times are inflated and only the two figures of one
row compare.

==============================================  ==========  ==========
Measurement                                     Before      After
==============================================  ==========  ==========
``make mutants M="m16 m20"``, wall              549 s       286 s
``make mutants M="m16 m20"``, CPU               793 s       544 s
``make coverage`` on eleven unit folders, wall  177.5 s     175.1 s
``make coverage`` on eleven unit folders, CPU   312 s       314 s
==============================================  ==========  ==========

The whole ``make mutants`` was run once after the change, with two jobs,
in 815 s of wall time and 1,548 s of CPU. It was not run before the change
on this machine. Counting each mutant that the change stops early at the
CPU of its unmutated test in the same run, the run before the change is
estimated at 2,490 s of CPU, so the change saves about 38 % of the step's
CPU. The whole run gave the outcomes of section 6: 26 kills, the two
proofs of equivalence and the two waived survivors. Its longest runs were
the unmutated ldpc test (251 s), m20 (248 s), m18 (190 s) and the unmutated
rate-recovery and descrambler tests (140 s and 130 s). The descrambler's
unmutated run started last in it, ordered by its five-second mutant, so the
unmutated runs were then moved ahead of every mutant. With that order the
whole run took 830 s of wall time and 1,597 s of CPU, the same within the
load, and every row had the outcome of the committed results table. The eqy
proof of m24 took 97 s on one core. The coverage reports of the eleven
folders were identical before and after, hit counts included. With two jobs
a build takes both cores, so that subset shows no gain. A run's own check of
its shared model, a Verilator call that finds nothing to rebuild, took
0.007 s.

Python and cocotb start in about 1 s of CPU for each run (an import of
cocotb, cocotbext-axi, NumPy and py3gpp took 1.05 s), which is about 1 % of
the test step over its 56 runs, so start-up was left as it is. The test
step runs nothing twice. The unmutated runs of ``make mutants`` repeat ten
unit tests of the test step (655 s of CPU in the run above), and were kept
then so that ``make mutants`` judges its mutants on its own. CI now takes
them from the test step (section 8.6), and ``make mutants`` without
``MUTANT_BASE`` still runs them itself.

In the run of section 8.1 lint, elab, model and formal took 363 s of wall
time and 393 s of CPU one after another, most of it formal on one core.
Beside the test step they add their CPU to that step, about 50 s on eight
cores. The new ``.ci/run`` was checked with make, apt-get and pip replaced
by stand-ins that sleep, use CPU or fail. The whole ``.ci/run`` was not run
on the shared machine.

The gain of the new order on eight cores was estimated by a list schedule
of measured CPU seconds, since the shared machine could not give eight
free cores. The seconds of the test step come from one whole ``make test``
with the new runner and two jobs, in which all 56 runs passed in 2,535 s of
wall time and 5,133 s of CPU, about a fifth more than the CI run of section
8.1. The mutant step uses the per-run CPU of the whole ``make mutants``
above, with each stopped mutant counted at its unmutated test's CPU for the
old runner. The coverage step uses the build CPU of section 8.4 and the
test step's seconds scaled by 0.88, the ratio of run CPU under Verilator to
run CPU in the simulator that the CI run of section 8.1 gives once the
builds are taken off, so its figures are the roughest. A build is counted
at half its CPU on its two cores. The results are given in the next table.

=========  ===========  ===========  ===========  ===========
Step       Old order,   New order,   Old order,   New order,
           8 cores      8 cores      2 cores      2 cores
=========  ===========  ===========  ===========  ===========
test       861 s        760 s        2,622 s      2,574 s
coverage   580 s        558 s        1,936 s      1,897 s
mutants    540 s        279 s        1,225 s      768 s
=========  ===========  ===========  ===========  ===========

On eight cores the test step is then bound by its longest runs and by the
late start of the rate-recovery unit run, whose limit is 400 s. Scaled to
the run of section 8.1, the test step would take about 626 s, the coverage
step 534 s and the mutant step 428 s, and the short steps would add about
50 s to the test step, so the whole run would take about 1,640 s (27
minutes) against 2,465 s. On two cores the steps are bound by their CPU.
The mutant step's CPU falls by about 38 %, from 3,062 s to about 1,900 s,
which brings the two-core estimate of section 8.1 from 92 to about 83
minutes. These are estimates until the next whole CI run measures them.

8.6 CPU time
------------

After the run of section 8.1 the flow was changed again to bring a whole
run's CPU time towards 8,400 s, which is 70 minutes on two cores. The
simulator runs the same test folders, seeds and cases, the proofs and
mutant rows are the same, and coverage is still measured over the regular
suite against the targets of section 4. The changes are listed in the next
table.

=================  ===========================================================
Target             Change
=================  ===========================================================
``make coverage``  The top-level builds make only the top's own signals
                   public (``--public-depth 1`` in place of
                   ``--public-flat-rw``), since the top-level tests use only
                   the top's ports. The unit builds keep every signal public,
                   because the job-control test reads signals inside its unit.
``make coverage``  The multi-seed folders run only the seeds listed in
                   ``dv/coverage_seeds.txt`` (section 4).
every simulation   The clock toggles in cocotb's C++ layer instead of a
                   Python task.
every simulation   The scrambling sequences from py3gpp are kept for each
                   ``c_init``, longest first, in memory and in
                   ``build/vectors``, where later runs of the same sources
                   find them. A shorter request takes a prefix.
``make mutants``   With ``MUTANT_BASE``, which ``.ci/run`` sets to the test
                   step's build folder, an unmutated run is taken from the
                   test step if every seed passed there and no file under
                   ``rtl/``, ``dv/`` or ``tools/`` changed after it.
``make mutants``   A fault whose last killing case lies in the second half of
                   its test runs that case alone first (section 6).
=================  ===========================================================

A sampling profile of one ``top_e2e`` run in the simulator put about 55 % of
its CPU time in the simulator and the rest in Python, mostly cocotb's
scheduler and the AXI models. py3gpp's scrambling sequence took 5.5 %, its
LDPC encoder 3 % and the Python clock 4.5 %. In the ``ldpc`` unit test the
simulator took about 40 %, the clock 6 % and the progress check of section
8.2 another 6 %. The reference model took 1.5 % of ``top_e2e`` and 4.4 % of
the ``ldpc`` test. Four of the simulator's own options were tried as well
and saved nothing (Tools, section 3).

The paired measurements are given in the next table. Each pair ran side by
side, one job each, on the shared eight-core machine, so only the two
figures of one row compare. The coverage runs are of ``top_e2e`` with the
coverage options of ``make coverage``.

================================================  ==========  ==========
Measurement                                       Before      After
================================================  ==========  ==========
Top-level coverage model at P = 64, build CPU     227 s       200 s
``top_e2e`` under coverage, all signals public    40 s        22 s
against the top's own, CPU
``top_e2e`` under coverage, Python against        21 s        19 s
C++ clock, CPU
``top_e2e`` and ``top_regs`` in the simulator,    41 s        39 s
Python against C++ clock, CPU
================================================  ==========  ==========

Both ``top_e2e`` coverage runs of the first change held the same 4,206
points. Nine were hit only with every signal public and three only with the
top's own. They lie in loops and chains of ``if`` in combinational blocks,
whose evaluations the two builds schedule differently, and in branches taken
in the first cycles before reset, whose random values differ between the two
builds. The two clocks gave the same hit points and 64 different hit counts.

The eight multi-seed folders were run under ``make coverage`` with two jobs,
first with all 24 runs and the earlier scripts, then with the runs of
``dv/coverage_seeds.txt`` and the new scripts. Their runs took 852 s of wall
time summed over the runs before and 223 s after. In the first of these runs
the later seeds of the four unit folders hit no point that their seed 1
misses. Each later seed of the four top-level folders hit 31 to 90 points,
checkers included, that its seed 1 misses, so their data was merged with the
whole coverage run of section 4.3. Six of those seeds added one line and one
branch to the run's figures, both the default arm of the state case of the
CRC power unit (``alm_crc_power``), which only a random start state reaches,
before reset. Seed 2 of ``top_uci_noiseless``, the shortest of the six, was
added to the list, and with it the figures and the list of missed lines and
branches are the same as with every seed.

The whole ``make coverage`` of section 4.3 ran with two jobs in 1,105 s of
wall time and 2,087 s of CPU, with the two top-level models already built
by a first attempt of the same run in 279 s (P = 384) and 158 s (P = 64) of
CPU. Seed 2 of ``top_uci_noiseless`` added about 13 s. The step therefore
takes about 2,540 s of CPU where the run of section 8.1 took 4,927 s. The
same step with the earlier scripts was not run again on the current RTL,
so the effect of the first change on the whole run's figures is not
measured apart. The figures of section 4.3 meet every target.

The whole ``make test`` ran afterwards with two jobs. All 73 runs passed, in
1,673 s of wall time and 3,447 s of CPU. It found the scrambling sequences
that the coverage run had left in ``build/vectors``, which in CI is the other
way round. The run of section 8.5, with fewer folders and a heavier load on
the machine, took 5,133 s, so the two do not compare, and the saving of the
test step is taken from the pairs above.

Ten rows of the mutant table (m11 to m17, m19, m20 and m39, of the job and
decoder units) were run with one job, first with the earlier runner, then
with the new one and ``MUTANT_BASE`` pointing at the whole ``make test``
above. Every row was killed in both runs. The first run took 767 s of wall
time and 764 s of CPU, the second 114 s and 122 s. The second run took the
unmutated runs of ``ldpc``, ``job_ctrl`` and ``axi_rd_mux`` from the test
step, and m20 failed ``reset_in_traffic`` alone in 14 s, where its whole run
had taken 253 s. m15 failed ``segmentation_boundary`` alone in 2 s. The load
differed, because the rows that neither change touches took 1.7 times as
long in the first run.

The estimate for a whole CI run takes the step times of section 8.1 and
applies the measured ratios, since the step times measured here ran at other
loads. The coverage step of section 8.1 spent about 1,081 s on builds
(section 8.4) and 3,846 s on runs. Shared out by the runs' CPU in the whole
``make test`` above, the top-level runs still made take 54 % of the run CPU,
the unit runs still made 28 % and the seeds left out 18 %. With 0.55 for the
narrower public signals and 0.9 for the clock on the top-level runs, 0.88
for the top-level builds and no change for the unit runs and builds, the
coverage step falls from 4,927 s to about 3,100 s. The test step falls by
about 5 %, the clock pair's saving, to about 5,600 s. The mutant step loses
the unmutated runs, about 470 s of CPU in the test step above and so about
800 s at the load of section 8.1, and about 230 s of m20, which leaves about
800 s. With formal, model, lint and elab unchanged, a whole run would take
about 10,100 s of CPU, about 84 minutes on two cores, against 111 minutes
before. That is inside the 120-minute limit but above the 70-minute aim. The
next whole CI run measures it.

The remaining CPU time is mostly the simulator and cocotb's scheduler in
the top-level runs of the test step. The per-cycle monitors of the
testbenches (the response-ID checker, the port log and the progress check)
still sample every rising edge, and the AXI models of cocotbext-axi wake
every cycle. Neither was changed.

8.7 Release 1.5
---------------

The last whole CI run before release 1.5 took 2,102 s of wall time and
15,820 s of CPU on eight cores. Its step times were not kept, so they are
estimated from the shares of section 8.1: about 9,460 s for the test step,
4,150 s for coverage, 870 s for formal, 1,190 s for mutants and 150 s for
the short steps. The aim is at most 10,000 s of CPU on eight cores, about
85 minutes on two, and about 8,500 s for the folders of release 1.4, so
that the deprecoder bench and the transform-precoding folders fit beside
them. The changes are listed in the next table.

=================  ===========================================================
Target             Change
=================  ===========================================================
``make formal``    The proof jobs run side by side, ``FORMAL_JOBS`` at once
                   (``nproc`` by default), and their results are printed in
                   the order of the list.
every simulation   py3gpp's lifted base graphs and encoder sub-matrices are
                   kept per graph and Zc, the CRC zero-step matrices are
                   multiplied on bit masks, the port monitors look up their
                   signals once per run, and assertions are rewritten only
                   in the test modules. Stimulus and checks are unchanged.
``make test``      ``top_dec2_two_cb`` runs three abort trials in place of
                   six (two of one job, one of every slot), and ``top_abort``
                   four triggers in place of six (random, input end, output,
                   random).
``make test``,     ``top_harq_multi_cb`` (P = 320) and ``top_e2e_large``
``make coverage``  (P = 384) run in the perf suite. The README, section 3,
                   names the regular folders that run the same paths.
=================  ===========================================================

The simulator compiles and elaborates the top at P = 64 in about 0.1 s
(a lint-only run), and a whole ``top_regs`` run takes 2 to 3 s of CPU,
so a shared simulator build would save at most a second or two per run.
Its cache option saved nothing (Tools, section 3), and simulator builds are
not shared. The Verilator builds of the coverage step were already shared
by configuration.

Halving the job counts of the random traffic folders was tried and
dropped. With 28 jobs ``top_harq_random`` seed 1 drew only 8
retransmissions against the 9 its check requires. ``top_e2e_random`` with
15 jobs and ``top_uci_random`` with 8 passed every seed, in 36.9 s and
20.3 s of CPU against 77.2 s and 44.7 s, but their seed-1 runs under
``make coverage``, together with the shortened ``top_abort``, hit 24 lines,
30 branches and 12 cover points fewer than the same three runs before (UCI
puncturing and segments, base-graph sets and the decoder's table package
among them), so both keep their counts.

Every run was measured with ``make test`` or the runner it calls, as CPU
seconds from ``times.tsv``, on the shared eight-core machine while other
work ran on it. Before the changes, 39 folders (62 runs, the longest of the
regular suite) took 1,927 s of CPU with two jobs. The changed folders and
13 unchanged ones were then run twice side by side, one job each, once from
the tree before the changes and once after, so that both saw the same load.
The results are given in the next table, in CPU seconds summed over seeds.

=========================  =====  ========  ========  ==============================
Folder                     Runs   Before    After     Change
=========================  =====  ========  ========  ==============================
top_dec2_two_cb            1      104.9     68.6      three trials, harness
top_abort                  1      69.2      46.6      four triggers, harness
top_e2e_random             4      77.2      66.4      harness
top_harq_random            3      70.0      61.9      harness
top_harq_errors_four_cb    1      142.6     123.2     harness
top_uci_corners            1      94.1      93.9      harness
top_axi_errors             1      46.4      42.2      harness
top_sb_harq                1      45.0      46.0      harness
top_e2e_small              1      34.6      30.6      harness
top_four_layer             1      29.7      27.6      harness
top_e2e                    1      14.9      13.2      harness
ldpc                       1      65.0      63.5      harness
rr                         1      57.7      56.3      harness
crc_deseg                  3      51.7      49.1      harness
descrambler                1      43.7      43.8      harness
total                      22     946.7     832.9
=========================  =====  ========  ========  ==============================

The 13 unchanged folders fell from 772.6 s to 717.7 s, by 8.9 % at the top
level and 2.5 % in the unit benches. ``top_sb_harq`` and ``descrambler`` rose
slightly, which shows the spread of single pairs on a loaded machine.
``top_harq_multi_cb`` took 147.4 s
and ``top_e2e_large`` 60.0 s in the regular suite, and 115.7 s and 54.5 s
in ``make perf`` afterwards. Every run listed passed.

With two jobs the 17 proofs of ``make formal`` took 162 s of wall time and
280 s of CPU, all passing. Their own times add up to 316 s and the longest,
``alm_harq_table``, took 55 s, so on eight cores the step takes about a
minute where it took 788 s one after another. Its CPU does not change.

The shortened ``top_abort`` was run under ``make coverage`` alone, and so
was the earlier version, with the same RTL. Both hit 3,929 of 4,491 lines
and 2,124 of 2,596 branches, with the same count in every file. The
shortened run missed one cover point that the earlier one hit
(``c_token_waits_copy`` of the dispatch checker), which ``dec_dispatch`` and
``top_dec2_abort`` hit in a coverage run of their own. ``top_dec2_two_cb`` is
not part of the coverage step, and its check that a skipped CB ends beside
an older CB of its job still passed with three trials.

The whole CI run was not measured after the changes, and the following
figures are estimates. Applying each folder's measured ratio, or 0.911 for
an unpaired top-level folder and 0.975 for an unpaired unit bench, the 39
folders fall from 1,927 s to about 1,544 s (20 %), and the short folders
not measured fall by about 7 %, so the test step falls by about 17 %.
The coverage step keeps its builds, about a third of it, and its runs fall
by about 12 %, so it falls by about 8 %. Formal, mutants and the short
steps do not change. Scaled from the estimated step times above, a whole
run would take about 13,900 s of CPU on eight cores. That is above the
10,000 s target and the 8,500 s aim.

The same 39 folders took about a third of the CPU that the tables of
section 8.3 give for them, and the whole test step of section 8.1 took
about twice the CPU of the two-job run of section 8.6. CPU seconds on eight
busy cores are therefore far higher than on two, and a run on two cores
may take much less than its eight-core CPU over two. That was not
measured. The rest of the test step is mostly the P = 288 and P = 320
folders, which carry the multi-CB paths that no smaller build reaches, and
the top-level runs at P = 64.

A whole CI run was then made on the RTL of release 1.5, with the
deprecoder's bench, its top-level folders, its proofs and its planted faults
in it, from a clean clone with an empty home folder on the eight-core
machine with nothing else running. It passed every step in 749 s of wall
time and 5,908 s of CPU, inside the 10,000 s target, so the estimate above
was far too high. The CPU of each step is given in the next table.

=========  ========
Step       CPU s
=========  ========
test       2,456
coverage   2,353
formal     548
mutants    499
lint       26
elab       2
model      22
total      5,908
=========  ========

The test step took about a third of its release 1.4 CPU, mostly from the
changes of the harness above, whose gain on an idle machine is larger than
the pairs measured on the loaded one showed. A two-core run was not made,
and its time is estimated as the CPU over two.
