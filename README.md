# epoch-keys

A family of APB4 peripherals for a microcontroller family: synthesizable
SystemVerilog on one 400 MHz clock, for ASAP7. Each block is usable alone,
with its own file list, specification, bound checkers, tests and flow
settings; none is folded into another.

| block | what it is | specification | state |
|---|---|---|---|
| `ps2_host` | PS/2 keyboard and mouse host port | `doc/ps2_host.rst` | release 1.0 |
| `uart` | 16550-class UART with hardware baud detection | `doc/uart.rst` | built complete, first landing |
| `keypad_scan` | matrix keypad scanner with debounce and ghost guard | `doc/keypad_scan.rst` | built complete, first landing |

## Layout

| path | contents |
|---|---|
| `rtl/<block>/` | one module per file; `rtl/<block>/<block>.f` is the file list (package first) |
| `sva/<block>/` | bound checker modules (assertions); `sva/<block>/formal/` the SymbiYosys proofs |
| `tests/<block>/unit/<unit>/` | unit benches: `files.f`, `runs.txt`, sources |
| `tests/<block>/top/` | top-level class-based bench (a subfolder is a second build at other parameters) |
| `tests/<block>/gls/` | gate-level bench of the synthesized netlist (Icarus) |
| `tests/cases/<block>/` | inputs the project writes (ps2_host: keyboard and mouse bring-up sequences) |
| `tests/<block>/mutants.tsv`, `tests/<block>/coverage_runs.txt` | the mutant table (deliberate test bugs, planted in copies only) and the instrumented runs |
| `tests/<block>/known_failing.txt` | runs that fail for a listed known issue, with the error text they must fail on |
| `doc/<block>.rst` | the block's specification, with its integration guide |
| `flow/<block>/` | OpenROAD config.mk, SDC, lint waivers, coverage waivers |
| `flow/` | scripts every block uses: elaboration check, layout sign-off check (slack per corner, unrouted nets, router DRC), coverage report, mutant runner |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang,
SymbiYosys with bitwuzla, Python 3 (the coverage report), sigrok-cli
(Debian package) for the PS/2 line-trace cross-check; the OpenROAD flow and
Icarus 13 for `make pnr` and `make gls` only.

    make lint test elab formal coverage mutants

`BLOCK=<name>` narrows any target to one block; the Makefile finds the
blocks from `rtl/*/<block>.f` and the benches from `tests/<block>/**/files.f`.

- `make lint`: Verilator `-Wall --lint-only` and slang over each file list
  (waivers with reasons in `flow/<block>/lint_waivers.vlt`), Verible format
  check over every SystemVerilog source of the block.
- `make test`: builds every bench with assertions on and random initial
  state, runs every line of every `runs.txt` (fixed seeds), prints
  `N passed, N failed`. A run passes only with exit 0, a `TEST PASSED` line
  and no error line. A run listed in `tests/<block>/known_failing.txt` is
  counted as known failing only while it fails and every error line holds
  the listed text; a listed run that passes, or fails in another way, fails
  the target.
- `make elab`: Yosys reads each block as the flow does and fails on a
  latch, a combinational loop, an undriven or a multiply driven net.
- `make formal`: every `sva/<block>/formal/*.sby`; only a full proof passes.
- `make coverage`: the runs of `tests/<block>/coverage_runs.txt` rebuilt
  with line, branch and cover-point coverage, merged, checked per module
  against 90% and the cover points (`flow/coverage_report.py`).
- `make mutants`: each row of `tests/<block>/mutants.tsv` planted in a copy
  of the tree and run against its test (`flow/mutants.sh`).
- formal, coverage and mutants fail for a block that has no proof, run list
  or mutant table.
- Outside CI, per block: `make pnr BLOCK=<name>` (the stock OpenROAD flow on
  ASAP7, then `flow/pnr_check.tcl`: it fails on a negative setup or hold
  slack at either corner, a missing slack figure, an unrouted net or a
  router DRC violation) and `make gls BLOCK=ps2_host` (the synthesized
  netlist in Icarus with the platform's cell models).

`.ci/run` installs sigrok-cli and ccache, checks every tool, and runs the command above
target by target with `-j$(nproc)`, printing each target's wall time.
Measured in a fresh clone with an empty HOME on this 8-core machine:
passed in 55 min 36 s wall (lint 4 s, test 2,229 s, elab 2 s, formal 42 s,
coverage 418 s, mutants 645 s), the first ten minutes shared with a
gate-level run. Per target and block:

| target | ps2_host | uart | keypad_scan |
|---|---|---|---|
| lint, elab | clean | clean | clean |
| test (207 passed, 0 failed, 1 known failing) | 101 runs passed, `commit_behind_tx` known failing | 59 runs passed | 47 runs passed |
| formal (18 of 18) | 6 proofs | 5 proofs | 7 proofs |
| coverage | 100% lines and branches, 82 of 82 cover points | 99.4% lines, 98.9% branches, 180 of 180 | 100%, 115 of 115 |
| mutants | 30 of 30 killed | 30 of 30 killed | 30 of 30 killed |

CPU time was not measured in this run.

# ps2_host

A PS/2 keyboard (and mouse) host port: it receives device-to-host frames,
decodes the scan code set 2 prefixes (E0 extended, F0 break) and queues one
event per key action. Settings change safely while keys are pressed (shadow
registers; a COMMIT waits for a frame boundary, holds the clock low, swaps
and releases). It sends host-to-device command bytes, and the device's
replies arrive as ordinary events. With receive flow control on, it holds
the device off while its FIFO is filled to a set level, so a slow reader
loses no key. The specification, `doc/ps2_host.rst`, has the ports,
parameters, register map, cycle-exact unit behaviour, targets, the
integration guide and the test plan. Version 1.0 (ID register 0x5032_0100).

| parameter | default | range |
|---|---|---|
| CLK_MHZ | 400 | 2 .. 1000 |
| FIFO_DEPTH | 16 | power of two, 2 .. 256 |
| GLITCH_MAX | 255 | 0 .. 255 |
| TIMEOUT_US | 1000 | 123 .. 65535 |
| INHIBIT_US | 200 | 100 .. 65535 |
| SYNC_STAGES | 2 | 2 .. 8 |
| APB_ADDR_WIDTH | 12 | 6 .. 32 |
| TX_START_US, TX_FRAME_US | 15000, 2000 | 1000 .. 65535 |

## What works

Every unit of the specification, wired in `rtl/ps2_host/ps2_host.sv`;
nothing is tied off:

- line front end: synchronizer cells, microsecond tick, run-time glitch
  filter on both lines, edge strobes, registered open-drain enables;
- frame receiver: 11-bit frames, odd/even/ignore parity, STOP, START and
  TIMEOUT errors, silent drop of a frame cut by the block's own clock hold,
  re-arming after an error once the clock has been high 52 us (a device at
  the protocol's shortest gap loses no frame behind an error), frame
  boundary, post-stop guard (a forced hold never
  starts between a stop edge and the device's retest of the clock);
- set 2 prefix parser: independent E0/F0 flags, typematic suppression, raw
  mode, error events;
- event FIFO with a head register, drop-newest overflow, flush;
- APB4 register file: zero wait states, PSLVERR, pstrb, shadow and active
  configuration (CONFIG/ACTIVE, FLOW_CONFIG/FLOW_ACTIVE), interrupts,
  TX_DATA and its refusal, TX_DONE and TX_ERROR with STATUS.TX_CAUSE,
  STATUS.FLOW_HOLD; TIMEOUT_US writes below 123 store 123, the smallest
  timeout for which the commit bound holds;
- line sequencer, the block's one line owner: COMMIT, TRANSMIT and FLOW
  jobs, one boundary wait with one guard-safe forced path, one tick-aligned
  INHIBIT_US hold, one-cycle swap, COMMIT joining a pending COMMIT; the flow
  hold (starts at FLOW_LEVEL, holds with no time limit, releases below it
  after at least INHIBIT_US, serves COMMIT and TRANSMIT from the held line);
- frame transmitter: request to send, d0 .. d7, odd parity and stop on the
  device's filtered falling edges, acknowledge check; NO_CLOCK, TIMEOUT and
  NACK errors, each releasing both lines.

## Verification

| bench | what it checks |
|---|---|
| `tests/ps2_host/unit/line_frontend` | tick period, glitch filter to the cycle against a model at five parameter sets, OE flops |
| `tests/ps2_host/unit/frame_rx` | every outcome in each parity sense, timeout corners, holds at every edge, the re-arm point swept cycle by cycle after reset and each error, frames 55 to 60 us behind an error, reset mid-frame, the post-stop guard to the cycle |
| `tests/ps2_host/unit/set2_parser` | the reference article's sequences, prefix orders, suppression, responses, Pause, errors, raw mode, random streams |
| `tests/ps2_host/unit/event_fifo` | four depths against a queue model: overflow, push and pop at full and empty, flush |
| `tests/ps2_host/unit/frame_tx` | the transmitter with the real front end and a device model: every byte value, 10 and 16.7 kHz device clocks, NACK, no clock, stalls at every clock phase, glitches, reset at every bit, a cycle model compared every cycle |
| `tests/ps2_host/unit/apb_regs` | every register against a model, clamps, W1C; the sequencer: commits (idle, boundary, forced, joined), COMMIT and TRANSMIT in both orders, refusals, the guard at every cycle offset (8 MHz); flow holds on a boundary and forced with the guard at every offset, release at the level and not before INHIBIT_US, COMMIT and TRANSMIT from a held line in five orders, a COMMIT that ends a hold, takeover of a waiting flow job, reset in a hold; both bounds at the default and the smallest timeout |
| `tests/ps2_host/unit/reset_states` | reset asserted in every receiver, transmitter and sequencer state |
| `tests/ps2_host/unit/ref_model` | the top-level reference model against hand-typed expected events |
| `tests/ps2_host/top` | class-based bench of the whole block: directed, reconfiguration and random tests; a device model following the reference send procedure, with the receive side, keyboard and mouse responders and the keyboard's 16-byte buffer with its overrun code; bring-ups, every transmit error, the forced hold at 64 offsets across the post-stop window; two bytes at the protocol's shortest gap behind a STOP, a START and a TIMEOUT (`rearm_after_error`); a COMMIT behind a slow transmit (`commit_behind_tx`, known failing); random runs, runs mixed with transmits, timeouts, FLUSH and resets; flow-control runs with a slow reader; sigrok-cli cross-check of the line trace |

Bound checkers in `sva/ps2_host/` are attached to every unit in every bench.

## Figures

| target | figure | measured by |
|---|---|---|
| event readable <= L + 4 cycles after the synchronizer shows the stop edge (requirements) | met on all 6,948 frames measured in 70 runs; the worst equals the limit (the design takes max(L,1) + 3 cycles) | `make test`, `tests/ps2_host/top` (`FIGURE latency_max_cycles`) |
| COMMIT finishes within TIMEOUT_US + INHIBIT_US of its write (requirements), at every storable timeout | met by the 346 commits written with no transmit queued or running, worst 0.970 of the limit (407,401 of 420,000 cycles, a forced hold waiting out a post-stop guard); missed behind a transmit (known issue): `commit_behind_tx` 3,742,740 of 480,000 cycles (7.80), known failing; `tx_commit_order`'s commit behind a short transmit 548,765 of 680,000; every hold exactly INHIBIT_US x CLK_MHZ cycles; at the smallest storable timeout (123) 80,402 of 129,200 cycles, and writes below 123 store 123 | `make test`, `tests/ps2_host/top` (`FIGURE commit_max_cycles`, `FIGURE commit_behind_tx_max_cycles`) and `tests/ps2_host/unit/apb_regs` |
| 10,000 random frames with glitches shorter than the filter: wrong or lost events, goal 0 (requirements) | 0 wrong, lost or extra over 10,039 random frames (40 runs of 250) and 1,398 frames of the other runs, including the 12 events of `rearm_after_error` (two bytes at a 60 us gap behind each error, all received) | `make test`, `tests/ps2_host/top` random_1 .. random_40 (`FIGURE wrong_or_lost_events`) |
| TX_DATA write to TX_DONE or TX_ERROR within the specification's transmit bound | 136 transfers, none over; worst 0.835 of the bound (a NO_CLOCK error, 6,081,018 of 7,281,200 cycles) | `make test`, `tests/ps2_host/top` (`FIGURE transmit`) |
| flow control on, slow reader: zero OVERFLOW, zero wrong, lost or reordered events (specification) | flow_slow_1 and flow_slow_2 (345 frames, reader 3 to 4 times slower than the typist): 0 OVERFLOW, 226 events read of 226 pushed, 0 duplicated or reordered, 130 flow holds, none shorter than INHIBIT_US (80,000 cycles), LEVEL never above FLOW_LEVEL; 20 commits (14 inside a hold), worst 404,771 of 770,800 cycles; 27 transmits (18 inside a hold) within the bound, worst 0.112 of it; the keyboard dropped 304 key actions in its own buffer and sent 44 overrun codes, all read as events. flow_off (FLOW_EN clear, same reader): OVERFLOW set, 22 events dropped, the reference model agreeing on every read | `make test`, `tests/ps2_host/top` flow_slow_1, flow_slow_2, flow_off |
| formal proofs of the key control properties (requirements) | 6 of 6 proofs pass by k-induction (event FIFO, line sequencer with the flow hold, transmitter, receiver, line front end, APB port), about 15 s in all | `make formal` |
| 90% of lines and branches per module, every cover point hit (requirements) | 100% of lines (159 of 159) and branches (184 of 184) in every module, 3 points excluded with reasons (`flow/ps2_host/coverage_waivers.txt`: the state-case defaults reached only from the random initial state); 82 of 82 cover points hit, over 32 instrumented runs (every unit run but three register file seeds and two repeated transmitter runs, the reset-state bench, five directed top-level runs and a 40-frame mixed run) | `make coverage` |
| 30 one-line RTL faults killed, at most two waived (requirements) | 30 of 30 killed, none waived (21 in control logic; lines drawn with `shuf --random-source=<(yes 20261219)`, the command beside the table); 22 by a bound checker, 8 by a bench's reference model, every killer a unit bench run | `make mutants` |
| 400 MHz on ASAP7, no negative setup or hold slack at the slow and fast corners (requirements) | worst setup slack +1,439.23 ps (WC) and +1,725.77 ps (BC), worst hold slack +36.84 ps (WC) and +4.78 ps (BC), with the port delays' minimum values (input hold now checked: 360 hold buffers inserted); 0 of 3,984 nets unrouted, 0 router DRC violations; 3,225 cells and 467.8 um^2 after synthesis, 4,257 cells and 528.2 um^2 routed (fillers left out, 52% of the core) | `make pnr BLOCK=ps2_host` (outside CI, once, on this RTL and SDC; the gate passed) |
| synthesized netlist passes a top-level test and leaves reset with every control output known, from X in Icarus (requirements) | passed on the netlist of the layout above, at the reference timing with no speed-up: 2,441,251 cycles, 22,007,483 checks, in 61 minutes; outputs checked with `$isunknown` every cycle, a commit, frames, a parity error, a host-to-device byte (ED) with its acknowledge and TX_DONE, a refused second TX_DATA, the device's FA reply as an event | `make gls BLOCK=ps2_host` after `make pnr` (outside CI, once, on this RTL) |

The formal proofs (`doc/ps2_host.rst`, "Formal proofs"): the event FIFO at
FIFO_DEPTH 16; the line sequencer at INHIBIT_US 200 with the flow hold; the
transmitter at TX_START_US 15000, TX_FRAME_US 2000; the receiver; the line
front end at CLK_MHZ 400, GLITCH_MAX 255, SYNC_STAGES 2; the APB port at
the defaults. All are k-induction (smtbmc, bitwuzla, depth 3); each
property also runs as concurrent SVA in the bound checkers under make test.

# uart

A 16550-class UART with automatic baud detection: 5 to 8 data bits, parity
none, odd, even, mark or space, 1 or 2 stop bits; a fractional 16.4 baud
divisor with a 16x tick; majority-of-three sampling with NOISE; PARITY,
FRAMING and BREAK flags per character; RX and TX FIFOs; RX character
timeout; CTS flow control and automatic RTS; send break; loopback; level
DMA requests; a baud detector (SYNC_55 and START_BIT_PAIR, no divider) that
installs the divisor in hardware. Format and divisor writes are refused with
PSLVERR while the port is enabled or busy. Specification and integration
guide: `doc/uart.rst`. Version 1.0 (ID register 0x5541_0100).

| bench | what it checks |
|---|---|
| `tests/uart/unit/baud_gen` | the divisor arithmetic and tick spacing against the model at every standard rate |
| `tests/uart/unit/rx` | sampling phases, majority and NOISE at every phase, each error, false starts, break and recovery, all 40 formats back to back, RX timeout, offsets and jitter, reset mid-character |
| `tests/uart/unit/tx` | all 40 formats back to back with no idle bit, CTS gate, break minimum and end, TX_EMPTY, loopback, reset mid-character |
| `tests/uart/unit/baud_detect` | both modes at every standard rate with +-2.5% offset and jitter, each error cause, AUTO_RESTART, AB_STOP in every state, arming at CLK_MHZ 1 and 400 |
| `tests/uart/unit/fifo` | four depths against a queue model |
| `tests/uart/top` | remote-UART model (any format, rate offset, jitter, noise, breaks, CTS/RTS), reference model and scoreboard on every RX_DATA read and transmitted character: directed tests of every feature and error, reset mid-character both ways, refused writes, random runs, auto-baud runs from 1,200 baud to 3 Mbaud |
| `tests/uart/top/slow_clock` | the same bench at CLK_MHZ 2: auto-baud at 1,200 .. 115,200 baud each followed by 1,000 characters, random traffic at the slow standard rates with NOISE predicted for every character |
| `tests/uart/unit/baud_detect_arming` | the detector's idle arming to the cycle at CLK_MHZ 1: a fall in the arming cycle, the idle counter reloaded while the line is low |
| `tests/uart/top/corners` | the top-level environment on register corners: W1C against a set in the same cycle, CTS through the synchronizer, zero clamps, reset with data on an idle bus, LEVEL and STATUS at a TX pop with a fractional divisor, refusals while TX_BUSY, RX_EN cleared around a stop bit's sample point |

| target | figure | measured by |
|---|---|---|
| every standard rate 1,200 .. 3,000,000 baud within 0.5% | worst 0.25% (0.2506% in the unit bench) | `make test`, `tests/uart/top` rates_*, `tests/uart/unit/baud_gen` |
| 10,000 random characters, +-2.5% offset, 1/16-bit jitter: zero wrong or lost, bad characters flagged | 0 wrong, lost or extra over 10,108 characters (8 runs at 230,400 baud and up) and 2,046 at 1,200 .. 115,200 baud | `make test`, `tests/uart/top` random_1 .. 8, `slow_clock` random_1, 2 |
| auto-baud: divisor within 0.5% (1% to 3 Mbaud) of the true rate, then 1,000 characters with no error | worst divisor error 0.47% (START_BIT_PAIR, 3 Mbaud) at 400 MHz; 1,000 characters with 0 errors after every auto-baud run at 1 M and 3 Mbaud (400 MHz) and at 1,200 .. 115,200 baud (CLK_MHZ 2) | `make test`, `tests/uart/top` ab55_*, abpair_*, `slow_clock` |
| character readable a fixed number of cycles after its stop bit's sample point (specification: 2) | 2 cycles on every measured character | `make test`, `tests/uart/top` latency |
| 400 MHz on ASAP7, both corners | worst setup slack +1,316.03 ps (WC) and +1,668.33 ps (BC), worst hold slack +48.38 ps (WC) and +11.20 ps (BC), with the port delays' minimum values; 0 of 6,332 nets unrouted, 0 router DRC violations; 5,622 cells and 772.9 um^2 after synthesis, 6,718 cells and 835.7 um^2 routed (fillers left out, 49% of the core) | `make pnr BLOCK=uart` (outside CI, once, on this RTL and SDC; the gate passed) |
| formal proofs of the key control properties (requirements) | 5 of 5 proofs pass by k-induction (FIFO, receiver, transmitter, baud detector, register file; smtbmc with bitwuzla, depth 3); each property also a concurrent assertion in the bound checkers, each shown to fail on planted faults | `make formal BLOCK=uart` |
| 90% of lines and branches per module, every cover point hit (requirements) | every module at 95.7% or more: 163 of 164 lines and 184 of 186 branches over the block, 3 points excluded with reasons (`flow/uart/coverage_waivers.txt`, the state-case defaults); 180 of 180 cover points hit, over 21 instrumented runs | `make coverage BLOCK=uart` |
| 30 one-line RTL faults killed, at most two waived (requirements) | 30 of 30 killed, none waived (18 in control logic; lines drawn with `shuf --random-source=<(yes 20261219)`, the command in the table's header); 20 by a bound checker, 10 by a bench's checks; three first-pass survivors got new tests | `make mutants BLOCK=uart` |

# keypad_scan

A matrix keypad scanner (ROWS and COLS 1 to 8): one column pulled low at a
time for a run-time dwell, rows sampled after a run-time settle time; per-key
debounce over a run-time number of scans, updated one column per dwell;
ghost guard for matrices without diodes (a rectangle's keys hold and no
press inside it is reported, with GHOST status and interrupt); idle mode
(all columns low, wake on a row) with no event lost; drop-newest event FIFO
with OVERFLOW; the debounced key bitmap; settings taken at the next scan
start. Specification: `doc/keypad_scan.rst`.

| bench | what it checks |
|---|---|
| `tests/keypad_scan/unit/scan_seq` | dwell and settle on the pins, idle after exactly IDLE_SCANS, wake on every row, three parameter sets |
| `tests/keypad_scan/unit/debounce` | every count boundary for N = 1 .. 8 and 255, every key, the guard holding |
| `tests/keypad_scan/unit/ghost_guard` | every rectangle of a 4 x 4 (901 cases) and an 8 x 8 matrix (19,600) against the model |
| `tests/keypad_scan/unit/event_fifo` | depths 2, 16 and 256 |
| `tests/keypad_scan/unit/apb_regs` | the register file with its FIFO at two parameter sets against the register model every cycle: directed reads against the specification's values, random traffic, reads with PSTRB and PWDATA set |
| `tests/keypad_scan/unit/sync_cell` | the synchronizer cell at 2, 3 and 8 stages and both reset values against a shift-register model |
| `tests/keypad_scan/top` | key-matrix model (wired-AND rows, phantom keys without diodes, chatter, RC settle), a cycle reference model compared every cycle, an action scoreboard: directed tests of every feature and error, reset mid-scan; `random_4x4` (CLK_MHZ 10) and `random_8x8` (CLK_MHZ 16) builds for the random bulk |

| target | figure | measured by |
|---|---|---|
| every action held for debounce + one scan makes exactly one event, readable within debounce + two scans + the stated cycles | met on every action; largest 3,951,521 of 4,000,013 cycles against the specification's tighter bound at the reset settings (target 4,800,013) | `make test`, `tests/keypad_scan/top` |
| 10,000 random key actions with chatter shorter than the debounce: zero wrong, lost or extra | 0 over 10,000 (6,000 at 4 x 4, 4,000 at 8 x 8) | `make test`, `tests/keypad_scan/top/random_4x4`, `random_8x8` |
| ghost guard on: no phantom key | 0 phantoms in 3 random runs without diodes | `make test`, `tests/keypad_scan/top` random_guard_* |
| 400 MHz on ASAP7 at ROWS = COLS = 8, both corners | worst setup slack +1,235.39 ps (WC) and +1,664.98 ps (BC), worst hold slack +39.19 ps (WC) and +4.00 ps (BC), with the port delays' minimum values; 0 of 7,431 nets unrouted, 0 router DRC violations; 6,856 cells and 959.1 um^2 after synthesis, 7,864 cells and 1,028.4 um^2 routed (fillers left out, 49% of the core) | `make pnr BLOCK=keypad_scan` (outside CI, once, on this RTL and SDC; the gate passed) |
| formal proofs of the key control properties (requirements) | 7 of 7 proofs pass by k-induction (scan sequencer at 4 x 4 and 8 x 8, ghost guard, debouncer at 4 x 4 and 8 x 8, event FIFO, register file; smtbmc with bitwuzla); each property also a concurrent assertion in the bound checkers, each shown to fail on planted faults | `make formal BLOCK=keypad_scan` |
| 90% of lines and branches per module, every cover point hit (requirements) | 100% of lines and branches in every module, nothing excluded; 115 of 115 cover points hit, over 17 instrumented runs | `make coverage BLOCK=keypad_scan` |
| 30 one-line RTL faults killed, at most two waived (requirements) | 30 of 30 killed, none waived (18 in control logic; lines drawn with `shuf --random-source=<(yes 20261219)`, the command in the table's header); 22 by a bound checker, 8 by a bench's model or checks; one first-pass survivor got a new test | `make mutants BLOCK=keypad_scan` |

# Known issues

| issue | reason |
|---|---|
| `make test` misses its throughput aims: in the last `.ci/run`, 37.2 minutes wall on 8 cores (shared with a gate-level run for its first ten minutes); ps2_host's share measured alone on a loaded machine was 85 CPU-minutes and 57 minutes wall at -j4 against at most 40 CPU-minutes and 10 minutes wall on 8 cores | the 10,000 random frames at CLK_MHZ 400 and the reference timing are 3.9e9 cycles, and the flow-control runs 0.9e9 more; see the simulation rate below; two rounds of speed work (this and the earlier C++ clock loop) are done, so the miss stands |
| ps2_host: a COMMIT written while a transmit is queued or running misses the requirements' TIMEOUT_US + INHIBIT_US | its job starts only when the transfer ends, so measured from the write it can take the transmit bound plus its own: up to 7,760,802 cycles (19.4 ms, 16 times the 480,000-cycle target) at the defaults by the specification's Bounds; `commit_behind_tx` (a keyboard answering the request to send after 8 ms) takes 3,742,740 cycles (7.8 times the target) and stays in make test as a known-failing run (`tests/ps2_host/known_failing.txt`); software that needs the target writes COMMIT only with STATUS.TX_BUSY = 0 (integration guide) |
| The top-level ps2_host bench simulates 0.44 to 0.62 Mcycles per CPU-second with every checker bound (0.53 over all 70 runs of the last `.ci/run`, eight jobs at a time; random_1 alone 0.65, where the previous release's bench measured alone on the same machine in the same hour gave 0.50, and an earlier measurement alone about 1.07: the machine's speed varies), against the aim of 3 | after two rounds of profiling (callgrind: class event waits moved into the interface, no enum names in checker messages, no 256-entry case table, `##1` sequences rewritten, one model evaluation per cycle) the bench takes 5,843 instructions a cycle, 1.8 to 1.9 times faster than before; the design and the simulator's per-evaluation cost alone are about 3,000 instructions a cycle, above the ~2,000 that 3 Mcycles/s needs; each run prints `FIGURE sim_rate_mcycles_per_s` |
| Five of the ps2_host unit benches take 2 to 5 minutes to build on a loaded machine, against the aim of 2 | their test sequences are one inlined function for the C++ compiler; `-O1` cut the largest file's compile from 61 s to 22 s of CPU; moving the tasks into classes, as the register file bench now does (about a minute), is the remaining fix |
| `.ci/run` takes 55 min 36 s on 8 cores, against 30; its CPU time, and so its time on 2 cores, was not measured in the last run (the run before, with coverage, formal and mutants on ps2_host alone, took 196 CPU-minutes, an estimated 98 minutes on 2 cores, against 90) | make test is most of it (above); coverage (7 minutes) and mutants (11 minutes) now measure all three blocks |
| The uart's share of make test is about 8.4 CPU-minutes, above the aim of a few | seven builds of 25 to 45 s and the 1,200-baud runs; the default-clock slow-rate runs overlap the scaled-clock build's and are kept |
| Hold slack at the fast corner is thin: +4.78 ps (ps2_host), +11.20 ps (uart), +4.00 ps (keypad_scan) | met; ps2_host's and keypad_scan's worst are synchronizer flop-to-flop paths, uart's a register enable |
| ps2_host: after a transmit error the receiver re-arms on a high clock | a device that goes on clocking after an aborted transfer can produce a framing error event (the specification's transmitter outcomes) |
| ps2_host with flow control: a reader far slower than the typist overflows the keyboard's own 16-byte buffer | the keyboard drops keys and sends its overrun code (00), which arrives as an event; the block itself loses nothing (the flow runs count the device's drops in `FIGURE flow_device_buffer`) |
| ps2_host: the largest safe FLOW_LEVEL (FIFO_DEPTH) rests on the protocol's device timing | about 5 times margin; a device clocking far faster than the protocol allows could overflow the FIFO |
| ps2_host: at the protocol's slowest clock (10 kHz) a frame takes exactly the default TIMEOUT_US | the integration guide advises TIMEOUT_US 1500 where slow devices must work |
| sigrok-cli's ps2 decoder (libsigrokdecode 0.5.3) says it decodes device-to-host frames only | it samples data at each falling clock edge, which also reads host-to-device frames; the keyboard bring-up run checks the decoded host and device bytes against those written and sent; the check script adds a short clock pulse after each final rising edge in a copy of the trace so the decoder closes each byte |
| The outputs-known (`$isunknown`) assertions cannot fire under Verilator, in all three blocks | Verilator simulates two states; outputs known from X is checked by ps2_host's gate-level run in Icarus; uart and keypad_scan have no gate-level bench yet |
| The ps2_host gate-level bench does not run on the RTL in Icarus 13 | Icarus rejects named-member assignment patterns (`'{field: value}`) in the package and units |
| uart: the baud detector waits for the idle time and for the first fall with no limit | AB_BUSY stays set on a stuck or busy line until software writes AB_STOP; the specification says so; the detector's edge limit applies while measuring |
| uart: start validation uses the samples at phases 6, 7 and 8 | a low between 7/16 and 1/2 of a bit can still validate as a start; the specification says "about half" |
| uart: only the first stop bit is checked for FRAMING | as a 16550; the specification says so |
| uart: an RX timeout count N written from 0 to a nonzero value while characters wait in the RX FIFO takes effect only at the next restart | the last restart loaded 0, so the timeout comes after 256 character times instead of N; the RTL follows the specification's restart rule, which disagrees with its headline sentence; found while writing the receiver proof, left for a specification decision |
| uart at low CLK_MHZ and high rates: START_BIT_PAIR resumes the receiver five cycles after the deciding fall | at about 17 cycles a bit a character sent right behind the sync character can be lost (seen at 115,200 baud with CLK_MHZ 2, as the specification predicts); not an issue at 400 MHz |
| keypad_scan: the ghost guard acts on three pressed corners sampled at different times | a ghost can slip through if the real keys chatter in step with the scan for DEBOUNCE scans; the specification says so |

Weaknesses of the tests, found by the checkers' planted faults, by review or
by reasoning:

| weakness | reason |
|---|---|
| ps2_host: the flow hold's cover points are hit by the register file unit bench only; no top-level run is instrumented for coverage (the flow_slow test needs its full frame count) | the top-level flow runs check the flow hold end to end in make test |
| ps2_host: a cover module bound to a renamed unit would bind to nothing without a word from Verilator | its points would then show as not hit, which fails the coverage target |
| `make pnr`'s check reads slack, unrouted nets and the router's DRC count only | antenna violations, a port left without a delay and a net with wire that is broken open are not checked by it |
| A row of `tests/<block>/known_failing.txt` that names a run no longer in a `runs.txt` is not flagged | it matches nothing and is ignored |
| ps2_host: every mutant was killed by a unit bench; the top-level bench's own power to kill was not measured | the killers were chosen for their build and run cost |
| ps2_host: the top-level forced-hold sweep does not place a hold in the few cycles around the stop edge itself | the device model cannot tell a hold that close to its stop pulse from one after its retest; the exact cycle is checked in the receiver and register file unit tests |
| ps2_host: the top-level re-arm test uses a 60 us gap from stop rise to the next start edge, not the protocol's 55 us | the receiver unit bench sends frames 55 to 60 us behind each error and sweeps the start edge cycle by cycle across the re-arm point |
| ps2_host: a host byte with bad parity or a zero stop bit cannot reach the device's responder | the transmitter always sends odd parity and a released stop bit; the responder's FE answer is never exercised |
| ps2_host: the flow-control runs change only the filter length, the timeout and FLOW_LEVEL, never toggle FLOW_EN mid-run, and time commits by polling COMMIT_DONE every 32 cycles | the register file unit bench covers FLOW_EN changes during a hold to the cycle |
| ps2_host: the register file bench drives the receiver and transmitter interfaces from stand-ins, and cannot run APB_ADDR_WIDTH above 12 | the real units are exercised together at the top level |
| ps2_host: the gate-level bench covers one good transfer, no transmit error | the error paths are covered at RTL |
| ps2_host: the formal proofs' environment assumptions (one request a cycle, fall strobes only at a low clock's first cycle) are each proved in the neighbouring proof, but the composition is argued, not checked; the commit and transmit cycle bounds, the parser and the top-level wiring are not proved | simulation measures the bounds |
| Formal proofs of uart and keypad_scan run their units at fixed parameters (uart FIFO depth 16, keypad_scan 4 x 4 and 8 x 8 where it matters) and assume their neighbours' behaviour; planted faults deeper than the induction depth show as an undecided proof (which fails the target), and their counterexamples came from bounded checks outside the repository | the specifications' Formal proofs sections list the parameters and assumptions |
| uart: the random runs at 400 MHz check NOISE only where the slow-clock build's replay predicts it; the TX check decodes with the remote model, with no independent TX monitor | the slow-clock build checks NOISE on every character |
| uart: three planted faults are caught by the proofs only: the RX timeout expiring in a restart cycle, the timeout re-arming itself after it expired, and AB_STOP acting together with AUTOBAUD | no bench's stimulus reaches them; the receiver and register file proofs and their bound assertions would catch them in any run that did |
| uart: a_overrun_when_full and a_level_bound were not shown to fire alone (another property fired first on their faults) | the faults were caught |
| uart: no checker or proof for the baud generator | its unit bench compares it with the divisor arithmetic at every standard rate |
| keypad_scan: model and RTL agreed from the first run; where the specification is silent both may have made the same choice | the cycle model was written from the specification only |
| keypad_scan: in the ghost runs the action scoreboard checks only for phantoms; exactness there rests on the per-cycle model comparison | the model comparison covers every output every cycle |
| keypad_scan: APB_ADDR_WIDTH only at 12; no bench writes IRQ_LEVEL = FIFO_DEPTH + 1 | a clamp fault there (a planted fault in the proof's set) is caught by the register file proof and its bound assertion, but by no bench's stimulus |
| keypad_scan: the debouncer has no drawn mutant | the draw put none of its lines among the 30; its proofs at 4 x 4 and 8 x 8 and its unit bench cover it |
