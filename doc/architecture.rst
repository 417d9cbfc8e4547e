.. ============================================================================
.. architecture.rst : block design, units, buffering and budgets
.. ============================================================================

====================================
Almondsbury-PUSCH block architecture
====================================

1. Design
=========

The block decodes one PUSCH codeword on one to four layers. Each transport
block (TB) is described by a descriptor in a ring in memory. Job control
fetches the descriptor into one of eight job slots and derives the TB and
code-block (CB) parameters. The TB's resource elements (REs) arrive as one
packet on the AXI4-Stream input and pass through one in-order pipeline:

.. code-block:: text

     AXI4-Stream                                               AXI4-Lite
         |                                                         |
   +-----v------+   +-----------+   +-------------+   +--------+  +v-----------+
   | layer      |-->| soft      |-->| descrambler |-->| CB     |  | job        |
   | demapper   |   | demapper  |   |             |   | split  |  | control    |
   +------------+   +-----------+   +-------------+   +---+----+  +-----+------+
                                                          |             | slots
   +------------+   +-----------+   +-------------+   +---v----+        |
   | output DMA |<--| CRC and   |<--| LDPC        |<--| rate   |<-------+
   |            |   | deseg.    |   | decoder     |   | recov. |
   +-----+------+   +-----------+   +-------------+   +---+----+
         |                                                | HARQ manager
         +------------------> AXI4 master <---------------+

All units run on one clock and one synchronous reset. Every unit boundary is
a SystemVerilog interface with modports; the top level has flat ports.

2. Units
========

The units and their modules are listed in the next table.

==========================  =================================  ===================================
Unit                        Modules                            Job
==========================  =================================  ===================================
Job control                 alm_job_ctrl, alm_regs,            registers, ring fetch, parameter
                            alm_desc_fetch, alm_job_setup,     derivation, UCI section setup,
                            alm_uci_setup, alm_harq_table,     HARQ contexts, abort,
                            alm_job_slots, alm_uci_store       interrupt, slot table, read
                                                               ports, retirement, UCI store
AXI sharing                 alm_axi_rd_mux, alm_axi_wr_mux,    one AXI4 master for five requesters
                            alm_axi_resp_slice
Layer demapper              alm_layer_demap                    packet framing, symbol order
Transform deprecoder        alm_tp_deprecode, alm_tp_input,    inverse transform of each
                            alm_tp_buffers, alm_tp_output,     DFT-s-OFDM symbol, bypass of
                            alm_tp_locate, alm_tp_engine,      other jobs
                            alm_tp_butterfly
Soft demapper               alm_soft_demap                     max-log LLRs, scale, clip
UCI RE map                  alm_uci_map                        class and placeholder kind of
                                                               every beat
Descrambler                 alm_descrambler                    Gold sequence with jump-ahead,
                                                               placeholders
UCI demultiplexer           alm_uci_demux                      UL-SCH and UCI split, puncturing
CB splitter                 alm_cb_split                       CB boundaries, interleaver rows
Rate recovery and HARQ      alm_rr, alm_rate_recover,          circular-buffer combining, three
                            alm_rr_input, alm_rr_row_start,    CB buffers, soft-buffer traffic,
                            alm_rr_row, alm_rr_bank,
                            alm_cb_buffer, alm_harq_mgr,       soft-buffer packing and unpacking
                            alm_harq_prefetch,
                            alm_harq_writeback, alm_sb_pack,
                            alm_sb_unpack
Decoder dispatch            alm_dec_dispatch                   CB tokens to the idle cores, copy
                                                               port, dispatch order FIFO
LDPC decoder                alm_ldpc, alm_ldpc_seq,            layered offset min-sum, one
                            alm_ldpc_dp                        instance per decoder core
CRC and desegmentation      alm_crc_deseg, alm_crc_check,      CB CRC and queue per core, TB
                            alm_deseg_order,                   CRC, byte packing in token order
                            alm_deseg_unpack, alm_deseg_pack
Output DMA                  alm_out_dma                        payload, records, retirement
UCI writer                  alm_uci_out, alm_uci_segments,     UCI LLR buffer and bursts, job
                            alm_uci_issue                      reports
==========================  =================================  ===================================

Common blocks are ``alm_fifo``, ``alm_skid``, ``alm_seq_div`` (the only
divider, one quotient bit per cycle) and the RAM wrappers ``alm_ram_1rw`` and
``alm_ram_1r1w``. A wrapper holds a behavioral array up to 4,096 bits and
tiles ASAP7 fakeram or fakeregfile macros above that. Every unit has a bound
checker module with its concurrent assertions.

2.1 AXI master
--------------

Five requesters share the AXI4 master. The descriptor fetch and the HARQ
prefetch read through ``alm_axi_rd_mux``, and the HARQ write-back, the
output DMA and the UCI writer write through ``alm_axi_wr_mux``. Each block
grants AR or AW round robin, starting after the requester granted last, and
registers the granted address before it leaves the block. The write side
adds the requester's ID (2, 3 or 4) to the address, so a waiting write
request is passed over at most once by each of the other two. A read is granted only while fewer than 16 are
outstanding, counted from the grant to the RLAST handshake at the port. The
write side keeps the requester of each granted burst in a four-entry queue,
grants only while that queue has room, and takes W from the requester at its
head until WLAST. Because a write request can wait there for several bursts,
the HARQ write-back and the UCI writer may lower a request before its grant
when its CB or job is stopped, and raise it again only with the same address
and length. The output DMA holds its request until the grant.

Responses are routed by ID. R and B first pass a two-entry register slice
(``alm_axi_resp_slice``), and the ID of the beat held in the slice selects
the requester. The slice is the skid buffer ``alm_skid`` with one more
register, which reset clears and the first edge after reset sets. RREADY and
BREADY are the AND of that register and the skid buffer's ready, so they
depend on registers only, and a requester's ready acts on the port one cycle
later. The slice takes a beat in every cycle while its output drains and
lowers its ready only when both entries are full, so R keeps its rate of
one beat per cycle. Each response gains one cycle of latency. A beat or
response of an unknown ID is taken and dropped.

No output port depends combinationally on an input port, ``rst_n``
included. A ready output that must be low in reset comes from, or is gated
by, a register that reset clears. It is low from the first rising edge in
reset and rises one cycle after reset ends. This holds for RREADY, BREADY
and the three ready outputs of the register port. Synthesis lists every
path from an input port to an output port, and ``make synth`` fails if
there is one.

2.2 UCI writer
--------------

``alm_uci_out`` writes the HARQ-ACK, CSI part 1 and CSI part 2 LLRs of each
job to its UCI buffer and reports the job to the output DMA. It walks the
jobs in tag order and reads each job's entry from the UCI store. A rejected
job, a job without UCI and a job whose three classes are empty are reported
at once, in their turn. For a UCI job the three region starts are computed
in three cycles: HARQ-ACK at UCI_ADDR, and each later class one 32-byte
line after the end of the one before.

The writer is split into three modules, which are listed in the next table.
The two inner modules are joined by plain ports, because no handshake passes
between them. A segment is queued and freed by single-cycle strobes, and the
line buffer is read with the fixed latency of its RAM. Each module has a
bound checker of its own. The writer's checker keeps the assertions that
need both inner modules: the beat's job tag, the full-buffer properties and
the bound on blocked input cycles.

==================  ===========================================================
Module              Contents
==================  ===========================================================
alm_uci_out         job intake, region starts, the two modules below
alm_uci_segments    input register, class line registers, held CSI part 2 line,
                    line writes, segment allocation and state, line buffer RAM
alm_uci_issue       segment queue, address stage with drops, read stage and W,
                    response queue, per-slot counts and error flags, job
                    reports
==================  ===========================================================

Each class has a 32-byte line register into which its LLRs are packed, one
byte each, in arrival order. A beat of up to 16 LLRs either stays in the
register or completes a line, which is written to the line buffer in the
same cycle. A class's last line carries only its remaining bytes. When the
last beat of a class leaves bytes beyond a full line, the input waits one
cycle while the second line is written. The beat's class is decoded to one
bit per class before the input register, and every class computes its line
decisions (spill, end, last line, segment or page end) from its own
registers, so the class bits only select finished results. This keeps the
line-write decision within one clock period at full size.

A punctured CSI part 2 beat is taken in one cycle. Its LLRs are packed into
the HARQ-ACK register and as many zero bytes into the CSI part 2 register.
The buffer has one write port, so a CSI part 2 line that the zeros complete
is kept in a held-line register and written in the next cycle without
another line write. While a line is held, a CSI part 2 beat that completes
the next line puts it in the held-line register as the first is written,
so CSI part 2 lines reach the buffer in order. A beat carries at most 16
bytes, so a class completes at most one line in two of its own beats, and
the held line is normally written before it is needed again. The input
waits only when a punctured beat completes a line of both classes while a
line is still held, or when the held line cannot be written yet. The
writing class is chosen without the beat's take, which comes late in the
cycle, so a held line also gives way to a beat that would write a line but
waits for its segment.

The line buffer is a 1R1W RAM of 64 lines of 256 bits, used as four
segments of 16 lines. Each class fills a segment of its own, and a segment
holds exactly one burst, so it is queued for writing when it is full, when
its class ends, or when its next line would start a new 4 KB page. Bursts
therefore start on line boundaries, and only a class's last line has
partial strobes. A class whose segment leaves takes a free segment in the
same cycle. The burst address of a segment is copied from its class's line
register in every cycle while the segment is empty, rather than on its first
write, because the line-write decision comes too late in the cycle to load
it at full size. The class's line register changes only on the class's own
writes, so the copy holds the line of the first write. For the same reason
the segment's final flag and tail are taken on every write, because the
write that queues a segment is its last. At most three segments fill at once, so a full buffer always
holds a queued segment, whose data is complete, and the class that waits
for a segment waits only for the read of a burst to start. The queue passes
an address stage, which raises AW or drops the burst, and a read stage,
which streams the lines to W in AW order. The RAM keeps its read word until
the next read, so W is driven from the RAM output and the next line is read
only when the one on W is taken.

A segment is free once the first line of its burst is read. The read stage
keeps the burst's length and last strobes from that read, and a class that
takes the segment writes only the lines the read has passed. It cannot queue
the segment, and so cannot end its class there, until the burst's last line
is read. A segment whose burst is still being read is therefore taken only
when no other segment is free. The class's writes then wait for that read,
which waits on W while a HARQ write-back burst granted the address channel
first holds W, and the input waits with them (section 4.3).

A burst is dropped at the address stage when its job is marked aborted or
has an error response (BRESP bit 1), including a response offered in that
cycle. A request that waits for its grant, for example while the write
sharing's queue is full, is judged by the same rule in every cycle and
withdrawn, so the last burst of a stopped job rises at ``AWVALID`` at most 2
cycles after the error response or the ``ABORT`` write response, plus the
waits given for it (Interface specification, section 6.9). A withdrawn burst whose
first line has been read is read to its end without W, so that a class that
took its segment sees the read pass. The dropped job's beats are still
packed and its segments freed without a write. Responses return in AW order,
and a 16-entry queue holds the slot of each issued burst. A per-slot count
runs from a segment's allocation to its drop or its response, and a job is
reported once the intake has passed it and its count is zero. The allocation
is decided late in the cycle, so it reaches the count one cycle later through
a per-slot flag, which the report also reads. The report carries the job's
error flag.

The figures of the unit are given in the next table.

==========================================  =====================
Quantity                                    Value
==========================================  =====================
Line buffer                                 64 lines of 32 bytes
Segments, lines each                        4, 16
Held CSI part 2 lines                       1
Bursts awaiting a response                  16
Cycles from a job's slot to its first beat  4
Input rate, punctured CSI part 2 included   one beat per cycle
==========================================  =====================

With HARQ-ACK, CSI part 1 and CSI part 2 in turn at one beat per cycle, the
three segments fill together, and a class whose segment is full waits until
the read of the next queued burst starts. The unit test measures 130 input
wait cycles in 3,000 such beats with a ready memory (``make test
T=uci_out``), against 316 when a segment was freed after its last W beat.
With one or two classes and a ready memory the input waits only at the
start of each job, and punctured CSI part 2 beats at one beat per cycle
never wait after it.

2.3 CRC and desegmentation
--------------------------

``alm_crc_deseg`` takes the readout of every decoder core on an
``alm_readout_if`` of its own. Each core has its own readout state, CB CRC
checker (``alm_crc_check``) and bit buffer of two CBs (``alm_ram_1r1w``, 44
words of P bits), so a core's readout never waits for another core's. A
readout is written to the free half of its core's buffer, and its CB CRC
result follows the last column by three cycles.

A done that commits or skips takes an entry in its core's queue, which is
held in ``alm_deseg_order`` with two entries per core. A committed CB also
holds its bit-buffer half until the unpacker has sent the last chunk of the
CB, and a skipped CB carries its status only. A discarded readout takes no
entry, and the core's next readout overwrites the same half. A core's
``col_ready`` is low while both its entries are full or both its halves are
held, and its ``done_ready`` is low while both entries are full. A readout
cannot add an entry of its own core before its done, so a readout that has
started is never stopped by its own core's queue.

``alm_deseg_order`` pops the order FIFO of the dispatch into a register that
keeps only the core index, and offers that core's oldest entry to the
unpacker once it is there. The register is refilled in the cycle of the
take, so the order adds no cycle between CBs. The unpacker
(``alm_deseg_unpack``) reads a committed CB from the named core's bit buffer,
64 bits per cycle, and sends a skipped CB's data bits as zeros without a
read. Every buffer receives the same read address, and the read data is
selected by the core registered with the read. The TB CRC, the byte packing
(``alm_deseg_pack``) and the per-CB status then follow in token order, as
with one core.

The queues cannot deadlock the unpacker. The oldest token not yet unpacked
either has its entry, or is being decoded or read out by its core. In the
second case every entry of that core belongs to an older token and has been
taken, so at most the half of the CB being unpacked is still held, and the
readout can proceed.

The resources of each core are given in the next table.

==============================  ==================  ==============================
Resource                        Size                Use
==============================  ==================  ==============================
Readout state and CRC checker   one                 CB CRC24B, or the TB CRC for
                                                    C = 1, over one column per
                                                    cycle
Bit buffer                      2 x 22 x P bits     one half per committed CB
Queue                           2 entries           committed or skipped CB with
                                                    its status
==============================  ==================  ==============================

The one-core build (``DEC_CORES`` = 1) has the same structure with one core.
Its queue holds two entries where release 1.2 held four. This changes nothing
for committed CBs, which the two bit-buffer halves already limited to two.

3. Jobs and tokens
==================

Jobs receive tags 0, 1, 2 and so on in descriptor order. The slot of a job is
its tag modulo eight, and the next bit of the tag is a lap bit, so a unit that
has finished a job never mistakes the same slot for its next job. A slot is
written once at setup and read by the units through their read ports
(section 3.1) until it is freed, after the output DMA has retired the job
and the layer demapper has finished its packet. Each unit walks the tags in
order by itself.

Every CB of every set-up job is one token that passes every unit exactly once
and in order. Abort, parameter errors and AXI errors set flags on tokens and
never add or remove one. The front end passes exactly E LLRs for every CB,
skipped or not, so each unit can sample an abort at its own CB boundary
without losing alignment with the stream. A rejected job has no tokens; its
packet is dropped and only its record is written. Each unit keeps counts of
tokens in and out, and its checker compares them.

3.1 Job-slot table
------------------

The table sits in ``alm_job_slots`` inside job control, together with the
tag counters and the retirement of jobs. Job control allocates a slot when a
descriptor fetch completes, job setup writes the slot's parameters
(``job_param_t``) and its initial status, and the output DMA retires the
oldest job. A descriptor-index abort marks the slots that hold the job, if
it has not retired.

A slot is freed when its job has retired and the layer demapper has
reported the end of its packet on ``alm_packet_done_if``. The report comes
when the packet's last beat is taken, its padding is complete or its tail
has been dropped to TLAST, and it is registered once in the demapper. A job
with CBs always has its packet finished before it can retire. A rejected or
written-off job has no CBs, so the output DMA can retire it before its
packet arrives. Its slot then stays ready, with its lap and fields, until
the packet has been dropped. Both events come in tag order, so slots are
freed in order, at most one per cycle. The slots in use, which the
descriptor fetch and ``STATUS.JOBS`` see, are counted from the free tag
counter rather than from retirement. The demapper therefore never
meets the tag of a retired job whose slot has been reused, and it waits on
``tag_live`` alone. The HARQ table still ages
slots from the oldest unretired job, because a held job has no write-back
to wait for.

Four vectors of one bit per slot go to every unit on ``alm_slot_if``:
``ready`` (the slot holds a set-up job), ``lap``, ``abort`` and ``wb_done``.
A tag is live when its slot is ready and its lap bit matches, which the
package function ``tag_live`` tests from the two vectors given as arguments.

Parameters are read through read ports (``alm_slot_rd_if``). A unit drives a
slot index and receives a packed structure of only the fields that it uses,
named as in ``job_param_t``. The multiplexers sit with the table, one per
port, and each selects the projection of its unit (a function of the same
name in ``alm_pkg``). A combinational port returns the fields in the cycle of
the index, which the units need where the index comes with a stream beat or
is used in the cycle in which it changes. A registered port takes the index
that the unit's tag register will hold in the next cycle, and returns that
slot's fields from a register, with a setup write to the slot passed
through. Both kinds give the fields that the table holds in the cycle of
use, so the units behave as they did when the whole table reached them. The
read ports are listed in the next table.

===============  ========================  ===========================  =========================  =============
Port             Type                      Reader                       Index                      Port kind
===============  ========================  ===========================  =========================  =============
layer_demap_rd   ``layer_demap_slot_t``    layer demapper               job awaiting its packet    combinational
soft_demap_rd    ``soft_demap_slot_t``     soft demapper                input beat                 combinational
descrambler_rd   ``descrambler_slot_t``    descrambler                  job being issued           combinational
cb_split_rd      ``cb_split_slot_t``       CB splitter                  input beat                 combinational
rr_rd            ``rr_slot_t``             rate recovery                next CB to set up          combinational
prefetch_rd      ``prefetch_slot_t``       HARQ prefetch                next job to be filled      registered
writeback_rd     ``writeback_slot_t``      HARQ write-back              CB being written back      combinational
ldpc_rd          ``ldpc_slot_t``           LDPC sequencer               decoder token              combinational
crc_rd           ``crc_slot_t``            CB CRC check                 readout column             combinational
unpack_rd        ``unpack_slot_t``         desegmentation unpacker      CB leaving the queue       combinational
pack_rd          ``pack_slot_t``           desegmentation packer        chunk                      combinational
front_rd         ``out_front_slot_t``      output DMA intake            next job taking payload    registered
burst_rd         ``out_burst_slot_t``      output DMA payload bursts    next job being written     registered
record_rd        ``out_record_slot_t``     output DMA records           next job awaiting record   registered
status_rd        ``status_t``              output DMA records           job awaiting its record    combinational
===============  ========================  ===========================  =========================  =============

The status port carries the flags that the units raised for the job, with
the abort mark folded into ``ABORTED``. It stays combinational because flags
may arrive in any cycle before the record is written. The whole table is also shown on
``alm_slot_view_if``, which the units pass to their bound checkers only.
Synthesis removes it, and the unit layouts tie it off rather than give it
pins.

3.2 UCI setup and store
-----------------------

The descriptor fetch reads a 128-byte descriptor as one burst of four beats
at RING_BASE + 128 * index and hands its 32 words to job setup. The copy of
``LLR_CLIP`` and ``MS_OFFSET`` depends only on the last beat, so its edge is
unchanged.

The UCI section of the descriptor is held and derived by ``alm_uci_setup``
inside job setup. Job setup keeps the state machine and drives the module
with one enable for each state that does UCI work. The module captures words
16 to 27 with the rest of the descriptor when ``UCI_EN`` is set, and holds
the section as zero otherwise.
At capture it clears the fields that ``ACK_MODE`` leaves unused (Q_ACK, Q_RVD
and ACK_KIND with mode 0, Q_RVD with mode 2), and stores the symbol entries
from N_SYMB on as zero. The field checks of N_SYMB, ``ACK_MODE``, the three
kinds and the UCI_ADDR alignment are made in the decode state. Four states
then derive the section before the CB sizes, because N_RE_SCH takes the
place of N_RE in the division by C. They are given in the next table.

=================  ============  ==================================================
State              Cycles        Work
=================  ============  ==================================================
SETUP_UCI_COUNTS   1             hop bounds, per-hop split of Q'_A, Q'_CSI1,
                                 Q'_CSI2 and Q'_D, REs of all UCI classes,
                                 check of Q'_D against Q'_A
SETUP_UCI_SCAN     N_SYMB + 1    one symbol per cycle, selected in one cycle and
                                 added to its hop in the next: symbol sum, S_CSI
                                 and S_ACK per hop, l_CSI and l_ACK
SETUP_UCI_NEED     1             REs that steps B and C need per hop, check of step
                                 A and of the symbol sum, NL * Q'
SETUP_UCI_CHECK    1             checks of steps B and C, N_RE_SCH, byte counts
                                 Qm * NL * Q'
=================  ============  ==================================================

S_CSI(h) is the sum of M_UCI over the whole hop, because every symbol before
l_CSI(h) carries DMRS and has M_UCI = 0. S_ACK(h) sums the hop's symbols
after its first DMRS symbol in the same way. The capacity rules are checked
in additive form, for example Q'_A(h) + Q'_CSI1(h) against S_CSI(h) for step
B, so no difference can wrap. Each path holds at most one add of three
counts or one compare behind a register. A job without FH has an empty second hop
[N_SYMB, N_SYMB) with zero counts and both start symbols at N_SYMB.

The checker bound to ``alm_uci_setup`` checks every cycle from the end of
the derivation up to the next descriptor while the job is not rejected,
which includes the cycle of the slot write. It asserts
that the hops tile the symbols with each start symbol inside its hop, that
the symbol entries add up to N_RE, that N_RE_SCH and the UCI REs add up to
N_RE, and that each byte count is Qm * NL times its count of REs.

A UCI job therefore spends N_SYMB + 4 more cycles in setup, 18 at most, and
a job without UCI none. ``make test T=job_ctrl`` logs 160 setup cycles for a
TB of one CB and 247 for a TB of eight CBs with limited-buffer rate
matching, and 18 more for either with fourteen UCI symbols. Setup overlaps
the packets of earlier jobs, so with eight jobs in flight it stays far ahead
of the input.

``alm_uci_store`` in job control holds one ``uci_param_t`` of 501 bits per
slot, 4,008 bits of flops, which is below the 4,096-bit limit for an array
outside a RAM wrapper. It is written in the cycle in which setup writes the
slot table, for every slot, with ``reject`` set for a rejected or
written-off job. Such an entry keeps the descriptor and section fields and
has N_RE_SCH, the hops and the byte counts at zero, as the slot table does
with derived fields. The store counts its writes to find the slot, as the
table does. Its two read ports are combinational and are read only by the
UCI units, as listed in the next table.

==========  ========================  ===========================================
Port        Type                      Reader
==========  ========================  ===========================================
uci_map_rd  ``uci_param_t``           UCI RE map, job being planned
uci_out_rd  ``uci_param_t``           UCI writer, job being written
==========  ========================  ===========================================

A unit may read any slot, ready or not. The job-control checker asserts that
setup never writes a ready slot, that the store and the table write the same
slot, and that every ready slot's entry agrees with the table on reject,
N_RE, the layer count and Qm.

3.3 Records and UCI reports
---------------------------

The UCI writer reports every job that got a slot once, in job order, on
``uci_done`` (``uci_done_t``). A job without UCI, a rejected job and a
written-off job are reported as soon as their slot is live and every earlier
job has been reported, and a UCI job once its UCI LLRs have been taken or
dropped and every write response of its UCI bursts has returned.

The output DMA takes a report only while its record walker has none, and
holds it in a register with its ``wr_err`` bit until the walker grants the
record of its job. Because reports and records both come in job order, the
report in the register is always that of the job at the walker, and no tag
comparison is needed. A record is requested only with the report present, in
addition to the conditions of release 1.1 (intake complete, payload
responses returned, write-back done). The grant clears the register, so the
next report is taken one cycle later at the earliest. ``UCI_WR_ERR`` (bit 10)
of the record status is the OR of the slot's status bit and the report's
``wr_err``. A job without a record retires through the same grant, so its
retirement waits for its report as well.

A report costs the record six cycles after the last UCI write response at
the port, one for each register on the path given in the next table. The
interface specification (section 6.9) gives this as the bound, and ``make
test T=top_uci_waits`` measures it with the UCI write responses held back so
that each is the last event its record waits for.

======  =====================================================================
Cycle   Register reached
======  =====================================================================
n       response taken at the port
n + 1   response slice of the write-sharing block, offered to the UCI writer
n + 2   the writer's count of open segments and bursts of the slot, now zero
n + 3   the writer's report register (``uci_done``)
n + 4   the output DMA's report register, which completes the record request
n + 5   the output DMA's AW request, after the record grant
n + 6   ``AWVALID`` of the write-sharing block, after its AW grant
======  =====================================================================

The first beat of a packet waits for its job only in the layer demapper,
which returns to the pass state one cycle after a TLAST once the next job is
live, so TREADY is low for that one cycle (Interface specification, section
5). With the job set up while the packet before streams, and the last symbol
of that packet at least as long as the planning time of the job's first
record (section 4.3), its UCI tags and its descrambler jump are ready before
its first beat reaches the descrambler, and
``make test T=top_uci_waits`` finds the first beat taken one cycle after the
TLAST before it, and in the cycle it is offered when the input was idle.

A rejected job is still written and retired before its packet arrives,
because the writer reports it as soon as its slot is live. ``make test
T=out_dma`` checks that every record and every retirement follows its job's
report, including reports that arrive long after the payload, and that
``wr_err`` sets ``UCI_WR_ERR`` in the record of its own job only.

4. Front end
============

The layer demapper accepts a packet only when the next job has been set up,
and reports the end of every packet to the slot table (section 3.1).
Input beats are already in codeword symbol order, layer by layer within each
RE, so the demapper only frames them. It turns each input beat into a beat of
one or two symbols, pads a short packet and drops the tail of a long one. The
soft demapper computes two symbols per cycle as piecewise-linear functions of
each component, scales them by the layer's 8-bit scale and clips them. The
descrambler flips LLR signs with the Gold sequence (section 4.1). The CB
splitter cuts the stream into CBs of E0 and E1 LLRs and tags each beat with
its symbol index, which together with the lane gives the interleaver row.
Every unit from the soft demapper to the rate recovery takes the symbol count
of each beat from the beat itself (``count`` of ``sym_beat_t``, ``symbols`` of
``llr_beat_t`` and ``cb_beat_t``), never from the job. The front end sustains
one beat per cycle, which is 16 LLRs at 256-QAM.

4.1 Descrambler
---------------

The descrambler holds the two LFSRs of the Gold sequence as 31-bit states and
moves both on by the beat's LLR count every cycle. A job starts from the
states at bit Nc + SCR_OFFSET, which a jump pipeline computes from the job's
slot before its first beat is taken.

Stage 0 of the jump pipeline reads RNTI, N_ID and SCR_OFFSET from the slot
and multiplies c_init by the constant matrix of Nc steps of x2. The x1 state
at Nc is a constant. Each of the eight stages that follow applies three rungs
of a ladder of constant 31 by 31 GF(2) matrices, where rung r steps 2^r
positions and is applied when bit r of SCR_OFFSET is set. The matrices are a
table generated by ``rtl/fe/gen_descrambler_ladder.py``. A rung is an XOR tree
of depth five behind a select, and each state bit fans out to as many as 31
trees. Three rungs per stage are used rather than four to leave margin for
the wiring of those trees after layout. In ``make synth`` the unit's worst
path at the slow corner starts at ``rst_n`` and has 793 ps of slack.

A walk visits the job tags in order. It passes over a rejected tag in one
cycle and issues a set-up job into stage 0. Every stage holds while the one
after it is full, so the pipeline also queues the jumps of jobs that were set
up early. With nine places and eight job slots, the walk never waits for room.
If the first beat of a job waits while the pipeline is empty and the walk is
on another tag, the walk moves straight to the beat's tag, because every tag
before it must have been rejected.

A job's first beat waits only when its jump is not ready. The waits are given
in the next table, and ``make test T=descrambler`` checks each of them.

==========================================================  ===============
Case                                                        Cycles waited
==========================================================  ===============
Job set up 9 or more cycles before its first beat arrives   0
First beat offered in the first cycle the slot is ready     9
As above, with the walk moved over a tag never seen ready   10
==========================================================  ===============

The length of a job does not matter. Jobs of one beat each, back to back,
keep one beat per cycle when they were set up ahead. At the top level the
layer demapper takes a packet only once its job is set up, and its beats pass
the nine stages of the soft demapper before they reach the descrambler, so by
this count the jump is ready first. No top-level test measures this wait.

4.2 Three and four layers
-------------------------

The input port stays 64 bits wide, so an RE of three or four layers arrives
as two beats, layers 0 and 1 first and layers 2 and 3 second. The layer
demapper keeps the beat's position within its RE beside the RE count. A
first beat gives two symbols, and a second beat gives one symbol with three
layers and two with four. With three layers the beats after the demapper
therefore alternate two and one symbols. Every CB boundary falls at the end
of an RE, because E0 and E1 are multiples of NL * Qm, so a beat never
straddles two CBs.

Padding and dropping work on whole REs. A TLAST on a first beat below RE
N_RE leaves the demapper on the second beat of that RE, and it pads from
there, so layers 2 and 3 of that RE become zero LLRs. A first beat at RE
N_RE or later belongs to no RE of the job and is dropped with the rest of the
packet. As with one beat per RE, the last beat of the job is held until TLAST
so the flag reaches the record before the job can retire.

Job setup loads the layer count from bits 17 and 23 of descriptor word 1. It
forms E / Qm = NL * floor(N_RE / C) and NL * ceil(N_RE / C) in one cycle and
E0 and E1 from them in a later one, so each path holds one adder (three
times a value is the value plus twice the value). E grows to 21 bits before
the check of E1 against 15 (Ncb - F), because 32 LLRs per RE times 65,535 REs
exceeds 20 bits. A job that passes the check has E below 2^20, which is the
width kept in the slot. The layer count does not take part in HARQ
classification, so a retransmission may use another layer count than the
first transmission of its TB.

With four layers at 256-QAM a beat carries 16 LLRs, as with two. With three
layers the beats average 12 LLRs, and a 9,384-LLR CB takes 782 beats, which
is still less than the decoder's time per CB at rate 0.9.

CB_MAX is 160, because the largest four-layer TB (273 PRBs, 256-QAM, rate
948/1024, TBS 1,277,992) has 152 CBs. The CB index is eight bits and the CB
count nine. The record holds five lines of CB status after its header, so it
is at most six beats and stays inside its 256-byte block.

4.3 UCI RE map
--------------

With UCI on the PUSCH, ``alm_uci_map`` gives every beat that leaves the layer
demapper a tag (``uci_tag_t``) with its RE's class, puncture bit and
placeholder kind, by the steps A to D of the interface specification,
section 6.8. Its work depends only on the job's UCI store entry, never on the
data, so it runs ahead of the packet through a tag FIFO and across jobs. The
map walks the job tags in order like the descrambler. It passes over a
rejected tag in one cycle, emits no tag for it, and gives a job without UCI
one record of N_RE UL-SCH REs without planning. A rejected job cannot free
its slot before the walk reaches it, because jobs retire in order and every
earlier job with CBs retires only after its tags have left the map.

A planner turns each symbol that carries REs into a record of two numbers per
step: the REs the step takes in the symbol and the available REs it passes
over between two takes. A step with r REs still to place in the hop and M
available takes min(r, M), so the available counts of B, C and D follow from
the takes before them in one cycle each. Only a step that ends inside the
symbol (0 < r < M) divides, and each step has its own ``alm_seq_div`` with a
12-bit quotient, so the four divisions of a symbol run side by side. Symbols
without REs, DMRS symbols without data among them, produce no record. The
counts of each step are reloaded at the first symbol of a hop. A job without
UCI is one record, queued in the cycle the walk reaches it.

The planning time T of a record is the number of cycles from the queueing of
the record before it to its own queueing. It is the sum of the parts given in
the next table.

==================================================  ==========
Part of the planning time                           Cycles
==================================================  ==========
Move of the walk to the next job                    1
Rejected job passed over                            1 each
Symbol without REs passed over                      1 each
Symbol with REs, no step ending inside it           6
Symbol with REs, one or more steps ending inside    18
Job without UCI, after the move                     0
==================================================  ==========

A symbol with REs takes one cycle to read its entry, one cycle for each of
steps A to D and one cycle to queue the record, which gives 6. A step that
ends inside the symbol starts its division at the end of its own step cycle,
and the division takes 12 cycles, one per quotient bit. Step D starts last,
so its division ends 1 + 4 + 12 cycles after the read began and the record is
queued in the cycle after, which gives 18. A division in step A alone ends
three cycles earlier, but the table keeps 18 for every symbol that divides.

Records wait in a two-entry queue, so the planner works up to two symbols
ahead of the one being classified. The classifier takes one beat per cycle
through five registered stages: the beat source, then one stage for each of
steps A to D. Each step stage keeps a down-counter of REs to pass over and a
count of takes left, both loaded from the record at the symbol's first RE,
and takes an RE when it is available to the step and the down-counter is
zero. Availability follows the takes of the stages before: B never takes an
RE of A, C takes reserved REs but no HARQ-ACK ones, and D takes only reserved
REs. Both beats of a three- or four-layer RE see the same counters, which
move on the RE's last beat. The last stage forms the tag. It marks
``sch_last`` by counting UL-SCH REs down from N_RE_SCH, which equals the
number of UL-SCH-class REs whenever the UCI section passed the capacity
checks of the interface specification, section 4.3.

Every stage moves only when the 32-entry tag FIFO has room, so a beat in
flight always lands and no ready path runs back from the descrambler. The
FIFO holds 32 tags of 15 bits in flops.

A queued record reaches the tag port through six registers: the five stages
and the tag FIFO. With every tag taken as it is offered, the unit keeps the
bounds given in the next table, where T is the planning time of a record and
B is the number of beats of the record before it.

==============================================  ===============================
Event                                           Bound
==============================================  ===============================
Tags of one record                              one per cycle
First tag of a job while the walk waits at      T + 6 cycles after the slot
the job's slot                                  becomes ready
Cycles without a tag between the last tag of    max(0, T - B)
a record and the first tag of the next
==============================================  ===============================

The third bound holds because the planner starts a record in the cycle it
queues the one before, and that record's B beats leave the queue one per
cycle from the next cycle on at the earliest. The queue's second entry holds
a finished plan back only while the record two ahead still streams, and the
record before has then not yet started. For the first record of a job whose
slot becomes ready after the walk has reached it, the later of the second and
third bounds applies. The first tag of a UCI job therefore comes 25 cycles
after its slot becomes ready when its first symbol carries REs and a step
ends inside it, one cycle more for each symbol without REs before it, and 38
cycles at most. A job without UCI has its first tag after 7 cycles.

The input keeps one beat per cycle wherever a record has at least as many
beats as the planning time of the record after it. Within a job T is at most
30 cycles, because at most 12 symbols without REs lie between two that carry
REs, and across jobs it is at most 38 cycles, with six rejected jobs (the
other two slots hold the jobs on either side) and 13 symbols without REs
passed over. Every record of 64 beats or more is
therefore followed without a lost cycle.

Only the planning share of the input stalls is held to zero, for every job
inside this claim. Two other waits of a UCI job are accepted
and are reported with their counts instead. A packet that arrives as its job
is set up waits for the job's first tag (section 4.4), because its first
symbol has no symbol streaming before it. A class of the UCI writer that
must take the segment whose burst is still being read waits for that read,
which can itself wait on W behind a HARQ write-back burst (section 2.2).
The verification plan, section 2, gives the rule by which each input stall
cycle is charged to one cause.

``make test T=uci_map`` judges every record against these bounds, with every
tag taken at once. The testbench finds the symbols in which a step ends
inside the symbol from the steps of the interface specification, section
6.8. It runs random UCI sections with symbols of 1 to 72 beats and of up to
eight PRBs, jobs without UCI of up to 40 REs, parameter errors and rejected
jobs, first back to back and then each job set up only after the tags of the
job before have left. It also runs fixed jobs with frequency hopping,
256-QAM and DMRS only on symbols 0 and 7, whose steps end either on the first
data symbol of each hop (1 and 8) or on three symbols in a row (1 to 3 and 8
to 10). Their cycles without a tag are given in the next table.

=================================================  ===========================
Case                                               Cycles without a tag
=================================================  ===========================
360 beats (30 PRBs, two layers), steps on one      0
symbol
64 beats (two or four layers), steps on one        0
symbol or on three
12 or 24 beats, steps on one symbol                0
24 or 32 beats, steps on three                     0
12 beats, steps on three                           4, 5 and 5, before symbols
                                                   2, 3 and 10 (bound 6 each)
=================================================  ===========================

In every fixed case the first tag is offered 26 cycles after the job's slot
is ready, which is the bound for an empty DMRS symbol 0 followed by a symbol
in which every step divides.

4.4 UCI tags in the descrambler
-------------------------------

The descrambler takes one tag from the UCI RE map with each input beat. A
beat waits for its tag and a tag waits for its beat, and both are taken in the
same cycle, so the pair keeps one beat per cycle when both are offered. The
jump pipeline is unchanged. The tag travels with the beat through the output
FIFO as ``llr_tag_beat_t``, and the checker asserts that the tag's job and
last flag equal the beat's. The UCI RE map offers a UCI job's first tag up to
38 cycles after its slot becomes ready, and 25 cycles after it when the first
symbol carries REs and divides (section 4.3). That is later than the jump's
nine, so the tag rather than the jump sets the wait of a first beat whose job
was set up just as its packet arrived. The beats before the descrambler then
fill the buffers of the front end, and the input stalls a few beats into the
packet. The first beat reaches the descrambler 12 cycles after the slot
becomes ready, so the input loses the cycles by which the first tag comes
later than that. When the job is set up while the packet before it streams,
the tag is planned during that packet, and ``make test T=top_uci_waits``
finds the first beat taken one cycle after the TLAST before it.

Placeholders are applied after the sign flips when the tag's kind is not
zero. Every beat starts on a symbol, so lane n holds LLR n mod Qm of its
symbol, and the lane pattern is a constant per lane for each Qm. The lane
rules are given in the next table, with k = n mod Qm.

==========  =========  ============================================
Kind        k          Output lane
==========  =========  ============================================
0           any        LLR negated where the sequence bit is 1
1           0          as kind 0
1           1          negated where the sequence bit of lane n - 1
                       is 1 (a y placeholder)
1           2 and up   zero (x placeholder)
2           0 and 1    as kind 0
2           2 and up   zero (x placeholder)
==========  =========  ============================================

The selection adds a two-input multiplexer per lane before the negation. A
punctured beat carries ACK_KIND in its tag, because its LLRs go to HARQ-ACK.
``make test T=descrambler`` compares every lane against a computation of the
placeholders in the testbench, on jobs of every Qm and layer count with the
kinds drawn per class, and runs beats far ahead of their tags and tags far
ahead of their beats.

4.5 UCI demultiplexer
---------------------

``alm_uci_demux`` sits between the descrambler and the CB splitter and
routes each tagged beat by its class and puncture bit, as given in the next
table. Its output to the CB splitter keeps ``llr_beat_t``, with ``last`` taken
from the tag's ``sch_last``, so the CB splitter sees exactly
NL * Qm * N_RE_SCH LLRs per job and is unchanged.

====================  ================================  =============================
Beat                  To the CB splitter                To the UCI writer
====================  ================================  =============================
UL-SCH                the beat                          nothing
HARQ-ACK, CSI1, CSI2  nothing                           the beat in its class
UL-SCH, punctured     zeros of the same count           the beat as HARQ-ACK
CSI2, punctured       nothing                           the beat as CSI2 with
                                                        ``punct`` set
====================  ================================  =============================

The UCI writer adds the LLRs of a beat with ``punct`` set to HARQ-ACK and
as many zeros to CSI part 2 (section 2.2).

Both outputs leave through ``alm_skid`` buffers, whose ready is a register,
so the input ready is formed from two registers and the tag of the beat at
the input, and no ready path runs through the unit. A punctured UL-SCH beat
needs room on both sides in the same cycle. The unit takes one beat per
cycle, a punctured one included, and adds one cycle of latency.
``make test T=uci_demux`` checks both streams against the routing rules,
counts no stall cycle at full rate with punctured CSI2 beats, and shows UCI
beats passing while the CB splitter side is held.

4.6 Transform deprecoder
------------------------

``alm_tp_deprecode`` sits between the layer demapper and the soft demapper.
It passes a job without transform precoding on a bypass of one register
stage and turns every symbol of a transform-precoded job into M_sc samples in
order of i, by the arithmetic of the interface specification, section 6.10.
The unit has an input side, three symbol buffers, the engine
(``alm_tp_engine``) and an output side. The slot-read port gives TP_EN and
the size index of the job whose beat is at the input.

Each buffer is five banks of ``alm_ram_1r1w`` of 810 words of 36 bits, in
every build. A point's position b_d in dimension d is written in the digits
of that dimension's stages: bit pairs from the top in dimension 1 (the last
digit a single bit when p is odd), base-3 digits in dimension 2 and base-5
digits in dimension 3. The point lies in bank (sum of all digits) mod 5 at
address ((b1 mod N1/4) * N2 + b2) * N3 + b3. The points of one butterfly
differ in one digit, so they lie in different banks, and every bank holds
M_sc / 4 words. ``alm_tp_locate`` forms bank and address from the digits in
three pipeline stages. Its two products stay below 810, so they are built
ten bits wide, and no divider or modulo is needed because every position is
kept as digits.

The buffers take their roles in turn, and each role takes the buffers in
symbol order. The roles are given in the next table.

==========  ==============================  =====================================
Role        Entered when                    Access
==========  ==============================  =====================================
FREE        the output side has issued the  none
            symbol's last read
INPUT       the input side takes the first  input side writes one point per RE
            RE of a symbol
FULL        the last RE's write is issued   none
TRANSFORM   the engine starts               engine reads and writes every bank
READY       the engine is done, or at once  none
            for a padded symbol
OUTPUT      the output side starts the      output side reads one point per
            readout                         cycle
==========  ==============================  =====================================

The input side writes RE n to the point (n mod N1, n mod N2, n mod N3),
stepping the three positions by one as digit counters. It keeps for the
symbol the job tag, the size, whether any RE was a padding RE, whether the
symbol ends the job, and the scale and gain of the last RE. The factor
F = rnd(C * G, 6) is formed from the gain while the last write is in the
locate pipeline, so the output side needs no multiplier for it. The record
also carries the constants of the size (p, q, s, M_sc and the steps u_d), so
the readout reads no table. A symbol's
first RE waits only while no buffer is FREE.

The engine's bank ports go to the buffer in TRANSFORM. Requests are
registered on the way in and read data on the way out, so read data returns
three cycles after the request and a read sees every write issued a cycle
before it. A padded symbol is never transformed, and its samples leave as
zeros with scale 0 and ``pad`` set.

The output side steps k_d = (i * u_d) mod N_d as digit counters by the
per-size steps u_d, reverses the digits of each k_d to its position and reads
the point through the same locate pipeline. Each component z gives
x = sat_16(rnd(z * F, 14)), and the sample leaves as a one-symbol beat with
the symbol's scale. Samples pass a 16-entry FIFO, which passes a sample
straight on when it is empty. A read is issued only while the samples in
flight and in the FIFO number fewer than 16, so the readout stops with the
soft demapper and the FIFO never overruns. A job on which the engine or
sat_16 saturated in a symbol that is not padded gets one ``TP_SAT`` pulse,
raised as its last sample enters the FIFO, so it comes no later than that
sample leaves.

A beat of a job without transform precoding is taken only while every buffer
is FREE and the output side is empty. A bypass beat therefore never overtakes
a sample, and while it is held it leaves ahead of any sample of a later job.
A transform-precoded job behind a bypass job enters at once.

The cycles of the rotation are given in the next table, counted between the
clock edges at which the events are taken. They were measured by ``make test
T=tp_wrap_smoke``.

==================================================  ===============
Interval                                            Cycles
==================================================  ===============
Last RE taken to engine start                       2
Engine done to the next start, symbol waiting       1
Engine done to the symbol's first sample            8
Last RE taken to first sample, 12 points            41
Readout of a symbol at full output rate             M_sc
==================================================  ===============

The engine starts in the cycle in which the symbol's last write is issued,
because its first read comes at least one cycle after start, and the
checker holds it to that. The output side takes a symbol in the cycle its
transform is done and issues its first read in that cycle. At 12 points the
last RE and the first sample are taken 41 edges apart against 3.5 * M_sc =
42, and 32 of those cycles are the transform, so at most one cycle is left to
spare there.

With three buffers the symbol period is the largest of the input time, the
transform time plus one cycle and the readout time. The transform times
measured at full input rate are given in the next table for the sizes of the
interface specification, section 6.10, against the budget of 3.5 * M_sc
cycles per symbol. The same run covers all 53 sizes, and the worst is
12 points at 2.67 cycles per point. ``make test T=tp_wrap_smoke`` also runs
270 PRBs with the input at one RE per 3.5 cycles and counts no stall cycle.

======  ======  ==================  ======================  ==========
M_RB    M_sc    Transform cycles    Symbol period at 1 RE   Budget
                                    per cycle (cycles)
======  ======  ==================  ======================  ==========
1       12      32                  33                      42
2       24      62                  63                      84
5       60      83                  84                      210
27      324     571                 572                     1,134
162     1,944   4,778               4,779                   6,804
270     3,240   7,478               7,479                   11,340
======  ======  ==================  ======================  ==========

On reset every buffer returns to FREE, the engine and both sides go idle and
queued samples are dropped. The input is not ready during reset and takes a
beat in the first cycle after it.

5. Rate recovery, CB buffers and HARQ
=====================================

Three CB buffers rotate in CB order through FILL, COMBINE and DRAIN. A
buffer holds columns 2 to 67 of the circular buffer as 12-bit accumulators in
P/32 single-port banks, with a valid bit per word so a cleared word reads as
zero. The HARQ prefetch unit fills buffer n+1 (clear, then prefetch of a
retransmission's stored columns) while the rate recovery combines into
buffer n and buffer n-1 drains to the decoder and to the write-back unit.
``alm_harq_mgr`` holds these two units, the decoder's token queue and the
merge of their status flags, in which prefetch flags go first. The pool
answers a decoder column read after ``COL_READ_LATENCY`` cycles of
``alm_pkg`` (three). The dispatch registers the data once more, so every
decoder core is built for four cycles (section 6.1).

The rate recovery runs one address generator per interleaver row. Each row
starts at its own filler-free offset, skips the filler region and wraps at
Ncb - F, mapping positions to (column, lane) with running counters. Row 0
starts at q0, which job setup has already reduced below Ncb - F. LLRs are
gathered per row in a write-combining register and flushed to their bank as
read-modify-writes through per-bank queues, with forwarding between flushes
to the same word. Accumulation is exact, so the result does not depend on
flush order. Each beat holds one or two symbols, and its own count sets how
far the rows step. The beats of one CB may therefore mix the two counts, as
they do with three layers, and the rate recovery never reads the layer count.

The next CB is set up while the current one streams. It is the CB of the
filled buffer after the current one, whose token the buffer pool shows
beside the token at the combine pointer, or else the CB whose fill has
begun, whose token the HARQ prefetch shows from its first step on. Its job
selects the slot, and its CB index the E0 or E1 row offset. The set-up only
reads the slot, so it runs while the buffer is still being filled. The row
starts take 5 + Qm cycles and are written into a second start register of
each row. In the cycle of the current CB's last beat the rows take these
starts, and the word each row was combining moves to the row's final-word
register, which its bank serves ahead of the row's queue. Every flush
carries the index of its CB buffer, so the closed CB's final words and
queued flushes land in its own buffer while the next CB's flushes go to the
next buffer, and a bank forwards a sum only between flushes of the same
buffer. Once no flush of the closed CB is left in a row or a bank, its
buffer is handed on to DRAIN. The next CB is opened only once its buffer is
filled, and its skip bit is taken from the filled buffer's token.

The first beat of a CB is therefore taken in the cycle after the last beat
of the previous CB, within a job and from one job to the next, whenever the
next buffer is filled by then. The set-up of the CB after the next one
starts only once the closed CB has been handed on, and a last beat waits
until the CB before it has been handed on, so a CB shorter than that drain
and a set-up together stalls the input at its end. The input also waits
for a buffer whose fill is not done, as for a retransmission whose prefetch
is still reading.

``alm_rate_recover`` holds no logic of its own. It instantiates and wires
its parts, which are listed in the next table.

====================  ==========  ==================================================
Module                Instances   Contents
====================  ==========  ==================================================
alm_rr_input          1           two-beat input queue, set-up of the next CB from
                                  the job slot, the streaming and the closing CB,
                                  LLR selection of the rows and pop of the row queues
alm_rr_row_start      1           row start positions, filler mapping and the
                                  two-bit-per-stage division into word and lane
alm_rr_row            8           address walk, next CB's start, write-combining
                                  register, final-word register and a two-entry
                                  flush queue of one interleaver row
alm_rr_bank           P/32        lowest-row-first arbitration of the row queues and
                                  the read-modify-write pipeline with forwarding
====================  ==========  ==================================================

The write-back unit reads a drained buffer line by line and writes it to the
context's soft buffer in bursts of up to 16 beats. The lines wait in a
32-line 1R1W RAM behind a four-line register queue, which is refilled ahead
of the W channel. A burst's address is issued only once every line of the
burst is held, so its W beats then follow at one per cycle.

While an error response is shown at the unit's B input, the address request
is held low, whether the response is taken at once or waits behind the end
marker of the job before or for room in the flag queue. Once the response is
taken, the CB's remaining bursts are dropped. A request of that CB that the
write sharing has not granted is withdrawn and its beats are discarded from
the RAM, and a request of a later CB is raised again with the same address
and length. These are the only cases in which a request falls without a
grant. No burst of a CB is therefore granted from the first cycle its error
response is shown at the unit. That is one cycle after the response at the
port when the write-response register is free, and AWVALID rises at the port
one cycle after the grant, so AWVALID of a stopped CB's burst rises at most 1
cycle after the error response at the port, plus one cycle for every cycle
the response waits behind an earlier one.

A retransmission's first fill waits until every earlier job on its HARQ
context has its write-back responses. The context's readable state is then
final, which is what keeps a queued retransmission from combining a buffer
that an earlier job failed to write.

5.1 Compressed soft buffers
---------------------------

A job can store its soft buffers in 6 or 4 bits per position instead of 8
(``SB_FMT``, interface specification section 6.5), which cuts its prefetch
and write-back traffic to three quarters or one half. Only the stored copy
is compressed. The CB buffers, the rate recovery and the decoder still work
on the full-precision combined values, so a first transmission decodes the
same in every format and only later transmissions see the quantization.

Both directions keep one line per cycle, so FILL and DRAIN take the same
cycles as with 8 bits and the buffer pool does not change. Two leaf units
convert between lines and beats, and both restart at every CB base. With
8 bits they pass lines through unchanged.

``alm_sb_pack`` sits between the write-back unit's line reads and its burst
buffer. One register stage compresses the 32 values of a line. A negative
value is rounded as (v + h - 1) >>> s for s > 0, and kept as it is for
s = 0, which equals the specification's rounding of the magnitude, so each
lane needs one adder ahead of its clamp.
A gearbox then joins the codes into beats in 64-bit words: a line is four
words at 8 bits, three at 6 bits and two at 4 bits, so the carry never holds
more than three words. When the CB's last line completes a beat and leaves a
remainder, as it can at 6 bits, the remainder leaves as a partial beat in
the next cycle, and no line can arrive in that cycle because the next CB's
reads have not started. The write-back unit counts its bursts in beats and
reads a line only while the line's first byte lies inside the bursts already
started, so a 6-bit line can be split between two bursts. A burst's address
still rises only once all of its beats are in the burst buffer, and the
burst carries the byte count of a partial last beat for the strobes.

``alm_sb_unpack`` takes the prefetch's R beats and gives FILL one line per
cycle. It holds one beat and the codes left over from the beat before, and
it lowers RREADY while those codes still hold a whole line, so R runs at one
beat per two lines at 4 bits and three beats per four lines at 6 bits. It
takes exactly the CB's beats and drops the bytes past line K_old - 1 in the
last one. Error responses are tracked by the prefetch itself, which takes
every beat of an errored CB and then clears the buffer again, as with
8 bits.

The HARQ table keeps the format and, for a compressed format, the shift of
each context's stored buffer, and a retransmission in another format is new
data with ``HARQ_LOST``. The stride moves every CB but the first, and a
write-back in a new format would overwrite stored CBs that the prefetch has
not read yet, so no conversion is attempted.

A write-back error stops the CB's later bursts and can leave a 6-bit line
half written. The context is then not readable under the readable rule of
the interface specification (section 6.3), which holds for a queued
retransmission as well, so that line is never read.

6. LDPC decoder
===============

The decoder processes one Zc-wide circulant per cycle over P lanes. At the
start of a CB the used columns are copied from the draining CB buffer into
the posterior memory. For each layer the posterior of each edge's column is
read, rotated, reduced by the old check message and kept in the Q memory,
while the check lanes track the two minima, the index and the signs. The
compressed messages (two minima, index and one sign per edge) are formed with
the offset and stored, and the write phase adds them to Q, rotates back and
writes the posterior. The read phase of one layer overlaps the write phase of
the previous one, and a one-bit-per-column scoreboard stalls a read of a
column whose write is still in flight, so results equal the sequential
layered schedule. Up to three layers are open at once (one writing, one
waiting for the write port, one with its reads done), and write phases never
overlap. Each Q word also keeps the sign the posterior had when it was read,
which the early-termination sign-change flag needs. The decoder takes one CB
at a time, so the copy-in of the next CB does not overlap the CRC check of
the previous one.

The enables and addresses of the posterior, Q and check memories fan out to
57 to 72 macro tiles each. They are therefore registered inside the RAM
wrappers (the ``CONTROL_STAGE`` parameter), one copy for every four tiles,
and the datapath computes them a cycle ahead from the same pipeline state.
Write data still arrives in the cycle of the access, so no latency is added
and the sequencer's hazard distances are unchanged.

6.1 Decoder cores
-----------------

The block has DEC_CORES decoder cores, set at build time by the define
``ALM_DEC_CORES`` (1 or 2, 2 by default) in the way ``ALM_P`` sets P. A core
is one ``alm_ldpc`` with its own posterior, Q and check memories and its own
slot read port, so the cores share no memory. The front end, rate recovery,
CB buffers and HARQ manager are shared. ``CONFIG`` bits 27:24 give the core
count (Interface specification, section 3).

``alm_dec_dispatch`` sits between the CB buffer pool and the cores. Its ports
are given in the next table.

=============  ==========  ============  =========================================
Port           Modport     Payload       Connects
=============  ==========  ============  =========================================
dec_token      sink        cb_token_t    DRAIN tokens of the pool, in token order
dec_col        decoder     column read   column reads and release to the pool
core_token[c]  source      cb_token_t    token to core c
core_col[c]    pool        column read   copy port of core c
order          source      dec_order_t   dispatch order to ``alm_crc_deseg``
=============  ==========  ============  =========================================

A core is idle, with its token ready high, from the cycle after the done of
its last token is taken. The dispatch hands the token offered by the pool to
the lowest-numbered idle core, and only while no copy is open and the order
FIFO has room. A copy opens at the hand-off and closes with the release of
the core that took the token (the owner). For a skipped token, or one whose
job is aborted, the release comes one cycle after the take. Otherwise it
follows the owner's last column response. One CB buffer is therefore copied
at a time and the pool sees one reader. The owner's requests and release go
to the pool, and those of the other cores are not passed on. While every core
is busy the DRAIN token waits, and the rotation of the CB buffers and the
stream input wait with it.

The pool answers a column read COL_READ_LATENCY (3) cycles after the request.
The dispatch registers the P x 8-bit response once, because the data fans out
to every core, and gives ``rsp_valid`` to the owner alone. Each core is
therefore built with a read latency of CORE_COL_LATENCY (4) cycles in both
builds, and a copy takes one cycle longer than the pool's latency alone would
give.

At each hand-off the dispatch pushes the entry {core, job, cb}
(``dec_order_t``) into the order FIFO, an ``alm_fifo`` of ORDER_DEPTH (8)
entries, in the same cycle. ``alm_crc_deseg`` keeps a queue of CORE_ENTRIES
(2) entries per core, which a committed or a skipped done enters, and holds a
core's readout while both of its entries are full (section 2.3). Its unpacker
pops the order FIFO and takes the oldest entry of the named core once it is
there. The TB CRC, the payload bytes and the per-CB status thus leave in token
order, skipped CBs included, whatever the order in which the cores finish
(Interface specification, section 7).

The scheme cannot deadlock. The oldest token not yet unpacked is either in its
core's queue, where it is the oldest entry and is unpacked next, or still in
decoding or readout in its core. In the second case the queue of that core is
empty, because every entry the core made before belongs to an older token,
which has been unpacked, so the readout finds a free entry. A core thus holds
at most three tokens (two entries and one in decoding or readout), and an idle
core at most two. At a hand-off the order FIFO holds at most five entries with
two cores, and six after it, so it never stalls the dispatch. The dispatch
checker asserts that a token offered while a core is idle and no copy is open
is always taken.

A reset acts on the whole block. Every token held by a core, every entry in a
core's queue, the order FIFO and the open copy are dropped with every job in
flight, and the dispatch leaves reset with no copy open and an empty order
FIFO. No valid or ready output of the dispatch is high from the first rising
edge in reset.

The one-core build (``ALM_DEC_CORES=1``) keeps the dispatch, the order FIFO
and the read latency of four cycles. Its core field is one bit and always
zero, and its unpacker reads one queue. The targets of section 8 apply to both
builds.

The checker of the dispatch asserts one hand-off at a time to the
lowest-numbered idle core, one open copy, requests, releases and read data of
the owner only, and order entries that leave in hand-off order and never find
the FIFO full. ``make test T=dec_dispatch`` drives random decode times, skipped
tokens, a slow unpacker and resets in traffic against a model of these rules.
A checker bound at the top (``alm_dec_order_sva``) follows every token from
its hand-off to the unpacker. It asserts that tokens leave in hand-off order
with their core, job and CB, that at most six are in flight, that the core of
the oldest token is never held by a full queue or two held halves before that
token's entry is queued, and that the entry is offered to the unpacker as soon
as it is.

7. Memories
===========

The RAMs at P = 384 are given in the next table. The decoder RAMs and the CB
bit buffer are built once per decoder core.

====================  ====================  =======  ==================================
RAM                   Words x bits          Ports    Note
====================  ====================  =======  ==================================
CB buffers            3 x 12 x 66 x 384     1RW      one bank per lane group
Posterior             68 x 3840             1R1W     10-bit posterior per lane
Q memory              40 x 4608             1R1W     Q and the old sign per lane
Check messages        46 x 14592            1RW      compressed, one word per row
CB bit buffer         2 x 22 x 384          1R1W     readout to desegmentation
Write-back lines      32 x 256              1R1W     HARQ write-back data queue
UCI lines             64 x 256              1R1W     four 16-line segments of the
                                                     UCI writer
Symbol buffers        3 x 5 x 810 x 36      1R1W     transform deprecoder, in every
                                                     build
====================  ====================  =======  ==================================

8. Budgets
==========

At 320 MHz, 2.0 Gb/s is 6.25 payload bits per cycle, so an 8,424-bit CB of
base graph 1 at Zc = 384 must be decoded in at most 1,348 cycles. At rate 0.9
(five rows, 79 edges) eight iterations are estimated at 1,010 to 1,150
cycles with two layers in flight. At rate 1/3 (46 rows, 316 edges) the
estimate is about 4,700 cycles, against 6,739 cycles for 0.4 Gb/s. Measured
figures are reported in the README with the make target that produced them.
