# Jerycho-C2C

Jerycho-C2C is the device end of a coherent chip-to-chip link, written in
SystemVerilog. It connects an AI accelerator to its host CPU over 16 lanes at
12.8 GT/s. The host reads and writes accelerator memory through an AXI4
manager, and the accelerator's cache holds host lines coherently through a
valid/ready cache port. The link layer follows the CXL.cache/CXL.mem link
layer notes, with slot formats, opcodes and training of its own, and the design
claims no CXL compatibility.

Version 1.0 was released with every feature below except the 256-byte flit
mode and link encryption, which have been added since. Every feature listed
below is built and tested. Link encryption, the newest, does not yet meet all
of its targets, and some of its tests fail (see Known issues).

```text
                +----------------------------------------------------------------------------+
                | jy_c2c            +-------------------- jy_c2c_link ---------------------+ |
AXI4 manager <->| jy_memtrk   <-->  | jy_pack   -> +----------+ -> jy_fec_tx -> jy_lphy_tx | |--> lanes out
                |                   | jy_credit    | jy_llctl |                            | |
cache port   <->| jy_cachetrk <-->  | jy_unpack <- | jy_llr   | <- jy_fec_rx <- jy_lphy_rx | |<-- lanes in
                |                   |              +----------+                 jy_train   | |<-> sideband
                |                   |  jy_ide_tx, jy_ide_rx (keystream, tags), jy_ide_key  | |
                |                   +------------------------------------------------------+ |
APB4, irq_o  <->| jy_csr                                                                     |
resets       -->| jy_rst_ctrl                                                                |
                +----------------------------------------------------------------------------+
```

## Features

- 16 lanes at 12.8 GT/s, about 25.6 GB/s each way, with lane reversal, two
  spare lanes for repair and degrade to x8
- 528-bit flits of four 16-byte slots and a 16-bit CRC
- a 256-byte flit mode, chosen at link up when both ends enable it: 14 slots,
  a trailer with a 64-bit CRC, and forward error correction by four
  interleaved Reed-Solomon codewords that corrects any burst of up to 25 bits
  on one lane without a replay ([doc/flit256.rst](doc/flit256.rst))
- 256-entry replay buffer with the Retry handshake and escalation to PHY
  reinitialization
- five credited message classes, with credits returned in flit headers or in
  LLCRD
- 256 host memory requests in flight over a 512-bit AXI4 manager
- 128 accelerator cache requests in flight, snoops and a flush handshake for
  link restart
- training over the lanes and a 2-wire sideband, with a time limit on every
  state that waits for the far end, so a late or restarted far end brings the
  link up without a register write, and lane alignment that keeps working
  lanes through bit errors
- sideband frames in which every error of one or two bits is caught
- every received message field with unassigned values checked, with a
  specified outcome for each, and the opcode of every memory write checked
  against the flit's byte-enable bit
- link encryption and integrity in both flit modes: AES-256 in counter mode
  over the slots of protocol and all-data flits, a 96-bit GHASH tag over each
  epoch of flits in an IDE.MAC control flit, two write-only key slots each
  way, key switches in traffic, and required encryption
  ([doc/ide.rst](doc/ide.rst)); not every target is met yet
- APB4 registers, error logs and a level interrupt
- one 400 MHz clock for the whole block
- build options to leave out the cache channels (`CACHE_EN=0`) or the spare
  lanes (`SPARE_LANES=0`)

The documentation starts at [doc/index.rst](doc/index.rst), and the ports are
specified in [doc/interface.rst](doc/interface.rst).

## Build and test

You need Verilator, slang, Python 3 and the tools of the flow in
[tools/](tools/). Build output goes to `build/`, or to
`BUILD_DIR` if you set it.

| Command | What it does |
|---|---|
| `make test` | Runs the tests listed in `dv/tests/tests.txt` in the simulator and prints a pass or fail line for each |
| `make lint` | Lints each shipped build (default, `CACHE_EN=0`, `SPARE_LANES=0`) with Verilator `-Wall` and slang |
| `make elab` | Reads the whole design into synthesis and checks for latches, combinational loops, undriven or multiply driven nets and indexed reads that can pass the end of their array |
| `make formal` | Runs the SymbiYosys proofs in `formal/` |
| `make coverage` | Runs the coverage test set (`dv/coverage/tests.txt`) under Verilator and checks line, branch and cover-point coverage |
| `make coverage-all` | The same checks over every test; `make coverage-rank` then chooses the coverage test set again from its data |
| `make mutants` | Runs the one-line faults of `dv/mutants/mutants.tsv`, each on a copy, against its test |

Continuous integration (`.ci/run`) runs `make lint elab formal test coverage mutants`
side by side, sharing one job slot for each core of the machine
([doc/verification.rst](doc/verification.rst) says which tool runs what). On
`4613b0e`, in a fresh clone on 8 cores with no other job running, the targets
took 50.7 minutes side by side, the tests the longest, well above the ten
minutes that CI aims at (22.2 minutes on `a1ee7cd`, 60 tests fewer).

`make synth` synthesizes and times the full-size design. Synthesis builds for a
10 % late derate on its own estimate of the layout, as margin, and the report
times the netlist against the constraints as written
([doc/timing.rst](doc/timing.rst)). `make pnr` places and routes the layout
build, which has a 64-entry replay buffer and 32 entries in each tracker
(`LLRB_DEPTH=64 MEM_TRACKERS=32 CACHE_TRACKERS=32`), checks the routed netlist
against the RTL with the equivalence checker and runs the synthesized netlist
in the simulator, and it fails on any miss. The full-size design is too large
for one layout run, so the layout build uses these reduced sizes, and the whole
block is placed with its own ports and constraints and proved against its RTL
in one piece. At these sizes it still synthesizes to 1,019,918 logic cells and
105 RAM macros, because the lane datapath, the receive queues, the packer and
link encryption do not shrink with them. Its synthesis and layout stages took
about 30 minutes on 8 threads, the proofs and gate-level runs 7 more on a quiet
machine (30 beside a full test run), and it
needs most of a machine of 24 GB. The port budgets count from the clock at the flip-flops,
as [doc/interface.rst](doc/interface.rst) specifies. Both targets need
`FLOW_HOME` set to an OpenROAD-flow-scripts folder with the ASAP7 platform, and
[doc/layout.rst](doc/layout.rst) describes the layout run. The layout figures
below come from one run on the RTL as committed. `make model` runs the rumur
models of the retry handshake in both flit modes, the snoop conflict, the snoop
compare pipeline, the link encryption rules and the IDE.Idle gaps of both ends.
These run outside CI.

## Measured results

Each figure is printed by the make target named beside it. The test counts are
from `make test` on `13b6687`, whose RTL and tests are those of the current
tree. The latency, bandwidth and encryption figures are from `make test` on
`dd32ace`, and that run on `13b6687` printed every one of them again unchanged.
Each other row names the commit or run it comes from. `make synth` and
`make pnr` ran on `7df19ef`, whose RTL and constraints are those of the current
tree. `make model` ran on the models of `b4bd428`, and the IDE.Idle gap model
on the current tree. The latency and bandwidth figures come from the top-level tests,
which run the device against the C host end of the testbench over a 40-cycle
wire.

| Measure | Target | Result | Measured by |
|---|---|---|---|
| Tests | every test passes | 501 tests listed; every test outside link encryption passes, 62 of the 79 top-level encryption tests pass, and the 19 failing tests are known issues | `make test` |
| Idle transmit latency | at most 5 cycles | 5 cycles, with and without 6 cycles of lane skew | `make test` (c2c_latency, c2c_latency_skew) |
| Receive latency | at most 6 cycles plus the deskew | 5 cycles without skew, 11 with 6 cycles of skew (bound 12) | `make test` (c2c_latency, c2c_latency_skew) |
| Replay latency after one corrupted flit | at most the round trip plus 20 cycles | 101 cycles (bound 122), 115 with 6 cycles of skew and 119 over all gearbox phases at that skew (bound 134) | `make test` (c2c_replay, c2c_replay_skew, c2c_replay_sweep) |
| Read bandwidth, 64-byte lines, 200 ns memory | at least 17.5 GB/s | 19.9 GB/s (0.776 lines per cycle) at the host's default credits and 6 cycles of skew | `make test` (c2c_bw_read) |
| 256-byte flits: idle transmit latency | at most 5 cycles | 4 cycles, with and without 6 cycles of lane skew | `make test` (c2c256_latency, c2c256_latency_skew) |
| 256-byte flits: last lane word to the messages of the first and the last beat | at most 6 and 9 cycles plus the deskew | 6 and 9 cycles without skew, 12 and 15 with 6 cycles of skew | `make test` (c2c256_latency, c2c256_latency_skew) |
| 256-byte flits: a corrected flit and the flits behind it | at most 2 cycles more than an error-free flit | 2 cycles more in every beat | `make test` (c2c256_latency_corrected) |
| 256-byte flits: replay after one uncorrectable flit, 6 cycles of skew | at most 2 × (40 + 5 + 9 + 6) + 48 = 168 cycles | 148 cycles over 32 corrupted flits, the corrupted beat and codeword swept | `make test` (c2c256_replay_skew) |
| 256-byte flits: read bandwidth, 64-byte lines, 200 ns memory | at least 17.5 GB/s | 19.2 GB/s (0.750 lines per cycle) at the host's default credits | `make test` (c2c256_bw_read) |
| 256-byte flits: one-lane bursts of up to 25 bits | every one corrected with no retry, at x16 and x8 | every bit offset of a lane at both widths, no Retry.Req | `make test` (c2c256_fec_bursts_x16, c2c256_fec_bursts_x8) |
| 256-byte flits: patterns the FEC cannot correct | every one caught by the CRC and retried | every one, in both directions | `make test` (c2c256_fec_double, c2c256_fec_trailer_double, c2c256_replay_skew) |
| Link encryption: idle transmit latency | at most 5 cycles in both modes | 528-bit mode 6 cycles without skew (missed) and 5 with 6 cycles of skew; 256-byte mode 4 cycles with and without skew | `make test` (c2c_ide_latency, c2c_ide_latency_skew, c2c256_ide_latency, c2c256_ide_latency_skew) |
| Link encryption: a message at every cycle of an idle close | at most 5 cycles | missed: over 600 reads 6 cycles (528-bit) and 9 cycles (256-byte); the tests place no read at the offsets around an IDE.MAC that they aim at | `make test` (c2c_ide_idle_latency, c2c256_ide_idle_latency) |
| Link encryption: last lane word to the messages | 6 cycles plus the deskew (528-bit), 6 and 9 plus the deskew (256-byte) | 5 cycles, 11 with 6 cycles of skew; 6 and 9, 12 and 15 with 6 cycles of skew | `make test` (c2c_ide_latency, c2c_ide_latency_skew, c2c256_ide_latency, c2c256_ide_latency_skew) |
| Link encryption: replay after one corrupted flit, 6 cycles of skew | each mode's bound | 119 cycles over all gearbox phases (bound 134); 148 cycles (bound 168) | `make test` (c2c_ide_replay_sweep, c2c256_ide_replay_skew) |
| Link encryption: read bandwidth, IDE.MAC flits counted | at least 17.5 GB/s | 17.8 GB/s (0.697 lines per cycle); 18.2 GB/s (0.712) in the 256-byte mode | `make test` (c2c_ide_bw_read, c2c256_ide_bw_read) |
| Link encryption: full-rate stream never waits for its keystream | no flit but protected flits and IDE.MAC | 256-byte mode met (1,634 protected flits, 51 IDE.MAC); 528-bit mode missed (367 Retry flits beside 6,124 protected flits and 192 IDE.MAC) | `make test` (c2c256_ide_bw_read, c2c_ide_bw_read) |
| Link encryption: key switch in traffic | no message lost or delayed beyond the IDE.Idle gap | 7 switches in each mode, reads at most 0 (528-bit) and 2 (256-byte) cycles past the end of the gap | `make test` (c2c_ide_switch_latency, c2c256_ide_switch_latency) |
| Link encryption tests | every test passes | 62 of 79 top-level tests pass; the unit tests of the key, keystream, transmit and receive units pass except ide_tx_s14 and ide_key_stale_start | `make test` |
| Line and branch coverage | at least 90 % | 99.5 % of lines (5,266 of 5,295), 99.1 % of branches (1,688 of 1,703), all 24 cover points, over the 424 tests in 44 builds on `9abc787` (the 18 tests that fail as known issues give no coverage data); the same figures from the 46 tests of the coverage test set | `make coverage-all`, `make coverage` |
| Formal proofs | every proof passes | every task passes on `a1ee7cd` in `.ci/run`, among them the proofs of the link encryption units (no counter block twice or zero, the transmit epoch bookkeeping in both modes, the receive epoch and compare bookkeeping) | `make formal` |
| One-line RTL faults | every fault caught, at most two waived | 58 rows on `a1ee7cd` in `.ci/run`: 55 killed, 2 proved equivalent (M003, M011), 1 waived (M013) | `make mutants` |
| Protocol models | no error or deadlock | all nine runs pass on `b4bd428`: the retry model, four sizes of the 256-byte flit retry model, the snoop and snoop pipeline models and the link encryption model, the longest (retry_safety) in 52 s; on the current tree the two sizes of the IDE.Idle gap model pass, and retry_safety hit its 300 s limit on a loaded machine and passed in 124 s when the same verifier was run again alone | `make model` |
| Full-size design at 400 MHz, both flit modes, link encryption in, every input driven | no negative slack | on `7df19ef`: worst slack +103.8 ps (the receive keystream FIFO), no negative slack; 1,154,609 cells, 113,283 registers, area 170,084.7 (63,096.8 before link encryption); synthesis's own layout estimate misses its derated aim by 86 ps (see [doc/timing.rst](doc/timing.rst)) | `make synth` |
| Layout build, every net routed | every net routed | 1,291,265 of 1,291,265 signal nets | `make pnr` |
| Layout build, router DRC violations | none | 0 | `make pnr` |
| Layout build, setup slack at the slow corner (WC) | no negative slack | 84.7 ps (242.2 ps at BC) | `make pnr` |
| Layout build, hold slack at the fast corner (BC) | no negative slack | 14.0 ps (23.7 ps at WC) | `make pnr` |
| Layout build, ports | a minimum and a maximum delay on every port, a driving cell on every input | 3,753 of 3,753 port bits with both delays, counted from the clock at `u_rst_ctrl.por_sync_q`; 1,811 of 1,811 inputs driven by `BUFx2_ASAP7_75t_R` | `make pnr` |
| Layout build, cells and macros | (no target) | 1,019,918 logic cells synthesized, 1,284,008 after layout; 105 RAM macros placed, no logic cell in a 2 um halo | `make pnr` |
| Routed netlist against the RTL | proven equal | proven: the routed netlist equals the synthesized one, and the synthesized one equals the RTL from reset, a proof run without the checker's rule on pulses at clocks and clears (see [doc/layout.rst](doc/layout.rst)) | `make pnr` |
| Clock, clear and preset pins of the synthesized and routed netlists | through buffers and inverters only, from `clk_i`, the reset control or a tie | 100,088 of 100,088 clock pins from `clk_i`; 19,224 clears from the functional reset flop, 131 from the power-on reset flop, 3 from `por_rst_ni`, the rest tied; none behind another gate | `make pnr` |
| Gate-level top-level test (`c2c_mem_basic` on the synthesized netlist) | passes | passes | `make pnr` |
| Synthesized netlist started from X | every control output known after reset | every control output known in reset and for 200 cycles after | `make pnr` |

The layout build's 64-entry replay buffer is too small for the 256-byte mode,
so that build does not advertise it, and the mode is timed by `make synth` at
full size only.

## Known issues

[dv/tests/known_issues.txt](dv/tests/known_issues.txt) lists, one line and a
reason each, every failing test, missed target and feature not yet complete,
and every weakness that is known. Link encryption is built into the block, and
62 of its 79 top-level tests pass, but 17 of them and two of its unit tests
fail. Among them are an idle transmit latency with encryption on of 6 cycles in
the 528-bit mode and 9 in the 256-byte mode when an IDE.MAC meets a message,
Retry flits inside the full-rate encrypted stream, and several tests whose
traffic does not reach their case yet. `make synth` meets 400 MHz with link
encryption in and every input driven, with a worst slack of +103.8 ps. The
layout build with link encryption is laid out and meets every layout figure,
but the proof against the RTL does not cover pulses on clocks and clears; a
structural check of the report traces those pins instead.

## Tool flow

The simulator, synthesis, router and equivalence checker, their versions and
the step each one runs are described in [tools/](tools/).
