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
- Memory interface: write path with retries of error responses, read path
  with 16 outstanding reads, out-of-order and interleaved R data, reorder
  space reserved at issue, metadata check and read retries, and AW/AR
  arbitration by `MEM_WEIGHT`.
- Window tracker with 16,384 frame-state entries, cumulative and anchored
  selective acks four frames per cycle, expiry, per-port retransmit pumps
  and the failover replay mark.
- Timer wheel with one timer per slot (three levels, about 1 s of range,
  cascades ahead of the boundary) and a per-destination RTT estimator with
  exponential backoff and a retry limit.
- Per-port scheduler ordering grants by virtual finish time, with port,
  intake and per-destination retransmit token buckets; pops of each
  destination are gated by its own buckets.
- Per-port packet builder with Ethernet, IPv4 and UDP headers and both
  checksums at one 64-bit beat per cycle; per-port receive parser with ack
  decode, source filter and a junk rate limit.
- Loss monitor with intake backoff, dead detection, failover to a standby
  server with an in-order replay of the unacknowledged window, halt without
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

    make COVERAGE=1 lint test elab coverage formal mutants

which `.ci/run` runs after installing tshark and ccache. Each testbench is
built once with coverage counters, seeds and tests run in parallel (`JOBS`,
the core count in CI), and the mutant copies share a compiler cache. `make
model` runs the two Murphi protocol models with rumur, `make synth` and
`make synth-units` run synthesis on ASAP7, `make pnr` places and routes units
and `make gate` simulates a synthesized reduced `bru_top`; none of these five
is part of CI.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bru_top.f`, the one shipped build |
| `make test` | unit tests (`dv/unit/*`) and top-level tests (`dv/top/tests.txt`) on fixed seeds, assertions on, random initial state |
| `make test-<name>` | one unit test, or `test-top` for the top-level tests |
| `make elab` | Yosys `read_slang`, fails on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of `rtl/` (Verilator's statement-block and branch counters) merged over every unit and top-level run of the last `make COVERAGE=1 test`, against 90%, and the test plan's cover points of `dv/coverage/cover_points.txt`, each to be hit at least once |
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes (doc/formal.rst) |
| `make mutants` | the 30 planted faults of `dv/mutants/table.tsv` (deliberate test bugs), each applied to a copy and run against its test; two (m12, m31) are waived on comment lines of the table with their reasons |
| `make model` | rumur on `model/bru_messages.m` and `model/bru_pipeline.m` |
| `make synth-units`, `make synth` | ASAP7 synthesis and timing before placement, per unit and for `bru_top` |
| `make pnr` | ASAP7 place and route of the units of `syn/pnr_plan.txt`, one at a time, checked for routed nets, router DRC and setup and hold slack at the slow and fast corners |
| `make gate` | the synthesized netlist of a reduced `bru_top` in one top-level test (Verilator) and in a reset from X (Icarus) |

## Measured results

The simulation figures come from the last `.ci/run` (with coverage
counters), seed 1 unless seeds are named.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| payload goodput, 1,400-byte frames from 8,192-byte events, 4 ports at 25 Gb/s, 1% loss of frames and acks, 52 µs round trip | 22.5 Gb/s per port | 23.05, 22.99, 23.04, 23.11 Gb/s of payload first received by the servers over 201 µs, no spurious retransmission | `make test-top` (`goodput_loss`) |
| same load without loss | 22.5 Gb/s per port | 23.31, 23.35, 23.31, 23.30 Gb/s | `make test-top` (`throughput`) |
| deadline to retransmission, 25 Gb/s ports, 5% loss | 2 µs | worst 1,705, 1,632 and 1,747 ns over seeds 1 to 3 (median 767 to 780 ns, 177 to 207 resends each) | `make test-top` (`retx_latency`) |
| deadline to retransmission, one port at 10 Gb/s with 15% loss | 2 µs | seed 1 worst 1,893 ns (median 1,330 ns, 57 resends); seeds 2 and 3 worst 2,703 and 5,392 ns (missed); 1,555 ns at most on its 25 Gb/s ports | `make test-top` (`retx_latency_10g`) |
| one of four destinations stalled: share of the other three | at least 95% of their weighted share | 108.7%, 109.1%, 109.9%, no XOFF on their streams, stalled one at 40 of 64 slots | `make test-top` (`stalled_dest`) |
| deadline to retransmission of healthy destinations beside a stalled one | 2 µs | worst 2,332 ns with the default `RETX_RATE` (missed); worst 3,559 and 2,064 ns with a quarter of the share per destination (missed) | `make test-top` (`stalled_retx_isolation`, `stalled_retx_isolation_limited`) |
| intake rate under 25% loss and after it | backoff, then recovery | 23.38 Gb/s before, 4.99 Gb/s under the loss, 23.36 Gb/s after | `make test-top` (`loss_backoff`) |
| fairness, 8 destinations, any 64 frames, weights 3:1:1:1:1:1:1:1 | within 1,498 wire bytes | 1,365 at the top level, 2,523 in the unit test | `make test-top` (`fairness`), `make test-sched_fairness` |
| fairness, weights 8:4:2:1:1:1:1:1 | within 1,498 wire bytes | 1,533 at the top level | `make test-top` (`fairness`) |
| splicer, cycles per 1,400-byte frame | 45 | 45.0 | `make test-splicer` |
| builder, 64-bit beats per cycle, back to back | 1.0 | 1.0 | `make test-builder` |
| timer wheel, expiries later than one tick at the real tick | none | none | `make test-timer_wheel` |
| timer wheel, arm or cancel accepted k cycles before the old deadline's tick | old timer never fires for k of 24 or more | never fired for any k from 40 down to 0 | `make test-timer_wheel` (race window phase) |
| unit timing, slow corner, before placement | 1,876 ps period | every unit run meets except the timer wheel, not timed; see syn/README.rst | `make synth-units` |
| whole block, slow corner, before placement | 1,876 ps period | -298.9 ps at 3,428 end points, timer wheel left out, on an earlier tree whose two failing paths have since been changed in the RTL (not run again) | `make synth` |
| unit layout, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack at 1,876 ps | not finished: `bru_rtt` was stopped in detailed routing; after global routing 63.8 ps setup and 35.4 ps hold slack, worst of both corners | `make pnr` |
| gate-level netlist of a reduced `bru_top` | one top-level test passes, outputs known after reset from X | not run: synthesis stopped after 4 of 22 unit runs | `make gate` |
| line and branch coverage of `rtl/`, all tests | 90% | 99.8% of 5,731 lines, 99.4% of 6,837 branches (Verilator's counters), every cover point of the test plan hit | `make coverage` |
| formal proofs | pass | 6 of 6 (4 full, 2 bounded at 11 and 12 cycles) | `make formal` |

## Known issues

Each line is a failing test, a missed target, a feature not finished or a
weakness found by review, with its reason. `dv/known_failures.txt` lists the
failing tests that CI reports as known.

- Fairness target missed. The built WF2Q+ order misses the bound
  (`sched_fairness`: 2,523 wire bytes against 1,498; top-level `fairness`:
  1,533 at 8:4:2:1:1:1:1:1). After two attempts in earlier work, a third
  rule (grant the destination whose excess over the last 63 grants would be
  smallest) was modelled cycle by cycle and missed too (`sched_rule`: 2,230
  to 2,554 bytes), because refused cuts leave empty history entries, bytes
  from before a destination rejoins stay counted and a weight commit applies
  to the whole history. It is not built.
- Retransmit latency misses 2 µs after two attempts, on a 10 Gb/s port under
  heavy loss (`retx_latency_10g`, 15% loss of data frames on that port: seed
  1 meets it, seeds 2 and 3 reach 2,703 to 5,392 ns) and for healthy
  destinations sharing a port with three others (`stalled_retx_isolation_limited`:
  3,559 and 2,064 ns). The builder no longer lets new frames overtake a
  resend (a chosen new frame yields until it is launched). What is left is
  the pop gating of the specification: after a pop the destination owes a
  cut, and its next pop waits for a grant to it, which waits for a queued
  frame to leave the port and for the destination's turn. When several
  frames of one destination are lost close together, each resend after the
  first therefore waits 1.3 to 4.2 µs before its read. A pop allowance of
  more than one owed cut would remove it, but the turn rule is part of the
  specification and that change has not been designed or reviewed.
- A resend whose read data comes back in the last ten beats of the frame on
  the wire still waits for the frame already launched into header insertion,
  so the worst wait in the builder is one frame and ten beats, slightly more
  than the one frame of the latency budget. A new frame that yields is
  issued again, and each issue reads its header RAMs again.
- `stalled_retx_isolation` misses 2 µs (seed 1: 2,332 ns in CI over 16
  resends, fewer than the 20 the test asks for, and 8,489 ns in a build
  without coverage counters) with the default
  `RETX_RATE`, which is the whole port: the stalled destination's resends
  spend the port's retransmit share, and a healthy destination's resend then
  waits for share credit while new frames go first. With each destination's
  `RETX_RATE` at a quarter of the share (`stalled_retx_isolation_limited`)
  no resend of a healthy destination waits for share credit, and the misses
  left are those of the turn rule above. Its figures differ between builds
  with and without coverage counters (1,043 and 1,795 ns without them), so
  the order of the testbench's processes moves where the losses fall. The
  loss monitor backs the stalled destination off, so it holds a few dozen
  slots rather than a full window.
- `loss_backoff`: at a low `INTAKE.RATE` the backed-off floor lets out one
  frame every 77 µs, and the loss rate falls by 1/64 per transmission, so
  recovery from a long burst of loss takes 1.5 to 4 ms, as the specification's
  rules give. The test uses a rate whose floor can recover within its run.
- `FAILOVERS` also counts a failover taken after `ENABLE` was cleared or while
  a restart is outstanding, though no swap is made, and a failover taken on a
  HALTED destination before any restart commit still swaps the standby into
  the server fields. The specification states both.
- A read popped before a write's give-up is reported is still issued, and if
  an earlier failed attempt wrote the metadata burst with OKAY, that read
  passes the metadata check and sends stale payload.
- Every read taken while a frame's payload is entering the write buffer waits
  for that frame's metadata word (up to 44 cycles at 1,400 bytes, 281 at the
  jumbo size), because the slot is not known earlier.
- The ARP unit reuses a reply slot safely only because each parser hands over
  at most one frame per 8 cycles. A disabled destination does not learn MACs
  from replies. The unit test checks the lower bound of a refresh, not its
  upper bound.
- Timing of the whole block (`make synth`, bottom-up) misses on an earlier
  tree: setup slack -298.9 ps at 3,428 end points, from the splicer's cut
  stream output, which drove 38 loads in the four ingress units, and from
  `rst` through the splicer's descriptor valid to the 32 write-buffer macro
  address pins of the memory interface. The timer wheel of that tree was
  refused by the flow and is not in the result. The run took 2 h 14 min on a
  loaded machine. Both paths have since been changed in the RTL (the memory
  interface writes its buffer from registered copies, and every ingress
  takes the cut stream from its own register), but `make synth` has not been
  run again. Unit runs (`syn/synth_unit.sh`) of the changed units meet:
  `bru_ingress` 491.7 ps and `bru_splicer` 666.4 ps of setup slack.
- The splicer offers a cut to an ingress only from the second cycle its
  stream is on the port, so cuts queued back to back leave at most every
  other cycle (266 M/s against the 149 M frames/s of four ports of 64-byte
  frames).
- The timer wheel has not been timed. Its bucket heads and tails, which the
  flow refused as two flip-flop arrays over 4,096 bits, are now one register
  per bucket, and every unlink takes its bucket from a register. The run of
  that RTL (`syn/synth_unit.sh bru_timer_wheel`) was stopped in ABC after
  about two hours on a loaded machine. The node RAM's read data still feeds
  the next walk address in one cycle, to keep one expiry per cycle. Two
  compare paths are newer than that run: nine slot compares into the expiry
  queue's write enable, and 16 compares from the arm slot into the lane wait
  registers.
- The arm order of one slot across lanes is shown by a directed test
  (`make test-timer_wheel`, `arm_order`) and not by an assertion.
- Area: `bru_loss_monitor` went from 51,089 to 25,553 cells
  (`syn/synth_unit.sh bru_loss_monitor`), half its size rather than well
  under it, because the loss averages stay per destination. The builder grew
  by 39% with its two address entries and a second copy of the IP tables for
  MAC updates.
- No unit has finished place and route. `bru_rtt` passed placement, clock
  tree synthesis and global routing (63.8 ps setup and 35.4 ps hold slack,
  worst of both corners, no overflow) and was stopped, unfinished, in its
  second detailed routing pass (2,871 violations when 70% of the pass was done). `bru_loss_monitor`,
  `bru_arp` and `bru_rx_parser` were not laid out (syn/README.rst).
- `make gate` has not run to the end: its synthesis of the reduced `bru_top`
  was stopped after 4 of 22 runs, so no netlist of the block has been
  simulated.
- `.ci/run` took 42 minutes on 8 cores (167 checks passed, 12 known
  failures, two waived mutants), against an aim of half an hour. The timer
  wheel's testbench took 12.5 minutes to build in that run (about 2 minutes
  before its race-window and arm-order phases were added; the cause was not
  examined), and every test waits for it, because all testbenches are built
  before any test runs. The window tracker's
  testbench had the same problem and now builds in about a minute and a
  half, with its model and cases as methods of one class.
- Mutant m31 (a refresh later by 8 x `REFRESH_MS` - `REFRESH_MS` / 8 µs)
  survives and is waived: for every `REFRESH_MS` up to 125 it stays inside
  the specification's 1 ms tolerance, and a test of a larger value needs about
  127 ms of simulated time, which the ARP unit test does not run.
- Mutant m12 (a pop counted in an idle stage of the tracker's pipeline)
  survives and is waived: it lowers the usable depth of the read FIFO by one
  entry while that FIFO is full, which no port shows.
