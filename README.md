# Sadalsuud-LNK

Sadalsuud-LNK is a multi-lane 8b/10b serial link codec with eight virtual channels,
link-level retry and scheduled quality of service. It carries packets at up to 20 Gb/s
over four 6.25 Gbaud lanes and is written in SystemVerilog for a 312.5 MHz core clock.

```
            +-------------------------------------- sdl_codec ---------------------------------------+
 AXI-S x NV |  +---------+   +---------+   +-----------+   +------------+       +----------+         |
 ---------->|->| sdl_vcb |-->| sdl_rtx |-->| sdl_mlane |-->| sdl_lane x |--+--> | PHY TX   |-------> | tx_data
 <----------|<-|  VC     |<--| sdl_rrx |<--|  stripe / |<--|  NL        |<-+--- | PHY RX   |<------- | rx_data
 broadcast  |  | buffers |   +---------+   |  deskew   |   | 8b/10b,    |       | rx_clk   |         |
 <--------->|  +---------+        ^        +-----------+   | init FSM,  |       +----------+         |
            |      |  FCT,        |                        | elastic buf|                            |
            |      v  words ready |                        +------------+                            |
            |  +---------+  grant |                                                                  |
            |  | sdl_mac |--------+        +----------+                                              |
 APB4 ----->|  +---------+                 | sdl_mgmt |  registers, counters, interrupt  ----------->| irq
            |                              +----------+                                              |
            +----------------------------------------------------------------------------------------+
```

## Features

- One to four lanes with comma alignment, 8b/10b coding, an elastic buffer per lane on its
  recovered clock, the eleven-state lane initialization state machine (AutoStart, receive
  polarity inversion, Standby, loss of signal) and a leaky-bucket error counter.
- Striping, deskew and lane masks with ALIGN columns protected by a CRC-8.
- Data, broadcast, flow-control and idle frames with CRC-16, two sequence spaces with
  polarity, cumulative ACK, NACK-driven resend and separate retry buffers.
- Eight VCs with AXI4-Stream ports, word credit, a medium access controller with eight
  priority levels, bandwidth credit and 64 time slots.
- APB4 registers, error counters and an interrupt.

Two builds come from the same RTL: `sdl_codec_large` (4 lanes, 64-bit datapath, 8 VCs)
and `sdl_codec_small` (1 lane, 32-bit datapath, 2 VCs). The specification is in
`doc/specification.rst`, the ports and registers in `doc/interface.rst`, and the C
register header in `sw/sdl_lnk_regs.h`.

## Running

The test command, which `.ci/run` calls, is
`make lint elab && make -j5 tbs && make test`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, and a check that the generated control word table matches its generator |
| `make elab` | Yosys reads both builds and fails on any latch, combinational loop, undriven or multiply driven net |
| `make tbs` | builds the five testbench binaries (run it with `-j5`) |
| `make test` | the `sdl_lane` unit testbench, the data link layer unit testbench (`sdl_rtx` and `sdl_rrx` back to back) and the top-level tests of two codecs back to back, each in the small and the large build where it applies |
| `make model` | the Murphi models of the retry protocol (needs the `rumur` package, not part of CI) |

Tools used: Verilator 5.052, slang, Yosys with the slang front end, Python 3, and rumur
for `make model`.

## Measured results

| Figure | Large build | Small build | Measured by |
|---|---|---|---|
| Standard cells after synthesis | 261,480 | 77,114 | `make synth` |
| Memory macros | 89 | 19 | `make synth` |
| Worst setup slack on `clk` at 3200 ps, slow corner, before placement | +1623 ps | +1844 ps | `make synth` |
| Worst setup slack on `rx_clk`, same conditions | +2006 ps | +2110 ps | `make synth` |
| Top-level tests passing | 17 of 18 | 18 of 18 | `make test-large`, `make test-top` |

The large build's synthesis figures come from a run made before the last changes to
`sdl_rtx` (see `doc/implementation.rst`). The four requirement targets (latency, retry,
broadcast and slot start, share) are not measured yet. `doc/known_issues.rst` lists them,
the failing tests and what is not yet built or tested.
