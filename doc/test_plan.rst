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

==================  =========================================================
Test                Scope
==================  =========================================================
fifo, skid,         common blocks
seq_div, ram
job_ctrl            registers, ring fetch, derived parameters, parameter
                    errors, HARQ classification, retirement, descriptor read
                    errors with RESUME and SKIP
descrambler         descrambler alone, jump-ahead across the offset range
fe                  layer demapper to CB splitter: every modulation, one and
                    two layers, zero scale, clip levels, short and long
                    packets, backpressure
rr                  rate recovery, CB buffers and HARQ manager against the
                    model's circular buffer and soft-buffer memory
ldpc                decoder against the bit-exact model, cycles per iteration
crc_deseg           CB CRC at every lifting size, TB CRC, payload packing
out_dma             payload bursts, strobes, 4 KB splits, records, errors
top_regs            register access through the top, first cycle after reset
top_e2e_small       top level at P = 64: noiseless TBs of both graphs at
                    every modulation, RV and layer count, noisy TBs, jobs
                    in flight with AXI and stream backpressure, short and
                    long packets, parameter errors, zero scale, register
                    writes in flight, reset in mid-traffic
top_e2e_large       top level at P = 384: TBs of two and three CBs with two
                    E sizes, noisy multi-CB TBs, segmentation rejections
top_e2e_random      top level at P = 64 and 96 (``top_e2e_random_p96``):
                    random TB shapes, noise, decoder settings, ring sizes,
                    memory latency and backpressure, on fixed seeds
top_harq_combine    top level at P = 64: TBs that fail their TB CRC at RV0
                    and pass after combining, on both graphs at a low and a
                    high rate, with a modulation change and a limited buffer
                    that the retransmissions wrap, each job's soft-buffer
                    write-back compared with the model
top_harq_random     top level at P = 64: random HARQ traffic on 18 contexts
                    with random RV orders, NDI toggles, NEW_CTX reuse,
                    limited buffer on and off, eight jobs in flight and
                    random memory latency and backpressure, each job's
                    soft-buffer write-back compared with the model
top_lifting_sweep   top level at P = 384 (perf suite): noiseless TBs at all
                    51 lifting sizes on both graphs, decoded in one
                    iteration, and with early termination in one or two
top_scr_offset      top level at P = 64: SCR_OFFSET from 0 to 2^24 - 1 on
                    noiseless and noisy TBs and on retransmissions
top_throughput      decoded payload rate at Zc = 384 against the targets
top_latency         last input beat to last record at Zc = 384, at carrier
                    pace against the target and at full rate
==================  =========================================================

Folders marked ``SUITE = perf`` in their ``test.cfg`` take longer than the
per-landing budget and run under ``make perf`` instead of ``make test``.

3. Directed cases
=================

The corner cases and review cases are listed in the next table with the test
that carries each. A case whose test is not yet written is marked so.

=================================================  ==============================================
Case                                               Test
=================================================  ==============================================
Smallest lifting sizes with fillers on graph 2     rr, ldpc, top_e2e_small
Limited buffer with k0 wrapping                    rr, top_e2e, top_harq_combine, top_harq_random
Retransmission changing the modulation order       rr, top_e2e, top_harq_combine, top_harq_random
NDI toggle on a context holding stale data         rr, top_e2e, top_harq_random
One layer at zero SINR (scale 0)                   fe, top_e2e_small
N_RE < C rejected, followed by a good job          job_ctrl, top_e2e_large
Context reuse with equal NDI and NEW_CTX           job_ctrl, top_harq_random
RV0 failure passing after combining                top_harq_combine
Every lifting size on both graphs, noiseless       top_lifting_sweep (perf)
SCR_OFFSET from 0 to 2^24 - 1                      descrambler, top_scr_offset
Descriptor read error, RESUME and SKIP             job_ctrl
Payload starting 32 to 512 bytes below 4 KB        out_dma
Write-back error with a queued retransmission      job_ctrl, rr
Abort in mid-job, later jobs bit-exact             rr, out_dma; top: not yet
Reset in mid-traffic, access in the first cycle    top_regs, top_e2e_small
=================================================  ==============================================

4. Cover points
===============

The cover points are: every modulation with one and two layers; both base
graphs at the smallest and largest lifting size and one in each lifting set;
every RV with and without limited buffer; repetition (E larger than
Ncb - F); a CB boundary inside an output beat; each record flag set at least
once; a scoreboard stall in the decoder; a HARQ fill that waits for an
earlier job's write-back; every AXI error case of the error table.

5. Measurements
===============

The payload rate is measured by ``make perf`` at P = 384 on base graph 1
with Zc = 384, for four TBs of eight CBs (TBS 67,368) in 256-QAM on two
layers, with eight fixed iterations, a 200-cycle memory latency on reads and
writes, and input at one beat per cycle. The SNR of each TB lies near the
decoding threshold, and payloads and records are compared bit-exact with the
model. The rate is the payload bits over the cycles from the first input
beat to the last record's write response, at 320 MHz. The results are given
in the next table.

=========  ========  ========  =========  =========
Code rate  E per CB  Cycles    Rate       Target
=========  ========  ========  =========  =========
0.90       9,392     34,199    2.52 Gb/s  2.0 Gb/s
1/3        25,344    120,252   0.72 Gb/s  0.4 Gb/s
=========  ========  ========  =========  =========

The run takes about 20 minutes of simulation, which is why it is kept out of
``make test``.

The latency is measured by ``make perf`` in the same build, for one TB of
four CBs (TBS 33,672) in 16-QAM on two layers at rate 1/3 (E = 25,344 per
CB), with eight fixed iterations, early termination off and a 200-cycle
memory latency. The SNR is 4.0 dB, near the decoding threshold, where one
of the four CBs passes its CRC in the model. The payload and record are
compared bit-exact with the model, including each CB's iteration count. The latency runs from the TB's last input beat to the
write response of its record. At carrier pace the input carries one RE every
3.5 cycles, which is the RE rate of one 100 MHz carrier at 30 kHz spacing at
320 MHz. Only the carrier-pace figure is held to the target. The results are
given in the next table.

==============  ============  ===============  ============
Input pace      Input cycles  Latency          Target
==============  ============  ===============  ============
carrier pace    44,348        4,289 cycles     8,000 cycles
full rate       12,751        5,786 cycles     reported only
==============  ============  ===============  ============

At full rate a CB's input takes about 3,170 cycles in 16-QAM, less than the
3,760 cycles per CB that the decoder took at rate 1/3 in the throughput run.
By that estimate the front end is one to two CBs ahead when the last beat
arrives, not three. The full-rate figure of about 15,000 cycles given in
Architecture, section 12 assumes the full queue of three CBs, which would
need a longer TB or 256-QAM input. Neither case was run. The latency run
takes about 10 minutes.
