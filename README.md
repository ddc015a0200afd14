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
  server with an in-order replay of the unacknowledged window, and halt
  without a standby.
- ARP resolution of every server and standby address (retry, refresh,
  failure interrupt) and a rate-limited responder for the port addresses.
- AXI4-Lite control with shadowed rows committed per destination, refusal of
  invalid settings, 64-bit statistics counters and interrupts.

## Documents

| document | content |
| --- | --- |
| doc/interface.rst | ports, formats, registers and protocol rules of the block |
| doc/architecture.rst | microarchitecture |
| doc/units.rst | ports between the units |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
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
model` runs the two Murphi protocol models with rumur, and `make synth` and
`make synth-units` run synthesis on ASAP7; none of these three is part of CI.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bru_top.f`, the one shipped build |
| `make test` | unit tests (`dv/unit/*`) and top-level tests (`dv/top/tests.txt`) on fixed seeds, assertions on, random initial state |
| `make test-<name>` | one unit test, or `test-top` for the top-level tests |
| `make elab` | Yosys `read_slang`, fails on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of `rtl/` (Verilator's statement-block and branch counters) merged over every unit and top-level run of the last `make COVERAGE=1 test`, against 90%, and the test plan's cover points of `dv/coverage/cover_points.txt`, each to be hit at least once |
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes (doc/formal.rst) |
| `make mutants` | the 30 planted faults of `dv/mutants/table.tsv` (deliberate test bugs), each applied to a copy and run against its test; one (m12) is waived on a comment line of the table with its reason |
| `make model` | rumur on `model/bru_messages.m` and `model/bru_pipeline.m` |
| `make synth-units`, `make synth` | ASAP7 synthesis and timing before placement, per unit and for `bru_top` |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| payload goodput, 1,400-byte frames from 8,192-byte events, 4 ports at 25 Gb/s, 1% loss of frames and acks | 22.5 Gb/s per port | 15.93, 29.43, 13.09, 18.07 Gb/s in a 281 µs window, no spurious retransmission | `make test-top` (`goodput_loss`) |
| same load without loss | 22.5 Gb/s per port | 23.27, 23.35, 23.31, 23.27 Gb/s | `make test-top` (`throughput`) |
| deadline to retransmission, 25 Gb/s ports, 3% loss | 2 µs | worst 1,795 ns (median 1,150 ns) | `make test-top` (`retx_latency`) |
| deadline to retransmission, one port at 10 Gb/s | 2 µs | worst 2,371 ns (median 1,959 ns) | `make test-top` (`retx_latency_10g`) |
| one of four destinations stalled: share of the other three | at least 95% of their weighted share | 108.0%, 110.0%, 109.9%, no XOFF on their streams, stalled one at 40 of 64 slots | `make test-top` (`stalled_dest`) |
| deadline to retransmission of healthy destinations beside a stalled one | 2 µs | worst 2,655 ns (median 1,116 ns) | `make test-top` (`stalled_retx_isolation`) |
| fairness, 8 destinations, any 64 frames, weights 3:1:1:1:1:1:1:1 | within 1,498 wire bytes | 1,469 at the top level, 2,523 in the unit test | `make test-top` (`fairness`), `make test-sched_fairness` |
| fairness, weights 8:4:2:1:1:1:1:1 | within 1,498 wire bytes | 2,054 at the top level | `make test-top` (`fairness`) |
| splicer, cycles per 1,400-byte frame | 45 | 45.0 | `make test-splicer` |
| builder, 64-bit beats per cycle, back to back | 1.0 | 1.0 | `make test-builder` |
| timer wheel, expiries later than one tick at the real tick | none | none | `make test-timer_wheel` |
| unit timing, slow corner, before placement | 1,876 ps period | every unit run meets; see syn/README.rst | `make synth-units` |

## Known issues

Each line is a failing test, a missed target, a feature not finished or a
weakness found by review, with its reason. `dv/known_failures.txt` lists the
failing tests that CI reports as known.

- Fairness target missed. The built WF2Q+ order misses the bound
  (`sched_fairness`: 2,523 wire bytes against 1,498; top-level `fairness`:
  2,054 at 8:4:2:1:1:1:1:1). After two attempts in earlier work, a third
  rule (grant the destination whose excess over the last 63 grants would be
  smallest) was modelled cycle by cycle and missed too (`sched_rule`: 2,230
  to 2,554 bytes), because refused cuts leave empty history entries, bytes
  from before a destination rejoins stay counted and a weight commit applies
  to the whole history. It is not built.
- Goodput under 1% loss misses the target on three ports (`goodput_loss`:
  15.93, 29.43, 13.09 and 18.07 Gb/s against 22.5). Port 1 reads above the
  line rate, so the 281 µs measuring window is too short against timeouts of
  100 to 200 µs, but a real shortfall is not ruled out. One attempt so far.
- Retransmit latency misses 2 µs on a 10 Gb/s port (`retx_latency_10g`,
  worst 2,371 ns: the frame in progress on the slower port takes 1.2 µs of the
  budget) and beside a stalled destination (`stalled_retx_isolation`, worst
  2,655 ns for one of 22 retransmissions).
- `loss_backoff`: at 25% loss the intake rate falls as specified, but new data
  does not resume within 281 µs after the loss stops. At the end of the run a
  frame lost under the loss still holds `base` with its retransmission backed
  off, and the window is full behind it. Whether the test's window and
  timeouts or the loss monitor's recovery are at fault is not settled.
- Restart of a HALTED destination by a commit with `ENABLE` set is specified
  (doc/interface.rst, Failover) but not built: the window tracker starts a
  session only on a disabled destination, so `silent_standby`, which restarts
  a halted destination on a third server, sees nothing sent to it. Software
  can disable and enable the destination instead, which drains its window.
- `ack_at_expiry` does not reach its case: in every run the ack wins against
  its frame's expiry, so an ack and an expiry meeting in one cycle is covered
  only by the window tracker's unit test (`ack_and_expiry_same_cycle`).
- The two address entries per destination that keep the epoch and the server
  address of a failover paired (doc/architecture.rst, Address switch) are
  specified but not built.
  The built design changes the address a few cycles after the epoch, and a
  frame that reaches header insertion in between goes to the old server under
  the new epoch, so a server that is still alive can deliver it a second
  time. The failover tests pass because their dead servers are silent.
- A failover does not refill the scheduler's intake bucket, although the
  specification says so; a replay starts from the bucket as it was.
- The loss monitor's pulse that clears the RTT estimate comes a few cycles
  after the replay starts, not in the same cycle.
- A read popped before its frame's write descriptor has reached the write
  buffer (possible during a replay) is not held behind that write.
- `m_dest_queued` of a builder counts a new frame from its descriptor, so a
  port change can be reported done while the frame's payload words are still
  on their way to the old port's queue.
- Timing: the whole block (`make synth`) has not been synthesized. Two runs
  were stopped still in their ABC step, after 75 and 105 minutes. The timer wheel's RAM-to-address
  path and its 704-way head/tail select are not timed, and no unit has been
  placed.
- Area: `bru_arp` (about 70,000 cells) and `bru_loss_monitor` (about 51,000
  cells), each synthesized alone with `syn/synth_unit.sh` on a reduced file
  list, are larger than their function needs. The timer wheel holds about
  1.6 Mbit of RAM and 20,000 flip-flops of bucket heads and tails.
- Coverage, formal proofs and layout are not run yet.
- `.ci/run` took about 25 minutes on 8 cores (135 checks passed, 14 known
  failures, one waived mutant), against an aim of ten. The top-level tests
  take most of it.
- Mutant m12 (a pop counted in an idle stage of the tracker's pipeline)
  survives and is waived: it lowers the usable depth of the read FIFO by one
  entry while that FIFO is full, which no port shows.
- The testbenches of `sched_rule`, `sched` and `sched_fairness` repeat their
  port and clock set-up (about 35 lines each).
