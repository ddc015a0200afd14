Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least
often: word order and loss in the FIFOs, the wait bound of the round-robin
arbiter, exclusive slot ownership and quotas in the slot allocator,
forwarding in the frame-state pipeline of the window tracker, and the
delivery of read beats in the memory interface and the lifetime of one
timer in the timer wheel. Each proof runs
on the unchanged RTL at a small size, through a harness in ``formal/`` that
drives the unit from free inputs, states the environment as assumptions and
checks immediate assertions. Yosys reads the RTL and the harness with
``read_slang``. The same properties are written again as concurrent assertions
in the bound checkers of ``dv/checkers/``, so the unit tests check them in
Verilator at full size.

``make formal`` runs every ``formal/*.sby``, ``JOBS`` at a time (2 by
default), and prints ``PASS formal_<name>`` or ``FAIL formal_<name>: reason``
per proof and a closing count. A failed, undecided or timed-out proof, or a
missing tool, fails the target. ``FORMAL_TIMEOUT`` (1,200 s by default) limits
each proof.

Proofs
------

A full proof holds for every reachable state. A bounded proof holds for every
input sequence of the stated number of cycles from reset, and says nothing
about longer runs. Every proof starts with reset asserted, and reset may be
asserted again at any cycle after that.

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - size
     - mode
     - engine
     - run time
   * - ``fifo_flop``
     - ``bru_fifo``
     - ``DEPTH`` 4, ``WIDTH`` 4
     - full (PDR)
     - ``abc pdr``
     - 16 s
   * - ``fifo_ram``
     - ``bru_fifo``
     - ``DEPTH`` 17 (RAM storage), ``WIDTH`` 2
     - full (4-induction)
     - ``smtbmc yices``
     - 15 s
   * - ``rr_arbiter``
     - ``bru_rr_arbiter``
     - ``COUNT`` 11 (two groups of the search)
     - full (PDR)
     - ``abc pdr``
     - 12 s
   * - ``slot_alloc``
     - ``bru_slot_alloc``
     - 16 slots, 2 destinations, ``WRITE_REFS`` 2, ``READ_REFS`` 3,
       ``FIRST_REFS`` 1, 5-bit slot numbers
     - bounded, 11 cycles
     - ``abc bmc3``
     - 168 s
   * - ``slot_alloc_free_list``
     - ``bru_slot_alloc_free_list``
     - 16 slots, 6 free lanes, 5-bit slot numbers
     - full (2-induction)
     - ``smtbmc bitwuzla``
     - 209 s
   * - ``window_pipe``
     - ``bru_window_pipe`` with ``bru_window_modify``
     - full size (4,096 frame-state words, 256 due groups)
     - bounded, 12 cycles
     - ``smtbmc bitwuzla``
     - 76 s
   * - ``mem_if_read_return``
     - ``bru_mem_if_read_return``
     - 2 ports, 2 frames per queue, 16 queue words, 4 AXI IDs, 256-bit data
     - bounded, 20 cycles
     - ``smtbmc bitwuzla``
     - 687 s
   * - ``timer_wheel_order``
     - ``bru_timer_wheel``
     - 2 slots, 2 arm lanes, 2 destinations, at most 4 arms and cancels,
       all 704 buckets
     - bounded, 20 cycles
     - ``abc bmc3``
     - 411 s
   * - ``timer_wheel_late``
     - ``bru_timer_wheel``
     - as ``timer_wheel_order``
     - bounded, 24 cycles
     - ``abc bmc3``
     - 102 s

The run times are those of ``make formal`` runs with ``JOBS=2`` on a host
shared with other jobs (load 23 to 33 on 8 cores). The read return proof
took 687 s and the two timer wheel proofs 411 s and 102 s.

The slot number width is narrowed in the two allocator proofs: the proof
copies ``bru_defs.vh`` into its work area and sets ``BRU_SLOT_W`` to 5 there,
and the harness stops with an error if the width it was built for differs.
The RTL files are read unchanged.

FIFO
~~~~

The harness follows one pushed word, picked freely, with the number of words
ahead of it. The word must reach the head at exactly that pop, with its own
data, so no word is lost, duplicated or reordered. The count must stay within
the depth, step by one push or pop, agree with ``m_valid``, and agree with
``s_ready`` except in the first cycle after reset, when ``s_ready`` is still
low. The RAM-backed FIFO needs helper invariants for induction: the count
split into RAM, prefetch queue and read in flight, the pointer distance, and
the place of the followed word in the queue, the read register or the RAM.

Round-robin arbiter
~~~~~~~~~~~~~~~~~~~

The grant is one-hot or zero, granted only to a requester, valid exactly when
some request is high, and ``grant_index`` names it. For every requester a
counter holds the grants that others took (``advance`` with a grant) while its
request stayed high, and it never reaches ``COUNT``: a held request is taken
at the latest with the ``COUNT``-th taken grant. With ``advance`` high in every
cycle, as in the drain arbiters of the allocator, this is a wait of at most
``COUNT`` cycles. No assumption is placed on the requests.

Slot allocator
~~~~~~~~~~~~~~

The harness keeps, for every slot, whether it is granted and not yet freed
(owned), whether the environment has given it up (released with no write or
read reference left), its references, its destination and whether its timer
cancel is still due. The environment names only slots that it owns and obeys
the reference rules of ``bru_slot_alloc`` in ``units.rst``: a cancel only of an
unused allocation, a write done only with the write reference held, no read
take after the release cycle, no more drops than references, at most three
reads, and the release destination of the grant. The assertions are:

- a grant hands out a slot that is neither owned nor waiting for its timer
  cancel, and only while the destination holds fewer slots than the quota row
  had in the cycle of the request;
- a free lane carries a given-up slot, once;
- a timer cancel names a freed slot whose cancel is due;
- ``m_dest_occupancy`` never runs below the slots held, and the slots held
  never exceed the quota unless software lowered the quota below them.

The read half of the reference table has no backpressure, and the read path
must keep its references within it. The harness assumes that a read take which
needs a new entry finds one, as ``a_read_table`` of the checker asserts in
simulation.

The harness also asserts that a given-up slot is freed within ``WRITE_REFS +
READ_REFS + 4`` cycles, but no slot can be given up early enough for that
bound to be reached within 11 cycles, so the bound is checked only by
``free_bound`` in simulation. The first slot can be handed out a second time
only after all 16 have been handed out once, about 20 cycles after reset, so
the bound of ``slot_alloc`` does not reach reuse either.

``slot_alloc_free_list`` proves reuse in full on the free list alone. Its
environment returns only slots that are out, never more than are out, each on
one lane, and takes a slot only when one is offered after the fill, as the
allocator does. For one slot picked freely it proves that the slot is never
taken while out or while its timer cancel is due, and that its cancel is sent
only while due. It also proves that the listed slots, the prefetched slots and
the slots out always add up to 16. Induction needs the place of the picked
slot (exactly one listed or prefetched place while it is free, none while it is
out), that a listed place is clean exactly when the slot's cancel is done, the
cancel queue as a copy of the ring from ``cancel_done``, and the pointer,
queue and bank relations of the ring. Following one slot keeps the invariants
free of relations between slots; a version that related every pair of places
did not close within 20 minutes.

Timer wheel
~~~~~~~~~~~

The harness instantiates ``bru_timer_wheel`` at two slots and follows one of
them, picked freely. The first arm of that slot after reset is the tracked
timer, known by its destination, position and epoch. The environment:

- accepts at most one operation of the tracked slot per cycle, arms it on
  destination 0 (RTO of one tick) with no retry, and gives every later arm of
  the slot a different tag;
- steps ``TIME_US`` by at most one per cycle from ``0x000000fe``, two ticks
  before a 256-tick block boundary, so that the level-1 cascade source
  changes within the run;
- keeps every RTO below 2^10 ticks and every retry count at 0 or 1, so that
  the other slot's timers are placed in level 0 or level 1;
- accepts at most four arms and cancels in all, with few position and epoch
  values;
- leaves ``m_expire_ready`` free and the destination rows at their reset
  values.

The assertions are split over two proofs, because the last one needs a
deeper run and the first three make each cycle of it slower. The harness
selects them with a define. ``timer_wheel_order`` checks:

- ``deadline_of_arm``: the deadline with which the arm leaves the deadline
  pipeline is ``TIME_US`` at its acceptance plus the RTO;
- ``not_early``: the tracked expiry is never delivered before that deadline;
- ``at_most_once``: it is delivered at most once.

``timer_wheel_late`` checks:

- ``in_time``: the tracked expiry is delivered within 12 cycles of the cycle
  in which ``TIME_US`` reaches the deadline, as long as no later arm or
  cancel of the slot was accepted, ``m_expire_ready`` stayed high since the
  arm, and the lists placed the arm while ``TIME_US`` was still before the
  deadline. With a tick of at least 12 cycles (533 in the block) this means
  at most one tick late and never lost.

Both were checked for reach. A probe asserting that the tracked timer never
fires fails at cycle 17, so the first proof sees deliveries in cycles 17 to
19. ``in_time`` with a bound of 4 cycles fails at cycle 15, so the second
proof reaches its check.

The last condition reads the deadline pipeline's hand-over to the lists
inside the wrapper. An arm that reaches the lists after its deadline is
placed for the next tick, which the arm's wait in the lanes and the deadline
pipeline can cause at ticks shorter than that wait. The wait is a few tens of
cycles at most (more than 30 with every input busy and a cascade running, see
the architecture notes), far below the block's tick of 533 cycles. Two
earlier forms of the harness led to this one. With ticks of four cycles and
a one-tick RTO, the arm reached the lists after its deadline (a
counterexample at 14 cycles). A form with a minimum tick length in place of
the hand-over condition needs 40 to 50 cycles from reset to check lateness at
all, and runs of it at depths 34 and 48 had not passed cycle 20 after 5 to 8
minutes, so they were stopped.

The ``x`` values of the design (a 5-bit destination indexing two rows, RAM
words past the depth) are replaced by free values after flattening, so that
the ``abc`` engine can read the netlist.

Window pipeline
~~~~~~~~~~~~~~~

``bru_window_pipe`` is the top of the proof and the harness is bound into it,
so every pipeline input is free: any operation mix, any destination state and
any read backpressure. A frame-state word and a due group are picked freely.
The harness keeps the value that the modify stage last made for each, and the
next operation on the same word or group must see exactly that value in the
modify stage, whether it comes from the write stage, the late copy or the RAM.
The summary bit of the group must equal the OR of the due word last written.
The RAMs start with arbitrary contents, and the models start empty.

The proof is bounded, but the bound covers the property well: what the modify
stage sees depends only on the RAM contents, which are arbitrary at the start,
and on the operations of the last six cycles. Twelve cycles from reset hold
every order of up to six operations through the six stages, with same-word and
same-group distances from one to five. Removing either the late entry
forwarding or the group forwarding from the write stage makes the proof fail
within nine cycles.

Read return
~~~~~~~~~~~

The harness drives ``bru_mem_if_read_return`` from free inputs and keeps its
own model of every AXI ID: busy from its burst record (``emit``) until the
unit frees the ID, waiting for its AR until the AR handshake, and outstanding
from the cycle after the AR handshake to the cycle after its RLAST beat, with
the burst's queue entry, RAM start, last beat and the beats taken so far. The
environment emits only free IDs, accepts an AR only for an emitted burst and
sends R beats only for outstanding bursts, as the issue side and an AXI4
slave do. RLAST may come early or late, any response may be an error, and
beats of different IDs interleave freely.

Every beat taken while ``m_axi_rready`` is high is followed for the two
cycles of the return pipeline. The assertions are:

- ``m_axi_rready`` is high outside reset;
- a beat that lies within its burst is written to the reorder buffer exactly
  two cycles later, at the burst's RAM start plus its place in the burst, for
  the burst's own queue entry, marked as the descriptor exactly when it is
  beat 0 of a frame's first burst, and with the beat's data unless it is that
  descriptor (which the unit rewrites);
- nothing else is written to the reorder buffer.

Together these say that every beat of every burst is delivered once, in
order within its burst, and that no beat is lost. Moving the RAM address of
the third beat of a burst by one makes the proof fail at step 7. An emit, its
AR and its first beat take three cycles, so 20 cycles from reset hold a burst
of up to 16 beats, or several shorter ones interleaved on the four IDs and an
ID freed and emitted again. No cover run was made to list the sequences
reached. An ``abc pdr`` run of the same harness for
a full proof did not finish within 25 minutes, so the proof stays bounded.

Concurrent copies
-----------------

.. list-table::
   :header-rows: 1

   * - checker
     - assertions
     - unit test
   * - ``bru_fifo_chk``
     - ``ready_when_room``, ``order_kept``, ``count_matches_words`` (with the
       existing ``count_range``, ``count_step``, ``valid_when_filled``,
       ``no_push_when_full``)
     - ``test-lib_fifo`` and every unit with a FIFO
   * - ``bru_rr_arbiter_chk`` (new)
     - ``grant_one_hot``, ``grant_requested``, ``grant_when_requested``,
       ``grant_index_match``, ``wait_bound``
     - ``test-lib_arbiter``
   * - ``bru_slot_alloc_chk``
     - ``grant_fresh``, ``grant_under_quota``, ``response_held``,
       ``cancel_after_free``, ``free_bound``, ``free_given_up``,
       ``occupancy_not_low``, ``held_within_quota``
     - ``test-slot_alloc``
   * - ``bru_window_chk``
     - ``entry_forwarded``, ``due_forwarded``, ``summary_current``
     - ``test-window``
   * - ``bru_mem_if_chk``
     - ``read_ready_high`` (existing), ``read_beat_delivered``,
       ``read_beat_expected``
     - ``test-mem_if``
   * - ``bru_timer_wheel_chk``
     - ``expiry_not_early`` (every expiry), ``tracked_timer_once``,
       ``tracked_timer_in_time``, ``tracked_timer_removed`` (one slot at a
       time, see below), ``arm_order_kept``
     - ``test-timer_wheel`` and the top-level tests

The checkers model every slot, word and group at full size, where the proofs
follow one. ``bru_rr_arbiter_chk`` is bound only in the arbiter's own unit test.

The timer wheel checker follows one slot at a time, from an arm accepted while
no other operation of that slot is in flight. It takes the deadline from the
arm's node word when the lists read it. The timer must be delivered at most
once. It must be delivered no later than one tick after its deadline while
the last completed tick was at least 256 cycles long and the output was never
held since the arm, which holds in the top-level tests and the 533-cycle
seeds of ``test-timer_wheel``. An arm or cancel of the slot accepted 24 or more
cycles before the deadline tick must remove it. ``arm_order_kept`` checks that
arms and cancels of every slot reach the lists in the order they were
accepted, arms of one cycle in either order and a cancel of the same cycle
after them.

What is left out
----------------

- The whole-allocator proof is bounded at 11 cycles, the pipeline proof at
  12 and the read return proof at 20, so a fault that needs a longer run from
  reset to show is not covered.
- The read return proof covers the beats and their place in the reorder
  buffer. The metadata check, the retry and give-up of an attempt, the
  no-copy queue and R beats for IDs without a burst are outside it.
  Reuse is proved on the free list alone, with the allocator's use of it
  (takes only when offered, returns only of held slots) as assumptions.
- The free bound of the allocator is checked only in simulation.
- The capacity of the read half of the reference table is assumed, not proved.
- Liveness beyond the stated bounds (every request is eventually answered) is
  not proved.
- The timer wheel proofs are bounded at 20 and 24 cycles from reset, which
  is just long enough for the tracked timer to be armed, placed, fall due and
  be delivered or checked by ``in_time``. Deliveries in the first proof are
  those of the first few cycles after the earliest one. It covers two slots and four operations, level 0 and
  level 1, and one start time. Level-2 placement, the wrap of ``TIME_US``,
  backoff shifts above one, row writes, reset in mid-run and the rule that an
  operation accepted 24 cycles before the old deadline tick removes the old
  timer are left to the checker and ``test-timer_wheel``.
- The other units have no formal proof.
