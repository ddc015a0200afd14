Design review
=============

The plan was reviewed against the requirements before design work started.
Each fault below was shown with a concrete case worked through the plan, and
the plan was changed for every one. The last column names the test or model
run that covers the case. A row marked "not yet covered" stays in the README's
known-issues list until the named test lands.

.. list-table:: Faults found in the plan
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Two operations on frames in different frame-state words of one due
       group (two expiries, or a pop and an expiry) pass through the pipeline
       back to back. The younger reads the group word before the older writes
       it and writes back a stale word, so a due bit is lost. The frame then
       has neither timer nor due bit, ``base`` sticks and no dead report comes.
     - high, hang
     - The pipeline forwards the due group word and the summary bit on a
       group match, besides the frame-state word on a word match.
     - Pipeline model: passes with the forwarding and fails with a lost due
       bit without it (``GROUP_FORWARD``). Window unit test, back-to-back
       expiries in one due group.
   * - 2
     - A bitmap covering the 64 frames after the cumulative point cannot
       acknowledge frames further beyond a hole. With an RTT above 64 frame
       times they all time out, about 18% of frames are resent at 1% loss,
       goodput falls near 19.5 Gb/s and the loss monitor may back off or kill
       a healthy server.
     - high, target
     - The ack carries the trigger and a bitmap for it and the 63 frames
       before it, besides the cumulative point. The window is sized for the
       rate times RTO plus RTT plus the retransmit latency.
     - Message model checks the anchored bitmap (window 2, bitmap 2). The
       top-level test ``goodput_loss`` (50 µs round trip, 1% loss) reports no
       spurious retransmission, but misses the goodput target (README).
   * - 3
     - Deficit round robin with weights 3:1:1:1:1:1:1:1 sends A, A, A, B to H.
       The 64 frames from an A hold 21 of A's frames against a share of 19.2,
       and equal weights with 1,400 and 1,192-byte frames miss by 1.1 frames.
     - high, target
     - Grants are ordered by virtual finish time (WF2Q+) with byte accounting
       per destination from the run-time weights.
     - Unit test ``sched_fairness`` with eight destinations, unequal weights
       and the frame mix of 8,192-byte events, checked over every 64-frame
       window. It fails: the worst window is 2,523 wire bytes off the share
       against one maximum frame, and the README lists the miss. WF2Q+ itself
       misses the bound measured this way.
   * - 4
     - A frame expires, its retransmission is popped, and then its late ack
       arrives. The cancel finds nothing, the builder re-arms the slot, the
       slot is freed with a live timer and the expiry later hits a newer
       frame at the same position.
     - medium
     - The allocator cancels the timer when it frees the slot, the builder
       drops its reference only after the arm is taken, and the tracker drops
       an expiry whose slot, state or epoch does not match.
     - Message model: acks cross retransmission reads, and a freed slot never
       has a timer or a read reference. Window unit case
       ``ack_while_read_in_flight``, allocator case
       ``case_ack_while_read_held`` with the assertion that no slot is handed
       out before its timer cancel is accepted, and the top-level test
       ``ack_during_read``.
   * - 5
     - A stream is moved from D1 to D2 in the middle of an event. The
       scheduler stops counting it for D1 while the splicer keeps it on D1
       until the event ends, so every cut is refused and the stream sits in
       XOFF.
     - high, hang
     - Ingress alone owns the binding, switches it at event start and
       publishes the ready vector per destination.
     - Ingress unit test, ``remap_mid_event``, and the top-level test
       ``remap_mid_event`` under traffic.
   * - 6
     - A destination moves from port 0 to port 1 with two retransmission
       reads in flight. The frames land in queue 1, where nothing reserved
       space, and queue 0's reservations are never returned, so port 0 stops
       retransmitting.
     - high, hang
     - The read tag carries the issuing port, and a port change waits until
       the destination has no cut, read or queued frame left.
     - Top-level test ``port_change_reads``.
   * - 7
     - Two frames of a dead server expire in adjacent cycles at the retry
       limit. The first fails over, the second's dead report is charged to the
       standby, and the destination halts although the standby is healthy.
       Old reads also reach the standby ahead of ``base``.
     - high
     - Timer nodes, expiries and dead reports carry the epoch, and those of an
       old epoch are dropped. Pops and dead reports wait for the replay mark,
       and the builder discards retransmissions popped under an old epoch.
     - Message model: failover with epochs, with late acks, frames, expiries
       and reads of the old epoch and a second dead report. Top-level tests
       ``failover_full_window`` and ``failover_twice``.
   * - 8
     - The payload size is raised from 1,400 to 8,000 bytes while a stream
       holds 1,400 bytes of an unfinished event. The splicer starts an
       8,000-byte frame and stops part way, which stops new data on every
       port. A payload larger than the slot also overwrites the next slot.
     - high
     - Each stream latches the payload size at event start for the ready test
       and the cut. Control refuses a payload size above the slot size less
       the metadata word.
     - Ingress unit test, ``payload_size_change``, the top-level test
       ``payload_change`` under traffic, and the refused setting in the
       control unit test.
   * - 9
     - A write ends in SLVERR. The frame is later lost, expires and is read
       back, and the read returns the slot's previous frame with a valid
       checksum, which is sent under the new frame's header.
     - high, corruption
     - Frames stay in the write buffer until OKAY and are retried, a frame
       that keeps failing is marked as having no copy, and the metadata word
       (destination, epoch, sequence number) is checked on every read return.
     - Memory interface unit test, ``write_error_retry``, and the top-level
       test ``dram_errors`` with write errors and the scoreboard on delivered
       bytes. Read errors, retries and the metadata check in the memory
       interface unit test.
   * - 10
     - At a 256 µs boundary the next level-2 bucket, up to about 2,200 timers,
       must be relinked before any of its timers can fire, which delays
       expiries by 2.5 to 5 µs.
     - high, target
     - Each higher-level bucket is cascaded during the period before it falls
       due.
     - Timer wheel unit test, dense buckets at three level-1 and one level-2
       boundary, and the real tick across both. The top-level test
       ``retx_latency`` crosses level-1 boundaries only.
   * - 11
     - Pops and DRAM reads wait for a paced scheduler grant. At 10 Gb/s the
       chain is 0.1 + 1.2 (credit) + 0.58 + 1.2 (frame in progress) = 3.1 µs
       against 2 µs.
     - high, target
     - A retransmit pump per port pops and reads at expiry into reserved
       queue space, and the port bucket may go one frame negative for a
       retransmission.
     - Top-level tests ``retx_latency`` (met at 25 Gb/s) and
       ``retx_latency_10g``, which misses 2 µs on the 10 Gb/s port (README).
   * - 12
     - A front end that sends whole events cannot honour XOFF in the middle
       of an event and overruns its quota by up to an event, and the plan then
       held TREADY for the whole link, stopping the healthy streams on it.
     - high, target
     - Streams interleave beat by beat and honour XOFF in the middle of an
       event within the stated reaction time. TREADY is never held for one
       stream, and an overrunning event is truncated and counted.
     - Ingress unit test, ``xoff_mid_event``, and the top-level test
       ``ignore_xoff`` with a source that ignores XOFF, and the top-level
       test ``stalled_dest``.

The two Murphi models were then run on the plan as fixed above. They found
the following, and the architecture was changed again. Each failing case is
kept as a directed test in ``dv/tests/cases``, and each fix is a switch in its
model that ``make model`` turns off to confirm the model still finds the case.

.. list-table:: Faults found by the protocol models
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 13
     - A server acknowledges a frame selectively and is then declared dead.
       The selective ack released the frame's slot, so the replay mark skips
       it. The standby never receives it, its cumulative point stops there,
       and the frame has no timer, so the destination hangs with no dead
       report.
     - high, hang
     - A selective ack ends retransmission but keeps the slot until the
       cumulative point passes it. The replay mark resends acknowledged
       entries as well as those in flight.
     - Message model (``SELECTIVE_RELEASE``) and the top-level test
       ``sack_hole_failover`` from ``model_selective_ack_failover.txt``.
   * - 14
     - A frame's first copy is still in the new-frame queue at a failover.
       The replay resends it, the standby acknowledges it and the slot is
       freed, and then the queued copy leaves and arms a timer on the free
       slot.
     - medium
     - The queued first copy holds a slot reference until the builder has sent
       it and the wheel has taken its arm.
     - Message model (``NEW_FRAME_REFERENCE``). Not yet covered: the
       top-level test ``model_new_frame_across_failover`` of the directed case
       runs with the allocator assertions bound but does not reach the case
       (README).
   * - 15
     - The server address switches to the standby before the epoch is
       bumped. A queued frame reaches the standby under the old epoch, the
       standby starts a session, the new epoch starts a second one, and the
       standby delivers a frame twice.
     - high, duplicate delivery
     - The address changes with the epoch. Each builder keeps two address
       entries per destination and picks one by the epoch's low bit
       (rows 23 to 30 below).
     - Message model (``SWITCH_WITH_EPOCH``) and the top-level tests
       ``model_switch_before_epoch`` (the directed case) and
       ``switch_pairing``, which check the epoch and address of every frame.
   * - 16
     - An operation enters the pipeline two cycles after another on the same
       word. Its read meets the other's write and returns the old word, so it
       works on stale data (a record is lost, a slot is never released).
     - high, hang
     - Stage M also forwards the word and group written in the previous
       cycle.
     - Pipeline model (``HISTORY_FORWARD``). Not yet covered: the directed
       case ``model_write_history_forward.txt``, by the window unit test.
   * - 17
     - A frame is acknowledged while its expiry waits at the wheel output. The
       slot is freed and the cancel finds no linked timer, so the held expiry
       survives and can match a later frame given the same slot at the same
       position, costing it a retry.
     - low
     - A cancel also removes the slot's expiry held at the wheel output.
     - Pipeline model (``CANCEL_HELD_EXPIRY``). Not yet covered: the
       directed case ``model_cancel_held_expiry.txt``, by the timer wheel unit
       test.
   * - 18
     - A duplicate that lags the newest frame by more than half the sequence
       space is taken for a new frame by the server.
     - none in the block
     - No fix. It is the lifetime limit of selective repeat, 2^31 frames with
       32-bit sequence numbers, and the specification states it.
     - Message model runs within the limit. Not yet covered: the server model
       case at the wrap, ``model_stale_duplicate_lag.txt``.

A second reading of the plan against the requirements, before the
retransmission units were built, found four more faults. Each was checked
against the plan and the plan was changed.

.. list-table:: Faults found in the second review of the plan
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 19
     - Frame 100 is lost and the old server selectively acknowledges 101 to
       110 before it dies. If the replay covered only frames in flight and
       ``base`` moved only to the cumulative point, the standby would never
       get 101 to 110, its cumulative point would stay at 101, and the
       destination would fill its window and hang with no error.
     - high, hang
     - ``base`` moves on over contiguous selectively acknowledged entries,
       selective bits apply when the ack's cumulative point lies below
       ``base``, the replay resends acknowledged entries too, and a receiver
       takes every sequence number below the header's ``base`` as received.
     - Window unit cases ``ack_below_base`` and ``replay_resends_acked``.
       The top-level test ``sack_hole_failover`` passes.
   * - 20
     - The block is reset in mid-traffic while the servers keep running. New
       data starts at the same epoch and sequence 0, the server discards it as
       duplicates and acknowledges it, and the tracker frees frames that were
       never delivered.
     - high, corruption
     - A session start loads the epoch from the row's ``EPOCH`` field, and
       control refuses an enable whose ``EPOCH`` equals the destination's
       current epoch. After a block reset software writes an epoch that
       differs from the last session's, and a server starts a new session
       whenever the epoch changes.
     - Control unit test (epoch rule), window unit case
       ``session_start_epoch``, and the top-level tests
       ``reset_keep_state`` and ``epoch_reused``.
   * - 21
     - Quotas count bytes but staging is used in 64-bit words and 256-byte
       pages. A stalled stream of 1-byte events fills 120 pages against a
       16-page quota before XOFF, zero-length events are never charged, and
       the link runs out of pages and loses data of streams within quota.
     - high, corruption
     - Occupancy is counted in staged 64-bit words, every event starts on a
       fresh word and a zero-length event takes one, a stream also holds at
       most 65 closed events with a second XOFF condition at 40, and the sum
       of a link's quotas plus two pages per stream must fit its staging,
       which control checks on commit. A stream can then never hold more
       pages than its quota and two part-filled pages.
     - Ingress unit case ``stalled_tiny_events``, a stalled stream of 1-byte
       and zero-length events beside streams within quota.
   * - 22
     - A stalled server's expired frames fill the port's shared retransmit
       queue, which drains at the retransmit share once the share's bucket is
       empty, so another server's expired frame waits about 67 µs behind
       seven of them. A failover replay would also reach a slow standby at
       port rate.
     - high, target
     - Each destination's pops are gated by its own retransmit bucket
       (``RETX_RATE``) and its intake bucket, so no frame waits for credit in
       the shared queue.
     - Scheduler unit test (pop gating per destination, pops and cuts sharing
       the intake bucket). The top-level test ``stalled_retx_isolation``
       misses 2 µs for one of 22 retransmissions (README).

The failover address switch and the restart of a HALTED destination were
written into the architecture and reviewed against the requirements before
they were built. The first version kept a switch bit per destination and
discarded the first copies of a switching destination. The review broke it
in the ways below, and the design was changed to two address
entries per destination in each builder, chosen by the low bit of the epoch
(doc/architecture.rst, Address switch). The rows name the case against the
first version and what the built design does about it.

.. list-table:: Faults found in the review of the failover address switch
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 23
     - The replay mark ends before the swapped row is written while software
       keeps committing rows. The destination is STANDBY again, gets a new
       cut, and its first copy is discarded under the switch bit. That frame
       was never marked, has no timer, and holds ``base`` for good.
     - high, hang
     - No first copy is discarded. The address follows the epoch in the
       builder, and a waiting swap goes ahead of a waiting commit.
     - Builder unit case (failover switches every later frame to the other
       entry), control unit test ``test_swap_priority``, top-level
       ``switch_pairing``.
   * - 24
     - A frame reserved before the tracker takes the replay but recorded
       after the mark has passed its entry is discarded and never marked.
     - high, hang
     - As row 23, nothing is discarded, so a late record is sent under the
       epoch it finds at issue, to that epoch's address.
     - Top-level ``switch_pairing``. ``model_new_frame_across_failover``
       does not reach its case yet (README).
   * - 25
     - ``ENABLE`` is cleared between the dead report and the take. The
       replay is dropped and the switch bit is never cleared, so the next
       session of the destination discards every first copy.
     - high, hang
     - No switch bit. A waiting failover or restart is dropped at session
       stop and at session start, and a swap still pending in control is
       not applied to a later session.
     - Loss monitor unit case ``restart_disable`` and the control unit test
       ``test_swap_in_commit``.
   * - 26
     - The builder read the IP address at issue and the epoch at launch, up
       to a frame time apart, so a frame issued before a short switch left
       with the new epoch and the old address.
     - high, duplicate delivery
     - The epoch and the address entry are read in the same stage (issue).
     - Builder unit test, every frame checks that its epoch, IP address and
       MAC were read together.
   * - 27
     - A restart commit reached the builders before the loss monitor raised
       the switch bit, and retransmissions of the old epoch were not held, so
       old-epoch frames went to the new server.
     - high, duplicate delivery
     - A restart row write loads only the entry of the next epoch, so frames
       of the old epoch keep the old address until the epoch changes.
     - Builder unit case (restart loads only the next entry), top-level
       ``restart_halted``.
   * - 28
     - After a failover or restart to an unresolved address the pops were not
       held, so the replay went out to a stale MAC and was lost.
     - medium, target
     - The pops of an unresolved destination are held, and the ARP unit
       sends the builders the standby's MAC as well as the server's.
     - Top-level ``failover_unresolved_standby``.
   * - 29
     - A restart commit while a failover replay still waits merged into one
       pending bit, and which replay ran was undefined.
     - high, hang
     - A restart flag beside the failover bit, and a restart replaces a
       waiting failover of the same destination.
     - Loss monitor unit case ``restart_replaces``. It cannot be set up
       reliably from the ports, because it needs a halt inside the few cycles
       a failover waits.
   * - 30
     - Discarded first copies had to drain from the shared new-frame queue,
       so other destinations' frames waited behind them.
     - low
     - Nothing is discarded.
     - None needed.

A reading of the built retransmission path and scheduler against their
measured figures found the faults in rows 31 to 40. The plan was changed for
the scheduler, the pop gating and the retransmit share (rows 31 to 33, 37 to
39) and for the read-ahead of resends (rows 36 and 40). Rows 34 and 35 are
fixes in the units.

.. list-table:: Faults found in the review of the built retransmission path and scheduler
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 31
     - Eight backlogged destinations at 3:1:1:1:1:1:1:1 or 8:4:2:1:1:1:1:1.
       WF2Q+ lets each destination's lag swing by about a frame either way,
       so a 64-frame window is up to 2,523 wire bytes off its share against
       the 1,498-byte bound.
     - high, target
     - Grants follow the sliding-window deficit rule over the port's last 63
       committed frames, with shares over the backlogged destinations and
       the comparison cross-multiplied.
     - ``make test-sched`` and ``make test-sched_fairness`` (continuously
       backlogged destinations at three weight sets), top-level ``fairness``.
   * - 32
     - The fairness tests drove destinations that were not ready 30% of the
       time with 20% of cuts refused, and the model of the grant history
       counted refused grants, so the figure was measured outside the
       backlogged case of the target.
     - medium, measurement
     - The bound is measured on continuously backlogged destinations, and
       other traffic is checked grant by grant against the rule the
       specification states for it.
     - ``make test-sched_fairness``, ``make test-sched_rule``.
   * - 33
     - A destination on a 10 Gb/s port loses two frames close together.
       After the first pop it owes a cut under the turn rule, so the second
       resend waits 1.3 to 4.2 µs for a grant before its read.
     - high, target
     - No turn rule. A destination's pops are gated by its own buckets
       only.
     - Scheduler unit case with several due frames of one destination;
       top-level ``retx_due_run``, which still misses by the wire time of
       the resends due before (README known issues).
   * - 34
     - The metadata burst of a frame is written OKAY and its payload burst
       fails three times. A read of the slot popped before the give-up is
       reported passes the metadata check and sends stale payload.
     - high, corruption
     - A map of slots whose last write was given up is checked before every
       AR. A read of such a slot ends as no copy without an AR.
     - Memory interface unit case ``read_after_give_up``, checker assertion
       ``no_read_of_lost_slot``, top-level ``dram_payload_fail``.
   * - 35
     - The loss monitor's restart check assumed its view of the epoch lagged
       the tracker by two cycles, control ended a restart when it saw the
       destination leave HALTED, and the ARP reply slots were safe only
       while each parser handed over one frame per eight cycles.
     - medium
     - The monitor keeps its own epoch per destination and answers each
       restart with a taken or refused pulse. The ARP unit takes a reply
       only while its next reply slot is free. The monitor's session and
       failover pulses are registered.
     - Loss monitor cases ``restart_at_take`` and ``scan_meetings``, control
       ``test_restart_end``, ARP ``reply_rate``, receive parser
       ``arp_handoff``, and the assertions at each boundary.
   * - 36
     - A saturated 10 Gb/s port at 1% loss. The read takes 0.6 µs, a
       1,498-byte frame starts meanwhile and the resend leaves 1.3 µs late,
       and a second resend due 0.5 µs later leaves 2.5 µs after its own
       deadline.
     - high, target
     - Read-ahead of resends: the wheel fires ahead of the deadline, the
       frame waits in the retransmit queue, and the builder keeps the port
       free for it. Designed and reviewed (rows 45 to 50); not built.
     - Top-level ``retx_target_10g`` and ``retx_10g_pair``, in the
       known-issues list.
   * - 37
     - A backlogged destination whose intake credit its own grants spend.
       Its expired frame waits for up to one frame of refill, and a replayed
       frame lost again waits likewise.
     - high, target
     - The pop of an expired frame goes while the buckets are above minus
       one maximum frame, and new frames repay the overdraft. An expiry
       counted by the tracker switches its destination's gate to this rule
       until the expired frame is popped, also during a replay.
     - Scheduler unit cases at the intake limit and of a replay with
       frames lost again; top-level ``retx_intake_limit`` and
       ``replay_lost_standby``.
   * - 38
     - At the reset value of ``RETX_RATE`` a stalled destination spends the
       port's retransmit share, and a healthy destination's resend waits
       behind new frames, 2,332 to 8,489 ns.
     - high, target
     - The port's share is divided into parts by weight over the enabled
       destinations, with a port spare for a share that is unused.
     - Top-level ``stalled_retx_isolation`` at reset values.
       ``stalled_retx_isolation_limited`` misses (README known issues).
   * - 39
     - A share divided over the backlogged destinations gives nothing to a
       destination whose streams have run dry, so its last lost frame is
       never resent and ``base`` stays held.
     - high, hang
     - The share is divided over the enabled destinations, and control
       refuses a weight of zero.
     - Top-level ``retx_last_frame``.
   * - 40
     - One destination at 25 Gb/s with RTT and RTO of 0.95 ms. A resend
       lost again holds ``base`` for three RTOs and an RTT, while 4,096
       frames last 1.9 ms, so sending stops about 200 times a second.
     - medium, target
     - The specification states the round trip up to which the goodput
       holds for a window, and the goodput test runs at that limit.
     - Top-level ``goodput_loss_long``.

The changed scheduler and the read-ahead were written into this document and
the interface specification and read by a reviewer who had no part in them,
with the requirements only. Its findings are below. The scheduler was built
with the fixes of rows 41 to 44. The read-ahead was changed for rows 45 to
50 but is not built. Row 51 was found later in the RTT estimator, which the
read-ahead relies on, by a review with a model of its arithmetic, and is
fixed. Row 52 was found in a cycle-by-cycle trace of the stalled-destination
test and is not fixed.

.. list-table:: Faults found in the review of the new scheduler and the read-ahead
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 41
     - Weights 255 and 1. After 63 grants the heavy destination holds the
       whole history and the light one's excess never falls below the
       heavy one's, so it gets no grant at all while the 64-frame bound
       still holds.
     - high, hang
     - A waiting term, the port's bytes since the destination's last frame,
       replaces the history length once it is longer, so a waiting
       destination's excess keeps falling.
     - Progress phase of ``make test-sched`` and ``make test-sched_rule``
       at 255:1 and 255:1:1:1:1:1:1:1.
   * - 42
     - Before its first frame a destination was charged a maximum frame as
       its next frame. At 8:4:2:1:1:1:1:1 the two last destinations never
       won a grant.
     - high, hang
     - Before its first frame the estimate is the port's last frame.
     - Late-starter case of ``make test-sched``.
   * - 43
     - A grant made while another backlogged destination's cut is in flight
       does not see that frame in the history. At 64-byte payloads every
       grant does, and the bound fails.
     - medium, target
     - Cuts in flight count in the history length. The bound is stated for
       the frame sizes of the target; one cut in flight per destination
       still gives 227 bytes against 162 at 64-byte payloads.
     - Small-frame phase of ``make test-sched``, checked against two
       frames as the specification states.
   * - 44
     - Parts divided over the enabled destinations act as a hard cap. At
       weights 255 and 1 the light destination earns 1.24 bytes a
       microsecond, so its second resend waits about a millisecond, and with
       many idle destinations the active one cannot resend its own losses.
     - high, target
     - A port spare lets an expired frame go when the share is unused, the
       rate limit of ``RETX_RATE`` is a bucket of its own, and replay pops
       are paced by the intake and ``RETX_RATE`` only.
     - Scheduler unit cases; top-level ``stalled_retx_isolation``.
   * - 45
     - The read-ahead timer fires two ticks before the timeout ends. With
       the RTT just below the RTO every frame is read and held, so DRAM
       reads and the builder's hold take the port.
     - high, target
     - The timer fires at the end of the timeout and the deadline is
       ``READ_AHEAD_US`` later, so only frames that expired before are
       read.
     - Design only; not built.
   * - 46
     - A read given up while its frame waits for its deadline leaves the
       entry without data and without a check, so the frames behind it wait
       for ever.
     - high, hang
     - A given-up read frees its entry with no check.
     - Design only; not built.
   * - 47
     - No-copy halts came two ticks before the timeout ended, so a frame
       acknowledged in those ticks halted its destination.
     - medium
     - Removed with row 45.
     - Design only; not built.
   * - 48
     - A frame popped late waits in pop order behind a frame held for a
       later deadline.
     - medium, target
     - The queue offers the oldest entry that is ready.
     - Design only; not built.
   * - 49
     - A pop accepted in the cycle in which ``TIME_US`` reaches its deadline
       could miss the tick and wait 16 µs.
     - low
     - The hold is evaluated every cycle and is sticky.
     - Design only; not built.
   * - 50
     - The interface's statement of late pops held for more time was right
       only for a lead of two ticks.
     - low
     - The statement is written for any lead from 2 to 7.
     - Design only; not built.
   * - 51
     - A steady RTT of 470.3 µs gives samples of 470 and 471 µs. The floors
       of an estimator in whole microseconds take RTTVAR to 0 and SRTT to
       the smaller sample, so RTO is 470 µs and every timer ends just before
       its ack. The frame is resent needlessly and counted as a loss, which
       backs the intake off. With the read-ahead the timer fires two ticks
       before the deadline, and the frame is read from DRAM then.
     - high, target
     - SRTT is kept in 1/8 µs and RTTVAR in 1/4 µs, and RTO is the SRTT
       rounded up plus the larger of G (4 µs) and 4 RTTVAR +
       ``READ_AHEAD_US``. The lead is in the variance term too, because
       without it 566 of 151,824 timers fired before their ack at 470.3 µs
       with 3 µs of jitter in the model ``dv/unit/rtt/rto_margin.py``, and
       none do with it at 300 or 470.3 µs and 0 to 3 µs.
     - ``make test-rtt``: steady round trips of 470.3 and 300 µs and
       jitter of 1 to 3 µs, with the RTO above the largest sample +
       ``READ_AHEAD_US``.
   * - 52
     - Four destinations at 2:1:1:1 stay backlogged. The sliding-window
       rule keeps every 64-frame window within a frame of the shares, but
       its grants fall into a pattern that repeats every 64 frames, so a
       long-run share is rounded to whole frames per 64 and the rounding
       falls on the heaviest destination: 25 of 64 frames (39.06%) against
       its 40%. In ``stalled_dest`` destination 0 got 39.37% of the port
       while the stalled destination still took its share, so its staging
       backlog grew faster than the others' and its streams saw XOFF after
       the stall.
     - medium, target
     - Not built. A carry per destination of the shares that frames
       leaving the history take with them (a leaving frame of ``l`` bytes
       adds ``l x w_d`` to each backlogged destination and takes ``l x W``
       from its own), with a quarter of it taken off the excess, was
       designed and reviewed (rows 60 to 62). In a copy of the testbench's
       rule model with the carry, not kept in the repository, the long-run
       shares came within 0.08 percentage points of the weights (0.93
       without it), but after a weight change 64-frame windows reached
       4,930 bytes against the bound of 1,498, and a trial build failed the
       bound in ``make test-sched``. The figures first given here (0.03 and
       0.96 points, 1,461 and 1,354 bytes) came from a model that is not in
       the repository. The rule is kept as it is.
     - ``stalled_dest`` (misses, README known issues)

The mends of the discarded first copy of an ended session, the staging rule
that charges streams still holding staged words, and the reads beside a
stalled write channel were given with the requirements to one reviewer with
no part in them. The reviewer read the changed documents and the changed RTL
of the window tracker, splicer, builder, ingress, control commit and memory
interface, and not the testbench, the proofs or the timer wheel. Nothing was
simulated for the review. No fault was shown in the staging rule.

.. list-table:: Faults found in the review of the session, staging and read mends
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 53
     - A first copy of destination D waits in the new-frame queue while D is
       disabled and drained, and D stays DISABLED. Its session number still
       equals D's, because the number counts session starts only, so the
       frame is sent under its own epoch to the old server. The
       specification said it is discarded once its session has ended.
     - low, text
     - The Retransmission section now says a frame is discarded when a
       later session of its destination has started before its issue,
       which is what the builder checks.
     - ``stale_session_frames`` (the case where the next session starts)
   * - 54
     - The session check is made at issue, not at header insertion. A first
       copy issued behind a long frame or a held ``tready`` can see its
       destination disabled, drained and enabled again before its launch. It
       is then sent under its old epoch and old server address, as the rule
       allows, but its base field is sampled at launch and carries the new
       session's ``base``.
     - medium
     - The builder reads the session number again at launch, beside base,
       and discards a frame, first copy or retransmission, whose number
       differs from the one at its issue. The discard takes the path of one
       found at issue.
     - ``make test-builder`` (session start behind a frame, for a first copy
       and a retransmission, and ended session phases), checker
       ``a_session_at_launch``, ``stale_session_frames``
   * - 55
     - A DRAM controller that takes AR ahead of AW when both are valid, with
       retransmission reads always pending. A write grant waits 256 cycles
       for ``AWREADY``, after which reads are granted beside it without
       charge and without limit, so the write can wait for ever, the write
       buffer fills and every stream sees XOFF.
     - medium
     - Reads beside a stalled write take one read turn of the round robin.
       It adds the read quantum if the deficit does not cover the head
       burst, charges every read it grants and ends at the first read it
       cannot pay for, after which AW stands alone for another 256 cycles.
       A change of ``MEM_WEIGHT`` restarts both deficits, so a deficit
       earned under a larger quantum cannot pay for a longer turn.
     - ``write_behind_reads`` in ``make test-mem_if`` (the stalled write
       was never taken before the charge, and its last round fires the
       checker without the restart), the checker's ``reads_beside_one_turn``
       bound, and ``write_stall_reads``

The session check at launch, the charged reads beside a stalled write and the
carry of leaving shares were given with the requirements to one reviewer with
no part in them, before their RTL was written. The reviewer read the design
texts, the sections of the interface and architecture that they change, and
the RTL of the builder, the memory arbiter and the scheduler. Nothing was
simulated for the review.

.. list-table:: Faults found in the review of the launch check, the read turn and the carry
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 56
     - A resend of an old session is found stale only at launch, so it does
       not take the early launch of a resend found stale at issue. Its drain
       of 45 to 281 words starts after insertion and holds every later
       resend, so a port with only resends queued idles for up to 281
       cycles. The architecture said that discards never idle the port.
     - low
     - Text. The architecture limits that sentence to discards found at
       issue and states the idle time of a discard at launch, which needs a
       session start while a resend waits for launch. Listed in the README
       known issues.
     - none
   * - 57
     - Session numbers are 8 bits. A first copy is issued, ``tready`` is
       held while the destination is disabled and enabled 256 times, and the
       number at launch equals the number at issue, so the frame leaves with
       the old epoch and address and the new session's base.
     - text
     - The interface states the launch check before the caveat of 256
       session starts while a frame waits, so one caveat covers both checks.
     - none
   * - 58
     - ``MEM_WEIGHT.READ`` is lowered from 65,535 to 4,096 while the read
       deficit holds about 65,000 and a write address is stalled. The next
       turn finds the head covered, adds nothing and grants about 65 KB of
       AR beside the write, above the stated bound of the read quantum plus
       4 KB.
     - low
     - A change of ``MEM_WEIGHT`` restarts both deficits as at reset.
     - the last round of ``write_behind_reads`` (``make test-mem_if``),
       which fires ``reads_beside_one_turn`` without the restart
   * - 59
     - The ``read_during_write_stall`` figure of 748 cycles was measured
       with uncharged reads. With the charge the reads of the other ports
       need several turns about 260 cycles apart.
     - text
     - Measured again (1,333, 748 and 1,398 cycles on seeds 1 to 3), and
       the worst case of about 2,700 of the 3,000 cycles allowed is stated.
     - ``make test-mem_if``
   * - 60
     - The carries keep their value when a change of the backlogged set
       changes ``W``, although they were counted at the old ``W``. With
       eight destinations of weight 1 and one of 255 whose server stops,
       the light destination with the highest carry takes about 14 frames
       more than its share, 3.5 of them in a 64-frame window.
     - high, target
     - Clear every carry of the port on a change of ``W``. A model of the
       rule that clears at every change still broke the 64-frame bound
       after the change, so the carry is not built (row 52).
     - none, not built
   * - 61
     - A destination that is not ready for a few cycles after each cut
       result, as the fairness conditions allow, leaves the backlogged set
       and has its carry cleared after every frame, so the long-run claim
       does not follow. Any row commit, of any port, also clears every
       carry of the port.
     - medium, target
     - Hold a destination in the set for the carry for 64 cycles, and clear
       only on commits that change a weight, enable or port of the port's
       destinations. Not built (row 52).
     - none, not built
   * - 62
     - The last update stage takes ``l x (W - w)`` from the leaving
       destination even when it is not in the set that ``W`` was summed
       from, and the 13-bit difference wraps. The design text also gave the
       invariant with the wrong sign, named the dropped updates of a row
       write one cycle short, left part of the cost out, and quoted model
       figures that disagree with row 52.
     - medium, text
     - Gate the debit on the set, and correct the text. Not built (row 52).
     - none, not built

A session end that waits for every slot of the destination replaced the
session number of rows 53, 54 and 57, whose checks are gone
(``a_session_at_launch``) or rewritten (``stale_session_frames``). Its design
texts for the window tracker, the allocator, the builder and the splicer were
given with the requirements to one reviewer with no part in them, before
their RTL was written. The reviewer read the texts, the interface and
architecture documents, the design review and the unit notes, and no RTL body.
Nothing was simulated for the review. The selective-repeat model was extended
with session ends and starts at the same time (model/README.rst).

.. list-table:: Faults found in the review of the drain rule
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 63
     - Destination D is stopped with first copies queued for port 0, and
       port 0 is then disabled, which ``PORT_DISABLED`` allows because D's
       ``ENABLE`` is clear. If a disabled port started no frame, the first
       copies would keep their slots and D would stay DRAINING until the
       port is enabled again.
     - high, hang
     - None in the RTL. The builder has no port enable, so a disabled
       port's queued frames are still issued and those of an ended session
       are discarded. The interface now says what a disabled port does with
       queued frames.
     - none, found by reading the builder
   * - 64
     - The loss monitor offers a replay of D, D is stopped, and the tracker
       takes the replay before the drain. The mark runs over the freed
       entries after the drain, sets STANDBY on a destination with
       ``ENABLE`` clear, or marks frames of a new session due. A replay
       still offered when a new session starts fails it over with no dead
       report.
     - high
     - The tracker takes an offered replay of a destination whose session
       has ended at once, steps the epoch and loads no mark. A stop
       abandons a mark of the destination that is queued or running, and
       the drain waits while a replay of the destination is offered.
     - ``replay_meets_stop`` in ``make test-window``, checkers
       ``replay_mark_in_session`` and ``mark_word_in_session``
   * - 65
     - A DRAM write of D is given up during the drain. Its write reference
       drops at once while the no-copy report waits in the memory interface,
       so the slot is freed, D becomes DISABLED and a new session starts. The
       slot is handed out again and recorded at the same position, and the
       late report then marks the new frame as having no copy. A read given
       up drops its reference the same way.
     - high, rare
     - A write or read given up keeps its slot reference until the tracker
       has taken its no-copy report. The tracker returns each report it
       takes with its slot and kind, and the memory interface then drops the
       reference (see No-copy reports in the architecture), so the slot wait
       of the drain covers the report.
     - ``session_end_read_giveup`` (the read case, which fails before the
       change); message model ``REF_UNTIL_REPORT_TAKEN`` in
       ``bru_messages_session_failover`` and ``bru_messages_nocopy``;
       window, memory interface and allocator unit cases; top checker that no
       slot is freed while a report of it waits.
   * - 66
     - A record that reaches the tracker after its destination's stop is
       dropped, and nothing releases its slot, so the slot leaks and the
       drain never ends. The design text put the slot into a one-entry
       register that could wait a whole walk for a free release lane, and
       did not say what a second dropped record meets.
     - low, then high with the slot wait
     - A dropped record goes down the pipeline as an operation that
       changes no entry, and the write stage releases its slot on lane 0,
       which no other operation of that cycle uses.
     - ``record_after_end`` in ``make test-window``, checker
       ``dropped_record_released`` (bound 4,200 cycles)
   * - 67
     - The state table still described DRAINING as the release alone, the
       discard rule stood in two sections, and the requests that meet did
       not cover a stop against a cut, a record, a pop, a replay or a held
       ``tready``.
     - low, text
     - Text in the interface, the architecture and the README.
     - none

The change that keeps the slot reference of a write or read given up until
the tracker takes its no-copy report (row 65) went to one reviewer who had
no part in it before its RTL was written. The reviewer read the change, the
interface and architecture documents and the requirements, and no RTL or
testbench. Nothing was simulated for the review. Rows 69 and 70 exist on the
tree before the change as well, and row 69 was also found by the message
model.

.. list-table:: Faults found in the review of the no-copy reference
   :header-rows: 1
   :widths: 4 30 10 26 30

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 68
     - The record's first-copy take moves the slot's entry, with its write
       reference, into the first-copy part. A write given up after its first
       copy has left then keeps that entry while its report waits behind a
       4,096-entry replay mark, and with ``tready`` low on every port the
       queued first copies fill the 132 entries, so a take finds no entry.
       The same shortage exists while a write is retried after its first
       copy left.
     - high, corruption
     - The first-copy part holds 212 entries for 204 references (queued
       first copies, write references whose first copy has left, writes
       given up and pops that find the entry), and the pop part 37 for 29.
       The write part stays at 64, because it holds slots only from
       allocation to the record.
     - Allocator unit cases with the parts filled to their bounds; top
       checker of the held references against the bounds.
   * - 69
     - A failover's replay mark clears a frame's retry count and the pop
       clears its due bit, and the resend read is then given up. The report
       marks the entry without a copy, but the tracker halted only for a due
       frame or one with counted retries, so it does not halt. No timer is
       left, nothing needs the frame again, and ``base`` stays at it without
       a halt. A read report that came after a write report of the same frame
       found the entry already without a copy and did nothing.
     - high, hang
     - A read report whose entry holds its slot, in flight or already
       without a copy, halts the destination, because a read that fails for
       the last time is a need of the frame. A write report keeps the rule
       of a due frame or counted retries.
     - ``replay_read_giveup_halts`` and ``restart_read_giveup_halts``, which
       fail before the change; ``write_then_read_giveup_halts``; window unit
       cases ``nocopy_read_after_mark``, ``nocopy_write_then_read`` and
       ``nocopy_read_then_write``. The message model halts at every read
       report, and with the earlier rule its liveness check fails.
   * - 70
     - An expiry that left the wheel before its slot's cancel waits in the
       tracker's intake while the window wraps, and it matches a later frame
       with the same slot, position and epoch. Besides the spare resend, it
       halts the destination if that frame has no copy, or reports the
       server dead if the frame is at ``RETRY_LIMIT``.
     - medium
     - Not built. The outcome is stated in the requests that meet of the
       interface and listed in the README known issues.
     - none
