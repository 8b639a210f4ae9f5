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
| `tests/cases/` | test inputs written for this project |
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

`.ci/run` installs sigrok-cli and runs the command above.

## What works

(Filled in as units land.)

## Known issues

| issue | reason |
|---|---|
| Host-to-device transmit not built | specified in the specification's "Host-to-device transmit" section; the top level ties the transmitter's line request and status to their idle values, and a TX_DATA write has no effect |
