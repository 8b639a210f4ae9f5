# ps2_host

A PS/2 keyboard (and mouse) host port for a microcontroller: a synthesizable
SystemVerilog APB4 peripheral on one 400 MHz clock, for ASAP7. It receives
device-to-host frames, decodes the scan code set 2 prefixes (E0 extended, F0
break), and queues one event per key action for software. Settings are
changed safely while keys are pressed: software writes shadow registers and
a COMMIT waits for a frame boundary, holds the clock line low, swaps the
settings and releases the line.

The specification is `doc/ps2_host.rst` (ports, parameters, register map,
cycle-exact unit behaviour, targets, test plan).

## Ports and parameters in brief

| port | dir | meaning |
|---|---|---|
| pclk, presetn | in | clock; active-low reset (asynchronous assert) |
| psel, penable, pwrite, paddr, pwdata, pstrb, pprot | in | APB4 completer |
| prdata, pready, pslverr | out | APB4, from flops, zero wait states |
| ps2_clk_i, ps2_data_i | in | PS/2 pin levels, asynchronous |
| ps2_clk_oe_o, ps2_data_oe_o | out | 1 pulls the open-drain line low |
| irq_o | out | level interrupt |

| parameter | default | range |
|---|---|---|
| CLK_MHZ | 400 | 2 .. 1000 |
| FIFO_DEPTH | 16 | power of two, 2 .. 256 |
| GLITCH_MAX | 255 | 0 .. 255 |
| TIMEOUT_US | 1000 | 2 .. 65535 |
| INHIBIT_US | 200 | 100 .. 65535 |
| SYNC_STAGES | 2 | 2 .. 8 |
| APB_ADDR_WIDTH | 12 | 6 .. 32 |
| TX_START_US, TX_FRAME_US | 15000, 2000 | 1000 .. 65535 |

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `rtl/ps2_host.f` is the file list (package first) |
| `sva/` | bound checker modules (assertions) |
| `tests/unit/<unit>/` | unit testbenches: `files.f`, `runs.txt`, sources |
| `tests/top/` | top-level class-based testbench |
| `tests/gls/` | gate-level test of the synthesized netlist (Icarus) |
| `doc/ps2_host.rst` | specification |
| `flow/` | OpenROAD config.mk, SDC, the Yosys elaboration script, lint waivers |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang, and
sigrok-cli (Debian package) for the line-trace cross-check; the OpenROAD
flow for `make pnr` only.

    make lint test elab

- `make lint`: Verilator `-Wall --lint-only` and slang over `rtl/ps2_host.f`
  (waivers with reasons in `flow/lint_waivers.vlt`), Verible format check
  over all SystemVerilog sources.
- `make test`: builds every test directory with assertions on and random
  initial state, runs every line of every `runs.txt` (fixed seeds), and
  prints `N passed, N failed`.
- `make elab`: Yosys reads the whole design and fails on a latch, a
  combinational loop, an undriven or a multiply driven net.
- `make pnr`: the stock OpenROAD flow on ASAP7 (outside CI).

`.ci/run` installs sigrok-cli and runs the command above with `-j$(nproc)`.

Outside CI: `make pnr` (the stock OpenROAD flow on ASAP7, about 15-20
minutes) and then `make gls` (the synthesized netlist in Icarus with the
platform's cell models; `GLS_NETLIST=` picks another netlist and
`GLS_PLUSARGS=+frame_speedup=10` shortens the device frames).

## What works

Receive path, parser, FIFO, register file and commit controller, wired in
`rtl/ps2_host.sv`:

- line front end: synchronizer cells, microsecond tick, run-time glitch
  filter on both lines, edge strobes, registered open-drain enables;
- frame receiver: 11-bit frames, odd/even/ignore parity, STOP, START and
  TIMEOUT errors, silent drop of a frame cut by the block's own clock hold,
  quiet-line arming, commit boundary;
- set 2 prefix parser: independent E0/F0 flags, typematic suppression,
  raw mode, error events;
- event FIFO with a head register, drop-newest overflow, flush;
- APB4 register file (zero wait states, PSLVERR, pstrb), shadow and active
  configuration, interrupts, and the commit controller (boundary wait
  bounded by the timeout, tick-aligned INHIBIT_US hold, one-cycle swap).

Verification (`make test`; every run on fixed seeds, assertions on, random
initial state):

| test directory | what it checks |
|---|---|
| `tests/unit/line_frontend` | tick period, glitch filter to the cycle against a model at five parameter sets, OE flops |
| `tests/unit/frame_rx` | every outcome in each parity sense, timeout corners, holds at every edge, arming, reset mid-frame |
| `tests/unit/set2_parser` | the reference article's sequences, prefix orders, suppression, responses, Pause, errors, raw mode, random streams |
| `tests/unit/event_fifo` | four depths against a queue model: overflow, push and pop at full and empty, flush |
| `tests/unit/apb_regs` | every register against a model, unmapped offsets, W1C, clamps, commits (idle, late boundary, forced, joined), the commit bound |
| `tests/unit/ref_model` | the top-level reference model against hand-typed expected events |
| `tests/top` | class-based testbench of the whole block: directed, reconfiguration and random tests, sigrok-cli cross-check |

Bound checker modules in `sva/` are attached to every unit in the unit and
top-level tests.

Figures (from `make test`, top-level runs):

| target (requirements) | figure | measured by |
|---|---|---|
| event readable <= L + 4 cycles after the synchronizer shows the stop edge | met on all 6,471 frames measured; worst proven latency equals the limit (the design takes max(L,1) + 3) | `make test`, `tests/top` (every run prints `FIGURE latency_max_cycles`) |
| COMMIT finishes within TIMEOUT_US + INHIBIT_US | 239 commits, worst 0.998 of the limit (forced path at a 400 us timeout: 239,491 of 240,000 cycles); every hold exactly INHIBIT_US x CLK_MHZ cycles | `make test`, `tests/top` (`FIGURE commit_max_cycles`) and `tests/unit/apb_regs` |
| 10,000 random frames with glitches shorter than the filter: wrong or lost events, goal 0 | 0 wrong, lost or extra over 10,055 random frames (40 runs of 250) and 237 directed frames | `make test`, `tests/top` random_1 .. random_40 (`FIGURE wrong_or_lost_events`) |
| 400 MHz on ASAP7, no negative setup or hold slack at the slow and fast corners | worst setup slack +1,591 ps (WC), worst hold slack +5.95 ps (BC), 0 DRC violations after routing, 2,556 cells, 397 um^2 (run before the removal of one unreachable case default) | `make pnr` (outside CI) |
| synthesized netlist passes a top-level test from X in Icarus | passed: outputs known in and out of reset, commit with an exact 80,000-cycle hold, three frames, a parity error; on the current netlist with `GLS_PLUSARGS=+frame_speedup=10` (257,261 cycles), and at the reference timing on the netlist of an earlier revision (25-33 minutes) | `make gls` after `make pnr` (outside CI) |

## Known issues

| issue | reason |
|---|---|
| Host-to-device transmit not built | specified in the specification's "Host-to-device transmit" section; the top level ties the transmitter's line request and status to their idle values, and a TX_DATA write has no effect |
| `make test` takes about 16 minutes on this 8-core machine (the whole of `.ci/run` in a fresh clone: 73 passed, 0 failed) and an estimated 45-50 minutes on 2 cores, against the aim of about ten minutes | the 10,000 random frames at CLK_MHZ 400 are 3.97e9 cycles; with a C++ clock, lighter bench work and link-time optimization the bench runs 0.8-1 Mcycles/s with the checkers (about 4,000 instructions a cycle, half of them the assertions), 5,000 CPU-seconds for the top level |
| The outputs-known assertions cannot fire under Verilator | Verilator simulates two states, so `$isunknown` never sees X; outputs known out of reset is checked by the gate-level run in Icarus instead |
| sigrok-cli's ps2 decoder (libsigrokdecode 0.5) reports a byte only at the falling edge after its stop bit | the cross-check script adds a 100 ns clock pulse 60 us after each final rising edge in a copy of the trace so the decoder closes each byte; bytes are still decoded from the real line levels |
| The gate-level bench does not run on the RTL in Icarus 13 | Icarus rejects named-member assignment patterns (`'{field: value}`) in the package and two units; the bench itself passed on an edited copy of the RTL |
| `make gls` at the reference timing takes 25-33 minutes | Icarus evaluates the flop models' timing-check gates on every edge (about 2,800 net changes a cycle) |
| Hold slack at the fast corner is +5.95 ps | met, with little margin; the flow's hold repair ran on the default corner |

Weaknesses of the tests, found by the engineers or by a coverage probe (line
coverage of `rtl/*.sv` 438/439, branches 150/151 over all runs; the one
miss was an unreachable default, since removed):

| weakness | reason |
|---|---|
| The random top-level runs inject no timeouts, FLUSH commands or resets | those are exercised by directed top-level runs and by the unit tests only |
| No top-level run writes TX_DATA, pushes into a full FIFO in the same cycle as a pop, or sends FC, FD, FE or FF | covered in the unit tests of the register file, FIFO and parser |
| A reset during a commit hold is tested in the register file's unit test, not at the top level | |
| Recovery from an illegal state encoding is not tested | the state machines' default branches are reachable only from a corrupted state |
| The register file test cannot run APB_ADDR_WIDTH above 12 | its bench drives 12-bit addresses |
| A forced commit within 20 us after a stop edge duplicates that byte | the protocol's (see the specification's commit sequence); the random runs use the boundary path only |
