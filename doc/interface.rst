.. ============================================================================
.. interface.rst : ports, registers, memory formats and arithmetic
.. ============================================================================

==========================================
Almondsbury-PUSCH interface specification
==========================================

1. Overview
===========

The Almondsbury-PUSCH decodes the 5G NR uplink shared channel for one codeword
on one to four layers. Software posts one 128-byte descriptor per transport
block (TB) in a ring in memory and advances ``RING_TAIL``. The block fetches
the descriptor, takes the TB's resource elements (REs) from the AXI4-Stream
input, decodes every code block (CB), writes the decoded payload and a
completion record through the AXI4 master, and raises the interrupt. Where
the descriptor carries uplink control information (UCI) multiplexed on the
PUSCH, the block also writes the descrambled LLRs of HARQ-ACK, CSI part 1
and CSI part 2 to memory for a UCI decoder outside the block.

Every number that a testbench needs to predict the block's outputs is given
in this document. The reference model in ``dv/model`` implements it.

2. Ports
========

There is one clock and one synchronous active-low reset. Every port is
sampled on the rising edge of ``clk``, and every output is driven from
registers, with no combinational path from an input port. The ports are
listed in the following table.

=====================  =====  =====  ============================================
Port                   Dir    Width  Description
=====================  =====  =====  ============================================
clk                    in     1      block clock, 320 MHz in the reference flow
rst_n                  in     1      synchronous reset, active low
s_axil_aw*             in     12     AXI4-Lite write address (awaddr, awprot,
                                     awvalid, awready)
s_axil_w*              in     32     AXI4-Lite write data (wdata, wstrb, wvalid,
                                     wready)
s_axil_b*              out    2      AXI4-Lite write response (bresp, bvalid,
                                     bready)
s_axil_ar*             in     12     AXI4-Lite read address (araddr, arprot,
                                     arvalid, arready)
s_axil_r*              out    32     AXI4-Lite read data (rdata, rresp, rvalid,
                                     rready)
m_axi_aw*              out    40     AXI4 write address (awid, awaddr, awlen,
                                     awsize, awburst, awcache, awprot, awvalid,
                                     awready)
m_axi_w*               out    256    AXI4 write data (wdata, wstrb, wlast,
                                     wvalid, wready)
m_axi_b*               in     2      AXI4 write response (bid, bresp, bvalid,
                                     bready)
m_axi_ar*              out    40     AXI4 read address (arid, araddr, arlen,
                                     arsize, arburst, arcache, arprot, arvalid,
                                     arready)
m_axi_r*               in     256    AXI4 read data (rid, rdata, rresp, rlast,
                                     rvalid, rready)
s_axis_tdata           in     64     samples of two layers (section 5)
s_axis_tuser           in     16     scales of the same two layers
s_axis_tlast           in     1      last beat of the TB
s_axis_tvalid          in     1      stream valid
s_axis_tready          out    1      stream ready
irq                    out    1      level interrupt
=====================  =====  =====  ============================================

The AXI4 master uses 4-bit IDs, INCR bursts of 32-byte beats (``awsize`` and
``arsize`` = 5), ``cache`` = 0011 and ``prot`` = 000. The IDs are given in the
next table. Responses of one ID return in order, as AXI4 requires.

====  ==================================================
ID    Use
====  ==================================================
0     descriptor reads
1     HARQ soft-buffer prefetch reads
2     HARQ soft-buffer write-back
3     payload and completion-record writes
4     UCI LLR writes
====  ==================================================

At most 16 read bursts are outstanding, and at most four write bursts have
their address raised on AW and their WLAST not yet taken. No burst crosses a
4 KB boundary and no burst is longer than 16 beats. The W channel carries the
bursts in AW order, and each burst's data is complete in the block before its
AW is raised, so WVALID rises at most one cycle after the later of the AW
handshake and the previous burst's WLAST, and stays high to WLAST unless
WREADY is low. For a UCI burst, WVALID can rise up to 13 cycles later when it
follows UCI bursts that a write error or an abort stopped (section 6.9),
because the rest of a stopped burst whose first line was already read is read
out first, one line a cycle.

2.1 Reset
---------

From the first rising edge of ``clk`` at which ``rst_n`` is low, every valid
and ready output is low and ``irq`` is low until reset ends. All sequencing
state returns to its reset value. RAM contents are not cleared. After
``rst_n`` rises, the register port takes accesses from the second cycle on,
so an access offered in the first cycle is taken at the second rising edge.

A reset discards every job in flight without records, including the CBs
held by a decoder core, in a core's queue of decoded CBs or in the order of
dispatch. The AXI4 memory, the stream source and the AXI4-Lite master must
be reset with the block, or be idle at the first edge of the reset. A read
response, a write response or a stream beat left over from before the reset
would be taken as new, and an AXI4-Lite access whose response has not been
taken by that edge never receives one. The HARQ context table is cleared, so
every context is invalid after reset.

2.2 Memory responses
--------------------

Every read and write response that the AXI4 master receives is judged by the
same rule. A response is an error when bit 1 of RRESP or BRESP is set
(SLVERR or DECERR), and OKAY and EXOKAY are success. The block issues no
exclusive access, so EXOKAY is taken as OKAY. A read burst is an error when
any of its beats is an error, whatever the other beats return, and its data
is then not used. The outcome of an error is given with each access: in
section 3.1 for descriptor reads, in section 6.5 for HARQ prefetch and
write-back, and in section 6.7 for payload and record writes.

3. Registers
============

The registers sit on the AXI4-Lite port in a 4 KB space. Each register is
32 bits wide. A write takes effect only when all four ``wstrb`` bits are set;
a write with other strobes is answered OKAY and ignored. Unmapped addresses
read as zero and ignore writes. Bits outside the listed fields, ``RESUME``,
``SKIP`` and the write-only ``ABORT`` read as zero. Every access is answered
OKAY. A write is taken at the later of its AW and W handshakes, and a read at
its AR handshake. A read taken at the same edge as a write to the same
register returns the value before the write. The register map is given in
the following table.

======  ================  ======  ============  ========================================
Offset  Name              Access  Reset         Fields
======  ================  ======  ============  ========================================
0x000   ID                RO      0x414C4D02    identification
0x004   CTRL              RW      0             [0] ENABLE, [1] RESUME (write 1),
                                                [2] SKIP (write 1)
0x008   STATUS            mixed   0             [0] BUSY RO, [1] HALTED RO,
                                                [2] DESC_ERR W1C, [3] RECORD_ERR W1C,
                                                [11:8] JOBS RO
0x00C   IRQ_STATUS        W1C     0             [0] DONE, [1] DESC_ERR, [2] RECORD_ERR
0x010   IRQ_ENABLE        RW      0             [2:0] enables for IRQ_STATUS
0x014   RING_BASE_LO      RW      0             [31:7] ring base address bits 31:7
0x018   RING_BASE_HI      RW      0             [7:0] ring base address bits 39:32
0x01C   RING_SIZE         RW      0             [15:0] descriptors in the ring
0x020   RING_TAIL         RW      0             [15:0] producer index
0x024   RING_HEAD         RW      0             [15:0] next descriptor to fetch
0x028   COMPLETED_COUNT   RO      0             [31:0] jobs retired, wraps
0x02C   ABORT             WO      \-            [15:0] INDEX, [31] ALL
0x030   LLR_CLIP          RW      127           [6:0] LLR saturation level
0x034   MS_OFFSET         RW      1             [3:0] min-sum offset
0x038   CONFIG            RO      build         [9:0] P, [15:12] JOB_SLOTS,
                                                [23:16] HARQ_CTX, [27:24]
                                                DEC_CORES
======  ================  ======  ============  ========================================

The fields behave as follows:

* ``CTRL.ENABLE`` allows descriptor fetch. Clearing it stops further fetches;
  jobs already fetched complete. A descriptor read can still start at the
  edge that takes the write that clears ``ENABLE``, and none starts later.
  Its address reaches the AR channel at the next edge, or at the one after
  when a HARQ prefetch read is granted first, and later only while ARREADY is
  low or 16 reads are outstanding.
* The block fetches descriptor ``RING_HEAD`` whenever ``ENABLE`` is set,
  ``HALTED`` is clear, ``RING_HEAD`` differs from ``RING_TAIL``, ``RING_SIZE``
  is not zero and a job slot is free. ``RING_HEAD`` then advances by one,
  modulo ``RING_SIZE``, when the descriptor's read completes without error.
* ``RING_TAIL`` may be written at any time. Software must keep it below
  ``RING_SIZE``. Writes to ``RING_BASE_*``, ``RING_SIZE`` and ``RING_HEAD``
  while ``ENABLE`` is set are ignored. A write to ``RING_HEAD`` is also
  ignored while a descriptor read is outstanding, so software clears
  ``ENABLE`` and waits for ``BUSY`` to clear before it moves ``RING_HEAD``.
* ``CTRL`` is written as a whole, and ``ENABLE`` takes bit 0 of every write.
  With ``RESUME`` and ``SKIP`` both set, ``SKIP`` acts.
* An event that sets a ``STATUS`` or ``IRQ_STATUS`` bit in the same cycle as
  a write of 1 that clears it leaves the bit set.
* ``STATUS.BUSY`` is set while any job holds a slot or a descriptor read is
  outstanding. ``STATUS.JOBS`` counts the slots in use, including the slots
  of retired jobs that are held for their packets (section 4.2).
* ``LLR_CLIP`` and ``MS_OFFSET`` are copied into a job's slot at the second
  edge after the edge that takes the descriptor's last read beat at the AXI4
  port, because the read data passes a register slice first, and one edge
  later for every cycle that a HARQ prefetch beat waits ahead of that beat in
  the slice. A write taken at or before the first of those two edges reaches
  the job, and a later write affects only jobs fetched after it.
  ``LLR_CLIP`` = 0 gives all-zero LLRs.
* ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

3.1 Descriptor read errors
--------------------------

A descriptor read that returns an error (section 2.2) sets ``STATUS.HALTED``,
``STATUS.DESC_ERR`` and ``IRQ_STATUS.DESC_ERR``. The three bits are set at the
same edge, the second after the edge that takes the failing read's last beat
at the AXI4 port. A HARQ prefetch beat that waits ahead of that beat in the
register slice delays them by the cycles it waits. ``RING_HEAD`` stays at the
failed index, no further descriptor is fetched, and the jobs already in slots
complete normally. Software then writes one of two commands to ``CTRL``:

* ``RESUME`` clears ``HALTED`` and refetches the failed index.
* ``SKIP`` clears ``HALTED`` and writes the failed descriptor off. The block
  enters a job without parameters in the next slot. That job drops its
  packet from the stream up to TLAST, writes no payload and no record (its
  record address is unknown), and when it retires ``COMPLETED_COUNT``
  increments and ``IRQ_STATUS.DONE`` is set as for any job. Like a rejected
  job, it can retire before its packet arrives and then holds its slot
  until the packet has been dropped (section 4.2). ``RING_HEAD`` advances
  past the failed index.

Because the stream carries one packet per descriptor in ring order, the
packet of a skipped descriptor is always consumed, and later jobs keep their
own packets. RESUME or SKIP while ``HALTED`` is clear has no effect.

3.2 Abort
---------

A write to ``ABORT`` marks the jobs that hold slots and have not retired when
its write response is given and whose descriptor index equals ``INDEX`` (or
every such job when ``ALL`` is set). A descriptor index that is not in a slot
at that time, for example a job that has not been fetched, is not affected,
and neither is a job that has already retired, even while its slot is held
for its packet. An aborted job still consumes its packet up to TLAST. Each unit
samples the mark at its own CB boundaries and treats the job's later CBs as
skipped, so no HARQ prefetch or write-back burst is issued for them. When the
mark stops any of the job's write-back, the context is no longer readable
(section 6.3), and an aborted job whose every CB was written back leaves its
context readable. The CB splitter samples the mark when the first LLRs of a CB
pass it, so every LLR of one CB carries the same skip flag. Payload bursts
stop as given below and UCI bursts as given in section 6.9. The record carries
``ABORTED`` and the per-CB status of the CBs that were decoded before the mark
took effect.

The mark is taken at the first edge at which the ABORT's BVALID is high. It
reaches a job that took its slot before that edge and retires at or after it.
A job takes its slot at the second edge after the edge that takes its
descriptor's last read beat, and retires at the second edge after the edge
that takes its record's write response. Each of these delays grows by one for
every cycle that the beat or the response waits in the block behind a
response of another ID, and a retirement also waits a cycle behind a
written-off job that retires just ahead of it. The CB that a unit holds when
the mark is taken still has its prefetch reads and write-back bursts issued,
because the abort does not cut the HARQ traffic of a CB in progress, and no
later CB of the job has any. The record's flags are taken when its write is
queued, at the latest at the edge before its AWVALID rises. An ABORT whose
mark is taken at or after that edge leaves ``ABORTED`` clear and has no other
effect on the job.

A payload burst of a marked job whose AWVALID rises more than 2 cycles after
the mark is never issued, and bursts raised before that complete normally.
The bound grows by one for every cycle the burst's address waits behind
another address on the AW channel and every cycle in which four write bursts
wait for their WLAST (section 2). A payload burst that already waits for the
AW channel when the mark is taken is not withdrawn, and it rises once these
waits end.

4. Descriptor
=============

A descriptor is 128 bytes at ``RING_BASE + 128 * index``, read as one burst
of four beats. The ring base is 128-byte aligned, and bit 6 of
``RING_BASE_LO`` reads as zero. Words are little-endian 32-bit words at byte
offset ``4 * n``. Words 0 to 15 describe the TB and are given in the
following table. Words 16 to 31 are the UCI section (section 4.3).

====  =======  ============  ==================================================
Word  Bits     Field         Meaning
====  =======  ============  ==================================================
0     23:0     TBS           transport block size A in bits
1     15:0     N_RE          REs per layer in the packet
1     16       BG            base graph, 0 = graph 1, 1 = graph 2
1     17       LAYERS[0]     low bit of NL - 1
1     19:18    RV            redundancy version
1     20       NDI           new data indicator
1     21       ET_EN         early termination enable
1     22       NEW_CTX       force new data on this context
1     23       LAYERS[1]     high bit of NL - 1
1     26:24    MOD           0 = pi/2-BPSK, 1 = QPSK, 2 = 16-QAM, 3 = 64-QAM,
                             4 = 256-QAM
1     31:27    ITER_MAX      iteration limit, 1 to 31
2     8:0      ZC            lifting size
2     21:16    HARQ_CTX      HARQ context, 0 to 63
2     25:24    SB_FMT        stored soft-buffer width, 0 = 8 bits,
                             1 = 6 bits, 2 = 4 bits (section 6.5)
2     27:26    SB_SHIFT      shift of the 6- and 4-bit codes, 0 to 3
3     23:0     TBS_LBRM      limited-buffer TBS, 0 for none
4     15:0     RNTI          n_RNTI
4     25:16    N_ID          scrambling identity n_ID
5-6   39:0     SOFTBUF_ADDR  soft-buffer base, 512-byte aligned
7-8   39:0     OUT_ADDR      payload address, 32-byte aligned
9-10  39:0     RECORD_ADDR   record address, 256-byte aligned
11    31:0     USER_TAG      copied into the record
12    23:0     SCR_OFFSET    first bit of the scrambling sequence used,
                             0 for an ordinary PUSCH codeword
13    8:0      TP_MRB        M_RB, PRBs of a transform-precoded symbol
13    16       TP_EN         transform precoding (section 6.10)
====  =======  ============  ==================================================

Addresses are 64-bit little-endian pairs of words; bits 63:40 are ignored.
Qm = 1 for MOD = 0 and 2 * MOD otherwise, and the layer count NL = LAYERS + 1
is 1 to 4. With TP_EN set, every symbol carries M_sc = 12 * TP_MRB REs, and
TP_MRB is ignored when TP_EN is clear.

Unlisted bits are reserved and must be written as zero. The block ignores
them, but a later release may give them a meaning. Bit 23 of word 1 was
reserved in release 1.0 and is now the high bit of LAYERS, so a release 1.0
descriptor keeps its meaning only where its reserved bits are zero. Release
1.2 doubled the descriptor to 128 bytes, so a ring of 64-byte descriptors
must be rebuilt, with words 16 to 31 zero where a job carries no UCI. The
``ID`` register tells the two formats apart. SB_FMT and SB_SHIFT were
reserved before release 1.4, and zero in both keeps the 8-bit soft buffers
of earlier releases. Word 13 and MOD = 0 were reserved before release 1.5,
and zero in TP_EN and TP_MRB keeps the meaning of release 1.4.

4.1 Derived parameters
----------------------

The block derives the following values per TS 38.212 sections 5.1, 5.2.2,
5.3.2 and 5.4.2. Divisions are integer divisions.

======================  =====================================================
Value                   Rule
======================  =====================================================
L_TB                    24 when TBS > 3824, otherwise 16 (CRC24A or CRC16)
B                       TBS + L_TB
Kcb                     8448 for graph 1, 3840 for graph 2
C, L                    C = 1 and L = 0 when B <= Kcb, otherwise
                        C = ceil(B / (Kcb - 24)) and L = 24
K'                      (B + C * L) / C
K                       22 * Zc for graph 1, 10 * Zc for graph 2
F                       K - K' (filler bits per CB)
N                       66 * Zc for graph 1, 50 * Zc for graph 2
Ncb                     N when TBS_LBRM = 0, otherwise
                        min(N, floor(3 * TBS_LBRM / (2 * C)))
k0                      0, and for RV 1, 2, 3 floor(n * Ncb / (N)) * Zc with
                        n = 17, 33, 56 (graph 1) or 13, 25, 43 (graph 2)
N_RE_SCH                REs per layer that carry UL-SCH: N_RE without UCI,
                        otherwise as in section 4.3
E0, E1                  NL * Qm * floor(N_RE_SCH / C),
                        NL * Qm * ceil(N_RE_SCH / C)
first E1 CB             C - (N_RE_SCH mod C); CB r uses E1 from there on
fill_start              K' - 2 * Zc (first filler position in the circular
                        buffer)
ncb_free                Ncb - F
q0                      k0 when k0 <= fill_start, fill_start when k0 lies
                        among the fillers, otherwise k0 - F, taken modulo
                        ncb_free
hw_col                  highest buffer column (2 to 67) that E1 LLRs from q0
                        reach; the column of Ncb - 1 when they wrap
row_off0, row_off1      (E0 / Qm) mod ncb_free and (E1 / Qm) mod ncb_free
rows                    max(4, hw_new - 21) for graph 1, max(4, hw_new - 9)
                        for graph 2
======================  =====================================================

The circular-buffer position p (0 to Ncb - 1) holds codeword bit p + 2 Zc, so
it lies in buffer column 2 + floor(p / Zc), lane p mod Zc.

4.2 Parameter errors
--------------------

A job is rejected with ``PARAM_ERR`` when any of the following holds:
MOD is above 4; MOD = 0 without TP_EN; TP_EN with NL above 1; TP_EN with
TP_MRB not of the form 2^a * 3^b * 5^c or above 270 (0 included, 53 sizes
are valid); TP_EN with N_RE not a multiple of M_sc; ITER_MAX is 0; TBS is 0 or not a multiple of 8; Zc is not
a lifting size of TS 38.212 table 5.3.2-1 or exceeds P; F < 0; K' < 2 * Zc; B + C * L is
not a multiple of C; C > 160; N_RE = 0; N_RE_SCH < C (a CB would get no LLRs);
Ncb < K - 2 * Zc; E1 > 15 * (Ncb - F); SB_FMT = 3; SOFTBUF_ADDR is not 512-byte aligned;
OUT_ADDR is not 32-byte aligned; the UCI section is invalid (section 4.3).
The low eight bits of RECORD_ADDR are ignored, so a record never crosses
4 KB.

A rejected job has no CBs. Its packet is dropped up to TLAST, nothing is
written but its record, and its HARQ context is not touched.

Because it waits for no data, a rejected job can have its record written and
retire before its packet arrives, with ``COMPLETED_COUNT`` and
``IRQ_STATUS.DONE`` updated in its turn. Its slot is then held until the
packet has been dropped up to TLAST, and only then freed. Descriptors
fetched later wait for a free slot as usual, so at most eight jobs, retired
or not, are ahead of the packet that the block waits for. A job written off
by ``SKIP`` (section 3.1) is held in the same way. A job with CBs always has
its packet taken before it retires.

4.3 UCI section
---------------

Words 16 to 31 carry the UCI multiplexed on the PUSCH (TS 38.212 section
6.2.7). The block reads them only when ``UCI_EN`` is set, and a job without
UCI ignores words 17 to 31. The fields are given in the next table.

=====  =======  ============  ==================================================
Word   Bits     Field         Meaning
=====  =======  ============  ==================================================
16     0        UCI_EN        the job carries UCI
16     1        FH            intra-slot frequency hopping
16     7:4      N_SYMB        PUSCH symbols, 1 to 14, DMRS symbols included
16     9:8      ACK_MODE      0 = no HARQ-ACK, 1 = at most two bits on
                              reserved REs, 2 = more than two bits
16     11:10    ACK_KIND      small-payload kind of HARQ-ACK
16     13:12    CSI1_KIND     small-payload kind of CSI part 1
16     15:14    CSI2_KIND     small-payload kind of CSI part 2
17     15:0     Q_ACK         Q'_ACK, HARQ-ACK REs per layer over both hops
17     31:16    Q_RVD         Q'_RVD, reserved REs per layer (ACK_MODE = 1)
18     15:0     Q_CSI1        Q'_CSI1, CSI part 1 REs per layer
18     31:16    Q_CSI2        Q'_CSI2, CSI part 2 REs per layer
19-20  39:0     UCI_ADDR      UCI buffer address, 32-byte aligned
21-27  \-       SYMBOL[l]     symbol l in bits 16 (l mod 2) + 15 to 16 (l mod 2)
                              of word 21 + floor(l / 2), for l = 0 to 13
=====  =======  ============  ==================================================

Each SYMBOL entry holds the REs per layer that symbol l contributes to the
packet in bits 11:0 and the symbol's DMRS flag in bit 15. A DMRS symbol may
carry data REs, which are listed like any others. Entries from N_SYMB on are
ignored. A small-payload kind is 0 for a payload coded without placeholders,
1 for a one-bit payload and 2 for a two-bit payload (TS 38.212 section
5.3.3). With ACK_MODE = 0 the fields Q_ACK, Q_RVD and ACK_KIND are taken as
zero, and with ACK_MODE = 2 the field Q_RVD is taken as zero.

The block derives the values in the next table. Divisions are integer
divisions, and a symbol range [a, b) holds symbols a to b - 1.

======================  =====================================================
Value                   Rule
======================  =====================================================
hops                    [0, floor(N_SYMB / 2)) and [floor(N_SYMB / 2),
                        N_SYMB) with FH, [0, N_SYMB) and the empty
                        [N_SYMB, N_SYMB) without
l_ACK(h)                first symbol of hop h without DMRS that follows
                        the hop's first DMRS symbol, or the hop's end when
                        there is none
l_CSI(h)                first symbol of hop h without DMRS, or the hop's end
                        when there is none
M_UCI(l)                SYMBOL[l] REs, or 0 on a DMRS symbol
Q'(1), Q'(2)            per-hop split of each count Q' below:
                        floor(Q' / 2) and Q' - floor(Q' / 2) with FH,
                        Q' and 0 without
Q'_A                    Q_RVD with ACK_MODE = 1, Q_ACK with ACK_MODE = 2,
                        otherwise 0
Q'_D                    Q_ACK with ACK_MODE = 1, otherwise 0
N_RE_SCH                N_RE - Q_CSI1 - Q_CSI2, less Q_ACK with ACK_MODE = 2
G_ACK, G_CSI1, G_CSI2   NL * Qm * Q_ACK, NL * Qm * Q_CSI1 and
                        NL * Qm * Q_CSI2 (LLRs, one byte each)
======================  =====================================================

The UCI section is invalid, and the job is rejected with ``PARAM_ERR``
(section 4.2), when any of the following holds: N_SYMB is 0 or above 14;
ACK_MODE is 3; CSI1_KIND or CSI2_KIND is 3; ACK_KIND is 3 with ACK_MODE
1 or 2; the SYMBOL entries below N_SYMB do not add up to
N_RE; with TP_EN, a SYMBOL entry below N_SYMB holds other than M_sc REs on a
symbol without DMRS or other than 0 on a DMRS symbol; UCI_ADDR is not 32-byte aligned; Q'_D > Q'_A with ACK_MODE = 1; in
either hop, a step of section 6.8 has more REs to place than its capacity.
The capacities of hop h, with S_ACK the sum of M_UCI(l) from l_ACK(h) to
the hop's end and S_CSI the same sum from l_CSI(h), are S_ACK for step A,
S_CSI - Q'_A(h) for step B, and S_CSI - Q'_CSI1(h), less Q'_A(h) with
ACK_MODE = 2, for step C. Because a TBS of 0 is already an error, a
descriptor with UCI and no UL-SCH is rejected as well, and so is one whose
N_RE_SCH is below C. UCI processing does not cover PUSCH without UL-SCH.

5. Input stream
===============

Each beat carries the samples of two layers. The fields are given in the
next table. Samples are signed 16-bit two's complement, where 8192 (2^13)
represents amplitude 1.0 of the normalized constellation of TS 38.211
section 5.1.

===========  ======================================
Bits         Field
===========  ======================================
15:0         first layer of the beat, I
31:16        first layer of the beat, Q
47:32        second layer of the beat, I
63:48        second layer of the beat, Q
tuser 7:0    first layer's scale (unsigned)
tuser 15:8   second layer's scale (unsigned)
===========  ======================================

One TB is one packet ended by TLAST, and packets arrive in descriptor order.
With one or two layers an RE is one beat, which carries layers 0 and 1. With
three or four layers an RE is two consecutive beats. The first carries layers
0 and 1 and the second carries layers 2 and 3. The beats of one packet are
given in the next table.

======  =============  =============  ==================================
NL      Beats per RE   Packet beats   Ignored
======  =============  =============  ==================================
1       1              N_RE           bits 63:32, and tuser 15:8 but on
                                      the last RE of a transform-precoded
                                      symbol
2       1              N_RE           nothing
3       2              2 * N_RE       bits 63:32 and tuser 15:8 of the
                                      second beat of each RE
4       2              2 * N_RE       nothing
======  =============  =============  ==================================

Codeword symbol NL * i + l is layer l of RE i (TS 38.211 section 6.3.1.3),
so the symbols arrive in codeword order. TREADY is low until the job of the
next packet has been set up. Job setup takes the descriptors one at a time,
in at most 295 cycles each, and the next descriptor can be read while a job
is being set up. A job is set up at most 295 cycles after the later of two
edges: the third edge after the one that takes its descriptor's last read
beat, and the edge at which the job before it was set up. A first beat
offered to an idle input after that is taken in the cycle it is offered. The
first beat of a packet offered to an idle input is therefore taken at most
299 cycles after the edge that takes the last read beat of its job's
descriptor when the job before it has been set up by then, and at most 584
cycles after it in every case. Both bounds grow by one for every cycle that
the descriptor beat waits in the block behind a HARQ prefetch read beat.

A transform-precoded job (TP_EN) has one layer, and each of its symbols is
M_sc consecutive REs in ascending subcarrier order, the frequency-domain
samples y(0) to y(M_sc - 1) of section 6.10. The TUSER of a symbol's last RE
carries the symbol's scale in bits 7:0 and its amplitude gain in bits 15:8
(unsigned, 1.0 = 64). The TUSER of the symbol's other REs is ignored. The
symbol must carry no PT-RS, because the block does not support PT-RS inside
transform-precoded symbols.

A packet that ends early is padded to N_RE REs with zero LLRs, and the job is
flagged ``INPUT_SHORT``. In a transform-precoded job, every symbol that holds
a padded RE gives zero LLRs (section 6.10). With three or four layers a TLAST on the first beat
of an RE below N_RE ends the packet inside that RE, so layers 2 and 3 of that
RE are padded as well, and a packet of 2 * N_RE - 1 beats is short. Beats past
the last beat of RE N_RE - 1 are dropped up to TLAST, and the job is flagged
``INPUT_LONG``. A packet of 2 * N_RE + 1 beats is therefore long. The last
beat of a long packet's last RE is passed on only after TLAST has been taken,
so the record always carries the flag. The packet of a rejected job is
dropped whole and raises neither flag. Note that the block cannot tell a
short packet from a late one, because TLAST ends the packet. TREADY is low
for at least one cycle after each TLAST.

When the job of the next packet has been set up by the cycle in which a TLAST
is taken, TREADY is low for exactly one cycle after that TLAST, unless the
block holds the input back for the units behind it. A first beat offered in
the cycle after the TLAST is then taken one cycle later. The first beat of a
packet whose job has been set up and which is offered to an idle input is
taken in the cycle it is offered.

6. Processing
=============

6.1 Soft demapping
------------------

For each I or Q component x of a symbol with modulation order Qm, the
component carries bits b0, b2, ... (I) or b1, b3, ... (Q) of TS 38.211
section 5.1, as an amplitude-shift constellation of odd levels o * A. A is
given in the next table.

=========  ====  =====
Mod        Qm    A
=========  ====  =====
QPSK       2     5793
16-QAM     4     2591
64-QAM     6     1264
256-QAM    8     628
=========  ====  =====

For bit b with level sets S0 (b = 0) and S1 (b = 1) the distance term is

.. code-block:: text

  D = (min over s in S1 of (x - s)^2  -  min over s in S0 of (x - s)^2) / (4 A)

which is an exact integer because all levels are odd multiples of A. The LLR
is then

.. code-block:: text

  v = D * scale,  LLR = sign(v) * floor((|v| + 2048) / 4096)

clipped to [-LLR_CLIP, +LLR_CLIP]. A positive LLR favours bit 0. Bit b_k of
codeword symbol j becomes LLR number j * Qm + k of the codeword. A scale of
zero gives zero LLRs.

A pi/2-BPSK symbol (MOD = 0) gives one LLR. Symbol j of the packet, counted
from the packet's first symbol with UCI and padded symbols included, is
codeword symbol SCR_OFFSET + j, and its distance term is

.. code-block:: text

  D = I + Q  when SCR_OFFSET + j is even,  D = Q - I  when it is odd

with I and Q the symbol's two components. The scale, rounding and clip are
those above.

6.2 Descrambling
----------------

LLR n of the codeword (n from 0 to NL * Qm * N_RE - 1, across all CBs and,
with UCI, across the multiplexed codeword of section 6.8) is negated when
c(n + SCR_OFFSET) = 1, with c the sequence of TS 38.211 section 5.2.1 and
c_init = RNTI * 2^15 + N_ID (section 6.3.1.1). SCR_OFFSET may take any value
from 0 to 2^24 - 1, and an ordinary PUSCH codeword uses 0.

The LLRs that go to a UCI class of small-payload kind 1 or 2 carry the
placeholders of TS 38.211 section 6.3.1.1. With the LLRs of each modulation
symbol numbered 0 to Qm - 1, kind 1 makes LLR 1 a y, descrambled with the
sequence bit of LLR 0 of the same symbol, and LLRs 2 and up x. Kind 2 makes
LLRs 2 and up x. An x LLR is output as zero. The LLRs of a punctured RE
(section 6.8) that go to HARQ-ACK take ACK_KIND.

6.3 HARQ classification
-----------------------

A job is classed when its descriptor has been read, in job order, against its
context's entry. It is new data when NEW_CTX is set, the context is invalid,
or NDI differs from the stored NDI. When NDI is equal but the RNTI, base
graph, Zc, C, Ncb or stored format differ, it is new data and flagged
``HARQ_LOST``. The stored format is SB_FMT, together with SB_SHIFT when
SB_FMT is 1 or 2, so a change of SB_SHIFT alone matters only to a compressed
format. Otherwise it is a retransmission. The entry then takes the job's
RNTI, NDI, geometry, format and high-water column. A soft buffer is never
converted from one format to another. For a retransmission hw_old is the stored
high-water column and hw_new is the larger of hw_old and the job's own hw_col;
for new data hw_old is none and hw_new = hw_col. A retransmission that its
first fill combines as new data (below) keeps the hw_new of its setup.

The class becomes final when the job's first CB is filled. Before that fill
the block waits until every earlier job on the same context has received all
its write-back responses, or stopped its write-back. A context is then
readable only when the last job on it that passed its first fill wrote its
soft buffer back completely. The CBs of an aborted job pass the fill as
skipped CBs, so an aborted job always passes its first fill. A retransmission on a context that is not
readable is combined as new data and flagged ``HARQ_LOST``. A write-back
error or an abort of a job therefore never invalidates the data of a later
new-data job, and a queued retransmission never combines a buffer that an
earlier job failed to write. A job combined as new data has ``NEW_DATA`` set
in its record.

Software must set NEW_CTX on the first job after it assigns a context to a
new (RNTI, HARQ process) pair, because NDI alone cannot tell a reused context
from a retransmission.

A write-back error or abort never clears a context's entry. The entry stays
valid for classification at setup, and only its readable state changes.

6.4 Rate recovery and combining
-------------------------------

For CB r with E LLRs l_0 ... l_(E-1), after descrambling, bit interleaving is
reversed as e_(i * E / Qm + j) = l_(j * Qm + i). LLR e_k is added to
circular-buffer position p of filler-free position q = (q0 + k) mod ncb_free,
where p = q when q < fill_start and p = q + F otherwise. Accumulation is exact.
Each position ends as its stored value plus the sum of its new LLRs, and
positions that receive nothing keep the stored value. The stored value is
the value read back from the soft buffer (section 6.5) for columns 2 to
hw_old of a retransmission, and zero elsewhere. The combined value is saturated to [-127, 127].

6.5 Soft buffers
----------------

A context's soft buffer holds the combined values of each CB after DRAIN,
saturated to [-127, 127], in one of three widths b set by SB_FMT: 8, 6 or 4
bits per position. Only this stored copy is reduced. Rate recovery, combining
and decoding use the full-precision values of section 6.4, so a first
transmission decodes the same in every format.

With b = 8 a position is stored as its signed byte, and SB_SHIFT is ignored.
With b = 6 or 4 and s = SB_SHIFT, a value v is stored as the code

.. code-block:: text

   h = 0 for s = 0, otherwise 2^(s - 1)
   q = sign(v) * min((abs(v) + h) >> s, 2^(b - 1) - 1)

which rounds half away from zero, in b-bit two's complement. A code reads
back as sign(q) * min(abs(q) * 2^s, 127). For every code that a value in
[-127, 127] produces, reading it back and storing the value again gives the
same code, so a position that receives no LLR keeps its stored value over
any number of transmissions. The largest code is 31
at 6 bits and 7 at 4 bits, so only 6 bits with s = 3 meet the clamp at 127.

Measured in the reference model with LLRs scaled as in the decoder-gap
measurement (16-QAM on AWGN, largest LLR about 45), 6-bit storage at
SB_SHIFT = 0 loses nothing against 8 bits after an RV 2 retransmission and
4-bit storage at most 0.03 dB, and every larger shift loses more. LLRs that
use the 8-bit range, scaled so that an outer 16-QAM level gives an LLR of
127 at the operating point, call for a larger shift. The recommended
SB_SHIFT for each format and LLR range is given in the next table, as the
shift whose largest loss over both base graphs at a low and a high rate
was least.

==========  ===================  ===========================  ==========================
Format      LLRs up to about 45  8-bit range, LLR_CLIP = 127  8-bit range, LLR_CLIP = 63
==========  ===================  ===========================  ==========================
6 bits      0                    2                            3
4 bits      0                    3                            3
==========  ===================  ===========================  ==========================

At 6 bits with LLR_CLIP = 63 the shifts 1 to 3 lost within 0.01 dB of each
other. With LLRs over the 8-bit range, shift 0 of 6-bit storage lost 0.37
to 1.35 dB and shifts 0 and 1 of 4-bit storage more than 1.5 dB.

The buffer is organized in lines of 32 positions. Line k = (c - 2) * G + g
holds lane group g (lanes 32 g to 32 g + 31) of buffer column c, with
G = ceil(Zc / 32), and takes 4b bytes (32, 24 or 16). Lane j of a line sits
in bits b * j to b * j + b - 1 of the line, counting from bit 0 of its first
byte, and line k starts at byte 4b * k of the CB. Lines follow each other
without gaps, so a 4-bit line is half a beat and a 6-bit line can straddle a
beat and a burst. Lanes at or above Zc, filler positions and positions at or
above Ncb in the last column never receive an LLR and are written as zero.

CB r of a context is at ``SOFTBUF_ADDR + r * CB_STRIDE``. CB_STRIDE is the
CB's full line count (66 * G for graph 1, 50 * G for graph 2) times 4b
bytes, rounded up to a multiple of 512, so every CB starts 512-byte aligned
and no burst crosses 4 KB. The strides in bytes at G = 1 and G = 12 are given
in the next table.

======  ===  ==============  ==============  ===============  ===============
SB_FMT  b    Graph 1, G = 1  Graph 2, G = 1  Graph 1, G = 12  Graph 2, G = 12
======  ===  ==============  ==============  ===============  ===============
0       8    2,560           2,048           25,600           19,456
1       6    2,048           1,536           19,456           14,848
2       4    1,536           1,024           12,800           9,728
======  ===  ==============  ==============  ===============  ===============

A job writes back columns 2 to hw_new of every CB it decodes, which are
K = (hw_new - 1) * G lines, as ceil(4b * K / 32) beats from the CB's base in
address order, in bursts of 16 beats and a shorter last burst. Every beat
has all 32 byte strobes set except a partial last beat of the CB, whose
strobes cover only its first (4b * K) mod 32 bytes, the bytes of line K - 1
and below. No byte past line K - 1 is written, and those bytes keep what
memory held. At rate 1/3 on graph 1 at Zc = 384 (K = 792) a CB takes 792,
594 or 396 beats.

A retransmission reads columns 2 to hw_old, which are K_old = (hw_old - 1) * G
lines, as ceil(4b * K_old / 32) beats in bursts of 16 and a shorter last
burst. Bytes past line K_old - 1 in the last beat are discarded, because they
may hold anything, codes of an older TB included.

After a write-back error response (section 2.2) the CB's later bursts are
stopped, and the job's later CBs are still written back. A burst of the CB
whose AWVALID rises more than 2 cycles after the error response is never
issued, and bursts raised before that complete normally and write only the
failing job's own context. The bound grows by one for every cycle the
response waits behind an earlier write response and every cycle the burst's
address waits behind another address on the AW channel. A stopped 6-bit CB
can leave a line half written. The context is then not readable (section
6.3), so that line is never read. A prefetch error (section 2.2) affects only
its own CB, which is combined as new data.

6.6 LDPC decoding
-----------------

The decoder runs layered offset min-sum over the base graph of TS 38.212
section 5.3.2 with shift V mod Zc from the table of the job's lifting set.
Check lane i of row block m connects to lane (i + s) mod Zc of column n,
where s is the edge's shift. The arithmetic is given below.

* Posterior P, APP_W = 10 bits, saturated to [-511, 511]. Initially P is the
  combined LLR for buffer columns 2 to hw_new, zero for columns 0 and 1 and
  above hw_new, and 511 for filler bits (codeword bits K' to K - 1) in every
  column.
* Check messages R start at zero. For each scheduled row m in order 0 to
  rows - 1, for each edge n of the row: Q_n = P_n - R_mn (exact). With
  min1 the smallest magnitude of Q in the row, min2 the second smallest (equal to min1
  on a tie) and S the parity of the signs (Q < 0), the new message of edge n
  has magnitude min(max(m_n - MS_OFFSET, 0), 127), with m_n = min2 for the
  edge holding min1 and min1 otherwise, and is negative when S differs from
  the sign of Q_n. Then P_n = saturate(Q_n + R_mn).
* One iteration is one pass over the scheduled rows. The hard decision of a
  bit is 1 when P < 0.
* Without early termination the decoder runs ITER_MAX iterations. With
  ET_EN set, after each iteration in which no posterior changed sign and the
  hard decisions satisfy every scheduled row, the CB CRC is checked; when it
  passes the CB ends with that iteration count. A CB that reaches ITER_MAX
  ends there. A posterior changed sign when any write during the iteration
  gives a hard decision different from the value that layer read. With no
  sign change, a row is satisfied when the parity of its written hard
  decisions is zero. Note that columns 0 and 1 start at zero, so a
  noiseless CB whose first bits include a 1 stops after two iterations, not
  one.

The CB CRC is CRC24B over bits 0 to K' - 1 of the CB (the TB CRC when
C = 1), with remainder zero as the pass condition.

6.7 CRC, payload and record
---------------------------

The TB CRC (CRC24A or CRC16, zero initial state, no inversion) is checked over
the concatenated data bits of the CBs (K' - L bits each, in CB order). The
payload is the first TBS of those bits, written as TBS / 8 bytes from
OUT_ADDR, the first bit in the most significant bit of the first byte.
Payload bursts never cross 4 KB, and a burst's first and last beats carry
byte strobes for the bytes they hold. The data bits of a skipped CB are taken
as zero, so the payload always holds TBS / 8 bytes, and the TB CRC of such a
job is reported failed.

After a payload write error response (section 2.2) the job's later payload
bursts are stopped. A payload burst of the job whose AWVALID rises more than 3
cycles after the error response is never issued, and bursts raised before that
complete normally. As in section 6.5, the bound grows by one for every cycle
the response waits behind an earlier write response and every cycle the
burst's address waits behind another address on the AW channel. It also grows
by one for every written-off job (section 3.1) ahead of the failing job that
has not retired when the error response is taken, and by one for every cycle
in which four write bursts wait for their WLAST (section 2). A payload burst
that already waits for the AW channel when the error response is taken is not
withdrawn, and it rises once these waits end. Each payload byte is written by
exactly one beat, except the bytes of the bursts that a write error or an
abort (section 3.2) stops, which are not written.

After every payload, HARQ write-back and UCI write response of the job has
returned, the record is written to RECORD_ADDR as ceil((32 + C) / 32) beats with every
strobe set. Bytes 7, 16 to 31 and those past 32 + C are zero. C is at most
160, so a record takes at most six beats (192 bytes) and never leaves its
256-byte aligned block. Jobs with C = 0 do not wait for write-back responses,
because they have none. The record is given in the next table.

=======  =======  =============================================
Bytes    Bits     Field
=======  =======  =============================================
0-1      15:0     status flags (table below)
2-3      15:0     descriptor index
4        7:0      C
5        7:0      CBs with CRC pass
6        7:0      CBs skipped
8-11     31:0     USER_TAG
12-15    23:0     TBS
32 + r   4:0      CB r iterations used
32 + r   6        CB r skipped
32 + r   7        CB r CRC pass
=======  =======  =============================================

The status flags are given in the next table.

===  ============  ==================================================
Bit  Flag          Set when
===  ============  ==================================================
0    TB_CRC_OK     the TB CRC passed (never for a rejected or aborted
                   job with a skipped CB)
1    PARAM_ERR     the descriptor was rejected (section 4.2)
2    INPUT_SHORT   the packet had fewer than N_RE REs
3    INPUT_LONG    the packet had more than N_RE REs
4    HARQ_RD_ERR   a prefetch read returned an error; that CB was
                   combined as new data. The error sets this flag
                   alone, and NEW_DATA and HARQ_LOST keep the
                   job's class.
5    HARQ_WR_ERR   a write-back returned an error; the rest of that
                   CB was not written and the context is unreadable
6    HARQ_LOST     a retransmission was combined as new data
7    OUT_WR_ERR    a payload write returned an error; the job's
                   payload bursts past the bound of section 6.7
                   were not issued
8    ABORTED       the job was aborted
9    NEW_DATA      the job was combined as new data
10   UCI_WR_ERR    a UCI write returned an error; the job's UCI
                   bursts past the bound of section 6.9 were not
                   issued
11   TP_SAT        a value saturated in the transform deprecoder
                   (section 6.10) in a symbol that is not padded
===  ============  ==================================================

After the record's write response the job retires (section 3.2), and
``COMPLETED_COUNT`` increments and ``IRQ_STATUS.DONE`` is set at the next
edge, the third after the edge that takes the response. A written-off job
retires in its turn without a record. Jobs therefore retire in job order. The slot is freed
at retirement if the job's packet has been taken, and otherwise when the
packet has been dropped (section 4.2). A record write error (section 2.2) also sets
``STATUS.RECORD_ERR`` and ``IRQ_STATUS.RECORD_ERR``, and the next job
continues.

6.8 UCI multiplexing
--------------------

With ``UCI_EN`` set, the packet's REs are classed as UL-SCH, HARQ-ACK,
CSI part 1 or CSI part 2 by the rule of TS 38.212 section 6.2.7, stated here
in the block's terms. The REs of a symbol are numbered in packet order, which
is ascending subcarrier order. The hops are taken in order, and within a
hop the symbols in order. Four steps class the REs of each symbol, each out
of its own available set:

========  =============  ==============  =====================================
Step      Count per hop  First symbol    Available REs of the symbol
========  =============  ==============  =====================================
A         Q'_A(h)        l_ACK(h)        every UCI RE (M_UCI(l) REs)
B         Q'_CSI1(h)     l_CSI(h)        UCI REs not taken by A
C         Q'_CSI2(h)     l_CSI(h)        UCI REs not taken by B, nor by A
                                         with ACK_MODE = 2
D         Q'_D(h)        l_ACK(h)        REs taken by A (ACK_MODE = 1 only)
========  =============  ==============  =====================================

A step with r REs still to place in the hop and M REs available in the
symbol takes none when r = 0, every available RE when r >= M, and otherwise
the available REs at positions j * floor(M / r) for j = 0 to r - 1 of its
available set. Step A with ACK_MODE = 1 reserves REs, step A with
ACK_MODE = 2 takes HARQ-ACK REs, B takes CSI part 1 and C takes CSI part 2.
Every RE of the packet not taken by HARQ-ACK, CSI part 1 or CSI part 2 is a
UL-SCH RE, including the data REs of DMRS symbols and the reserved REs that
C did not take. Step D punctures: an RE it takes carries HARQ-ACK, and the
UL-SCH or CSI part 2 RE that it replaces is given zero LLRs, so both
sequences keep their lengths.

The multiplexed codeword is the packet's LLRs in RE order (section 5). The
UL-SCH LLRs, in the same order and with zero LLRs at punctured REs, form the
codeword of sections 4.1 and 6.4, NL * Qm * N_RE_SCH LLRs long. The LLRs of
each UCI class, in the same order, form that class's sequence of G_ACK,
G_CSI1 or G_CSI2 LLRs. Every class's LLRs are descrambled as in section 6.2.

6.9 UCI output
--------------

The UCI LLRs are written, one signed byte each in sequence order, to the UCI
buffer. HARQ-ACK starts at UCI_ADDR, CSI part 1 at the first 32-byte boundary
at or after the end of HARQ-ACK, and CSI part 2 at the first 32-byte boundary
at or after the end of CSI part 1. A class of zero LLRs takes no space. The
writes use ID 4, bursts of up to 16 beats that start on a 32-byte beat
boundary and never cross 4 KB, and byte strobes only on a class's last beat,
which carry exactly the bytes of the class. No other byte of memory is
written. Each UCI byte is written by exactly one beat, except the LLRs that a
write error or an abort drops (below), which are not written. The bursts of
one class are in address order, and the classes of a job may interleave.

A UCI write that returns an error (section 2.2) sets ``UCI_WR_ERR`` in the
record. A UCI burst of the job whose AWVALID rises more than 2 cycles after
the error response is never issued, and the job's remaining UCI LLRs are
dropped. As in section 6.5, the bound grows by one for every cycle the
response waits behind an earlier write response and every cycle the burst's
address waits behind another address on the AW channel. Decoding, the
payload and the record go on. An aborted job issues no UCI burst whose
AWVALID rises more than 4 cycles after the ABORT write response, with the
same growth for waits on the AW channel, bursts already issued complete,
and its remaining UCI LLRs are dropped. A job's UCI writes and its payload writes have no
order between them. The record is written only after every UCI write
response of the job has returned. When the last of these responses is the
last event that the record waits for, and no payload burst of a later job is
being issued, the record's AWVALID rises at most 6 cycles after the cycle in
which that response is taken, and one cycle later for every address of
another ID granted the AW channel ahead of it. A short packet's padding REs are classed
like any others, so UCI regions that fall in them receive zero LLRs.

6.10 Transform deprecoding
--------------------------

A transform-precoded job (TP_EN) passes each symbol of M_sc REs through an
inverse transform before soft demapping. The M_sc REs y(0) to y(M_sc - 1) of
a symbol give the M_sc modulation symbols

.. code-block:: text

  x(i) = (1 / sqrt(M_sc)) * sum over k of y(k) * exp(+j 2 pi i k / M_sc)

in order of i, which are then soft demapped, descrambled, classed for UCI and
rate recovered as the REs of a one-layer job. Every symbol of the packet is
transformed on its own. The fixed-point arithmetic is specified exactly below,
and every output value is a function of the symbol's REs, scale and gain
alone.

Sizes and stages. M_sc = 12 * TP_MRB factors as N1 * N2 * N3 with
N1 = 2^p (p = 2 to 10), N2 = 3^q (q = 1 to 6) and N3 = 5^s (s = 0 to 3).
Dimension 1 has floor(p / 2) radix-4 stages followed by one radix-2 stage
when p is odd, dimension 2 has q radix-3 stages and dimension 3 has s
radix-5 stages. The stages run in the order dimension 1, 2, 3, at most seven
in all, and are numbered t = 0, 1, ... in that order. A stage of dimension d
transforms every line of the array along d, that is every set of N_d points
whose other two indices are equal.

Index maps. RE n goes to the point (n mod N1, n mod N2, n mod N3). The
output x(i) is taken from the point (k1, k2, k3) with k_d = (i * u_d) mod
N_d, where u_d is the inverse of M_sc / N_d modulo N_d (u_3 = 0 when
N3 = 1).

Values. Every point holds two signed components (I and Q) of W = 18 bits
from the input to the last stage. An RE enters with its 16-bit components
sign-extended. sat_W(v) limits v to [-2^(W-1), 2^(W-1) - 1], and rnd(v, n)
is floor((v + 2^(n-1)) / 2^n) for n >= 1, in exact integer arithmetic.

Twiddles. T_N(e), for N = 1024, 729 and 125 and e = 0 to N - 1, is the
complex constant (floor(16384 cos(2 pi e / N) + 0.5), floor(16384
sin(2 pi e / N) + 0.5)). Dimension 1 uses T_1024, dimension 2 T_729 and
dimension 3 T_125. For example T_729(243) = (-8192, 14189).

Stage t of radix r on a line a(0) to a(N_d - 1) of dimension d. Let L be
N_d divided by the product of the radices of the earlier stages of the same
dimension (L = N_d for its first stage), and L' = L / r. For every block
start b = 0, L, 2L, ... and every j = 0 to L' - 1, the r inputs u_m =
a(b + j + m L') for m = 0 to r - 1 give r outputs. The kernel first forms
the exact Q14 sums A_q (q = 0 to r - 1):

.. code-block:: text

  radix 2:  A_0 = 16384 (u0 + u1)
            A_1 = 16384 (u0 - u1)
  radix 4:  A_0 = 16384 (u0 + u1 + u2 + u3)
            A_1 = 16384 (u0 + j u1 - u2 - j u3)
            A_2 = 16384 (u0 - u1 + u2 - u3)
            A_3 = 16384 (u0 - j u1 - u2 + j u3)
  radix 3:  (c, s) = T_729(243), t1 = u1 + u2, t2 = u1 - u2
            A_0 = 16384 (u0 + t1)
            A_1 = 16384 u0 + c t1 + j s t2
            A_2 = 16384 u0 + c t1 - j s t2
  radix 5:  (c1, s1) = T_125(25), (c2, s2) = T_125(50)
            a1 = u1 + u4, b1 = u1 - u4, a2 = u2 + u3, b2 = u2 - u3
            A_0 = 16384 (u0 + a1 + a2)
            R1  = 16384 u0 + c1 a1 + c2 a2,   I1 = j (s1 b1 + s2 b2)
            R2  = 16384 u0 + c2 a1 + c1 a2,   I2 = j (s2 b1 - s1 b2)
            A_1 = R1 + I1, A_4 = R1 - I1, A_2 = R2 + I2, A_3 = R2 - I2

where j times (x + jy) is (-y + jx), and a real constant times a complex value
multiplies both components. Each component of A_q is then rounded, shifted
and limited, and multiplied by its twiddle:

.. code-block:: text

  v_q = sat_W(rnd(A_q, 14 + h_t))                  per component
  (tr, ti) = T_N((j * q * (N / L)) mod N)           N the dimension's table
  a'(b + j + q L') = ( sat_W(rnd(v_q.I * tr - v_q.Q * ti, 14)),
                       sat_W(rnd(v_q.I * ti + v_q.Q * tr, 14)) )

The twiddle of q = 0 or j = 0 is T_N(0) = (16384, 0), which leaves v_q
unchanged. After the last stage of a dimension, the line holds at position
b its element k = q_0 + q_1 r_0 + q_2 r_0 r_1 + ..., where b = q_0 L'_0 +
q_1 L'_1 + ... with r_0, r_1, ... the dimension's radices and L'_0, L'_1, ...
the values of L' of its stages. That is the digit-reversed order of an
in-place decimation-in-frequency transform. Stage order matters only for
rounding, and the order above is the one that counts.

Stage shifts. Let R_t be the product of the radices of stages 0 to t, and
H_t = floor(bitlength(R_t) / 2), where bitlength(R) = floor(log2 R) + 1.
Stage t shifts by h_t = H_t - H_(t-1), with H_(-1) = 0. A radix-4 stage
shifts by 1, the others by 0, 1 or 2, so the RMS value of a random symbol
stays within a factor of sqrt(2) of the input's.

Output. With H the value of H_t after the last stage, the per-size constant
is C = floor(2^(14 + H) / sqrt(M_sc) + 0.5), from 11,891 to 22,562 over the
53 sizes.
With G the symbol's gain, the factor F = rnd(C * G, 6) is formed once per
symbol, and each component z of the output point gives

.. code-block:: text

  x = sat_16(rnd(z * F, 14))

which is passed on as the symbol's I or Q with the symbol's scale. A gain of
64 gives F = C, a unitary transform. The gain lets the equalizer undo an
amplitude bias that it knows only once the whole symbol has been equalized,
for example 1 / mu for an MMSE equalizer whose symbols carry a gain mu after
the inverse transform.

Saturation. Every sat_W and sat_16 above that changes its value sets
``TP_SAT`` in the job's record. A symbol is padded when any of its REs is
padding of a short packet (section 5). A packet that ends inside a symbol
therefore pads that symbol and every later one, and a packet that ends on a
symbol boundary pads only the later ones. A padded symbol is not
transformed, and its M_sc outputs are zero samples with scale 0, so they
give zero LLRs. A gain of 0 is not padding: it gives zero samples with the
symbol's scale, from which 16-QAM and higher orders still draw LLRs on
their amplitude bits.

Because rnd rounds halves up, the rounding errors of the stages add up in
x(0) alone, whose mean error is about 18 LSB per component at 270 PRBs and
below 1 LSB at 12 points, against about 2 LSB RMS at the other outputs.

The sizes and their stages are given in the next table for a few values of
M_RB. The model computes the rest from the rules above.

======  ======  ====================  ======================  ======
M_RB    M_sc    Radices               Shifts h_t              C
======  ======  ====================  ======================  ======
1       12      4, 3                  1, 1                    18,919
2       24      4, 2, 3               1, 1, 0                 13,377
5       60      4, 3, 5               1, 1, 1                 16,921
27      324     4, 3, 3, 3, 3         1, 1, 1, 0, 1           14,564
162     1,944   4, 2, 3, 3, 3, 3, 3   1, 1, 0, 1, 1, 1, 0     11,891
270     3,240   4, 2, 3, 3, 3, 3, 5   1, 1, 0, 1, 1, 1, 1     18,422
======  ======  ====================  ======================  ======

Timing. The deprecoder takes a symbol's REs at up to one per cycle and emits
its samples at up to one per cycle once its transform is done. At every
size, a symbol's first sample is offered at most 3.5 * M_sc cycles after the
cycle in which its last RE is taken, and symbols can follow each other every
3.5 * M_sc cycles, so input at the carrier pace of one RE per 3.5 cycles never
waits. Beats of a
job without transform precoding pass in one cycle and leave after the last
sample of any transform-precoded job ahead of them.

7. Ordering rules
=================

The outcome wherever requests meet on one address or resource is listed in
the next table.

==============================================  ======================================
Case                                            Outcome
==============================================  ======================================
LLR_CLIP or MS_OFFSET written with jobs         jobs fetched before the write use the
in flight                                       old value, later ones the new
RING_TAIL written while fetching                descriptors up to the new tail are
                                                fetched, in index order
ABORT of a retired or unfetched job             no effect
ABORT written twice for one job                 same as once
Two jobs on one HARQ context                    classed and combined in job order;
                                                the later one's prefetch waits for
                                                the earlier one's write-backs
Write-back error or abort on a context with     the later job keeps new data; a
a later job                                     later retransmission becomes new
                                                data with HARQ_LOST when the error
                                                or abort stopped any write-back
Retransmission in another SB_FMT, or another    new data with HARQ_LOST; the stored
SB_SHIFT of a compressed format                 buffer is not read
Register read and write in the same cycle       read returns the old value
Payload, HARQ write-back and UCI writes on AXI  interleaved by burst, never within
                                                a burst; each ID in its own order
UCI and payload writes of one job               no order between them; both
                                                before the job's record
CBs finishing on the decoder cores out of       payload bytes, per-CB status, TB CRC
order (early termination, a short CB behind     and records in token order (CB order
a long one), skipped CBs included               within job order), as with one core
A job without transform precoding behind        its first beat leaves the deprecoder
a transform-precoded one                        after the earlier job's last sample,
                                                and the input waits meanwhile
Transform precoding or MOD changed between      combined as usual, not HARQ_LOST,
transmissions of one TB                         because combining works on LLRs
Reset while a decoder core, its queue of        those CBs are dropped with every job
decoded CBs or the dispatch order holds CBs     in flight, without records
==============================================  ======================================
