Beira-RUDP architecture
=======================

Beira-RUDP cuts detector events from four front-end links into frames, sends
each frame to one of 32 destinations over four Ethernet ports and keeps a copy
of it in external DRAM until the destination's server has acknowledged it. A
frame whose timer runs out is read back from DRAM and sent again. Everything
runs on one clock, ``clk`` (533 MHz on ASAP7), with one synchronous
active-high reset, ``rst``. The MACs and the DRAM controller own their clock
crossings.

These notes describe how the block is built. The interface specification
gives the exact rules seen at the ports and registers, and the unit note gives
the ports between units.

Sizes
-----

Every size below is a parameter of ``bru_top``. Formal runs, the protocol
models and the layout use smaller values.

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - links and streams
     - 4 links of 16 streams, stream = ``{link, TDEST}``
   * - destinations
     - 32, each with a server and a standby server
   * - Ethernet ports
     - 4, each at 10 or 25 Gb/s
   * - DRAM slots
     - 16,384 of 2, 4, 8 or 16 KB, one frame per slot
   * - frame state
     - 16,384 entries shared by the destinations, up to 4,096 per window
   * - sequence numbers
     - 32 bits
   * - timers
     - 16,384, one per slot, 1 µs tick
   * - payload
     - 64 bytes up to 8,940 bytes (9,000-byte IPv4 MTU)
   * - internal datapath
     - 256 bits

Data path
---------

.. code-block:: text

   links -> bru_ingress[4] (staging RAM) -> bru_splicer -+-> new-frame queue[4] -> bru_pkt_builder[4] -> MAC TX[4]
                                                         +-> bru_mem_if write buffer -> DRAM
   DRAM -> bru_mem_if (reorder buffer) -> retransmit queue[4] -----------------> bru_pkt_builder[4]
   MAC RX[4] -> bru_rx_parser[4] -> ack FIFOs -> bru_window -> bru_slot_alloc -> bru_timer_wheel

Data is pulled. A stream's bytes stay in its link's staging RAM until the
scheduler of the destination's port grants that destination a frame. The
splicer then cuts exactly one frame, takes a slot and a sequence number for it
and writes it in one pass to two places: the port's new-frame queue, from
which the first transmission leaves, and the DRAM write buffer, from which the
copy for retransmission is written. DRAM is read only to retransmit and to
replay a window after a failover. A frame sits whole in its port queue before
the builder starts it, because the UDP checksum is in the header.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - count
     - owns
   * - ``bru_ingress``
     - 4
     - framing checks, staging RAM and its page chains, stream occupancy,
       quota and XOFF, the stream-to-destination binding, the per-destination
       ready vector
   * - ``bru_splicer``
     - 1
     - cut requests of the four schedulers, stream choice within a
       destination, slot and sequence reservation, byte realignment, fragment
       tags, payload checksum
   * - ``bru_slot_alloc``
     - 1
     - free list, occupancy per destination against its quota, slot
       references, release and the timer cancel
   * - ``bru_mem_if``
     - 1
     - AXI4 manager, write buffer, read tags and reorder buffer, retransmit
       queues, write/read arbitration
   * - ``bru_window``
     - 1
     - sequence state per destination, frame-state RAM, due bitmap, ack
       engine, retransmit pumps, replay mark
   * - ``bru_timer_wheel``
     - 1
     - one timer per slot in a three-level wheel, with ``bru_rtt`` for SRTT
       and RTO per destination
   * - ``bru_egress_sched``
     - 4
     - grants of new frames by the sliding-window deficit rule, port,
       retransmit-share and destination token buckets
   * - ``bru_pkt_builder``
     - 4
     - Ethernet, IPv4, UDP and transport headers, both checksums, timer arm,
       control frames
   * - ``bru_rx_parser``
     - 4
     - RX validation, ack decode, source filter, junk rate limit, ARP hand-off
   * - ``bru_loss_monitor``
     - 1
     - loss rate per destination, rate backoff, dead detection, failover
       sequencing
   * - ``bru_ctrl``
     - 1
     - AXI4-Lite registers, shadow rows and commit, interrupts, with
       ``bru_arp`` and ``bru_stats``

The shared library holds FIFOs, the 1R1W RAM wrapper, round-robin arbiters,
one's-complement adders, a byte rotator and register slices. Every RAM sits
behind ``bru_ram_1r1w``, which returns the old word when one address is read
and written in the same cycle. Several pipelines below forward around that.

Ingress and staging
-------------------

Each link carries 64-bit beats with TKEEP, TLAST, a 4-bit TDEST and a TUSER
error bit. One packet is one event. Beats of different streams may interleave
beat by beat, and each stream has its own open event. Only the last beat of an
event may be partial, packed from lane 0, and a last beat with no bytes
closes an empty event.

The staging RAM of a link is four 64-bit banks, so the link writes 64 bits
while the splicer reads 256 bits in the same cycle. Every event starts on a
fresh 64-bit word. Space is handed out in 256-byte pages from a free list per
link, and each stream keeps a chain of pages with its byte count and a count
of complete events. The read side fetches the next page link ahead of time,
so crossing a page costs no cycle.

A stream latches the payload size when its event starts and keeps it for the
ready test and for every cut of that event. A change of the payload size
therefore never catches a stream in the middle of an event. A stream is
frame-ready when it holds a complete event or at least one payload size of its
current event.

XOFF for a stream rises when its occupancy reaches its quota less the skid
allowance and falls with hysteresis. The front end must stop the stream
within the reaction time of the specification, also in the middle of an event,
and the skid allowance covers that time plus the ingress pipeline. TREADY is
never held back for one stream. A stream that overruns its quota anyway loses
the rest of its event, which is closed as truncated and counted. Beats for a
disabled stream are dropped and counted, so a wrong setting never blocks a
link. The stream quotas of a link must fit in its staging RAM, which control
checks at every stream commit. A stream counts there with its charge, the
largest quota in force since it last held no staged word, for as long as it is
enabled or holds staged words. So a stream that is disabled, or whose quota is
lowered, gives up its room only once its staged words have been cut.

An event that starts while its stream holds 65 closed events is refused and
later gives an empty truncated frame. Refused events are held per stream as
counts in runs of one destination, and segments of the queue record where
they fall among the closed events in the descriptor RAM. They need no RAM
write, so they enter the queue as soon as the stream has room, in any cycle.

Ingress owns the binding of streams to destinations. A new binding takes
effect at the stream's next event start, and ingress publishes a ready vector
per destination from it. The schedulers and the splicer both read that
vector, so they can never disagree about which destination a stream feeds.

Splicer
-------

One splicer serves all four ports at 256 bits per cycle. A cut request names a
destination and a port. The splicer picks the destination's next ready stream
by round robin, asks the allocator for a slot and the window tracker for the
next sequence number, and refuses the cut if either has none. A refusal costs
the scheduler nothing. The reservations for the next frame run while the
current frame's data moves, so back-to-back frames leave no idle cycle.

Fragment k of an event begins at event byte k times the payload size. The
splicer realigns it with a 32-byte rotator so that it is stored from lane 0,
sums its payload (one's complement) on the way, and tags it with stream, event
number, fragment offset, first and last flags and a truncation flag. Before
the first word moves, it has room for a whole maximum frame in both the port
queue and the DRAM write buffer, so a frame never stops half way. An empty
event gives one frame with no payload and both flags set. All fragments of an
event go to one destination.

The record of a frame goes to the window tracker with its descriptor, and the
descriptor becomes visible to the builder only once the tracker has accepted
the record. Every later operation on the frame, an expiry in particular,
therefore enters the tracker's pipeline after the record.

Each ingress samples the shared cut stream in a register of its own to keep
the load on that net small, so the splicer drives a cut's stream for one cycle
before it raises the link's cut valid. Cuts can then follow each other every
second cycle (266 million a second), more than the 149 million frames a second
of four 25 Gb/s ports sending minimum 64-byte Ethernet frames.

Slots and DRAM
--------------

Slot n starts at ``dram_base + (n << log2(slot_size))``, so no address needs
a multiply. The first 256-bit word of a slot is the metadata word
(destination, epoch, sequence number, stream, flags, length, payload checksum,
event number, offset, slot and position), and the payload follows from the
second word. The same word is the frame's descriptor in the port queues. The
payload size never exceeds the slot size less that word, and control refuses
a setting that would.

The allocator keeps the free list in four banked FIFOs, so several slots can
return in one cycle. It charges each allocation to the destination's quota
and to the shared pool. A slot holds references while it is in use.

.. list-table:: Slot references
   :header-rows: 1

   * - reference
     - taken
     - dropped
   * - write
     - at allocation
     - when the DRAM write ends OKAY, or, for a write given up, when the
       tracker has taken its no-copy report
   * - first copy
     - when the splicer records the new frame
     - when the builder has sent the first copy and the wheel has accepted
       its arm, or when the builder discards it
   * - read
     - at each retransmission pop
     - when the builder has sent or discarded the frame and the wheel has
       accepted its arm, or, for a read given up, when the tracker has taken
       its no-copy report
   * - window
     - at the record
     - when the cumulative point passes the frame (release), when the drain
       walks over it, or at once when the tracker drops the frame's record

A slot returns to the free list when its window reference is released and no
other reference is left. The allocator also flags each destination that holds
no slot (``m_dest_empty``), and the window tracker keeps a destination
DRAINING until its flag is set (see Session end and drain). The allocator then sends the timer cancel, and it
puts the slot back only once the wheel has accepted the cancel. The number of
slots with a write, first-copy or read reference is bounded by the write
buffer, the port queues and the reorder buffer, so these references fit in
small tables beside the free list.

The reference table has one entry per referenced slot, in three parts, each
filled by its own source so that no part can be filled by another's traffic:

- 64 write entries, taken at allocation and held until the frame's record
  moves them, and a request is refused while none is free;
- 212 first-copy entries, for 204 references: a descriptor in each place of
  the four new-frame queues (32 each) and the frame in progress on each port
  (132), the write references whose first copy has left (the write buffer's
  32 frames, one metadata word on offer, 8 writes given up whose no-copy report
  is not yet back and 2 completions on their way, 43 in all), and 29 pops
  that find the slot's entry still there;
- 37 pop entries, for 29 references: the 16 read contexts and read no-copy
  reports of the memory interface, the 4 reads in the tracker's read queue,
  the 4 frames being sent, and 5 read reports past the read no-copy queue
  (the tracker's two intake stages, its taken output, the memory interface's
  drop register and the allocator's drop input).

Each read part keeps 8 entries beyond its references for the free candidate
and for entries that wait for their drain. A take on a slot that already has
a read entry counts there. A take on a slot with a write entry moves the
entry, with its write reference and release flag, into the taking lane's
part, so write entries never wait for a builder. The record's first-copy take
is such a move, so a write that is retried or given up after its first copy
has left keeps its entry in the first-copy part.
Each part offers one registered free entry per cycle, so no search runs in the
cycle of a take, and the read entries hold up to seven reads of one slot.

The memory interface writes every new frame with one AWID, so two writes to a
reused slot complete in order. A frame stays in the write buffer until its
response is OKAY, and a write that ends in an error is retried from there.
The buffer is four banks of 256 words, and each word is written a cycle after
it is taken, from a register copy of the address per bank, so the intake
decision never drives the 32 buffer macros directly. A read waits for every
write of its slot that the memory interface began to take before the read
(see Reads behind writes below). Reads use 16 AXI IDs, one burst each, never
crossing 4 KB, and an ID is reused only after its RLAST. Each port's
retransmit queue is also the reorder buffer of the reads issued for that
port. A read takes a queue entry and the payload words of its frame when the
pop is accepted, so RREADY stays high and frames reach the port in pop
order. The read tag is the queue entry, which
carries the port. A returning frame whose metadata word does not match its
request (sequence number, destination and slot) is never sent. A read error
is retried. A write or read that keeps failing marks the entry as having no
copy, sets a sticky error and raises an interrupt, and the destination halts
if that frame is needed again. AW and AR issue take turns by deficit round
robin on byte quanta, so neither direction starves, and a write address that
the DRAM has held back for 256 cycles gives reads a turn beside it (see Reads
beside a stalled write below).

Each port's retransmit queue holds 512 payload words (16 KB) and four frames,
and the pump pops for a port while its queue has a free entry and 280 free
words. A port keeps sending retransmissions back to back when the queued
frames last longer on the wire than a pop takes to fill the queue again. For
a 1,400-byte frame with the DRAM model at its 0.4 µs maximum, that refill
takes about 0.8 µs:

.. list-table:: Pop to frame ready, 1,400-byte frame
   :header-rows: 1

   * - step
     - time
   * - pop pipeline, intake and burst split (about 30 cycles)
     - 0.06 µs
   * - AR behind one granted write burst of 128 beats
     - 0.24 µs
   * - DRAM latency
     - 0.40 µs
   * - 45 beats of read data and the metadata check
     - 0.09 µs
   * - total
     - 0.79 µs

A 1,400-byte frame takes 1,498 wire bytes, 0.48 µs at 25 Gb/s. An entry is
freed when its last words move to the port, so at each pop three frames are
still queued, 1.44 µs of wire time against the 0.79 µs refill. For 8,940-byte
frames the words are the limit. One frame and 232 more words fit, so the next
pop is made once 48 words of the frame being sent have left, and its other
232 words (7,424 bytes, 2.4 µs) cover the refill of about 1.3 µs (281 beats
of data take 0.53 µs). Frames shorter than about 700 bytes are refilled more
slowly than they are sent, which the 1% retransmission load of the targets
does not need. Four entries per port keep every pop within the allocator's 29
pop references, together with the tracker's four pops in flight, the four
frames being sent and the read reports on their way back.

The memory interface unit test (``make test-mem_if``, seeds 1 to 3) measures
both the sizing and the arbitration. In the rate case port 0 takes frames at
25 Gb/s of wire time, reads see the full 0.4 µs of DRAM latency, and writes
keep the address budget of one beat per cycle busy. In the split case both
directions are backlogged on that budget. The split counts write bytes issued
while a read was waiting.

.. list-table:: Measured by ``make test-mem_if``
   :header-rows: 1

   * - case
     - target
     - result
   * - port 0 at 25 Gb/s, 1,400-byte frames
     - no wait for a frame
     - 79 frames in 20,000 cycles, 0 cycles waiting
   * - port 0 at 25 Gb/s, 8,940-byte frames
     - no wait for a frame
     - 13 frames in 20,000 cycles, 0 cycles waiting
   * - write share, quanta 4,096 and 4,096
     - 0.50 ± 0.05
     - 0.492 to 0.503
   * - write share, quanta 8,192 and 2,048
     - 0.80 ± 0.05
     - 0.799 to 0.803
   * - write share, quanta 2,048 and 8,192
     - 0.20 ± 0.05
     - 0.206 to 0.245

Reads behind writes
~~~~~~~~~~~~~~~~~~~

The memory interface learns a frame's slot only from its metadata word,
which the splicer sends after the payload. The splicer loads the tracker's
record in the same cycle as that word, so a pop can reach the memory
interface while the word is still offered, and, after a replay mark or a
short timeout, while the write is still on AW, W or B. A read that went
ahead would return the slot's earlier frame, fail the metadata check and
could end as no copy. We therefore hold every read behind the writes of its
slot that began before it:

- The write buffer keeps a record of each frame from its metadata word until
  its write ends, with OKAY or given up. The staged read compares its slot
  with the slots of the records that have not ended (32 compares of 14 bits).
- A read taken while a frame is entering, with payload words taken or its
  metadata word offered but not yet taken, gets a flag on its context. Only
  one frame enters at a time, so the next metadata word taken is that
  frame's. The flag is cleared then, and from the next cycle the frame's
  record takes part in the compare. This covers every pop of the frame
  because the splicer offers the metadata word no later than the record
  (both leave its output stage together).
- The metadata word is taken only when a record is free, and records are
  freed by write responses, so the word can wait as long as the write
  channel stalls. From the cycle after the word is first offered, the write
  buffer shows its slot, and a flagged read of any other slot no longer
  waits.
- A staged read that meets a record or still has its flag for the shown
  slot goes to a park queue of 16 contexts, and the next read is staged
  behind it. Each event that can end a wait (a slot shown, a metadata word
  taken, a frame ended) lets every parked read be staged once more, in turns
  with new reads.

A parked read waits as long as its write takes and no longer, and reads of
other slots pass it. A read taken during a frame's payload still waits until
that frame's metadata word is offered, because the slot is not known before
it. The splicer reserves the room of a frame before its first word, so that
wait is the frame's entry time (44 cycles for a 1,400-byte frame and 281 for
a jumbo frame) and never depends on the write channel.

A write that is given up also ends the wait, but the slot then holds no
valid frame. The burst with the metadata word may have been written with OKAY
in an attempt whose payload burst failed, so the metadata check cannot be
relied on to catch it. We therefore never issue a read of such a slot:

- A map with one bit per slot (``bru_mem_if_lost_slots``) records whether the
  slot's latest write was given up. Every write end sets or clears the bit of
  its slot. The map is two copies of a 256 x 64 RAM, one read by the updates
  (each a read-modify-write of its word) and one by the staged reads, so
  neither waits for the other.
- The staged read looks up its slot in the cycle its context is read, and the
  write ends of that cycle and the one before are compared directly. The
  answer is kept from the first check on, because no write of the slot can
  end while the read holds its reference.
- A read that finds no pending write and the bit set ends at once like a read
  that is given up, without an AR and without a read error: its queue entry
  is dropped, its read reference is released and its entry is reported on
  the no-copy port.

A slot is read only for a frame that was written since reset, and a lookup
decides a read only once that frame's write has ended, so every bit that
decides a read has been written and the map needs no clearing after reset.

The memory interface checker asserts that no AR addresses a slot while a
write of it that began before the slot's latest read has not ended, and that
no AR addresses a slot whose latest write was given up. The
``read_while_entering`` case of ``make test-mem_if`` holds a write at each of
six places (payload words, metadata word, no free record, AW, W and B) with
random DRAM latency, and checks that the read returns the new frame on its
first attempt and that reads of other slots pass a parked one. The
``read_after_give_up`` case writes the metadata burst of a frame with OKAY and
fails its payload bursts four times, with one read of the slot taken while
the write is open and one after the give-up. Both must end as no copy without
an AR and without a read error. Before the map was added, the first read was
issued and the checker stopped the test.

The ``read_during_write_stall`` case holds AWREADY, WREADY or both low, with
every record in use and a frame's metadata word offered over a slot that
holds an older frame, or with a few frames waiting on AW. Reads of written
slots on the other ports must be delivered within 3,000 cycles (1,398 at
most in seeds 1 to 3, 748 before reads beside a stall were charged), while a
read of the entering or waiting slot must not be issued until the channel runs
again and must then return the new frame on its first attempt.

Reads beside a stalled write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The address arbiter holds a write grant until AWREADY, because AWVALID must
not drop before its handshake. A write address that has waited 256 cycles,
twice the longest burst, is taken as stalled, and the reads then get one turn
beside it. An address budget shared at one beat per cycle never holds a write
address that long, so the byte split of the quanta is kept.

The turn is a read turn of the round robin. Its first decision adds the read
quantum to the read deficit if the deficit does not cover the read at the
head, and grants that read if it does. Reads are then granted beside the
write one burst at a time while the deficit covers them, and each is charged
at its grant like any other read. The turn ends at the first decision that
finds a read the deficit cannot pay for. The arbiter then clears the write's
wait count, so AWVALID stands alone for another 256 cycles before the next
turn, and the remaining deficit is kept for that turn.

Without the charge, a DRAM controller that takes AR ahead of AW whenever both
are valid never saw AW alone while retransmission reads kept coming. With the
charge, the ARs of one turn come to less than a read quantum plus 4 KB,
because a quantum is added only to a deficit below the burst at the head and
the round robin keeps the deficit below a quantum and a burst. The controller
then sees AW alone for 256 cycles in every turn. Reads still never wait for
ever behind a write whose AWREADY does not come. A read waits at most 256
cycles for the first turn, and after it reads get one turn, which adds one
read quantum, in every 256 cycles of stall plus the length of the turn.
``MEM_WEIGHT.READ`` is refused at zero, so a burst larger than the quantum is
paid for within a bounded number of turns.

The charge slows the reads of ``read_during_write_stall``. Its three reads on
the other ports, up to 281 beats each (about 27 KB in bursts of at most 4 KB),
can need seven turns at the default quantum, about 260 cycles apart. With 213
cycles of latency and 128 data beats after the last AR, the worst case comes
to about 2,700 of the 3,000 cycles allowed.

Global registers take effect when written, so a deficit earned under a large
quantum could outlast a smaller ``MEM_WEIGHT`` and pay for a turn of many
times the new quantum. The arbiter keeps a copy of both weights, and in the
first decision cycle after either changes it sets the write deficit to zero
and the read deficit to the new read quantum, as reset does. That decision
cycle grants nothing.

.. list-table:: State of the turn beside a stalled write
   :header-rows: 1

   * - register
     - width
     - reset
     - meaning
   * - ``write_wait_reg``
     - 9
     - 0
     - cycles the granted write address has waited since its grant or since
       the last turn ended, held at 256
   * - ``read_turn_reg``
     - 1
     - 0
     - the turn beside the stalled write has made its first decision
   * - ``write_weight_reg``, ``read_weight_reg``
     - 16 each
     - the weights
     - copies of ``MEM_WEIGHT`` a cycle old
   * - ``weight_changed_reg``
     - 1
     - 0
     - a weight changed and the deficits have not yet restarted

The turn acts in the arbiter's decision cycle, the same registered stage as
the round robin, so a grant decided in one cycle raises ARVALID in the next.
Decisions meet other events as follows:

- A handshake takes the decision cycle, so no read is granted in the cycle
  the write address is taken. A read granted beside the write may still be
  waiting for ARREADY when AWREADY comes. It keeps its grant and its charge,
  the wait count and ``read_turn_reg`` clear with the AW handshake, and the
  round robin decides again once both handshakes are done.
- With the read deficit at zero, or below the head burst, the first decision
  adds the quantum and the first grant follows a cycle later. A quantum
  smaller than the burst ends the turn at its next decision, and the burst is
  paid over several turns, as it is in the round robin.
- A turn starts only when a read is waiting. Until then the wait count stays
  at 256, so a read that arrives later in the stall is decided at once.
- Once the write address is taken, the next write burst is granted by the
  round robin as before and its own wait count starts from zero, so every
  write address gets 256 cycles before reads go beside it.
- A weight change waits for a cycle without a handshake, because a
  handshake takes the decision cycle. A turn that is under way when the
  deficits restart goes on with the new read quantum, so the bound below
  holds for turns that start after the change.
- Reset clears the grants, the wait count, ``read_turn_reg`` and
  ``weight_changed_reg``, and loads the weight copies. The deficits reset as
  before.

The turn reuses the read deficit's compare, subtractor and adder of the round
robin, adds one flop and a wider enable on ``write_wait_reg``, and needs no new
arithmetic in the decision cycle. The weight change adds 33 flops and a 32-bit
compare that ends in a flop. The deficit register stays at 17 bits.

The checker asserts that ARVALID is high beside AWVALID only after AWVALID
has waited 256 cycles, and that the ARs raised beside one write address since
it last stood alone for 256 cycles come to less than ``MEM_WEIGHT.READ`` plus
4 KB. A window in which ``MEM_WEIGHT.READ`` changes, or that opens within 4
cycles of a change, is not checked.

The ``write_behind_reads`` case models a DRAM controller that takes AR ahead
of AW. It shares one address beat per cycle between AR and AW, and holds
AWREADY low while ARVALID is high and for 32 cycles after each AR it takes.
Writes and reads on every port are kept backlogged, and AWREADY is held low
for 600 cycles so that a write address stalls. Every write address must then
be taken within 1,000 cycles of the release, and writes and reads must both go
on. In the last of five rounds the writes run alone with a read quantum of
65,535, which they leave in the read deficit, and the quantum drops to 4,096
during the hold. Without the charge the stalled write was never taken in
seeds 1 to 3, and without the restart of the deficits the checker stopped the
last round.

Window tracker and frame state
------------------------------

For each destination the tracker keeps ``base`` (oldest unacknowledged
sequence number), ``next``, the window limit, the epoch and a region of the
shared frame-state RAM. Regions are power-of-two blocks of 64 to 4,096
entries aligned to their size, and a frame's entry is
``region_base | (seq & (region_size - 1))``. The window limit never exceeds the
region size and so never exceeds half the sequence space.

A session start loads the epoch from the destination's row. After a block
reset the tracker cannot know which epochs a server has already seen, so
software writes a fresh one, and a server starts a new session when the epoch
changes. A failover replay increments the epoch. A dead report that the loss
monitor accepts with no standby comes back to the tracker as a halt with the
report's epoch, and it makes the destination HALTED only if that epoch is
still current.

.. list-table:: Frame-state entry
   :header-rows: 1

   * - field
     - meaning
   * - state
     - free, in flight, acknowledged, no copy
   * - slot
     - DRAM slot of the frame
   * - retries
     - expiries counted against the retry limit
   * - length
     - payload bytes, for the read request

Entries are packed four to a RAM word. Due bits, one per entry, sit in a
separate RAM of 64-bit group words, so sixteen frame-state words share one
group word, and one summary bit per group in flops marks groups with any bit
set. A due bit is set only on an entry in flight.

Every change to an entry goes through one read-modify-write pipeline that
accepts one word operation per cycle. Stage R reads the frame-state word and
its group word, stage M computes the new values, and stage W writes both back,
updates the summary bit and drives the outputs. Because the RAM returns the
old word on a same-cycle read and write, stage M takes forwarded values from
two places: the operation in W and the operation written in the cycle before.
The frame-state word is forwarded when the word matches and the group word
when the group matches. The summary bit is written from the forwarded group
value. Without the group forwarding, two operations on different words of one
group in consecutive cycles lose a due bit, and without the second forwarding
source an operation two cycles behind another on the same word reads a stale
word. The pipeline model shows both.

An operation enters only when every output it can produce has room. The only
output with backpressure is the read request of a pop, so a pop enters only
when the read path has room for it and for every pop ahead of it. Releases,
read references and dead reports are pulses that their receivers always take.

.. list-table:: Frame-state operations
   :header-rows: 1

   * - operation
     - source
     - effect on each entry it covers
   * - record
     - splicer
     - free to in flight with slot and length, retries and due bit cleared;
       a record dropped at intake changes nothing and releases its slot
   * - acknowledge range
     - ack engine, cumulative part
     - in flight or acknowledged to free, slot released, due bit cleared
   * - selective acknowledge
     - ack engine, bitmap part
     - in flight to acknowledged, due bit cleared, slot kept
   * - expire
     - timer wheel
     - if in flight with the same slot and epoch: retries incremented and due
       bit set, or a dead report at the retry limit; otherwise dropped
   * - pop
     - retransmit pump
     - if in flight and due: due bit cleared, read reference and read request
       issued; otherwise nothing
   * - replay mark
     - loss monitor, after a failover
     - in flight or acknowledged to in flight, due bit set, retries cleared
   * - drain
     - control, at the end of a session
     - as acknowledge range, over the whole window

The ack engine checks an ack's source, epoch and cumulative point, then
expands it into word operations. The cumulative part frees the entries in
``[base, cum)`` four per cycle, and ``base`` moves to ``cum``. The bitmap is
anchored at the trigger: bit i stands for ``trigger - i``, so every frame that
reaches the server is acknowledged selectively by its own ack however far it
lies beyond a hole. Bits outside ``[cum, next)`` are ignored. A cumulative
point behind ``base`` counts as ``base``, so a late ack still applies its
selective bits, and ``base`` then moves on over every contiguous entry that is
already acknowledged. An ack whose cumulative point lies beyond ``next``,
whose trigger lies outside ``[base, next)``, or of an old epoch is counted and
ignored whole.

A selective ack is final for retransmission, but it does not release the
slot. The slot is released when the cumulative point passes the entry. We keep
it because a server can acknowledge a frame selectively and then die, and the
standby needs every frame from ``base`` on. Releasing at the selective ack
would leave the standby with a hole that nothing can fill. The message model
found this, and it costs no quota, since the frames between ``base`` and
``next`` are bounded by the window either way.

Each port has a retransmit pump. Whenever the port's retransmit queue and the
reorder buffer have room for a maximum frame, the pump picks a destination of
the port with due frames in round-robin order, finds its first due frame at
or after ``base`` from the summary bits and one group word, and issues a pop.
The pop does not wait for a scheduler grant. The choice may be stale by the
time the pop reaches stage M, so the pop checks the entry again there and does
nothing if the frame is no longer in flight and due.

An ack and an expiry of one frame may arrive in the same cycle, and either
may enter first. Ack first, the expiry finds the entry acknowledged or freed
and is dropped. Expiry first, the due bit is set and the ack clears it again.

Session end and drain
~~~~~~~~~~~~~~~~~~~~~

A commit that clears ``ENABLE`` stops the session in the cycle of the row
write. ``enable_reg`` falls, so reservations and pops of the destination are
refused from the next cycle on, and acks, expiries and no-copy marks taken
from then on are found not live and dropped. The destination waits in
``drain_pending_reg`` until no operation of it is on its way to the
pipeline, and then the walk sequencer runs the drain, which releases every
entry in ``[base, next)`` four per cycle. When the walk has written its last
word, ``base`` is set to ``next``.

The operations that hold the drain are an ack accepted before the end and
not yet expanded (``dest_busy``), a record, expiry or no-copy mark in the
intake that was found live, a pop in the pump's stages and a replay offered
for the destination. The walk loads only after the last of them has issued,
and the pipeline keeps order, so every operation of the ended session is
written before the walk's first word.

After the walk the destination waits in ``drain_wait_reg`` until the
allocator reports that it holds no slot (``s_dest_empty``), and it reads
DRAINING until then. Every slot is charged to its destination from its grant
until it is freed, and it is freed only when its window entry is released and
no write or read reference is left. The flag therefore covers frames in the
splicer, in the DRAM write buffer, in the new-frame queues, in reads and in
the retransmit queues alike. The builder discards the queued frames of a
DRAINING destination, so the wait ends once the port has passed over them and
the DRAM has ended their writes and reads. Control refuses an enabling commit
meanwhile, and the tracker ignores one as well, so no session starts while
anything of the previous one is left in the block.

A record that comes after the end is found not live and dropped. Its frame was
cut before the end, so the allocator holds its slot with a write and a
first-copy reference and no window entry will ever release it. The intake
therefore sends the dropped record down the pipeline as a record that changes
nothing, and the write stage releases its slot on lane 0, which no other
operation of that cycle uses. The record goes ahead of acks and walks, so the
release never waits for a free lane. The slot is freed when the write has
ended and the builder has discarded the first copy.

A replay is taken at once when its destination is not enabled, also while a
walk runs. The take steps the epoch as every replay take does and loads no
mark, so a replay offered across a stop never marks a drained window or a
later session. A stop of a destination under mark abandons the mark. Its next
word becomes its last and issues with an empty mask, because the sequencer
must see a last word of its own before it loads the next walk, and the mark
reports no finish, so the destination never reads STANDBY after the stop. The
state select puts DRAINING ahead of the other states, so the destination
reads DRAINING from the stop to the end of the slot wait whatever a replay
take does.

Operations carry a two-bit generation of their destination, sampled when they
are found live and compared in the modify and write stages, and one whose
generation has moved is dropped. The generation is a counter of session
starts modulo four. It covers an operation that is inside the pipeline when a
session starts. Such an operation issued before the drain's walk loaded and
is written six cycles after its issue, while two session starts of one
destination are at least a stop commit, a drain and an enabling commit apart.
A pop chosen in the cycle of the stop can slip past the drain, but it finds
the destination held at the modify stage and the next drain waits for it. An
operation therefore meets at most one session start, and two bits leave a
margin.

The allocator's flag is registered from the occupancy and from the request in
its decide stage, so a slot granted in cycle ``t`` clears it from ``t + 1`` on.
The splicer asks the tracker for a frame's sequence number only after the
grant has come back, one cycle later at the earliest, so a frame never holds a
sequence number without a charge that the drain can see. A slot granted after
the stop, for a cut already past the scheduler, gets its reservation refused
and is returned. The slot is charged to the destination until then, so the
drain cannot end before the refusal.

No-copy reports
~~~~~~~~~~~~~~~

A write or read that is given up sends a no-copy report (destination,
position, slot and its kind, write or read) to the tracker. The write reports
wait in a queue of 4 in the write response path, and ``m_axi_bready`` is low
while it is full. The read reports wait in a queue of 16, and the read issue
keeps the reads in flight and the queued reports within its 16 contexts. The
two queues share the tracker's no-copy port in turns. In the tracker a report
passes two intake stages, where it is found live (its destination enabled and
not clearing), and then waits for the issue slot of the pipeline, below
records, expiries, acks and walks.

The give-up keeps the slot reference. When the issue stage takes the report,
live or not, the tracker returns its slot and kind to the memory interface in
the next cycle (``m_nocopy_taken_*``), and the memory interface drops the
reference: a read's on lane 4 of the allocator's drop lanes a cycle later,
and a write's as a completion with the no-copy flag. A returned write waits
in a queue of 8 for a cycle in which the response path has no OKAY
completion. Each give-up takes a B cycle without one, so the queue never
holds more than the write reports outside it when it last ran empty (4
queued, 2 in the intake, 1 on the taken output and 1 arriving).

Holding the reference until the take is what keeps a report on its own
frame. The pipeline keeps order, and the slot cannot be freed before the
take, so no frame can be recorded with that slot before the report has passed
its modify stage. At the take, an entry that is in flight with the report's
slot is the frame whose write or read failed, and an entry in any other state
or with another slot is not. A report of an ended session keeps its slot
charged to the destination, so the drain's slot wait covers it, and the
report is found not live and marks nothing. A report of a frame that was
acknowledged meanwhile finds the entry free, acknowledged or holding another
slot. The lost-slot map of the memory interface is still set at the give-up,
so no read is issued to the slot between the give-up and the return.

The kind also sets the halt. A read report halts the destination when the
entry holds the report's slot, in flight or already without a copy, because
a read that fails for the last time is a need of the frame, also after a
replay mark has cleared its retry count. A write report halts only when the
entry is due or has counted retries, because the first copy of a frame
whose write failed has still been sent. The kind travels in the operation's
last-word bit, which no-copy operations do not otherwise use.

Timers and RTT
--------------

The wheel keeps one node per slot with previous and next links, its bucket,
deadline, destination, window position and epoch, in four node RAMs. Bucket
heads and tails are in RAM too, and only the 704 occupancy bits are flops. The
wheel has its own time ``W``, which follows ``TIME_US`` one tick per cycle. The
bucket of ``W`` is the due bucket, and ``W`` steps once that bucket is empty.
There are three levels:

- level 0: 512 buckets of 1 µs, indexed by deadline bits 8:0, holding the
  current 256-µs block of ``W`` and the next one;
- level 1: 128 buckets of 256 µs, indexed by bits 14:8, holding the rest of
  the current 16,384-µs frame and the next frame;
- level 2: 64 buckets of 16,384 µs, indexed by bits 19:14, up to 63 frames
  (about 1 s) ahead.

We move a higher-level bucket into the level below during the period before
it falls due, not at the boundary. When ``W`` enters a block, the level-1
bucket of the next block becomes the cascade source, and when it enters a
frame, so does the level-2 bucket of the next frame. Level 0 and level 1
therefore hold two blocks or frames at once, which is why level 0 has 512
buckets and level 1 has 128. ``W`` leaves a block only after both sources are
empty. A source receives no new arms, because a deadline in the next block is
placed in level 0 directly. At the real tick a cascade has 256 µs (136,000
cycles) for at most 16,384 nodes, so it holds ``W`` only when expiry drains
take nearly every cycle. A timeout is at
most ``RTO.MAX``, below 2^16 µs, so a deadline lies at most four frames
ahead of ``TIME_US``. An arm whose deadline is more than 63 frames ahead of
``W`` waits in the deadline pipeline until ``W`` catches up. This cannot
happen unless ``W`` lags ``TIME_US`` by more than 59 frames.

Arms and cancels pass a four-stage deadline pipeline (RTO and shift, shifted
timeout clamped to ``RTO.MAX``, sum with the arm's ``TIME_US``), then a
two-stage list pipeline. Stage 0 issues one operation and reads its node.
Stage 1 applies it, with at most one write per RAM. The operations are:

- arm, in three cycles: read the node, unlink it from the bucket read if it
  is linked, then link it at the tail of its bucket, chosen in the unlink
  cycle;
- cancel, in two cycles: read the node, then unlink it and remove the slot's
  expiry from the output queue if it waits there;
- pop: take the head of the due bucket and push it to the output queue;
- cascade: take the head of a source bucket. The node is linked at the tail
  of its bucket in the level below in the next cycle (the pending link).

Walks read only the next and payload RAMs, and the previous and bucket RAMs
are read for arms and cancels alone.

Head and tail RAMs
~~~~~~~~~~~~~~~~~~

The bucket state sits in ``bru_timer_wheel_buckets``: a tail RAM of 704
words and two head RAMs, one for the 128 level-1 buckets and one for the 576
buckets of levels 0 and 2. The heads are split by level because a cascade
removes the head of a level-1 or level-2 bucket while its pending link may
set the head of an empty bucket one level down in the same cycle. The tail
RAM takes at most one write per cycle (a link or an unlink of a tail).

No step selects among the buckets in the cycle that it needs a head or tail.
Each step reads its bucket in the cycle before, through one read port:

- an unlink reads head and tail of the node's bucket in the read cycle, with
  the bucket number that the node bucket RAM has just returned;
- a link reads the tail of its bucket in the unlink cycle, where the
  placement is chosen;
- a pending link reads the tail of the cascade target in the cascade cycle.

These three never share a cycle. A walk must know the head of its bucket to
start and the tail to see its last node, which the read port could not
supply at one node per cycle. Four walk caches therefore hold head and tail
of one bucket each: the even and the odd level-0 bucket of ``W`` and
``W + 1``, the level-1 source and the level-2 source. A cache is loaded
through the read port in a cycle that no step uses it, and from then on it
takes every head and tail write of stage 1 to its bucket, so it stays exact
while arms and cancels interleave with the walk. The bucket of ``W + 1`` is
loaded before ``W`` steps into it, so a pop still starts in the cycle after
the step. A walk waits while its cache is loaded, and a cascade does not
start while the due bucket holds expiries, so that it cannot keep the read
port from the due cache.

Each node RAM is split into 16 banks of 1,024 words, eight register file
macros each. The address and write data of a bank are forced to zero unless
that bank is accessed, so every bank has nets of its own. Without this, one
gate drove the address pins of all 128 macros of a node RAM (640 fF), which
synthesis left unbuffered.

A pop or cascade that did not empty its bucket hands the next node to the
read port in the same cycle, so a bucket drains at one node per cycle
(in ``make test-timer_wheel`` about 16,000 timers of one tick leave in as
many cycles). Pops
go ahead of cascades. A pop cannot follow a cascade, whose pending link takes
the write port of the node bucket RAM, so a cascade walk leaves one cycle idle when the due
bucket has expiries. Arms and cancels alternate with pops and cascades when
both wait, so neither side starves. An arm is never held by the expiry
output, because a full output queue only stops the pops.

Stage 1 is the only place that changes list state. The RAMs return the old
word when the node read in stage 0 is written in the same cycle, so stage 1
replaces the read word with the write of that cycle (next, previous and
node bucket RAMs). The head and tail RAMs keep the writes of the read cycle
in the same way. These cases meet on one node or bucket:

- An arm or cancel of a node that stage 1 is popping or cascading sees the
  bypassed bucket and unlinks from where the node now is, or nothing. Its read
  also takes in the pending link of the same cycle, when its node is the one
  linked or the tail it is linked behind.
- A pending link shares its cycle only with a read, an idle stage or the
  next cascade of the same walk, so the two never write one RAM or change one
  bucket.
- A pop or cascade never issues behind a read or an unlink. It may issue
  behind a link, which never goes to the due bucket and reaches an open
  cascade source only at its tail. The walk continuation is then known
  without the RAM word, and the payload RAM needs no bypass. The link's
  tail write reaches the walk cache in the same cycle.
- ``W`` does not step while stage 1 holds a link, and the placement is chosen
  one cycle before, so it is at most one step old. A node placed for
  ``W - 1`` lands either in the due bucket or in the new cascade source, and
  is still found. At the end of a block ``W`` also waits for a pending link,
  which may go to the next cascade source.
- An arm can reach the lists after ``W`` has passed its deadline, because
  time moves while it waits in the deadline pipeline. It is placed in the
  bucket of ``W + 1``, which ``W`` cannot pass before the link.
- A cancel waits in its register behind every arm of the same slot that was
  accepted before it or in the same cycle. An arm waits in its lane behind an
  arm of the same slot accepted earlier in another lane, and behind a cancel
  of the slot accepted earlier, because the round-robin pointer may reach its
  lane first. Everything after the lanes is in order, so the lists apply arms
  and cancels of one slot in the order they were taken.

An arm or cancel can take more than 30 cycles from its acceptance to its
unlink when every lane and the cancel input are busy and a cascade takes the
list cycle after every arm or cancel. It waits behind the other four
requesters and the four ops of the deadline pipeline, and each arm ahead holds
the list stage for four cycles. The lists alone would therefore let the old
timer fire with the operation accepted up to 33 cycles before the tick (``make
test-timer_wheel``, race window phase, on the lists without the check below),
against the 24 cycles of the interface rule. We close this in the wrapper: a
popped expiry is not pushed into the output queue while an arm or cancel of
its slot is in a lane, the cancel register or the deadline pipeline, because
that operation replaces it. This takes nine 14-bit compares against registers
in the pop cycle. Every operation accepted before the cycle of the pop then
removes the old timer, and the race window phase sees no old timer fire at any
offset from 40 cycles down to 0.

An expiry already on ``m_expire_*`` stays there until it is taken. An arm
does not remove an expiry that has already entered the output queue.

After reset the bucket RAM is cleared over ``NUM_SLOTS`` cycles (31 µs),
while every ready is low. A lane's ready is low only while it holds an arm
not yet taken. With all lanes, the cancel and an expiry drain busy, an arm
waits about 20 cycles at most (19 measured by ``make test-timer_wheel``). With
the 533-cycle tick that test measures no expiry later than its deadline tick.

In synthesis the wheel has no wide select left: the widest are the 704
occupancy bits read at five bucket numbers and the 16-way bank select of a
node RAM behind the eight-way row select of its macros. The critical loop is
the walk continuation, from the next RAM's read data through the write
bypass to the read address of the next and payload RAMs. The results are in
the synthesis notes (``syn/synth_unit.sh bru_timer_wheel``).

The builder arms a frame's timer when the frame leaves header insertion, with
the epoch the frame is sent under. Because the allocator sends the cancel
only when it frees the slot, and the builder drops its reference only after
the wheel has taken the arm, a timer armed by a retransmission that crossed
its ack is always cancelled.

``bru_rtt`` keeps SRTT in 1/8 µs and RTTVAR in 1/4 µs per destination in
flops. In whole microseconds the floors of the shifts would take RTTVAR to 0
and SRTT to the smallest sample whenever the jitter is under a microsecond.
The RTO would then equal the RTT, and every timer would fire just before its
ack. The fractions keep the mean of samples that alternate between two
floors. The timeout adds at least G (4 µs) to the SRTT rounded up, for the
arm's phase in its tick, the floor of the sample and ``READ_AHEAD_US``, the
lead of the read-ahead of resends, which is designed (design review rows 45
to 50) but not yet built. The lead is added to 4 RTTVAR as well, so that it still counts once the jitter
outgrows G.

Both updates are single sums with the shifts folded in, so one stage reads
and writes the state and samples of one destination may come back to back.
The next stage forms the timeout sum, saturated to 17 bits, and keeps it per
destination, and every destination's RTO is clamped again each cycle, so a
row write takes effect one cycle later. The loss monitor gets SRTT in whole
microseconds. Time is a
32-bit microsecond counter driven by a programmable prescaler.

Egress scheduling
-----------------

Each port's scheduler grants new frames to the destinations of that port by a
sliding-window deficit rule. The port keeps a history of its last 63 committed
frames, each as its destination and wire bytes, and the bytes each destination
holds in that history. A grant goes to the eligible destination whose bytes in
the history plus its next frame would exceed its weighted share of the history
plus that frame by the least. Deficit round robin cannot hold every destination
within one maximum frame of its weighted share over any 64 frames, because it
bunches a heavy destination's frames into the rounds the light ones skip, and
WF2Q+ misses it too, since it lets each destination's lag swing by about one
frame either way.

A frame enters the history when the splicer reports its cut with the real
length. A refused cut leaves no entry, and a retransmission makes none. An
entry leaves when the 64th frame after it enters. Shares are taken over the
backlogged destinations, which are those that are eligible apart from the cut
in flight and those with a cut in flight. A destination held by its intake
bucket is left out. Its weight would otherwise go to the others in equal
parts rather than by weight, and a heavy destination would fall short of its
share while a stalled server's resends keep that bucket negative. With
``B`` a destination's bytes in the history, ``H`` the bytes of the history and
of the cuts in flight, ``f`` its next frame, ``w`` its weight and ``W`` the
weight sum of the backlogged destinations, the excess is::

    E = (B + f) * W - (max(H, S) + f) * w

This is the byte excess over the share times ``W``, which is common to every
destination, so the order needs no divide. The smallest excess wins, and a tie
goes to the lowest destination number. Weights are integers from 1 to 255, and
control refuses a zero weight. A weight commit or a change of the backlogged
set applies to the whole history at the next decision.

Three terms go beyond the history itself:

- A cut in flight counts in ``H`` at its destination's last frame length from
  the grant to its cut result. Grants of small frames come faster than cut
  results, and without it each decision would miss the frames granted just
  before it.
- ``S`` is what the port has sent since the destination's last frame. A light
  destination holds less than a frame of share in 63 frames (at weights 255:1
  its share is a quarter of a frame), so on the history alone its excess never
  becomes the least and it is never granted. ``S`` takes over once it is longer
  than the history, so the excess of a waiting destination falls by ``w`` for
  every byte the port sends. It saturates at 2^27 bytes, which covers a
  maximum frame times the largest weight sum.
- The next frame is the destination's last frame on the port. Before its
  first frame it is the port's last frame (a maximum frame after reset), so a
  destination that starts late is not held back by a maximum-frame estimate.

Retransmitted bytes no longer count against a destination, as they did in the
WF2Q+ tags. The history holds only the frames the scheduler grants, and
retransmissions are paced by their own share.

The rule remembers nothing older than the history. With the same destinations
backlogged its grants settle into a pattern that repeats every 64 frames, so
each long-run share is rounded to a whole number of frames per 64, and the
rounding falls on the heaviest destination. At 2:1:1:1 it gets 25 frames of 64
(39.06%) against its 40%, and the light ones 13 each. The window bound holds,
but a heavy destination that offers a little more than its share builds a
backlog faster than the light ones (README known issues). A carry of the share
that leaving frames take with them would remove the rounding. It is not built.

A destination is eligible when one of its streams is frame-ready, its window
and quota have room, its server address is resolved, it is enabled and
neither dead nor halted, it has no cut in flight and its intake bucket is not
negative. A grant reserves queue space for a maximum frame. The splicer
reports the real length, and the scheduler keeps at most one cut in flight per
destination. Each new-frame queue holds at least two maximum frames.

For a port change the scheduler reports a destination busy from its grant
until the builder returns the queue credit of the frame, because the payload
words reach the builder before the descriptor that names their destination.
A queue of the destinations of cut frames, in the order of the cut results,
names the frame of each credit. The builder reports the frame from its
descriptor until it has left, so the two bits overlap.

Decision pipeline
~~~~~~~~~~~~~~~~~

The history is a ring of 64 entries in flops, one of them always free. A cut
result writes its entry and, once 63 are held, reads the oldest one in the same
cycle, so the destination sums and the history total take the entering and the
leaving frame in one update. The oldest entry is read into a register a cycle
ahead, which keeps the ring's 64-way select off the path into the sums. The
sums are 20 bits (64 maximum frames and the cuts in flight). A 32-bit run
total counts every frame of the port and wraps, and each destination keeps its
value after its last frame, so ``S`` is one subtraction. The weight sums are
13 bits (32 weights of up to 255), each a balanced adder tree of five levels,
registered after the third and at the root, so each takes two cycles from its
inputs.

A decision is a sweep over the port's destinations in eight lanes of four, one
destination per lane per cycle. The sweep takes ``H``, the run total and ``W``
in its first round and carries them with its destinations. Each lane has one
stage per step: read the destination, form ``B + f`` and ``S``, form
``S + f`` and ``H + f`` beside the compare of ``S`` and ``H``, take the
larger and form half products with the two halves of ``W`` and of ``w``,
add the halves into the products of ``B + f`` by ``W`` and of the window by
``w`` (20 x 13 and 28 x 8 bits), subtract, and keep the lane's smallest
excess. Each product thus takes two stages, because neither fits in one
cycle at the slow corner. A tree of three compare stages then picks among the
lanes. The products drop their two low bits and the
second saturates at 31 bits, so the subtraction and the compares are 32 bits
wide and an excess moves by less than four units of ``1/W`` byte. A sweep
takes 13 cycles, and sweeps follow each other every four cycles.

The last result is held for the grant until the next sweep replaces it. A
grant uses it up. A cut result, and the cut-in-flight amount a cycle after a
grant, abort the running sweep and drop the held result, so a decision never
mixes sums from before and after a change. The winner is checked against the
current eligibility, the port bucket and the queue credit when it is granted.
A change of the backlogged set, the eligible set or a weight reaches the
decision within 24 cycles. Grants of one port come no faster than one per
minimum frame, which is 28 cycles at 25 Gb/s, and a decision takes 14 cycles
after the grant before it.

The one cut in flight per destination still limits the rule at the smallest
frames. When a destination's cut takes longer than a frame time, it cannot
take two frames in a row, and ``make test-sched`` measures a worst 64-frame
window of 227 wire bytes off the share against a frame of 162 at 64-byte
payloads with cut results within 20 cycles. The bound is stated for the frames
of the fairness target, 1,290 and 1,498 wire bytes, where a frame takes 255
cycles or more at 25 Gb/s.

Buckets
~~~~~~~

The port token bucket paces every frame to the port rate, counting preamble,
FCS and gap. A grant takes the destination's last wire length from it, the
cut result settles the difference, and a retransmission may take it one frame
negative. The port's retransmit share (``RETX_SHARE``) is kept in the builder,
which takes a retransmission ahead of new frames while that bucket has credit.

Each destination has three buckets, all filled on the microsecond tick and
full at session start:

- the intake bucket, in wire bytes, at the effective intake rate from the
  loss monitor (``s_dest_intake_rate``), up to ``INTAKE.BURST``, charged with
  every cut result and every pop;
- the rate bucket, in wire bytes, at ``RETX_RATE``, up to one maximum frame,
  charged with every pop;
- the part bucket, which holds the destination's part of the port's
  retransmit share.

The port's share is divided among the port's enabled destinations by weight.
With ``S`` the share in bytes per microsecond (``RETX_SHARE / 256`` of the
port rate) and ``V`` the weight sum of the enabled destinations, a
destination's part is ``S * w / V`` and its depth one maximum frame of it
(``9,038 * w / V``). The level is kept in units of ``1/V`` byte, so the fill
is ``S * w``, the depth ``9,038 * w`` and a pop's charge its wire bytes times
``V``, and nothing is divided. When ``V`` changes, every part of the port
keeps its level in these units, which scales it in bytes by the old sum over
the new. One engine steps through the destinations one per cycle and works
out the fills and depths in two stages. The fill's 20 x 8 product is formed
as two half products in the first, beside the depth, and added in the
second, which writes the row. A
destination whose row was just written goes first, and the part ticks wait
the three cycles until its new values are in, so a session start never meets
the fill of an old weight. The pop's charge is one 14 x 13-bit product, in the
cycle after the pop.

Parts alone would be a hard cap. A destination of weight 1 beside one of 255
would resend at 1.2 bytes per µs at the reset values, and one busy
destination among 16 enabled ones would get a sixteenth of the share however
idle the others are. The port therefore keeps a spare bucket as well: the
whole share, up to one maximum frame, less every pop of the port. While it is
full the share is going unused, and an expired frame whose part is spent may
pop from it. Such a pop is not charged to the part, and every pop, however it
was allowed, is charged to the spare. Each destination keeps its own part
whatever the others do, and the share that no destination uses goes to
whoever pops next.

We divide over the enabled destinations and not over the backlogged ones. A
destination whose streams have run dry has no weight among the backlogged, so
its last lost frame would earn no credit and never be resent, and ``base``
would stay held. Dividing at all keeps one destination from spending the
credit another's resend needs: a stalled server's expired frames are popped at
its part and from the spare, so the builder's share bucket keeps credit for
the other destinations' resends, which then leave ahead of new frames. Note
that the part follows the weight, not the traffic. A stalled destination of a
high weight keeps its part in use, and the others then get only their own
parts.

``RETX_RATE`` caps a destination's pops of every kind, whatever its part. At
the reset value (3,125, a 25 Gb/s port) it caps nothing.

A session that the tracker takes after a failover or restart fills the intake
bucket again (``s_refill_*``), two cycles after the pulse, which follows the
take by one cycle. A pop of the cycle of the pulse belongs to the old session
and is not charged to the intake bucket, and one of the take cycle is charged
just before the fill and so leaves no trace in the new session.

The intake and rate buckets are 18-bit signed levels, the parts 32-bit ones
and the spare a 26-bit one in 1/256 byte, in flops, with one adder each, and
each takes one change per cycle. A pop goes first because it is a pulse, the
tick waits behind it, and a cut charge waits behind both in a queue. Pops of
one port come no faster than its retransmit queue drains, so the tick waits a
few cycles at most, and the checker asserts that no tick is lost.

Pop gating
~~~~~~~~~~

The retransmit pump does not wait for a grant. Instead each scheduler drives
``m_dest_pop_allow``, the top level ORs the four vectors, and the window
tracker holds the pops of every destination whose bit is low. The pump skips
held destinations, so one destination's empty bucket never delays another's
pops. A destination's bit depends on its own buckets and the port's spare,
never on a grant, a cut or another destination's buckets.

- The pop of an expired frame goes while the intake and rate buckets are above
  minus one maximum frame (-9,038) and the part is above minus its depth or
  the spare is full.
- A replay pop needs the intake and rate buckets at zero or above. It is not
  gated by the part, and it is not charged to it.

A destination whose intake credit its own grants have spent therefore still
resends at once, and its new frames, which need the intake bucket at zero or
above, repay the overdraft. New frames cannot starve behind pops, because due
frames are bounded by the window and pops by the buckets. A replay is paced to
the standby's intake and ``RETX_RATE``, as it was before the parts, since a
full window replayed at a part of the share (79 bytes per µs for one of four
destinations) would take tens of milliseconds. While it runs, the replayed
frames use the builder's share bucket like any other retransmission.

The part may go only its own depth below zero, not a maximum frame. With a
full maximum frame a stalled destination's first expiries would pop its
depth, a maximum frame and one frame more in one burst, about 12,800 bytes at
four equal weights, which takes the builder's share bucket (9,038 deep) below
zero and holds the other destinations' resends behind new frames for about
12 µs at 25 Gb/s. With its own depth the burst is two depths and one frame,
plus the pops the tracker has already taken when the gate closes (up to
four). Those four can take the builder's bucket below zero at the onset of a
stall, since the pump reads the gate before the scheduler sees its pops, and
closing that gap needs the tracker to hold a destination from its own pick.

The tracker's pump picks a destination before it reads the frame, so the
scheduler cannot see whether the next pop is a replay. It keeps a replay flag
per destination from the pops it sees instead. A replay mark clears the retry
count of every frame it marks and an expiry raises it, so a pop with a retry
count of zero is a replay pop. The flag is set by a session refill and by a
replay pop, and cleared by a pop with a nonzero retry count. A second flag
per destination is set by each expiry that the tracker counts
(``m_stat_expiry``) and cleared by the next pop with a nonzero retry count
and by a session start or refill. The gate applies the replay rule while the
replay flag is set and the expiry flag is clear, and the expired rule
otherwise. The tracker counts an expiry in the cycle it sets the due bit, and
its pump cannot pop that frame before the bit is set, so the expiry reaches
the scheduler before the pop. A replayed frame lost again is therefore popped
under the expired rule at once, and the replay around it keeps to the
standby's intake. The first replay pop after an expired one is still gated as
an expired frame and may overdraw the intake bucket by one frame, which the
next replay pops wait out.

A pop is registered with its wire length (length plus 98), its part charge is
multiplied in the next cycle and taken in the one after, and the bit follows
the charged levels from the fourth cycle after the pop. The bit is low in the
three cycles between. Pops that slip through while the gate closes overdraw
the buckets further, and the fills pay them back like any other overdraft.

Packet builder
--------------

The builder takes whole frames from the retransmit queue, the new-frame queue
and the control queue (ARP), at frame boundaries. It serves retransmissions
first while the port's retransmit bucket (the guaranteed share) has credit,
and new frames first otherwise. It builds the Ethernet, IPv4 (identification
counter, DF set, header checksum), UDP and transport headers from the
descriptor, the destination's epoch and the address entry of that epoch, and
the port's own addresses. The UDP checksum is the stored payload sum plus the
pseudo-header and the header fields, so a frame sent to a standby still gets
a correct checksum. Header words are prepared while the previous frame's
payload leaves, so frames go out back to back at 64 bits per cycle.

The next frame is chosen (issued) in the cycle after the previous one is
launched into header insertion, and its address lookups and static sums start
then. It is launched in turn when the frame on the wire has 10 beats left to
hand to the MAC. A retransmission leaves its queue at issue. A new frame's
descriptor is only read at issue and leaves its queue at launch, and until
then the chosen new frame yields to a retransmission offered with share
credit, which is issued in the next cycle. A resend therefore waits for at
most the frame on the wire and a frame already launched (``make
test-builder``, retransmit latency phase). The 10 beats cover insertion and
the four cycles from a withdrawn choice to the retransmission's sums, so a
withdraw never idles the wire. New frames keep their queue order, and they
cannot starve because a retransmission wins only while the bucket has credit.

Every frame, first copy or retransmission, carries the destination's epoch
at the frame's issue and goes to the address of that epoch's entry. The
builder reads the epoch and the entry in the same cycle (issue), when it
chooses the frame, and base and time later, when the frame is launched into
insertion. The two entries (IP address and MAC) of a destination sit in RAMs
indexed by destination, one pair per parity. The IP addresses and the one UDP
port per destination come from the row writes. The MACs are written only by
the updates of ``bru_arp``, each of which names its IP address and is written
into the entries holding that address one cycle later. The updates read a
second copy of the IP addresses, because they are pulses and cannot wait for
the issue read, and a row write of the same cycle is forwarded around that
copy. A retransmission popped under an older epoch than the one at its issue
is discarded, because the replay mark has already marked that frame again. Such
a frame passes header insertion without waiting for the end of the frame on
the wire, and its read reference is dropped at once, since all its words are
already in the retransmit queue. The words are drained beside the frames
being sent, one per cycle, and only a later retransmission waits for the
drain, so discards found at issue never idle the port (``make test-builder``,
discard phase).
Every sent frame drops its slot reference after its last beat, which follows
the acceptance of its arm.

The builder decodes an ended flag per destination from the window tracker's
state (``s_dest_state``), set in DRAINING and DISABLED. It reads the flag
twice, at issue together with the epoch and the address entries, and at
launch beside base. A frame whose flag is set at either read is discarded,
first copies and retransmissions alike. The state comes from the tracker's
registers through its encoder, and each builder decodes the flag and selects
one of 32 in the issue cycle, beside the epoch select.

A retransmission found ended at issue is handled like one of an old epoch. It
is launched without waiting for the end of the frame on the wire, and its
words are drained beside the frames being sent. A first copy found ended at
issue or at launch is launched at its turn. Its words are then taken from the
queue without reaching the MAC, one per cycle, once the new frame in progress
has taken its own, and no new frame starts before they are gone. Its queue
credit is returned as for a sent frame, its slot reference is dropped and it
leaves the queued count. A discarded frame drops its reference when its job
reaches the engine, gets no arm and takes no IPv4 identification.

A stop with first copies of the destination queued idles the port while
they are skipped. Long frames cost one cycle per payload word, because the
next frame is issued and launched while the words are skipped, and short
frames about five cycles each, from one issue to the next (``make
test-builder``, ended session phase: 132 cycles for three 1,400-byte frames,
111 cycles for 23 frames of 64 bytes). A full queue of 576 words therefore
costs about 1.1 µs. A failover or restart changes the epoch but never makes
the state DRAINING or DISABLED, so a first copy queued across it is still
sent (``make test-builder``, failover and restart phases).

Base is read at launch, which can come a maximum frame or a held ``tready``
after the issue, so the session can end in between. The flag of the launch
read sits in the launch cycle next to the base multiplexer, and it is ORed
with the flag of the issue into one register that joins the discard decision
of the insertion stage. That register is read only with a launched frame, so
it needs no reset. A frame discarded at launch takes the same path as one
found ended at issue. A retransmission discarded at launch was charged to the
share at its issue, like one of an old epoch. Sampling base at issue instead
would need a second base per frame, because the check of a retransmission
against an ack received during its read must use base at insertion.

A retransmission found stale only at launch was launched at 10 beats left
like a frame that is sent, so its drain cannot run beside the frame on the
wire. The next retransmission waits for that drain, one cycle per payload
word and up to 280 cycles, and for about two more cycles, because the next
frame is issued only after the discarded launch. The wire idles meanwhile
unless the frame issued next is a new frame. This happens only when the
session of the resend's destination ends while the resend waits for launch,
so we accept the loss.

The tracker keeps a destination DRAINING until its window is empty and it
holds no slot, and it refuses an enabling commit meanwhile. Every frame in
the builder holds a reference on its slot, a first copy from its record and
a retransmission from its pop, until it has been sent or its discard has
reached the engine. The destination of a waiting frame therefore never reaches DISABLED, and no
session of it starts while the frame waits. A frame that finds its
destination neither DRAINING nor DISABLED at launch leaves with the epoch,
address entry and base of the session it was cut in. The read at issue is
not needed for that. It lets a retransmission be discarded early, and it
keeps a frame that meets an ended session at issue from being sent if the
state changed back before launch. The checker asserts that no frame at
issue, in the choice stage or in the insertion stage finds its destination
DISABLED (``a_waiting_dest_not_disabled``), which would break the drain
rule.

The tracker's state changes in the cycle after the commit that ends a
session, so a frame launched in the commit cycle or earlier is sent under
the ended session's epoch with the session's base, and the drain waits for
its reference like any other. The builder has no port enable, so the frames
left in a disabled port's queues are still issued, and those of an ended
destination are discarded. A disabled port holds a drain only while its
``tready`` is held, like an enabled one.

The transport header carries type, flags, destination, epoch, stream, retry
count, sequence number, ``base``, event number, fragment offset, payload
length and a microsecond timestamp.

The new-frame queue holds two maximum frames, 576 payload words and 32
descriptors. The sizing works as follows at the maximum payload of 8,940
bytes (280 payload words) on a 25 Gb/s port:

- A maximum frame takes (8,940 + 98) × 8 bits / 25 Gb/s = 2.89 µs, or 1,541
  cycles, on the wire.
- Frames are stored whole before they start, so one frame must wait whole
  behind the one being sent. The scheduler reserves 281 queue words (payload
  and descriptor) for a grant, and two reservations take 562 of the 576.
- The sent frame's words return to the scheduler when its last word leaves
  the queue. The next cut then needs about 5 cycles to be granted, up to 843
  cycles while the splicer finishes maximum frames of the other three ports,
  about 10 cycles of slot and sequence reservation and 281 cycles to write the
  frame, about 1,140 cycles (2.14 µs) in all.
- That is less than the 1,541 cycles of the frame waiting behind, so the port
  stays busy with maximum frames, and a maximum frame queued behind another
  never stalls it. One maximum frame of queue would leave the port idle for
  the whole refill of every frame.
- At 10 Gb/s the waiting frame lasts 7.2 µs. With minimum payloads the 32
  descriptors last 1.66 µs at 25 Gb/s.

Receive path
------------

The RX parser keeps TREADY high outside reset and never waits on the transmit
or memory side. It checks Ethernet address and type, IPv4 version, length,
header checksum and fragmentation, UDP port and checksum, and the MAC's error
flag. Acks are short, so they are buffered whole and released only after
their checksum has passed. The source filter accepts an ack only from the
destination's current server address. Acks go to a FIFO per port that drops
and counts on overflow, which is safe because acks are cumulative. ARP goes
to ``bru_arp``. Anything else is junk, dropped and counted, and ARP requests
that need an answer are rate limited.

Loss monitor and failover
-------------------------

The loss monitor keeps a smoothed loss rate per destination from
transmissions and expiries, with shifts only. When the rate crosses the
backoff threshold, the destination's intake rate is halved, at most once per
SRTT, and it recovers additively. Scattered single losses stay below the
threshold, so 1% random loss keeps full rate.

The monitor is split by how often each part of the state changes:

- The loss average stays per destination (``bru_loss_monitor_average``): a
  16-bit rate, a count of waiting transmissions and a bit for a waiting
  expiry, with one subtract and one add. The specification applies one sample
  per destination and cycle, a waiting expiry first, and the rate depends on
  that order, so the samples of different destinations cannot share an adder
  without changing the result. Up to four builders and the expiry path can
  report in one cycle. A destination sends at most one frame per 18 cycles on
  its port and expiries come at most one per cycle, so the counts stay small.
- The dead threshold is compared per destination in every cycle, because a
  rate that hovers at the threshold can touch it for a few cycles only.
- Everything that changes at microsecond ticks is shared
  (``bru_loss_monitor_step``). The row's rate, backoff threshold and
  ``RTO.MIN`` sit in one RAM and the ticks since the last step in another,
  both ``bru_ram_1r1w`` of ``NUM_DESTS`` words. The effective rate and four
  bits per destination (backed off, tick pending, period restart, rate
  restore) stay in flip-flops. A scan visits one destination per cycle in a
  fixed round. It reads both RAMs in the first cycle, the flip-flops, the
  SRTT and the high byte of the loss rate in the second, where it also
  prepares the halved and the raised rate, and it decides the step and writes
  back in the third.

A tick sets the pending-tick bit of every destination, and the visit that
finds it set takes the step that is due, if any. A round takes ``NUM_DESTS``
cycles, so a step reaches the effective rate within 36 cycles of the tick, and
ticks must come at least ``NUM_DESTS + 2`` cycles apart (533 at the reference
clock). The step checker asserts the spacing. Each piece of state has one
writer per cause: a take or a session start clears it, a row write loads the
row fields and may lower the rate, a rate restore follows a take, and the
visit writes the step. In that order of priority they meet in one cycle. A take or a row write of the destination in
any of the three cycles of its visit makes the visit stale, and the visit then
writes nothing, so no forwarding is needed. A tick that meets a visit stays
pending for the next round, and a clear drops it, because the period starts
again. A clear sets the period-restart bit instead of writing the period
RAM, and the next visit counts from zero.

The effective rate leaves the unit for all destinations at once and a row
write compares it, so it stays in flip-flops. A take returns it to the row's
rate, which is read from the row RAM in the cycle after the take (the scan's
read of that cycle is given up and its visit is stale) and written in the
cycle after that. A row write of the destination in between writes the rate
itself. The RAMs hold 1,280 and 512 bits, below the flip-flop limit of
``bru_ram_1r1w``, and are built as macros (``FORCE_MACRO``). In flip-flops
the same fields, with their write enables and 32-way read selects, left the
unit at about three quarters of its earlier size (syn/README.rst).

A destination whose frame reaches the retry limit, or whose loss rate
reaches the dead threshold, fails over. Dead reports carry the epoch. The
monitor counts each destination's epoch itself, loaded from the row at a
session start and incremented at each take it makes. The tracker changes its
epoch at exactly these events, so the monitor's copy never waits on the
tracker's outputs. The monitor accepts one report per destination and epoch,
for an ACTIVE or STANDBY destination at its current epoch, and sets a lock
bit that the next take or session start clears, so a second report that
arrives before the tracker has changed state is dropped as well. With a
standby, the monitor queues a replay mark for the tracker, and without one a
halt. Replays and halts of several destinations wait in pending bits and go
out one per cycle in round-robin order, and the failover events one per
cycle from a waiting bit per destination. A halt still waiting when a replay
of its destination is taken belongs to the old epoch and is dropped.

When the tracker accepts the replay, it increments the epoch and holds cuts
and pops until the mark ends. In the same cycle the monitor clears the loss
rate, and two cycles later the intake rate is back at the row's rate. One
cycle after the take it pulses
the session to ``bru_rtt`` (the RTT estimate is cleared) and to the
schedulers (the intake bucket is filled), and the failover to ``bru_ctrl``.
All three pulses are registered, so no path runs from the tracker's ready
through the monitor into those units. ``bru_ctrl`` swaps the standby address
into the row a few cycles later and writes the row to the units.

Address switch
~~~~~~~~~~~~~~

The epoch comes to the builders from the tracker and the server address from
the row writes of ``bru_ctrl``, so the two would change a few cycles apart.
Every frame must leave with both of the old session or both of the new one. A
frame that takes the new epoch to the old server restarts the session there,
and one that takes the old epoch to the new server starts a session that the
new epoch then restarts, and in either case a live server can deliver frames
twice. We make the pairing structural instead of ordering the two updates.

- Each builder holds two address entries per destination (IP address and
  MAC), and a frame uses the entry selected by the low bit of the epoch it is
  sent under. The builder reads the epoch and the entry in one pipeline stage
  (issue), so each frame carries the epoch and the address of one entry.
- A row write loads the entry of the current epoch with the SERVER address
  and the other entry with the STANDBY address (when ``STANDBY_VALID`` is
  set). A session start takes the parity of the row's ``EPOCH``.
- ``bru_arp`` sends a MAC with the IP address it belongs to, for server and
  standby addresses alike, and the builder writes it into the entry of the
  destination that holds that IP address.
- A failover takes effect in the builders in the cycle the epoch changes,
  because the new parity selects the entry that already holds the standby
  address. The later swapped row leaves it unchanged.
- ``bru_ctrl`` gives a waiting swap priority over a waiting commit, and every
  row of the destination that it writes to the units after the tracker has
  taken the replay carries the swapped address, also one whose commit started
  before. So no row write can put the old server back under the new epoch.

A retransmission popped before the take still leaves under the old epoch to
the old server, and the builder discards it when it finds its epoch old. The
tracker holds the pops of an unresolved destination, as the schedulers hold
its grants, so a replay never goes to a MAC that is not known. When the
standby's MAC is not known at the take, first copies still queued leave to
the entry's stale MAC and are lost. Their timers are armed as usual, so they
are resent once the MAC is known.

Restart of a halted destination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit with ``ENABLE`` set on a HALTED destination restarts it at the
row's SERVER address. ``bru_ctrl`` flags that row write as a restart. The
builders load the new address into the entry of the next epoch and keep the
current entry, so frames of the old epoch still go to the old server. The
loss monitor takes the flagged write as a restart request and queues a replay
mark, and a restart replaces a failover still waiting for the same
destination. A failover already offered to the tracker goes first, and the
monitor drops the flagged row because its parity names the epoch that the
failover takes. ``bru_ctrl`` writes the row again after that failover's
pulse. When the tracker takes the mark, it increments the epoch and
clears the halt, the builders switch entries with the epoch, and the monitor
resets the loss rate, the RTT estimate and the intake rate and bucket, as for
a failover. The mark resends the whole window from ``base`` to the new server,
and the destination becomes ACTIVE when it ends. A restart is not counted as
a failover, sends no swap to ``bru_ctrl`` and leaves the standby as committed.
The restart stays outstanding in ``bru_ctrl`` until the monitor answers it,
with a pulse one cycle after the take of the restart, or with a refusal when a
flagged row finds the destination out of HALTED (a commit judged on a state a
few cycles old). Neither answer depends on how long the destination shows
any state, so a mark that halts again at once still ends the restart.
A destination that halted because a frame has no copy halts again when the
mark reaches that frame. Clearing ``ENABLE`` drops a waiting restart or
failover, as it drops a waiting halt.

The replay mark walks ``[base, next)`` as latched when it was accepted, four
entries per cycle, and turns every entry in flight or acknowledged into one in
flight with its due bit set and its retries cleared. When it completes, pops
resume and the pump resends the whole unacknowledged window to the standby in
sequence order. The header's ``base`` tells the standby where its session
starts. Acks of the old server are dropped by the source filter and by the
epoch check, and expiries of the old epoch by the tracker. A frame whose first
copy was still queued at the failover is marked like any other, and its
first-copy reference keeps the slot until that copy has left. A destination with no standby left halts, keeps its frames and
raises an interrupt until software restarts it with a new server.

Control
-------

The AXI4-Lite port holds global, port, stream and destination registers,
statistics and interrupts. Stream and destination rows are written into
shadow copies and take effect on a commit bit. ``bru_ctrl`` broadcasts a
committed row once, and each unit keeps the fields it uses and applies them at
its own next frame boundary for that row. A destination moves to another port
only when it has no cut, read or queued frame left on the old one, which
keeps the retransmit queues' reservations consistent. The window region, the
slot size and the DRAM base change only while the destination or the block is
idle. ``bru_arp`` resolves and refreshes each destination's next-hop address
and answers requests for the port addresses, and a destination without a
resolved address is not scheduled. ``bru_stats`` keeps its counters in RAM with
banked read-modify-write updates and latches the high half of a 64-bit counter
on a read of the low half. The interrupt output is the OR of the masked sticky
status bits.

``bru_arp`` holds the server and standby address of every destination as a
pair of entries, 64 in all. Flip-flops keep only what is needed for all
entries at once: the IPv4 address, state and flags of each entry and the port
of each destination, for the reply compare and for row writes. The timers and
attempt counts are in one RAM, the MACs in two (one per side of the pair) and
the pair addresses in two more copies, read by row writes and by requests. All
of them sit behind ``bru_ram_1r1w`` and are built from register file macros. A
pointer walks the entries one per cycle. It reads the timer, compares the
deadline and acts two cycles later, sending requests, repeats and refreshes
and declaring failures. Deadlines are kept in microseconds. An action on an
entry that a row write or a reply touches in those two cycles is dropped and
taken again a round later.

A reply is compared with all entries at once, so received ARP frames never
queue behind the walk. The reply MAC is parked in one of 64 reply slots (a
sixth RAM), and the matching entries are marked with the slot number. At its
next visit the walk copies the MAC into the entry and restarts the refresh
timer, so the refresh still falls within the millisecond after the reply. The
slots are taken in turn. A static MAC of a row write goes straight to its MAC
RAM, and a walk copy into the same RAM in that cycle waits a round. A failover
commit swaps the roles of the two entries of the pair instead of copying the
MAC.

A walk visit can be put off by a round or more (an entry touched by a row
write or a reply, or a copy that meets a static MAC write), so the slot
hand-out does not rely on the rate of replies. The table gives room for a
reply only while no entry still points to the next slot and no other reply is
on its way to a slot, and the intake of ``bru_arp`` lets a held reply through
only with that room. One reply is in flight at a time, so the unit takes at
most one matching reply every four cycles. Requests never wait for it. Each parser
hands frames over through a valid/ready register of one frame. The unit takes
a frame within four cycles unless the port's held frame is a reply waiting for
room, and a parser whose register is still full drops the next ARP frame
without a count, so the receive path never waits. ARP recovers from the drop
because requests are repeated.

The checkers assert the hand-off on both sides: the parser holds its frame
until it is taken and loads a new one only into a free or departing register,
a reply enters the table only with room, and no reply slot is written while an
entry still points to it. The ``reply_rate`` case of ``make test-arp`` hands
replies over back to back on all four ports, then wraps the 64 slots with 90
replies while back-to-back row writes with static MACs hold off the walk.
Before the room check was added, the second part stopped on the slot check.

Each port has one request slot and one answer slot, and an answer that finds
its slot full is dropped and counted rather than waited for, so the receive
path never waits on transmission. Each entry has a pending bit, set when its
MAC becomes known or changes and, while it is known, after every commit of
its row. The walk sends the MAC of a pending entry with its IP address to the
builders when it visits the entry, server and standby entries alike, because
a row write moves an IP address between the builders' two entries without
its MAC. The unit raises a destination's resolved bit only after the server
entry's MAC has gone out. A failover
commit that moves a known standby address into the server fields keeps the
destination resolved, so the replay is not held up by ARP.

Failover pulses from the loss monitor are always taken. Each sets a pending
bit of its destination, and the commit engine swaps the pending rows one at a
time between commits and writes each swapped row to the units, so a burst of
failovers never stalls the monitor. The engine also refuses the two settings
that would break a session or a stream: a session start with the epoch of the
session before it, and a stream quota too small to hold one frame besides the
skid and the hysteresis.

Flow control and deadlock rules
-------------------------------

- The receive path never waits on the transmit or memory paths.
- RREADY and the ack FIFOs never hold off. Overflow is counted.
- The frame-state pipeline and the wheel reserve room for their outputs
  before they accept work.
- The splicer reserves all space for a frame before it moves any data.
- The DRAM write buffer drains on its own, so a slow write path slows new data
  but never blocks retransmissions or acks.
- A retransmission read reserves its reorder space and its port queue space
  when it is issued.

Ordering
--------

Sequence numbers are given out in cut order per destination, and a stream's
frames are cut in event order, so a stream's frames arrive at its server in
sequence order. When a stream moves to another destination, order across the
two servers is given by the event number. After a failover the standby
receives the window again from ``base``. Frames that the dead server had
already delivered may reach the application twice, once from each server,
and the event number and fragment offset let it drop them.

Selective repeat needs a frame or ack to leave the network before it lags the
newest frame by half the sequence space, 2^31 frames. The block's window is
at most 4,096 frames, so this is many minutes of traffic.

Reset
-----

There is one clock and one reset. While ``rst`` is high every ready and valid
output is low, XOFF is all ones and the interrupt is low. After reset every
stream and destination is disabled, and the allocator fills its free list
before it grants the first slot. The DRAM controller and the MACs must be
reset with the block, and a response to a transaction the block did not issue
is dropped and flagged.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - path
     - capacity
     - load
   * - internal datapath, 256 bits at 533 MHz
     - 136.4 Gb/s
     - 100 Gb/s of payload, 2.3% metadata, about 1% retransmissions
   * - each MAC port, 64 bits at 533 MHz
     - 34.1 Gb/s
     - 25 Gb/s line
   * - DRAM write
     - 136 Gb/s
     - about 103 Gb/s
   * - DRAM read, 16 bursts outstanding
     - 136 Gb/s
     - retransmissions and replay
   * - frame-state pipeline, one word per cycle
     - 533 M operations/s
     - 8.5 M records/s, and acks at 8.5 M/s as one word operation each, or up
       to 17 when a hole sits behind the trigger, so at most about 160 M/s
   * - splicer
     - 533 M words/s
     - about 71%

- Goodput. A frame costs 98 bytes on the wire beyond its payload (preamble,
  Ethernet, IPv4, UDP, the 32-byte transport header, FCS and gap). An
  8,192-byte event makes five 1,400-byte frames and one of 1,192, so 8,192
  payload bytes take 8,780 wire bytes, which is 23.3 Gb/s of payload on a
  25 Gb/s port. With 1% retransmission about 23.1 Gb/s is left against the
  22.5 Gb/s target, so scheduling and pacing may cost at most 2.5% of the
  port.
- Splicer. A 1,400-byte frame takes 45 cycles (44 payload words and the
  descriptor) and a 1,192-byte frame 39, 44 on average. Four ports at 25 Gb/s
  need about 8.5 M frames/s, which is 71% of the splicer.
- Retransmit latency. The read is issued at expiry, not at a grant. Expiry
  processing takes about 0.1 µs, an AR waits for at most one write burst
  (0.1 µs), the DRAM model adds up to 0.4 µs and the burst 0.1 µs, and the
  builder then waits for at most one frame in progress (0.48 µs at 25 Gb/s,
  1.2 µs at 10 Gb/s with 1,400-byte frames). That gives about 1.2 µs at
  25 Gb/s and 1.9 µs at 10 Gb/s against 2 µs.
- Window. With 1% loss a hole holds ``base`` for an RTO plus an RTT plus a
  resend latency. A resend that is lost again (1% of resends) holds it for
  three RTOs with backoff plus the RTT plus two resend latencies. A
  destination's window must cover its rate times that time, or sending stops
  each time. 4,096 frames of 1,400 bytes (1,498 wire bytes) last 1,963 µs at
  25 Gb/s, so with RTO equal to RTT the goodput target holds up to an RTT of
  489 µs for one destination at the full rate (``goodput_loss_long`` runs at
  470 µs).
- Timer wheel. Arms, cancels and expiries come to about 0.05 operations per
  cycle at full load. A level-2 cascade moves up to about 2,200 nodes, spread
  over the 256 µs before they fall due.
- Fairness. The sliding-window deficit rule is built for the 64-frame bound
  on continuously backlogged destinations. ``make test-sched`` measures a
  worst window of 1,115 wire bytes at 3:1:1:1:1:1:1:1 and 1,077 at
  8:4:2:1:1:1:1:1 against 1,498, and ``make test-sched_fairness`` and the
  top-level fairness test measure it as well.
- Timing. At the slow corner a 32-bit add takes 1.1 ns of the 1.875 ns
  period, so a stage holds at most one such add or compare. The 256-bit
  one's-complement sums, the byte rotator and wide priority encoders take two
  stages. There is no divide. The scheduler multiplies (20 x 13, 28 x 8,
  20 x 8 and 14 x 13 bits), and a 16 x 16 multiply takes 1.5 ns, so each
  product has a stage of its own. The 20 x 13, 28 x 8 and 20 x 8 products
  still missed the period in synthesis, so each is formed as two half
  products in one stage and added in the next.

Verification
------------

Unit tests run for the units with the most state, and top-level tests drive
the whole block with link sources that honour XOFF after a set reaction time,
an AXI4 DRAM model with random latency, backpressure, out-of-order reads and
one bandwidth budget for reads and writes, per-port network models that drop,
duplicate, reorder, delay and corrupt frames, and 32 server models that
reassemble events, discard duplicates and ack with configurable delay, loss or
silence. A transaction-level reference model gives the expected frames and
bytes, and tshark decodes the pcap of every transmitted frame. Two Murphi
models check the protocol before the RTL: the message model (sender, lossy
network, servers, failover) and the frame-state pipeline model, cycle by
cycle. Their sizes, results and the rules they fixed are in the model notes.
