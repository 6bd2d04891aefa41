# Sadalsuud-LNK

Sadalsuud-LNK is a multi-lane 8b/10b serial link codec with eight virtual channels,
link-level retry and scheduled quality of service. It carries packets at up to 20 Gb/s
over four 6.25 Gbaud lanes and is written in SystemVerilog for a 312.5 MHz core clock.

This is version 1.0. The requirements' latency, retry, broadcast and QoS targets are met
in the large build (see Measured results), the gate-level checks pass on both netlists,
and all seven blocks of the layout plan pass `make pnr` with a constraint file whose unit
port budgets add up to one clock period across every unit boundary. `doc/known_issues.rst`
lists what is not yet tested and the weaknesses that remain. None of them is a missing
feature or a hang. The one case it lists in which data can be delivered wrongly needs four
bit errors inside the type character of one start word, which the frame CRC does not
cover. `.ci/run` takes just over the half hour that the requirements aim at on two cores.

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

- One to four lanes with comma alignment, 8b/10b coding with running disparity, an elastic
  buffer per lane on its recovered clock with CC word insertion and deletion, the
  eleven-state lane initialization state machine with the INIT1/INIT2/INIT3 handshake
  (AutoStart, receive polarity inversion, Standby, loss of signal) and a leaky-bucket error
  counter that disconnects a lane when it overflows.
- Control words that start with the K28.7 comma, with type characters that differ in at
  least 4 bits.
- Striping across the active lanes, deskew of up to 8 words on ALIGN columns protected by a
  CRC-8, and graceful degradation to the remaining lanes when one fails, with retry
  restoring any frame caught in the change.
- Data frames of up to 256 bytes, with packets segmented across them, and broadcast,
  flow-control and idle frames, each with a CRC-16.
- Retry with two sequence spaces (data and broadcast) and a polarity bit that flips with
  each retry episode, a NACK on any disparity, CRC or sequence error, cumulative ACKs at
  least 16 words apart, the FULL word, and separate retry buffers for data frames,
  broadcasts and flow-control tokens.
- An 8-byte broadcast port whose frames go ahead of resends, with delayed broadcasts flagged
  at the far end.
- Eight VCs with AXI4-Stream ports (`tlast` ends a packet, `tuser` marks an errored end),
  word credit from flow-control tokens, and a medium access controller with eight priority
  levels, bandwidth credit with over-use and under-use flags, and 64 time slots.
- APB4 registers, error counters and an interrupt.

Two builds come from the same RTL: `sdl_codec_large` (4 lanes, 64-bit datapath, 8 VCs)
and `sdl_codec_small` (1 lane, 32-bit datapath, 2 VCs). The specification is in
`doc/specification.rst`, the ports and registers in `doc/interface.rst`, and the C
register header in `sw/sdl_lnk_regs.h`.

## Running

The test command, which `.ci/run` calls with `N` set to the number of cores (`nproc`), is
`make -jN lint elab tbs JOBS=N && make coverage && make -jN synth-ram-check formal mutants-ci JOBS=N`.
On two cores `.ci/run` took 32 minutes (1,917 s on commit e32c688, pinned to two cores beside block layouts, measured step by step in `doc/verification.rst`, section Continuous integration).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, and a check that the generated control word table matches its generator |
| `make elab` | Yosys reads both builds and fails on any latch, combinational loop, undriven or multiply driven net |
| `make tbs` | builds the eight testbench binaries, each once, with line coverage of `rtl/` and the cover points (run it with `-jN`) |
| `make test` | the unit testbenches of `sdl_lane`, the multi-lane receiver, the data link layer (`sdl_rtx` and `sdl_rrx` back to back) and `sdl_mac`, and the top-level tests of two codecs back to back, each in the small and the large build where it applies; every test leaves its coverage data in `build/coverage/data` |
| `make coverage` | `make test`, then a report of `rtl/` per unit and file that fails under 90 % of lines or branches, on a cover point of the test plan that was not hit (unless `dv/coverage/known_unhit.txt` lists it with its reason), or on missing or unreadable data |
| `make regress` | every seed of the random tests that `make test` runs with fewer seeds (`dv/tests/cases/regress_small.list` and `regress_large.list`, not part of CI) |
| `make synth-ram-check` | the RAM wrappers as synthesis maps them, on models of the memory macros |
| `make formal` | SymbiYosys proofs of the deskew FIFO, the elastic buffer (one clock and two free clocks) and the MAC credit rule, bounded proofs of the resend stream of `sdl_rtx` (12 cycles at 3-bit numbers, 15 cycles at 2-bit numbers, which hold a wrap) and of delivery, FCTs and NACK time in `sdl_rrx` (15 cycles at 3-bit numbers, 16 at 2-bit numbers), and their simulation twins in Verilator |
| `make formal-deep` | the resend proof of `sdl_rtx` at 14 cycles, which reaches the second payload word of a resent frame, the unbounded resend proof at 2-bit numbers, and the extended receive proof of `sdl_rrx` (received ACK, NACK and FULL, broadcasts, frames held open across a NACK, `link_up` falling, 18 cycles) with its simulation twin; about 20 minutes on one core (not part of CI) |
| `make mutants-ci` | the mutants of every unit from `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy of `rtl/` against its test (`make mutants` runs the same rows). Rows whose equivalence proof runs outside CI are only listed, and `bash dv/mutants/prove_mgmt.sh m29 m30` proves them |
| `make synth`, `make synth-units`, `make synth-unit-budgets`, `make synth-unit-budgets-check`, `make synth-sdc-check` | synthesis and timing for ASAP7, cells per unit, the table of unit port budgets and a check that it is that of the present netlist, and the one SDC loaded on every unit (not part of CI) |
| `make pnr`, `make pnr-all` | one unit (`PNR_BLOCK`, `sdl_lane` by default), or every unit of the layout plan with one table, through the stock layout flow to routed nets, with setup and hold at both corners (not part of CI) |
| `make gls` | the `make synth` netlist of each build: the check from X in Icarus that every control output is known after reset, and the top-level test `traffic_short` on the netlist (not part of CI) |
| `make model` | the Murphi models of the retry protocol (needs the `rumur` package, not part of CI) |

Tools used: Verilator 5.052 (with ccache for the mutant builds), slang, Yosys with the slang front end, eqy, SymbiYosys with Yices, Python 3, the
OpenROAD flow scripts for `make synth`, and rumur for `make model`.

## Measured results

The targets are the requirements' figures, measured in the large build by the tests of `make test-large` in the `.ci/run` of commit e32c688, whose RTL is that of bb579bc. Every test of the list passed.

| Figure | Measured | Target | Test |
|---|---|---|---|
| Latency, last byte accepted to first byte out, idle link, zero-length cable | 30.3 cycles | at most 48 | `latency` |
| Retry, corrupted frame fully delivered after its END at the far `sdl_rrx`, 100 m cable | 437 cycles worst, 82 of 82 positions | 456 (round trip 359 + 33 + 64) | `retry_target` |
| Broadcast, port acceptance to SBF at the PHY, normal traffic and during a retry | 13 and 18 cycles | 49 | `bc_latency` |
| Broadcast, port offered every cycle so the B window fills | 14 cycles | 49 | `bc_latency_window` |
| Share of each VC against its reservation, 10,000 frames, one priority | 0.16 % worst | 2 % | `qos_share`, `qos_share_100m` |
| Slot start, slot boundary to SDF at the PHY, boundary inside a maximum frame | 14 cycles (`slot_tick`), 16 (timer) | 49 | `qos_slot_tick`, `qos_slot_timer` |
| Payload throughput, four lanes, all VCs saturated, each direction | 18.14 Gb/s | | `throughput` |
| One VC alone over the 100 m cable (credit-bound) | 13.17 Gb/s (13.19 in `qos_single_100m`) | | `throughput_100m`, `qos_single_100m` |

| Figure | Large build | Small build | Measured by |
|---|---|---|---|
| Standard cells after synthesis | 167,971 | 49,409 | `make synth` |
| Memory macros | 57 | 23 | `make synth` |
| Worst setup slack on `clk` at 3200 ps, slow corner, before placement | +1531 ps | +1831 ps | `make synth` |
| Worst setup slack on `rx_clk` at 3199.68 ps, same conditions | +1995 ps | +2106 ps | `make synth` |
| Netlist leaves reset from X with every control output known (Icarus, platform cell models) | pass | pass | `make gls` (`gls-x-large`, `gls-x-small`) |
| Top-level test `traffic_short` seed 19 with both codecs as netlists (Verilator, cells as their Liberty functions) | pass, 6,092 cycles | pass, 5,502 cycles | `make gls` (`gls-test-large`, `gls-test-small`) |
| Layout of `sdl_lane` alone: nets routed, router violations, setup and hold slack (slow / fast corner) | 5,649 of 5,649, 0, +156.3 / +187.8 ps, +54.8 / +11.7 ps, pass | | `make pnr` |
| Layout of `sdl_mlane` alone: nets routed, router violations, setup and hold slack (slow / fast corner) | 13,971 of 13,971, 0, +160.9 / +328.4 ps, +63.0 / +9.1 ps, pass | | `make pnr` |
| Layout of `sdl_rtx` alone: nets routed, router violations, setup and hold slack (slow / fast corner) | 18,706 of 18,706, 0, +53.0 / +290.5 ps, +81.6 / +27.9 ps, pass | | `make pnr` |
| Layout of `sdl_rrx` alone: nets routed, router violations, setup and hold slack (slow / fast corner) | 9,127 of 9,127, 0, +128.0 / +311.8 ps, +54.4 / +8.2 ps, pass | | `make pnr` |
| Layout of `sdl_mac` alone: nets routed, router violations, setup and hold slack (slow / fast corner) | 23,833 of 23,833, 0, +55.0 / +415.9 ps, +64.5 / +5.4 ps, pass | | `make pnr` |
| Layout of `sdl_vcb` (one VC, full-size buffers) alone: nets routed, router violations, setup and hold slack (slow / fast corner) | 16,326 of 16,326, 0, +19.2 / +71.4 ps, +81.4 / +23.7 ps, pass | | `make pnr` |
| Layout of `sdl_mgmt` alone: nets routed, router violations, setup and hold slack (slow / fast corner) | 17,678 of 17,678, 0, +146.8 / +334.7 ps, +63.2 / +4.6 ps, pass | | `make pnr` |

The retry round trip is the sum of the two one-way times from an `sdl_rtx` output to the far
`sdl_rrx` input, measured in the same run. The synthesis figures are from `make synth` on
the RTL of bb579bc, and the gate-level figures from `make gls` on those netlists. The
layouts are from `make -j3 pnr-all SYN_CORES=2` on the RTL of bb579bc with the constraint
file of fc9eadd, except `sdl_vcb`, which missed setup by 29.9 ps there and passed in a
second `make pnr` run, from synthesis on a clean clone, with the setup margin for hold
repair that `syn/config.mk` now sets. Each block is laid out alone, whole, because each
is under 40,000 cells. The exception is `sdl_vcb`, which has about 84,000 cells with eight
VCs and is laid out with one VC and the large build's buffer sizes, set by
`syn/config.mk` (see `doc/implementation.rst`). `doc/known_issues.rst` lists the
failing tests and what is not yet built or tested.
