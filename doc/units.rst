Unit interfaces
===============

This note gives the ports between the units of ``bru_top`` as they are built.
Every unit runs on ``clk`` with the synchronous active-high ``rst``. Widths,
header and metadata field positions and state codes come from
``rtl/include/bru_defs.vh``, and register field widths from
``rtl/include/bru_regs.vh``. Every valid/ready pair follows the AXI rule: a
transfer happens on a cycle with both high, valid never waits for ready, and
the payload holds while valid is high and ready is low. A pulse output
(``*_valid`` with no ready, ``m_stat_*``, ``m_err_*``) is seen exactly once.

Flattened vectors carry one field per instance, instance 0 in the low bits
(for example ``s_cut_dest[port*5 +: 5]``). A width written as ``4 x 14`` is
four fields of 14 bits. Port lists follow the order of the module headers.

Frames inside the block
-----------------------

A frame moves as a descriptor and a payload. The descriptor is the 256-bit
metadata word (``BRU_META_*`` fields). The payload is a run of 256-bit words,
byte 0 of the payload in bits 7:0 of the first word, with ``last`` on the final
word and the unused bytes of the final word zero. A frame with an empty payload
has no payload words. The descriptor of a frame is written after its last
payload word, so a descriptor in a queue means that the whole frame is there.

The same metadata word heads the frame's DRAM slot, at the slot's first 32
bytes, with the retry field zero. On a retransmission read the memory
interface rewrites ``EPOCH`` with the epoch of the pop, ``RETRIES`` with the
retry count and sets the ``RETX`` flag.

Run-time configuration
----------------------

``bru_ctrl`` drives the configuration. Global and port settings are levels.
Stream and destination rows are written to the units as one-cycle row writes
when software commits a row, with every field of the row on the bus at once.
A unit keeps the fields it uses and applies them at its own next frame
boundary for that row. A deferred port change reaches the units later as a
second row write of the same destination with the new port.

.. list-table:: Configuration levels
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``cfg_global_enable``
     - 1
     - traffic enable; slot size, DRAM base and regions change only while low
   * - ``cfg_payload_size``
     - 14
     - payload bytes per frame, 64 to 8,940
   * - ``cfg_slot_size_log2``
     - 4
     - 11 to 14 (2, 4, 8 or 16 KB)
   * - ``cfg_dram_base``
     - 40
     - byte address of slot 0, aligned to 16 KB
   * - ``cfg_skid_bytes``
     - 17
     - XOFF rises when a stream's occupancy reaches quota less this
   * - ``cfg_xoff_hysteresis``
     - 17
     - XOFF falls when occupancy is this far below the rising point
   * - ``cfg_tick_prescale``
     - 16
     - clock cycles per microsecond, less one
   * - ``cfg_local_udp_port``
     - 16
     - UDP port of the block on every Ethernet port
   * - ``cfg_mem_write_weight``, ``cfg_mem_read_weight``
     - 16, 16
     - AW and AR deficit quanta in bytes
   * - ``cfg_junk_rate``
     - 16
     - junk frames counted per port in each 1,024 µs rate window
   * - ``cfg_arp_rate``
     - 16
     - ARP requests answered per port in each rate window
   * - ``cfg_arp_retry_us``, ``cfg_arp_refresh_ms``, ``cfg_arp_attempts``
     - 16, 16, 4
     - ARP retry interval, refresh interval and requests per resolution
   * - ``cfg_port_enable``
     - 4
     - one bit per port; a disabled port sends nothing and drops what it
       receives
   * - ``cfg_port_rate_25g``
     - 4
     - one bit per port, 1 for 25 Gb/s and 0 for 10 Gb/s
   * - ``cfg_port_retx_share``
     - 4 x 8
     - guaranteed retransmit share in 1/256 of the port rate
   * - ``cfg_port_mac``
     - 4 x 48
     - own MAC address of each port
   * - ``cfg_port_ip``
     - 4 x 32
     - own IPv4 address of each port

``bru_ctrl`` also drives ``m_tick`` (one pulse per microsecond) and
``m_time_us`` (``TIME_US``, 32 bits), which the top level passes to the units
as ``s_tick`` and ``s_time_us``.

.. list-table:: Stream row write
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``cfg_stream_we``
     - 1
     - one-cycle row write
   * - ``cfg_stream_index``
     - 6
     - ``{link, tdest}``
   * - ``cfg_stream_enable``
     - 1
     - stream accepts events
   * - ``cfg_stream_dest``
     - 5
     - destination of the stream's next events
   * - ``cfg_stream_quota``
     - 17
     - staging bytes the stream may hold

.. list-table:: Destination row write
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``cfg_dest_we``
     - 1
     - one-cycle row write
   * - ``cfg_dest_index``
     - 5
     - destination
   * - ``cfg_dest_enable``
     - 1
     - destination is scheduled; a rising enable starts a new session
   * - ``cfg_dest_port``
     - 2
     - Ethernet port in use (the old port while a change waits)
   * - ``cfg_dest_server_ip``, ``cfg_dest_server_mac``,
       ``cfg_dest_server_udp``
     - 32, 48, 16
     - active server address
   * - ``cfg_dest_standby_ip``, ``cfg_dest_standby_mac``,
       ``cfg_dest_standby_valid``
     - 32, 48, 1
     - standby server address
   * - ``cfg_dest_weight``
     - 8
     - scheduler weight, 1 to 255
   * - ``cfg_dest_quota``
     - 15
     - DRAM slots the destination may hold
   * - ``cfg_dest_region_base``, ``cfg_dest_region_log2``
     - 14, 4
     - frame-state region (size 2^6 to 2^12, aligned to its size)
   * - ``cfg_dest_window_limit``
     - 13
     - frames in flight, at most the region size
   * - ``cfg_dest_start_seq``
     - 32
     - first sequence number of a new session
   * - ``cfg_dest_rto_min``, ``cfg_dest_rto_max``
     - 16, 16
     - timeout bounds in microseconds
   * - ``cfg_dest_retry_limit``, ``cfg_dest_backoff_cap``
     - 4, 3
     - retries before the server is dead, and the largest backoff shift
   * - ``cfg_dest_intake_rate``, ``cfg_dest_intake_burst``
     - 16, 16
     - intake token bucket, wire bytes per microsecond and bucket depth in
       bytes
   * - ``cfg_dest_loss_backoff``, ``cfg_dest_loss_dead``
     - 8, 8
     - loss-rate thresholds in 1/256
   * - ``cfg_dest_epoch``
     - 8
     - epoch of a session that this row write starts
   * - ``cfg_dest_retx_rate``
     - 16
     - retransmit bucket rate in wire bytes per microsecond
   * - ``cfg_dest_restart``
     - 1
     - this write restarts a HALTED destination; it is set on every row write
       of the destination from the restart commit until the loss monitor
       reports the restart taken or refuses a restart row
   * - ``cfg_dest_server_parity``
     - 1
     - low bit of the epoch under which the row's server address is used

Statistics and interrupt sources leave each unit as one-cycle event pulses
(``m_stat_<name>``, ``m_err_<name>``), which ``bru_ctrl`` counts.

Shared library (rtl/lib)
------------------------

``bru_fifo #(WIDTH, DEPTH)``
  Synchronous FIFO, first-word fall-through. Ports ``s_valid``, ``s_ready``,
  ``s_data``, ``m_valid``, ``m_ready``, ``m_data``, ``count``
  (``$clog2(DEPTH+1)`` bits). Depths above 16 keep the storage in
  ``bru_ram_1r1w``.

``bru_ram_1r1w #(WIDTH, DEPTH)``
  One write port and one read port, read data registered one cycle after the
  read enable. Ports ``write_enable``, ``write_address``, ``write_data``,
  ``read_enable``, ``read_address``, ``read_data``, and ``rst``, which the
  array does not use. Read and write of one address in one cycle returns the
  old data. The simulation model is the behavioural body, and synthesis maps
  arrays over 4,096 bits to macros.

``bru_rr_arbiter #(COUNT)``
  Round-robin arbiter. ``request``, ``advance`` (accept the grant and move the
  pointer past it), ``grant`` (one-hot), ``grant_index``, ``grant_valid``.
  Combinational from ``request`` to ``grant``.

``bru_csum_add #(WORDS)``
  Pipelined one's-complement sum of ``WORDS`` 16-bit big-endian words of a
  ``8*2*WORDS``-bit input, two register stages. ``s_valid``, ``s_data``,
  ``m_valid``, ``m_sum``.

``bru_rotator #(BYTES)``
  Byte rotator, two register stages: ``m_data`` byte ``i`` is ``s_data`` byte
  ``(i + s_shift) mod BYTES``. ``s_valid``, ``s_data``, ``s_shift``,
  ``m_valid``, ``m_data``.

``bru_axis_slice #(WIDTH)``
  Full-throughput register slice with registered ready and a skid register.
  ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data``.

``bru_axis_fork #(WIDTH)``
  Two-way broadcast. ``s_valid``, ``s_ready``, ``s_data``, ``m_a_valid``,
  ``m_a_ready``, ``m_a_data``, ``m_b_valid``, ``m_b_ready``, ``m_b_data``.
  Each word is taken once by both outputs, in any order. An output that has
  taken the word drops its valid until the other has taken it too, and
  ``s_ready`` is high in the cycle the last of the two takes it.

``bru_dest_count #(NUM_DESTS, DEST_W, COUNT_W, INCREMENTS)``
  One up/down counter per destination. ``s_increment_valid`` and
  ``s_increment_dest`` carry ``INCREMENTS`` pulses a cycle, and
  ``s_decrement_valid`` and ``s_decrement_dest`` one. ``m_nonzero`` is
  registered with the counts, so a destination's bit rises in the cycle after
  its first increment. A pulse for a destination of ``NUM_DESTS`` or above
  changes no count. The caller sizes ``COUNT_W`` for its bound, and the checker
  asserts that no count wraps. The scheduler counts its frames not yet
  credited with it, and the builder its queued frames.

bru_ingress (one per link)
--------------------------

Parameters ``LINK`` (0 to 3) and ``STAGING_PAGES`` (256 pages of 256 bytes).
The unit adds one spare page per stream to the staging RAM, so the staging
rule of the interface holds while disabled, empty streams keep their write
page.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_link_tvalid``, ``s_link_tready``, ``s_link_tdata``,
       ``s_link_tkeep``, ``s_link_tlast``, ``s_link_tdest``, ``s_link_tuser``
     - in, out, in, in, in, in, in
     - 1, 1, 64, 8, 1, 4, 1
     - input link; ``s_link_tready`` is high outside reset
   * - ``m_xoff``
     - out
     - 16
     - XOFF per stream of the link, all ones in reset
   * - ``cfg_payload_size``, ``cfg_skid_bytes``, ``cfg_xoff_hysteresis``
     - in
     - 14, 17, 17
     - levels
   * - ``cfg_stream_we``, ``cfg_stream_index``, ``cfg_stream_enable``,
       ``cfg_stream_dest``, ``cfg_stream_quota``
     - in
     - 1, 6, 1, 5, 17
     - stream rows; the unit takes rows whose ``index[5:4]`` equals ``LINK``
   * - ``m_stream_held``
     - out
     - 16
     - the stream holds staged words; registered, high from the cycle after
       a staging write of the stream is decided until the cycle after its
       last word is read
   * - ``m_stream_ready``
     - out
     - 16
     - the stream's head event is frame-ready
   * - ``m_stream_dest``
     - out
     - 16 x 5
     - destination of the stream's head event
   * - ``m_dest_ready``
     - out
     - 32
     - OR of ``m_stream_ready`` per destination
   * - ``s_cut_valid``, ``s_cut_ready``, ``s_cut_stream``
     - in, out, in
     - 1, 1, 4
     - cut one frame from the stream's head event; ``s_cut_stream`` must
       already hold its value in the cycle before ``s_cut_valid`` rises
   * - ``m_frag_valid``, ``m_frag_length``, ``m_frag_first``,
       ``m_frag_last``, ``m_frag_trunc``, ``m_frag_error``, ``m_frag_shift``
     - out
     - 1, 14, 1, 1, 1, 1, 3
     - fragment descriptor pulse, one per accepted cut, before its first data
       word; ``m_frag_shift`` is the fragment's first byte within its first
       64-bit word
   * - ``m_data_valid``, ``m_data_ready``, ``m_data``, ``m_data_last``
     - out, in, out, out
     - 1, 1, 256, 1
     - fragment data, 32 bytes from the 64-bit word that holds the fragment's
       first byte; ``ceil((shift + length) / 32)`` words, none for an empty
       fragment
   * - ``m_stat_event``, ``m_stat_truncated``, ``m_stat_disabled_beat``,
       ``m_stat_framing_error``, ``m_stat_tuser_error``
     - out
     - 1 each
     - event pulses of the link counters
   * - ``m_err_quota_overrun``, ``m_err_staging_full``
     - out
     - 1 each
     - error pulses for ``ERR_STATUS``

The payload size is latched at event start. A stream is frame-ready when its
head event is closed and has uncut bytes (or is a zero-length or empty
truncated event whose frame has not been cut), or is open and holds more than
its latched payload size of uncut bytes, so the LAST flag never needs an empty
frame of its own. After a cut is accepted, ``m_stream_ready`` of that stream
is low until it has been recomputed for what remains. A cut is accepted only
for a frame-ready stream, and the fragment length is the latched payload size
or the rest of a complete event, whichever is smaller.

Each stream queues 64 closed events behind its head event. An event whose
first beat finds no room, or finds earlier refused events still waiting, is
counted as a truncated event at once and enters the queue later as an empty
truncated event, in order. ``m_err_*`` has no pulse for it. Refused events
are held as counts, not in the descriptor RAM, so one of them enters the
queue in every cycle in which its stream has room, beside a close of another
stream. Each keeps the destination bound at its start, within the limit of
two destination runs per stream given in "Staging, quota and XOFF".

Staging RAM writes and page-link writes leave from registers one cycle after
the beat that makes them, one register copy per bank. A staged word is read
no earlier than five cycles after its beat, through the cut pipeline, so the
later write is never seen at the ports. The 272 page links sit in register
file macros for synthesis, as ``bru_ram_1r1w`` with ``FORCE_MACRO`` set.

The cut logic reads the stream from a register that samples ``s_cut_stream``
in every cycle, so the port drives one flop and not the ten or so gates that
select by stream. That register equals the port whenever ``s_cut_valid`` is
high because of the rule in the table above, and ``s_cut_ready`` still
answers in the same cycle.

bru_splicer
-----------

Parameter ``DESTS`` (32), the destinations of the stream choice, which
``bru_top`` sets to its ``NUM_DESTS``. Widths below are at 32 destinations.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_cut_valid``, ``s_cut_ready``, ``s_cut_dest``
     - in, out, in
     - 4, 4, 4 x 5
     - cut requests, one per port scheduler
   * - ``m_cut_done_valid``, ``m_cut_done_ok``, ``m_cut_done_dest``,
       ``m_cut_done_length``
     - out
     - 4, 1, 5, 14
     - one pulse per accepted request on that port's bit; ``ok`` low is a
       refusal, ``length`` the payload bytes of the cut frame
   * - ``s_link_dest_ready``, ``s_link_stream_ready``, ``s_link_stream_dest``
     - in
     - 4 x 32, 64, 64 x 5
     - from the four ingress units
   * - ``m_link_cut_valid``, ``m_link_cut_ready``, ``m_link_cut_stream``
     - out, in, out
     - 4, 4, 4
     - one ingress cut port per link (valid and ready per link, stream
       shared); the stream is driven a cycle before a valid rises
   * - ``s_link_frag_valid``, ``s_link_frag_length``, ``s_link_frag_first``,
       ``s_link_frag_last``, ``s_link_frag_trunc``, ``s_link_frag_error``,
       ``s_link_frag_shift``
     - in
     - 4, 4 x 14, 4, 4, 4, 4, 4 x 3
     - fragment descriptors of the four ingress units
   * - ``s_link_data_valid``, ``s_link_data_ready``, ``s_link_data``,
       ``s_link_data_last``
     - in, out, in, in
     - 4, 4, 4 x 256, 4
     - fragment data of the four ingress units
   * - ``m_alloc_valid``, ``m_alloc_ready``, ``m_alloc_dest``
     - out, in, out
     - 1, 1, 5
     - slot request
   * - ``s_alloc_rsp_valid``, ``s_alloc_rsp_ok``, ``s_alloc_rsp_slot``
     - in
     - 1, 1, 14
     - slot response, in request order
   * - ``m_alloc_cancel_valid``, ``m_alloc_cancel_slot``
     - out
     - 1, 14
     - return of a slot whose cut was refused after allocation
   * - ``m_reserve_valid``, ``m_reserve_ready``, ``m_reserve_dest``
     - out, in, out
     - 1, 1, 5
     - sequence number request
   * - ``s_reserve_rsp_valid``, ``s_reserve_rsp_ok``, ``s_reserve_rsp_seq``,
       ``s_reserve_rsp_epoch``, ``s_reserve_rsp_pos``
     - in
     - 1, 1, 32, 8, 14
     - sequence number response, in request order
   * - ``m_record_valid``, ``m_record_ready``, ``m_record_dest``,
       ``m_record_seq``, ``m_record_slot``, ``m_record_length``
     - out, in, out, out, out, out
     - 1, 1, 5, 32, 14, 14
     - frame recorded in flight, issued with the descriptor
   * - ``s_wbuf_room``
     - in
     - 1
     - the DRAM write buffer has room for a maximum frame
   * - ``m_frame_data_valid``, ``m_frame_data_ready``, ``m_frame_data``,
       ``m_frame_data_last``
     - out, in, out, out
     - 1, 1, 256, 1
     - payload words, to the write buffer and the port queue together
   * - ``m_frame_desc_valid``, ``m_frame_desc_ready``, ``m_frame_desc``
     - out, in, out
     - 1, 1, 256
     - metadata word after the last payload word
   * - ``m_frame_port``
     - out
     - 2
     - port queue of the frame, held from its first word to its descriptor

At the top level the data and descriptor outputs each pass through a
``bru_axis_fork``, whose outputs go to the write buffer and to the queue of
``m_frame_port``. The scheduler's queue reservation and ``s_wbuf_room`` keep
both sides ready in practice.

bru_slot_alloc
--------------

Parameters ``NUM_SLOTS`` (16,384), ``NUM_DESTS`` (32), ``WRITE_REFS`` (64,
slots between allocation and their first read take, which is the record of
the frame), ``READ_REFS`` (249, slots with a read entry) and ``FIRST_REFS``
(212 of those, for the entries that the record moves, with their write
reference, into the first-copy part). The other 37 read entries are for pops
of slots that no longer have an entry. The free list is striped over eight
banks and is filled after reset in ``NUM_SLOTS / 8`` cycles.

Each read part holds every reference that can meet in it and 8 entries more,
for its free candidate and for entries that wait for their drain:

.. list-table::
   :header-rows: 1

   * - references
     - part
     - bound
   * - first copies in four new-frame queues of 32 and one in progress per port
     - first copy (212)
     - 132
   * - write references whose first copy has left: 32 write-buffer frames, one
       metadata word offered, 8 writes given up whose no-copy report is not
       yet back and 2 completions on their way to the allocator
     - first copy
     - 43
   * - pops that find the slot's entry still there
     - first copy
     - 29
   * - pops of slots without an entry: 16 contexts and read no-copy reports
       of the memory interface (pops stop while they are full), 4 reads in the
       tracker's read queue, 4 frames being sent, and 5 read reports past the
       read no-copy queue (two intake stages, the taken output, the memory
       interface's drop register and the drop input of the allocator)
     - pop (37)
     - 29

A read entry counts up to seven reads of one slot: a first copy or one pop
of its expiries, and one pop for each replay mark that passed it while the
earlier pops were still held.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_quota``
     - in
     - 1, 5, 15
     - per-destination quota rows
   * - ``s_alloc_valid``, ``s_alloc_ready``, ``s_alloc_dest``
     - in, out, in
     - 1, 1, 5
     - slot request
   * - ``m_alloc_rsp_valid``, ``m_alloc_rsp_ok``, ``m_alloc_rsp_slot``
     - out
     - 1, 1, 14
     - response in request order; refused when the pool is empty, the
       destination is at quota, no write reference is free, or the free list
       is still being filled after reset; the slot holds a write reference
   * - ``s_cancel_valid``, ``s_cancel_slot``
     - in
     - 1, 14
     - unused slot back to the pool
   * - ``s_write_done_valid``, ``s_write_done_slot``
     - in
     - 1, 14
     - drop the write reference: an OKAY write, or a write given up whose
       no-copy report the tracker has returned
   * - ``s_release_valid``, ``s_release_slot``, ``s_release_dest``
     - in
     - 4, 4 x 14, 4 x 5
     - acknowledged, up to four per cycle
   * - ``s_read_ref_valid``, ``s_read_ref_slot``
     - in
     - 2, 2 x 14
     - take a read reference: lane 0 a retransmission pop, lane 1 the
       splicer's record of a new frame (its first copy)
   * - ``s_read_drop_valid``, ``s_read_drop_slot``
     - in
     - 5, 5 x 14
     - drop a read reference: lanes 0 to 3 the builders, lane 4 a read given
       up by the memory interface, once the tracker has returned its no-copy
       report
   * - ``m_cancel_valid``, ``m_cancel_ready``, ``m_cancel_slot``
     - out, in, out
     - 1, 1, 14
     - timer cancel when a slot is freed
   * - ``m_dest_room``
     - out
     - ``NUM_DESTS``
     - destination is under quota and a slot can be handed out
   * - ``m_dest_occupancy``
     - out
     - ``NUM_DESTS`` x 15
     - slots held per destination
   * - ``m_dest_empty``
     - out
     - ``NUM_DESTS``
     - destination holds no slot: occupancy zero and no request of it in the
       decide stage; falls the cycle after a grant
   * - ``m_fill_done``
     - out
     - 1
     - the free list is filled (``STATUS.FILL_DONE``)

bru_mem_if
----------

Parameters ``WBUF_WORDS`` (1,024 payload words in the write buffer),
``WBUF_FRAMES`` (32 frames in the write buffer), ``RETX_WORDS`` (512 payload
words per port in the retransmit queue), ``RETX_FRAMES`` (4 frames per port in
the retransmit queue), ``NUM_DESTS`` (32) and ``AXI_ID_W`` (4, so 16 read IDs).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_dram_base``, ``cfg_slot_size_log2``
     - in
     - 40, 4
     - levels
   * - ``cfg_mem_write_weight``, ``cfg_mem_read_weight``
     - in
     - 16, 16
     - AW and AR quanta in bytes (``MEM_WEIGHT``), levels
   * - ``s_frame_data_valid``, ``s_frame_data_ready``, ``s_frame_data``,
       ``s_frame_data_last``
     - in, out, in, in
     - 1, 1, 256, 1
     - payload words from the splicer
   * - ``s_frame_desc_valid``, ``s_frame_desc_ready``, ``s_frame_desc``
     - in, out, in
     - 1, 1, 256
     - metadata words from the splicer
   * - ``m_wbuf_room``
     - out
     - 1
     - room for a maximum frame
   * - ``m_write_done_valid``, ``m_write_done_slot``, ``m_write_done_nocopy``
     - out
     - 1, 14, 1
     - drop the write reference: the slot's write ended OKAY in the cycle
       before, or, with ``m_write_done_nocopy`` set, a write given up has had
       its no-copy report returned
   * - ``m_nocopy_valid``, ``m_nocopy_ready``, ``m_nocopy_dest``,
       ``m_nocopy_pos``, ``m_nocopy_slot``, ``m_nocopy_write``
     - out, in, out, out, out, out
     - 1, 1, 5, 14, 14, 1
     - a write (``m_nocopy_write`` set) or a read was given up; the tracker
       marks the entry as having no copy
   * - ``s_nocopy_taken_valid``, ``s_nocopy_taken_slot``,
       ``s_nocopy_taken_write``
     - in
     - 1, 14, 1
     - pulse, at most one per cycle: the tracker has taken a no-copy report of
       this slot and kind, so its reference can drop
   * - ``m_read_drop_valid``, ``m_read_drop_slot``
     - out
     - 1, 14
     - drop the read reference of a read given up, in the cycle after its
       report's return (allocator lane 4)
   * - ``m_err_read_fail``
     - out
     - 1
     - a read was given up (``ERR_STATUS.READ_FAIL``)
   * - ``s_read_valid``, ``s_read_ready``, ``s_read_port``, ``s_read_slot``,
       ``s_read_dest``, ``s_read_seq``, ``s_read_length``, ``s_read_epoch``,
       ``s_read_pos``, ``s_read_retries``
     - in, out, in, in, in, in, in, in, in, in
     - 1, 1, 2, 14, 5, 32, 14, 8, 14, 4
     - retransmission read
   * - ``m_retx_room``
     - out
     - 4
     - the port's retransmit queue and the reorder buffer hold a maximum
       frame
   * - ``m_retx_desc_valid``, ``m_retx_desc_ready``, ``m_retx_desc``
     - out, in, out
     - 4, 4, 4 x 256
     - retransmit queue descriptors per port
   * - ``m_retx_data_valid``, ``m_retx_data_ready``, ``m_retx_data``,
       ``m_retx_data_last``
     - out, in, out, out
     - 4, 4, 4 x 256, 4
     - retransmit queue payload per port
   * - ``m_dest_reading``
     - out
     - 32
     - the destination has a read accepted whose descriptor has not yet been
       taken from its retransmit queue, and which was not given up
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - out/in
     - as ``bru_top``
     - the AXI4 manager of the top level
   * - ``m_err_write``, ``m_err_read``, ``m_err_unexpected``,
       ``m_stat_write_retry``
     - out
     - 1 each
     - event pulses; ``m_stat_write_retry`` pulses once per burst written
       again, ``m_err_read`` once per failed read attempt (so four times for
       a read that is given up), and unexpected responses that meet in one
       cycle give one pulse each, in later cycles

``m_err_read_fail`` pulses in the cycle after a read is given up, after its
last failed attempt or without an AR for a slot whose write was given up,
while ``m_err_read`` counts ``DRAM_READ_ERROR``. ``m_err_write`` pulses in the
cycle after a write is given up.

A write or read that is given up returns its context, its queue space and its
write-buffer entry at once, and the lost-slot map is set then. Its slot
reference stays until the tracker returns the report on ``s_nocopy_taken_*``,
so the slot cannot be freed and handed to another frame while the report
waits. A returned read drops its reference on ``m_read_drop`` in the next
cycle. A returned write waits in an 8-entry queue and leaves on
``m_write_done`` with the no-copy flag in a cycle without an OKAY completion.
Every give-up takes a B cycle without an OKAY completion, so the queue never
holds more than the write reports that were outside it when it last ran
empty: 4 in the write no-copy queue (BREADY is low while it is full), 2 in the
tracker's intake, 1 on the taken output and 1 arriving.

Each port's retransmit queue is also the reorder buffer of the reads issued
for that port. A read accepted on ``s_read`` takes a queue entry and the
payload words of its frame at once, so R data is never held off and frames
leave each queue in the order of their pops. A frame is offered (descriptor,
then its payload words) once all its beats have arrived without error and its
metadata word matches. A frame that is given up is skipped. ``m_retx_room`` is
high while the port's queue has a free entry and 280 free words and the
no-copy queue has room for every read that could still be given up. It is low
in the cycle after each accepted read. ``s_read_ready`` is the room of the
read's port, so a read without room waits.

A read waits before its first AR while the write buffer holds a write of the
same slot that has not ended, or while a frame that was entering when the
read was taken has not shown its slot or shows the read's slot. The slot is
shown from the cycle after the frame's metadata word is offered, so a read
of another slot never waits for a record to be freed. A waiting read is
parked and reads of other slots pass it, and the wait lasts no longer than
that write and its retries. A write that was given up has ended,
but its slot holds no valid frame. A map of one bit per slot records whether
the slot's latest write was given up, and a read that finds its bit set ends
at once without an AR, as a read given up: ``m_err_read_fail`` pulses,
its entry is reported on ``m_nocopy_*`` and ``m_err_read`` stays low.

AW and AR issue take turns by deficit round robin with the two quanta. A grant
is held until its handshake, and a new decision is made in the cycle after,
so a direction issues one burst address at most every two cycles. A write
grant that has waited 256 cycles for ``m_axi_awready`` is taken as stalled,
and reads then get one turn beside it. The turn adds the read quantum if the
read deficit does not cover the head burst, grants reads one burst at a time
while the deficit covers them and charges each, and ends at the first read it
cannot pay for. The end clears the write's wait count, so the next turn comes
after another 256 cycles. A change of either weight sets the write deficit to
zero and the read deficit to the new read quantum in the next cycle without a
handshake. A direction has work
from the intake of its frame until its last burst address is taken. While
only one direction has work it issues without charge, and the other direction
gets the next turn with a full quantum as soon as it has work, so a read that
finds reads idle waits for at most the write burst already granted. While both
have work, a burst is issued only when its direction's deficit covers its
bytes. A direction whose next burst is not yet formed lets the other issue
what its deficit covers, so a read that waits for a write never holds that
write up.

bru_window
----------

Parameter ``NUM_DESTS`` (32, from ``BRU_DEST_W``), which ``bru_top`` sets to
its own. The frame state is sized by ``BRU_POS_W`` (16,384 entries). Widths
below are at 32 destinations.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_enable``,
       ``cfg_dest_port``, ``cfg_dest_region_base``, ``cfg_dest_region_log2``,
       ``cfg_dest_window_limit``, ``cfg_dest_start_seq``,
       ``cfg_dest_retry_limit``, ``cfg_dest_epoch``
     - in
     - 1, 5, 1, 2, 14, 4, 13, 32, 4, 8
     - destination rows; a session start loads the epoch from the row
   * - ``s_reserve_valid``, ``s_reserve_ready``, ``s_reserve_dest``
     - in, out, in
     - 1, 1, 5
     - sequence number request (splicer side above)
   * - ``m_reserve_rsp_valid``, ``m_reserve_rsp_ok``, ``m_reserve_rsp_seq``,
       ``m_reserve_rsp_epoch``, ``m_reserve_rsp_pos``
     - out
     - 1, 1, 32, 8, 14
     - sequence number response
   * - ``s_record_valid``, ``s_record_ready``, ``s_record_dest``,
       ``s_record_seq``, ``s_record_slot``, ``s_record_length``
     - in, out, in, in, in, in
     - 1, 1, 5, 32, 14, 14
     - frame recorded in flight
   * - ``s_ack_valid``, ``s_ack_ready``, ``s_ack_dest``, ``s_ack_epoch``,
       ``s_ack_cum``, ``s_ack_trigger``, ``s_ack_bitmap``, ``s_ack_echo``
     - in, out, in, in, in, in, in, in
     - 4, 4, 4 x 5, 4 x 8, 4 x 32, 4 x 32, 4 x 64, 4 x 32
     - decoded acks from the four parsers
   * - ``s_expire_valid``, ``s_expire_ready``, ``s_expire_slot``,
       ``s_expire_dest``, ``s_expire_pos``, ``s_expire_epoch``
     - in, out, in, in, in, in
     - 1, 1, 14, 5, 14, 8
     - timer expiry
   * - ``s_nocopy_valid``, ``s_nocopy_ready``, ``s_nocopy_dest``,
       ``s_nocopy_pos``, ``s_nocopy_slot``, ``s_nocopy_write``
     - in, out, in, in, in, in
     - 1, 1, 5, 14, 14, 1
     - entry has no DRAM copy (from the memory interface), of a write when
       ``s_nocopy_write`` is set, else of a read
   * - ``m_nocopy_taken_valid``, ``m_nocopy_taken_slot``,
       ``m_nocopy_taken_write``
     - out
     - 1, 14, 1
     - pulse in the cycle after the pipeline takes a no-copy report, live or
       not, with its slot and kind, at most one per cycle
   * - ``s_replay_valid``, ``s_replay_ready``, ``s_replay_dest``,
       ``s_replay_restart``
     - in, out, in, in
     - 1, 1, 5, 1
     - replay mark of a failover, or of a restart when ``s_replay_restart``
       is set; the epoch is bumped by the tracker; taken at once without a
       mark when the destination is not enabled
   * - ``s_halt_valid``, ``s_halt_ready``, ``s_halt_dest``, ``s_halt_epoch``
     - in, out, in, in
     - 1, 1, 5, 8
     - dead report accepted with no standby; the destination becomes HALTED
       if the epoch is current and the destination enabled, and the halt is
       dropped otherwise; not ready in the take cycle of a restart of the
       same destination
   * - ``s_pump_room``
     - in
     - 4
     - per-port room for a popped frame (``m_retx_room``)
   * - ``s_dest_empty``
     - in
     - 32
     - destination holds no slot (the allocator's ``m_dest_empty``); a
       destination stays DRAINING after its walk until this is set, which
       covers every no-copy report of the destination not yet returned
   * - ``m_read_valid``, ``m_read_ready``, ``m_read_port``, ``m_read_slot``,
       ``m_read_dest``, ``m_read_seq``, ``m_read_length``, ``m_read_epoch``,
       ``m_read_pos``, ``m_read_retries``
     - out, in, out, out, out, out, out, out, out, out
     - 1, 1, 2, 14, 5, 32, 14, 8, 14, 4
     - pops as retransmission reads (``s_read_*`` of the memory interface)
   * - ``m_read_ref_valid``, ``m_read_ref_slot``
     - out
     - 1, 14
     - read reference taken with each pop
   * - ``m_release_valid``, ``m_release_slot``, ``m_release_dest``
     - out
     - 4, 4 x 14, 4 x 5
     - acknowledged frames
   * - ``m_dead_valid``, ``m_dead_dest``, ``m_dead_epoch``
     - out
     - 1, 5, 8
     - retry limit reached
   * - ``m_rtt_valid``, ``m_rtt_dest``, ``m_rtt_echo``
     - out
     - 1, 5, 32
     - accepted ack's echoed timestamp
   * - ``m_dest_room``
     - out
     - 32
     - window has room for another frame
   * - ``m_dest_base``, ``m_dest_epoch``
     - out
     - 32 x 32, 32 x 8
     - current ``base`` and epoch per destination
   * - ``m_dest_halted``
     - out
     - 32
     - destination halted, because a needed frame has no copy or by a halt
   * - ``m_dest_nocopy``
     - out
     - 32
     - destination halted because a needed frame has no copy
       (``STATUS.NOCOPY``), cleared with the halt by a restart take or a drain
   * - ``m_stat_ack``, ``m_stat_ack_ignored``, ``m_stat_expire_dropped``
     - out
     - 1 each
     - event pulses, without the destination they belong to
   * - ``m_err_record``
     - out
     - 1
     - a record was dropped: its destination was not enabled (a frame cut
       before its session ended) or it fell outside ``[base, next)``; its
       slot is released

An ack and an expiry accepted in the same cycle are applied ack first.

The take of a restart increments the epoch, clears the halt (also one raised
by the frame state in that cycle, whose cause the mark finds again) and starts
the mark. The destination reads DEAD while the mark runs and ACTIVE when it
ends, or HALTED again if the mark reaches an entry without a copy. A failover
mark ends in STANDBY as before, and one taken while the destination is HALTED
leaves it HALTED. A halt offered in the take cycle of a restart of its
destination waits one cycle, so it is judged against the new epoch and
dropped.

bru_egress_sched (one per port)
-------------------------------

Parameters ``PORT``, ``NUM_DESTS`` (32, a power of two), ``CLK_MHZ`` (533),
``QUEUE_WORDS`` (576) and ``QUEUE_FRAMES`` (32), the last two matching the
builder's new-frame queue.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_port_rate_25g``, ``cfg_port_retx_share``
     - in
     - 1, 8
     - this port's rate and retransmit share
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_enable``,
       ``cfg_dest_port``, ``cfg_dest_weight``, ``cfg_dest_intake_burst``,
       ``cfg_dest_retx_rate``
     - in
     - 1, 5, 1, 2, 8, 16, 16
     - destination rows (``INTAKE.RATE`` comes from the loss monitor)
   * - ``s_dest_intake_rate``
     - in
     - ``NUM_DESTS`` x 16
     - effective intake rate per destination (``bru_loss_monitor``)
   * - ``s_dest_ready``, ``s_dest_window_room``, ``s_dest_quota_room``,
       ``s_dest_resolved``, ``s_dest_halted``
     - in
     - ``NUM_DESTS`` each
     - eligibility inputs; ``s_dest_halted`` blocks new cuts
   * - ``m_cut_valid``, ``m_cut_ready``, ``m_cut_dest``
     - out, in, out
     - 1, 1, 5
     - cut request to the splicer
   * - ``s_cut_done_valid``, ``s_cut_done_ok``, ``s_cut_done_dest``,
       ``s_cut_done_length``
     - in
     - 1, 1, 5, 14
     - cut result
   * - ``s_queue_credit_valid``, ``s_queue_credit_words``
     - in
     - 1, 9
     - the builder freed a frame of the new-frame queue: payload words plus
       one
   * - ``s_retx_sent_valid``, ``s_retx_sent_length``
     - in
     - 1, 14
     - a retransmission left the port (charged to the port bucket)
   * - ``s_pop_valid``, ``s_pop_dest``, ``s_pop_length``,
       ``s_pop_retries``
     - in
     - 1, 5, 14, 4
     - a retransmission pop (the window tracker's ``m_read`` handshake),
       given to all four schedulers, and each charges only its own
       destinations; a retry count of zero marks a replay pop
   * - ``s_expiry_valid``, ``s_expiry_dest``
     - in
     - 1, 5
     - an expiry counted in ``EXPIRIES`` (the window tracker's
       ``m_stat_expiry_*``); an expiry of this port's destination gates its
       next pops as expired frames
   * - ``s_tick``
     - in
     - 1
     - microsecond tick
   * - ``s_refill_valid``, ``s_refill_dest``
     - in
     - 1, 5
     - pulse: fill the destination's intake bucket to its burst (the loss
       monitor's ``m_session_*``, one cycle after the take); only a
       destination of this port is filled
   * - ``m_dest_cut_busy``
     - out
     - ``NUM_DESTS``
     - the destination has a cut in flight on this port, or a frame cut for
       this port whose queue credit the builder has not yet returned
   * - ``m_dest_pop_allow``
     - out
     - ``NUM_DESTS``
     - pops of the destination are allowed. It is low for other ports' and
       disabled destinations, in reset, and in the three cycles after a pop
       of the destination

``m_dest_pop_allow`` follows a pop's charge from the fourth cycle after the
handshake. A tick and a cut result reach it once the buckets have taken them,
a tick within a few cycles and a cut result after the charge queue, and the
unit test allows 64 cycles for both. A commit reaches its destination's part
fill and depth within 4 cycles, the enabled weight sum within 3 and a grant
within 24. The part buckets take no tick in the three cycles after a row
write, so a tick waits for the new values.

A refill reaches the intake bucket two cycles after the pulse and sets the
destination's replay flag. A pop of the destination in the cycle of the pulse
was made under the old session and is not charged to the intake bucket, and
the retransmit bucket is left as it is.

A new frame carries no destination on its way into the builder, which learns
it from the descriptor after the payload. The scheduler therefore keeps its
destination in ``m_dest_cut_busy`` until the builder returns the frame's queue
credit, which comes after the descriptor has entered the builder. Credits
return in the order of the cut results, so a queue of destinations
(``QUEUE_FRAMES`` deep) names the frame of each credit. Together with the
builders' ``m_dest_queued`` this leaves no cycle in which a new frame of the
destination is between its grant and its last beat on the port and neither bit
is set.

bru_pkt_builder (one per port)
------------------------------

Parameters ``PORT`` (names the instance only), ``NUM_DESTS`` (32),
``QUEUE_WORDS`` (576 payload words) and ``QUEUE_FRAMES`` (32 descriptors) of
the new-frame queue inside the builder.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``cfg_port_mac``, ``cfg_port_ip``, ``cfg_local_udp_port``,
       ``cfg_port_retx_share``, ``cfg_port_rate_25g``
     - in
     - 48, 32, 16, 8, 1
     - levels of this port
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_server_ip``,
       ``cfg_dest_server_udp``, ``cfg_dest_standby_ip``,
       ``cfg_dest_standby_valid``, ``cfg_dest_restart``,
       ``cfg_dest_server_parity``
     - in
     - 1, 5, 32, 16, 32, 1, 1, 1
     - destination rows: the server IP goes to the entry of
       ``cfg_dest_server_parity``, and the standby IP to the other entry when
       it is valid and the write is not a restart
   * - ``s_mac_update_valid``, ``s_mac_update_dest``, ``s_mac_update_ip``,
       ``s_mac_update_mac``
     - in
     - 1, 5, 32, 48
     - a MAC and the IP address it belongs to (``bru_arp``), written into
       every entry of the destination that holds that IP address; the only
       source of the Ethernet destination address
   * - ``s_dest_base``, ``s_dest_epoch``, ``s_dest_state``
     - in
     - ``NUM_DESTS`` x 32, ``NUM_DESTS`` x 8, ``NUM_DESTS`` x 3
     - from the window tracker; a frame whose destination is DRAINING or
       DISABLED at its issue or launch is discarded
   * - ``s_time_us``
     - in
     - 32
     - microsecond time
   * - ``s_new_data_valid``, ``s_new_data_ready``, ``s_new_data``,
       ``s_new_data_last``
     - in, out, in, in
     - 1, 1, 256, 1
     - new-frame payload for this port; word counts come from the descriptor
   * - ``s_new_desc_valid``, ``s_new_desc_ready``, ``s_new_desc``
     - in, out, in
     - 1, 1, 256
     - new-frame descriptors for this port
   * - ``s_retx_desc_valid``, ``s_retx_desc_ready``, ``s_retx_desc``
     - in, out, in
     - 1, 1, 256
     - retransmit queue descriptors of the memory interface
   * - ``s_retx_data_valid``, ``s_retx_data_ready``, ``s_retx_data``,
       ``s_retx_data_last``
     - in, out, in, in
     - 1, 1, 256, 1
     - retransmit queue payload of the memory interface
   * - ``s_ctl_tvalid``, ``s_ctl_tready``, ``s_ctl_tdata``, ``s_ctl_tkeep``,
       ``s_ctl_tlast``
     - in, out, in, in, in
     - 1, 1, 64, 8, 1
     - control frames (ARP), sent first at a frame boundary
   * - ``m_mac_tx_tvalid``, ``m_mac_tx_tready``, ``m_mac_tx_tdata``,
       ``m_mac_tx_tkeep``, ``m_mac_tx_tlast``
     - out, in, out, out, out
     - 1, 1, 64, 8, 1
     - MAC transmit stream
   * - ``m_queue_credit_valid``, ``m_queue_credit_words``
     - out
     - 1, 9
     - to the scheduler
   * - ``m_arm_valid``, ``m_arm_ready``, ``m_arm_slot``, ``m_arm_dest``,
       ``m_arm_pos``, ``m_arm_epoch``, ``m_arm_retries``
     - out, in, out, out, out, out, out
     - 1, 1, 14, 5, 14, 8, 4
     - timer arm at header insertion
   * - ``m_read_drop_valid``, ``m_read_drop_slot``
     - out
     - 1, 14
     - a data frame, new or retransmitted, has left after its arm was
       accepted, or a retransmission of an old epoch was discarded
   * - ``m_dest_queued``
     - out
     - ``NUM_DESTS``
     - the destination has a frame in this builder, from its descriptor
       (new-frame queue input or retransmit queue head) to its read drop.
       Payload words carry no destination, so the words before a new
       frame's descriptor are covered by the scheduler's
       ``m_dest_cut_busy``
   * - ``m_retx_sent_valid``, ``m_retx_sent_dest``, ``m_retx_sent_length``
     - out
     - 1, 5, 14
     - to the scheduler
   * - ``m_stat_frame``, ``m_stat_retx``, ``m_stat_bytes``, ``m_stat_dest``
     - out
     - 1, 1, 14, 5
     - one pulse per data frame sent, new or retransmitted, with its payload
       bytes and destination; control frames give no pulse

The top level adds the 74 header bytes to ``m_stat_bytes`` before
``TX_BYTES`` counts it.

Each destination has two address entries of IP address and MAC, and the UDP
port is one per destination. A frame reads the destination's epoch and the
entry of the epoch's low bit in one cycle (issue), and its IP header, UDP
checksum, Ethernet destination and transport epoch all come from that read.
Base and time are read later, when the frame is launched into insertion. A
new frame that yields to a retransmission before its launch is issued again
later, and its last issue counts. A retransmission whose descriptor epoch
differs from the epoch at issue is discarded. The timing seen at the ports:

- a row write is used by frames issued from the second cycle after it;
- a MAC update is compared with the entries as left by the row writes up to
  its own cycle (a row write in the same cycle counts first) and is used by
  frames issued from the third cycle after it.

bru_rx_parser (one per port)
----------------------------

Parameters ``PORT``, ``NUM_DESTS`` (32) and ``ACK_FIFO_DEPTH`` (16).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_mac_rx_tvalid``, ``s_mac_rx_tready``, ``s_mac_rx_tdata``,
       ``s_mac_rx_tkeep``, ``s_mac_rx_tlast``, ``s_mac_rx_tuser``
     - in, out, in, in, in, in
     - 1, 1, 64, 8, 1, 1
     - MAC receive stream; ``tready`` is low only while ``rst`` is high
   * - ``cfg_port_enable``, ``cfg_port_mac``, ``cfg_port_ip``,
       ``cfg_local_udp_port``, ``cfg_junk_rate``
     - in
     - 1, 48, 32, 16, 16
     - this port's settings and the junk limit
   * - ``s_time_us``
     - in
     - 32
     - microsecond time; bits 31:10 number the rate window
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_port``,
       ``cfg_dest_server_ip``, ``cfg_dest_server_udp``
     - in
     - 1, 5, 2, 32, 16
     - source filter rows
   * - ``m_ack_valid``, ``m_ack_ready``, ``m_ack_dest``, ``m_ack_epoch``,
       ``m_ack_cum``, ``m_ack_trigger``, ``m_ack_bitmap``, ``m_ack_echo``
     - out, in, out, out, out, out, out, out
     - 1, 1, 5, 8, 32, 32, 64, 32
     - decoded acks from the port's ack FIFO
   * - ``m_arp_valid``, ``m_arp_ready``, ``m_arp_frame``, ``m_arp_length``
     - out, in, out, out
     - 1, 1, 512, 7
     - one received ARP frame, its first 64 bytes and its length, held
       until taken at any rate; an ARP frame that finds the previous one
       still held is dropped without a count
   * - ``m_stat_ack``, ``m_stat_ack_dropped``, ``m_stat_junk``,
       ``m_stat_bad_checksum``, ``m_stat_filtered``
     - out
     - 1 each
     - event pulses

bru_ctrl
--------

Parameters ``NUM_DESTS`` (32), ``FRAME_STATE_ENTRIES`` (16,384),
``STAGING_PAGES`` (256) and ``CLK_MHZ`` (533). The unit holds the registers,
the shadow rows, the commit checks, the statistics counters and the
interrupts.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_axil_*``, ``irq``
     - in/out
     - as ``bru_top``
     - AXI4-Lite control port and the interrupt
   * - ``cfg_*``
     - out
     - see Run-time configuration
     - configuration levels and row writes
   * - ``m_dest_port_pending``
     - out
     - ``NUM_DESTS``
     - a port change of the destination waits; the top level holds its cuts
   * - ``s_dest_busy``
     - in
     - ``NUM_DESTS``
     - the destination has work on its old port, which defers a port change
   * - ``s_stream_held``
     - in
     - 64
     - ``m_stream_held`` of the four ingress units, connected without a
       register; the stream counts in the staging rule
   * - ``m_tick``, ``m_time_us``
     - out
     - 1, 32
     - microsecond tick and ``TIME_US``
   * - ``s_fill_done``
     - in
     - 1
     - ``STATUS.FILL_DONE``
   * - ``s_dest_state``, ``s_dest_epoch``, ``s_dest_base``, ``s_dest_next``,
       ``s_dest_resolved``, ``s_dest_nocopy``
     - in
     - ``NUM_DESTS`` x (3, 8, 32, 32, 1, 1)
     - live destination status for ``DEST.STATUS``, ``SEQ_BASE`` and
       ``SEQ_NEXT``, and the state used by the commit checks
   * - ``s_failover_valid``, ``s_failover_dest``
     - in
     - 1, 5
     - pulse, always taken (``m_failover_*`` of the loss monitor): swap the
       standby address into the destination row and write the row to the
       units; counts ``FAILOVERS``; dropped for a destination whose ENABLE is
       clear
   * - ``s_restart_taken_valid``, ``s_restart_taken_dest``,
       ``s_restart_refused_valid``, ``s_restart_refused_dest``
     - in
     - 1, 5, 1, 5
     - pulses, always taken (``m_restart_taken_*`` and
       ``m_restart_refused_*`` of the loss monitor): the destination's restart
       has ended
   * - ``s_stat_link_event``, ``s_stat_link_truncated``,
       ``s_stat_link_disabled_beat``, ``s_stat_link_framing_error``,
       ``s_stat_link_tuser_error``, ``s_err_link_quota_overrun``,
       ``s_err_link_staging_full``
     - in
     - 4 each
     - link pulses
   * - ``s_stat_port_frame``, ``s_stat_port_bytes``, ``s_stat_port_retx``,
       ``s_stat_port_dest``
     - in
     - 4, 4 x 14, 4, 4 x 5
     - frames sent per port, with the bytes for ``TX_BYTES`` and the
       destination for ``STAT_DEST.RETX_FRAMES``
   * - ``s_stat_port_ack``, ``s_stat_port_ack_dropped``,
       ``s_stat_port_junk``, ``s_stat_port_bad_checksum``,
       ``s_stat_port_filtered``
     - in
     - 4 each
     - receive pulses
   * - ``s_stat_dest_frame``, ``s_stat_dest_frame_index``
     - in
     - 1, 5
     - a new frame cut for the destination
   * - ``s_stat_dest_ack``, ``s_stat_dest_ack_ignored``,
       ``s_stat_dest_ack_index``
     - in
     - 1, 1, 5
     - an ack accepted or ignored for the destination
   * - ``s_stat_dest_expiry``, ``s_stat_dest_expiry_index``
     - in
     - 1, 5
     - a counted expiry of the destination
   * - ``s_stat_write_retry``, ``s_stat_read_error``,
       ``s_stat_expire_dropped``
     - in
     - 1 each
     - global counter pulses
   * - ``s_err_write_fail``, ``s_err_read_fail``, ``s_err_unexpected``
     - in
     - 1 each
     - ``ERR_STATUS`` pulses; the write-fail and unexpected pulses also count
       ``DRAM_WRITE_FAIL`` and ``DRAM_UNEXPECTED``
   * - ``s_event_failover``, ``s_event_halted``
     - in
     - 1 each
     - ``INT_STATUS.FAILOVER`` and ``INT_STATUS.HALTED`` pulses, also counting
       ``DEAD_REPORTS`` and ``HALTS``
   * - ``s_stat_dest_backoff``, ``s_stat_dest_backoff_index``
     - in
     - 1, 5
     - an intake backoff of the destination (``m_stat_backoff*`` of the loss
       monitor): ``BACKOFFS`` and ``INT_STATUS.BACKOFF``
   * - ``s_stat_arp_request``, ``s_stat_arp_reply``, ``s_stat_arp_answered``,
       ``s_stat_arp_limited``
     - in
     - 1 each
     - ARP pulses of ``bru_arp``; a reply also sets
       ``INT_STATUS.ARP_RESOLVED``
   * - ``s_err_arp_fail``, ``s_err_arp_fail_index``
     - in
     - 1, 5
     - a failed resolution of the destination: ``ARP_FAILURES`` and
       ``ERR_STATUS.ARP_FAIL``
   * - ``s_err_late_expiry``
     - in
     - 1
     - an expiry later than one tick after its deadline (``m_stat_late`` of
       the timer wheel): ``LATE_EXPIRIES`` and ``ERR_STATUS.LATE_EXPIRY``

A failover pulse sets a pending bit of its destination. The commit engine
swaps pending rows one at a time, in round-robin order, ahead of a waiting
commit (which is held until the engine is free), and writes each swapped row
to the units in the cycle after the swap, with the port in use. A commit or a
port move of the destination that writes its row in or after the cycle of the
pulse carries the swap itself, taking the standby of the active row, and a
commit also writes the swap into the shadow row and clears the pending bit.
So every row of the destination written after the pulse carries the swapped
address. A commit that clears ``ENABLE`` takes the swap in the same way, so a
swap never waits past the end of its session, and a pulse that arrives after
``ENABLE`` is clear is dropped.

The engine keeps a parity bit per destination for ``cfg_dest_server_parity``.
A session start sets it to bit 0 of the row's ``EPOCH``, each failover pulse
inverts it, and a restart commit inverts it once, however often the
destination is committed again while the restart is outstanding. A commit with
``ENABLE`` on a destination seen HALTED is a restart. It stays outstanding
until a restart-taken or restart-refused pulse of the destination, or until a
commit that is not a restart. A pulse in the cycle of a commit already counts,
so that commit is a new restart under the next parity. The state the
destination shows is not used to end a restart. It is not checked for
``EPOCH_REUSED`` and it drops a swap still pending. A failover pulse that
finds a restart outstanding (a failover taken while the destination was
HALTED) swaps nothing and writes the active row again as a restart under the
new parity, because the loss monitor drops the first restart row as belonging
to the old parity. A stream commit is checked against
``PAYLOAD_SIZE + 16 + SKID + XOFF_HYSTERESIS``, which the engine keeps as a
registered sum of the global values two cycles behind them.

The engine keeps the active enable, ``QUOTA`` and charge of all 64 streams in
flip-flops, with the held flags registered once. In every cycle a stream whose
held flag is low takes its quota as charge, or zero while disabled. A stream
commit forms the staging sum of its link anew in three registered steps. The
first samples the charges and held flags of the link, with the other streams
counted when enabled or held and added in pairs. The second adds the pairs into
two halves and forms the new charge of the committed stream. The third adds
the halves, the new charge and 512 bytes per counted stream. The sample is
taken two cycles or more after the row write of the commit before, so a beat
that the ingress took before that row disabled its stream is already seen as
held. The stream check takes six engine steps, from the shadow read to the
outcome.

bru_loss_monitor
----------------

Parameter ``NUM_DESTS`` (32). Each destination keeps its loss average
(``bru_loss_monitor_average``: the waiting transmissions, a waiting expiry and
the loss rate), its dead threshold with a compare in every cycle, its epoch,
and bits for enable, standby, a lock on the current epoch and a waiting
failover, restart, halt and event. Two round-robin arbiters hand the waiting
replays and halts to the outputs one per cycle, and the lowest waiting event
bit leaves in each cycle. The intake rate steps of all destinations share one
scan (``bru_loss_monitor_step``). The row's rate, backoff threshold and
``RTO.MIN`` are in one ``bru_ram_1r1w`` macro and the ticks since the last
step in another. The effective rate and the bits for backed off, tick
pending, period restart and rate restore are flip-flops. Transmission and expiry inputs
are registered and then decoded per destination into registers before they
reach the averages.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_tick``, ``s_time_us``
     - in
     - 1, 32
     - microsecond tick, at least ``NUM_DESTS + 2`` cycles after the one
       before; the time is not used
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_enable``,
       ``cfg_dest_standby_valid``, ``cfg_dest_restart``,
       ``cfg_dest_server_parity``, ``cfg_dest_epoch``,
       ``cfg_dest_intake_rate``, ``cfg_dest_loss_backoff``,
       ``cfg_dest_loss_dead``, ``cfg_dest_rto_min``
     - in
     - 1, 5, 1, 1, 1, 1, 8, 16, 8, 8, 16
     - destination rows
   * - ``s_sent_valid``, ``s_sent_dest``
     - in
     - 4, 4 x 5
     - every data frame sent (the builders' ``m_stat_frame`` and
       ``m_stat_dest``), a sample of 0
   * - ``s_expiry_valid``, ``s_expiry_dest``
     - in
     - 1, 5
     - a counted expiry (the window's ``m_stat_expiry``), a sample of 1
   * - ``s_dead_valid``, ``s_dead_dest``, ``s_dead_epoch``
     - in
     - 1, 5, 8
     - retry-limit dead report (the window's ``m_dead_*``)
   * - ``s_dest_state``
     - in
     - ``NUM_DESTS`` x 3
     - destination state from the window
   * - ``s_dest_srtt``, ``s_dest_srtt_valid``
     - in
     - ``NUM_DESTS`` x (16, 1)
     - SRTT from ``bru_rtt``, the step period
   * - ``m_dest_intake_rate``
     - out
     - ``NUM_DESTS`` x 16
     - effective intake rate, to the schedulers
   * - ``m_replay_valid``, ``m_replay_ready``, ``m_replay_dest``,
       ``m_replay_restart``
     - out, in, out, out
     - 1, 1, 5, 1
     - replay request to the window (``s_replay_*``), flagged as a restart
   * - ``m_halt_valid``, ``m_halt_ready``, ``m_halt_dest``, ``m_halt_epoch``
     - out, in, out, out
     - 1, 1, 5, 8
     - dead report without a standby, to the window (``s_halt_*``)
   * - ``m_session_valid``, ``m_session_dest``
     - out
     - 1, 5
     - pulse in the cycle after the window takes any replay: clears the RTT
       estimate (``bru_rtt`` ``s_session_*``) and fills the intake bucket
       (the schedulers' ``s_refill_*``)
   * - ``m_failover_valid``, ``m_failover_dest``
     - out
     - 1, 5
     - pulse in the cycle after the window takes a failover replay, to
       ``bru_ctrl``
   * - ``m_restart_taken_valid``, ``m_restart_taken_dest``
     - out
     - 1, 5
     - pulse in the cycle after the window takes a restart replay, to
       ``bru_ctrl``
   * - ``m_restart_refused_valid``, ``m_restart_refused_dest``
     - out
     - 1, 5
     - pulse three cycles after a row write with ``cfg_dest_restart`` that
       found the destination out of HALTED or had ``ENABLE`` clear, to
       ``bru_ctrl``
   * - ``m_event_failover``, ``m_event_halted``
     - out
     - 1 each
     - a dead report accepted, a halt taken by the window
   * - ``m_stat_backoff``, ``m_stat_backoff_dest``
     - out
     - 1, 5
     - an intake backoff

Latencies, counted from the cycle in which an input is seen at the port:

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - replay take (``m_replay`` handshake)
     - loss rate and step period cleared at the end of the take cycle; the
       intake rate back at the row's rate two cycles later; session, failover
       or restart-taken pulse in the cycle after the take
   * - row write
     - judged two cycles later against the state seen in the cycle of the
       write; refusal pulse one cycle after that
   * - dead report
     - judged two cycles later against the state seen one cycle later
   * - tick
     - step on the effective rate within 36 cycles, or 68 when a row write
       of the destination or a replay take of any destination meets the step

A report is accepted when the destination is ACTIVE or STANDBY, its epoch is
the monitor's epoch of the destination and no report of that epoch was
accepted before. The last check covers the cycles between the acceptance and
the window's state change. The monitor's epoch is the row's ``EPOCH`` from a
session start on, plus one for every take, which are the only events that
move the window's epoch, so it does not lag the window. A report that meets
the take of its destination is dropped. A row write is judged against the
state of the cycle in which it arrives, before the window applies it, so a
session start or a restart from HALTED is recognized. A row write that clears
``ENABLE`` drops a waiting replay, restart or halt, but one already offered on
``m_replay_*`` or ``m_halt_*`` stays offered, as the handshake requires. A
session start clears them too, and a take drops a waiting halt of its
destination.

A row write with ``cfg_dest_restart`` and ``ENABLE`` is a restart request
when the destination is HALTED and the row's parity is that of the epoch
after every replay of the destination already taken or offered: the
monitor's epoch, one more if the take is in this cycle, and one more if a
replay is on offer. A request sets the destination's restart bit and clears
its failover bit, so a restart replaces a failover that still waits. A
failover already offered goes first, the request is dropped without an
answer, and ``bru_ctrl`` writes the row again with the next parity after that
failover's pulse. A flagged row that finds the destination out of HALTED is
refused with ``m_restart_refused_*``. At every take the loss rate, the intake
rate and its step period are cleared, and a restart raises no dead-report
event and no failover pulse.

bru_arp
-------

Parameter ``NUM_DESTS`` (32). The unit keeps two entries per destination,
2 d and 2 d + 1, and a flip bit per destination names the entry that holds
the server address. Flip-flops hold the IP address, state (off, start,
probe, resolved, hold), reply slot number and known, static, learn, restart
and pending bits of each entry, and the port of each destination. The attempt
count and 32-bit deadline of every entry are in a timer RAM, the MACs in two
RAMs (one per side of the pair) and the IP addresses of each pair in two RAM
copies. Deadlines count microseconds (``s_time_us``), and the refresh time is
``REFRESH_MS`` x 1,000 µs, formed with shifts and subtracts. ``s_tick`` is
not used.

- **Walk.** A pointer visits one entry per cycle in three stages: timer read,
  deadline compare with the MAC, IP and reply slot reads, then action. An
  entry due for a request waits for its port's request slot and is seen again
  2 x ``NUM_DESTS`` cycles later. A row write or a reply that touches the
  entry in the last two stages cancels the action.
- **Replies.** The parsers' frames are decoded into a holding register per
  port and served round robin, one per cycle, so ``s_arp_ready`` is low at
  most three cycles per frame while the held frame is a request. A held reply
  is served only with reply room from the table: no entry points to the next
  reply slot, and no reply is in the frame stage, on its way to the table or
  being applied. A reply is compared with every live entry at once. In the
  next cycle the matching entries become resolved and known and are marked
  with the next of 64 reply slots, which takes the MAC. At its next visit the
  walk copies the MAC into the entry and restarts the refresh deadline. A
  reply skips the entries of a row write in either of those cycles.
- **Row writes.** The row is registered twice, and the old pair addresses are
  read from RAM in between, with a row write of the same destination in the
  read cycle forwarded. The old entries are replaced in the second cycle, and
  static MACs are written to the MAC RAMs then. A walk MAC copy into the same
  RAM in that cycle waits a round. A failover commit flips the pair. A row
  write goes before a reply, and a reply before the walk.
- **Updates.** A reply sets the pending bit of every entry it matches, and a
  row write sets it on every entry that is known after the write, server or
  standby. The walk serves the bit at its next visit of the entry with the MAC
  read there or taken from the reply slot, and the entry's IP address. A row
  write resends kept MACs too, because a session start or a restart can move
  the server address to the other entry in the builders.
  ``m_dest_resolved`` follows the server entry and is held low while a newly
  known server MAC waits to be sent.
- **Senders.** Each port has a request slot and an answer slot, and sends
  one 60-byte frame of eight beats at a time, answer first. A port therefore
  puts out at most one ARP frame per eight cycles.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_tick``, ``s_time_us``
     - in
     - 1, 32
     - microsecond tick and time; bits 31:10 number the rate window
   * - ``cfg_port_enable``, ``cfg_port_mac``, ``cfg_port_ip``
     - in
     - 4, 4 x 48, 4 x 32
     - port settings
   * - ``cfg_arp_rate``, ``cfg_arp_retry_us``, ``cfg_arp_refresh_ms``,
       ``cfg_arp_attempts``
     - in
     - 16, 16, 16, 4
     - ``RATE_LIMIT.ARP``, ``ARP_TIMING`` and ``ARP_ATTEMPTS.COUNT``
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_enable``,
       ``cfg_dest_port``, ``cfg_dest_server_ip``, ``cfg_dest_server_mac``,
       ``cfg_dest_standby_ip``, ``cfg_dest_standby_mac``,
       ``cfg_dest_standby_valid``
     - in
     - 1, 5, 1, 2, 32, 48, 32, 48, 1
     - destination row write
   * - ``s_arp_valid``, ``s_arp_ready``, ``s_arp_frame``, ``s_arp_length``
     - in, out, in, in
     - 4, 4, 4 x 512, 4 x 7
     - the parsers' ``m_arp_*``, a valid/ready handshake at any rate;
       ``s_arp_ready`` is low in reset and while the port's held reply waits
       for reply room
   * - ``m_ctl_tvalid``, ``m_ctl_tready``, ``m_ctl_tdata``, ``m_ctl_tkeep``,
       ``m_ctl_tlast``
     - out, in, out, out, out
     - 4, 4, 4 x 64, 4 x 8, 4
     - ARP frames to the builders' ``s_ctl_*``: eight beats, TKEEP 0x0f on
       the last
   * - ``m_mac_update_valid``, ``m_mac_update_dest``, ``m_mac_update_ip``,
       ``m_mac_update_mac``
     - out
     - 1, 5, 32, 48
     - the MAC of a server or standby address of a destination and the IP
       address it belongs to, to every builder
   * - ``m_dest_resolved``
     - out
     - ``NUM_DESTS``
     - the server MAC is known and has been sent
   * - ``m_stat_request``, ``m_stat_reply``, ``m_stat_answered``,
       ``m_stat_limited``
     - out
     - 1 each
     - request sent, reply that set an address, request answered, request
       dropped by the rate limit or a full answer slot
   * - ``m_err_arp_fail``, ``m_err_arp_fail_dest``
     - out
     - 1, 5
     - a resolution failed after its attempts

bru_timer_wheel
---------------

Parameters ``NUM_SLOTS`` (16,384), ``NUM_DESTS`` (32) and ``ARM_LANES`` (4).
The lists live in ``bru_timer_wheel_lists``: four node RAMs (next, previous,
bucket and payload, each in 16 banks of ``bru_timer_wheel_node_ram``) and the
occupancy bits of 704 buckets in flops. Their heads and tails are in
``bru_timer_wheel_buckets``, in RAM with four walk caches. The wrapper holds the arm lanes, the cancel register, the four-stage
deadline pipeline, the destination rows and a four-entry output queue. It
drops an expiry popped while an arm or cancel of the same slot is still in
the wrapper.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_tick``, ``s_time_us``
     - in
     - 1, 32
     - microsecond tick and ``TIME_US``; the wheel follows ``s_time_us``
       and does not use the tick
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_rto_max``,
       ``cfg_dest_backoff_cap``
     - in
     - 1, 5, 16, 3
     - destination rows
   * - ``s_dest_rto``
     - in
     - ``NUM_DESTS`` x 16
     - current RTO per destination, from ``bru_rtt``
   * - ``s_arm_valid``, ``s_arm_ready``, ``s_arm_slot``, ``s_arm_dest``,
       ``s_arm_pos``, ``s_arm_epoch``, ``s_arm_retries``
     - in, out, in, in, in, in, in
     - 4, 4, 4 x 14, 4 x 5, 4 x 14, 4 x 8, 4 x 4
     - one arm lane per builder
   * - ``s_cancel_valid``, ``s_cancel_ready``, ``s_cancel_slot``
     - in, out, in
     - 1, 1, 14
     - cancel from the allocator when it frees a slot
   * - ``m_expire_valid``, ``m_expire_ready``, ``m_expire_slot``,
       ``m_expire_dest``, ``m_expire_pos``, ``m_expire_epoch``
     - out, in, out, out, out, out
     - 1, 1, 14, 5, 14, 8
     - expiry to the window (``s_expire_*``)
   * - ``m_stat_late``
     - out
     - 1
     - an expiry transferred more than one tick after its deadline, three
       cycles after the transfer

Each lane holds one arm with ``TIME_US`` of its acceptance, and its ready is
high while the lane is empty or leaving. A round-robin arbiter moves one lane
or the cancel into the deadline pipeline every other cycle at most. A lane or
the cancel does not request while an older arm of the same slot waits in
another lane, and a lane also waits for an older cancel of its slot. All ready
outputs are low in reset and for ``NUM_SLOTS`` cycles after it, while the
bucket RAM is cleared.

The slot fields of the ports are 14 bits at every ``NUM_SLOTS``, as on the
other units. The wheel keeps their low ``$clog2(NUM_SLOTS)`` bits and pads the
expiry slot with zeros.

bru_rtt
-------

Parameter ``NUM_DESTS`` (32). ``SRTT8``, ``RTTVAR4``, the timeout sum and
the RTO of every destination are in flops (19, 18, 17 and 16 bits). A sample
takes five cycles from ``s_sample_*`` to ``m_dest_rto``: the age, its
saturation, the update, the timeout sum and the clamp. The update reads and
writes the state in one cycle, so a sample can arrive every cycle for any
destination.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_time_us``
     - in
     - 32
     - ``TIME_US``
   * - ``cfg_dest_we``, ``cfg_dest_index``, ``cfg_dest_enable``,
       ``cfg_dest_rto_min``, ``cfg_dest_rto_max``
     - in
     - 1, 5, 1, 16, 16
     - destination rows
   * - ``s_sample_valid``, ``s_sample_dest``, ``s_sample_echo``
     - in
     - 1, 5, 32
     - echo of an accepted ack (the window's ``m_rtt_*``)
   * - ``s_session_valid``, ``s_session_dest``
     - in
     - 1, 5
     - clear the destination's estimate (the loss monitor's ``m_session_*``,
       one cycle after the take); samples still in the pipeline are dropped,
       so a sample of the take cycle never reaches the new session
   * - ``m_dest_rto``
     - out
     - ``NUM_DESTS`` x 16
     - RTO, to the wheel
   * - ``m_dest_srtt``, ``m_dest_srtt_valid``
     - out
     - ``NUM_DESTS`` x (16, 1)
     - SRTT in whole µs (``SRTT8 >> 3``) and whether the session has had a
       sample, to the loss monitor

bru_top
-------

``bru_top`` has the ports and parameters of the interface specification. It
joins the units as follows:

- an ingress ``m_dest_ready`` has a bit for each of the 32 destination codes,
  and the splicer's ``s_link_dest_ready`` takes the first ``NUM_DESTS`` bits
  of each link;
- ``s_dest_ready`` of every scheduler is the OR of the four ingress
  ``m_dest_ready`` vectors;
- a scheduler's ``s_dest_halted`` is ``m_dest_halted`` of the window tracker
  OR ``m_dest_port_pending`` of the control unit, and every destination is
  held while ``CTRL.ENABLE`` is low or the timer wheel is still clearing its
  RAM after reset (``m_ready`` low);
- the window tracker's ``s_dest_hold`` is ``m_dest_port_pending`` OR the
  inverse of the OR of the four schedulers' ``m_dest_pop_allow``, and all
  destinations are held while ``CTRL.ENABLE`` is low;
- every scheduler sees the window tracker's ``m_read`` handshake as
  ``s_pop_*`` and the loss monitor's ``m_dest_intake_rate``;
- ``s_dest_busy`` of the control unit is the OR of the schedulers'
  ``m_dest_cut_busy``, the builders' ``m_dest_queued`` and the memory
  interface's ``m_dest_reading``;
- ``s_fill_done`` of the control unit is the allocator's ``m_fill_done`` AND
  the timer wheel's ``m_ready``;
- the allocator's read-reference lane 0 is the window tracker's pop and lane 1
  the splicer's record handshake; its drop lanes 0 to 3 are the builders and
  lane 4 the memory interface's ``m_read_drop``, and the memory interface's
  ``m_err_read_fail`` drives ``s_err_read_fail`` of the control unit;
- the window tracker's ``m_nocopy_taken_*`` goes to the memory interface's
  ``s_nocopy_taken_*``;
- a destination is resolved when ``bru_arp`` says so, and the builders take
  the server and standby MAC addresses, each with its IP address, from
  ``bru_arp``'s updates;
- the builders' arms go to the four lanes of the timer wheel, the allocator's
  cancels to its cancel input and its expiries to the window tracker;
- ``bru_rtt`` takes the tracker's RTT samples and the loss monitor's session
  pulses and gives the wheel its RTO and the loss monitor its SRTT;
- the loss monitor counts every data frame the builders send and every
  expiry the tracker counts, takes the tracker's dead reports, and drives the
  control unit's failover input and the tracker's replay and halt inputs.
