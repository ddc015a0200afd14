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
            +-----------+      ^   ^      |                              ^
                      slot alloc   window |  +--------------+  AXI4     | (retransmit
                                   tracker+->| memory iface |<--------> DRAM  queues, not
                                     ^       +--------------+             built yet)
MAC RX[4] --> rx parser[4] --acks----+
AXI4-Lite --> control (registers, shadow rows, counters, interrupt) --> every unit
```

## Features

What is built and tested:

- Four input links, 16 streams each, interleaved beat by beat, with framing
  checks, 64 KB staging per link in 256-byte pages, per-stream quota, XOFF
  with skid allowance and hysteresis, truncation and counting of overruns.
- One splicer for all four ports: run-time payload size up to 8,940 bytes,
  realignment of fragments at any byte, event numbers and fragment tags, the
  payload one's-complement sum, back-to-back 1,400-byte frames in 45 cycles.
- 16,384 DRAM slots at a run-time slot size with per-destination quotas, a
  write path that retries error responses and marks a frame that keeps
  failing as having no copy.
- Window tracker with 16,384 frame-state entries, cumulative and anchored
  selective acks four frames per cycle, and the expiry, pop and replay-mark
  operations (tested in its own testbench; nothing drives them at the top
  level yet).
- Per-port scheduler ordering grants by virtual finish time, with port and
  intake token buckets; per-port packet builder with Ethernet, IPv4 and UDP
  headers and both checksums at one 64-bit beat per cycle; per-port receive
  parser with ack decode, source filter and a junk rate limit.
- AXI4-Lite control with shadowed rows committed per destination, refusal of
  invalid settings, 64-bit statistics counters and interrupts.

Not built yet: the timer wheel and RTT estimator, the retransmission read
path, the loss monitor and failover, and ARP. Lost frames are therefore not
resent, the DRAM read channel stays idle, and a destination needs a static
server MAC address.

## Documents

| document | content |
| --- | --- |
| doc/interface.rst | ports, formats, registers and protocol rules of the block |
| doc/architecture.rst | microarchitecture |
| doc/units.rst | ports between the units |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| model/README.rst | the two Murphi models, their sizes and what they leave out |
| sw/bru_regs.h | register header for software (generated from regs/bru_regs.txt) |

## Build and test

The test command is

    make lint test elab mutants

which `.ci/run` runs after installing tshark. `make model` runs the two
Murphi protocol models with rumur (outside CI).

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bru_top.f`, the one shipped build |
| `make test` | unit tests (`dv/unit/*`) and top-level tests (`dv/top/tests.txt`) on fixed seeds, assertions on, random initial state |
| `make elab` | Yosys `read_slang`, fails on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the planted faults of `dv/mutants/table.tsv`, each applied to a copy and run against its test |
| `make model` | rumur on `model/bru_messages.m` and `model/bru_pipeline.m` |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| splicer, cycles per 1,400-byte frame | 45 | 45.0 | `make test-splicer` |
| builder, 64-bit beats per cycle, back to back | 1.0 | 1.0 | `make test-builder` |
| scheduler pacing at 25 and 10 Gb/s | port rate | within 0.03% | `make test-sched` |
| fairness, 8 destinations, any 64 frames | within 1,498 wire bytes of the weighted share | 2,523 bytes worst | `make test-sched_fairness` |
| main path, lossless, 1,400-byte frames from 8,192-byte events, 4 ports at 25 Gb/s | 25 Gb/s line rate (23.33 Gb/s of payload) | 23.27, 23.35, 23.31, 23.43 Gb/s payload per port | `make test` (top-level `throughput`) |
| payload goodput at 1% loss | 22.5 Gb/s per port | not measured (no retransmission yet) | |
| unit timing, slow corner, before placement | 1,876 ps period | 7 units met, `bru_ingress` -2,524 ps, `bru_splicer` refused | `make synth-units` |

The per-port goodput of the lossless run can read slightly above the
line-rate bound because of where the measurement window falls.

## Known issues

Each line is a failing test, a missed target, a feature not built or a
weakness found by review, with its reason.

- `sched_fairness` fails: with eight backlogged destinations and weights
  3:1:1:1:1:1:1:1 or 8:4:2:1:1:1:1:1, the worst 64-frame window is 2,523 wire
  bytes off the weighted share against the required one maximum frame (1,498
  bytes). Two attempts were made: the built WF2Q+ scheduler, and a second pass
  that modelled exact WF2Q+, smooth weighted round robin and staggered start
  tags, none of which met the bound. The one rule that met it in a model (pick
  the destination whose excess over the last 63 grants would be smallest)
  needs a grant history and per-destination share products, and is not built.
- Lost frames are not resent: the timer wheel, the RTT estimator, the
  retransmission read path, the loss monitor, failover and ARP are not built.
  The goodput target under 1% loss, the stalled-destination target and the
  2 µs retransmit target are therefore not measured, and design review
  findings 2, 4, 6, 7, 10 and 11 have no top-level test yet.
- A frame's first copy in the new-frame queue does not hold a slot reference
  (a rule from the protocol models); it matters once the timer wheel arms
  timers.
- The control unit does not refuse a stream quota below the payload size plus
  16 plus `SKID` plus `XOFF_HYSTERESIS`, with which a stream can sit in XOFF
  with an open event that is never frame-ready.
- A destination port change waits only for a cut in flight; frames already in
  the old port's queue still leave on the old port.
- `INT_STATUS.HALTED` is not raised when a needed frame has no copy, and
  `MEM_WEIGHT` has no effect while the read path is missing.
- Ingress: events refused on a full event queue after a stream remap, while
  earlier refused events still wait, go to the old destination; refused
  events enter the queue only in cycles in which no other event of the link
  closes.
- The staging RAM of a link is 2,176 words per bank (one spare page per
  stream), which needs a matching macro for layout; no macro wrapper is in the
  tree yet.
- The new-frame queue holds two maximum frames (576 words), so with large
  payloads a port stays busy only while cut results return within about 500
  cycles, and a maximum frame queued behind another waits for it to leave.
  A discarded old-epoch retransmission idles the port while it drains.
- Timing before placement (`make synth-units`, slow corner, 1,876 ps):
  `bru_ingress` misses by 2,524 ps at 3,172 endpoints, mostly the write
  select of its page-link flop array driving 71 loads; `bru_splicer` is
  refused by the flow because a 16 x 257 flop FIFO in its realign stage is
  over the 4,096-bit limit for flops; `bru_mem_if` and `bru_slot_alloc` meet
  only by a small margin set by the macro tiling. The whole block (`make
  synth`) has not been synthesized, and no unit has been placed.
- Coverage, formal proofs and layout are not run yet.
- `.ci/run` took 35 minutes on 8 cores (79 checks), against an aim of ten,
  because every unit test and every mutant builds its own Verilator model.
- `dv/unit/sched_fairness/tb_sched_fairness.sv` repeats about 250 lines of
  the cycle model in `dv/unit/sched/tb_sched.sv`; the model belongs in the
  shared `sched_models.svh`.
