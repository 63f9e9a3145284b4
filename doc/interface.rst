Benalla-PRP interface specification
===================================

Benalla-PRP is a PRP redundancy box after IEC 62439-3, clause 4. It joins
two redundant 10 Gb/s LANs (A and B) to one 10 Gb/s interlink, and gives the
local CPU a host port. Frames from the interlink and the host leave on both
LANs with a redundancy control trailer. Frames from the LANs reach the
interlink once, with the trailer removed and the second copy discarded.

The same box can instead be a RedBox in an HSR ring (clause 5), with ports 0
and 1 as its ring ports, either for the SANs on port 2 or coupling the ring
to one LAN of a PRP network. PRP is the reset mode. The HSR modes are given
under `HSR modes`_, and the rest of this note holds for them where that
section does not say otherwise.

This note specifies what is seen at the ports and registers of ``bnl_top``.
The reference model and the tests are written from it. Where it and the RTL
disagree, this note decides which one is changed.

Ports are numbered as follows, in the block and in the registers:

.. list-table::
   :header-rows: 1

   * - Number
     - Port
     - In the HSR modes
     - Physical interface
   * - 0
     - LAN A
     - ring port A
     - XGMII
   * - 1
     - LAN B
     - ring port B
     - XGMII
   * - 2
     - Interlink
     - interlink, or a PRP LAN in the coupling modes
     - XGMII
   * - 3
     - Host
     - host
     - AXI4-Stream in each direction

Sizes that vary between builds are set by defines. Their defaults and the
supported range are given below. The rules in this note hold at all sizes
in the range.

.. list-table::
   :header-rows: 1

   * - Define
     - Default
     - Range
   * - ``BNL_DROP_ENTRIES``
     - 8,192
     - 1,024 to 16,384
   * - ``BNL_NODE_ENTRIES``
     - 1,024
     - 256 to 4,096
   * - ``BNL_PROXY_ENTRIES``
     - 512
     - 512
   * - ``BNL_BUF_KIB``
     - 256
     - 64 to 512
   * - ``BNL_NUM_CLASSES``
     - 8
     - 2 to 8

Top-level ports
---------------

All inputs are sampled, and all outputs are launched, on the rising edge of
the clock named in the table. Resets are synchronous and active high.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 14 48

   * - Port
     - Dir
     - Width
     - Clock
     - Use
   * - ``clk_core``
     - in
     - 1
     - (575 MHz)
     - Core clock, also the clock of both host streams and AXI4-Lite
   * - ``rst_core``
     - in
     - 1
     - ``clk_core``
     - Core reset
   * - ``rst_bus``
     - in
     - 1
     - ``clk_core``
     - Reset of the bus interfaces (AXI4-Lite slave and host stream handshakes)
   * - ``irq``
     - out
     - 1
     - ``clk_core``
     - Interrupt, level, active high
   * - ``lan_a_clk``
     - in
     - 1
     - (156.25 MHz)
     - LAN A clock, used for receive and transmit
   * - ``lan_a_rst``
     - in
     - 1
     - ``lan_a_clk``
     - LAN A port reset
   * - ``lan_a_rxd``
     - in
     - 64
     - ``lan_a_clk``
     - XGMII receive data
   * - ``lan_a_rxc``
     - in
     - 8
     - ``lan_a_clk``
     - XGMII receive control
   * - ``lan_a_txd``
     - out
     - 64
     - ``lan_a_clk``
     - XGMII transmit data
   * - ``lan_a_txc``
     - out
     - 8
     - ``lan_a_clk``
     - XGMII transmit control
   * - ``lan_b_*``
     - 
     - 
     - ``lan_b_clk``
     - Same six signals for LAN B
   * - ``interlink_*``
     - 
     - 
     - ``interlink_clk``
     - Same six signals for the interlink
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - 
     - 
     - ``clk_core``
     - AXI4-Lite write channels, 16-bit address, 32-bit data, ``wstrb`` 4 bits, ``awprot`` 3 bits
   * - ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - ``clk_core``
     - AXI4-Lite read channels, ``arprot`` 3 bits
   * - ``s_axis_tdata``
     - in
     - 64
     - ``clk_core``
     - Host frames into the box
   * - ``s_axis_tkeep``
     - in
     - 8
     - ``clk_core``
     - Valid bytes of the beat
   * - ``s_axis_tlast``
     - in
     - 1
     - ``clk_core``
     - Last beat of a frame
   * - ``s_axis_tuser``
     - in
     - 4
     - ``clk_core``
     - Destination mask, first beat only
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - ``clk_core``
     - Handshake
   * - ``m_axis_tdata``
     - out
     - 64
     - ``clk_core``
     - Frames to the host
   * - ``m_axis_tkeep``
     - out
     - 8
     - ``clk_core``
     - Valid bytes of the beat
   * - ``m_axis_tlast``
     - out
     - 1
     - ``clk_core``
     - Last beat of a frame
   * - ``m_axis_tuser``
     - out
     - 4
     - ``clk_core``
     - Trailer flag, error and source port
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - ``clk_core``
     - Handshake

The three port clocks are asynchronous to each other and to ``clk_core``.
Each may drift by the 100 ppm that IEEE 802.3 allows.

Byte order
----------

On the 64-bit data paths, lane 0 is ``data[7:0]`` and carries the first byte
on the wire, and lane *i* is ``data[8i+7:8i]``. On XGMII, control bit *i*
belongs to lane *i*. On AXI4-Stream, ``tkeep[i]`` belongs to lane *i*.
Multi-byte protocol fields (EtherType, sequence number, correctionField) are
big-endian on the wire as usual, so their most significant byte sits in the
lower lane.

Frames held in the box carry no preamble and no FCS. Host frames carry none
either. A frame from a LAN is stored with its trailer as received, and a frame
from a ring port with its HSR tag.

Resets
------

Each clock domain has its own reset, and the core domain has a second one for
its bus interfaces. Any reset may be asserted alone, at any time, for one
cycle or more, and the others keep running. No port accepts a transfer while
the logic behind it is in reset.

The block registers ``rst_core`` and ``rst_bus`` once before they reach any
logic, so no path runs from a reset pin to an output pin. Each core-domain
reset therefore acts one ``clk_core`` cycle after its pin: the logic behind
it is in reset, and every ready output it gates is low, in the cycle after
each cycle in which the pin is sampled high. A transfer that completes in the
first cycle of a reset on the pin counts as accepted just before the reset,
and a transfer offered in the second cycle after the pin falls is handled by
the rules below like any other. Cycle counts after a core-domain reset in
this document start from the registered reset.

Every register of the control state (valids, states, counters, pointers and
configuration) is reset. Registers that only carry data, such as a word on
its way through a pipeline or FIFO and the header fields of a frame, have no
reset. They are loaded with the valid of their stage and read only with it,
so after a reset a data output can show any value until its valid is first
asserted.

Core reset (``rst_core``)
~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset clears the tables, queues, descriptors, buffer state, MIB
counters and interrupt status, and returns the configuration to its reset
values. Three things survive it: the handshake state of the bus interfaces,
the send sequence counters with the proxy entries that hold them (see
`Sequence numbering`_), and ``BOX_MODE`` with ``PRP_NET_ID``, which take their
reset values only when ``rst_core`` and ``rst_bus`` are asserted together
(see `Modes and commit`_). What
the AXI4-Lite slave and the host streams do during and after a core reset is
given in the section on host stream and register resets of `Registers`_.

While ``rst_core`` is asserted, each MAC receiver drops the frames that
arrive, and each MAC transmitter ends a frame in progress with a stomped FCS
and a terminate, then sends idle. XGMII frames cut or dropped this way are
not counted, because the counters are being cleared.

After ``rst_core`` falls, each XGMII port is usable again once its clock
crossings have been cleared by the reset handshake, which takes at most 10
port cycles after the later of the core and port resets ends. A frame whose
start character arrives earlier is dropped whole and counted in
``MIB_RX_DISABLED`` of that port, or not counted if the statistics crossing
is not yet clear. A frame whose start arrives later is received normally.

The node and drop tables are empty after a core reset and take frame records
from the first cycle after it, so no frame waits for them.

Bus-interface reset (``rst_bus``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bus-interface reset clears the AXI4-Lite slave and the handshake state of
both host stream adapters, and changes no register. The core keeps running
and is told of the reset. It drops the open inbound host frame, discards the
rest of an outbound frame without placing anything on the bus, and cancels
pending register responses, all before the interfaces become ready again.
Two host frames therefore cannot be joined into one. Frames still queued for
the host stay queued and are sent after the reset. The exact handshake
behaviour is given in the section on host stream and register resets of
`Registers`_.

The valid outputs of the bus interfaces (``m_axis_tvalid``,
``s_axil_bvalid`` and ``s_axil_rvalid``) are low in the cycle after each
cycle in which ``rst_bus`` is sampled high, when the logic behind them is in
reset, so no beat or response from before a bus reset is offered after it. A
core reset alone does not lower them, and a beat in the output stage or a
response already waiting stays on the bus until it is taken. ``rst_bus``
also resets the host's stream master, which starts a new packet after it.

Port reset (``lan_a_rst``, ``lan_b_rst``, ``interlink_rst``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A port reset clears that MAC and both data FIFOs and the statistics FIFO of
the port. From its start until the port is ready again, the core treats the
port as having its link down:

- A frame being received is dropped without being counted.
- The frame being transmitted stops at once. The wire shows idle from the
  first cycle of the reset, so the far end sees the frame end without a
  terminate and rejects it. The reader of that port aborts the frame and
  gives up the port's claim on it, and the frame is counted in
  ``MIB_FLUSHED`` of the port. Other ports that owe the same frame send it
  normally.
- The frames queued for the port are flushed and counted in ``MIB_FLUSHED``.
- New frames are not admitted to the port.

While a port reset is asserted, the port sends idle (``txc`` all ones and
every lane 0x07). The committed port configuration is sent into the port
domain again after any reset of either side. The port is ready at most 10
port cycles after its reset ends, and a frame whose start character arrives
before then is dropped and counted in ``MIB_RX_DISABLED``.

Each clock crossing carries a reset handshake. A side that enters reset
holds a request until the other side has acknowledged it and cleared its own
pointers. A reset of one core cycle is therefore seen by the port side, and
stale words cannot be taken for a new frame.

XGMII ports
-----------

Each XGMII port is 64-bit single data rate with 8 control bits, at
156.25 MHz, as IEEE 802.3, clause 46, describes for 10 Gb/s. Control
characters used are idle (0x07), start (0xFB), terminate (0xFD), error (0xFE)
and sequence (0x9C).

Receive
~~~~~~~

A frame begins with the start character on lane 0 or lane 4, followed by six
preamble bytes 0x55 and the start frame delimiter 0xD5. It ends at the lane
before the terminate character. The receiver accepts gaps down to 5 bytes
between frames, counting the terminate, so a new start always lies in a later
word than the terminate.

Each frame is checked and ends in one of the outcomes below. The
checks run word by word as the frame arrives, and the first condition met
decides the outcome. Within one word, the order of the table applies.
Lengths count the bytes from the destination address to the FCS inclusive.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Condition
     - Outcome
     - Counter (of that port)
   * - Port disabled by configuration, or port not ready, or a start while a
       local or remote fault is signalled (which lasts until 128 columns
       pass without a fault sequence)
     - dropped
     - ``MIB_RX_DISABLED``
   * - Bad preamble or start frame delimiter
     - dropped
     - ``MIB_RX_CODE_ERRORS``
   * - Error character, or a control character other than terminate or a
       sequence character inside the frame
     - dropped
     - ``MIB_RX_CODE_ERRORS``
   * - Link fault sequence (any sequence character) in mid-frame
     - dropped
     - ``MIB_RX_TRUNCATED``
   * - More than the port's maximum length
     - dropped
     - ``MIB_RX_OVERSIZE``
   * - Fewer than 64 bytes
     - dropped
     - ``MIB_RX_RUNTS``
   * - FCS does not match
     - dropped
     - ``MIB_RX_FCS_ERRORS``
   * - Ingress FIFO full during the frame
     - dropped
     - ``MIB_RX_OVERFLOW``
   * - None of the above
     - FCS stripped, frame passed to the core
     - ``MIB_RX_FRAMES``, ``MIB_RX_OCTETS`` and one of ``MIB_RX_UNICAST``,
       ``MIB_RX_MULTICAST``, ``MIB_RX_BROADCAST``

A frame cut by a reset is dropped uncounted, as stated under `Resets`_. A
frame passed to the core can still be dropped there (length rule, no free
cell, admission), and is then counted again in the counter of that cause.

The maximum length is the committed ``MAX_LEN`` of the port, which includes
the FCS. The defaults are 1,528 bytes on the LANs (a 1,522-byte VLAN frame
with a 6-byte trailer) and 1,522 bytes on the interlink. A programmed value
above the default acts as the default. In the coupling modes the MAC of port
2 checks against ``MAX_LEN[0]`` in place of its own (see `Ring and port 2
lengths`_).

Link status follows the reconciliation sublayer's link fault signalling of
IEEE 802.3, clause 46.3.4. The link of a port is up when the port is enabled,
out of reset, its crossings are clear, and no local or remote fault is
signalled. While a local fault is received the transmitter sends remote
fault sequences, and while a remote fault is received it sends idle.

Transmit
~~~~~~~~

The transmitter starts each frame on lane 0 or lane 4 with the start
character, six preamble bytes and the delimiter, sends the frame, appends the
FCS and ends with the terminate character. The gap between frames, counting
the terminate, is at least 9 bytes. Over a run of N back-to-back frames the
deficit idle count keeps the average gap at least 12 - 3/N bytes.

A frame shorter than 60 bytes is padded with zeros to 60 bytes before the
FCS. The core does not send a shorter frame, so this padding only guards the
wire.

A frame that the core marks in error (an uncorrectable buffer word, see
`Errors and recovery`_) ends at that point with a stomped FCS, which is the
bitwise inverse of the CRC of the bytes sent, so any receiver rejects it.
A frame sent whole with a correct FCS is counted in ``MIB_TX_FRAMES`` and
``MIB_TX_OCTETS``.

A link fault cuts the frame being sent in the same way. The fault counts
from the receive word that holds the fourth fault sequence of the run
(clause 46.3.4) on the port's own receive pins. After the start, preamble
and delimiter, the wire then shows:

- the leading bytes of the frame, unchanged;
- four bytes holding the bitwise inverse of the CRC of those bytes;
- the terminate character, at most 16 port cycles after that receive word;
- remote fault sequences (idle for a remote fault) from a later column on,
  for as long as the fault lasts.

A frame that would have ended within those 16 port cycles may be sent whole
instead. The rest of a cut frame is dropped and is not sent again when the
link returns. Both kinds of cut frame are counted in ``MIB_TX_STOMPED``, and
a frame cut by a link fault is counted in ``MIB_FLUSHED`` as well when its
last word had not reached the editor. The frames queued for the port are
flushed, and frames that arrive while the link is down are refused (see
`Admission`_).

Host port frames
----------------

Both host streams follow AXI4-Stream on ``clk_core``. The packet format, the
``tuser`` fields in each direction and the packets the adapter refuses are
given in the host stream section of `Registers`_. This section adds what the
rest of the box does with host frames.

- A host frame goes to the ports of its destination mask. It takes a
  sequence number and a trailer on the LANs (see `Sequence numbering`_), and
  leaves on the interlink as sent, padded to 60 bytes. In the HSR modes it
  takes a tag on the ring ports instead (see `Egress edits`_).
- The host must not send a frame shorter than 14 bytes. What the box does
  with one is not specified.
- A frame that finds no free cell is counted in ``MIB_NO_BUFFER`` of port 3.
- ``s_axis_tready`` may be low for any number of cycles, while the XGMII
  ports use the ingress word cycles or while the host channel is held (see
  `Ingress service`_), and between packets while a mode commit is held (see
  `Modes and commit`_).
- Frames to the host are padded to at least 60 bytes and carry no FCS. A
  frame from a LAN has its valid trailer removed, and ``tuser`` tells that it
  had one.
- A frame cut by an uncorrectable buffer word ends with the error flag on
  its last beat, as on the XGMII ports.

Ingress service
---------------

One arbiter takes the words of the three XGMII ports and of the host
channel, one word per core cycle, and passes them to the line writers of the
buffer. The host channel carries the frames of the host stream and of the
supervision engine, one whole frame at a time. A source is served only while
its line buffer has room for the word.

- The three ports are served round robin, starting after the port served
  last. A port with a word waiting is therefore served before any other port
  is served twice.
- The host channel takes the cycles that the ports leave. While it has a
  word waiting and is not held, it is served at least once in every eight
  cycles.
- The host channel is held, in mid-frame if need be, while the record queue
  to the decision pipeline holds two or more of its four records. The ports
  are never held by this rule.

Each frame leaves one record when its last line is written, and a port's
last line waits until the record queue has a place. The hold keeps the
records of short host frames out of the places that the ports need, so the
host only gets the record rate that the decision pipeline leaves over after
the ports. While the pipeline takes records no faster than the ports bring
them, the host channel stays held, and no share of the ingress is
guaranteed to it.

A port's ingress FIFO never overflows while the port receives at most line
rate, whatever the host sends, as long as the decision pipeline keeps up the
take rate below. The figures behind the bound are these.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Quantity
     - Value
   * - Port FIFO depth
     - 16 words, one kept for the error marker of a cut frame
   * - Fill of one port at line rate
     - one word per port cycle (3.68 core cycles), 64-byte frames of 8
       words with 2.5 idle port cycles between them
   * - Records of the three ports at line rate
     - 7.8 per 100 core cycles
   * - Take rate the bound needs from the decision pipeline
     - one take per 10 core cycles while records wait, falling behind that
       pace by at most 10 cycles, so that no record waits more than 20
   * - Words of one port that the core side of its FIFO may hold
     - 8
   * - Words written during the FIFO's pointer round trip
     - at most 7 (6.2 port cycles)

The 8 words on the core side and the 7 in flight fit the 15 entries left.
The test that sweeps the phase of the host stream against the three ports
at line rate must see ``MIB_RX_OVERFLOW`` stay 0 on every port. The host's
rate in that test is reported, not checked.

Register bus
------------

The register map, access rules, reset values and responses are given in
`Registers`_. Configuration written to the shadow copies becomes active in
one cycle when software commits it. What this means for traffic is stated
here.

- A frame whose last word enters the box after the commit is handled with the
  new configuration.
- A frame already in the box when the commit lands may be handled with the
  old or the new value of any field that changed.
- A new port enable or maximum length reaches the port domain through the
  configuration handshake within 10 port cycles, and a frame being received
  meanwhile may be checked against either value. The receiver applies the
  enable at each frame start, and a frame that it passes to the core is
  carried through a disable that follows.
- Disabling a port lets the frame it is sending finish. Its queued frames
  are flushed and counted in ``MIB_FLUSHED``, and frames that arrive on it are
  dropped and counted in ``MIB_RX_DISABLED``.
- Changing ``SEQ_WINDOW`` or a forget time rewrites no table entry. The new
  value applies to the lookups that follow.
- A commit that changes ``BOX_MODE`` or ``PRP_NET_ID`` is carried out,
  held or refused as a whole by the rule under `Modes and commit`_. A held
  mode commit is carried out only once no frame of ports 0 to 2 or the host
  is inside the box, so every frame is handled in one mode from end to end.

Frame formats
-------------

Redundancy control trailer
~~~~~~~~~~~~~~~~~~~~~~~~~~

The trailer is the last six bytes of a LAN frame before the FCS, in this
order on the wire:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0 and 1
     - sequence number
     - 16 bits, big-endian
   * - 2, upper nibble
     - LanId
     - 0xA on LAN A, 0xB on LAN B
   * - 2, lower nibble, and 3
     - LSDUsize
     - 12 bits
   * - 4 and 5
     - PRP suffix
     - 0x88FB

LSDUsize is the frame length without FCS, minus 14, minus 4 for each VLAN
tag the parser recognized, so it counts the trailer and any padding. The
parser recognizes up to two tags: an outer tag with TPID 0x88A8 or 0x8100,
and an inner tag with TPID 0x8100.

A trailer is valid only when the frame was received on LAN A or B, the
suffix is 0x88FB and LSDUsize equals the LSDU length by this rule. LanId does
not affect validity. A frame from LAN A whose LanId is not 0xA, or from LAN B
whose LanId is not 0xB, is a wrong-LAN frame. Frames from the interlink and
the host are not examined for a trailer. The HSR modes change which ports are
examined (see `HSR tag`_).

A frame whose last two bytes are 0x88FB but whose LSDUsize does not match is
a size mismatch. It is counted (see `Error cases`_) and is otherwise a frame
without a trailer. A payload that happens to end in trailer-like bytes with
the wrong size is therefore passed unchanged.

Supervision frame
~~~~~~~~~~~~~~~~~

A supervision frame has destination 01-15-4E-00-01-\ *xx* (any *xx* on
receive) and EtherType 0x88FB, after at most two VLAN tags. The box sends
them untagged, with *xx* from bits 15:8 of ``SUP_CONTROL``. Offsets below are
from the first byte of the destination address of an untagged frame.

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Sent by the box
   * - 0
     - destination address
     - 01-15-4E-00-01-\ *xx*
   * - 6
     - source address
     - box MAC, or the proxied node's MAC
   * - 12
     - EtherType
     - 0x88FB
   * - 14
     - SupPath (4 bits) and SupVersion (12 bits)
     - 0 and 1, so 0x0001
   * - 16
     - SupSequenceNumber
     - one box-wide counter, see below
   * - 18
     - TLV1 type and length
     - 20 (duplicate discard) and 6
   * - 20
     - TLV1 value
     - box MAC, or the proxied node's MAC
   * - 26
     - TLV2 type and length
     - 30 and 6, proxied nodes only
   * - 28
     - TLV2 value
     - box MAC, proxied nodes only
   * - 26 or 34
     - TLV0 type and length
     - 0 and 0
   * - to 60
     - padding
     - zeros
   * - 60
     - trailer
     - as for any frame sent on a LAN

SupSequenceNumber is one 16-bit counter for every supervision frame the box
builds. It starts at 0 after a core reset and increases by one per frame
built. The trailer's sequence number is unrelated to it and comes from the
sender's send counter (see `Sequence numbering`_).

On receive, the parser takes TLV1 (type and MAC) and SupSequenceNumber. A
TLV1 of type 20 or 21 marks the node with the TLV1 MAC a DAN and refreshes
its last-seen time on the LAN the frame came from. Other TLVs are ignored. A
frame is taken as a supervision frame only when at least 12 bytes follow its
EtherType.

PTP event frames
~~~~~~~~~~~~~~~~

A PTP frame is recognized by EtherType 0x88F7 after at most two VLAN tags
(PTP over IEEE 802.3, IEEE 1588, annex F). It is an event frame when
messageType, the low nibble of the first PTP byte, is 0 (Sync), 1
(Delay_Req), 2 (Pdelay_Req) or 3 (Pdelay_Resp). The correctionField is the
64-bit big-endian signed field at PTP byte offset 8, in nanoseconds times
2\ :sup:`16`. A frame is taken as a PTP event frame only when at least the
34 bytes of the PTP header follow its EtherType. PTP over UDP is not
recognized and is forwarded like any frame.

Forwarding
----------

A frame is stored once and read once for each port that takes it. The
destinations of a frame follow from its source and type:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Frame
     - Destinations
   * - From LAN A or B, ordinary
     - after duplicate discard, the interlink with the trailer removed, and
       the host as well when the host filter accepts it
   * - From LAN A or B, supervision
     - the host when the supervision bit of ``HOST_FILTER`` is set. A frame
       with a valid trailer goes through duplicate discard, so the host takes
       only its first copy. The node table learns from both copies.
   * - From LAN A or B, PTP event
     - the interlink, exempt from duplicate discard, so each LAN's copy is
       forwarded. The host as well when the host filter accepts it.
   * - From the interlink
     - LAN A and LAN B from one stored copy with one sequence number, and
       the host as well when the host filter accepts it
   * - From the host
     - the ports in the destination mask (both LANs by default). The host
       does not receive its own frames.
   * - Built by the supervision engine
     - LAN A and LAN B

LAN A never forwards to LAN B, nor B to A. In the HSR modes the rules of
`Forwarding in the HSR modes`_ apply instead. The host filter accepts a frame
when its destination is the box MAC, or it is broadcast and the broadcast
bit of ``HOST_FILTER`` is set, or it is another group address and the
multicast bit is set, or the promiscuous bit is set.

A supervision frame or a PTP event frame from the interlink or the host
goes to the same destinations as any other frame from that port.

Frames from one source port that go to one destination port in one class
leave in the order they arrived. Frames in different classes may pass each
other.

Classes
~~~~~~~

A frame's class selects its queue at each destination port:

- A PTP event frame takes ``PTP_CLASS``.
- A supervision frame from the host channel, which carries the frames the
  supervision engine builds, takes the highest class, ``NumClasses - 1``.
- A tagged frame takes the ``PCP_CLASS`` field for the PCP of its outer tag.
- An untagged frame takes the ``DEFAULT_CLASS`` field of its source port.

Admission
~~~~~~~~~

Each port counts the queued cells of each class: the cells of every frame of
that class it has admitted and not yet handed to its reader, flushed or
dropped. A frame of *n* cells in class *c* is admitted to destination port
*d* when port *d* is usable (enabled, out of reset, link up) and the cells
queued in class *c* at port *d* plus *n* do not exceed ``THRESHOLD[d][c]``.
Under strict priority the scheduler serves the higher classes first, and the
thresholds rise with the class, so a congested port refuses its lowest
class first. A LAN oversubscribed by trailer overhead therefore drops from
its lowest loaded class alone when every loaded class above it is strict
(``STRICT_BOUNDARY`` at or below it) or gets a round-robin share at least
equal to its load. At the reset values only the top class is strict, and
loaded classes below it with equal weights share the LAN equally, so a
class offered more than its share is refused as well once its queue
reaches its threshold.

A port that has frames queued keeps sending them. They follow each other
with the gaps given under `Transmit`_, and the average gap over N
back-to-back frames is at most 12 + 3/N bytes. A frame from an XGMII port is
admitted or refused within 96 port cycles of its last word at the receive
pins. The frames of a port that are past its queues, counted from the moment
its reader takes each one until its terminate character is on the transmit
pins, are bounded by the depths of the egress path (below). With these
figures, the line rate and the thresholds, the number of refusals at an
oversubscribed port can be bounded from both sides.

The bound on the frames past the queues depends on the port and on the
shortest frame written to the buffer, *s* bytes as stored (without FCS). For
each stage between the reader's handshake and the pins we count the frames
whose last word can be in it, each frame at its smallest size there. Before
the editor's sequencer a frame is as stored, ⌈s/8⌉ words and ⌈s/32⌉ buffer
lines. After it a frame is as sent, padded to 60 bytes and on a LAN given the
trailer, so at least 9 words on a LAN and 8 on the interlink. A stage of W
words holds the last words of at most 1 + ⌊(W − 1)/k⌋ frames of k words or
more, since only its oldest frame can have left it in part. The editor's
input holds ⌊6/k⌋ + 1, because the frames behind the one that the sequencer
is finishing are whole in it. The reader's output FIFO of two lines holds the
last line of one frame while the next is read, or two frames of one line.

.. list-table::
   :header-rows: 1
   :widths: 44 24 16 16

   * - Stage
     - Depth
     - Frames, *s* ≥ 49
     - Frames, *s* = 14
   * - Reader, prefetched frame
     - 1 frame
     - 1
     - 1
   * - Reader, frame being read and output FIFO
     - 1 frame and 2 lines
     - 2
     - 3
   * - Editor input FIFO, setup stages and sequencer
     - 2 + 4 words as stored, 1 frame
     - 1
     - 4
   * - Sequencer output, PTP stage, editor output FIFO, transmit crossing
       (with its output register) and MAC prefetch
     - 1 + 3 + 2 + 17 + 4 = 27 words as sent
     - 3 (LAN), 4 (interlink)
     - 3 (LAN), 4 (interlink)
   * - MAC pipeline to the pins
     - 1 frame
     - 1
     - 1
   * - Total
     -
     - 8 (LAN), 9 (interlink)
     - 12 (LAN), 13 (interlink)

In general the bound is 6 + ⌊6/⌈s/8⌉⌋ + ⌊26/w⌋ frames, with w = 9 on a
LAN and 8 on the interlink, and one more when a stored frame fits in one
line (*s* ≤ 32). Frames from the XGMII ports and supervision frames are
stored with at least 60 bytes, so only host frames shorter than 49 bytes
raise the bound above 8 and 9:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Shortest stored frame *s* (bytes)
     - LAN
     - Interlink
   * - 49 or more
     - 8
     - 9
   * - 33 to 48
     - 9
     - 10
   * - 25 to 32
     - 10
     - 11
   * - 17 to 24
     - 11
     - 12
   * - 14 to 16
     - 12
     - 13

The depths, and so the bound, are the same in every build. The bound holds
while the port stays usable. A frame cut short by an uncorrectable buffer
word, or given up on an uncorrectable descriptor, is outside it.

A refused destination is counted in ``MIB_ADMIT_DROP_CLASS0 + c`` of port
*d*, including refusals because the port's link is down. A frame that no
destination admits is released at once. A LAN copy discarded as a duplicate
has no destination and is not counted as an admission drop.

Admission is decided before the drop table is written. A first copy that no
destination admits does not insert an entry, so its other copy is still
delivered if it finds room.

Scheduling
~~~~~~~~~~

Each port has ``NumClasses`` queues. Classes at or above ``STRICT_BOUNDARY``
of the port are served by strict priority, highest first. When none of them
has a frame, the classes below the boundary are served by weighted round
robin, in which class *c* sends up to ``WEIGHT`` frames per round. Each
round visits the classes in ascending order, starting from class 0. If the
classes below the boundary run empty, a round in progress continues when
those classes have frames again.

Length and padding
~~~~~~~~~~~~~~~~~~

- A LAN frame may be as long as the LAN maximum (default 1,528 bytes with
  FCS) only when it carries a valid trailer. Without one it is held to the
  interlink maximum (default 1,522 bytes), and a longer one is dropped and
  counted in ``MIB_RX_OVERSIZE`` of its LAN port. Nothing longer than the
  interlink maximum leaves on the interlink.
- A frame leaving on the interlink or to the host has a valid trailer
  removed (six bytes shorter) and is then padded with zeros to 60 bytes.
- A frame leaving on a LAN is padded with zeros to 60 bytes, and then the
  trailer is appended. A 64-byte frame from the interlink therefore leaves
  as a 70-byte frame, and LSDUsize counts the padding.
- The box does not add, remove or change VLAN tags.
- In the HSR modes the rules of `Ring and port 2 lengths`_ and `Egress
  edits`_ apply to the ring ports and to port 2.

Sequence numbering
------------------

Every frame sent on the LANs carries a 16-bit sequence number from the send
counter of its source. The two copies of one frame carry the same number. The
HSR modes use the same counters, as given under `Sequence numbers and
PathId`_.

- Frames from the interlink use the counter of their source MAC in the proxy
  node table. An unknown source is learned, and its counter starts at 0.
  When the table's candidate ways are full, the oldest entry is replaced and
  counted in ``MIB_PROXY_EVICTIONS``.
- Host frames whose source MAC is the box MAC, and the box's own supervision
  frames, use the box counter. Other host frames use the proxy node table
  like interlink frames. Supervision frames for a proxied node use that
  node's counter.
- A frame takes the next number of its counter in the order frames enter the
  decision pipeline, whether or not it is finally sent. A frame refused by
  every LAN therefore leaves a gap in the numbers seen on the wire.
- A counter wraps from 65,535 to 0.
- A proxy entry past ``PROXY_FORGET`` gets no more supervision frames and
  may be replaced, but a frame from that source while the entry is still in
  place keeps its counter.

The box counter and the proxy entries with their counters survive a core
reset alone. They are kept in a SECDED-protected store that ``rst_core``
does not clear, so a far box does not take the first frames after a core
reset for repeats of old ones. They are cleared when ``rst_core`` and
``rst_bus`` are asserted together, as at power-up. An uncorrectable error in
a proxy entry invalidates it, and the relearned entry starts at 0.

Duplicate discard
-----------------

Each frame from LAN A or B goes through the node stage, in one pipeline
that takes frames in order. Frames with a valid trailer that are not PTP
event frames then take part in the window check and the drop table. All
other frames pass without a discard decision. Supervision frames take part
under the rules of `Supervision frames in the drop table`_. In the HSR modes
the frames that take part and the outcomes of the drop table are those of
`Ring duplicates`_.

Node stage
~~~~~~~~~~

A LAN frame learns or updates its source MAC in the node table. The entry
holds DAN or SAN, the last-seen time on each LAN, a wrong-LAN count per LAN,
a size-mismatch count, the node's highest sequence number *h* with an 8-bit
wrap count *w*, a window base, and resynchronization state. A node first
seen through a valid trailer or a supervision frame is a DAN, otherwise a
SAN, and a later valid trailer or supervision frame turns a SAN into a DAN. A node not seen
on either LAN for ``NODE_FORGET`` is free for replacement and is removed by
the scrubber. A node's age is counted in 16.777 ms ticks, modulo
2\ :sup:`16`, from the later of its two last-seen times, which is the one
with the smaller age. This holds for an entry written through table access
as well as for one updated by traffic. When all the candidate ways of a new
node hold live entries, the one seen least recently is replaced and counted
in ``MIB_NODE_EVICTIONS``.

Each frame that takes part gets a 24-bit extended number, its 8-bit wrap
count above its 16-bit sequence number *s*. The wrap count is taken from a
reference (*w*\ :sub:`r`, *h*\ :sub:`r`) so that the extended number lies
within half the sequence space of it. With *d* = (*s* - *h*\ :sub:`r`) mod
2\ :sup:`16`:

- When *d* < 32,768 the frame is at or ahead of the reference, and its wrap
  count is *w*\ :sub:`r` + 1 if *s* < *h*\ :sub:`r`, else *w*\ :sub:`r`.
- Otherwise it is behind, and its wrap count is *w*\ :sub:`r` - 1 if
  *s* > *h*\ :sub:`r`, else *w*\ :sub:`r`.

Wrap counts are taken modulo 256. The node's reference is its highest number
*h* with its wrap count *w*, and *h* is the modular maximum of the numbers
seen. It moves in the same way whichever LAN a frame comes from, so both
copies of a frame are numbered alike. The numbering works as follows.

- A node learned by this frame takes *h* = *s* and *w* = 0, and the frame's
  extended number is (0, *s*).
- A frame at or ahead of *h* is numbered from (*w*, *h*), and its extended
  number becomes the node's (*w*, *h*).
- A frame behind *h* is numbered from (*w*, *h*) and leaves it unchanged. The
  node keeps it as the kept frame of its receiving LAN, one per LAN, so the
  kept frame is the last one to arrive behind *h*, whatever its number. Every
  frame at or ahead of *h* drops both kept frames once it is numbered.
- A frame at or ahead of *h* is numbered differently when the other LAN has
  a kept frame *x* and (*x* - *s*) mod 2\ :sup:`16` < 16,384, the restart
  bound. Then *x* is numbered from (*w*, *h*), the result becomes the node's
  (*w*, *h*), and the frame is numbered from that. The frame itself is not
  kept, even when it lies behind the new *h*.

The last rule covers a restart whose first numbers lie on both sides of the
point half the space from *h*. The restart bound is a fixed quarter of the
space and does not depend on ``SEQ_WINDOW``. Without a restart, *x* lies less
than 16,384 behind *h* under the limits given under `Drop table`_, and *s*
lies less than 32,768 ahead of it, so *s* is less than 49,152 ahead of *x*
and the rule cannot fire.

The window and the resynchronization runs count out-of-window frames and
follow a restart, and they never change an extended number. A frame is in
window when its distance from the node's window base *b* (a 16-bit number)
is at most ``SEQ_WINDOW`` or at least 65,536 - ``SEQ_WINDOW``.

- A node learned by this frame takes *b* = *s*.
- An in-window frame moves *b* to *s* when it is ahead of *b*, and it ends
  any resynchronization run.
- An out-of-window frame is accepted and counted in ``MIB_OUT_OF_WINDOW``.
  The node keeps one resynchronization run for each receiving LAN, each with
  a candidate number and a count. A frame agrees with a run when it is within
  ``SEQ_WINDOW`` of that run's candidate, either way. A frame that agrees
  with the run of its own LAN adds one to the count and becomes the
  candidate when it is ahead of it. Otherwise it opens a run of one on its
  LAN with itself as the candidate, so the two LANs cannot reset each other's
  run.
- When a count reaches four, *b* takes that candidate and both runs end.

A frame that takes part, in or out of window, then goes to the drop table
with its extended number. An out-of-window frame is therefore delivered
once, and its other copy is discarded like any other.

A late copy never moves *h*, so the entries of frames still waiting for their
other copy keep matching. While the network keeps to the limits given under
`Drop table`_, both copies of a frame get the same extended number whatever
their order, the losses on either LAN or on both, and the value of
``SEQ_WINDOW``. A node that restarts its sequence is followed by the window
after four agreeing frames, and its copies meet in the drop table from the
first frame on. A node that restarts within ``DROP_FORGET`` can meet its own
stale entries, and a frame whose extended number matches one is discarded
and counted as a repeat or a duplicate.

Relearning
~~~~~~~~~~

A node that is relearned starts again at *w* = 0, while the drop entries of
its earlier node entry can still be live. This follows an eviction, an
uncorrectable node entry, a write or invalidation through table access, or a
``NODE_FORGET`` shorter than ``DROP_FORGET``. Those entries are kept out of
the relearned node's lookups by time, so that its new numbers never match
them.

- Each frame that takes part is stamped with the drop-table tick at the node
  stage, in the order frames enter the pipeline, and its drop entry holds
  that stamp as its time.
- A node entry holds its learn time, the stamp of the frame that learned its
  sequence state. A lookup for the node hits only entries stamped at or
  after it. The frame that learns the node hits nothing.
- A frame that misses and is admitted replaces an entry of the same source
  MAC and sequence number, of any wrap count, that is live and stamped
  before the learn time. When that entry came from the other LAN, the frame
  may be the late copy of the frame that made it, so the replacement is
  counted in ``MIB_DROP_EVICTIONS`` and raises ``IRQ_DROP_EVICTION``.
- When a node entry was removed (evicted, found uncorrectable, or written or
  invalidated through table access) in the same tick as the learn, or the
  learning lookup read an uncorrectable node entry, the learn time is the
  next tick. The node's own entries of the rest of that tick then count as
  earlier ones, and a frame whose first copy came in that tick can be
  delivered twice, the second time counted as above.
- The learn time is kept modulo 2\ :sup:`15` ticks. At an age of 16,384
  ticks, or when the node has not been seen on either LAN for 63 node ticks,
  it is held 16,384 ticks back, where it excludes nothing live. A node entry
  written through table access starts held back.

A relearned node therefore never discards a frame for a match with an entry
of its earlier node entry. A copy whose first copy arrived before the
relearn is delivered a second time and counted. One case is not counted: the
frame's own key is still held by an expired entry that the scrubber has not
yet removed, which the frame then replaces instead. With ``NODE_FORGET`` at
0 every frame relearns its node, so every second copy is delivered and
counted.

Drop table
~~~~~~~~~~

The key of an entry is the source MAC and the 24-bit extended sequence
number. The entry also holds the port of the first copy and its time. The
outcome of a lookup is:

.. list-table::
   :header-rows: 1

   * - Lookup
     - Outcome
     - Counter
   * - hit, entry from the other LAN
     - frame discarded, entry removed
     - ``MIB_DUP_DISCARD_A`` or ``_B`` (port of the discarded copy)
   * - hit, entry from the same LAN
     - frame discarded as a repeat within one LAN, entry kept
     - ``MIB_SAME_LAN_REPEAT``
   * - miss
     - frame accepted, and an entry inserted only if some destination admits
       the frame
     - none

An entry is expired when its age in 65.536 µs ticks, taken modulo
2\ :sup:`16`, is at least ``DROP_FORGET``. An expired entry counts as absent
and is removed by the scrubber. With the tick granularity, an entry is sure
to be live for (``DROP_FORGET`` - 1) ticks and sure to be expired after
(``DROP_FORGET`` + 1) ticks. A forget time of 0 expires every entry at once.
Because ages wrap after 2\ :sup:`16` ticks (4.3 s), scrubbing must stay
enabled in operation.

The table has four banks, each 4-way set associative with its own hash of
the key, so a key has 16 candidate places. An insert goes to the bank with
most free ways (invalid or expired), the lowest bank on a tie, and its lowest
free way. When all 16 are live, the oldest is replaced, counted in
``MIB_DROP_EVICTIONS`` and raises ``IRQ_DROP_EVICTION``. Its other copy, if
it comes, is then delivered a second time. The HSR modes count a replacement
by the rule under `Ring duplicates`_.

Each unique LAN frame with a valid trailer reaches the interlink exactly
once, or twice when its entry was evicted or invalidated by an uncorrectable
error, both of which are counted. A relearned node delivers a second copy
only as described under `Relearning`_, where that copy is counted. Copies
that arrive back to back, even in consecutive cycles, see each other's
lookup. This holds while the network keeps to these limits:

- A late copy, which is a frame that arrives after a newer frame of the same
  node has arrived on either LAN, lags the newest frame received by less
  than 16,384 frames (half the space less the restart bound). The lag is
  counted in frames of the node as sent, lost frames included. Only late
  copies are bounded. A LAN that stops delivering, for any length of time,
  is within the limits, and so is a LAN that comes back with frames no older
  than this.
- A run of frames of one node lost on both LANs is shorter than 32,768
  frames. A longer run makes the next frame come behind *h*, and it can then
  match a stale entry of a frame one wrap earlier.
- ``DROP_FORGET`` is longer than the skew between the LANs in time.
- ``DROP_FORGET`` is shorter than 256 sequence wraps of the fastest node.
  A node sending 64-byte frames at full rate wraps every 4.4 ms, so the limit
  is 1.1 s.
- ``DROP_FORGET`` is at most 15,872 ticks (1.04 s), so that the entries of
  an earlier node entry have aged out before a learn time is held back. The
  register holds a larger written value as 15,872, and a commit takes that.
- A node restarts its sequence only after its entries have aged out, so no
  copy of a frame from before the restart is still on its way. The lag of a
  late copy after a restart is counted in frames sent since the restart,
  which is the modular difference of the new numbers. A node that restarts
  or jumps ahead while the other LAN still carries copies of its last frames
  is outside this limit. Once a frame with a new number has moved *h*, the
  late copies of the frames just before the restart or jump lie ahead of *h*
  and are numbered a wrap apart from their first copies. They miss the first
  copies' entries and are delivered a second time. These second deliveries
  are not counted, and ``MIB_DROP_EVICTIONS`` does not rise for them.

Every comparison of the numbering rules is made on a 16-bit distance taken
modulo 2\ :sup:`16`, compared as a plain non-negative number.

Supervision frames in the drop table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A supervision frame that takes part is numbered apart from every node. In
PRP mode these are the supervision frames from LAN A or B with a valid
trailer. In the HSR modes they are those behind a tag and, in the coupling
modes, those with a valid trailer on port 2. Their sequence number can come
from another counter than the data frames of their source, and a RedBox can
send them from its own address for the node that their TLV1 names. Such a
frame is handled as follows:

- In the node stage it learns or refreshes its node as any frame does (the
  node named by TLV1, see `Supervision frame`_ and `Supervision on the
  ring`_, or else the source). It leaves that node's *h*, *w*, window base,
  kept frames and resynchronization runs unchanged, and is not counted in
  ``MIB_OUT_OF_WINDOW``.
- Its drop-table key is its source MAC with the group bit (bit 40) set, its
  sequence number and wrap count 0. The lookup is not limited by a learn
  time.
- The lookup has the outcome of any other frame of the mode. In PRP mode the
  second copy is discarded, removes the entry and is counted in
  ``MIB_DUP_DISCARD_A`` or ``_B``, and the host takes the first copy alone.

Both copies of a supervision frame therefore meet in the drop table in either
order, whatever frames of the named node come between them, and they cannot
meet the entry of a data frame. The node stage comes before the drop table,
so the discarded copy has still refreshed the named node on its own LAN. A
source must not use a supervision sequence number again within
``DROP_FORGET``, because the frame then meets its earlier entry and is taken
as a second copy or a repeat. A node learned from supervision frames alone
has no sequence state and reads *h* = 0 and *w* = 0. Its first data frame
numbers it as a newly learned node (see `Node stage`_).

Errors and recovery
-------------------

Each 64-bit buffer word, descriptor, next pointer and table entry carries a
SECDED code. An injected error in the buffer goes into word 0 of the next
line written. A single-bit error is corrected, counted, and raises
``IRQ_CORRECTED``. A corrected table entry is written back. The scrubber
walks the table entries in the operation slots that traffic leaves free and
completes a pass of each table within 20 µs at any load, correcting,
removing expired entries and invalidating uncorrectable ones.

Error cases
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Event
     - Outcome
     - Counted and raised
   * - Receive error at a MAC
     - frame dropped at ingress
     - per-port counter of the cause
   * - LAN frame over the interlink maximum without a valid trailer
     - dropped
     - ``MIB_RX_OVERSIZE`` of the LAN port
   * - No free cell for a frame
     - frame dropped, its cells released
     - ``MIB_NO_BUFFER`` of the source port
   * - Single-bit error anywhere
     - corrected
     - the memory's ``_CORRECTED`` counter, ``IRQ_CORRECTED``
   * - Uncorrectable buffer word
     - the frame ends at that word on every port that still owes it, with a
       stomped FCS on XGMII or the ``tuser`` error flag on the host. The
       content and length of the cut frame are not specified further.
     - ``MIB_BUF_UNCORRECTABLE`` per port that reads it, address in
       ``BUF_ERROR_ADDR``, ``IRQ_BUF_UNCORRECTABLE``
   * - Uncorrectable descriptor
     - The handle is poisoned. Every port that pops it later drops it
       without sending anything. A port that read the descriptor before the
       error finishes the frame from its own copy, because the cells stay
       owed and no audit sweep frees a cell while an unreadable descriptor of
       a live handle is outstanding. The leak audit recovers the cells once
       the handle is released.
     - ``MIB_DESC_UNCORRECTABLE``, ``MIB_FLUSHED`` per dropping port,
       ``IRQ_DESC_UNCORRECTABLE``
   * - Uncorrectable next pointer of a port
     - Every queue of that port is emptied. The frames its reader holds
       (current and prefetched) are sent normally, and the others are dropped
       for that port only.
     - ``MIB_NEXT_UNCORRECTABLE``, ``MIB_FLUSHED`` per dropped frame,
       ``IRQ_NEXT_UNCORRECTABLE``
   * - Uncorrectable table entry
     - entry invalidated and relearned by traffic
     - the table's ``_UNCORRECTABLE`` counter, ``IRQ_TABLE_UNCORRECTABLE``
   * - Link fault in mid-frame
     - A frame being received is dropped, and one being sent ends with a
       stomped FCS. The queues of a port whose link is down are flushed.
     - ``MIB_RX_TRUNCATED``, ``MIB_TX_STOMPED``, ``MIB_FLUSHED``,
       ``IRQ_LINK_CHANGE``
   * - Wrong-LAN frame
     - handled normally
     - node's wrong-LAN count for the receiving LAN, ``MIB_WRONG_LAN_A`` or
       ``_B``
   * - Trailer size mismatch
     - handled as a frame without a trailer
     - node's size-mismatch count, ``MIB_SIZE_MISMATCH``
   * - LAN frame without a valid trailer
     - forwarded unchanged
     - ``MIB_NO_TRAILER``
   * - Drop-table eviction
     - oldest live entry replaced
     - ``MIB_DROP_EVICTIONS``, ``IRQ_DROP_EVICTION``
   * - Cells orphaned by an uncorrectable error
     - freed by the leak audit
     - ``MIB_AUDIT_RECLAIMED`` per cell, ``IRQ_AUDIT_RECLAIMED``
   * - Ring frame without an HSR tag (HSR modes)
     - not passed on and not given to port 2. The host takes it only when its
       destination is ``BOX_MAC``. No table operation.
     - ``MIB_RING_UNTAGGED_A`` or ``_B``
   * - HSR tag size mismatch (HSR modes)
     - handled as a ring frame without a tag
     - ``MIB_TAG_SIZE_MISMATCH``
   * - Ring frame over the interlink maximum without a valid tag
     - dropped
     - ``MIB_RX_OVERSIZE`` of the ring port
   * - Port 2 frame over ``MAX_LEN[2]`` without a valid trailer (coupling
       modes)
     - dropped
     - ``MIB_RX_OVERSIZE`` of port 2
   * - Uncorrectable drop entry met by a ring frame
     - The entry is invalidated and the frame is taken as a miss, so it is
       delivered, passed on and inserts a new entry. Its other copy may then
       be delivered once more.
     - ``MIB_DROP_UNCORRECTABLE``, ``IRQ_TABLE_UNCORRECTABLE``
   * - Link fault in mid-frame on a ring port
     - A frame being received is dropped, and one being sent ends with a
       stomped FCS. The copy that travels the other way round still delivers
       the frame.
     - ``MIB_RX_TRUNCATED``, ``MIB_TX_STOMPED``, ``IRQ_LINK_CHANGE``
   * - Wrong-LAN frame on port 2 (coupling modes)
     - handled normally, with the PathId taken from its own LanId
     - node's wrong-LAN count and ``MIB_WRONG_LAN_A`` or ``_B`` of this
       RedBox's LAN
   * - Drop-table eviction (HSR modes)
     - oldest of the 16 candidates replaced, whatever its mask
     - ``MIB_DROP_EVICTIONS`` and ``IRQ_DROP_EVICTION`` only for a victim
       younger than ``RING_HOLD``
   * - Commit that changes the mode while port 0, 1 or 2 is enabled, or that
       makes a coupling mode active with ``PRP_NET_ID`` 0
     - the whole commit refused, nothing copied
     - ``STATUS.commit_refused``, ``IRQ_COMMIT_REFUSED``

Leak audit
~~~~~~~~~~

The leak audit is a background sweep that starts ``AUDIT_INTERVAL`` core
cycles after the previous sweep ended (0 stops it). A non-zero interval
starts a sweep right after a core reset. The audit takes up a committed
interval one cycle after the rest of the configuration. A new interval that
is shorter than the time left to the next sweep applies from then, and a
stop that lands in the cycle a sweep starts lets that sweep run. The audit frees every allocated
cell that no live frame, no frame in flight and no allocator stage holds,
and counts each. A sweep that frees any cell raises
``IRQ_AUDIT_RECLAIMED`` once. A sweep that
meets an unreadable descriptor whose handle is still owed by some port frees
nothing, because it cannot tell which cells that frame uses. The cells are
recovered by a later sweep, after every port has dropped the handle. The
audit never frees a cell that a port is still reading. The sum of free and
allocated cells equals the total at every cycle, and ``FREE_CELLS`` shows
the free count. The free count includes up to four cells that the allocator
holds ready for the next frames.

When a next pointer is uncorrectable, the port's enqueues are held and those
already in progress complete before any of the port's claims are cleared, so
no frame is linked into a queue that is being emptied.

Precision Time Protocol
-----------------------

The box is a one-step end-to-end transparent clock for PTP event frames
carried directly over Ethernet, and behind an HSR tag in the HSR modes (see
`PTP on the ring`_). Each frame received on an XGMII port gets an
ingress time, and each PTP event frame sent on an XGMII port has its
residence time added to its correctionField, modulo 2\ :sup:`64`. The FCS
is computed after the update, and the trailer, when one is appended, is not
affected. Frames sent to the host are not updated. A PTP event frame from
the host that leaves on an XGMII port is updated as well, with its ingress
time taken when its first word enters the ingress pipeline, some cycles
after its first beat is accepted on ``s_axis``. The 6.4 ns bound does not
apply to it.

The reference point of a frame at a port is the rising port clock edge at
which the word holding its start character is on the XGMII pins, plus 3.2 ns
when the start is on lane 4. The residence time, measured in the time base
T described below, is::

   (egress reference time + TX_LATENCY of the egress port)
     - (ingress reference time - RX_LATENCY of the ingress port)

The latency registers (default 0) cover PHYs outside the block.

The correctionField added by the box is within 6.4 ns of this residence time,
for every pair of ports, either start lane, and any load. The bound holds
while ``TIME_ADDEND`` is within 0.1 % of its default.

T is a time in nanoseconds that advances by ``TIME_ADDEND`` / 2\ :sup:`24`
ns every core cycle and is never stepped. The default addend is 0x01BD37A7,
one 575 MHz period. The 65.536 µs and 16.777 ms ticks are counted in T, so
they follow ``TIME_ADDEND``. Software time of day is T plus the time offset
registers, so writing the offset cannot change a residence time. A write to
``TIME_SNAPSHOT`` captures the time of day into ``TIME_SNAP_LOW`` and
``TIME_SNAP_HIGH``.

Supervision
-----------

When the enable bit of ``SUP_CONTROL`` is set, the box builds, once per
``SUP_INTERVAL`` (65.536 µs ticks), one supervision frame for itself and one
for each proxy entry that is live (not past ``PROXY_FORGET``), each sent on
both LANs. Each built frame is
counted in ``MIB_SUP_TX``. A supervision frame received on a LAN is counted
in ``MIB_SUP_RX``. The frames of the HSR modes are given under `Supervision
on the ring`_.

Each LAN has a silence timer cleared by each frame that its MAC receives
without error. When it reaches ``LIFE_CHECK`` ticks (65.536 µs each), the LAN
is reported silent in ``LAN_STATUS``, counted in ``MIB_LAN_A_SILENT`` or
``MIB_LAN_B_SILENT``, and ``IRQ_LAN_A_SILENT`` or ``IRQ_LAN_B_SILENT`` is
raised. A silent LAN is therefore reported within one life-check interval of
its last good frame. The next good frame clears the report and raises
``IRQ_LAN_A_RESTORED`` or ``IRQ_LAN_B_RESTORED``. A LAN frame dropped by the
length rule still counts as a good frame here, because its MAC received it
without error.

The supervision rounds and silence timers also follow these rules:

- A ``LIFE_CHECK`` of 0 turns both silence timers off.
- A ``SUP_INTERVAL`` of 0 or 1 starts a round at every tick.
- A round that falls due while the previous one is still sending waits for
  it to finish.
- No round starts while the links of both LANs are down. The coupling modes
  are the exception given under `Supervision on the ring`_.
- Supervision frames share the host's ingress channel, taking turns with host
  frames frame by frame, so a host frame that is never ended also holds back
  the supervision frames.

HSR modes
---------

The box can also sit in an HSR ring (IEC 62439-3, clause 5). Ports 0 and 1
are then ring ports A and B of one ring. Every frame that enters the ring
through the box carries an HSR tag and is sent both ways round. The other
ring nodes pass a frame on until it comes back to its source, which removes
it. The box removes its own frames, passes the frames of other nodes from one
ring port to the other, and gives port 2 and the host one copy of each.

Where other sections of this note speak of LAN A and LAN B, they hold in the
HSR modes for ring ports A and B, unless this section says otherwise. This
covers the port numbers, the silence timers, ``LAN_STATUS`` and the counters
and interrupts named ``_A`` and ``_B``, apart from the wrong-LAN counters,
which count by the PRP LAN. The trailer rules, the LAN length rule and the
PRP outcomes of the drop table do not apply to the ring ports, and are
replaced by the rules below.

Modes and commit
~~~~~~~~~~~~~~~~

``BOX_MODE`` selects the mode:

.. list-table::
   :header-rows: 1
   :widths: 12 18 25 45

   * - ``BOX_MODE``
     - Mode
     - Ports 0 and 1
     - Port 2
   * - 0 (reset)
     - PRP
     - LAN A and LAN B
     - interlink to SANs
   * - 1
     - HSR-SAN
     - ring ports A and B
     - interlink to SANs, for which the box stands in on the ring
   * - 2
     - HSR-PRP-A
     - ring ports A and B
     - LAN A of a PRP network coupled to the ring
   * - 3
     - HSR-PRP-B
     - ring ports A and B
     - LAN B of a PRP network coupled to the ring

HSR-PRP-A and HSR-PRP-B are the coupling modes. In them, this RedBox's LAN
is the PRP LAN that port 2 joins, with LanId 0xA and LAN bit 0 in HSR-PRP-A,
and LanId 0xB and LAN bit 1 in HSR-PRP-B. ``PRP_NET_ID`` (1 to 7) is the net
identifier of the PRP network, and a partner RedBox joins the network's other
LAN to the same ring. The host is the box's own node in every mode.

``BOX_MODE``, ``PRP_NET_ID`` and ``RING_HOLD`` are shadowed and committed
like the rest of the configuration. A commit that would change the active
``BOX_MODE`` or ``PRP_NET_ID`` is carried out only while bits 0, 1 and 2 of
the active ``PORT_ENABLE`` are all clear. Otherwise the whole commit is
refused, and so is a commit that would make a coupling mode active with
``PRP_NET_ID`` at 0. A refused commit has these effects:

- Nothing of the shadow is copied into the active configuration.
- ``STATUS.commit_refused`` is set, and is cleared by the next commit that
  is carried out or by a core reset.
- ``IRQ_COMMIT_REFUSED`` is raised.
- ``STATUS.commit_pending`` stays set.

The rule looks at the active port enables, so a commit that clears them and
changes the mode at once is refused while the ports are enabled. Software
commits the disabled ports first, then the mode, then enables the ports again.

A mode commit that passes the rule is held until the box has drained. It is
carried out in the first cycle in which the box has been idle for 512
consecutive core cycles (0.89 us) with bits 0 to 2 of the active
``PORT_ENABLE`` clear. The box is idle in a cycle when none of these holds:

- a word waits in the receive FIFO of port 0, 1 or 2, or in the transmit
  FIFO of any port,
- a host packet is open on ``s_axis`` or waits in the host input stage,
- a supervision frame is being written,
- a buffer cell is allocated (every frame between the line writer and the
  reader of its last word holds one),
- a port reader offers a word to the editor, or the editor offers one to a
  port or to the host output stage.

The idle time covers the frames that a MAC began to receive before the
disable reached it, because such a frame reaches the core well within it.
While the commit is held:

- ``STATUS.commit_pending`` and ``STATUS.commit_waiting`` are set, and
  nothing of the shadow is active yet.
- ``s_axis_tready`` is low between packets, so a host sender sees the stream
  stall at its next packet boundary. A packet already open on the pins is
  taken to its end first. The held packets enter after the commit and are
  handled in the new mode.
- The rule is applied again in every cycle to the shadow as it stands. A
  register written during the wait is therefore taken along when the commit
  is carried out, a commit whose shadow holds the active mode is carried out
  at once and ends the wait, and a shadow that breaks the rule ends the wait
  as a refused commit.
- A core reset ends the wait. The active mode is kept, as for every core
  reset.

The wait has no time limit. A box that never drains, for example because the
host keeps ``m_axis_tready`` low with frames queued for it, keeps the commit
held, the host stream stalled and ``STATUS.commit_waiting`` set until the box
drains, software commits the active mode again, or the core is reset.

A commit that changes ``BOX_MODE`` clears the node table and the drop table.
Every set of both tables reads as empty for the records that follow, as after
a core reset. The proxy table, the box counter and the proxy send counters
are kept. A commit that changes only ``PRP_NET_ID`` clears nothing.

``BOX_MODE`` and ``PRP_NET_ID``, in the shadow and the active configuration,
survive a core reset alone, as the proxy table does. They take their reset
values only when ``rst_core`` and ``rst_bus`` are asserted together. A box in
a ring therefore comes back from a core reset in its mode, with its tables
empty and its ports enabled by the reset value of ``PORT_ENABLE``.
``RING_HOLD`` and every other register reset with ``rst_core`` as before.

HSR tag
~~~~~~~

In the HSR modes the parser looks for an HSR tag in the frames of ring ports
A and B. The tag follows the source address and the VLAN tags that the parser
recognizes (see `Redundancy control trailer`_), at byte offset
12 + 4 × (number of VLAN tags). The encapsulated EtherType follows the tag.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0 and 1
     - EtherType
     - 0x892F
   * - 2, upper nibble
     - PathId
     - net identifier (3 bits) above the LAN bit
   * - 2, lower nibble, and 3
     - LSDUsize
     - 12 bits
   * - 4 and 5
     - sequence number
     - 16 bits, big-endian

LSDUsize follows the trailer's rule: the frame length without FCS, minus 14,
minus 4 for each recognized VLAN tag. It counts the bytes from the PathId
field to the end of the frame, padding included. A tag is valid when its
EtherType is 0x892F and LSDUsize matches. PathId and the sequence number do
not affect validity. A tag whose LSDUsize does not match is a tag size
mismatch, and the frame is then handled as an untagged ring frame.

Behind a valid tag the parser recognizes PTP event frames and supervision
frames by the encapsulated EtherType, with the rules of `Frame formats`_ and
every offset six bytes larger. The correctionField of a tagged PTP frame
therefore lies six bytes further into the frame than in the same frame
untagged.

On ports 2 and 3, and on every port in PRP mode, 0x892F is an ordinary
EtherType. Trailers are examined as follows:

.. list-table::
   :header-rows: 1

   * - Mode
     - Ports examined for a PRP trailer
   * - PRP
     - 0 and 1 (LAN A and LAN B)
   * - HSR-SAN
     - none
   * - HSR-PRP-A, HSR-PRP-B
     - 2, by the rules of a LAN port, with a LanId other than this RedBox's
       making a wrong-LAN frame

Ring and port 2 lengths
~~~~~~~~~~~~~~~~~~~~~~~

These rules replace the LAN length rule for the ports they name. A frame
that breaks its rule is dropped and counted in ``MIB_RX_OVERSIZE`` of its
port.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Port and mode
     - Longest frame, FCS included
     - Condition above the interlink maximum (``MAX_LEN[2]``, default 1,522)
   * - Ring port, HSR modes
     - ``MAX_LEN`` of the port (default 1,528)
     - a valid HSR tag
   * - Port 2, coupling modes
     - ``MAX_LEN[0]`` (default 1,528), which the MAC of port 2 checks in
       place of ``MAX_LEN[2]``
     - a valid trailer
   * - Port 2, HSR-SAN
     - ``MAX_LEN[2]``, as in PRP mode
     - none

The longest ring frame, 1,528 bytes, is a 1,522-byte VLAN frame with the tag,
and is stored as 1,524 bytes like the longest trailered frame. In HSR-SAN mode
nothing longer than ``MAX_LEN[2]`` leaves on port 2, because the tag is
removed there. In the coupling modes a ring frame leaves on port 2 with a
trailer in place of its tag, so it can reach the LAN maximum.

Forwarding in the HSR modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tagged frame from a ring port is decided in three steps. Own frames are
removed first. The drop table then tells a first copy from a copy that came
the other way round and from a repeat (see `Ring duplicates`_). Last, the
destination rules choose where a first copy is delivered.

A tagged ring frame is an own frame when one of these holds:

- Its source MAC is ``BOX_MAC``.
- Its source MAC is in the proxy table, so it was sent for a SAN behind port 2.
- In a coupling mode, its PathId is {``PRP_NET_ID``, LAN bit of this RedBox},
  so the box itself brought it into the ring from its PRP LAN.

An own frame has been round the ring. It goes nowhere, takes no drop-table
operation, teaches the node table nothing, and is counted in
``MIB_OWN_REMOVED_A`` or ``_B`` of the port it arrived on.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - From
     - Frame
     - Destinations
   * - Ring port
     - tagged own frame
     - none
   * - Ring port
     - tagged, first copy (drop-table miss)
     - the other ring port, port 2 under the rule below, and the host when the
       host filter accepts it
   * - Ring port
     - tagged, copy from the other direction
     - the other ring port only
   * - Ring port
     - tagged, repeat
     - none
   * - Ring port
     - untagged, or with a tag size mismatch
     - the host when the destination is ``BOX_MAC``, and nothing else
   * - Port 2, HSR-SAN
     - any
     - both ring ports with a tag inserted, and the host when the host filter
       accepts it
   * - Port 2, coupling
     - without a valid trailer (a SAN on the PRP LAN)
     - as in HSR-SAN mode
   * - Port 2, coupling
     - with a valid trailer
     - both ring ports, the trailer replaced by a tag, whatever the drop table
       holds. The host only on a drop-table miss, when the host filter
       accepts it. A PTP event frame reaches the host on a hit as well,
       because port 2 is a PRP LAN and its event frames are exempt from
       duplicate discard.
   * - Host
     - any
     - the ring ports and port 2 as its destination mask says (both ring
       ports when the mask is 0), with a tag on the ring ports. In the
       coupling modes port 2 as well, with a trailer, when the mask holds a
       ring port and the frame is not a supervision frame.
   * - Supervision engine
     - box and each live proxy entry
     - both ring ports, tagged. In the coupling modes the box's PRP
       supervision frame goes to port 2 alone, with a trailer.

A unicast ring frame whose destination is ``BOX_MAC`` or a SAN in the proxy
table is not passed to the other ring port, because its destination lies
behind the box. Every other tagged ring frame that is neither an own frame
nor a repeat is passed on.

In HSR-SAN mode port 2 takes a first copy when its destination is one of
these:

- a group address
- a SAN in the proxy table
- an individual address other than ``BOX_MAC`` that neither the node table
  nor the proxy table holds

A unicast to a ring node in the node table passes the box on its way
between two ring nodes. It is not given to port 2, and its first copy is
counted in ``MIB_THROUGH_UNICAST``. It is still passed on round the ring,
and the host takes it as before. In HSR-SAN mode every node in the node
table is a ring node.

In the coupling modes the node table also holds the PRP nodes that have
sent, learned from port 2 and from their ring copies through the partner
RedBox. Each node entry carries a PRP-side mark for them, so that port 2
takes these cases too:

- a unicast to a PRP-side node
- a unicast to a node that neither table holds, as in HSR-SAN mode

An entry is marked PRP-side when a frame that learns or refreshes it is a
port 2 frame with a valid trailer, or a ring frame whose net identifier
equals ``PRP_NET_ID``. For a supervision frame that names a DAN, the named
node's entry is the one marked. The mark stays for the life of the entry,
and a later frame with another net identifier does not clear it. We keep it
because a unicast to a PRP node that is held back by both RedBoxes is lost,
while one wrongly given to port 2 only costs bandwidth. An entry created by
any other ring frame is a ring node. A node entry written through table
access is marked PRP-side, because software can neither see nor set the
mark. An entry removed by an error, by aging or by table access starts
afresh when it is relearned, and takes the mark from the frame that relearns
it.

In the coupling modes a ring frame whose net identifier equals
``PRP_NET_ID`` is never given to port 2, because the partner RedBox brought
it in and the PRP nodes already have it from their other LAN. Such a frame
is not counted as a through unicast, even when its destination is a ring
node.

PTP event frames behind a tag are exempt from the delivery discard. A copy
from the other direction is delivered to port 2 and the host like a first
copy, so each direction's copy is delivered. It is still checked for repeats
and still inserts, so none circulates.

A supervision frame behind a tag takes the drop table under its own key (see
`Supervision frames in the drop table`_) and is passed on by the rules of
other ring frames. It never goes to port 2, and goes to the host only as a
first copy and when the supervision bit of ``HOST_FILTER`` is set. The
supervision engine learns from both copies (see `Supervision on the ring`_).
A supervision frame from port 2 is forwarded like any other frame from port
2.

Classes and admission are as in PRP mode, and the HSR tag is not a VLAN tag
for the class rule. A ring frame passed to the other ring port is admitted
against that port's thresholds like any frame, so a ring port that carries
ring traffic at line rate with local frames on top refuses from its lowest
loaded class. No frame is sent back on the port it came from.

Ring duplicates
~~~~~~~~~~~~~~~

Every tagged ring frame that is not an own frame goes through the node stage
and the drop table, with ring ports A and B in the roles of LAN A and LAN B.
The node stage learns the source with its last-seen time on the receiving
ring port, numbers the frame and checks its window exactly as in PRP mode,
and relearning works as described under `Relearning`_. The drop-table key is
the source MAC, sequence number and wrap count, as in PRP mode. In place of
the LAN of the first copy, an entry holds an arrival mask of three bits:
bit 0 for port 0, bit 1 for port 1 and bit 2 for port 2.

.. list-table::
   :header-rows: 1
   :widths: 22 34 24 20

   * - Lookup
     - Outcome
     - Entry
     - Counter
   * - miss
     - first copy, delivered and passed on by the rules above
     - inserted with the receiving port's bit when any destination admits
       the frame, the other ring port included
     - none
   * - hit, mask lacks the receiving port
     - copy from the other direction, passed on and not delivered
     - the port's bit added, entry kept
     - ``MIB_DUP_DISCARD_A`` or ``_B`` of the receiving port
   * - hit, mask holds the receiving port
     - repeat, neither passed on nor delivered
     - kept
     - ``MIB_RING_REPEAT_A`` or ``_B`` of the receiving port

No copy removes an entry in the HSR modes. An entry ages out by
``DROP_FORGET`` and is removed by the scrubber, as in PRP mode. Admission
comes before the drop-table write here too, so a first copy that no
destination admits inserts nothing and its other copy can still be delivered.

In the coupling modes a port 2 frame with a valid trailer also goes through
the node stage and the drop table, with arrival bit 2. In the node stage it
takes the place of this RedBox's LAN, which is the lane of ring port A in
HSR-PRP-A and of ring port B in HSR-PRP-B. On a miss the host takes it when
the host filter accepts it, and the entry is inserted only when the host
admits it. On a hit the host does not take it and bit 2 is added. Either way
it goes to both ring ports, before the host's answer is known. Inserting on
the host's answer alone keeps a ring copy deliverable when the host refused
the port 2 copy. A ring copy of the same frame, brought in by the partner
RedBox, then meets the entry like a copy from the other direction, so the
host takes each PRP frame once.

Supervision frames that take part, behind a tag or with a valid trailer on
port 2, follow `Supervision frames in the drop table`_.

When an insert finds no invalid or expired way among its 16 candidates, it
replaces the oldest of them, whatever its mask. The replacement is counted in
``MIB_DROP_EVICTIONS`` and raises ``IRQ_DROP_EVICTION`` only when the
victim's age, from its insert to now in 65.536 µs ticks, is below
``RING_HOLD``. With the tick granularity a victim younger than
(``RING_HOLD`` - 1) ticks is always counted and one of ``RING_HOLD`` ticks or
more never is. ``RING_HOLD`` is meant to be set to at least the worst skew
between the two directions plus one round trip of the ring, because a younger
victim can still have a copy on the ring, which will then be delivered again
or make one more lap. The converse does not hold, because an entry younger
than ``RING_HOLD`` can belong to a frame with no copy left, so a counted
eviction is not proof of a duplicate. Entries that never gain their second
port, such as those of through unicasts and of a broken ring, are not spared.
The PRP insert rule is unchanged in PRP mode.

A frame whose source has stopped removing it comes back to the box, finds its
entry and is stopped there as a repeat, as long as the entry outlives the
round trip. The round trip counts from the insert, and the entry has to
outlast every later insert until the last copy of its frame is back,
including the late copies of frames sent before it. In a full table every
insert replaces an entry, so an entry lives on average the table size over
the insert rate of both ring ports. The insert rate is highest when every frame passes the box once, as
through unicasts and the frames of a broken ring do. At full load it gives
these mean entry lives:

.. list-table::
   :header-rows: 1

   * - Drop entries
     - 70-byte frames (27.8 M inserts/s)
     - 64-byte frames (29.8 M inserts/s)
   * - 1,024
     - 37 µs
     - 34 µs
   * - 8,192
     - 295 µs
     - 275 µs
   * - 16,384
     - 590 µs
     - 550 µs

A 70-byte frame is a 64-byte frame with its tag, and 64 bytes is the
shortest tagged frame. Because the victim is the oldest of its 16 candidates
and not of the whole table, a single entry can be replaced well before the
mean. For the eviction count to stay at 0 in a healthy ring, ``RING_HOLD``
must therefore also lie clearly below the mean entry life at the ring's load.
At its reset value of 4 ticks (262 µs) a table of 8,192 entries under full
load of short frames turns over in about that time, and the count rises.

Egress edits
~~~~~~~~~~~~

In the HSR modes the editor works per egress port as follows. In PRP mode
every edit is as before.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Egress port
     - Stored frame
     - Edit
   * - Ring port
     - tagged, from the other ring port
     - none, apart from the correctionField of a PTP event frame, which is
       updated at its stored offset
   * - Ring port
     - untagged, from port 2, the host or the supervision engine
     - a valid trailer is removed, a tag is inserted at
       12 + 4 × (VLAN tags), and the frame is then padded with zeros to 60
       bytes
   * - Port 2, HSR-SAN
     - tagged
     - the tag is removed and the frame padded to 60 bytes
   * - Port 2, coupling
     - tagged
     - the tag is removed, the frame is padded to 60 bytes, and a trailer is
       appended with the tag's sequence number, this RedBox's LanId and the
       PRP LSDUsize
   * - Port 2, coupling
     - from the host or the supervision engine
     - padded to 60 bytes, and a trailer appended with the frame's sequence
       number and this RedBox's LanId, as on a PRP LAN
   * - Port 2, HSR-SAN
     - from the host
     - as in PRP mode
   * - Host
     - tagged
     - the tag is removed and the frame padded to 60 bytes, with ``tuser``
       bit 3 set
   * - Host
     - with a valid trailer
     - as in PRP mode

An inserted tag carries the PathId and sequence number given under `Sequence
numbers and PathId`_, and an LSDUsize taken after the padding, so it counts
the padding. A 60-byte stored frame therefore leaves a ring port as a 70-byte
frame, and a 20-byte host frame as a 64-byte frame with LSDUsize 46.

When a tag is inserted the correctionField of a PTP event frame moves six
bytes later, and when one is removed it moves six bytes earlier. The
residence time is added at the new place.

Every edit keeps the port at line rate. A stream of back-to-back 64-byte
frames through any of them keeps the port's 156.25 M words/s.

Sequence numbers and PathId
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both ring copies of a frame carry the same sequence number. The LAN bit of
an inserted tag with net identifier 0 is the bit of the egress ring port,
0 on ring port A and 1 on ring port B.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Frame
     - Sequence number
     - PathId on the ring
   * - Ring frame passed on
     - its own, unchanged
     - unchanged
   * - Port 2 frame, HSR-SAN, or coupling without a valid trailer
     - next number of its source's proxy entry, as for an interlink frame in
       PRP mode
     - {0, egress port's bit}
   * - Port 2 frame, coupling, valid trailer
     - the trailer's number. No proxy counter is used.
     - {``PRP_NET_ID``, LanId bit 0}, so 0 for LanId 0xA and 1 for 0xB
   * - Host frame
     - the box counter, or its source's proxy entry, as in PRP mode
     - {0, egress port's bit}
   * - Supervision frame of the box, or of a proxied SAN
     - the box counter, or the SAN's proxy counter
     - {0, egress port's bit}

In the coupling modes the trailer of a frame leaving on port 2 carries this
RedBox's LanId. A ring frame keeps its tag's number in the trailer. A host
frame that also goes to the ring carries the number of its ring copies, and
the box's PRP supervision frame takes the next number of the box counter.

Supervision on the ring
~~~~~~~~~~~~~~~~~~~~~~~

In the HSR modes each round builds one HSR supervision frame for the box and
one for each live proxy entry, and sends each on both ring ports. The frame is
the PRP supervision frame of `Supervision frame`_ with TLV1 type 23 and no
trailer. It is stored untagged and gets its tag from the editor, which puts
the EtherType 0x88FB at offset 18 on the wire and every later field six bytes
further on. A proxied SAN's frame carries TLV2 type 30 with ``BOX_MAC``, as in
PRP mode.

In the coupling modes each round also builds the box's own PRP supervision
frame, exactly in the PRP format with TLV1 type 20, and sends it on port 2
alone, where it gets a trailer. Proxied SANs get no supervision frame on
port 2.

A tagged supervision frame from a ring port is learned from both copies. A
TLV1 of type 20, 21 or 23 marks the node with the TLV1 MAC a DAN and
refreshes its last-seen time on the receiving ring port. The silence timers
of LAN A and LAN B watch ring ports A and B. Port 2 has no silence timer in
any mode, and the supervision engine learns nothing from the frames of port 2.

In HSR-SAN mode no round starts while the links of both ring ports are down.
In the coupling modes a round also starts while port 2 alone has its link
up, because the PRP nodes on port 2 must keep seeing the box's PRP
supervision frame whatever the ring does. Such a round builds that frame
alone and reads no proxy entry. Nothing is built for the ring ports, so
neither their admission drop counters nor ``MIB_SUP_TX`` count frames for
them, and ``SupSequenceNumber`` advances by one per round. The frame takes
the next number of the box counter for its trailer, as in any round. A ring
link that comes up during the round gets its frames from the next round on.

PTP on the ring
~~~~~~~~~~~~~~~

The box stays a one-step transparent clock in the HSR modes. A tagged PTP
event frame passed from one ring port to the other keeps its tag and gets
its residence time, and frames that gain or lose a tag get it at the moved
correctionField. The 6.4 ns bound of `Precision Time Protocol`_ holds for
every pair of XGMII ports in every mode.

Ring pass-through latency
~~~~~~~~~~~~~~~~~~~~~~~~~

Unloaded, a 64-byte tagged frame from one ring port reaches the transmit pins
of the other ring port at most 96 port cycles after its last word arrived at
the receive pins, from last word in to first word out. This is the bound of
the LAN-to-interlink latency, and ``top_hsr_latency`` measures it.

Counting rules
--------------

The counters and interrupt causes are listed in `Registers`_, where their
names drop the ``MIB_`` and ``IRQ_`` prefixes of the package names used
here. Their exact scope, where the list leaves a choice, is as follows.

- ``MIB_RX_OVERSIZE`` counts frames dropped at the MAC and frames dropped by
  the LAN length rule.
- ``MIB_RX_DISABLED`` counts frames dropped while the port was disabled, not
  yet ready after a reset, or while its link was down.
- ``MIB_FLUSHED`` counts, per port, every frame the port had admitted and then
  gave up: flushed on link down or disable, cut by a port reset or a link
  drop before its last word reached the editor, dropped by the reader as a
  poisoned handle or as a prefetched handle on link down, or emptied by a
  next-pointer recovery. It also counts the frames that had left the queues
  and are dropped whole in the editor or the port's transmit path on link
  down, disable or port reset.
- Outside a core reset, a frame that a port admitted and did not send whole
  is counted once, in ``MIB_FLUSHED`` or ``MIB_TX_STOMPED``. Only a frame cut
  on the wire by a link fault before its last word reached the editor is
  counted in both.
  A frame that a port reset meets within five port cycles of its last
  column on the wire is counted in ``MIB_TX_FRAMES`` or in ``MIB_FLUSHED``.
- ``MIB_ADMIT_DROP_CLASS0`` + *c* counts refusals because the port's link is
  down or the port is recovering from an uncorrectable next pointer, as well
  as refusals for want of room. A LAN copy discarded as a duplicate is not an
  admission drop.
- ``MIB_DUP_DISCARD_A`` and ``_B`` count by the port of the discarded copy.
- ``MIB_OUT_OF_WINDOW`` counts each frame found out of window, including
  the one that completes a resynchronization.
- ``MIB_NO_TRAILER`` counts LAN frames without a valid trailer, size
  mismatches and frames dropped by the LAN length rule included. Frames from
  the interlink and the host are not examined and not counted.
- ``MIB_PTP_EVENTS`` counts PTP event frames received on any port, the
  host included, that are not dropped at ingress.
- ``MIB_SUP_TX`` counts supervision frames built, one per frame, although
  each is sent on both LANs.
- Each buffer and next-pointer error counter counts each read that finds
  the error. A buffer word with an uncorrectable error read by two ports is
  counted twice. A corrected descriptor is written back, so each flipped
  descriptor bit is counted once. An uncorrectable descriptor poisons its
  handle and is counted once, however many reads find it. The table error
  counters follow the rule under `Table entries`_.
- The time a LAN is reported silent, ``IRQ_LAN_A_SILENT`` and
  ``MIB_LAN_A_SILENT`` are raised together, and likewise for LAN B.

The HSR modes add these rules. Each counter named ``_A`` or ``_B`` counts by
the ring port the frame arrived on.

- ``MIB_OWN_REMOVED_A`` and ``_B`` count tagged own frames removed. An own
  frame is counted there alone and not as a repeat.
- ``MIB_DUP_DISCARD_A`` and ``_B`` count ring copies from the other direction
  that are passed on and not delivered. A PTP event copy delivered under its
  exemption is not counted, and neither is a port 2 frame that hits in a
  coupling mode.
- ``MIB_RING_REPEAT_A`` and ``_B`` count ring frames that hit an entry whose
  mask already holds the receiving port.
- ``MIB_THROUGH_UNICAST`` counts the unicasts that the node table holds
  back from port 2. That is the first copy of each ring unicast whose
  destination is a ring node in the node table and not in the proxy table,
  once per frame. A frame whose net identifier equals ``PRP_NET_ID`` is not
  counted, because its net identifier keeps it off port 2 whatever its
  destination.
- ``MIB_RING_UNTAGGED_A`` and ``_B`` count ring frames without a tag, and
  ``MIB_TAG_SIZE_MISMATCH`` counts those with a tag size mismatch instead.
  A frame dropped by the ring length rule is counted in ``MIB_RX_OVERSIZE``
  alone.
- ``MIB_NO_TRAILER``, ``MIB_SIZE_MISMATCH`` and the wrong-LAN counters count
  port 2 frames in the coupling modes as they count LAN frames in PRP mode,
  and count nothing from the ring ports.
- ``MIB_SUP_TX`` counts every supervision frame built, the PRP frame of the
  coupling modes included. ``MIB_SUP_RX`` counts the supervision frames
  received on the ring ports, tagged or not and own frames included, and in
  the coupling modes those received on port 2.
- ``MIB_PTP_EVENTS`` counts PTP event frames behind a tag as well.
- ``MIB_DROP_EVICTIONS`` counts a replacement only when the victim is younger
  than ``RING_HOLD``, as stated under `Ring duplicates`_.

Table entries
-------------

Software reads, writes, invalidates and searches the three tables through
the table access registers described in `Registers`_. Operations from
software, from the supervision engine, from the scrubber and from traffic
all pass through one pipeline per table. Each operation sees the writes of
every operation that entered before it. An uncorrectable entry met by a
software access is reported in the ``error`` bit, then invalidated and
counted as for traffic.

A table error is counted, and its interrupt raised, when the operation that
finds it in the bank it targets writes the line back corrected or with the
entry invalidated. Each counter counts once per line written back, however
many of its four entries were in error. An error found in another bank of a
lookup is counted by the next operation that rewrites that line, usually the
scrub that the lookup requests. An operation that reads a line which an
older operation is still to write back sees the written line in place of the
RAM's. The errors of the replaced line are counted by the older operation
alone, and the younger one neither counts nor reports them (``error`` bit or
interrupt). It reports only errors in the written line, such as an injected
one, so each table error is counted once.

An index is {set, bank, way}, with the way in bits 1:0 and the bank in bits
3:2. An entry occupies the four ``TABLE_DATA`` words as one 128-bit value,
word 0 holding bits 31:0. MAC addresses are held as 48-bit numbers with the
first byte on the wire in bits 47:40, as in the box MAC registers. The
``found`` bit tells whether the entry is valid. Bits not listed read as zero
and are ignored on a write.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Table
     - Bits
     - Field
   * - Drop
     - 47:0
     - source MAC (key), with bit 40 set in the entry of a supervision frame
   * - 
     - 63:48
     - sequence number (key)
   * - 
     - 71:64
     - wrap count (key)
   * - 
     - 74:72
     - arrival mask, bit 72 for port 0, bit 73 for port 1 and bit 74 for
       port 2. In PRP mode only the first copy's LAN is set.
   * - 
     - 95:80
     - time of the inserting copy at the node stage, 65.536 µs ticks
   * - Node
     - 47:0
     - source MAC (key)
   * - 
     - 63:48
     - highest sequence number *h*
   * - 
     - 71:64
     - wrap count *w*
   * - 
     - 79:72
     - wrong-LAN count on LAN A, saturating at 255
   * - 
     - 87:80
     - wrong-LAN count on LAN B, saturating at 255
   * - 
     - 94:88
     - size-mismatch count, saturating at 127
   * - 
     - 95
     - DAN
   * - 
     - 111:96
     - last seen on LAN A (ring port A), 16.777 ms ticks
   * - 
     - 127:112
     - last seen on LAN B (ring port B), 16.777 ms ticks
   * - Proxy
     - 47:0
     - source MAC (key)
   * - 
     - 63:48
     - next send sequence number
   * - 
     - 79:64
     - last seen, 16.777 ms ticks

A valid drop entry written with an empty arrival mask counts, for a copy from
any port, as an entry that lacks that port.

The window base, the resynchronization runs, the kept frames and the
PRP-side mark of a node are not visible to software. A software write of a
node entry sets the window base to *h*, with no run open and no frame kept,
and marks the node PRP-side.

Requests that meet
------------------

Where two requests can meet on one address or resource, the outcome is as
follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Two copies of one frame whose records enter the decision pipeline in
       consecutive slots or cycles
     - The later sees the earlier's insert, so exactly one copy is delivered.
       Which LAN's copy is delivered, and so which discard counter counts, is
       free when the last words of the two copies reach the LAN pins less
       than 600 ns apart. Copies further apart are decided in arrival order.
   * - A table lookup and a management write, invalidate or scrub on the same
       entry
     - They take effect in the order they enter the table pipeline, which is
       free for requests made in the same cycle. A scrub write-back never
       undoes a newer update.
   * - Release of a frame and the leak audit on the same cell
     - The cell is freed once. The audit does not free a cell that is
       free, uncommitted, owed or being read.
   * - A commit during traffic
     - Frames that end after the commit use the new configuration. Frames in
       flight may use the old or new value of any changed field.
   * - An AXI4-Lite read and write of one register in the same cycle
     - The order is free, so the read returns the value before or after the
       write. Each side effect happens once.
   * - A port reset while that port's egress frame is in flight
     - The frame is cut at once, the port's claim is given up and counted in
       ``MIB_FLUSHED``, and other ports send their copies normally.
   * - Two ports finishing the same frame in the same or nearby cycles
     - Each clears only its own claim. The frame's cells are freed once, after
       the last claim is cleared.
   * - A descriptor found uncorrectable while another port is sending the
       frame
     - The other port finishes the frame from the descriptor it already
       read. The cells are not reclaimed until that port has finished.
   * - A next-pointer recovery and an enqueue to the same port
     - The enqueue completes first, and its frame is then emptied with the
       rest.
   * - A core or bus-interface reset and an AXI4-Lite or host stream transfer
       in flight
     - As stated under `Resets`_ and in the host stream and register reset
       section of `Registers`_.
   * - Two copies of one ring frame, from the two ring ports, in consecutive
       slots or cycles
     - The later sees the earlier's insert, so exactly one copy is delivered.
       Which one, and so which discard counter counts, is free when their
       last words reach the ring port pins less than 600 ns apart. Copies
       further apart are decided in arrival order.
   * - A commit that changes ``BOX_MODE`` while frames are in the box
     - Ports 0 to 2 are disabled, so no XGMII frame arrives. A frame already
       in the box may be decided under the old or the new mode, and edited
       under either, not always the same one. Each record sees either the
       tables before the clear or the cleared tables, whole, and every record
       that enters the decision pipeline after the commit sees them
       cleared.
   * - A commit that changes ``BOX_MODE`` and a table access
     - The clear takes its place in each table pipeline at the commit. An
       access that entered before it sees and changes the old contents, which
       are then cleared. One that enters after it sees an empty node and drop
       table. An access started before the commit and not done by then can
       fall on either side. The proxy table is not cleared.

Invariants
----------

These hold at every size in the range and under any load, except where an
uncorrectable error or an eviction intervenes and is counted:

- Each unique LAN frame with a valid trailer reaches the interlink exactly
  once, or twice when its drop entry was evicted or invalidated.
- Each interlink frame admitted to both LANs leaves them with one sequence
  number.
- Free plus allocated cells equal the total at every cycle, and no cell is
  held by two frames.
- Unloaded, a 64-byte frame from a LAN reaches the interlink pins at most 96
  port cycles after its last word arrived at the LAN pins.

In the HSR modes, while ``RING_HOLD`` is at least the worst skew between the
two directions plus a round trip, these hold as well:

- Each ring frame that port 2 takes reaches it exactly once through any single
  ring break, or twice when its entry was evicted (counted) or invalidated.
  The same holds for the host. PTP event frames are exempt, as stated under
  `Forwarding in the HSR modes`_.
- The box passes each ring frame on at most once in each direction while its
  entry lives, so a frame whose source stopped removing it is stopped within
  one lap.
- A ring frame never leaves on the port it arrived on.
- Unloaded, a 64-byte frame from one ring port reaches the other ring port's
  pins at most 96 port cycles after its last word arrived.

.. include:: registers.rst
