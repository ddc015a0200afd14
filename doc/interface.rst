Beira-RUDP interface
====================

Beira-RUDP takes detector events from four AXI4-Stream links, cuts every
event into frames and sends each frame over one of four Ethernet ports to the
server of its destination. A copy of every frame stays in a DRAM slot until
the server acknowledges it. A frame whose timer runs out is read back from
DRAM and sent again, so lost frames are repaired by selective repeat. The
block runs on one clock ``clk`` with one synchronous active-high reset
``rst``.

This note specifies what is seen at the ports and registers of ``bru_top``.
We write the reference model and the tests from it, and when the RTL and this
note disagree, this note decides which one is fixed. We take three ideas from
"40 Gbps Readout interface STARE for the AGATA Project", section V.A
(Reliable UDP 10 Gbps transfer SRP): selective repeat over UDP, a DRAM copy
of every frame for retransmission, and a timeout that starts when the frame
leaves header insertion. The frame and acknowledgment formats are our own.

Parameters and ports
--------------------

The block has four input links of 16 streams each, four Ethernet ports and
one DRAM manager. These counts are fixed by the ports. Stream ``s`` is
``{link, tdest}``, so stream 17 is TDEST 1 of link 1. Other sizes are
parameters. Formal runs and layout use smaller values, and every parameter
that counts entries is a power of two.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 25 15 60

   * - parameter
     - default
     - meaning
   * - ``NUM_DESTS``
     - 32
     - destinations
   * - ``NUM_SLOTS``
     - 16384
     - DRAM slots, one frame each
   * - ``FRAME_STATE_ENTRIES``
     - 16384
     - frame-state entries shared by the destination windows
   * - ``STAGING_PAGES``
     - 256
     - staging pages of 256 bytes per link (64 KB at the default)
   * - ``CLK_MHZ``
     - 533
     - clock frequency, sets the reset value of ``TICK_PRESCALE``

Per-instance signals are flattened, instance ``i`` in bits ``[i*W +: W]``.
Every valid/ready pair follows the AXI rules: a transfer takes place in a
cycle where both are high, valid never waits for ready, and the payload is
held while valid is high and ready is low. Byte lane 0 (bits 7:0) of every
data bus carries the first byte.

.. list-table:: Ports of ``bru_top``
   :header-rows: 1
   :widths: 34 8 14 44

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - core clock, 533 MHz target
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high
   * - ``s_link_tvalid``
     - in
     - 4
     - input link beat valid
   * - ``s_link_tready``
     - out
     - 4
     - high outside reset
   * - ``s_link_tdata``
     - in
     - 4 x 64
     - event bytes
   * - ``s_link_tkeep``
     - in
     - 4 x 8
     - byte enables, see the TKEEP rules
   * - ``s_link_tlast``
     - in
     - 4
     - last beat of an event
   * - ``s_link_tdest``
     - in
     - 4 x 4
     - stream within the link
   * - ``s_link_tuser``
     - in
     - 4
     - error flag of the event, sampled on the last beat
   * - ``m_xoff``
     - out
     - 64
     - XOFF per stream, bit ``{link, tdest}``
   * - ``m_mac_tx_tvalid``, ``m_mac_tx_tready``
     - out, in
     - 4, 4
     - MAC transmit per port
   * - ``m_mac_tx_tdata``, ``m_mac_tx_tkeep``, ``m_mac_tx_tlast``
     - out
     - 4 x 64, 4 x 8, 4
     - Ethernet frame from the destination MAC address to the end of the UDP
       payload, with no preamble and no FCS
   * - ``s_mac_rx_tvalid``, ``s_mac_rx_tready``
     - in, out
     - 4, 4
     - MAC receive per port, ``tready`` high outside reset
   * - ``s_mac_rx_tdata``, ``s_mac_rx_tkeep``, ``s_mac_rx_tlast``,
       ``s_mac_rx_tuser``
     - in
     - 4 x 64, 4 x 8, 4, 4
     - received frame, ``tuser`` on the last beat marks a bad frame (FCS or
       PHY error)
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``,
       ``m_axi_awburst``, ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 4, 40, 8, 3, 2, 1, 1
     - DRAM write address, ``awsize`` 5 (32 bytes), INCR
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_wvalid``,
       ``m_axi_wready``
     - out, in
     - 256, 32, 1, 1, 1
     - DRAM write data
   * - ``m_axi_bid``, ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 4, 2, 1, 1
     - DRAM write response
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``,
       ``m_axi_arburst``, ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 4, 40, 8, 3, 2, 1, 1
     - DRAM read address, 16 IDs
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``,
       ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 4, 256, 2, 1, 1, 1
     - DRAM read data
   * - ``s_axil_awaddr``, ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 16, 1, 1
     - register write address (byte address)
   * - ``s_axil_wdata``, ``s_axil_wstrb``, ``s_axil_wvalid``,
       ``s_axil_wready``
     - in, out
     - 32, 4, 1, 1
     - register write data
   * - ``s_axil_bresp``, ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 2, 1, 1
     - register write response
   * - ``s_axil_araddr``, ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 16, 1, 1
     - register read address (byte address)
   * - ``s_axil_rdata``, ``s_axil_rresp``, ``s_axil_rvalid``,
       ``s_axil_rready``
     - out, in
     - 32, 2, 1, 1
     - register read data
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of the masked interrupt status bits

The DRAM controller and the MACs sit outside the block and own any clock
crossing. They must be reset together with the block.

Input links
-----------

Beats and events
~~~~~~~~~~~~~~~~

One AXI4-Stream packet on a link is one event of the stream named by TDEST.
Beats of different streams may interleave on a link beat by beat, and each
stream has its own open event. The beats of one stream arrive in order. An
event opens with the first beat of its stream after the previous event closed,
and it closes with its TLAST beat.

Every beat except the last of an event has TKEEP all ones. The last beat has
TKEEP of the form ``2^k - 1`` (k from 0 to 8), so its bytes are packed from
lane 0. A last beat with TKEEP all zero adds no byte. If it is the only beat
of an event, the event has zero length. TUSER is sampled on the last beat
only. An event closed with TUSER high is sent whole, and its last frame
carries the ERROR flag. ``s_link_tready`` is high in every cycle outside
reset. It is never held low for the sake of one stream.

Each event is bound at its first beat to two settings of its stream: the
destination (``STREAM.CTRL.DEST``) and the payload size
(``GLOBAL.PAYLOAD_SIZE``). All fragments of the event use these two values,
whatever is written later.

Each stream numbers its events from 0 after reset, with a 32-bit counter that
wraps. Every event that opens takes a number, truncated and zero-length
events included. Beats that are dropped for a disabled stream open no event.

Staging, quota and XOFF
~~~~~~~~~~~~~~~~~~~~~~~

Each link stages its events in ``STAGING_PAGES`` pages of 256 bytes. Every
event starts on a fresh 64-bit word. A stream's occupancy is 8 bytes for
every staged 64-bit word of the stream. A word is counted from the cycle its
beat is accepted until the last of its bytes has been cut into a frame.

A stream also holds at most 65 closed events in staging. A closed event
counts from its close until its last fragment has been cut, and zero-length
events count like any other.

XOFF of a stream is the OR of two conditions, each with its own hysteresis:

- the occupancy condition rises when the occupancy reaches ``QUOTA - SKID``
  and falls when the occupancy is at or below
  ``QUOTA - SKID - XOFF_HYSTERESIS``;
- the event condition rises when the stream holds 40 closed events and falls
  when it holds 32 or fewer.

The block changes ``m_xoff`` within 8 cycles of the beat or cut that moves
the occupancy or the event count across a threshold. A stream whose quota is
not above ``SKID`` keeps XOFF high while it is enabled. XOFF of a disabled
stream is high.

The front end may send beats of a stream in at most the 16 cycles that begin
with the first cycle in which its XOFF bit is high, also in the middle of an
event. The skid allowance must cover the 8 cycles of the block and these 16
cycles at one beat per cycle, so ``SKID`` must be at least 192 bytes. The same 24 cycles add at most 24 events
to the 40 that raised XOFF, which stays within the 65 that staging holds, so
zero-length events at one per cycle cannot overflow it. A front end that
honours XOFF never overruns a quota or the event limit.

The control unit keeps a charge in bytes for every stream. While the stream
holds no staged word (its occupancy is zero), the charge is its ``QUOTA`` if
the stream is enabled and zero if it is disabled. While the stream holds
staged words, the charge does not fall, and a commit raises it to the new
``QUOTA`` when that is higher. The charge is therefore the largest quota in
force since the stream last held no word, and the stream never holds more than
its charge. Control sees a change of the occupancy within 4 cycles.

The sum of charge + 512 over the streams of a link that are enabled or hold
staged words must not exceed the link's staging size (``STAGING_PAGES x 256``
bytes). The 512 bytes cover the two part-filled pages that a stream can hold
at its head and its tail. The check of a stream commit counts the committed
stream with its new charge if the stream is enabled before or after the
commit or holds staged words. The control unit refuses a stream commit that
breaks this rule, so the staging RAM never fills. A commit that disables a
stream is never refused by the rule.

A stream that is disabled, or whose ``QUOTA`` is lowered, keeps its share of
staging until its staged words have been cut. Events that wait for a disabled
destination or a full window keep the charge of their stream for as long as
they wait, and a commit that would give that room to another stream is
refused. A change of ``DEST`` moves no charge.

A stream's quota must also be at least ``P + 16 + SKID + XOFF_HYSTERESIS``,
with ``P`` the payload size of its events. Otherwise a stream can sit in XOFF
with an open event that holds no more than ``P`` uncut bytes, which is never
ready for a cut, so XOFF never falls. The 16 bytes cover a part-cut first
word and a part-filled last word, which occur when ``P`` is not a multiple
of 8. The reset quota meets the rule at the reset payload size. With
8,940-byte payloads, the reset ``SKID`` and ``XOFF_HYSTERESIS`` and the
default ``STAGING_PAGES``, at most five streams of a link can be enabled
under the staging rule. The control unit refuses a stream commit that breaks
this rule (``STREAM_QUOTA``).

Framing errors
~~~~~~~~~~~~~~

A beat that breaks a rule is dropped, and its event is closed at once as
truncated. The bytes staged before the beat are kept and sent, and the last
frame of the event carries the TRUNC flag. The remaining beats of the event,
up to and including its TLAST beat, are dropped without further counting. An
event truncated before any of its bytes was staged gives one frame with an
empty payload and the FIRST, LAST and TRUNC flags.

.. list-table:: Framing errors
   :header-rows: 1
   :widths: 36 34 30

   * - case
     - counters (per link)
     - status bits
   * - TKEEP not all ones on a beat without TLAST
     - ``FRAMING_ERRORS``, ``TRUNCATED``
     - ``ERR_STATUS.FRAMING``, ``INT_STATUS.ERROR``, ``INT_STATUS.TRUNCATED``
   * - TKEEP on a TLAST beat not of the form ``2^k - 1``
     - ``FRAMING_ERRORS``, ``TRUNCATED``
     - ``ERR_STATUS.FRAMING``, ``INT_STATUS.ERROR``, ``INT_STATUS.TRUNCATED``
   * - the beat would take the stream's occupancy above its quota
     - ``TRUNCATED``
     - ``ERR_STATUS.QUOTA_OVERRUN``, ``INT_STATUS.ERROR``,
       ``INT_STATUS.TRUNCATED``
   * - no free staging page for the beat
     - ``TRUNCATED``
     - ``ERR_STATUS.STAGING_FULL``, ``INT_STATUS.ERROR``,
       ``INT_STATUS.TRUNCATED``
   * - the stream is disabled while its event is open
     - ``TRUNCATED``
     - ``INT_STATUS.TRUNCATED``
   * - the first beat of an event finds the stream holding 65 closed events,
       or finds earlier events of the stream still waiting for room
     - ``TRUNCATED``
     - ``INT_STATUS.TRUNCATED``

An event refused at its first beat (last row) is truncated before any of its
bytes is staged. It waits, in order, until the stream has room for it, and
then gives its empty frame as above. It enters the queue in the first cycle
in which the stream has room, whatever the other streams of the link do in
that cycle. The queue of a stream keeps its events as at most four runs,
each of closed or of refused events, and starts a new run of refused events
only while it holds two runs or fewer, so a refused event can also wait for
the oldest run to leave. A stream keeps the destinations of its refused
events, waiting or queued, as at most two runs. Its frame goes to the
destination bound at its first beat, also when the stream is remapped while
it waits, unless the stream holds two runs: an event refused then goes to the
destination of the newer run. Every closed event counts once in ``EVENTS``,
truncated or not, and a refused event counts when it is refused.

Disabled streams
~~~~~~~~~~~~~~~~

Every beat for a disabled stream is dropped and counted in
``DISABLED_BEATS``, and it sets ``INT_STATUS.DISABLED_BEAT``. A misconfigured
stream therefore never blocks its link. When a stream is disabled, its open
event is closed as truncated (last row of the table above). Events the stream
has already closed stay in staging and are sent as usual, and the stream keeps
its charge in the staging rule until they have been cut. When a stream is
enabled, its next beat opens a new event. Software enables a stream only
between events of the front end, because the block cannot tell the middle of
an event from its start.

Frames
------

Cutting events into frames
~~~~~~~~~~~~~~~~~~~~~~~~~~

With the event's payload size ``P``, fragment ``k`` of an event carries event
bytes ``k x P`` up to ``k x P + P - 1``, or up to the end of the event. Each
fragment is one frame. The first fragment carries the FIRST flag and the last
one the LAST flag. A zero-length event gives one frame with an empty payload
and both flags. An event whose length is an exact multiple of ``P`` ends with
a full fragment that carries LAST, and no empty fragment follows it.

A stream's open event is ready for a cut when it holds more than ``P`` uncut
bytes. A closed event is ready while it has uncut bytes, or while it is a
zero-length or empty truncated event whose frame has not been cut. This rule
keeps at least one byte for the last fragment, so the LAST flag never needs a
frame of its own.

A destination takes frames from its ready streams in round-robin order, one
frame at a time. Frames of one stream go out in event order and in fragment
order, and the frames of different streams interleave freely. Each frame
gets the next sequence number of its destination when it is cut.

Ethernet, IPv4 and UDP
~~~~~~~~~~~~~~~~~~~~~~

Every data frame is Ethernet II without VLAN, IPv4 without options and UDP.
The UDP payload is the 32-byte transport header followed by the fragment's
payload. A data frame has no padding, because its Ethernet frame is at least
74 bytes long. The wire overhead of a frame (preamble, Ethernet, IPv4, UDP,
transport header, FCS and gap) is 98 bytes, which the pacing counts on top of
the payload.

.. list-table:: Header fields of a data frame
   :header-rows: 1
   :widths: 35 65

   * - field
     - value
   * - Ethernet destination
     - the destination's current server MAC address
   * - Ethernet source
     - ``PORT.MAC`` of the port
   * - EtherType
     - 0x0800
   * - IPv4 version, IHL, DSCP and ECN
     - 4, 5, 0, 0
   * - IPv4 total length
     - 60 plus the payload length
   * - IPv4 identification
     - per-port 16-bit counter, 0 after reset, incremented after every
       IPv4 frame the port sends
   * - IPv4 flags and fragment offset
     - DF set, MF clear, offset 0
   * - IPv4 TTL and protocol
     - 64, 17
   * - IPv4 header checksum
     - standard one's-complement header checksum
   * - IPv4 source, destination
     - ``PORT.IP`` of the port, the destination's current server IP address
   * - UDP source port
     - ``GLOBAL.LOCAL_UDP_PORT``
   * - UDP destination port
     - ``DEST.SERVER_MAC_HI.UDP_PORT``
   * - UDP length
     - 40 plus the payload length
   * - UDP checksum
     - always filled in, see below

The destination's current server address is the SERVER address of its
destination row, or the STANDBY address after a failover.

Transport header
~~~~~~~~~~~~~~~~

Multi-byte fields are in network byte order. Offsets count from the start of
the UDP payload and match the ``BRU_HDR_*`` constants of
``rtl/include/bru_defs.vh``.

.. list-table:: Transport header of a data frame
   :header-rows: 1
   :widths: 10 10 20 60

   * - offset
     - bytes
     - field
     - value
   * - 0
     - 1
     - type
     - version 1 in bits 7:4 and type 1 (data) in bits 3:0, so 0x11
   * - 1
     - 1
     - flags
     - bit 0 FIRST, bit 1 LAST, bit 2 TRUNC, bit 3 ERROR, bit 4 RETX, other
       bits zero
   * - 2
     - 1
     - destination
     - destination index in bits 4:0
   * - 3
     - 1
     - epoch
     - session epoch the frame is sent under
   * - 4
     - 1
     - stream
     - ``{link, tdest}`` in bits 5:0
   * - 5
     - 1
     - retries
     - retry count of this transmission in bits 3:0, 0 for the first
   * - 6
     - 2
     - length
     - payload bytes of the frame
   * - 8
     - 4
     - sequence
     - sequence number of the frame
   * - 12
     - 4
     - base
     - the destination's ``base`` at header insertion
   * - 16
     - 4
     - event
     - event number within the stream
   * - 20
     - 4
     - offset
     - byte offset of the fragment within its event
   * - 24
     - 4
     - time
     - ``TIME_US`` at header insertion
   * - 28
     - 4
     - reserved
     - zero

A retransmission carries the RETX flag, the retry count of the frame when it
was popped, the epoch current at its header insertion, and fresh base and
time fields. Its other fields are those of the first transmission.

Checksums
~~~~~~~~~

The payload sum of a frame is the 16-bit one's-complement sum (end-around
carry) of its payload taken as big-endian 16-bit words, with a zero byte
appended to an odd length. An empty payload sums to zero. The sum is computed
once when the frame is cut and stored, not complemented, in the ``CSUM``
field of the metadata word.

The UDP checksum is the complement of the one's-complement sum of the
pseudo-header (source IP, destination IP, zero byte, protocol 17, UDP
length), the UDP header with a zero checksum field, the transport header and
the stored payload sum. A result of 0x0000 is sent as 0xFFFF. Because the
header part is summed at header insertion, a frame resent to a standby server
gets a correct checksum for its new addresses.

Acknowledgment
~~~~~~~~~~~~~~

A server acknowledges with a UDP datagram to ``LOCAL_UDP_PORT`` of the port
that carries the destination, from the server's IP address and UDP port. Its
UDP payload is the 32-byte ack below, with offsets matching the ``BRU_ACK_*``
constants.

.. list-table:: Acknowledgment
   :header-rows: 1
   :widths: 10 10 20 60

   * - offset
     - bytes
     - field
     - value
   * - 0
     - 1
     - type
     - 0x12 (version 1, type 2)
   * - 1
     - 1
     - flags
     - sent as zero, ignored
   * - 2
     - 1
     - destination
     - destination index of the acknowledged frames
   * - 3
     - 1
     - epoch
     - epoch of the triggering frame
   * - 4
     - 4
     - cumulative
     - first sequence number not yet received
   * - 8
     - 4
     - trigger
     - sequence number of the frame that caused this ack
   * - 12
     - 8
     - bitmap
     - 64-bit big-endian number, bit ``i`` set when frame ``trigger - i`` was
       received (bit 0 is the least significant bit of byte 19)
   * - 20
     - 4
     - echo
     - time field of the triggering frame
   * - 24
     - 8
     - reserved
     - sent as zero, ignored

We expect a server to send one ack for every data frame it receives,
duplicates included, and to discard duplicate frames. Anchoring the bitmap at
the trigger means every frame that reaches the server is selectively
acknowledged by its own ack, however far it lies beyond a hole. On the first
frame of a new epoch the server takes the frame's base field as its
cumulative point, so a new session or a standby server starts at the right
sequence number.

Receive path
~~~~~~~~~~~~

Each port's receive parser never waits on the transmit or memory paths.
``s_mac_rx_tready`` is low only while ``rst`` is high, so a frame is taken
from the first cycle after reset. The parser checks a received frame in the
order of the table below and stops at the first check that fails. A frame
that passes every check is an ack, and it goes to the port's ack FIFO. The
FIFO holds 16 acks, and acks leave it in order. An ack that finds the FIFO
full is dropped and counted in ``ACKS_DROPPED``. An ARP frame waits for the
ARP unit in a register of one frame per port. The unit takes an ARP frame
within 4 cycles unless the frame before it on the port is a reply that still
waits for the unit (see ARP). An ARP frame that finds the port's register
still full is dropped without a count.

.. list-table:: Receive checks
   :header-rows: 1
   :widths: 60 40

   * - check
     - outcome when it fails
   * - the port is enabled
     - dropped, not counted
   * - ``tuser`` low on the last beat
     - ``JUNK``
   * - EtherType other than 0x0806
     - an ARP frame goes to the ARP unit, not counted
   * - Ethernet destination ``PORT.MAC``, EtherType 0x0800, IPv4 version 4,
       IHL 5, total length at least 28 and within the frame (extra bytes are
       padding)
     - ``JUNK``
   * - IPv4 header checksum correct
     - ``BAD_CHECKSUM``
   * - MF clear, fragment offset 0, protocol 17, destination ``PORT.IP``,
       UDP length equal to the IPv4 total length less 20
     - ``JUNK``
   * - UDP checksum zero (not computed) or correct
     - ``BAD_CHECKSUM``
   * - UDP destination port ``LOCAL_UDP_PORT``, UDP length 40 and type byte
       0x12
     - ``JUNK``
   * - destination index below ``NUM_DESTS``, the destination's port is this
       port, source IP and UDP port are its current server's
     - ``FILTERED``
   * - room in the ack FIFO
     - ``ACKS_DROPPED``

Counters ``ACKS``, ``ACKS_DROPPED``, ``JUNK``, ``BAD_CHECKSUM`` and
``FILTERED`` are per port, and ``ACKS`` counts every ack that reaches the
FIFO. Junk is counted at most ``RATE_LIMIT.JUNK`` times per port in each rate
window, and later junk frames of that window are dropped uncounted. A rate
window is 1,024 µs long and starts whenever bits 9:0 of ``TIME_US`` are
zero.

ARP
~~~

Every destination has up to two addresses to resolve on its port: the server
address of its row, and the standby address while ``STANDBY_VALID`` is set.
An address whose MAC in the row is nonzero is static. It is known as soon as
the row is committed, and no ARP request is ever sent for it. The other
addresses of an enabled destination are resolved by ARP:

- The port broadcasts an ARP request for the address. Without an answer the
  request is repeated ``RETRY_US`` after the previous one, up to
  ``ARP_ATTEMPTS.COUNT`` requests in all.
- An ARP reply received on the port, with the address as its sender IP and a
  unicast nonzero sender MAC, sets the address's MAC. Every such reply counts,
  asked for or not, so a gratuitous reply updates a known MAC at once. ARP
  requests sent by the address do not update it. The unit parks the MAC of a
  reply until every address it matches has taken it, in one of 64 places,
  and takes a reply only while the next place is free. It takes at most one
  reply that matches an address every 4 cycles. The next ARP frame of the
  same port waits with a waiting reply.
- A known address is refreshed ``REFRESH_MS`` after its last reply with the
  same requests, and it stays known while the refresh runs.
- When the last request has had no answer for ``RETRY_US``, the resolution
  fails. The address becomes unknown, ``ERR_STATUS.ARP_FAIL`` is set and
  ``ARP_FAILURES`` counts, globally and for the destination. A new round of
  requests starts ``REFRESH_MS`` later.

A repeat goes out between ``RETRY_US`` and ``RETRY_US + 1`` µs after the
previous request, and a refresh or a new round between ``REFRESH_MS`` and
``REFRESH_MS + 1`` ms after its start point. Either may be later by up to
2 x ``NUM_DESTS`` + 4 cycles, or while the port is still sending its previous
ARP frame. A zero in ``RETRY_US``, ``REFRESH_MS`` or ``ARP_ATTEMPTS.COUNT``
acts as one. The failure of a standby address is reported like that of a
server address, with the destination's index.

A destination is resolved while the MAC of its server address is known, and
only a resolved destination is scheduled. The standby address has no part in
this. The packet builders take the MACs of the server and of the standby from
the ARP unit, each with its IP address. A MAC is sent whenever it becomes known
or changes, and after every commit of the row while its address is known,
static or learned, so the builders hold the standby's MAC before a failover
switches to it. The update follows the commit, or the hand-over of the reply,
within 4 x ``NUM_DESTS`` + 16 cycles, unless a later commit of the row or reply
for the address replaces it. A destination becomes resolved only after its newly
known server MAC has reached the builders. When a MAC in use changes, frames
already in the builder can leave with the old MAC.

A row commit applies as follows:

- A commit that keeps the server IP address and the port keeps the MAC
  learned for it, and likewise for the standby.
- A commit with another server IP address or another port makes the
  destination unresolved until the new address is known. The exception is a
  new server address equal to the standby address of the previous row, on the
  same port, while the standby MAC is known. This is the commit of a failover,
  and the destination stays resolved with the standby MAC, which is sent to
  the builders at once.
- A commit with ``ENABLE`` clear stops all requests of the destination and
  keeps what it learned. The next commit with ``ENABLE`` set sends a request
  at once.

A disabled port sends no ARP frame and ignores every ARP frame it receives.
Resolutions on it wait and start again with a request when it is enabled.

An ARP request received on an enabled port for ``PORT.IP``, with a unicast
nonzero sender MAC, is answered on the port. At most ``RATE_LIMIT.ARP``
requests are answered per port in each rate window. A request over that
limit, or one that arrives while the port's previous answer has not yet
started, is dropped and counted in ``ARP_LIMITED``. A received ARP frame is
used only if it holds at least 42 bytes, hardware type 1, protocol type
0x0800, address lengths 6 and 4 and opcode 1 or 2. Its Ethernet destination
is not checked.

Every ARP frame is sent as 60 bytes on ``m_mac_tx``, so the MAC does not need
to pad. The port sends it at the next frame boundary, ahead of any waiting data
frame.

.. list-table:: ARP frames sent
   :header-rows: 1
   :widths: 30 35 35

   * - field
     - request
     - answer
   * - Ethernet destination
     - ff:ff:ff:ff:ff:ff
     - sender MAC of the request
   * - Ethernet source
     - ``PORT.MAC``
     - ``PORT.MAC``
   * - EtherType, hardware type, protocol type, lengths
     - 0x0806, 1, 0x0800, 6, 4
     - 0x0806, 1, 0x0800, 6, 4
   * - opcode
     - 1
     - 2
   * - sender MAC, sender IP
     - ``PORT.MAC``, ``PORT.IP``
     - ``PORT.MAC``, ``PORT.IP``
   * - target MAC, target IP
     - zero, the address resolved
     - sender MAC and sender IP of the request
   * - bytes 42 to 59
     - zero
     - zero

DRAM
----

Slot layout
~~~~~~~~~~~

Slot ``n`` starts at byte address ``DRAM_BASE + (n << SLOT_SIZE.LOG2)``. Its
first 32 bytes hold the metadata word, and payload byte ``k`` is at slot
address ``32 + k``. The metadata word is written as one 256-bit beat, so bit
``b`` of the word is bit ``b mod 8`` of byte ``b / 8`` of the slot. The
payload never exceeds the slot size less 32 bytes. The address range from
``DRAM_BASE`` to the end of the last slot must lie within the 40-bit address
space, which software checks.

.. list-table:: Metadata word (``BRU_META_*``, bit positions LSB first)
   :header-rows: 1
   :widths: 15 10 20 55

   * - bits
     - width
     - field
     - value
   * - 31:0
     - 32
     - ``SEQ``
     - sequence number
   * - 39:32
     - 8
     - ``EPOCH``
     - epoch at the cut
   * - 44:40
     - 5
     - ``DEST``
     - destination (bits 47:45 zero)
   * - 53:48
     - 6
     - ``STREAM``
     - ``{link, tdest}`` (bits 55:54 zero)
   * - 63:56
     - 8
     - ``FLAGS``
     - header flags, RETX clear
   * - 77:64
     - 14
     - ``LENGTH``
     - payload bytes (bits 79:78 zero)
   * - 95:80
     - 16
     - ``CSUM``
     - payload sum
   * - 127:96
     - 32
     - ``EVENT``
     - event number
   * - 159:128
     - 32
     - ``OFFSET``
     - fragment offset in the event
   * - 173:160
     - 14
     - ``SLOT``
     - slot number (bits 175:174 zero)
   * - 189:176
     - 14
     - ``POS``
     - frame-state position (bits 191:190 zero)
   * - 195:192
     - 4
     - ``RETRIES``
     - zero in DRAM (bits 199:196 zero)
   * - 255:200
     - 56
     -
     - zero

Writes
~~~~~~

Each new frame is written metadata word first, as
``ceil((32 + length) / 32)`` beats of 32 bytes with every strobe set and the
unused bytes of the last beat zero. The frame is split into INCR bursts at
4 KB boundaries, so a burst never crosses one. Every write uses AWID 0, so
writes complete in order. A frame stays in the block's write buffer until its
write response is OKAY.

Reads
~~~~~

A retransmission reads the frame's ``ceil((32 + length) / 32)`` beats back,
split at 4 KB boundaries like the write. Each burst has its own ARID, and at
most 16 bursts are outstanding, one per ID. An ID is reused only after the
RLAST of its burst. Read data may return out of order between IDs, and
``m_axi_rready`` is high outside reset. The block never reads a slot while a
write of it that began before the retransmission was decided has not yet
completed with OKAY. A read waits for that write instead, and reads of other
slots do not wait behind it. A write that is given up (see DRAM errors) ends
the wait as well, and the block never reads a slot whose latest write was
given up. A write burst address that ``m_axi_awready`` holds back delays
reads only as ``MEM_WEIGHT`` allows.

The returned metadata word must match the request in ``SEQ``, ``DEST`` and
``SLOT``. A frame that does not match is never sent and is handled as a read
error.

DRAM errors
~~~~~~~~~~~

Any response other than OKAY is an error, EXOKAY included, because the
block issues no exclusive access. An error response on any burst fails the
attempt, and the whole frame is written again from the write buffer, up to 3
times; every burst written again is counted in ``DRAM_WRITE_RETRY``. When the
last attempt fails, the frame has no copy. It is counted in
``DRAM_WRITE_FAIL`` and sets ``ERR_STATUS.WRITE_FAIL``, and its frame-state
entry is marked as having no copy. Its first transmission goes out as usual,
because it was sent from the port queue.

A read with an error response on any beat, or with a metadata mismatch, is
counted in ``DRAM_READ_ERROR``, and the whole frame is read again, up to 3
times. Every failed attempt is counted, so a read that is given up counts 4. When the last
attempt fails, the frame has no copy. It sets ``ERR_STATUS.READ_FAIL`` and
the entry is marked as having no copy.

A retransmission of a frame whose write was given up is never read from
DRAM, whether it was decided before or after the give-up. It ends at once as
a read given up, with no AR and no ``DRAM_READ_ERROR`` count: it sets
``ERR_STATUS.READ_FAIL`` and the entry is marked as having no copy.

A destination halts (state HALTED with ``STATUS.NOCOPY`` set) when it needs a
frame that has no copy. It needs it when the frame's timer expires, when a
read for it fails for the last time, or when a replay mark reaches it. A frame
that is acknowledged is never needed again.

A write or read that is given up keeps its slot, charged to the destination,
until the window tracker has taken its no-copy mark. The mark then acts only
on the frame whose write or read failed, and only while that frame is in
flight or already without a copy and its session goes on. A mark of a read
halts the destination, and a mark of a write halts it when the frame has
expired or is due. A mark whose frame has been acknowledged or released, or
whose destination's session has ended, changes nothing. Because the slot is held until then, no later frame can take the
same slot at the same position before the mark, in the same session, in a
later session or of another destination.

A response the block did not ask for is dropped. This is a B response while
no write burst is outstanding or with a BID other than 0, or an R beat for an
ID that has no outstanding burst. It is counted in ``DRAM_UNEXPECTED`` and
sets ``ERR_STATUS.UNEXPECTED``. A burst whose RLAST comes early or late is a
read error, and beats after its RLAST are unexpected.

Protocol
--------

Sequence numbers and windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence numbers are 32 bits and all arithmetic on them is modulo 2^32.
Sequence number ``a`` precedes ``b`` when ``(b - a) mod 2^32`` lies in
``1 .. 2^31 - 1``. A value ``x`` lies in ``[base, next]`` when
``(x - base) mod 2^32 <= (next - base) mod 2^32``, and in ``[base, next)``
when the comparison is strict.

Each destination keeps ``base`` (the oldest unacknowledged sequence number),
``next`` (the sequence number of its next frame), its epoch and a window
region. The region is a block of ``2^REGION.LOG2`` frame-state entries at
``REGION.BASE``, and the frame with sequence number ``s`` uses entry
``REGION.BASE + (s mod 2^REGION.LOG2)``. A destination has room for a new
frame while ``next - base < WINDOW.LIMIT``. The limit never exceeds the region
size, and the region never exceeds 4,096 entries, so a window never exceeds
half the sequence space.

A frame-state entry is free, in flight, acknowledged or without a copy. A new
frame's entry becomes in flight when the frame is recorded. Entries behind
``base`` are free.

A destination keeps its goodput only while its window covers its rate times
the longest time a hole can hold ``base``. A resend that is lost again holds
it for three RTOs with backoff plus the RTT plus two resend latencies, so the
window must cover ``rate x (3 RTO + RTT + 4 µs)``, with 2 µs per resend. A
window of 4,096 frames of 1,400 bytes (1,498 wire bytes) lasts 1,963 µs at
25 Gb/s, so with ``RTO`` equal to the RTT the goodput target holds for one
destination at the full rate up to an RTT of 489 µs. Beyond that round trip
sending stops whenever a resend is lost again.

Sessions and epochs
~~~~~~~~~~~~~~~~~~~

Each destination has an 8-bit epoch that is 0 after reset and wraps. A
commit that sets ``ENABLE`` on a DISABLED destination starts a session: the
epoch is loaded from the row, ``base`` and ``next`` are set to ``START_SEQ``, the RTT
estimate and loss rate are cleared, the intake bucket is filled and the state
becomes ACTIVE. A failover increments the epoch again. Frames carry the epoch
they are sent under, and acks, expiries and dead reports carry the epoch they
belong to.

The epoch of a new session is ``DEST.CTRL.EPOCH``. Control refuses the commit
that enables a DISABLED destination when ``EPOCH`` equals the destination's
current epoch (``EPOCH_REUSED``), so a frame, ack, expiry or dead report of
the last epoch of the last session can never pass for one of the new session
within one block lifetime. The check does not cover the earlier epochs of the
last session, those it had before a failover or restart, nor the epochs of
sessions before it. A new session may take such an epoch, and an ack of it
still in the network then passes for one of the new session. Software must
therefore give a new session an epoch that no frame or ack in the network can
still carry. A block reset sets every current epoch to 0, and the
block keeps no record of the epochs used before it. After a reset, software
must give each destination an epoch that differs from the one its last session
used before the reset, because the server may still hold that session. The
reset value of ``EPOCH`` is 1, which differs from the current epoch after
reset.

A commit that clears ``ENABLE`` ends the session. The destination gets no
more cuts or pops, its acks are ignored, and its state becomes DRAINING. The
window tracker releases every entry in ``[base, next)``, four entries per
cycle, and ``base`` becomes ``next``. The destination then stays DRAINING
until it holds no DRAM slot, and only then becomes DISABLED. A slot is held
until its DRAM write has ended, its first copy and every retransmission read
of it have been sent or discarded, and it has been released. A write or read
that is given up holds the slot until the window tracker has taken its
no-copy mark (see DRAM errors), so a mark of the ended session finds the
session ended and changes nothing. Events bound to a
disabled destination wait in staging until it is enabled again, and their
streams keep their charges in the staging rule meanwhile.

Frames of the ended session that have not entered header insertion when the
commit takes effect are never sent. The builder discards them, first copies
and retransmissions alike (see Retransmission), and drops their references.
The drain therefore lasts as long as the port takes to pass over the queued
frames of the session and the DRAM takes to end their writes and reads, and
while the port's ``tready`` is held low the destination stays DRAINING. A
commit that sets ``ENABLE`` while the destination is DRAINING is refused with
``DEST_BUSY``, and software commits the row again once ``STATUS.STATE`` reads
DISABLED. A new session therefore starts only when no frame, record or slot
reference of the previous session is left in the block, and every frame
leaves under the epoch and server address of the session in which it was
cut, however many sessions of its destination follow.

A frame cut before the end whose record reaches the window tracker after the
end is not entered in the window. Its slot is released at once and freed when
its write has ended and its first copy has been discarded. A replay that the
tracker takes after the end, of a failover or of a restart, steps the epoch
and marks nothing, and a replay mark under way when the session ends stops.
The destination reads DRAINING from the end until its last slot is free,
whatever a replay does meanwhile.

.. list-table:: Destination states (``DEST.STATUS.STATE``)
   :header-rows: 1
   :widths: 20 10 70

   * - state
     - code
     - meaning
   * - DISABLED
     - 0
     - no session
   * - ACTIVE
     - 1
     - session with the SERVER address
   * - DEAD
     - 2
     - server declared dead, failover in progress
   * - STANDBY
     - 3
     - session with the former STANDBY address after a failover
   * - HALTED
     - 4
     - no standby left, or a needed frame has no copy
   * - DRAINING
     - 5
     - session ended, entries and slots being released

Acknowledgments
~~~~~~~~~~~~~~~

An ack for destination ``d`` is accepted when all of the following hold at
the time it enters the frame-state pipeline:

- ``d`` is neither DISABLED nor DRAINING;
- the ack's epoch equals the current epoch of ``d``;
- ``cum`` lies in ``[base, next]``, where a ``cum`` behind ``base`` (by less
  than half the sequence space) counts as ``base``;
- ``trigger`` lies in ``[base, next)``.

Any other ack is counted in the destination's ``ACKS_IGNORED`` and has no
other effect. An accepted ack is counted in ``ACKS`` of the destination and
acts as follows:

- every entry in ``[base, cum)`` is acknowledged and then freed, and ``base``
  becomes ``cum``;
- for each set bitmap bit ``i`` whose frame ``trigger - i`` lies in
  ``[cum, next)``, the entry becomes acknowledged, and bits for frames before
  ``cum`` or before the old ``base`` are ignored;
- ``base`` then moves on past every entry at ``base`` that is acknowledged, so
  it is always the oldest unacknowledged sequence number;
- each entry that becomes acknowledged clears its due bit, so a frame
  acknowledged while waiting for retransmission is not resent;
- an entry releases its slot when ``base`` passes it, so a selectively
  acknowledged frame keeps its DRAM copy until the cumulative point covers it;
- ``TIME_US - echo`` is an RTT sample.

Selective acknowledgments are final for retransmission: an acknowledged
entry stays acknowledged until ``base`` passes it, even if a later ack leaves
its bit clear. They are not final for the copy, because a failover must be
able to replay the frame to the standby server. The tracker retires four entries per cycle, so a large cumulative step
takes several cycles. Acks of one port are applied in FIFO order, and the
order between ports is free.

Timers, backoff and retry limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``TIME_US`` counts microseconds. It advances by one every
``TICK_PRESCALE + 1`` cycles, counted from the first cycle after reset.

Every frame has one timer, held by its slot. The builder arms it when the
frame leaves header insertion, first transmissions and retransmissions alike,
with deadline ``now + min(RTO << min(retries, BACKOFF_CAP), RTO.MAX)``. Here
``now`` is ``TIME_US`` when the wheel accepts the arm, which is at header
insertion unless the arm has to wait, and ``retries`` is the retry count the
frame is sent with. A timer fires at the tick where ``TIME_US`` reaches its
deadline. The wheel delivers at most one expiry per cycle, in no fixed order
within a tick, so expiries can be late when more timers fall due together
than the cycles of a tick allow, or while the expiry output is held off. An
expiry delivered after ``TIME_US`` has passed its deadline + 1 is counted in
``LATE_EXPIRIES``. Arming a slot that is already armed replaces its deadline.
The allocator cancels the timer when it frees the slot, and a slot returns to
the free list only after its cancel has been accepted. The wheel applies arms
and cancels of one slot in the order it accepts them. A cancel accepted in
the same cycle as an arm of its slot comes after the arm, and two arms of one
slot accepted in the same cycle take effect in either order. An arm or cancel
accepted at least 24 cycles before the tick of the old deadline removes the
old timer, and one accepted later may let it fire once. A cancel also
removes the slot's expiry while it is still inside the wheel. The wheel
accepts no arm or cancel for 16,384 cycles after reset. A frame's first copy
in the new-frame queue holds a reference on its slot until the builder has
sent it and the wheel has accepted its arm, or has discarded it, as a
retransmission does.

An expiry carries slot, destination, position and epoch. It matches when the
entry at that position holds the same slot, is in flight or without a copy,
and the epoch equals the destination's current epoch. The tracker drops an
expiry that does not match and counts it in ``EXPIRE_DROPPED``. A matching
expiry is counted in the destination's ``EXPIRIES``. For an entry without a
copy it halts the destination. For an in-flight entry whose retry count
equals ``RETRY_LIMIT`` the tracker reports the server dead, and otherwise it
increments the retry count and sets the entry's due bit. A frame is
therefore sent at most ``RETRY_LIMIT + 1`` times to one server.

RTT estimator
~~~~~~~~~~~~~

The RTT sample is ``TIME_US - echo`` modulo 2^32, saturated to 16 bits, so
an echo from the future gives 65,535. Each destination keeps SRTT in 1/8 µs
(``SRTT8``) and RTTVAR in 1/4 µs (``RTTVAR4``), as unsigned integers. The
first sample ``s`` of a session sets ``SRTT8 = 8 s`` and ``RTTVAR4 = 2 s``, so
RTTVAR is half the sample. Every later sample updates both from the old
``SRTT8``:

- ``RTTVAR4 += |s - (SRTT8 >> 3)| - (RTTVAR4 >> 2)``
- ``SRTT8 += s - (SRTT8 >> 3)``

The timeout is

``RTO = ceil(SRTT8 / 8) + max(G, RTTVAR4 + READ_AHEAD_US)``, clamped to
``[RTO.MIN, RTO.MAX]``, with ``G = READ_AHEAD_US + 2 = 4 µs``.

``RTTVAR4`` read in microseconds is 4 RTTVAR. With a steady RTT, G keeps the
timer's firing after the ack: one tick covers the phase of the arm inside its
tick, one the floor of the sample, and ``READ_AHEAD_US`` (2) a margin by which
a timer may fire ahead of its deadline and still come after the ack. The
margin is added to the variance term too, because 4 RTTVAR covers only the spread of the samples. Until
the first sample of a session, ``RTO`` is ``RTO.MAX``. A session start clears
the estimate and drops any sample of that destination that arrived in the
same cycle or the two before. The
header's time field
is fresh in every transmission, so a sample taken from a retransmitted frame
is exact.

Retransmission
~~~~~~~~~~~~~~

Each port has a retransmit pump. Whenever the port's retransmit queue and the
read reorder buffer have room for a maximum frame, the pump takes one due
frame from the port's ACTIVE and STANDBY destinations in round-robin order.
From a destination it takes the first due frame at or after ``base`` in
sequence order. The pop clears the due bit, takes a read reference on the
slot and issues the DRAM read at once, without waiting for a scheduler grant.
Pops are held while ``CTRL.ENABLE`` is low, while the destination's port
change is pending, while the scheduler's pop gate of the destination is low,
and in the DEAD, HALTED, DRAINING and DISABLED states.

The builder sends retransmissions ahead of new frames while the port's
retransmit share has credit. When a data frame, new or retransmitted, has
left and its timer arm has been accepted, the builder drops its read
reference. A retransmission whose epoch differs from the destination's
current epoch at header insertion is discarded, and its read reference is
dropped. The replay mark has already marked such a frame again. A
retransmission whose sequence number precedes the destination's ``base`` at
header insertion, because an ack arrived while its read was in flight, is
discarded the same way. Its words are drained while the port goes on sending
other frames.

A data frame, new or retransmitted, whose destination is DRAINING or
DISABLED when the builder chooses it as the next frame of the port (its
issue) or when it enters header insertion is discarded. Its slot or read
reference is dropped and no timer is armed for it. A frame that entered
header insertion before the commit that ends its session takes effect is
sent under that session's epoch. A destination stays DRAINING while it holds
a slot (see Sessions and epochs), so no session of the destination starts
while one of its frames waits, and the epoch, server address and ``base``
field of every frame that leaves belong to the session in which the frame
was cut, whatever the number of sessions that follow. A new frame is sent
under the epoch current at its issue. A failover or a restart changes the
epoch within the session and leaves the state out of DRAINING and DISABLED,
so a first copy queued across it is sent, to the standby or the restarted
server.

A slot is freed when it is released by an acknowledgment and no DRAM write or
read reference holds it. The read references are the retransmission pops and
the first copy of each new frame, taken when the frame is recorded. A write or
read that the memory interface gives up keeps its reference until the window
tracker has taken its no-copy mark (see DRAM errors).

Loss monitor
~~~~~~~~~~~~

Each destination keeps a loss rate ``L``, a 16-bit fraction of 2^16. Every
transmission (first or retransmission) is a sample of 0 and every counted
expiry a sample of 1, and each sample updates
``L += ((sample << 16) - L) >> 6``. With loss ``p`` the rate settles near
``p``.

When ``L >> 8`` reaches ``LOSS_BACKOFF``, the destination's effective intake
rate is halved, at most once per SRTT (or per ``RTO.MIN`` before the first
sample) and never below ``INTAKE.RATE >> 6``. Every SRTT without a backoff
adds ``INTAKE.RATE >> 4`` back, up to ``INTAKE.RATE``. Scattered single
losses never reach the default threshold, so 1% random loss keeps full rate.
When ``L >> 8`` reaches ``LOSS_DEAD``, the monitor reports the server dead. A
threshold of zero disables its check.

Samples are never lost. Samples of one destination that arrive together (up
to four transmissions and an expiry in a cycle) wait in per-destination
counts and are applied one per cycle, a waiting expiry ahead of a waiting
transmission. The shift is arithmetic, so a sample of 0 takes
``ceil(L / 64)`` off.

Backoff and recovery steps are taken at microsecond ticks. The period is SRTT
in whole microseconds (``SRTT8 >> 3``), or ``RTO.MIN`` before the first
sample, and at least 1. A
step is due at the tick on which at least one period has passed since the
destination's last step, its session start or its failover. At a due tick the
rate is halved if ``L >> 8`` is at or above ``LOSS_BACKOFF``, and otherwise it
is raised if it is below ``INTAKE.RATE``. Each halving, also one that finds
the rate at its floor, counts in ``BACKOFFS`` of ``STAT_GLOBAL`` and of the
destination and sets ``INT_STATUS.BACKOFF``. A step reaches the effective rate
within 36 cycles of its tick, or within 68 when a row write of the destination
or a replay take of any destination meets it. A row write with a new
``INTAKE.RATE`` takes effect at once unless the effective rate is backed off
below it. The loss rate and the effective rate are not readable.

Failover
~~~~~~~~

A dead report comes from the retry limit or from the loss monitor, with the
destination and the epoch. A report for a destination that is not ACTIVE or
STANDBY, or of an old epoch, is dropped, so one dead server fails over once.
A second report of the same epoch is dropped too, also when it comes before
the destination has left ACTIVE or STANDBY (two frames at the retry limit in
adjacent cycles). Reports of different destinations are all accepted, also
in one cycle. An accepted report sets ``INT_STATUS.FAILOVER`` and counts in
``STAT_GLOBAL.DEAD_REPORTS``. Then:

#. Without a standby (``STANDBY_VALID`` clear), the destination becomes
   HALTED and sets ``INT_STATUS.HALTED``. It keeps its frames and its timers
   run, but it gets no cuts or pops. The halt counts in
   ``STAT_GLOBAL.HALTS``.
#. With a standby, the destination becomes DEAD. It gets no cuts or pops from
   now on. The standby is used up by the report, so a later report halts the
   destination unless software commits a new standby first.
#. When the window tracker takes the replay, the epoch is incremented, the
   RTT estimate and loss rate are cleared, the effective intake rate returns
   to ``INTAKE.RATE`` and the intake bucket is filled. The failover counts in
   ``FAILOVERS`` of ``STAT_GLOBAL`` and of the destination. A few cycles
   later the STANDBY address becomes the server address (the UDP port stays
   the same) and ``STANDBY_VALID`` is cleared, in the active row, which is
   written to the units like a commit, and in the shadow row, so the row
   reads back the address in use. A commit of the destination that is
   applied in those cycles carries the swapped address itself. A failover
   whose replay is taken after ``ENABLE`` has been cleared still counts in
   ``FAILOVERS``, but no swap is made, so the row keeps the SERVER address
   that software wrote. Every frame carries either the old epoch
   and the old server's address or the new epoch and the standby's. A frame
   of the old epoch can still leave after the epoch has changed, to the old
   server (a first copy queued before the change, or a retransmission popped
   before it).
#. The replay mark walks ``[base, next)``, as latched when the mark starts,
   four entries per cycle. Each entry in flight or selectively acknowledged
   becomes in flight with its due bit set and its retry count cleared,
   because the standby has received none of them.
#. When the mark is done, the destination becomes STANDBY, and the pump
   resends the whole unacknowledged window in sequence order from ``base``.
   If the mark found an entry without a copy, the destination becomes HALTED
   with ``STATUS.NOCOPY`` instead.

A HALTED destination restarts when software commits its row with ``ENABLE``
set. The row's SERVER address becomes the server address, and steps 3 to 5
run as for a failover, with three differences: the restart counts in neither
``FAILOVERS`` nor ``DEAD_REPORTS``, ``STANDBY_VALID`` and the standby address
stay as committed, and the destination becomes ACTIVE when the mark is done.
Until the epoch has changed, frames of the destination still leave with the old
epoch and the old server's address. A restart waiting in the loss monitor
replaces a failover of the same destination that is still waiting. A failover
already handed to the tracker is taken first (it counts in ``FAILOVERS``, the
destination stays HALTED and no swap is made), and the restart follows it under
the next epoch. A halt that still waits in the loss monitor when a restart of
its destination is taken belongs to the old epoch and is dropped, so it sets
no ``INT_STATUS.HALTED``.
Clearing ``ENABLE`` drains a HALTED destination like
any other session, and a replay or halt that still waits in the loss monitor
is dropped.

Scheduling and pacing
~~~~~~~~~~~~~~~~~~~~~

Each port's scheduler grants new frames to the destinations on that port. A
destination is eligible when every one of these holds:

- ``CTRL.ENABLE`` is set, the destination is ACTIVE or STANDBY, and no port
  change is pending;
- its server address is resolved;
- one of its streams has an event ready for a cut;
- it has window room and it holds fewer than ``WINDOW.QUOTA`` slots, with a
  free slot in the pool;
- no cut of it is in flight;
- its intake bucket is not negative.

A destination is backlogged while it meets the first four conditions and its
intake bucket is not negative, or while a cut of it is in flight. Bytes are
wire bytes, a frame's payload plus 98.

Grant rule
~~~~~~~~~~

Each port keeps a history of its last 63 new frames whose cuts succeeded,
each with its destination and wire bytes. A refused cut and a retransmission
make no entry. When the 64th frame after an entry enters, that entry leaves.
The history is empty after reset and is cleared by nothing else. For an
eligible destination ``d`` let

- ``B_d`` be its bytes in the history;
- ``H`` be the bytes of the history plus, for every cut of the port in flight
  (from the cycle after its grant to its cut result), its destination's
  ``f``;
- ``S_d`` be the wire bytes of the port's new frames since ``d``'s last new
  frame on the port (since reset if it has none), modulo 2^32, taken as
  2^27 - 1 from 2^27 up;
- ``f_d`` be the wire bytes of its last new frame on the port, or before its
  first one the port's last new frame, or 9,038 if the port has none since
  reset;
- ``w_d`` be its ``WEIGHT.WEIGHT`` and ``W`` the sum of ``WEIGHT.WEIGHT`` over
  the backlogged destinations of the port.

Its excess is ``E_d = P_d - Q_d``, where ``P_d = ((B_d + f_d) x W) >> 2`` and
``Q_d = min(((max(H, S_d) + f_d) x w_d) >> 2, 2^31 - 1)``. The grant goes to
the eligible destination with the smallest excess, and a tie goes to the
lowest destination number. The history, the weights, the backlogged set and
the eligible set that a grant uses are at most 24 cycles old, and a grant
never uses a history or ``H`` older than the last cut result or grant. When
none of them has changed in the 24 cycles before a grant, the grant follows
the rule exactly.

The rule holds each destination within one maximum frame of its weighted
share in this case, which is the fairness target: over any 64 consecutive new
frames of a port, each destination's bytes stay within one maximum frame of
``w_d / W`` times the bytes of the 64 frames, when

- the frames are those of 8,192-byte events cut at a payload of 1,400 bytes
  (1,498 and 1,290 wire bytes), or others of at least that length;
- the same destinations are backlogged, with unchanged weights, from the 63rd
  frame before the 64 (or from reset, if that is later) to the last of them;
- each of them is eligible whenever it has no cut in flight, apart from the
  cycles between a cut result and its next ready event, and no cut is
  refused;
- no other destination takes a new frame on the port in that time.

A maximum frame is the largest frame of the traffic in wire bytes. The
``sched`` and ``sched_fairness`` unit tests and the ``fairness`` top-level
test measure this bound. At smaller frames a destination whose cut takes
longer than a frame time cannot take two frames in a row, and the bound does
not hold (``make test-sched`` measures 227 wire bytes against a frame of 162
at 64-byte payloads). For any other traffic the specification gives no byte
bound, and a test checks each grant against the rule above instead. What the
rule does give there:

- a destination that is not ready, whose cut is refused or whose intake
  bucket is negative takes nothing and saves nothing. Its shortfall counts
  only as far as the history and ``S_d`` show it;
- a frame counts in ``B_d`` for exactly 63 further frames of the port,
  whatever its destination does meanwhile;
- an eligible destination is granted at the latest when its excess, which
  falls by ``w_d`` for every byte the port sends while it waits, is the least.
  With the others near their shares that takes about ``W / w_d`` frames of the
  port (``make test-sched`` measures 198 frames at weights 255:1 and 436 at
  255 x7:1, and at most 56 for a destination that becomes ready after the
  history has filled);
- a weight commit or a change of the backlogged set applies to the bytes
  already in the history, so shares move at once, and the bound above holds
  again from the 63rd frame after the change.

Pacing and buckets
~~~~~~~~~~~~~~~~~~

The port bucket paces all frames to the port rate (3,125 bytes per µs at
25 Gb/s, 1,250 at 10 Gb/s), counting wire bytes. A retransmission may take
it one frame negative.

Each destination has three buckets of its own, filled every microsecond and
full at session start. The intake bucket, in wire bytes, fills at the
effective intake rate (see the loss monitor) up to ``INTAKE.BURST``. It is
charged with every new frame of the destination and every retransmission pop.
The rate bucket, in wire bytes, fills at ``RETX_RATE`` up to one maximum
frame (9,038 wire bytes) and is charged with every pop.

The part bucket holds the destination's part of the port's retransmit share,
divided among the port's enabled destinations by weight. Let ``R`` be the
port rate in bytes per µs and ``V`` the sum of ``WEIGHT.WEIGHT`` over the
destinations with ``CTRL.ENABLE`` set and ``CTRL.PORT`` equal to the port,
whatever their state. The level is kept in units of ``1/V`` byte:

.. list-table::
   :header-rows: 1

   * - quantity
     - in units of 1/V byte
     - in bytes
   * - fill per µs
     - ``(RETX_SHARE x R x w_d) >> 8``
     - ``RETX_SHARE x R x w_d / (256 V)``
   * - depth ``D_d``, the level at session start
     - ``9,038 x w_d``
     - ``9,038 x w_d / V``
   * - charge of a pop
     - ``(length + 98) x V``
     - ``length + 98``

A pop is charged to the part unless the part was at or below ``-D_d`` and the
spare was full when it was popped, and a replay pop is never charged to it.
When ``V`` changes, every part of the port keeps its level in these units, so
in bytes it scales by the old sum over the new. A commit reaches its own
destination's fill and depth within 4 cycles, and ``V`` within 3. At the
reset values (``RETX_RATE`` 3,125, ``RETX_SHARE`` 26, equal weights) a part is
79.3 bytes per µs for each of four destinations of a 25 Gb/s port.

The port's spare fills every microsecond by ``RETX_SHARE x R / 256`` bytes up
to 9,038 and is charged with every pop of the port's destinations, down to
-36,152. It is empty after reset and full while it is at 9,038.

Pop gating
~~~~~~~~~~

A destination's retransmissions are popped while its own buckets and the
port's spare allow it, whatever its grants, its cuts and the other
destinations' buckets:

- a pop of an expired frame while the intake and rate buckets are above
  -9,038, and the part is above ``-D_d`` or the spare is full;
- a replay pop while the intake and rate buckets are at zero or above.

New frames need the intake bucket at zero or above, so they repay an
overdraft that pops leave. A pop with a retry count of zero is a replay pop,
since a replay mark clears the retry counts it marks and an expiry raises
them. The scheduler learns the kind from the pops and expiries it sees. After
a session refill or a replay pop the gate of a destination applies the replay
rule, and after a pop with a nonzero retry count the expired rule. An expiry
of the destination that counts in ``EXPIRIES`` switches the gate to the
expired rule until the next pop with a nonzero retry count, so a replayed
frame that expires again is gated as an expired frame. The first replay pop
after an expired one is gated as an expired frame too.

The gate closes in the three cycles after a pop and follows the charged
levels from the fourth. A pop that the window tracker has already taken is
still sent and charged (at most four). A test can therefore check the
following, with ``t`` the length of an interval in µs, ``F`` the largest frame
of the traffic in wire bytes, ``r_d`` the part's fill in bytes per µs and
``D_d`` in bytes:

- a destination's pops over ``t`` come to at most
  ``2 x 9,038 + RETX_RATE x (t + 1) + 5F`` wire bytes;
- its pops of expired frames while the spare is not full come to at most
  ``2 D_d + r_d x (t + 1) + 5F``, and a destination that keeps frames due pops
  at least ``min(r_d, RETX_RATE) x t - F``;
- the port's pops come to at most the share, ``RETX_SHARE x R x (t + 1) / 256``
  plus the parts' depths and 9,038 and five frames per destination, apart
  from replay pops;
- its new frames and pops together come to at most
  ``INTAKE.BURST + 9,038 + rate x (t + 1) + 6F``, with the effective intake
  rate;
- a pop never waits for a grant or a cut, and a destination's buckets never
  delay the pops of another destination;
- while its buckets allow, a destination's due frames are popped whether or
  not it has new frames waiting.

The retransmit bucket of a port guarantees the retransmit share. It is empty
after reset, earns ``RETX_SHARE / 256`` of the port rate in wire bytes every
microsecond, and holds at most one frame of the largest payload (9,038 wire
bytes). It has credit while it is above zero, and while it has credit the
builder takes a waiting retransmission ahead of a waiting new frame. A
retransmission taken while the bucket had credit is charged its wire bytes,
which may take the bucket below zero. A retransmission taken without credit,
because no new frame was waiting, is not charged.

A frame on ``m_mac_tx`` is sent without idle cycles once its first beat is
valid, apart from cycles with ``tready`` low, and frames never interleave.

Registers
---------

Access
~~~~~~

The control port is AXI4-Lite with 16-bit byte addresses and 32-bit data.
Address bits 1:0 are ignored. The block raises ``s_axil_awready`` and
``s_axil_wready`` together, in a cycle where both valids are high, no write
response is waiting and the control unit is not writing a deferred port
change or a failover into the rows. Each such row update holds new writes
off for at most 3 cycles, and the failovers of several destinations are
written one after another. The block raises ``s_axil_arready`` in a cycle where
``s_axil_arvalid`` is high and no read response is waiting. Each response
follows its request within 16 cycles, and one read and one write may be in
progress at once.

A write with ``s_axil_wstrb`` other than all ones is ignored and answered
with SLVERR. Every other access is answered with OKAY. Reads of unmapped
addresses and of reserved bits return zero. Writes to unmapped addresses and
to read-only fields are ignored. A read accepted in the same cycle as a write
to the same register returns the value before the write.

The names below are those of the generated constants. ``sw/bru_regs.h``,
``dv/tb/bru_regs_pkg.sv`` and ``rtl/include/bru_regs.vh`` are generated by
``scripts/gen_regs.py`` from ``regs/bru_regs.txt``. Register ``R`` of block
``B`` is ``BRU_B_R`` (address in row 0), its field ``F`` has ``_LSB``,
``_WIDTH``, ``_MASK`` and ``_RESET`` constants, and row ``i`` of a block is at
``BRU_B_R + i x BRU_B_STRIDE``.

.. list-table:: Register map
   :header-rows: 1
   :widths: 18 12 10 12 48

   * - block
     - base
     - rows
     - stride
     - content
   * - ``GLOBAL``
     - 0x0000
     - 1
     - 0x100
     - global settings, interrupts and commit
   * - ``PORT``
     - 0x0100
     - 4
     - 0x40
     - Ethernet port rows (shadowed)
   * - ``STREAM``
     - 0x0400
     - 64
     - 0x10
     - stream rows (shadowed)
   * - ``DEST``
     - 0x0800
     - 32
     - 0x40
     - destination rows (shadowed)
   * - ``STAT_GLOBAL``
     - 0x1000
     - 1
     - 0x80
     - global counters
   * - ``STAT_LINK``
     - 0x1100
     - 4
     - 0x40
     - input link counters
   * - ``STAT_PORT``
     - 0x1200
     - 4
     - 0x40
     - Ethernet port counters
   * - ``STAT_DEST``
     - 0x1400
     - 32
     - 0x40
     - destination counters

Rows past a reduced ``NUM_DESTS`` read zero and ignore writes.

Access codes in the tables are ``RW`` (read and write), ``RO`` (read only,
live value), ``C`` (constant), ``W1C`` (write one to clear) and ``WO``
(write only, reads zero).

Global registers
~~~~~~~~~~~~~~~~

Global registers take effect when written. The registers marked as checked
are validated on the write, and a refused write leaves the register unchanged
(see below).

.. list-table:: Global registers (block base 0x0000)
   :header-rows: 1
   :widths: 8 20 10 8 10 44

   * - offset
     - register
     - bits, field
     - access
     - reset
     - meaning
   * - 0x000
     - ``ID``
     - 31:0 ``VALUE``
     - C
     - 0x42525544
     - "BRUD"
   * - 0x004
     - ``VERSION``
     - 7:0 ``MINOR``
     - C
     - 1
     - register map minor version
   * -
     -
     - 15:8 ``MAJOR``
     - C
     - 1
     - register map major version
   * -
     -
     - 19:16 ``PROTOCOL``
     - C
     - 1
     - transport header version
   * - 0x008
     - ``CTRL``
     - 0 ``ENABLE``
     - RW
     - 0
     - traffic enable, cuts and retransmission pops are allowed
   * - 0x00C
     - ``STATUS``
     - 0 ``FILL_DONE``
     - RO
     - 0
     - the slot free list is filled after reset
   * - 0x010
     - ``PAYLOAD_SIZE`` (checked)
     - 13:0 ``SIZE``
     - RW
     - 1400
     - payload bytes per frame
   * - 0x014
     - ``SLOT_SIZE`` (checked)
     - 3:0 ``LOG2``
     - RW
     - 11
     - log2 of the slot size in bytes, 11 to 14 (2 to 16 KB)
   * - 0x018
     - ``DRAM_BASE_LO`` (checked)
     - 31:14 ``ADDR``
     - RW
     - 0
     - bits 31:14 of the address of slot 0 (bits 13:0 read zero)
   * - 0x01C
     - ``DRAM_BASE_HI`` (checked)
     - 7:0 ``ADDR``
     - RW
     - 0
     - bits 39:32 of the address of slot 0
   * - 0x020
     - ``TICK_PRESCALE``
     - 15:0 ``CYCLES``
     - RW
     - ``CLK_MHZ - 1`` (532)
     - clock cycles per microsecond less one, used from the next tick; at
       least ``NUM_DESTS`` + 1 (33 at the default); smaller values are not
       supported
   * - 0x024
     - ``TIME_US``
     - 31:0 ``TIME``
     - RO
     - 0
     - microsecond time
   * - 0x028
     - ``LOCAL_UDP_PORT``
     - 15:0 ``PORT``
     - RW
     - 50000
     - UDP port of the block on every Ethernet port
   * - 0x02C
     - ``SKID``
     - 16:0 ``BYTES``
     - RW
     - 512
     - XOFF skid allowance
   * - 0x030
     - ``XOFF_HYSTERESIS``
     - 16:0 ``BYTES``
     - RW
     - 1024
     - XOFF hysteresis
   * - 0x034
     - ``MEM_WEIGHT`` (checked)
     - 15:0 ``WRITE``
     - RW
     - 4096
     - DRAM write quantum in bytes
   * -
     -
     - 31:16 ``READ``
     - RW
     - 4096
     - DRAM read quantum in bytes
   * - 0x038
     - ``RATE_LIMIT``
     - 15:0 ``JUNK``
     - RW
     - 1024
     - junk frames counted per port and rate window
   * -
     -
     - 31:16 ``ARP``
     - RW
     - 16
     - ARP requests answered per port and rate window
   * - 0x03C
     - ``ARP_TIMING``
     - 15:0 ``RETRY_US``
     - RW
     - 1000
     - microseconds between the ARP requests of one resolution
   * -
     -
     - 31:16 ``REFRESH_MS``
     - RW
     - 1000
     - milliseconds between refreshes of a resolved address
   * - 0x040
     - ``INT_STATUS``
     - 7:0
     - W1C
     - 0
     - interrupt status, see Interrupts
   * - 0x044
     - ``INT_MASK``
     - 7:0
     - RW
     - 0
     - interrupt enable, one bit per status bit
   * - 0x048
     - ``ERR_STATUS``
     - 7:0
     - W1C
     - 0
     - sticky error status, see Interrupts
   * - 0x050
     - ``COMMIT``
     - 5:0 ``INDEX``
     - WO
     - 0
     - row index
   * -
     -
     - 9:8 ``KIND``
     - WO
     - 0
     - 0 none, 1 port, 2 stream, 3 destination
   * - 0x054
     - ``COMMIT_STATUS``
     - 0 ``REFUSED``
     - RO
     - 0
     - the last checked write or commit was refused
   * -
     -
     - 1 ``DEFERRED``
     - RO
     - 0
     - the last checked write or commit was a destination commit whose port
       change still waits
   * -
     -
     - 11:8 ``REASON``
     - RO
     - 0
     - refusal reason code
   * -
     -
     - 17:16 ``KIND``
     - RO
     - 0
     - kind of the last checked write or commit (0 for a global register)
   * -
     -
     - 29:24 ``INDEX``
     - RO
     - 0
     - row index, or the word offset of a checked global register
   * - 0x058
     - ``ARP_ATTEMPTS``
     - 3:0 ``COUNT``
     - RW
     - 3
     - ARP requests sent for one resolution before it fails

``MEM_WEIGHT`` sets a deficit round robin between AW and AR issue. When both
directions have bursts waiting, each turn adds a direction's quantum to its
deficit, and the direction issues bursts while its deficit covers their
bytes. A direction with nothing waiting keeps a deficit of zero. The default
quanta let a read wait behind at most one write burst. A write burst address
stays on AW until ``m_axi_awready``. Once it has waited 256 cycles, reads get
one turn beside it: the read quantum is added if the read deficit does not
cover the next burst, and ARs are issued while the deficit covers them, each
charged to it. When the deficit no longer covers the next burst, ARVALID stays
low until the write address has waited another 256 cycles alone. A change of
``MEM_WEIGHT`` sets the write deficit to zero and the read deficit to the new
read quantum. The ARs issued beside a waiting write address in one turn that
starts after the last change therefore come to less than ``MEM_WEIGHT.READ``
plus 4 KB.

Port rows
~~~~~~~~~

Port, stream and destination rows are shadowed. A write changes the shadow
row only, and reads return the shadow. A commit applies a whole row, see
below. ``MAC`` registers hold the address as a 48-bit number whose first byte
on the wire is bits 47:40, so 02:11:22:33:44:55 is ``MAC_HI`` 0x0211 and
``MAC_LO`` 0x22334455. An IPv4 address has its first byte on the wire in bits
31:24.

.. list-table:: Port row (base 0x0100 + port x 0x40)
   :header-rows: 1
   :widths: 8 16 18 8 8 42

   * - offset
     - register
     - bits, field
     - access
     - reset
     - meaning
   * - 0x00
     - ``CTRL``
     - 0 ``ENABLE``
     - RW
     - 0
     - the port sends and receives
   * -
     -
     - 1 ``RATE_25G``
     - RW
     - 1
     - 1 for 25 Gb/s, 0 for 10 Gb/s
   * -
     -
     - 15:8 ``RETX_SHARE``
     - RW
     - 26
     - guaranteed retransmit share in 1/256 of the port rate
   * - 0x04
     - ``MAC_LO``
     - 31:0 ``MAC``
     - RW
     - 0
     - own MAC address, bits 31:0
   * - 0x08
     - ``MAC_HI``
     - 15:0 ``MAC``
     - RW
     - 0
     - own MAC address, bits 47:32
   * - 0x0C
     - ``IP``
     - 31:0 ``ADDR``
     - RW
     - 0
     - own IPv4 address

A disabled port is given no new frames, because a destination can be enabled
only on an enabled port, and it drops every received frame. Frames already
queued for the port when it is disabled are still sent, or discarded when
their destination's session has ended.

Stream rows
~~~~~~~~~~~

.. list-table:: Stream row (base 0x0400 + stream x 0x10)
   :header-rows: 1
   :widths: 8 14 18 8 8 44

   * - offset
     - register
     - bits, field
     - access
     - reset
     - meaning
   * - 0x0
     - ``CTRL``
     - 0 ``ENABLE``
     - RW
     - 0
     - the stream accepts events
   * -
     -
     - 12:8 ``DEST``
     - RW
     - 0
     - destination of the stream's next events
   * - 0x4
     - ``QUOTA``
     - 16:0 ``BYTES``
     - RW
     - 3584
     - staging bytes the stream may hold

The reset quota lets all 16 streams of a link be enabled at once within the
staging rule.

Destination rows
~~~~~~~~~~~~~~~~

.. list-table:: Destination row (base 0x0800 + destination x 0x40)
   :header-rows: 1
   :widths: 8 16 20 8 8 40

   * - offset
     - register
     - bits, field
     - access
     - reset
     - meaning
   * - 0x00
     - ``CTRL``
     - 0 ``ENABLE``
     - RW
     - 0
     - destination is scheduled, a rising enable starts a session
   * -
     -
     - 1 ``STANDBY_VALID``
     - RW
     - 0
     - the standby address is usable
   * -
     -
     - 5:4 ``PORT``
     - RW
     - 0
     - Ethernet port
   * -
     -
     - 11:8 ``RETRY_LIMIT``
     - RW
     - 8
     - retries before the server is dead
   * -
     -
     - 14:12 ``BACKOFF_CAP``
     - RW
     - 4
     - largest backoff shift
   * -
     -
     - 23:16 ``EPOCH``
     - RW
     - 1
     - epoch of the next session, see Sessions and epochs
   * - 0x04
     - ``SERVER_IP``
     - 31:0 ``ADDR``
     - RW
     - 0
     - server IPv4 address
   * - 0x08
     - ``SERVER_MAC_LO``
     - 31:0 ``MAC``
     - RW
     - 0
     - server MAC address bits 31:0, a zero MAC is resolved by ARP
   * - 0x0C
     - ``SERVER_MAC_HI``
     - 15:0 ``MAC``
     - RW
     - 0
     - server MAC address bits 47:32
   * -
     -
     - 31:16 ``UDP_PORT``
     - RW
     - 0
     - server UDP port, used for the standby too
   * - 0x10
     - ``STANDBY_IP``
     - 31:0 ``ADDR``
     - RW
     - 0
     - standby IPv4 address
   * - 0x14
     - ``STANDBY_MAC_LO``
     - 31:0 ``MAC``
     - RW
     - 0
     - standby MAC address bits 31:0
   * - 0x18
     - ``STANDBY_MAC_HI``
     - 15:0 ``MAC``
     - RW
     - 0
     - standby MAC address bits 47:32
   * -
     -
     - 31:16 ``RETX_RATE``
     - RW
     - 3125
     - cap on the retransmission pops in wire bytes per µs, not zero
   * - 0x1C
     - ``REGION`` (checked)
     - 13:0 ``BASE``
     - RW
     - 0
     - first frame-state entry
   * -
     -
     - 19:16 ``LOG2``
     - RW
     - 9
     - log2 of the region size, 6 to 12
   * - 0x20
     - ``WINDOW`` (checked)
     - 12:0 ``LIMIT``
     - RW
     - 512
     - frames in flight, 1 to the region size
   * -
     -
     - 30:16 ``QUOTA``
     - RW
     - 512
     - DRAM slots the destination may hold
   * - 0x24
     - ``START_SEQ``
     - 31:0 ``SEQ``
     - RW
     - 0
     - first sequence number of a session
   * - 0x28
     - ``RTO`` (checked)
     - 15:0 ``MIN``
     - RW
     - 200
     - smallest timeout in µs
   * -
     -
     - 31:16 ``MAX``
     - RW
     - 10000
     - largest timeout in µs
   * - 0x2C
     - ``WEIGHT`` (checked)
     - 7:0 ``WEIGHT``
     - RW
     - 1
     - scheduler weight, not zero
   * -
     -
     - 23:16 ``LOSS_BACKOFF``
     - RW
     - 32
     - loss rate in 1/256 that backs the intake off
   * -
     -
     - 31:24 ``LOSS_DEAD``
     - RW
     - 128
     - loss rate in 1/256 that declares the server dead
   * - 0x30
     - ``INTAKE``
     - 15:0 ``RATE``
     - RW
     - 3125
     - intake rate in wire bytes per µs
   * -
     -
     - 31:16 ``BURST``
     - RW
     - 16384
     - intake bucket depth in bytes
   * - 0x34
     - ``STATUS``
     - 2:0 ``STATE``
     - RO
     - 0
     - destination state
   * -
     -
     - 4 ``RESOLVED``
     - RO
     - 0
     - the server MAC address is known
   * -
     -
     - 5 ``PORT_PENDING``
     - RO
     - 0
     - a port change waits for outstanding work
   * -
     -
     - 6 ``NOCOPY``
     - RO
     - 0
     - halted because a needed frame has no copy
   * -
     -
     - 15:8 ``EPOCH``
     - RO
     - 0
     - current epoch
   * - 0x38
     - ``SEQ_BASE``
     - 31:0 ``VALUE``
     - RO
     - 0
     - ``base``
   * - 0x3C
     - ``SEQ_NEXT``
     - 31:0 ``VALUE``
     - RO
     - 0
     - ``next``

``STATUS``, ``SEQ_BASE`` and ``SEQ_NEXT`` read live values, not the shadow.
The reset rows all share region 0, which is allowed because every
destination is disabled after reset. Software gives enabled destinations
regions that do not overlap. The block does not check overlap, and two
enabled destinations that share entries corrupt each other's frame state.

Statistics
~~~~~~~~~~

Every counter is 64 bits wide, is zero after reset, counts from the first
cycle after reset and wraps. Counter ``C`` is read as ``C_LO`` (bits 31:0)
at its offset and ``C_HI`` (bits 63:32) at its offset plus 4. A read of any
``_LO`` register copies bits 63:32 of that counter into one latch shared by
all counters, and a read of any ``_HI`` register returns the latch. Software
reads the low half and then the high half of one counter, with no other
counter read in between. Writes to counters are ignored. Events that meet in
one cycle are all counted. A read in the same cycle as an increment returns
the value before or after it, and the increment is never lost.

.. list-table:: Counters
   :header-rows: 1
   :widths: 18 10 24 48

   * - block
     - offset
     - counter
     - counts
   * - ``STAT_GLOBAL``
     - 0x00
     - ``DRAM_WRITE_RETRY``
     - write bursts issued again after an error response
   * -
     - 0x08
     - ``DRAM_WRITE_FAIL``
     - frames whose write was given up
   * -
     - 0x10
     - ``DRAM_READ_ERROR``
     - failed frame reads (error response or metadata mismatch)
   * -
     - 0x18
     - ``DRAM_UNEXPECTED``
     - B responses and R beats the block did not ask for
   * -
     - 0x20
     - ``EXPIRE_DROPPED``
     - expiries dropped by the window tracker
   * -
     - 0x28
     - ``DEAD_REPORTS``
     - dead reports accepted
   * -
     - 0x30
     - ``FAILOVERS``
     - failovers to a standby, counted when the window tracker takes the replay
   * -
     - 0x38
     - ``HALTS``
     - destinations halted by a dead report without a standby
   * -
     - 0x40
     - ``BACKOFFS``
     - intake rate backoffs of all destinations
   * -
     - 0x48
     - ``LATE_EXPIRIES``
     - expiries delivered more than one tick after their deadline
   * -
     - 0x50
     - ``ARP_REQUESTS``
     - ARP requests sent
   * -
     - 0x58
     - ``ARP_REPLIES``
     - ARP replies that resolved or refreshed a destination's address
   * -
     - 0x60
     - ``ARP_ANSWERED``
     - ARP requests for a port address answered
   * -
     - 0x68
     - ``ARP_LIMITED``
     - ARP requests for a port address left unanswered by the rate limit
   * -
     - 0x70
     - ``ARP_FAILURES``
     - resolutions that failed after ``ARP_ATTEMPTS`` requests
   * -
     - 0x78
     - ``EXPIRIES``
     - expiries that counted a retry or reported a dead server, all
       destinations
   * - ``STAT_LINK``
     - 0x00
     - ``EVENTS``
     - events closed, truncated ones included
   * -
     - 0x08
     - ``TRUNCATED``
     - events closed as truncated
   * -
     - 0x10
     - ``DISABLED_BEATS``
     - beats dropped for a disabled stream
   * -
     - 0x18
     - ``FRAMING_ERRORS``
     - beats that broke the TKEEP rules
   * -
     - 0x20
     - ``TUSER_ERRORS``
     - events closed with TUSER high
   * - ``STAT_PORT``
     - 0x00
     - ``TX_FRAMES``
     - data frames sent, new and retransmitted (ARP frames are not counted)
   * -
     - 0x08
     - ``TX_BYTES``
     - bytes of those frames on ``m_mac_tx``, payload plus 74 per frame
   * -
     - 0x10
     - ``RETX_FRAMES``
     - retransmitted data frames sent
   * -
     - 0x18
     - ``ACKS``
     - acks passed to the ack FIFO
   * -
     - 0x20
     - ``ACKS_DROPPED``
     - acks dropped on a full ack FIFO
   * -
     - 0x28
     - ``JUNK``
     - frames dropped as junk, rate limited
   * -
     - 0x30
     - ``BAD_CHECKSUM``
     - frames with a bad IPv4 or UDP checksum
   * -
     - 0x38
     - ``FILTERED``
     - acks dropped by the source filter
   * - ``STAT_DEST``
     - 0x00
     - ``FRAMES``
     - new frames cut
   * -
     - 0x08
     - ``RETX_FRAMES``
     - retransmitted frames sent
   * -
     - 0x10
     - ``ACKS``
     - acks accepted
   * -
     - 0x18
     - ``ACKS_IGNORED``
     - acks ignored (state, epoch or window)
   * -
     - 0x20
     - ``EXPIRIES``
     - expiries that counted a retry or reported a dead server
   * -
     - 0x28
     - ``BACKOFFS``
     - intake rate backoffs
   * -
     - 0x30
     - ``FAILOVERS``
     - failovers to a standby
   * -
     - 0x38
     - ``ARP_FAILURES``
     - resolutions that failed after ``ARP_ATTEMPTS`` requests

Commit and refused settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write to ``COMMIT`` names a row by ``KIND`` and ``INDEX``. The control unit
checks the shadow row and, if it passes, writes the whole row to the units at
once as one row write. A commit with ``KIND`` 0 does nothing and leaves
``COMMIT_STATUS`` unchanged. The write response of a commit, or of a checked
global register, is sent after the check, so ``COMMIT_STATUS`` already shows
the outcome when software sees the response. Each unit applies the row at
its own next frame boundary for that row, so a frame in progress finishes
with the old values.

A refused write or commit leaves the active setting unchanged. It sets
``COMMIT_STATUS.REFUSED``, the reason code, kind and index, and sets
``INT_STATUS.REFUSED``. An accepted one clears ``REFUSED`` and the reason.
When several checks fail, the lowest reason code is reported. A refused
global register keeps its old value, and a refused row keeps the written
values in its shadow.

.. list-table:: Checks and reason codes (``BRU_REFUSE_*``)
   :header-rows: 1
   :widths: 8 18 74

   * - code
     - name
     - refused when
   * - 0
     - ``NONE``
     - accepted
   * - 1
     - ``PAYLOAD_RANGE``
     - ``PAYLOAD_SIZE`` is below 64 or above 8,940
   * - 2
     - ``PAYLOAD_SLOT``
     - ``PAYLOAD_SIZE`` is above the slot size less 32, checked on writes of
       ``PAYLOAD_SIZE`` and ``SLOT_SIZE``
   * - 3
     - ``SLOT_RANGE``
     - ``SLOT_SIZE.LOG2`` is outside 11 to 14
   * - 4
     - ``TRAFFIC``
     - ``SLOT_SIZE`` or ``DRAM_BASE_*`` is written while ``CTRL.ENABLE`` is
       set or any destination is not DISABLED
   * - 5
     - ``INDEX_RANGE``
     - the commit index is past the block's rows (4 ports, 64 streams,
       ``NUM_DESTS`` destinations), or a stream's ``DEST`` is not below
       ``NUM_DESTS``
   * - 6
     - ``QUOTA_SUM``
     - a stream commit would take the sum of charge + 512 over its link's
       streams that are enabled or hold staged words above the link's staging
       size (see "Staging, quota and XOFF")
   * - 7
     - ``WINDOW_LIMIT``
     - ``WINDOW.LIMIT`` is zero or above the region size (which also keeps
       it far below 2^31)
   * - 8
     - ``REGION_RANGE``
     - ``REGION.LOG2`` is outside 6 to 12, ``REGION.BASE`` is not a multiple
       of the region size, or the region ends past ``FRAME_STATE_ENTRIES``
   * - 9
     - ``DEST_BUSY``
     - the region changes while the destination is not DISABLED, or
       ``ENABLE`` is set while it is DRAINING
   * - 10
     - ``TIMEOUT_RANGE``
     - ``RTO.MIN`` is zero or above ``RTO.MAX``
   * - 11
     - ``ZERO_WEIGHT``
     - ``WEIGHT.WEIGHT``, ``RETX_RATE``, ``MEM_WEIGHT.WRITE`` or
       ``MEM_WEIGHT.READ`` is zero
   * - 12
     - ``PORT_DISABLED``
     - a destination is enabled on, or moved to, a disabled port, or a port
       commit clears ``ENABLE`` while an enabled destination uses the port
   * - 13
     - ``EPOCH_REUSED``
     - a commit sets ``ENABLE`` on a DISABLED destination whose current epoch
       equals the row's ``EPOCH``
   * - 14
     - ``STREAM_QUOTA``
     - a stream commit with ``ENABLE`` set has ``QUOTA`` below
       ``PAYLOAD_SIZE + 16 + SKID + XOFF_HYSTERESIS`` bytes

Three settings are left to software and not checked: overlapping regions of
enabled destinations (see Destination rows), slot quotas that oversubscribe
the slot pool, which is allowed, and a later write of ``PAYLOAD_SIZE``,
``SKID`` or ``XOFF_HYSTERESIS`` that takes an enabled stream's quota below the
payload rule of "Staging, quota and XOFF". That rule is checked only when the
stream is committed, with the global values of that time, because checking
every enabled stream on a global write would need a walk of the stream rows.

A destination row commit that changes ``PORT`` while the destination has a
cut, a retransmission read or a queued frame on its old port is deferred, not
refused. The rest of the row applies at once, ``COMMIT_STATUS.DEFERRED`` and
``STATUS.PORT_PENDING`` are set, and the destination gets no cuts or pops
until the old port has nothing of it left. Then the port changes and both
bits clear. The built design defers the change only while the destination
has a cut in flight. Frames queued on the old port do not hold it yet, which
is in the known-issues list, and reads do not exist yet.

Changes of the server address of an ACTIVE destination apply to frames that
reach header insertion after the commit, keep the epoch, and move the source
filter to the new address. ``START_SEQ`` is used only when a session starts.
A lower window limit or slot quota stops new frames until the destination is
back under it.

Interrupts
~~~~~~~~~~

``irq`` is high while ``INT_STATUS & INT_MASK`` is not zero. Status bits are
set whether or not they are masked, and stay set until software writes a one
to them. A bit that is set by an event in the same cycle as its clear stays
set. ``ERR_STATUS`` works the same way but drives no interrupt directly.
Every event that sets an ``ERR_STATUS`` bit also sets ``INT_STATUS.ERROR``.

.. list-table:: ``INT_STATUS`` and ``INT_MASK`` bits
   :header-rows: 1
   :widths: 8 20 72

   * - bit
     - name
     - set when
   * - 0
     - ``REFUSED``
     - a checked write or commit was refused
   * - 1
     - ``ERROR``
     - an ``ERR_STATUS`` bit was set
   * - 2
     - ``TRUNCATED``
     - an event was closed as truncated
   * - 3
     - ``DISABLED_BEAT``
     - a beat for a disabled stream was dropped
   * - 4
     - ``FAILOVER``
     - a dead report was accepted
   * - 5
     - ``HALTED``
     - a destination became HALTED
   * - 6
     - ``BACKOFF``
     - a destination's intake rate was backed off
   * - 7
     - ``ARP_RESOLVED``
     - an ARP reply resolved or refreshed a destination's address

.. list-table:: ``ERR_STATUS`` bits
   :header-rows: 1
   :widths: 8 20 72

   * - bit
     - name
     - set when
   * - 0
     - ``FRAMING``
     - a link beat broke the TKEEP rules
   * - 1
     - ``QUOTA_OVERRUN``
     - a stream overran its quota
   * - 2
     - ``STAGING_FULL``
     - a link's staging RAM was full
   * - 3
     - ``WRITE_FAIL``
     - a DRAM write was given up
   * - 4
     - ``READ_FAIL``
     - a DRAM read was given up
   * - 5
     - ``UNEXPECTED``
     - an AXI response the block did not ask for was dropped
   * - 6
     - ``ARP_FAIL``
     - a destination's address was not resolved within ``ARP_ATTEMPTS``
       requests
   * - 7
     - ``LATE_EXPIRY``
     - an expiry was delivered more than one tick after its deadline (see
       Timers, backoff and retry limit)

Requests that meet
------------------

Every operation on a destination's frame state goes through one
read-modify-write pipeline, one operation at a time, with results forwarded
to younger operations. Operations on one entry therefore take effect in the
order in which they enter the pipeline. Where the table says the order is
free, the tests accept every listed outcome.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case
     - outcome
   * - an ack and a timer expiry for one frame in the same cycle
     - The order is free. If the ack enters first, the frame is acknowledged
       and the expiry is dropped (``EXPIRE_DROPPED``). If the expiry enters
       first, the retry count grows and the due bit is set (or the server is
       reported dead at the retry limit), and then the ack acknowledges the
       frame and clears its due bit. A pop between the two sends one
       retransmission, which the server discards as a duplicate.
   * - an ack while the same frame's retransmission read is in flight
     - The ack releases the slot, but the slot is freed only when the read
       reference drops. The retransmitted frame is still sent and its timer
       armed. The timer is cancelled when the slot is freed, and an expiry
       that comes before the cancel finds the entry no longer in flight and is
       dropped.
   * - an ack while the frame's DRAM write is not yet complete
     - The slot is released and freed when the write ends.
   * - an ack during a replay mark
     - An ack of the old epoch that entered the pipeline before the epoch
       changed is applied, and the frames it acknowledges are not replayed.
       Later old-epoch acks are ignored. A new-epoch ack can only come from a
       new frame that was already queued at the dead report and left after
       the epoch changed. It meets the mark entry by entry, in either order.
       An entry it reaches first stays acknowledged and is not marked. An
       entry the mark reaches first is marked due and then acknowledged,
       which clears the due bit, and because pops wait for the mark to
       finish, it is not resent.
   * - a late expiry of a freed slot that was reused at the same position in
       the same epoch
     - It matches the new frame and counts as its expiry. The new frame is
       sent once more than needed and its retry count steps. If the new frame
       has no copy, the destination halts, and if its retry count is at
       ``RETRY_LIMIT``, the server is reported dead.
   * - a no-copy mark and an ack of one frame
     - The order is free. If the ack comes first, the mark is dropped, and
       the slot stays held until then. If the mark comes first, the ack still
       acknowledges the frame and nothing halts.
   * - a commit that ends a session and a write or read of it given up
     - The destination stays DRAINING until the tracker has taken the
       no-copy mark. The mark finds the session ended and changes nothing,
       and the slot is then freed.
   * - two dead reports for one destination
     - The second carries the old epoch, or finds the destination no longer
       ACTIVE or STANDBY, and is dropped.
   * - a commit during traffic
     - The row reaches every unit at once and each applies it at its next
       frame boundary for that row.
   * - a commit and a failover of one destination
     - The control unit serializes them. The order is free, and both take
       effect in the order chosen.
   * - a destination's port change
     - Deferred until nothing of the destination is outstanding on the old
       port (see Commit).
   * - a stream remap in the middle of an event
     - Takes effect at the stream's next event start. The rest of the open
       event and every event already opened go to the old destination.
   * - a payload size change under traffic
     - Each stream latches the payload size at event start, so open events
       keep their size.
   * - a stream disabled in the middle of an event
     - The event is closed as truncated at once.
   * - acks of different ports
     - Each port's acks are applied in order. The order between ports is
       free.
   * - an AXI-Lite read and write of one register in the same cycle
     - The read returns the value before the write.
   * - a status bit set and cleared in the same cycle
     - The bit stays set.
   * - a slot request during the free-list fill after reset
     - Refused, not stalled, so the cut is refused and costs the scheduler
       nothing.
   * - a commit that ends a session and a cut of the destination in flight
     - A cut whose sequence number was reserved before the commit belongs to
       the ended session. Its frame is recorded after the end, its slot is
       released at once, and the builder discards it. A cut whose slot was
       granted but whose sequence number was not yet reserved is refused
       and its slot returned. The destination stays DRAINING while that slot
       is charged to it, so no new session can start before the refusal.
   * - a commit that ends a session and a retransmission read of it
     - The read completes or is given up, the builder discards the frame, and
       the destination stays DRAINING until then.
   * - a commit that ends a session and a replay of it
     - A replay taken before the commit loads a mark, which stops at the
       commit. A replay taken after it steps the epoch and marks nothing. The
       destination reads DRAINING in both cases.
   * - a session end while the port's ``tready`` is low
     - The destination stays DRAINING while frames of the session wait in
       the port's queues, and an enabling commit is refused with
       ``DEST_BUSY`` until they have been discarded.
   * - an unexpected B response and an unexpected R beat in the same cycle
     - Both are counted in ``DRAM_UNEXPECTED``.

Errors
------

The table lists every error the block detects and what it does. Counters are
those of the Statistics section, and status bits those of Interrupts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - error
     - outcome
   * - framing error, quota overrun, staging full
     - Beat dropped, event truncated (see Framing errors).
   * - beat for a disabled stream
     - Dropped, ``DISABLED_BEATS``, ``INT_STATUS.DISABLED_BEAT``.
   * - TUSER high on a last beat
     - Event sent with ERROR in its last frame, ``TUSER_ERRORS``, no
       interrupt.
   * - DRAM write error response
     - Retried up to 3 times, then the frame has no copy,
       ``ERR_STATUS.WRITE_FAIL`` and ``INT_STATUS.ERROR``. The destination
       halts only if the frame is needed.
   * - DRAM read error response or metadata mismatch
     - Retried up to 3 times, then the frame has no copy,
       ``ERR_STATUS.READ_FAIL`` and ``INT_STATUS.ERROR``, and the destination
       halts unless the frame was acknowledged meanwhile.
   * - AXI response the block did not ask for
     - Dropped, ``DRAM_UNEXPECTED``, ``ERR_STATUS.UNEXPECTED``,
       ``INT_STATUS.ERROR``.
   * - malformed or junk received frame
     - Dropped, ``JUNK`` (rate limited) or ``BAD_CHECKSUM``.
   * - ack from an address other than the destination's current server
     - Dropped, ``FILTERED``.
   * - ack FIFO full
     - Ack dropped, ``ACKS_DROPPED``. Later acks carry the same cumulative
       information.
   * - ack of a disabled or draining destination, of an old epoch, or
       outside the window
     - Ignored, ``ACKS_IGNORED``.
   * - expiry that does not match its entry
     - Dropped, ``EXPIRE_DROPPED``.
   * - server dead with a standby left
     - Failover, ``INT_STATUS.FAILOVER``.
   * - server dead with no standby left, or a needed frame without a copy
     - HALTED, ``INT_STATUS.HALTED``.
   * - refused setting
     - Setting unchanged, ``COMMIT_STATUS``, ``INT_STATUS.REFUSED``.
   * - AXI-Lite write with partial strobes
     - Ignored, SLVERR.

Reset
-----

The block has one clock domain and one reset. ``rst`` is synchronous and
active high, and it resets every control register of the block: register
fields to their reset values, shadow rows, counters, interrupt and error
status, ``TIME_US``, epochs, ``base`` and ``next`` (zero), destination states
(DISABLED), IPv4 identification counters, event numbers and every queue,
FIFO and outstanding-transaction table. Frames held in staging, queues and
DRAM are lost.

While ``rst`` is high:

- every ready output is low (``s_link_tready``, ``s_mac_rx_tready``,
  ``m_axi_bready``, ``m_axi_rready``, ``s_axil_awready``,
  ``s_axil_wready``, ``s_axil_arready``);
- every valid output is low (``m_mac_tx_tvalid``, ``m_axi_awvalid``,
  ``m_axi_wvalid``, ``m_axi_arvalid``, ``s_axil_bvalid``,
  ``s_axil_rvalid``);
- ``m_xoff`` is all ones and ``irq`` is low;
- data outputs have no defined value.

After ``rst`` falls, the slot free list is filled at eight slots per cycle,
which takes ``NUM_SLOTS / 8`` cycles (2,048 at the default), and the timer
wheel clears its bucket RAM at one slot per cycle, which takes ``NUM_SLOTS``
cycles (16,384). ``STATUS.FILL_DONE`` rises when both are done. Until then no
cut is granted and every slot request is refused, not stalled.

In the first cycle after ``rst`` falls the block accepts:

- AXI4-Lite writes and reads, answered as usual;
- link beats (``s_link_tready`` is high); every stream is disabled, so
  every beat is dropped and counted in ``DISABLED_BEATS``, and ``m_xoff``
  stays all ones until streams are enabled;
- MAC receive frames (``s_mac_rx_tready`` is high); every port is disabled,
  so they are dropped uncounted;
- DRAM responses (``m_axi_bready`` and ``m_axi_rready`` are high); any
  response is unexpected, because the block has issued nothing since reset.

Every destination is disabled, so no frame is cut or sent until software
enables a port, a destination and its streams, and sets ``CTRL.ENABLE``.

Decisions from the protocol models
----------------------------------

Two Murphi models (``make model``) check the protocol at small sizes: a
message model of the sender, a lossy network that duplicates and reorders,
the receivers and failover with epochs, and a cycle-by-cycle model of the
frame-state pipeline. Their sizes and what they leave out are in
``model/README.rst``. They found two faults of the first plan, which the rules
above now avoid: a slot freed by a selective ack before a failover leaves the
standby without that frame and the destination hangs, and a first copy still
queued across a failover can arm a timer on a freed slot. The session runs of
the message model found three more. A count of session starts lets a queued
first copy or a returning resend of an ended session leave in a later session
once the count wraps, and a drain that ends with the window empty lets a
queued first copy leave in the next session. The drain rule of Sessions and
epochs avoids both. A late ack of an earlier epoch of the last session passes
in a new session that takes that epoch, which ``EPOCH_REUSED`` does not
prevent (Sessions and epochs). With resend reads that are given up, it found
that a no-copy report whose slot is freed before the report acts marks a
later frame that took the same slot at the same position, in a later session
or in the same one, and that a tracker that halts only for a due frame or one
with counted retries leaves a destination stopped without a halt when a
replayed frame's read is given up. Each counterexample is a directed case in
``dv/tests/cases/``.

We took the following rules from the models:

- A selective ack ends a frame's retransmissions, and its slot is released
  only when the cumulative point passes it.
- The replay mark walks ``[base, next)`` as latched when it starts. Entries
  recorded later are sent under the new epoch and are not marked. An entry
  freed by an ack during the walk is skipped, and a position reused during
  the walk may be marked, which costs one spare retransmission.
- The server address and the epoch change in the same cycle. Every frame, new
  or retransmitted, carries the destination's current epoch and address at
  header insertion, and its timer is armed with that epoch. A retransmission
  popped under an older epoch is discarded.
- A frame's first copy in the new-frame queue holds a slot reference until
  its arm has been accepted.
- The splicer's descriptor reaches the builder only after the tracker has
  accepted the frame's record, so every expiry of a frame enters the pipeline
  after its record.
- Pops are held from the dead report until the replay mark completes. A
  second dead report before the switch is dropped, because its epoch is old
  once the switch is made.
- Acks are checked for source, then epoch, then range, and an ack that fails
  any check is ignored whole, bitmap included. Acks are applied during a
  failover and while the destination is halted.
- The order among an ack, an expiry, a record, a pop, a replay mark and a
  release that arrive in the same cycle is free. An ack and an expiry of one
  frame end in the same state in either order: ack first, the expiry is
  dropped; expiry first, the due bit is set and the ack then clears it.
- Acks, release and record clear the due bit of every entry they touch, so a
  due bit is only ever set on an entry in flight.
- The pump picks a pop from the summary bits and group word as written, which
  may be stale. The pop is checked again against forwarded values, and a pop
  whose entry is no longer in flight and due issues no read and returns its
  reserved read space.
- An expiry of an entry that is already due increments its retry count and
  leaves the bit set. At the retry limit the entry keeps neither timer nor due
  bit and the dead report is raised.
- The pipeline forwards from the operation in its write stage and from the
  one written in the previous cycle, because the RAM returns old data when a
  word is read and written in one cycle. The frame-state word is forwarded on
  a word match, the due group word on a group match.
- A cancel also removes the slot's expiry if the wheel still holds it at its
  output.
- A server starts a session on the first frame of a newer epoch at that
  frame's base, drops frames of an older epoch without an ack, and treats a
  frame less than half the sequence space ahead of its cumulative point as
  new. No frame or ack may stay in the network for 2^31 frames, which is the
  usual limit of selective repeat.
- A write or read given up keeps its slot until the tracker has taken its
  no-copy report, and a read report halts the destination whenever its entry
  holds its slot (see DRAM errors).
- A destination whose session has ended stays DRAINING until it holds no
  slot, and its queued frames are discarded, so no frame of an ended session
  leaves in a later one however many sessions start. A session start clears
  the loss monitor's record of the epoch whose dead report it accepted.
- Epoch values are chosen by software and carry no order that the block
  keeps, and a value can come back after one session. A server therefore
  learns the epoch of a new session from software, and software gives a new
  session an epoch that no frame or ack in the network can still carry (see
  Sessions and epochs).
