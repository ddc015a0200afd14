# Beira-RUDP

Beira-RUDP is a four-port 25 Gb/s reliable-UDP readout engine. It takes 64
detector streams on four 64-bit AXI4-Stream links, cuts their events into
frames, sends each frame to one of up to 32 servers over four Ethernet MAC
ports, and keeps a copy of every unacknowledged frame in external DRAM for
selective-repeat retransmission. The block is Verilog-2005 on one clock
(`clk`, 533 MHz target) with one synchronous reset (`rst`).

```
links[4] -> ingress[4] -> splicer -+-> new-frame queue[4] -> builder[4] -> MAC TX[4]
                                    +-> memory interface -> AXI4 -> DRAM
MAC RX[4] -> rx parser[4] -> window tracker -> slot allocator
control (AXI4-Lite) -> every unit
```

## Documents

| document | content |
| --- | --- |
| doc/interface.rst | ports, formats, registers and protocol rules of the block |
| doc/architecture.rst | microarchitecture |
| doc/units.rst | ports between the units |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| sw/bru_regs.h | register header for software (generated from regs/bru_regs.txt) |

## Build and test

The test command is

    make lint test elab

which `.ci/run` runs after installing tshark. `make model` runs the two
Murphi protocol models with rumur (outside CI).

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/bru_top.f` |
| `make test` | unit tests (`dv/unit/*`) and top-level tests (`dv/top/tests.txt`) on fixed seeds |
| `make elab` | Yosys `read_slang`, fails on any latch, combinational loop, undriven or multiply driven net |
| `make model` | rumur on `model/bru_messages.m` and `model/bru_pipeline.m` |

## Known issues
