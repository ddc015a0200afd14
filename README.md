# Beira-RUDP

Beira-RUDP is a four-port 25 Gb/s reliable-UDP readout engine. It takes 64
detector streams on four 64-bit AXI4-Stream links, cuts their events into
frames, sends each frame to one of up to 32 servers over four Ethernet MAC
ports, and keeps a copy of every unacknowledged frame in external DRAM for
selective-repeat retransmission. The block is Verilog-2005 on one clock
(`clk`, 533 MHz target) with one synchronous reset (`rst`).

```
            +-----------+    +----------+    +----------------+    +-----------+
links[4] -->| ingress[4]|--->| splicer  |-+->| new-frame queue|--->| builder[4]|--> MAC TX[4]
   XOFF <---| staging   |    +----------+ |  +----------------+    +-----------+
            +-----------+     ^    ^      |                         ^  ^   |arm
                      slot alloc   window |  +--------------+  AXI4 |  |   v
                           ^       tracker+->| memory iface |<----> DRAM | timer wheel
                           |cancel ^  |pop   | retx queues  |-------+  |   | expiry
                           +-------|--+----->+--------------+          |   v
MAC RX[4] --> rx parser[4] --acks--+  ^ replay, halt                  ARP  window tracker
                  \--ARP--> bru_arp   +---- loss monitor <-- RTT estimator
AXI4-Lite --> control (registers, shadow rows, counters, interrupt) --> every unit
```

## Features

- Four input links, 16 streams each, interleaved beat by beat, with framing
  checks, 64 KB staging per link in 256-byte pages, per-stream quota in
  staged words and a limit of closed events, XOFF with skid allowance and
  hysteresis, truncation and counting of overruns.
- One splicer for all four ports: run-time payload size up to 8,940 bytes,
  realignment of fragments at any byte, event numbers and fragment tags, the
  payload one's-complement sum, back-to-back 1,400-byte frames in 45 cycles.
- 16,384 DRAM slots at a run-time slot size with per-destination quotas. A
  slot is freed only when it is acknowledged and no DRAM write, read or
  queued first copy still references it, and after its timer is cancelled.
  A write or read given up keeps its slot until the window tracker has taken
  its no-copy report, so the report acts only on its own frame.
- Memory interface: write path with retries of error responses, read path
  with 16 outstanding reads, out-of-order and interleaved R data, reorder
  space reserved at issue, metadata check and read retries, a map of slots
  whose write was given up (no read is issued for them), and AW/AR
  arbitration by `MEM_WEIGHT`.
- Window tracker with 16,384 frame-state entries, cumulative and anchored
  selective acks four frames per cycle, expiry, per-port retransmit pumps
  and the failover replay mark. A session end drains the window and holds
  the destination until every DRAM slot of the session is free, and the
  builders discard the session's queued frames, so no frame of an ended
  session leaves in a later one.
- Timer wheel with one timer per slot (three levels, about 1 s of range,
  cascades ahead of the boundary, bucket heads and tails in RAM with walk
  caches, one expiry per cycle) and a per-destination RTT estimator with
  exponential backoff and a retry limit.
- Per-port scheduler granting new frames by a sliding-window deficit rule
  over the port's last 63 frames with integer weights, a wait term so that no
  weight starves, port and intake token buckets, and the port's retransmit
  share divided into parts by weight over the enabled destinations with a
  port spare. Pops of each destination are gated by its own buckets only;
  an expired frame may overdraw them by one maximum frame.
- Per-port packet builder with Ethernet, IPv4 and UDP headers and both
  checksums at one 64-bit beat per cycle; per-port receive parser with ack
  decode, source filter and a junk rate limit.
- Loss monitor, one step scan shared by all destinations over a table, with
  intake backoff, dead detection, failover to a standby server with an
  in-order replay of the unacknowledged window, halt without
  a standby, and restart of a halted destination by a commit. Each builder
  keeps two address entries per destination chosen by the epoch, so every
  frame carries the epoch and the server address of one session.
- ARP resolution of every server and standby address (retry, refresh,
  failure interrupt), a table in RAM behind a walk, and a rate-limited
  responder for the port addresses.
- AXI4-Lite control with shadowed rows committed per destination, refusal of
  invalid settings, 64-bit statistics counters and interrupts.

## Documents

| document | content |
| --- | --- |
| doc/interface.rst | ports, formats, registers and protocol rules of the block |
| doc/architecture.rst | microarchitecture |
| doc/units.rst | ports between the units |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| doc/formal.rst | the formal proofs, their sizes, depths and what they leave out |
| model/README.rst | the two Murphi models, their sizes and what they leave out |
| syn/README.rst | synthesis and timing on ASAP7 |
| dv/top/README.rst | the top-level testbench and its tests |
| sw/bru_regs.h | register header for software (generated from regs/bru_regs.txt) |

## Build and test

The test command is

    make -k -j8 -Otarget COVERAGE=1 FORMAL_JOBS=2 ci

which `.ci/run` runs after installing tshark and ccache. `make ci` is `make
COVERAGE=1 lint test elab coverage formal mutants` run side by side: lint,
elaboration and two proofs at a time beside the tests, coverage once the tests
have ended, and the mutants at a lower priority once every test run has
started. Each testbench is built once with coverage counters, its seeds start
as soon as it is built (`JOBS`, the core count in CI), and the mutant copies
share a compiler cache. `make ci` needs GNU make 4.4 or later. The last `.ci/run`
took 24 minutes on 8 cores beside a layout run, with a warm compiler cache, and the further seeds of the retransmit target runs, about two
hours of CPU time, run outside it (`make test-figures`). `make model`
runs the two Murphi protocol models with rumur (Debian package `rumur`),
`make synth` and `make synth-units` run synthesis on ASAP7, `make pnr` places
and routes units and `make gate` simulates a synthesized reduced `bru_top`;
none of these five is part of CI.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` (a warning fails) on `rtl/bru_top.f` at the default size and at the reduced size of `make gate` (`LINT_SIZE`), and a check that the register headers match `regs/bru_regs.txt` |
| `make test` | unit tests (`dv/unit/*`), top-level tests (`dv/top/tests.txt`) and top-level tests at the reduced size of `make gate` (`dv/top/tests_small.txt`) on fixed seeds, assertions on, random initial state |
| `make test-<name>` | one unit test, or `test-top` and `test-top_small` for the top-level tests of each size |
| `make test-figures` | the further seeds of the retransmit target runs (`dv/top/figures.txt`), outside CI |
| `make elab` | Yosys `read_slang`, fails on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of `rtl/` (Verilator's statement-block and branch counters) merged over every unit and top-level run of the last `make COVERAGE=1 test`, against 90%, and the test plan's cover points of `dv/coverage/cover_points.txt`, each to be hit at least once |
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes (doc/formal.rst) |
| `make mutants` | the 30 planted faults of `dv/mutants/table.tsv` (deliberate test bugs), each applied to a copy and run against its test; two (m12, m31) are waived on comment lines of the table with their reasons |
| `make model` | rumur on `model/bru_messages.m` and `model/bru_pipeline.m` |
| `make synth-units`, `make synth` | ASAP7 synthesis and timing before placement, per unit and for `bru_top` |
| `make pnr` | ASAP7 place and route of all 13 units, nine of them at reduced sizes (`syn/pnr_plan.txt`, sizes in syn/README.rst), one at a time, checked for routed nets, router DRC and setup and hold slack at the slow and fast corners |
| `make gate` | the synthesized netlist of a reduced `bru_top` in one top-level test (Verilator) and in a reset from X (Icarus) |

## Measured results

The simulation figures come from runs with coverage counters, seed 1 unless
seeds are named: the last `.ci/run`, and for the further seeds of the
retransmit target runs (`make test-figures`, outside CI) a run of the same
tests on the RTL before the session-end change and the change that holds the
slot of a write or read given up, which was not repeated. Those changes touch
only the paths of a session end and of a DRAM write or read given up, and
every figure of the table that the last `.ci/run` measured came out the same
as before them. The synthesis figures (`make synth-units`, `make synth`) are
also of the RTL before them, except `bru_slot_alloc` and `bru_mem_if`, which
were synthesized again after the second change (syn/README.rst names the
trees).

| figure | target | measured | make target |
| --- | --- | --- | --- |
| payload goodput, 1,400-byte frames from 8,192-byte events, 4 ports at 25 Gb/s, 1% loss of frames and acks, 52 µs round trip | 22.5 Gb/s per port | 23.32, 22.94, 23.16, 23.10 Gb/s of payload first received by the servers over 201 µs, no spurious retransmission | `make test-top` (`goodput_loss`) |
| same at the round-trip limit of the specification for a 4,096-frame window (470 µs round trip, RTO 480 µs) | 22.5 Gb/s per port | 23.02, 23.10, 23.06, 23.12 Gb/s over 600 µs, window never full | `make test-top` (`goodput_loss_long`) |
| same load without loss | 22.5 Gb/s per port | 23.39, 23.31, 23.35, 23.39 Gb/s | `make test-top` (`throughput`) |
| deadline to retransmission, 25 Gb/s ports, 1% loss of frames and acks, full load | 2 µs | four 25 Gb/s ports, seeds 1 to 3 of 1.2 ms: 248 resends, median 752 ns, worst 1,428 ns; with one port at 10 Gb/s, seeds 1 to 10 of 2.6 ms: 1,617 resends on the 25 Gb/s ports, median 713 ns, worst 1,812 ns | `make test-top`, `make test-figures` (`retx_target`, `retx_target_10g`) |
| deadline to retransmission, 10 Gb/s port, 1% loss, full load | 2 µs | seeds 1 to 10: 208 resends, median 1,162 ns, worst 2,249 ns (missed on seed 10 by one resend; seeds 1 to 9 within 2 µs, worst 1,782 ns) | `make test-top`, `make test-figures` (`retx_target_10g`) |
| deadline to retransmission, 10 Gb/s port, two resends due within 1 µs | 2 µs | 60 resends, median 1,332 ns, worst 2,958 ns (missed, 9 over 2 µs, no read-ahead) | `make test-top` (`retx_10g_pair`) |
| deadline to retransmission, stress: 25 Gb/s ports at 5% loss | 2 µs | worst 1,364, 1,581 and 1,523 ns over seeds 1 to 3 (median 719 to 773 ns, 174 to 196 resends each) | `make test-top` (`retx_latency`) |
| deadline to retransmission, stress: one port at 10 Gb/s with 15% loss | 2 µs | 10 Gb/s port: worst 1,938, 2,049 (missed) and 1,762 ns over seeds 1 to 3 (52 to 61 resends each); 1,758 ns at most on its 25 Gb/s ports | `make test-top` (`retx_latency_10g`) |
| one of four destinations stalled: share of the other three | at least 95% of their weighted share, no XOFF | 109.9%, 110.7%, 109.9%; XOFF on a stream of destination 0 for 1,864 cycles (missed); stalled one within its quota | `make test-top` (`stalled_dest`) |
| deadline to retransmission of healthy destinations beside a stalled one, register reset values | 2 µs | 29 resends, worst 1,259 ns; with `RETX_RATE` at a quarter of the share, worst 2,026 ns on seed 1 (missed) and 1,071 ns on seed 2 | `make test-top` (`stalled_retx_isolation`, `stalled_retx_isolation_limited`) |
| intake rate under 25% loss and after it | backoff, then recovery | 23.38 Gb/s before, 5.95 Gb/s under the loss, 23.31 Gb/s after | `make test-top` (`loss_backoff`) |
| fairness, 8 backlogged destinations, every 64-frame window, weights 3:1:1:1:1:1:1:1, 8:4:2:1:1:1:1:1, 16:1:1:1:1:1:1:1 | within 1,498 wire bytes | 1,011, 1,266 and 1,299 at the top level; 1,053 to 1,115, 902 to 1,077 and 1,299 to 1,308 in the unit test (seeds 1 to 3) | `make test-top` (`fairness`), `make test-sched_fairness` |
| splicer, cycles per 1,400-byte frame | 45 | 45.0 | `make test-splicer` |
| builder, 64-bit beats per cycle, back to back | 1.0 | 1.0 | `make test-builder` |
| timer wheel, expiries later than one tick at the real tick | none | none | `make test-timer_wheel` |
| timer wheel, arm or cancel accepted k cycles before the old deadline's tick | old timer never fires for k of 24 or more | never fired for any k from 40 down to 0 | `make test-timer_wheel` (race window phase) |
| unit timing, slow corner, before placement | 1,876 ps period | every unit run meets, the timer wheel with 212.8 ps, the scheduler with 276.3 ps (its weight sums now a pipelined adder tree, 262.9 ps short before), the RTT estimator with 384.8 ps and the loss monitor with 870.3 ps; see syn/README.rst | `make synth-units` |
| whole block, slow corner, before placement | 1,876 ps period | 152.4 ps of setup slack, no failing end point, 5.9 ps hold, all 22 unit runs linked (2,137,061 cells, 1,275 macros) | `make synth` |
| unit layout, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack at 1,876 ps | missed: the plan of `make pnr` holds all 13 units; `bru_rtt` passes at full size (12.1 ps setup at WC, 35.7 ps hold at BC), `bru_loss_monitor` at full size (270.6 ps setup at WC, 7.5 ps hold at BC), both with the earlier 20 ps minimum input delay, `bru_arp` at full size at its second attempt (52.9 ps setup at WC, 14.7 ps hold at BC) and `bru_rx_parser` at full size (296.1 ps setup at WC, 21.5 ps hold at BC), each with 0 unrouted nets and 0 router DRC violations; `bru_timer_wheel` (2,048 slots) stopped in global routing congestion and `bru_window` (2 destinations) in detailed placement, each at its first attempt; the other 7 have never been laid out | `make pnr` (`syn/pnr_unit.sh <unit>`) |
| gate-level netlist of a reduced `bru_top` | one top-level test passes, outputs known after reset from X | missed: the netlist at 4 destinations and 1,024 slots is synthesized (1,369,859 cells, 329.5 ps setup and 5.9 ps hold slack before placement); from X in Icarus every control output is known for 1,046 cycles after reset, then `m_axi_arvalid` is unknown until the run was stopped at cycle 1,081 of 4,016; `basic` on the netlist was not run | `make gate` |
| line and branch coverage of `rtl/`, all tests | 90% | 99.9% of 6,139 lines, 99.6% of 7,358 branches (Verilator's counters), every cover point of the test plan hit | `make coverage` |
| formal proofs | pass | 9 of 9 (4 full, 5 bounded at 11 to 24 cycles) | `make formal` |
| planted faults, deliberate test bugs (`dv/mutants/table.tsv`) | each killed, at most two waived with a reason | 28 killed, 2 waived (m12, m31) | `make mutants` |

## Known issues

Each line is a failing test, a missed target, a feature not finished or a
weakness found by review, with its reason.

`dv/known_failures.txt` lists the failing runs that CI reports as known. Each
of its lines gives the run, its seeds, an extended regular expression for the
failure it expects and the reason given here. A run is KNOWN only when its
seed is listed, it ends with its `TEST <name> FAIL` line, it prints no
`%Error` or `Assertion failed` line, its `ERRORS` line equals the number of
error lines it printed, and every error line and the reason on its `TEST`
line match the expression. Any other failure of a listed seed, and every
failure of a seed that is not listed, is reported as FAIL, and a listed seed
that passes as PASS. KNOWN counts as neither passed nor failed in the tally of
`.ci/run`.

- Read-ahead of resends (the timer fires `READ_AHEAD_US` before the
  deadline, the pump reads the frame then, the frame waits in the retransmit
  queue until its deadline and the builder keeps the port free for it) is
  designed and reviewed (design review rows 36 and 45 to 50, and a second
  review of its detailed design), but it is not in this RTL: its build had
  not passed the full regression in time, and with it `stalled_dest` saw
  more XOFF. Without it a resend on a 10 Gb/s port waits for its DRAM read
  and then for a frame started meanwhile, so two resends due within a
  microsecond miss 2 µs (`retx_10g_pair`), one resend of seed 10 of
  `retx_target_10g` misses it, and `ack_during_readahead` cannot reach its
  case.
- A resend whose destination's session ends while the resend waits for
  launch behind the frame on the wire is discarded at launch. Its drain then
  cannot run beside that frame, so a resend issued next waits for it, and
  the wire can idle for up to 280 cycles plus about two. We accept this
  because it needs the session to end.
- `EPOCH_REUSED` refuses only the current epoch of the destination. After a
  failover or restart, a new session may take an epoch that the ended session
  had before, and a late ack of that epoch from its server then acknowledges a
  frame of the new session that no server has received
  (`epoch_reuse_after_failover`, the message model's
  `EPOCH_OUTSIDE_SESSION` case). The interface leaves the choice of a safe
  epoch to software. A replay that the loss monitor offers before a stop and
  the tracker takes after it steps the epoch once more, to a value that no
  frame carried, so `EPOCH_REUSED` then guards that value and not the epoch
  that the session's last frames and acks carry (found by reading the RTL,
  no test).
- An ack is checked for its epoch when the tracker's ack engine takes it,
  and it can wait there behind a long cumulative ack of another destination.
  A failover's replay take does not wait for it, so an ack of the dead
  server taken before the epoch changed is applied after the change, and its
  RTT sample becomes the first estimate of the new epoch. The interface
  judges an ack when it enters the frame-state pipeline (found by reading the
  RTL, no test).
- An expiry that leaves the timer wheel before its slot's cancel and waits in
  the tracker's intake while the window wraps can match a later frame with
  the same slot, position and epoch (design review row 70). Besides the spare
  resend stated in the interface, it halts the destination when that frame
  has no copy, and reports the server dead when the frame is at
  `RETRY_LIMIT`. It needs the wait of a whole window wrap and has no test.
- The first data frame of a new session, or of a restart at a known server,
  can leave with a destination MAC that is neither the server's nor any
  configured one, with the right IP address and UDP port. The commit loads
  the server IP into the builder's address entry of the new epoch and leaves
  its MAC to the ARP unit's next pass over its table, up to about 70 cycles
  after the commit, while the destination stays resolved, so a frame issued
  before that takes the entry's old MAC, which after reset is never
  written. It was seen in a run with three halted destinations restarted
  just before the enabling commit and the session's first frame issued 61 to
  63 cycles after it (an investigation of a top-level test, which found it
  in 6 of 30 runs over commit phases). It is not mended. `session_start_mac`
  checks the MAC of every frame of 128 session starts at 64 commit phases,
  but its first frames leave 320 to 353 cycles after their commits, so it
  does not reach the case and fails on that check (known).
- A slot's entry in the allocator's reference table counts up to seven reads.
  A read given up keeps its reference until its report is taken, so replay
  marks that pass the frame meanwhile add reads, and no bound below seven is
  shown for a run of restarts while reports wait. The range assertion of the
  allocator's checker would stop such a run.
- Reads beside a write address that has waited 256 cycles for `AWREADY` are
  charged to the read deficit and stop at one read turn, after which AW
  stands alone for 256 cycles (design review row 55). A DRAM controller that
  needs AW alone for longer than that before it takes it can still hold the
  write, one read turn every 256 cycles, for as long as reads keep coming.
- `retx_due_run`: four consecutive frames of one destination lost every
  40 µs leave one frame apart, so on the 25 Gb/s ports the last of them
  misses 2 µs by the wire time of the resends due before it (216 resends,
  worst 3,174 ns, 2,232 ns less that wait), and on the 10 Gb/s port, without
  read-ahead and with `RETX_SHARE` 80 so that the share covers the run, by
  more (69 resends, worst 2,998 ns).
- `retx_target_10g` seed 10 (one of the further seeds, `make
  test-figures`): without read-ahead one of its 19 resends on the 10 Gb/s
  port left 2,249 ns after its deadline, behind no earlier-due resend, so
  the 10 Gb/s figure over seeds 1 to 10 misses 2 µs by that resend.
- `stalled_dest` misses its XOFF check: a stream of healthy destination 0
  (weight 2 of 2:1:1:1) sees XOFF for 1,555 cycles early in the measurement
  (seed 1, without coverage counters), while the three healthy destinations
  get 109.5%, 110.8% and 109.1% of their weighted shares. The sliding-window
  rule rounds each long-run share to whole frames per 64, and the rounding
  falls on the heaviest destination (design review row 52). While the
  stalled destination still takes its share, every healthy destination
  offers 105% of its share and builds a staging backlog, and destination 0,
  which gets 39.37% of the new-frame bytes against its 40%, builds the
  largest one. The
  XOFF comes while that backlog drains after the stall. A carry of the
  shares of leaving frames was designed to remove the rounding and is not
  built, because in a trial it broke the 64-frame bound after a weight
  change (design review row 52).
- With each `RETX_RATE` at a quarter of the share
  (`stalled_retx_isolation_limited`) the last CI run (with coverage
  counters) measured a healthy resend at 2,026 ns on seed 1. Seed 1 without
  coverage counters passes with 45 resends, worst 1,139 ns, and no healthy pop
  held by a bucket (the healthy rate buckets stay above 6,900 bytes). The
  rate bucket holds a healthy pop only once the destination's pops exceed
  its fill of 79 bytes per µs by two maximum frames, about 13 resends within
  15 µs, while a healthy destination has 12 to 17 expiries in the whole run.
  The rule therefore does not put the 2 µs target out of reach at that
  setting and does not explain the CI miss, whose breakdown was not rerun. The 10 Gb/s port of the 15% stress run (`retx_latency_10g` seed 2)
  reached 2,049 ns.
- Built without coverage counters, the top testbench sends another traffic
  sequence for the same seed from the one of the CI build; the cause of the
  difference was not isolated, and random initial state was ruled out.
  `stalled_retx_isolation` seed 1 then misses 2 µs: a healthy destination
  whose five resends within 15 µs have spent its pop part, while the spare is
  below full after a pop of the stalled destination, waits about 8 µs for its
  gate (worst 8,667 ns). This follows the pop gating rule of the
  specification, which therefore does not guarantee the target for such a
  cluster of losses. It is listed as known for that build and passes with
  coverage counters. `stalled_retx_isolation_limited` seed 2 of that build
  needed a longer drain: the stalled destination leaves its loss backoff at
  the intake floor of 48 bytes per µs, which takes about 340,000 cycles.
- `INT_STATUS.HALTED` is raised again when a destination already halted by a
  dead report needs a frame without a copy and its `STATUS.NOCOPY` rises.
- The fairness bound holds for the frame sizes of the target. At 64-byte
  payloads a grant can be made while another destination's cut is in flight,
  and the unit test measures 227 bytes against a frame of 162 (it checks two
  frames there, as the specification states). Up to four pops already in the
  tracker's pipeline pass a closing pop gate, so a burst of pops can exceed
  the bucket bound by four frames.
- The specification gives the wait term of the grant rule but no exact
  bound on how long a light destination may wait; the tests take
  `W / w` rounded up plus 64 frames (measured 198 at 255:1).
- A resend whose read data comes back in the last ten beats of the frame on
  the wire still waits for the frame already launched into header insertion,
  so the worst wait in the builder is one frame and ten beats, slightly more
  than the one frame of the latency budget. A new frame that yields is
  issued again, and each issue reads its header RAMs again.
- `loss_backoff`: at a low `INTAKE.RATE` the backed-off floor lets out one
  frame every 77 µs, and the loss rate falls by 1/64 per transmission, so
  recovery from a long burst of loss takes 1.5 to 4 ms, as the specification's
  rules give. The test uses a rate whose floor can recover within its run.
- `FAILOVERS` also counts a failover taken after `ENABLE` was cleared or while
  a restart is outstanding, though no swap is made, and a failover taken on a
  HALTED destination before any restart commit still swaps the standby into
  the server fields. The specification states both.
- Every read taken while a frame's payload is entering the write buffer waits
  until that frame's metadata word is offered (up to 44 cycles at 1,400 bytes,
  281 at the jumbo size), because the slot is not known earlier. The wait does
  not depend on the write channel.
- The splicer offers a cut to an ingress only from the second cycle its
  stream is on the port, so cuts queued back to back leave at most every
  other cycle (266 M/s against the 149 M frames/s of four ports of 64-byte
  frames).
- Area: `bru_loss_monitor` went from 51,089 to 25,553 cells
  (`syn/synth_unit.sh bru_loss_monitor`), half its size rather than well
  under it, because the loss averages stay per destination. The builder grew
  by 39% with its two address entries and a second copy of the IP tables for
  MAC updates.
- Mutant m31 (a refresh later by 8 x `REFRESH_MS` - `REFRESH_MS` / 8 µs)
  survives and is waived: for every `REFRESH_MS` up to 125 it stays inside
  the specification's 1 ms tolerance, and a test of a larger value needs about
  127 ms of simulated time, which the ARP unit test does not run.
- Mutant m12 (a pop counted in an idle stage of the tracker's pipeline)
  survives and is waived: it lowers the usable depth of the read FIFO by one
  entry while that FIFO is full, which no port shows.
- A disabled destination does not learn MACs from replies, and the ARP unit
  test checks the lower bound of a refresh, not its upper bound. ARP frames
  that a parser cannot hand over while the ARP unit waits for a free reply
  slot are dropped without a counter.
- `make synth` times the netlist before placement. OpenSTA then reports
  2,660 slew and 460 capacitance violations on unbuffered high-fanout nets,
  which are left to the buffering of the placement step and were not
  examined one by one.
- The layout check is missed. `make pnr` holds all 13 units (sizes in
  syn/README.rst), and `bru_rtt`, `bru_loss_monitor`, `bru_arp` and
  `bru_rx_parser` have passed it. The first two were run with a minimum input delay of 20 ps,
  which left out the clock tree latency of the driving unit, and have not
  been run again with the present 170 ps. The first attempt of `bru_arp`
  stopped with 20 ps in clock tree synthesis, where the hold repair of 2,021
  input-fed registers ran out of buffers, and the second, with 170 ps,
  passed. The first attempt of `bru_timer_wheel` at
  2,048 slots stopped in global routing with 1,151 overflowing edges around
  its 75 macros, and that of `bru_window` at 2 destinations stopped in
  detailed placement, where 149 cells found no legal site beside its 98
  macros. `bru_slot_alloc`,
  `bru_pkt_builder`, `bru_egress_sched`, `bru_ctrl`,
  `bru_splicer`, `bru_ingress` and `bru_mem_if` have never been placed or
  routed, among them the units with most RAM macros and those with the least
  slack before placement.
- Four units stay above the layout limit of 40,000 cells even at the smallest
  size that their parameters give, because most of their logic is set by the
  fixed numbers of links, ports and streams: `bru_ctrl` (61,511 cells),
  `bru_splicer` (68,991), `bru_ingress` (71,508) and `bru_mem_if` (80,462).
  They are in the plan at that size. The flow needed about 18 GB for 60,000
  cells, so their layout may not fit on a shared machine, and it has not been
  tried.
- `make gate`: the reduced `bru_top` (4 destinations, 1,024 slots) was
  synthesized, but in the reset from X in Icarus `m_axi_arvalid` becomes
  unknown 1,046 cycles after reset, with every control output known before.
  The run was stopped at cycle 1,081 of 4,016 by its memory guard, and `basic`
  on the netlist was not run because its Verilator build needs more memory
  than the shared machine had free. At 1,024 slots the free-list banks fall
  below the macro limit and stay in flip-flops (236,790 cells of
  `bru_slot_alloc`). The cause is not found, and the RTL is unchanged. The
  netlist was not synthesized or simulated again while we looked for it. We ran
  three checks at the same size, with the stimulus of `dv/gate/tb_gate_reset.v`
  for 4,000 cycles after reset:
  - The RTL from X in Icarus, with and without `BRU_ASAP7_MACROS`. Every control
    output is known.
  - The RTL in Verilator with `--x-assign unique --x-initial unique` and random
    initial state on seeds 1 to 4. Every control output is the same on each seed.
  - A Yosys elaboration (`proc`, `flatten`, `pmuxtree`, with no cell mapping)
    simulated from X in Icarus, with every multiplexer giving X on an unknown
    select. This check also reports any RAM write after reset whose enable or
    address is unknown. Every control output is known. The only such writes go
    to the MAC RAMs of `bru_arp_table`, and they come from the `row_next_flip`
    select while `row_valid_reg` is low. They are pessimism of this model, but
    in the netlist the macro model turns a whole tile unknown on an unknown
    write enable. That is the first lead to follow in the netlist, with a pass
    from the timer wheel's list clear (1,024 cycles) to the read issue.
  The step from the RTL to cells (ABC restructuring and the macro model) is
  therefore the remaining suspect.
