Registers
---------

Software reaches the block through a 32-bit AXI4-Lite slave with a 16-bit byte
address. Every register is one aligned 32-bit word. Fields not listed read as
zero and ignore writes. The C header ``include/bnl_regs.h`` gives the same
offsets, field masks and shifts.

Access rules
~~~~~~~~~~~~

- An address that holds no register is answered with SLVERR, and a read of it
  returns zero. A write to a read-only register is ignored and answered OKAY.
- Every register is one aligned 32-bit word. An address whose two low bits
  are not zero holds no register, whatever the word below it holds.
- Byte strobes apply to every read-write field. An action bit (commit, start,
  arm, write-1-to-clear) acts only when the strobe of its byte is set.
- The slave holds one read and one write at a time. A read and a write can be
  in flight together, and their order against each other is free.
- We never clear a register on read.

Shadowed configuration
~~~~~~~~~~~~~~~~~~~~~~

The configuration registers (offsets 0x020 to 0x0A4, 0x0E0 and 0x0E4, the
admission thresholds at 0x200 and the scheduler weights at 0x300) are written
into a shadow copy.
Nothing changes in the datapath until software writes 1 to bit 0 of
``COMMIT``. The whole shadow is then copied into the active configuration in
one cycle, and every unit sees the new values together from the next cycle on.
Reads of a configuration register return the shadow, which may differ from the
active value until the next commit. ``STATUS.commit_pending`` tells whether the
shadow was written since the last commit.

Class fields written with a value at or above the number of classes are stored
as the top class. A scheduler weight written as 0 is stored as 1.

Mode changes
~~~~~~~~~~~~

``BOX_MODE`` and ``PRP_NET_ID`` decide what ports 0 to 2 are, so they change
only while those ports carry no traffic. A commit whose shadow ``BOX_MODE`` or
``PRP_NET_ID`` differs from the active value is carried out only when bits 0,
1 and 2 of the active ``PORT_ENABLE`` are all clear. A commit that would make
a coupling mode (HSR-PRP-A or HSR-PRP-B) active with ``PRP_NET_ID`` 0 is
refused as well. A refused commit copies nothing of the shadow, so none of the
other fields written with it take effect either. It sets
``STATUS.commit_refused`` and raises ``COMMIT_REFUSED``. The status bit stays
set until the next commit that is carried out, and
``STATUS.commit_pending`` stays set.

A mode change therefore takes three commits: one that clears bits 0 to 2 of
``PORT_ENABLE``, one with the new mode, and one that enables the ports again.
The first must still carry the active mode, or it is refused as well.
A commit that changes ``BOX_MODE`` empties the node and drop tables. The proxy
table, the send counters and the box counter are kept. A change of
``PRP_NET_ID`` alone clears nothing.

A mode commit that meets the rule is held until the box has drained of
frames from ports 0 to 2 and the host. While it is held, ``STATUS.commit_pending``
and ``STATUS.commit_waiting`` read 1, the active configuration is unchanged
and the host stream takes no new packet. The commit is carried out once the
box has been idle for 512 core cycles, which the interface description
defines. The rule is applied again in every cycle of the wait, so a later
write to the shadow is carried out with it, and a commit of the active mode
ends the wait at once. A wait has no time limit. A box whose host never takes
its frames keeps the commit held until software commits the active mode
again or the core is reset, and a core reset keeps the active mode.

Reset
~~~~~

A core reset returns the shadow and the active configuration to the reset
values below, clears the interrupt status and enable, the table access
registers and the error injection, and zeroes every MIB counter. The bus
interface reset ``rst_bus`` alone changes no register.

``BOX_MODE`` and ``PRP_NET_ID``, shadow and active, are the exception. They
keep their values through a core reset alone and take their reset values only
when ``rst_core`` and ``rst_bus`` are asserted together, as at power-up. A box
on a ring therefore comes out of a core reset in its ring mode and does not
open the ring. A value that a refused commit left in the shadow is still
there after the reset, although ``STATUS.commit_pending`` reads 0.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x000
     - ``ID``
     - RO
     - Block identifier 0x424E4C50
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``COMMIT``
     - WO
     - Bit 0 writes the shadow configuration into the active one. Reads 0.
   * - 0x00C
     - ``STATUS``
     - RO
     - Block status, see below
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - Sticky interrupt causes, one bit per cause
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enable, one bit per cause, reset 0
   * - 0x018
     - ``IRQ_RAW``
     - RW1S
     - Reads ``IRQ_STATUS & IRQ_ENABLE``. Writing 1 sets the cause in
       ``IRQ_STATUS``, to test the interrupt line.
   * - 0x020
     - ``BOX_MAC_LOW``
     - RW, shadowed
     - Last four bytes of the box MAC address, byte 5 in bits 7:0. Reset
       0x00000001.
   * - 0x024
     - ``BOX_MAC_HIGH``
     - RW, shadowed
     - Bits 15:0 hold the first two bytes, byte 0 (first on the wire) in bits
       15:8. Reset 0x0200, so the address is 02-00-00-00-00-01.
   * - 0x028
     - ``PORT_ENABLE``
     - RW, shadowed
     - Bits 3:0 enable ports 0 to 3 (LAN A, LAN B, interlink, host). Reset 0xF.
   * - 0x030 + 4p
     - ``MAX_LEN[p]``
     - RW, shadowed
     - Bits 10:0 are the largest frame accepted by XGMII port p, FCS
       included. Reset 1,528 on the LANs and 1,522 on the interlink.
   * - 0x040
     - ``PCP_CLASS``
     - RW, shadowed
     - Class of each PCP value k in bits 3k+2:3k. Reset
       floor(k × classes / 8), which is 0xFAC688 with eight classes.
   * - 0x044
     - ``DEFAULT_CLASS``
     - RW, shadowed
     - Class of untagged frames from port p in bits 4p+2:4p. Reset 0.
   * - 0x048
     - ``PTP_CLASS``
     - RW, shadowed
     - Bits 2:0 are the class of PTP event frames. Reset the top class.
   * - 0x04C
     - ``STRICT_BOUNDARY``
     - RW, shadowed
     - Bits 4p+2:4p of port p. Classes at or above it are served in strict
       priority. Reset the top class.
   * - 0x050
     - ``HOST_FILTER``
     - RW, shadowed
     - Host copies of received frames: bit 0 broadcast (reset 1), bit 1
       multicast (reset 0), bit 2 supervision (reset 0), bit 3 promiscuous
       (reset 0).
   * - 0x054
     - ``SEQ_WINDOW``
     - RW, shadowed
     - Bits 15:0, sequence window around a node's window base. Reset 16,384.
   * - 0x058
     - ``DROP_FORGET``
     - RW, shadowed
     - Bits 15:0, drop-table forget time in 65.536 µs ticks. Reset 6,104
       (400 ms). A value above 15,872 is held and read back as 15,872.
   * - 0x05C
     - ``NODE_FORGET``
     - RW, shadowed
     - Bits 15:0, node-table forget time in 16.777 ms ticks. Reset 3,576 (60 s).
   * - 0x060
     - ``PROXY_FORGET``
     - RW, shadowed
     - Bits 15:0, proxy-table forget time in 16.777 ms ticks. Reset 3,576.
   * - 0x064
     - ``LIFE_CHECK``
     - RW, shadowed
     - Bits 15:0, LAN life-check interval in 65.536 µs ticks. Reset 30,518
       (2,000 ms).
   * - 0x068
     - ``SUP_INTERVAL``
     - RW, shadowed
     - Bits 15:0, supervision transmit interval in 65.536 µs ticks. Reset
       30,518 (2,000 ms).
   * - 0x06C
     - ``SUP_CONTROL``
     - RW, shadowed
     - Bit 0 enables supervision transmit (reset 1). Bits 15:8 are the last
       byte of the destination 01-15-4E-00-01-xx (reset 0x00).
   * - 0x070
     - ``AUDIT_INTERVAL``
     - RW, shadowed
     - Core cycles between leak-audit sweeps, 0 stops the audit. Reset
       1,000,000.
   * - 0x074
     - ``SCRUB_CONTROL``
     - RW, shadowed
     - Bit 0 enables background scrubbing of the tables. Reset 1.
   * - 0x078
     - ``TIME_ADDEND``
     - RW, shadowed
     - Nanoseconds added to the time counter each core cycle, with 24
       fraction bits. Reset 0x01BD37A7 (1.7391304 ns).
   * - 0x080 + 4p
     - ``RX_LATENCY[p]``
     - RW, shadowed
     - Bits 15:0, receive latency of the PHY outside port p (0 to 2) in ns.
       Reset 0. The host port has no PHY, so 0x08C holds no register.
   * - 0x090 + 4p
     - ``TX_LATENCY[p]``
     - RW, shadowed
     - Bits 15:0, transmit latency of the PHY outside port p (0 to 2) in ns.
       Reset 0. 0x09C holds no register.
   * - 0x0A0
     - ``TIME_OFFSET_LOW``
     - RW, shadowed
     - Bits 31:0 of the time-of-day offset. Reset 0.
   * - 0x0A4
     - ``TIME_OFFSET_HIGH``
     - RW, shadowed
     - Bits 63:32 of the time-of-day offset. Reset 0.
   * - 0x0A8
     - ``TIME_SNAPSHOT``
     - WO
     - Any write captures the time of day into ``TIME_SNAP_LOW`` and
       ``TIME_SNAP_HIGH`` before the write is answered. Reads 0.
   * - 0x0AC
     - ``TIME_SNAP_LOW``
     - RO
     - Bits 31:0 of the captured time of day
   * - 0x0B0
     - ``TIME_SNAP_HIGH``
     - RO
     - Bits 63:32 of the captured time of day
   * - 0x0C0
     - ``FREE_CELLS``
     - RO
     - Free buffer cells in bits 15:0, allocated cells in bits 31:16
   * - 0x0C4
     - ``LAN_STATUS``
     - RO
     - Bit 0 LAN A silent, bit 1 LAN B silent, bits 11:8 usable ports 0 to 3
   * - 0x0C8
     - ``BUF_ERROR_ADDR``
     - RO, bit 31 RW1C
     - Bits 15:0 hold the line address of the last uncorrectable buffer word.
       Bit 31 is set when an address was captured. Writing 1 clears it.
   * - 0x0D0
     - ``INJECT_CONTROL``
     - RW
     - ECC error injection, see below
   * - 0x0E0
     - ``BOX_MODE``
     - RW, shadowed
     - Bits 1:0 ``BOX_MODE``: 0 PRP (reset), 1 HSR-SAN, 2 HSR-PRP-A,
       3 HSR-PRP-B. Bits 6:4 ``PRP_NET_ID``, the net identifier of the PRP
       network in the coupling modes, 1 to 7 (reset 1). See Mode changes.
   * - 0x0E4
     - ``RING_HOLD``
     - RW, shadowed
     - Bits 15:0, ring hold time in 65.536 µs ticks (reset 4). In the HSR
       modes a replaced drop entry counts as an eviction only when it is
       younger than this.
   * - 0x100
     - ``TABLE_CONTROL``
     - RW
     - Table access command and result, see below
   * - 0x104
     - ``TABLE_INDEX``
     - RW
     - Bits 15:0, entry index {set, bank, way}. Updated with the result index.
   * - 0x110 + 4w
     - ``TABLE_DATA[w]``
     - RW
     - Entry bits 32w+31:32w, w from 0 to 3. Updated with the result entry.
   * - 0x200 + 32p + 4c
     - ``THRESHOLD[p][c]``
     - RW, shadowed
     - Cells that port p may queue before class c is refused, in the low
       bits up to the cell-count width (12 bits at 512 KiB). Higher bits read
       as zero.
   * - 0x300 + 8p + 4h
     - ``WEIGHT[p][h]``
     - RW, shadowed
     - Round-robin weights of classes 4h to 4h+3 of port p, eight bits each,
       class 4h in bits 7:0. A weight of 0 counts as 1. Reset 1.
   * - 0x1000 + 8i
     - ``MIB[i]``
     - RO
     - Counter i, low word at +0 and high word at +4

The reset threshold of class c is half the buffer's cells plus the other half
scaled by c / (classes − 1), so the top class may use every cell and the
lowest class half of them. Classes above the top class reset to every cell.
With 1,024 cells and eight classes the reset values are 512, 585, 658, 731,
804, 877, 950 and 1,024.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 0
     - ``mib_ready``
     - The counters have been cleared after a core reset and can be read
   * - 1
     - ``table_busy``
     - A table access is in progress
   * - 2
     - ``inject_armed``
     - An ECC error injection waits for its memory's next write
   * - 3
     - ``commit_pending``
     - A configuration register was written since the last commit carried out
   * - 4
     - ``commit_refused``
     - The last commit was refused by the mode rule (see Mode changes)
   * - 5
     - ``commit_waiting``
     - A mode commit is held until the box has drained (see Mode changes)

Interrupts
~~~~~~~~~~

Each cause sets its bit in ``IRQ_STATUS`` when it occurs. The bit stays set
until software writes 1 to it. The ``irq`` output is the OR of
``IRQ_STATUS & IRQ_ENABLE``, registered once, and is a level. A cause that
occurs in the cycle of its clearing write stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``BUF_UNCORRECTABLE``
     - a buffer word could not be corrected
   * - 1
     - ``DESC_UNCORRECTABLE``
     - a descriptor could not be corrected
   * - 2
     - ``NEXT_UNCORRECTABLE``
     - a queue next pointer could not be corrected
   * - 3
     - ``TABLE_UNCORRECTABLE``
     - a drop, node or proxy entry could not be corrected
   * - 4, 5
     - ``LAN_A_SILENT``, ``LAN_B_SILENT``
     - the LAN has received nothing for one life-check interval
   * - 6, 7
     - ``LAN_A_RESTORED``, ``LAN_B_RESTORED``
     - traffic returned on a silent LAN
   * - 8
     - ``LINK_CHANGE``
     - any bit of the usable-port mask changed, including the first rise of
       each port after a reset
   * - 9
     - ``AUDIT_RECLAIMED``
     - the leak audit freed cells
   * - 10
     - ``DROP_EVICTION``
     - a live drop-table entry was replaced
   * - 11
     - ``TABLE_ACCESS_DONE``
     - a table access finished
   * - 12
     - ``CORRECTED``
     - a single-bit error was corrected in any memory
   * - 13
     - ``COMMIT_REFUSED``
     - a commit was refused by the mode rule

Table access
~~~~~~~~~~~~

Software reads, writes, invalidates and searches the drop, node and proxy
tables through ``TABLE_CONTROL``, ``TABLE_INDEX`` and ``TABLE_DATA``. The
entry layouts of the three tables are given with the tables. Software writes
the index and, for a write or a search, the four data words, then writes
``TABLE_CONTROL`` with ``start`` set. The operation enters the table pipeline
in a free slot. When it finishes, ``TABLE_INDEX`` and ``TABLE_DATA`` hold the
result, ``done`` is set and ``TABLE_ACCESS_DONE`` is raised. A search returns
the index and entry of the hit. While ``busy`` is set, a write to
``TABLE_CONTROL``, ``TABLE_INDEX`` or ``TABLE_DATA`` is ignored and answered
with SLVERR. A start with ``table`` set to 3 is refused the same way.

Bits 74:72 of a drop entry (bits 10:8 of ``TABLE_DATA[2]``) hold the ports
that the frame has arrived on: bit 72 port 0, bit 73 port 1 and bit 74
port 2. In PRP mode only the first copy's LAN is set, so an entry made by a
first copy from LAN B has bit 73 set. In the HSR modes a second copy from the
other ring port adds its bit and the entry is kept. Port 2 bits appear only in
the coupling modes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 1:0
     - ``op``
     - 0 read, 1 write, 2 invalidate, 3 search
   * - 3:2
     - ``table``
     - 0 drop, 1 node, 2 proxy
   * - 8
     - ``start`` / ``busy``
     - Writing 1 starts the operation. Reads 1 until it finishes.
   * - 9
     - ``done``
     - RO, set when the last operation finished, cleared by the next start
   * - 10
     - ``found``
     - RO, search hit or a valid entry read
   * - 11
     - ``error``
     - RO, the operation met an uncorrectable entry

ECC error injection
~~~~~~~~~~~~~~~~~~~

A write to ``INJECT_CONTROL`` with ``arm`` set arms an injection with the
fields of that write. The next write to the chosen memory flips ``bit_a`` of
its code word, and ``bit_b`` as well when ``double`` is set. The owner of the
memory then reports the injection and ``arm`` reads 0 again. A write with
``arm`` clear cancels an armed injection. Bit positions count from bit 0 of
the code word (72 bits for a buffer word).

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 0
     - ``arm``
     - Write 1 to arm. Reads 1 while armed.
   * - 1
     - ``double``
     - Flip ``bit_b`` as well
   * - 7:4
     - ``memory``
     - 0 buffer, 1 descriptor, 2 to 5 next pointers of ports 0 to 3, 6 drop
       table, 7 node table, 8 proxy table
   * - 16:8
     - ``bit_a``
     - First bit to flip
   * - 25:17
     - ``bit_b``
     - Second bit to flip

A write with ``arm`` set and a ``memory`` above 8 is ignored and answered with
SLVERR.

Time of day
~~~~~~~~~~~

The time counter T counts nanoseconds with 16 fraction bits and is never
stepped. Software time of day is T plus the 64-bit offset in
``TIME_OFFSET_HIGH`` and ``TIME_OFFSET_LOW``, in the same format, so a clock
step is a change of the offset. The snapshot captures T + offset of the cycle
in which the write is executed.

MIB counters
~~~~~~~~~~~~

Every counter is 64 bits wide, counts from zero after a core reset and wraps
at 2^64. Counters are never cleared by a read. A read of the low word latches
the high word of the same counter, and the next read of any high word returns
the latched value, so a low read followed by a high read gives one consistent
64-bit value. Reads issued before ``STATUS.mib_ready`` is set are held until
it is.

The counters are kept in a RAM and updated by a sweep that visits each
counter once every 336 core cycles. An event therefore appears in its counter
within 346 core cycles, and no event is lost at any rate.

Counter i of port p is at index 32p + k, and box-wide counter k at index
128 + k. The MIB address of a port counter is therefore 0x1000 + 0x100 × p +
8 × k, and that of a box-wide counter 0x1400 + 8 × k. Ports 0 to 2 are counted
from the statistics record of their MAC and port 3 by the host stream
adapters. The other units count the rest.

.. list-table::
   :header-rows: 1

   * - k
     - Port counter
     - Counts
   * - 0
     - ``RX_FRAMES``
     - good frames received (host: frames accepted from the host stream)
   * - 1
     - ``RX_OCTETS``
     - bytes of good received frames, FCS included (host: bytes of frames
       accepted from the host stream)
   * - 2, 3, 4
     - ``RX_UNICAST``, ``RX_MULTICAST``, ``RX_BROADCAST``
     - good received frames by destination address (host: frames accepted
       from the host stream, by destination address)
   * - 5
     - ``RX_FCS_ERRORS``
     - received frames with a bad FCS
   * - 6
     - ``RX_RUNTS``
     - received frames under 64 bytes
   * - 7
     - ``RX_OVERSIZE``
     - received frames over the port's maximum length
   * - 8
     - ``RX_CODE_ERRORS``
     - received frames with a control character or a bad preamble
   * - 9
     - ``RX_TRUNCATED``
     - received frames cut short by a link fault
   * - 10
     - ``RX_OVERFLOW``
     - received frames cut by a full ingress FIFO
   * - 11
     - ``RX_DISABLED``
     - frames that arrived while the port was disabled
   * - 12
     - ``TX_FRAMES``
     - frames sent with a good FCS (host: good frames passed to the host)
   * - 13
     - ``TX_OCTETS``
     - bytes of those frames, FCS included (host: bytes passed to the host)
   * - 14
     - ``TX_STOMPED``
     - frames sent with a stomped FCS or cut by a link fault (host: frames
       with the error flag)
   * - 15
     - ``NO_BUFFER``
     - frames dropped at ingress for lack of a free cell
   * - 16
     - ``FLUSHED``
     - frames flushed from the port's queues
   * - 17 + c
     - ``ADMIT_DROP[c]``
     - frames refused by admission in class c

.. list-table::
   :header-rows: 1

   * - k
     - Box counter
     - Counts
   * - 0, 1
     - ``DUP_DISCARD_A``, ``DUP_DISCARD_B``
     - duplicates discarded from LAN A and LAN B (HSR modes: second copies
       from ring port A and B, not delivered but forwarded)
   * - 2
     - ``SAME_LAN_REPEAT``
     - copies repeated within one LAN and discarded
   * - 3
     - ``OUT_OF_WINDOW``
     - frames outside the sequence window, accepted
   * - 4
     - ``DROP_EVICTIONS``
     - live drop-table entries replaced (HSR modes: only entries younger than
       ``RING_HOLD``)
   * - 5, 6
     - ``WRONG_LAN_A``, ``WRONG_LAN_B``
     - frames with the other LAN's identifier
   * - 7
     - ``SIZE_MISMATCH``
     - trailer-like tails with a wrong size field
   * - 8
     - ``NO_TRAILER``
     - LAN frames without a valid trailer
   * - 9 to 20
     - ``*_CORRECTED``, ``*_UNCORRECTABLE``
     - errors of the buffer, descriptor, next-pointer, drop, node and proxy
       memories, corrected and uncorrectable in turn
   * - 21, 22
     - ``NODE_EVICTIONS``, ``PROXY_EVICTIONS``
     - live node and proxy entries replaced
   * - 23
     - ``AUDIT_RECLAIMED``
     - cells freed by the leak audit
   * - 24, 25
     - ``SUP_TX``, ``SUP_RX``
     - supervision frames sent and received
   * - 26
     - ``PTP_EVENTS``
     - PTP event frames received
   * - 27
     - ``HOST_IN_DROPPED``
     - host stream packets dropped by the adapter (see Host stream resets)
   * - 28
     - ``HOST_OUT_ABORTED``
     - packets to the host cut by a reset
   * - 29, 30
     - ``LAN_A_SILENT``, ``LAN_B_SILENT``
     - times each LAN was reported silent
   * - 31, 32
     - ``OWN_REMOVED_A``, ``OWN_REMOVED_B``
     - HSR modes: tagged frames from ring port A and B that the box, a proxied
       SAN or (coupling) this RedBox's PRP LAN sent, removed from the ring
   * - 33, 34
     - ``RING_REPEAT_A``, ``RING_REPEAT_B``
     - HSR modes: tagged frames from ring port A and B that the port had
       already received, neither delivered nor forwarded
   * - 35
     - ``THROUGH_UNICAST``
     - HSR modes: first copies of ring unicasts to a ring node in the node
       table (not PRP-side), forwarded but not given to port 2
   * - 36, 37
     - ``RING_UNTAGGED_A``, ``RING_UNTAGGED_B``
     - HSR modes: frames without an HSR tag from ring port A and B
   * - 38
     - ``TAG_SIZE_MISMATCH``
     - HSR modes: ring frames with EtherType 0x892F and a wrong LSDU size,
       handled as untagged

Host stream ports
~~~~~~~~~~~~~~~~~

The host sends frames without FCS on the 64-bit AXI4-Stream input. ``tkeep``
must be contiguous from lane 0 and only the last beat may be short. ``tuser``
on the first beat is the destination mask of ports 0 to 2, and 0 means both
LANs. Bit 3 is ignored. The adapter drops a packet, and counts it in
``HOST_IN_DROPPED``, when a beat has an empty or non-contiguous ``tkeep``, or
when the packet grows past 1,518 bytes. It then discards beats up to
``tlast``.

While port 3 is disabled in ``PORT_ENABLE``, the adapter accepts and discards
every packet and counts it in ``RX_DISABLED`` of port 3 (not in
``HOST_IN_DROPPED``). The enable is applied at the first beat of each packet,
so a packet that is open on ``s_axis`` when the enable changes is passed or
dropped whole.

Frames to the host leave on the output stream without FCS. ``tuser`` bits 1:0
give the source port and bit 3 tells that the frame carried a valid trailer.
Both are the same on every beat of a packet. Bit 2 is the error flag and is
meaningful on the last beat only. A packet with it set must be discarded.

Host stream and register resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AXI4-Lite slave and the handshake state of both stream adapters are reset
by ``rst_bus``. The rest of the block is reset by the core reset. The two may
be asserted alone or together. Both are registered inside the block. The
cycles in which the logic behind each is in reset, and the ready and valid
outputs that are then low, are given under Resets and Bus-interface reset in
``doc/interface.rst``.

A core reset alone has these effects:

- A register access that was accepted, in whole or in part, before or during
  the reset is answered with SLVERR and has no effect.
- A host input packet that is open (some beats accepted, ``tlast`` not yet)
  is dropped. After the reset the adapter accepts and discards its beats up
  to ``tlast`` and counts it in ``HOST_IN_DROPPED``. Packets already inside
  the block are lost with the rest of the core state.
- A host output packet that is open is closed by one extra beat with
  ``tlast`` set, the error flag set, ``tkeep`` 0x01 and zero data. Beats
  already in the output stage are delivered first. The packet is counted in
  ``HOST_OUT_ABORTED`` once the core is out of reset. An output packet is
  open once its first beat is in the output stage.

A bus reset alone has these effects:

- The core side ends a host input frame that it had started with an error
  word, so the frame is dropped, and counts it in ``HOST_IN_DROPPED``.
  ``s_axis_tready`` stays low until that word has been taken.
- The core side discards the rest of a frame that it had started to pass to
  the host and counts it in ``HOST_OUT_ABORTED``. The next packet on
  ``m_axis`` begins with the first beat of a new frame.
- A register write in progress in the core side is completed, but its
  response is dropped. A counter read that has not yet reached the counter
  RAM is dropped, and one that has is completed without a response. The
  AXI4-Lite ready outputs stay low until the core side is idle, at most seven
  cycles after ``rst_bus`` is first sampled high.

A transfer offered in the second cycle after either reset pin falls is
accepted normally, unless one of the waits above is still in progress.
