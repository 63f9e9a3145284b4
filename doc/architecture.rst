Benalla-PRP microarchitecture
=============================

Every frame that enters the box is written once into a shared,
SECDED-protected buffer, decided on by one in-order frame pipeline, and read
out once for each port that takes it. The core runs at 575 MHz on 64-bit
words. Each XGMII port runs on its own 156.25 MHz clock, which it uses for
both directions. What the block does at its pins is specified in the
interface note. This note describes how it is built, and checks its budgets.

::

   XGMII rx --> bnl_port --> bnl_ingress --> bnl_bufmgr --> bnl_decide
   host in  --> bnl_mgmt ----^  ^            line writer    node, drop, proxy
   built    --> bnl_sup --------+                               |
                                                                v admission
                             bnl_bufmgr  <----- commit ----- bnl_fwd
                             owed masks  ----- enqueue ----> class queues
                             readers     <----- dequeue ----- scheduler
                                 |
   XGMII tx <-- bnl_port <-- bnl_editor
   host out <-- bnl_mgmt <------+

Clocks and crossings
--------------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Contains
   * - Core
     - ``clk_core``, 575 MHz
     - every unit except the MACs, including the AXI4-Lite slave and both
       host stream adapters
   * - Port 0, 1, 2
     - ``lan_a_clk``, ``lan_b_clk``, ``interlink_clk``, 156.25 MHz each
     - one MAC and the port side of its crossings

The core domain has a second reset, ``rst_bus``, for the bus interfaces, so
that a core reset alone never hangs the SoC bus. Only the crossings below
join the domains, and each sits behind a ``bnl_`` wrapper in ``rtl/cdc``.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Crossing
     - Depth
     - Sizing
   * - Ingress data FIFO, per port
     - 16 words
     - The MAC writes at most one word per port cycle and the core reads
       faster (see budgets), so only the pointer round trip must be covered.
       A write reaches the core through the Gray pointer in one port cycle
       plus three core cycles, the arbiter grants within four core cycles,
       and the read pointer returns in three port cycles, about 6.2 port
       cycles in all. One entry is kept in reserve for the error marker of a
       frame cut by overflow. Eight entries would do, and 16 gives twice the
       margin.
   * - Egress data FIFO, per port
     - 16 words
     - The port reads one word per port cycle. Refill takes the read
       pointer's three core cycles, up to eight core cycles for the port's
       read slot, about six for decode and editing, and three port cycles
       for the write pointer, about 6.1 port cycles in all. The MAC keeps four
       words in a prefetch stage and starts a frame once four words or the
       last word wait there. The core refills at up to 2.3 words per port
       cycle, so the prefetch and the FIFO together cover the refill time,
       and the FIFO lets the core run ahead.
   * - Statistics FIFO, per port
     - 8 records
     - At most one receive and one transmit record per minimum frame time of
       10.5 port cycles, and the core drains a record every cycle, so four
       would do. Eight leave room for a burst of short error fragments.
   * - Port cycle counter, per port
     - 16 bits
     - Gray code, launched from a port register and taken through two
       synchronizer flops and an input register in the core, so a new count
       is seen one port cycle plus four to five core cycles after its port
       edge (7.7 to 8.7 core cycles in ``mac_ptp``). One bit changes per port
       cycle, so any sample is a valid count.
   * - Port configuration, per port
     - 12 bits
     - Request and acknowledge handshake, repeated after any reset of either
       side and after every commit.
   * - Link up, per port
     - 1 bit
     - Registered in the port domain, then ``bnl_sync2`` into the core, so
       a change is seen one port cycle plus two to three core cycles after
       the MAC's fault state changes.

Each FIFO carries a reset handshake. A side that enters reset holds its
request until the far side has acknowledged and cleared its pointers, and
both sides stay inactive until both are out of reset with no request or
acknowledge outstanding. The interface note allows ten port cycles from the
end of the later reset until the port is ready, and ``mac_resets`` and
``mac_resets_b`` measure 6 to 8 in ``make test``.

A side can be reset again during the tail of its previous handshake, while
an acknowledge of the earlier reset is still on its way back. To avoid taking
that stale acknowledge and resuming early, a side counts an acknowledge only
once it has seen it low since its reset began, or after a hold of 18 core or
5 port cycles. Each side also keeps its published pointer through its own
reset and clears it only once the far side is seen to ignore it, so the
reader never compares against a pointer that jumped.

Every synchronizer samples a register of the sending domain with no logic
between them, because a gate of two changing inputs can pulse and the pulse
can be taken as a valid level. The MAC forms link up from the two bits of its
fault state, so it is registered in the port before it crosses. The only gate
before a first synchronizer flop in the netlist is its own synchronous reset,
which is quiet near the receiving edge.

Every crossing path is held to half a core period in the constraints. The
egress write pointer and the ingress read pointer can step on consecutive
core edges, so the bits of one step must reach the far side within one core
period of each other, or a sample can mix two steps into a count that was
never written. Half a period leaves the other half for the skew of the
sending clock tree.

``port_ready`` in the core is the AND of the core-side states of the port's
three crossings. It gates the port's ingress ``valid`` and egress ``ready``,
and the port configuration is sent again for as long as the port is not
ready.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Top module
     - Job
   * - Port and MAC, three instances
     - ``bnl_port``
     - XGMII receive and transmit, link fault handling, FCS check, strip and
       generation, runt, oversize and code-error detection, start-of-frame
       cycle capture in the first register behind the pins, the last step of
       the one-step correction, statistics records, and the port side of the
       crossings
   * - Timestamp unit
     - ``bnl_tsu``
     - time counter T and the matched port references (C_ref, T_ref)
   * - Ingress
     - ``bnl_ingress``
     - input slots and word arbiter over the three port FIFOs and the host
       channel, per-source parse context, ingress time
   * - Shared buffer manager
     - ``bnl_bufmgr``
     - slot calendar, line writers and readers, cell allocator, descriptor
       table, owed masks and release, poison flags, leak audit, SECDED
   * - Decision pipeline
     - ``bnl_decide``
     - node, window, drop-table and proxy stages on one hashed-table engine
       per table, admission hand-off, drop-table write-back, commit
   * - Forwarding and queues
     - ``bnl_fwd``
     - destination rules, class, admission, per-port class queues, scheduler,
       flush and next-pointer recovery
   * - Egress editor
     - ``bnl_editor``
     - one context per egress port for trailer removal, padding, trailer
       append and the correctionField update
   * - Supervision engine
     - ``bnl_sup``
     - supervision transmit, supervision learning, LAN silence monitors
   * - Management and host port
     - ``bnl_mgmt``
     - AXI4-Lite registers with shadowed configuration, MIB counter RAM,
       interrupts, host stream adapters, table access, error injection

Units meet only through the interfaces in ``rtl/if``:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Interface
     - From, to
     - Carries
   * - ``bnl_rx_if``
     - port FIFO, host adapter, supervision engine to ingress
     - frame words with first, last, error, start-of-frame cycle and lane
   * - ``bnl_wr_if``
     - ingress to buffer manager
     - one word per cycle with source, parse result and ingress time on the
       last word, and per-source room and the record queue's hold level
       back
   * - ``bnl_rec_if``
     - buffer manager to decision pipeline
     - frame record: handle, cell list, length, source, parse result, time
   * - ``bnl_admit_if``
     - decision pipeline to forwarding
     - admission query, answered ``AdmitLatency`` (2) cycles later
   * - ``bnl_commit_if``
     - decision pipeline to buffer manager
     - descriptor, owed mask, or release of an unwanted frame
   * - ``bnl_enq_if``
     - buffer manager to forwarding
     - handle, destinations, class, after the owed mask is set
   * - ``bnl_deq_if``
     - forwarding to buffer manager, per port
     - scheduled handle for the port's reader
   * - ``bnl_flush_if``
     - forwarding to buffer manager
     - owed-bit clears and the next-pointer recovery handshake
   * - ``bnl_rd_if``
     - buffer manager to editor, per port
     - decoded words with the descriptor on the first and an error flag
   * - ``bnl_tx_if``
     - editor to port FIFO or host adapter
     - edited words with the PTP update request and C_ref
   * - ``bnl_table_if``
     - management and supervision to decision pipeline
     - indirect table operations
   * - ``bnl_time_if``, ``bnl_cfg_if``, ``bnl_link_if``, ``bnl_status_if``,
       ``bnl_event_if``, ``bnl_inject_if``, ``bnl_sup_if``,
       ``bnl_port_ctl_if``, ``bnl_stat_if``
     - broadcast or point to point
     - time, committed configuration, usable ports, status, counter and
       interrupt events, error injection, receive activity, port control,
       MAC statistics

Ingress
-------

The MAC aligns each start to lane 0, checks the preamble and delimiter,
checks and strips the FCS, and writes words with byte count and end status
into its ingress FIFO. It captures the port cycle counter and the start lane
in the first register behind the pins, and that value travels with the
first word.

The MAC reports each frame's outcome as a status on its last word and in a
statistics record. A bad preamble or delimiter gives ``FRAME_PREAMBLE``, which
management counts as a code error. A sequence character inside a frame gives
``FRAME_TRUNCATED``, and idle or any other control character gives
``FRAME_CODE``. A programmed maximum length above the default acts as the
default. A frame cut by a reset leaves no record, and the MAC never writes a
frame of one word.

Each source enters the ingress through a two-word input slot. The slot's
ready comes from its own count flops and the unit's reset, so no path runs
through the unit from a source's word to its ready, and a word can enter
the slot in every cycle in which the arbiter takes one. The arbiter works
from the slot heads and adds one core cycle to every word. A port's slot is
emptied while the port's link is down.

The arbiter grants one word per core cycle. The three port FIFOs are served
round robin and come first. The host channel takes the cycles they leave, and
wins at least every eighth cycle, except that it gets no cycle while the
buffer manager's record queue holds two or more records (``records_high``). It alternates between the host stream and
the supervision generator per frame, so a host frame that never ends also
holds back the supervision frames. A source is granted only when its gather
buffer in the line writer has room. While a port's link is down its words are
discarded. A frame abandoned by its source (the port went down in mid-frame,
or a first word arrived while the frame was open) is closed with a
synthetic last word that carries the drop flag.

The parser keeps a context per source. It captures the first 34 bytes
(enough for two tags and the supervision TLV1), recognizes tags, EtherType,
PTP event messages with the offset of their correctionField, and supervision
frames. At the end of the frame it checks the last six bytes against the
LSDU length. A frame of more than 1,524 stored bytes is dropped here on any
source, without a counter, as a guard behind the MAC's own length check.
The ingress time is computed in parallel from the frame's start cycle and
the port reference, by shift-and-add of the 6.4 ns period over several
pipeline stages. A host frame has no start cycle, so it takes the time at
which its first word is granted.

The line writer keeps a two-line gather buffer per source, allocates a cell
at each 256-byte boundary from the allocator's prefetch FIFO, and writes one
line in the source's calendar slot. When the last line is written, the frame
record goes to the decision pipeline, and records of one source leave in
order. A frame that carries the drop flag, exceeds 1,536 bytes or finds no
free cell releases its cells and leaves no record. Only the last case is
counted, in ``MIB_NO_BUFFER``.

Shared buffer
-------------

A cell is 256 bytes, eight lines of four 64-bit words. Each word has its own
(72,64) SECDED code, so a line is 288 bits, and the buffer is one
single-port RAM of lines behind ``bnl_ram_sp``. The largest stored frame,
1,524 bytes (1,518 without FCS plus a 6-byte trailer), takes six cells. The
descriptor lists all of them, so a reader never follows pointers through the
buffer.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Cells
     - Cell index bits
     - Lines of 288 bits
     - Descriptor bits with code
   * - 64 KiB
     - 256
     - 8
     - 2,048
     - 156
   * - 256 KiB (default)
     - 1,024
     - 10
     - 8,192
     - 168
   * - 512 KiB
     - 2,048
     - 11
     - 16,384
     - 174

Buffer access follows a fixed calendar of eight core cycles. Slot 2\ *p*
writes one line for port *p* and slot 2\ *p* + 1 reads one line for port
*p*. The RAM therefore never arbitrates, and each port gets 32 bytes per 8
cycles, or 18.4 Gb/s, in each direction.

A frame's handle is the index of its first cell. The descriptor table,
indexed by handle, holds the cell list, length, source, class, sequence
number, ingress time and parse flags, with one SECDED code over the whole
descriptor. The following state is kept in flops, one bit per cell or
handle:

- The owed mask has four bits per handle. It is set at commit for every
  accepting destination before the handle enters any queue, and each port
  clears only its own bit, so two ports finishing together never lose an
  update. Sets and clears are registered first, with each handle split into
  two one-hot halves, and reach the masks one cycle later in the order they
  came, so a cell is selected by one AND2. A handle whose set is still in
  that register counts as live.
- The poison flag is set when a descriptor is found uncorrectable.
- The free bitmap feeds a pipelined find-first allocator that keeps a small
  prefetch FIFO full.
- The uncommitted bitmap marks every cell taken from the free bitmap until a
  descriptor naming it is written or it is released. It covers the prefetch
  FIFO, the line writers, records in flight and the release pipeline.
- The live-handle bitmap and the audit's mark bitmap complete the set.

The allocator's free count includes the up to four cells waiting in its
prefetch FIFO, and ``FREE_CELLS`` shows that count.

The buffer manager's registers are reset from a local copy of its reset,
one cycle after the reset input. The input itself drives only that copy, the
gates that hold the handshakes off and the registers of the event and status
outputs, so its path to the ready and valid outputs stays short. The
handshakes are held off until the local copy falls, one cycle longer than
the reset input.

The descriptor table's one port is shared in a fixed order: the commit write
first, then the write-back of a corrected descriptor, then the release, then
the readers (port 0 first), and the audit last.

A descriptor read with one flipped bit is corrected, counted and written back.
Corrections wait in a queue of four entries until the port is free of commit
writes. No read is granted while a write-back waits or while a single-bit
error is at the response, so no read fetches an old word after its count, and
no more corrections can arrive than the four reads in flight. A commit write
to the same handle cancels a waiting write-back, a read whose handle the
commit rewrote while the read was in flight is not written back, and reads of
the handle already in flight are not counted again.

When an owed mask empties, the release pipeline reads the descriptor and
frees its cells. A next-pointer recovery clears the port's bits in the cycle
after it samples the handles to keep, and acknowledges after the clear. The leak audit walks the live handles, marks the handle
cell of each and every cell its readable descriptor names, marks every cell
that is uncommitted at the end of the sweep or was committed during it, and
then frees every allocated cell left unmarked. Each reclaimed cell gives one
count in ``MIB_AUDIT_RECLAIMED``, and a sweep that reclaimed anything raises
the interrupt once. The interval runs from the end of one sweep to the start
of the next, and a non-zero interval starts a sweep right after reset.

An uncorrectable descriptor read, by a reader, the release or the audit,
poisons the handle and is counted once. A sweep that meets an unreadable
descriptor of a live handle frees nothing, and the release of a poisoned
handle frees only the handle's own cell, leaving the rest to a later sweep.
A poisoned handle still owed by a port that never drains therefore holds
back all reclaiming until that port releases it.

The injection of an ECC error into the buffer flips bits of word 0 of the
next line written (code bits 0 to 71). For the descriptor table it flips any
of the code bits of the next descriptor written.

Decision pipeline
-----------------

One in-order pipeline takes at most one frame record every two cycles, and
runs every record through the same stages in the same order: node table and
window check, then the drop-table and proxy-table lookups side by side,
admission, the proxy write-back, the commit, and last the drop-table
write-back. A stage that has nothing to do for a record passes it
on, so records of one source keep their order into every queue.
Admission comes before the drop-table write-back, so a first copy that no
destination accepts never inserts.

The node stage reads and writes the node's highest number and wrap count,
its window base, its two resynchronization runs and its two kept frames,
one of each per receiving LAN, in one table operation, and derives the
frame's wrap count for the drop-table key. The first stage after the table
result forms every 16-bit distance (to the highest, the window base, the run
candidates and the kept frames) and the node's wrap count plus one, less
one and less two, and the second adds the window and compares, so each stage holds
one 17-bit add or compare chain and a few multiplexers. Because the node table's interlock orders
every operation on one entry, two copies of a frame see the node state in
arrival order, whatever their spacing.

A supervision frame that takes part writes its node back with the sequence
state it read and takes wrap count 0. The select of that case is a register
of the first stage and takes the place of the select for frames that do not
take part, so the node stage keeps its logic depth. The issue stage sets the
group bit of the source MAC in the frame's drop key, which adds one OR gate
on one input bit of the drop-table hash.

A kept frame is stored as the highest number when there is none, so the
entry needs no valid bit for it. One of the two bits this frees holds the
PRP-side mark of the coupling modes, and the other is stored as zero. The
node word thus keeps its 182 data bits and its 256-bit code word. The first
stage compares each kept frame with the highest beside the other
distances.

All three tables use one hashed-table engine. It has four banks, each
4-way set associative in its own single-port RAM, addressed by its own H3
hash of the key (a constant matrix table). A lookup reads the candidate set
of every bank at once and compares 16 entries. The engine issues one
operation every two cycles, reading on even cycles and writing back on odd
ones. Writes that land one or three cycles after a younger read of the
same bank and set are bypassed. For a write in the next cycle the engine
registers the written line in place of the RAM output. For a write in the
cycle of the key compare it compares against the written ways in place of
the ones it read. These come from registers loaded with the line, before
encoding, together with the error flags and data that the decoder would
give for an armed injection. The choice between the two views is also
registered with the write, from the set of the operation one stage before
the compare, so neither a decoder nor a set compare sits in front of the
key compare.
Either way the younger operation sees the entry inserted, removed, aged,
repaired or injected exactly as the RAM will hold it. An operation never
reads a bank and set that an older operation in flight will write later
than that: it waits in the set interlock until the older write is one of the
two it can bypass. The interlock window is therefore 3 slots on the node table
(written 11 cycles after the read), 4 on the drop table (13 cycles) and 2 on
the proxy table (9 cycles). Scrub and management operations enter in free slots. A
corrected entry is written back, and an uncorrectable one is invalidated.

A bypassed operation must see what it would have seen had it waited. Three
rules hold this:

- Nothing stalls between a read and its write-back. The slot pipeline has
  no enable, and a record is taken only while the commit queue has a place
  for it (16 records), so back-pressure on the commit stops new records at
  issue and never delays a write-back.
- An entry is stamped with the table's time in the cycle before its write,
  and an operation takes the time it ages entries against in its key-compare
  cycle. A bypassed compare is in the write cycle or later, so a time step
  between them ages the new entry by one tick and never below zero.
- A bypassed line is taken whole, whatever the set flag of the read says, so
  the first write to a set after a clear reaches a younger read as written.

The bypass covers two slots only. An operation that issues in the slot right
after an older one on the same set would need the older write-back two
cycles after its own result, but the node stage takes three cycles from the
result to the new entry, and the drop-table write waits for admission. One
record every two cycles from a single node would need the node entry to be
passed from stage to stage of the node logic, and a drop-table decision
that does not wait for the older copy's admission.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries (range)
     - Sets per bank (range)
     - Bank word
   * - Drop
     - 8,192 (1,024 to 16,384)
     - 512 (64 to 1,024)
     - four entries of about 90 bits, each with its code
   * - Node
     - 1,024 (256 to 4,096)
     - 64 (16 to 256)
     - four entries of up to 128 bits, each with its code
   * - Proxy
     - 512
     - 32
     - four entries of about 81 bits, each with its code

We use four banks with independent hashes because the skew target leaves
about 4,000 live drop entries among 8,192 places. With one 4-way hash,
about one insert in eight would find its set full and evict a live entry.
With four choices of bank, the insert goes where most ways are free, and a
full set of 16 candidates is rare at half load.

The proxy table, with its SECDED-protected send counters, and the box counter
survive a core reset alone, so the far boxes keep accepting the box's frames
after one. The decision pipeline also receives the bus-interface reset and
clears them only at power-up, when ``rst_core`` and ``rst_bus`` are asserted
together. Every table keeps one flag per set and bank that reset clears. A
set whose flag is clear reads as empty and is written whole on its first
write-back, so the node and drop tables need no clearing sweep and take
records from the first cycle after reset.

Egress
------

Each port has one linked-list queue per class, with head, tail and count
registers, and a SECDED next-pointer RAM of one entry per cell. Classes at
or above the strict boundary are served in strict priority, and the others
by weighted round robin counted in frames, in ascending class order from
class 0. The scheduler's choice is registered, and a new strict boundary or
weight takes effect one cycle after it changes. Forwarding and the buffer
manager both register ``link.up``, so both see a link change one cycle late.
A flush empties about one handle every two cycles.

An uncorrectable next pointer starts a recovery of its port. Forwarding
holds ``enq.ready`` low for the hand-overs of every port until the port is
idle again, hands back the handles it had already taken, and counts them in
``MIB_FLUSHED`` with every frame dropped from the port's lists. The buffer
manager's queue side takes no enqueue from the moment it gives up the port's
queues until it acknowledges the recovery. It spares the handles in the
hand-over FIFO, the reader's current and prefetched handles and a handle
popped in that cycle, which keep their owed bits. A single-bit next-pointer
error is corrected and also raises ``IRQ_CORRECTED``.

The reader of each port prefetches the next descriptor, reads lines in the
port's slot and decodes SECDED on the words. An uncorrectable word goes out
with the error and last flags, the remaining lines are not read, and the
error is counted once for each port that reads it. The MAC turns the flag
into a stomped FCS and the host adapter into the ``tuser`` error bit. A
reader that already holds a good copy of a descriptor that is later poisoned
finishes its frame, because the frame in the buffer is still intact. A
reader clears its port's owed bit once the last line of the frame is in its
two-line output buffer. When the port's link goes down, the reader drops its
current and prefetched handles and every handle popped while the link is
down.

The editor has one context per port. For the interlink and the host it
shortens a frame with a valid trailer by six bytes and pads to 60 bytes. For
the LANs it pads to 60 bytes and appends the trailer with the sequence
number from the descriptor, LanId 0xA or 0xB, and the LSDU size. For PTP
event frames it adds T_ref of the egress port minus the ingress time to the
correctionField and passes C_ref with the frame, which costs about eight
cycles of its context per frame. The MAC then adds the port-side remainder
before its FCS generator.

A word read with the error flag is taken as the frame's last input word. An
error in a trailer word that the editor removes still marks the frame's last
output word as errored. When the link is lost while a frame is open, the
editor closes it with a one-byte word that carries the last and error flags.
That word also carries a counted flag when the frame's last word had not
reached the editor, because the reader has then counted the frame as given
up. The editor counts in ``MIB_FLUSHED`` every other frame whose last word it
holds when the link is lost, and the open frame if its closing word is
withdrawn.

The MAC transmitter starts a frame once four words are buffered or the
frame's last word is in its prefetch. The error flag, a link failure and an
underrun all end a frame as ``FRAME_STOMPED``. A frame cut before its last
word was taken is recorded when that word is discarded, and a frame whose
last word is a counted closing word is recorded as ``FRAME_TRUNCATED``, which
also counts in ``MIB_TX_STOMPED``. Frames thrown away whole while the link is
down or the port is disabled give a ``FRAME_DISABLED`` record with the
transmit bit set, counted in ``MIB_FLUSHED``, unless they end in a counted
closing word. The wire goes idle from the cycle after the first reset edge.
The gap is kept by deficit idle counting, so over *N* back-to-back frames it
averages at least 12 - 3/*N* bytes.

A port reset loses the frames in the transmit FIFO and the MAC together with
their records. The core side of each port counts the frames handed to it
that end in a word of their own and have had no transmit record. Once the
statistics FIFO is inactive on the core side, every record written a port
cycle or more before the reset has crossed, so the frames still owed are
taken as lost. A record written later can be lost with the FIFO, which
leaves its frame counted as flushed. The port reports
each of them as a ``FRAME_DISABLED`` transmit record in a cycle without a
record from the FIFO.

Time and PTP
------------

The timestamp unit keeps T, nanoseconds with 24 fraction bits inside and 16
published, advanced each core cycle by ``TIME_ADDEND`` and never stepped.
The counter is split into 32-bit parts, each adding the registered carry of
the part below one cycle later, and the published value takes the lower
parts from matching delay lines, so it is exact and no add is wider than 32
bits. Software time of day is T plus an offset, added only on read paths.

Each port keeps a free-running 16-bit cycle counter C, sent to the core in
Gray code. When the core sees C change it records the pair (C_ref, T_ref),
with T_ref equal to T minus the crossing delay of one port period (6.4 ns)
and 5.5 core cycles (``PortSyncCycles`` = 5 plus half a cycle). The port time
is then known in the core to within half a core cycle either way. The MAC
takes C_sof as the count of the cycle in which the start word is on the pins,
on receive and on transmit, where the four-stage transmit pipeline is
included in the count. The MAC needs the correctionField at a byte offset
of at least 8 in the frame, which every PTP event frame meets.

- Ingress time is T_ref - ((C_ref - C_sof) mod 2\ :sup:`16`) × 6.4 ns, plus
  3.2 ns for a lane-4 start, less the receive latency register.
- For a PTP event frame leaving on port *j*, the editor adds
  T_ref(*j*) - ingress time, and the MAC adds
  ((C_sof - C_ref) mod 2\ :sup:`16`) × 6.4 ns, the lane term and the
  transmit latency register.
- The fixed pipeline depths between the pins and the capture point on
  receive, and between the add point and the pins on transmit, are constants
  in these formulas.

Supervision and management
--------------------------

The supervision engine builds the box's supervision frame and one per live
proxy entry at each interval, reading the proxy table through its own table
port, and injects them through the host channel. It learns DANs from the
supervision fields that the parser passes on, through the node-table
pipeline, and runs one silence timer per LAN. The node stage comes before the
drop-table lookup, so a supervision copy that the drop table discards has
already refreshed its node on its own LAN. The silence timers count every
good frame at the parser and see both copies as well.

The supervision engine keeps one box-wide SupSequenceNumber. A round due
while one is running waits for it to finish, and no round starts while both
LAN links are down. A proxy entry is live when it is found, not in error and
no older than ``PROXY_FORGET``. ``MIB_SUP_TX`` counts a frame when its last
word is accepted.

The management block holds the shadow and active configuration, the
interrupt registers, the MIB counters in a RAM updated by a read-add-write
sweep that loses no event, the table access and the error injection. The
host stream adapters and the AXI4-Lite slave keep their handshake state on
``rst_bus``, so a core reset alone never hangs the bus or joins two frames.

HSR modes
---------

The HSR modes reuse the PRP datapath. A ring frame is stored once with its
tag, decided by the same in-order pipeline, and read by up to three ports:
the other ring port, port 2 and the host. The owed masks and the buffer
calendar already allow that, so the buffer manager, the crossings and the
MACs are unchanged. ``BOX_MODE`` reaches every unit through the committed
configuration, and changes only while ports 0 to 2 are disabled, so a unit
can register it once where it enters.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Change
   * - Ingress parser
     - On ports 0 and 1 it finds and checks the HSR tag behind 0, 1 or 2 VLAN
       tags and takes PathId and sequence number from it. The capture grows
       to 40 bytes, enough for the supervision TLV1 behind two VLAN tags and
       the tag. The PTP and supervision fields are read twice, plain and six
       bytes later, and the check stage picks one reading once the tag's size
       is known. Port 2 is checked for a trailer in the coupling modes, and
       the length rules of the ring ports and of port 2 are applied where the
       LAN rule is applied in PRP mode.
   * - Decision pipeline
     - Own-frame removal, the probe slot of ring records, the destination
       checks, arrival masks with the three ring outcomes, the HSR eviction
       count and the table clear at a mode change
   * - Forwarding
     - The destination masks of each mode, from the flags that the decision
       pipeline passes with the admission query
   * - Egress editor
     - A shift stage that inserts or removes the tag in mid-frame, the tag
       to trailer edit of port 2 in the coupling modes, and the PathId of an
       inserted tag
   * - Supervision engine
     - HSR supervision frames for the box and each live proxy entry, the
       box's PRP supervision frame on port 2 in the coupling modes, and
       learning from TLV1 type 23
   * - Top level
     - In the coupling modes the MAC of port 2 gets ``MAX_LEN[0]`` as its
       limit
   * - Management
     - ``BOX_MODE``, ``PRP_NET_ID`` and ``RING_HOLD``, the commit rule with
       its refused status and interrupt, the mode commit held until the box
       has drained, the eight new box counters, and the mode registers kept
       through a core reset alone
   * - Top level and management
     - One registered busy flag gathers the valids of the port FIFOs, the
       supervision source, the port readers and the host egress. The
       management block adds the host input stage and the allocated cell
       count, and holds the host stream between packets while a mode commit
       waits

Ring records in the decision pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ring frame that is not plainly the box's own (source ``BOX_MAC``, or the
coupling PathId) needs two more table reads than a LAN frame in PRP mode:
the destination in the node table, and the source in the proxy table to find
the frames of proxied SANs. We give such a record two issue slots. The first
is a probe that looks up the destination in the node table and the source in
the proxy table, and writes nothing back. The second is the frame slot
proper, with the source in the node and drop tables and the destination in
the proxy table. The frame slot issues four slots after its probe, so that
the probe's proxy answer is known before the frame's node write-back, which
is squashed for an own frame. The probe answers are held in registers until
the stage that takes them, and the next probe cannot issue before the frame
slot, so the two answers of one record are never mixed with another's. The
node answer is registered as one bit, a hit on a ring node, with the
PRP-side mark masked in at the result register in the coupling modes alone.

The slots between a probe and its frame carry no record, because the
pipeline keeps its single waiting token and its order. Scrubs can use
them. Untagged ring frames, tag size mismatches and frames
that are the box's own by source or PathId take no probe and touch no table.
Records from port 2 and from the host keep their single slot.

Both the probe and the frame slot pass the set interlocks like any
operation, and the bypass rules are unchanged. The frame slots of two ring
records are at least five slots apart, which is wider than every interlock
window (three slots on the node table, four on the drop table), so a frame
slot waits only behind operations that are not ring records. A probe
can wait up to three slots behind the node write of the record before it,
when its destination shares a node set with that record's source, as in a
unicast exchange between two ring nodes.

The drop entry's data field holds the arrival mask. A copy that hits with
its port missing from the mask joins the entry: the write-back adds the bit
and keeps the entry's time, so the entry ages from its insert. A PRP entry
holds only the bit of its first copy, which moves the software view of an
entry from LAN B from bit 72 to bit 73. The eviction count of the HSR modes
compares the victim's age with ``RING_HOLD`` in the stage where PRP checks
for a quiet victim.

A commit that changes ``BOX_MODE`` holds the issue of slots, waits 28
cycles (the pipeline depth and four) until every operation in flight has
written back, and then clears the per-set flags of the node and drop tables
in one cycle, the flags that a reset clears. Records issued from then on see
empty tables and the new mode, and no record sees a table cleared in part. A
record already classified in the waiting token when the mode changes keeps
the old mode's classification and meets the cleared tables. Only a frame
that arrived before ports 0 to 2 were disabled, or a host frame, can be in
that place.

Tag shift in the editor
~~~~~~~~~~~~~~~~~~~~~~~

The tag is inserted or removed by a shift stage between the editor's setup
and its sequencer. The stage keeps the previous input word, and builds each
output word from a window of two consecutive input words. For an insert,
output word *k* comes from input words *k* - 1 and *k*, with the six tag
bytes from the frame's plan in the lanes they cover. For a removal it comes
from input words *k* and *k* + 1. The lane selection depends only on the
word index and the number of VLAN tags, and every word from the fifth on
lies past any tag, so the selection is a small multiplexer per lane.

The frame is six bytes longer or shorter after the stage. An insert owes one
more output word when its last input word holds more than two bytes, and a
removal when it holds more than six. That extra word costs one cycle per
frame, and a removal sends nothing for a frame's first input word. The
sequencer behind the stage then pads, removes or appends the trailer and
places the PTP update as before, at the correctionField offset moved by six.
The reader delivers up to four words per eight core cycles, 287.5 M words/s,
against the port's 156.25 M words/s, so one extra cycle per frame leaves the
port at line rate even for back-to-back 64-byte frames.

Budgets
-------

Throughput
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Resource
     - Demand
     - Capacity
   * - Ingress words, three ports
     - 468.75 M/s at most (3 × 156.25 M/s), and 397 M/s for 65-byte frames
     - 575 M/s, one word per cycle, at least 167.7 M/s per port with the
       host's one cycle in eight
   * - Buffer lines per port and direction
     - 42.1 M/s at most (69-byte frames, three lines each), and 38.9 M/s
       for 1,522-byte frames
     - 71.9 M/s (one line per eight cycles)
   * - Frame records and table operations
     - 44.6 M/s from three ports of 64-byte frames, plus up to 71.9 M/s
       from the host (one-line frames, one line per eight cycles)
     - 287.5 M/s (one per two cycles), 104 M/s for the worst same-entry mix
   * - Reader words per port
     - 156.25 M/s
     - 287.5 M/s (four words per eight cycles)

The largest demand on the buffer comes from frames whose stored length just
passes a line boundary, such as 69-byte frames (65 stored bytes in three
lines). Long frames need fewer lines per second.

``bufmgr_min_frame_rate`` in ``make test`` sends back-to-back 60-byte frames
through one reader, which takes one every 16.0 core cycles. At line rate such
a frame arrives every 38.6 core cycles. ``mac_tx_line_rate`` sends 400
back-to-back 64-byte frames with a minimum gap of 12 bytes and an average of
12.000, and mixed lengths with a minimum of 9 and an average of 11.997.

The decision pipeline falls short of one record every two cycles when
records meet on a table set. Measured in ``make test`` with records offered
back to back:

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Cycles per record
   * - ``tables_decide_rate_many_nodes``
     - 64 nodes, both LANs
     - 2.52 (3.49 without the bypass)
   * - ``tables_decide_rate_one_node``
     - one node, both LANs, skew up to 40
     - 8.08 (14.2 without the bypass)
   * - ``tables_decide_interlock_window``
     - one node, both copies of each frame in turn
     - 8.99 (14.0 without the bypass)

Three ports of minimum frames need one record every 12.9 cycles.

The host adds the most records with frames of 14 to 32 bytes, which fill
one line. Its line writer takes one line per eight cycles, so the host can
offer one record every 8 cycles, and all four sources together one every
4.83 cycles (20.7 per 100 cycles). The worst mix for the pipeline is one DAN
on both LANs with copies that meet, and a SAN whose frames come from the
interlink and from the host under the same source address, so that every
host record waits on the proxy entry of the one before it.
``tables_decide_host_burst`` offers that mix back to back and gets 3,200
records through in 17,655 cycles, 18.1 per 100 cycles. At the full host rate
the pipeline is therefore short by about one record in eight.

The excess is held back at the host. A finished frame's last line waits in
its line writer until the record queue has a place, and the arbiter holds the
host channel while that queue holds two of its four records, so the host's
records cannot take the places that the ports need. The interface note gives
the port FIFO bound that follows and the take rate it needs from the
pipeline. ``top_worst_rate_short_host`` runs the mix at the top level with
20-byte host frames: the pipeline passes 17.28 records per 100 core cycles,
the host gets 9.52 frames per 100 cycles instead of 12.5, and no port
overflows or loses a frame.

Scrub operations enter only in slots where no record issues, so they take
no capacity from records. In the worst mix above, 14 of every 22 slots are
spent waiting on the interlock and are free for the scrubber.

In the HSR modes a ring record holds the pipeline for five slots, ten core
cycles, from its probe through its frame slot. Port 2 and host
records keep one slot. Both ring ports at line rate with 64-byte frames bring
one ring record every 19.3 cycles and port 2 one record every 38.6, so the
ports use 22 of every 38.6 cycles, 57% of the issue slots, before any
interlock wait. The three idle slots of each ring record are free for the
scrubber.
The host gets what is left through the hold rule, as in PRP mode.

While records wait, ring records are taken at one per ten cycles when no slot
waits, which is exactly the take rate that the port FIFO bound of the
interface note assumes, with no margin. A probe that waits in the node
interlock puts the pipeline up to six cycles behind that pace, and the bound
allows ten. Two such waits in one burst are not ruled out, so the FIFO bound
is not shown for the HSR modes. A ring test at line rate on both ring ports
and port 2 with ``MIB_RX_OVERFLOW`` checked at 0 is the evidence we still
need. ``tables_decide_hsr_rate`` offers ring records back to back and
requires at least 6 per 100 core cycles, against the 5.17 that two ring
ports of 64-byte frames bring.

Latency
~~~~~~~

The requirement is 96 port cycles from the last word of a 64-byte LAN frame
at the receive pins to the first word of its copy at the interlink's
transmit pins, unloaded. The budget below is the design's allowance per
step.

.. list-table::
   :header-rows: 1
   :widths: 55 15 15 15

   * - Step
     - Core cycles
     - Port cycles
     - ns
   * - MAC receive, pins to the last word and status in the FIFO
     - 
     - 4
     - 25.6
   * - Ingress FIFO, pointer synchronization and read register
     - 4
     - 1
     - 13.4
   * - Input slot, arbiter and parser, tail check
     - 9
     - 
     - 15.7
   * - Line writer, wait for the slot and write the last line
     - 10
     - 
     - 17.4
   * - Frame record into the decision pipeline
     - 2
     - 
     - 3.5
   * - Node, window, drop and proxy stages, admission, write-back, commit
     - 48
     - 
     - 83.5
   * - Enqueue, scheduler and dequeue
     - 8
     - 
     - 13.9
   * - Descriptor read and decode
     - 4
     - 
     - 7.0
   * - First line in the port's slot, word decode
     - 12
     - 
     - 20.9
   * - Editor
     - 4
     - 
     - 7.0
   * - Egress FIFO, pointer synchronization, start threshold of four words
     - 
     - 4
     - 25.6
   * - MAC transmit, start decision to the start word on the pins
     - 
     - 5
     - 32.0
   * - Total
     - 101
     - 14
     - 265.2, or 42 port cycles

The total leaves more than half of the 96-cycle requirement as margin.

``top_latency`` in ``make test`` measures 34 port cycles, 20 µs after
power-up so that the tables have cleared. ``mac_latency`` measures 4.5 port
cycles from the terminate to the last word in the ingress FIFO, and 8.5 from
the first word in the egress FIFO to the start word on the pins.

The ring pass-through, from one ring port to the other, has the same
requirement of 96 port cycles. Its path is the one above, with the probe's
eight core cycles ahead of the frame slot and about one cycle for the
editor's shift stage, which passes a tagged frame unchanged. That is 110 core
cycles and 14 port cycles, about 44 port cycles. ``top_hsr_latency``
measures it, and this note gives no result for it yet.

Two copies of one frame are ordered when their records enter the record
queue, which the decision pipeline empties in order. The interface note
leaves their order free while their last words reach the pins less than
600 ns apart. We take the bound from the note's admission bound, which holds
under any load. A copy is queried at admission at most 96 port cycles
(614.4 ns) after its last word, and its record entered the queue at least 20
core cycles (34.8 ns) before the query, one cycle to load the waiting token,
one to issue and 18 to the query. The shortest path to the queue is as
follows.

.. list-table::
   :header-rows: 1
   :widths: 55 25 20

   * - Step
     - Shortest
     - ns
   * - MAC receive, last word on the pins to the FIFO write pointer
     - 3 port cycles
     - 19.2
   * - Pointer synchronization to the core side of the FIFO
     - 2 core cycles
     - 3.5
   * - Input slot of the ingress
     - 1 core cycle
     - 1.7
   * - Grant, parser and gather line to the record push in the port's slot
     - 4 core cycles
     - 7.0
   * - Total
     -
     - 31.4

A record therefore enters the queue between 31.4 and 579.6 ns after its
copy's last word, so copies whose last words are more than 548.2 ns apart
enter in arrival order. A ring record's probe only adds to the time before
its query. The figure rests on the admission bound, which
``a_admission_latency`` asserts in every top-level test but no proof covers.
The latest admission measured in ``make test`` is 26 port cycles (Admission
bounds in ``doc/verification.rst``).

Timing
~~~~~~

The core period is 1.739 ns. At the slow corner a 32-bit add takes about
1.1 ns, and a RAM macro's clock-to-output about 0.22 ns. The RTL keeps to
these rules:

- A stage holds at most one 32-bit add or compare chain.
- Every RAM output is registered before any logic uses it.
- SECDED decode gets its own stage, and the 16-way key compare and the
  oldest-entry selection take two stages each.
- No feedback loop is wider than 32 bits. The time counter meets this by its
  split carry.
- The ingress-time and port-remainder products are shift-and-add trees
  spread over several stages.

The port clocks have 6.4 ns periods and hold only the MAC, its CRC trees and
the port side of the crossings.

PTP accuracy
~~~~~~~~~~~~

The requirement is 6.4 ns. After the constant compensation, the pairing of
C with T leaves an error under one core cycle (1.74 ns) on each side, so
under 3.5 ns over the receive and transmit sides together. Truncating T to
16 fraction bits adds under 0.1 ns. The lane term is exact, and all fixed
pipeline depths are constants in the formulas, so the total stays under
3.6 ns. ``top_ptp_residence`` in ``make test`` measures a largest error of
1.576 ns at the pins over every copy of its Sync frames.
