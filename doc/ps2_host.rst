=====================================
ps2_host: PS/2 host port, APB4
=====================================

:Version: 1.0 (ID register 0x5032_0100)
:Clock: one clock, ``pclk``, 400 MHz at ``CLK_MHZ`` = 400
:Technology: ASAP7

``ps2_host`` receives device-to-host frames from a PS/2 keyboard, decodes
the scan code set 2 prefixes, and queues one event per key action for
software behind an APB4 completer. Its configuration changes safely while
keys are pressed: software writes shadow registers, and a COMMIT waits for a
frame boundary, holds the clock line low, swaps the settings and releases
the line. Host-to-device transmit, so that the port can also serve a mouse,
is specified in `Host-to-device transmit`_; its RTL is not built yet (see
`Known issues`_).

References, cited by title and section:

* "Learning FPGA with Xiao Meige: PS2 Keyboard Driver" (the reference
  article): section 2 (frame, scan code set 2), section 5 (the two-flag
  decoder), section 6 (the device send procedure and its test sequences).
* A. Chapweske, "The PS/2 Mouse/Keyboard Protocol": electrical interface,
  communication, host-to-device communication.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                 +-------------------------------------------------------------------+
   ps2_clk_i  -->| line front end   line_status  frame        rx_byte   set 2        |
   ps2_data_i -->| sync cells,     ------------> receiver   ----------> prefix       |
                 | us tick,         (levels,     11-bit frame,          parser       |
                 | glitch filters,   edges,      parity, stop,            |          |
                 | edge strobes,     us tick)    timeout, drop            | event    |
  ps2_clk_oe_o <-| OE flops                        | busy, boundary       v          |
  ps2_data_oe_o<-|   ^ line_req                    v                   event FIFO    |
                 |   |               +------------------------------+  (RAM wrapper,|
                 |   +---------------| APB register file            |<- head flop)  |
                 |   (clock hold)    |  shadow / active config      |   head, level |
   APB4 <------->|                   |  commit controller, STATUS,  |-> pop, flush  |
   irq_o <-------|                   |  IRQ, DATA                   |               |
                 |                   +------------------------------+               |
                 |   frame transmitter (specified, not built): line_req and tx ports |
                 +-------------------------------------------------------------------+

Every interface between units is a packed struct from ``ps2_host_pkg``; a
stream carries a one-cycle ``valid`` strobe. The receive path has no
backpressure: a byte arrives at most once every ~60 us and every unit takes
one item per cycle. Only the FIFO can refuse an item (full: the newest event
is dropped and the sticky OVERFLOW bit is set).

Ports
=====

============================== ===== ==================================================================
port                           dir   meaning
============================== ===== ==================================================================
``pclk``                       in    the only clock
``presetn``                    in    active-low reset, asserted asynchronously, deasserted
                                     synchronously to ``pclk`` by the SoC
``psel``                       in    APB4 select
``penable``                    in    APB4 enable (access phase)
``pwrite``                     in    APB4 write
``paddr[APB_ADDR_WIDTH-1:0]``  in    APB4 byte address; bits [1:0] are ignored
``pwdata[31:0]``               in    APB4 write data
``pstrb[3:0]``                 in    APB4 write byte strobes; honoured on every writable field
``pprot[2:0]``                 in    APB4 protection; accepted and ignored
``prdata[31:0]``               out   read data, from a flop
``pready``                     out   from a flop; high in every access phase (zero wait states)
``pslverr``                    out   from a flop; high in the access phase of an unmapped offset
``ps2_clk_i``                  in    PS/2 clock pin level, asynchronous
``ps2_data_i``                 in    PS/2 data pin level, asynchronous
``ps2_clk_oe_o``               out   1 pulls the clock line low, 0 releases it; from a flop, 0 in reset
``ps2_data_oe_o``              out   1 pulls the data line low, 0 releases it; from a flop, 0 in reset
``irq_o``                      out   level interrupt, active high, from a flop
============================== ===== ==================================================================

The lines are open drain with an external pull-up: the core never drives a
1. A pad ring ties each ``*_oe_o`` to the pad's output enable with the
output value fixed at 0.

Parameters
==========

Out-of-range values stop elaboration with a message (``$fatal`` in an
elaboration-time check).

==================== ======= ================== =============================================
parameter            default legal range        meaning
==================== ======= ================== =============================================
``CLK_MHZ``          400     2 .. 1000          ``pclk`` in MHz; the microsecond tick period
``FIFO_DEPTH``       16      2 .. 256, power    event FIFO capacity in events
                             of two
``GLITCH_MAX``       255     0 .. 255           largest glitch filter length in cycles;
                                                reset value of the glitch length
``TIMEOUT_US``       1000    2 .. 65535         reset value of the run-time timeout
``INHIBIT_US``       200     100 .. 65535       clock hold of a commit (the protocol's
                                                minimum inhibit is 100 us)
``SYNC_STAGES``      2       2 .. 8             flops per synchronizer
``APB_ADDR_WIDTH``   12      6 .. 32            APB address width
``TX_START_US``      15000   1000 .. 65535      transmit: longest wait for the device's
                                                first clock after request-to-send
``TX_FRAME_US``      2000    1000 .. 65535      transmit: longest time from the first device
                                                clock to the acknowledge
==================== ======= ================== =============================================

Fixed constant: ``LINE_QUIET_US`` = 70 (``ps2_host_pkg``), the clock-high
time that counts as a quiet line and as a frame boundary. It lies above the
protocol's longest in-frame high phase (50 us) and below the 110 us the
reference device leaves between bytes (reference article, section 6, steps
9, 1, 2 and 5: 20 + 50 + 20 + 20 us).

Figures at the defaults: one microsecond is 400 cycles (9-bit prescaler);
the reference bit period of 20 + 40 + 20 us gives 800 us from the start edge
to the stop edge and an 880 us frame, inside the 1000 us timeout; the
longest filter, 255 cycles, is 0.64 us, far below the 40 us low phase.

Register map
============

32-bit registers, word aligned. Offsets are from the block's base; ``paddr``
bits above the offset range are decoded, so any other offset answers
PSLVERR. Reserved bits read 0 and ignore writes.

====== ============ ====== ======================================================
offset name         access summary
====== ============ ====== ======================================================
0x000  ID           RO     0x5032_0100: ASCII "P2", version 1.0
0x004  PARAM0       RO     [15:0] CLK_MHZ, [31:16] FIFO_DEPTH
0x008  PARAM1       RO     [7:0] GLITCH_MAX, [11:8] SYNC_STAGES, [31:16] INHIBIT_US
0x010  CONFIG       RW     shadow configuration (below)
0x014  ACTIVE       RO     active configuration, same layout as CONFIG
0x018  CMD          WO     [0] COMMIT, [1] FLUSH; write 1 to act; reads 0
0x01C  STATUS       RO     FIFO, receiver, commit and line state (below)
0x020  IRQ_STATUS   mixed  interrupt sources (below)
0x024  IRQ_ENABLE   RW     [5:0] enable per IRQ_STATUS bit; written directly
0x028  IRQ_LEVEL    RW     [8:0] FIFO level threshold of the FIFO_LEVEL source
0x02C  DATA         RO     [31] VALID, [12:0] event word; a read pops
0x030  TX_DATA      WO     [7:0] byte to send to the device; reads 0
====== ============ ====== ======================================================

Offsets 0x00C and everything above 0x030 are unmapped: the access gets
PSLVERR, a write changes nothing and a read returns 0. A write to a
read-only register is accepted (no PSLVERR) and changes nothing.

CONFIG and ACTIVE
-----------------

===== ============ ============= ===============================================
bits  field        reset         meaning
===== ============ ============= ===============================================
0     ENABLE       0             receive path enabled
2:1   PARITY       0             0 odd, 1 even, 2 ignore; a write of 3 stores 0
3     SUPPRESS     0             typematic-repeat suppression
4     RAW          0             raw mode: no prefix decoding, no suppression
7:5   --           0             reserved
15:8  GLITCH_LEN   GLITCH_MAX    filter length in cycles; a write above
                                 GLITCH_MAX stores GLITCH_MAX
31:16 TIMEOUT_US   TIMEOUT_US    frame timeout in microseconds; a write of 0 or
                                 1 stores 2
===== ============ ============= ===============================================

CONFIG is the shadow: software writes it at any time and nothing on the line
or in the decode changes. ACTIVE is what the units use; it changes only in
the SWAP cycle of a commit, when every field is copied at once. The clamps
apply to the value a write leaves in the register, after ``pstrb`` merging,
so a read shows what a commit will install. After reset both copies hold
the reset values, so the port is disabled until software writes ENABLE and
commits.

CMD
---

A write with ``pstrb[0]`` set acts on bit 0 (COMMIT) and bit 1 (FLUSH) in
its access phase; both may be set in one write. FLUSH empties the FIFO at
once, including an event pushed in the same cycle. COMMIT starts the commit
sequence (`Commit sequence`_).

STATUS
------

====== ============= ==========================================================
bits   field         meaning
====== ============= ==========================================================
0      EMPTY         FIFO empty
1      FULL          FIFO full
2      RX_BUSY       receiver inside a frame
3      COMMIT_BUSY   commit controller not idle
4      TX_BUSY       transmitter busy (0 until the transmitter is built)
5      INHIBIT       the block holds the clock line low for a commit
6      CLK_LEVEL     filtered clock line level
7      DATA_LEVEL    filtered data line level
15:8   --            reserved
24:16  LEVEL         FIFO level, 0 .. FIFO_DEPTH
====== ============= ==========================================================

IRQ_STATUS, IRQ_ENABLE, IRQ_LEVEL
---------------------------------

=== =============== ====== ======================================================
bit source          access set by
=== =============== ====== ======================================================
0   OVERFLOW        W1C    a push dropped because the FIFO was full
1   ERROR           W1C    the parser emitted an error event (queued or dropped)
2   COMMIT_DONE     W1C    a commit reached RELEASE
3   TX_DONE         W1C    a transmission was acknowledged (transmitter)
4   TX_ERROR        W1C    a transmission failed (transmitter)
5   FIFO_LEVEL      RO     level source: FIFO level >= IRQ_LEVEL threshold
=== =============== ====== ======================================================

Sticky bits set in the cycle after their event and stay set until software
writes 1 to them (with ``pstrb[0]``). A set and a clear in the same cycle
leave the bit set. ``irq_o`` is a flop: the OR of IRQ_STATUS AND IRQ_ENABLE,
one cycle later. IRQ_ENABLE is not shadowed: it never touches the line, and
an interrupt handler must be able to change it at once. IRQ_LEVEL holds the
threshold, reset 1 (interrupt while the FIFO is not empty); a write of 0
stores 1 and a write above FIFO_DEPTH stores FIFO_DEPTH.

DATA
----

====== ======== ==============================================
bits   field    meaning
====== ======== ==============================================
31     VALID    1: bits 12:0 hold the oldest event, now popped
30:13  --       0
12     ERROR    error event
11:10  CAUSE    error cause (below); 0 on a good event
9      BREAK    break (key released)
8      EXTENDED E0 prefix seen
7:0    CODE     scan code, or the received byte of an error event
====== ======== ==============================================

A read returns the FIFO head sampled in its setup phase and pops it in its
access phase. A read of an empty FIFO returns 0 (VALID 0), pops nothing and
is not an error.

Error causes:

===== ======== =========================================== ==============
CAUSE name     condition                                   CODE
===== ======== =========================================== ==============
0     PARITY   parity bit wrong for the active sense       received byte
1     STOP     stop bit read as 0                          received byte
2     TIMEOUT  frame not finished within the timeout       0
3     START    start bit read as 1 (framing)               0
===== ======== =========================================== ==============

Event word
==========

``ps2_event_t`` = {error, cause[1:0], break, extended, code[7:0]}, 13 bits,
the same layout in the FIFO and in DATA[12:0].

APB interface
=============

APB4 completer, zero wait states::

   cycle      |  S   |  A   |  S   |  A   |
   psel       ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   penable    ______‾‾‾‾‾‾‾______‾‾‾‾‾‾‾
   prdata     ......< rd0 >......< rd1 >     registered at the end of S
   pready     ______‾‾‾‾‾‾‾______‾‾‾‾‾‾‾     registered at the end of S
   side effect       ^ here         ^ here   (access phase, once)

* Setup phase (``psel`` and not ``penable``): the offset is decoded; read
  data, ``pready`` = 1 and ``pslverr`` are registered at its end.
* Access phase (``psel`` and ``penable``): the registered values are on the
  outputs; writes, W1C, commands and the DATA pop take effect at its end,
  once. Outside access phases ``pready`` and ``pslverr`` are 0 and
  ``prdata`` is 0.
* No path from an APB input to an output is combinational.

Line front end
==============

Synchronizers
-------------

One ``ps2_host_sync_cell`` per input: ``SYNC_STAGES`` flops, reset to 1 (the
idle line level) so that reset never makes a false falling edge. It is the
only place an asynchronous input is sampled. The two lines are synchronized
independently; the protocol keeps data stable at least 5 us around a clock
edge, far beyond one cycle of skew between the two synchronizers.

Microsecond tick
----------------

A free-running down-counter of ``$clog2(CLK_MHZ)`` bits (9 at 400) makes
``us_tick``: high for one cycle in every ``CLK_MHZ`` cycles, exactly. Every
timer in the block counts these ticks. The first tick comes within
``CLK_MHZ`` cycles of reset release.

Glitch filter
-------------

One filter per line, both of length L = ACTIVE.GLITCH_LEN (0 .. GLITCH_MAX),
so the two lines keep their relative timing. Let *s* be the synchronizer
output and *f* the filtered level (reset 1)::

   each cycle:  if s == f             : count <= L
                else if count <= 1    : f <= s ; count <= L
                else                  : count <= count - 1

Exact behaviour: let cycle *t* be the first cycle of a run in which *s*
differs from *f*. If the run lasts at least max(L, 1) cycles, *f* takes the
new value in cycle t + max(L, 1); otherwise *f* does not change. A pulse
shorter than L never reaches the receiver; L = 0 and L = 1 both pass every
pulse with one cycle of delay. The count is 8 bits wide and compared with
1, not with L, so the path is one decrement and a mux.

Edge strobes
------------

``clk_fall`` and ``clk_rise`` are high in the first cycle in which the
filtered clock shows its new level (cycle t + max(L, 1) above), one cycle
each. ``line_status_t`` carries ``us_tick``, the filtered levels and the two
strobes to the receiver, the register file and (later) the transmitter.

Output enables
--------------

``ps2_clk_oe_o`` is a flop of the OR of the two requests' ``clk_low``
(commit clock hold, transmitter clock low); ``ps2_data_oe_o`` a flop of the
OR of their ``data_low`` (the commit controller never pulls data, so in
practice the transmitter's). Both reset to 0.
Until the transmitter is built, its request is the idle constant
``LINE_REQ_IDLE``.

Front end ports (``ps2_host_line_frontend``)
--------------------------------------------

================================== ===== ===============================================
port                               dir   meaning
================================== ===== ===============================================
``pclk``, ``presetn``              in    clock, asynchronous active-low reset
``ps2_clk_i``, ``ps2_data_i``      in    pins
``regs_frontend_glitch_len[7:0]``  in    ACTIVE.GLITCH_LEN
``regs_frontend_req``              in    ``line_req_t`` from the commit controller
``tx_frontend_req``                in    ``line_req_t`` from the transmitter
``frontend_line_status``           out   ``line_status_t``: us_tick, clk_level,
                                         data_level, clk_fall, clk_rise (all from flops)
``ps2_clk_oe_o``                   out   clock output enable
``ps2_data_oe_o``                  out   data output enable
================================== ===== ===============================================

Parameters: ``CLK_MHZ``, ``GLITCH_MAX``, ``SYNC_STAGES``.

Frame receiver
==============

Frame
-----

The device drives the clock; data is stable at the falling edge. The
receiver samples filtered data in each ``clk_fall`` cycle::

   clock ‾‾‾‾\__/‾‾\__/‾‾\__/‾‾ ... ‾‾\__/‾‾\__/‾‾\__/‾‾‾‾‾‾‾‾‾
   data  ‾‾\_____X d0  X d1  X  ...  X d7  X par X‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   edge      1     2     3          9     10    11 (stop edge)
             start                               stop = 1

Eleven falling edges: start (0), d0 .. d7 LSB first, parity, stop (1).
Parity: odd means the 8 data bits and the parity bit hold an odd number of
ones; even, an even number; ignore never fails.

States
------

================= =============================================================
state             meaning
================= =============================================================
``RX_OFF``        ACTIVE.ENABLE = 0; nothing is emitted
``RX_WAIT_QUIET`` disarmed; arms when the clock has been high LINE_QUIET_US
``RX_WAIT_HIGH``  after the block's own clock hold; arms when the clock is high
``RX_IDLE``       armed; the next falling edge is a start bit
``RX_FRAME``      inside a frame, counting edges 2 .. 11
``RX_HELD``       the block holds the clock (commit inhibit or transmit)
================= =============================================================

Transitions, in priority order, every cycle:

1. Hold input high (commit inhibit and swap, or transmitter busy): to
   ``RX_HELD``; a partial frame is dropped silently, no byte and no error.
   The device sees the low clock and resends the whole byte (reference
   article, section 6, steps 6 and 9).
2. ACTIVE.ENABLE = 0: to ``RX_OFF``; a partial frame is dropped, nothing
   emitted.
3. ``RX_OFF``: to ``RX_WAIT_QUIET`` (only after reset; ENABLE changes only in
   a commit's swap, while the hold is high).
4. ``RX_HELD``, hold low: to ``RX_WAIT_HIGH``. The device has aborted, so a
   high clock is enough.
5. ``RX_WAIT_HIGH``: filtered clock high: to ``RX_IDLE``.
6. ``RX_WAIT_QUIET``: quiet: to ``RX_IDLE``.
7. ``RX_IDLE``, ``clk_fall``: data 0: to ``RX_FRAME`` and the timeout starts;
   data 1: emit START, to ``RX_WAIT_QUIET``.
8. ``RX_FRAME``, ``clk_fall`` on edge 11: stop 0: emit STOP, to
   ``RX_WAIT_QUIET``; else parity bad: emit PARITY, to ``RX_IDLE``; else emit
   the good byte, to ``RX_IDLE``.
9. ``RX_FRAME``, timeout expired (and this cycle is not the ``clk_fall`` of
   edge 11, which completes the frame): emit TIMEOUT with byte 0, to
   ``RX_WAIT_QUIET``. A fall on edges 2 .. 10 in the expiring cycle loses to
   the timeout, so a stall is never stretched past the bound below.

A stop-bit error and a timeout re-arm on a quiet line, so the receiver never
takes a mid-frame edge for a start bit and recovers after one corrupted
frame. A parity error keeps the frame alignment, so it re-arms at once.

Timers
------

* Timeout: a 16-bit down-counter loaded with ACTIVE.TIMEOUT_US at the start
  edge and decremented on each ``us_tick`` in ``RX_FRAME``; a tick that
  finds it at 0 expires the frame. A frame whose stop edge comes within
  TIMEOUT_US microseconds of its start edge is never timed out; a stalled
  frame is discarded no later than TIMEOUT_US + 1 microseconds after its
  start edge.
* Quiet: a 7-bit down-counter loaded with LINE_QUIET_US while the filtered
  clock is low and decremented on each ``us_tick`` while it is high; quiet
  means the count is 0, which is between 69 and 70 us after the rising
  edge.

Outputs
-------

* ``rx_parser_byte`` (``rx_byte_t`` = {valid, error, cause, data}),
  registered: ``valid`` is high for one cycle, in the cycle after the
  ``clk_fall`` of edge 11 (or of edge 1 for START, or after the expiring
  tick for TIMEOUT). At most one strobe per frame; none in ``RX_OFF`` or
  ``RX_HELD``.
* ``rx_regs_busy``: state is ``RX_FRAME``.
* ``rx_regs_boundary``: quiet and state is not ``RX_FRAME``. The reference
  device retests the clock 20 us after the stop bit's rising edge and
  resends if it is low (step 9); a hold that began before that would
  duplicate a byte. The boundary comes 69 to 70 us after that edge, and at
  least 40 us before the next start edge.

Receiver ports (``ps2_host_frame_rx``)
--------------------------------------

============================= ===== =========================================
port                          dir   meaning
============================= ===== =========================================
``pclk``, ``presetn``         in    clock, reset
``frontend_line_status``      in    ``line_status_t``
``regs_rx_enable``            in    ACTIVE.ENABLE
``regs_rx_parity``            in    ACTIVE.PARITY (``parity_sense_e``)
``regs_rx_timeout_us[15:0]``  in    ACTIVE.TIMEOUT_US
``regs_rx_inhibit``           in    commit controller holds the clock
``tx_rx_inhibit``             in    transmitter owns the line (0 until built)
``rx_parser_byte``            out   ``rx_byte_t``, registered
``rx_regs_busy``              out   inside a frame
``rx_regs_boundary``          out   frame boundary for the commit controller
============================= ===== =========================================

Set 2 prefix parser
===================

Rules, applied to each good byte from the receiver:

============================ ===============================================
byte                         action
============================ ===============================================
E0                           extended flag := 1; nothing emitted
F0                           break flag := 1; nothing emitted
any other byte               emit {0, 0, break, extended, byte}; clear flags
============================ ===============================================

* The two flags are independent and idempotent: F0 E0 69 gives the same
  event as E0 F0 69 (break, extended, 69), and E0 E0 counts once. This is
  the reference article's decoder (section 5): two flag registers cleared by
  the next code byte.
* E1, AA, FA, FE, EE, 00, FF and every byte other than E0 and F0 are codes.
  The Pause sequence (E1 14 77 E1 F0 14 F0 77) passes through for software.
* Typematic-repeat suppression (ACTIVE.SUPPRESS = 1): the parser keeps the
  last make {extended, code}. A make equal to it is dropped (its prefix
  flags are still cleared). A break of that key clears the record. The
  response bytes 00, AA, EE, FA, FC, FD, FE and FF, and E1 (the Pause
  prefix; Pause has no repeat and no break), are never dropped and leave
  the record unchanged, so two acknowledges in a row both arrive and a
  second Pause keeps its E1.
* An error byte from the receiver emits {1, cause, 0, 0, data}, passing on
  the receiver's data (which is 0 for TIMEOUT and START), and clears both
  flags and the last make.
* Raw mode (ACTIVE.RAW = 1), for mice: every good byte is emitted as
  {0, 0, 0, 0, byte}; no prefixes, no suppression; errors as above.
* The flags are held clear while ENABLE = 0 or RAW = 1; the last make is
  held clear while ENABLE = 0, RAW = 1 or SUPPRESS = 0. Otherwise the state
  survives a commit: a commit between E0 and 69 still gives extended 69.
* While ENABLE = 0 input bytes are ignored.
* Output registered: ``parser_fifo_event.valid`` is high in the cycle after
  ``rx_parser_byte.valid``; at most one event per cycle.

Parser ports (``ps2_host_set2_parser``)
---------------------------------------

========================= ===== ============================================
port                      dir   meaning
========================= ===== ============================================
``pclk``, ``presetn``     in    clock, reset
``rx_parser_byte``        in    ``rx_byte_t``
``regs_parser_enable``    in    ACTIVE.ENABLE
``regs_parser_raw``       in    ACTIVE.RAW
``regs_parser_suppress``  in    ACTIVE.SUPPRESS
``parser_fifo_event``     out   ``event_strobe_t`` {valid, word}, registered
========================= ===== ============================================

Event FIFO
==========

* Capacity FIFO_DEPTH events of 13 bits. Storage behind the RAM wrapper
  ``ps2_host_ram_1w1r`` (one write port, one asynchronous read port, flops
  at these sizes; not reset). The head of the FIFO is held in a register, so
  the DATA read mux takes a flop.
* Push (``parser_fifo_event.valid``) in cycle c: the event is at the head,
  with ``fifo_regs_valid`` = 1, from cycle c + 1 if the FIFO was empty.
* Push when full: the newest event is dropped and ``fifo_regs_overflow`` is
  high for one cycle, in cycle c + 1. A push and a pop in the same cycle at
  full both happen (the pop makes room): no overflow.
* Pop (``regs_fifo_pop``) in cycle c: the next event is at the head from
  cycle c + 1. A pop while empty is ignored (the register file never makes
  one).
* Flush (``regs_fifo_flush``) in cycle c: empty from cycle c + 1, including
  an event pushed or popped in cycle c; no overflow.
* ``fifo_regs_level``, ``fifo_regs_full`` and ``fifo_regs_valid`` are flops,
  consistent with each other in every cycle.

FIFO ports (``ps2_host_event_fifo``)
------------------------------------

================================= ===== =======================================
port                              dir   meaning
================================= ===== =======================================
``pclk``, ``presetn``             in    clock, reset
``parser_fifo_event``             in    ``event_strobe_t`` push
``regs_fifo_pop``                 in    pop strobe
``regs_fifo_flush``               in    flush strobe
``fifo_regs_head``                out   ``ps2_event_t`` head, from a flop
``fifo_regs_valid``               out   head valid (not empty)
``fifo_regs_full``                out   full
``fifo_regs_level[LEVEL_W-1:0]``  out   level, LEVEL_W = $clog2(FIFO_DEPTH + 1)
``fifo_regs_overflow``            out   one-cycle strobe: a push was dropped
================================= ===== =======================================

Parameter: ``FIFO_DEPTH``. RAM wrapper ports: ``clk``, ``wr_en``,
``wr_addr``, ``wr_data``, ``rd_addr``, ``rd_data`` (parameters ``WIDTH``,
``DEPTH``); the read is combinational from the flop array.

Commit sequence
===============

States: ``COMMIT_IDLE`` -> ``COMMIT_WAIT_BOUNDARY`` -> ``COMMIT_INHIBIT`` ->
``COMMIT_SWAP`` -> ``COMMIT_RELEASE`` -> ``COMMIT_IDLE``.

::

   APB CMD write   _/‾\_________________________________________________
   state           IDLE|WAIT_BOUNDARY ...|INHIBIT (N us) ...|SWAP|REL|IDLE
   us_tick         __|____|____|____|__ ... ___|____|____ ...
   boundary        __________/‾‾‾‾‾‾‾‾‾‾      (sampled on ticks)
   clock hold req  __________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\______________
   ps2_clk_oe_o    ___________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____________
   ACTIVE          old ......................................|new ......
   COMMIT_DONE     ____________________________________________/‾‾‾‾‾‾‾

* COMMIT write (access phase, cycle w) in ``COMMIT_IDLE`` or
  ``COMMIT_RELEASE``: to ``COMMIT_WAIT_BOUNDARY``; a wait counter is loaded
  with ACTIVE.TIMEOUT_US - 1. A COMMIT written in ``WAIT_BOUNDARY``,
  ``INHIBIT`` or ``SWAP`` joins the pending one: the swap takes the shadow
  values of the swap cycle.
* ``COMMIT_WAIT_BOUNDARY`` acts only on ``us_tick`` cycles, so the hold is
  tick aligned. On a tick: ``rx_regs_boundary`` high, or the wait counter at
  1: to ``COMMIT_INHIBIT``; else the counter decrements. The forced case
  comes on the (TIMEOUT_US - 1)-th tick after the write, less than
  TIMEOUT_US after it; a frame it cuts is dropped silently by the receiver
  and resent by the device.
* ``COMMIT_INHIBIT``: the clock hold request is high (``regs_frontend_req``
  clk_low, ``regs_rx_inhibit``); a 16-bit counter counts INHIBIT_US ticks.
  The INHIBIT_US-th tick ends the state. The request is high for exactly
  INHIBIT_US x CLK_MHZ cycles, and so is ``ps2_clk_oe_o``, one cycle later.
* ``COMMIT_SWAP``, one cycle: every shadow field is copied into ACTIVE. The
  pin is still held in this cycle (the OE flop), so the filter and the
  receiver never see a setting change mid-frame. ACTIVE shows the new values
  in the cycle the pin is released. The receiver's hold input
  (``regs_rx_inhibit``) is high in ``INHIBIT`` and ``SWAP``, so a commit that
  sets ENABLE arms the receiver on a high clock, like any other release.
* ``COMMIT_RELEASE``, one cycle: COMMIT_DONE is set (visible the next cycle);
  to ``COMMIT_IDLE``, or to ``COMMIT_WAIT_BOUNDARY`` on a new COMMIT write.
* A full FIFO does not block a commit. The prefix parser's state is kept.
* The forced path comes only when the line has not been quiet for the whole
  wait. A forced hold that lands in the 20 us between a stop edge and the
  device's retest of the clock (reference article, section 6, step 9) makes
  the device resend a byte the receiver has already taken, so that byte
  arrives twice; that is the protocol's, and the boundary path never does
  it.
* Bound: from w to the pin's release with the new settings active, at most
  (TIMEOUT_US - 1 + INHIBIT_US) x CLK_MHZ + 2 cycles, within the target of
  (TIMEOUT_US + INHIBIT_US) x CLK_MHZ (TIMEOUT_US of the ACTIVE set at w).

Commit controller ports (``ps2_host_commit_ctrl``, inside the register file)
-------------------------------------------------------------------------------

================================= ===== =====================================
port                              dir   meaning
================================= ===== =====================================
``pclk``, ``presetn``             in    clock, reset
``us_tick``                       in    microsecond tick
``regs_commit_write``             in    COMMIT written (access-phase strobe)
``regs_commit_timeout_us[15:0]``  in    ACTIVE.TIMEOUT_US
``rx_commit_boundary``            in    receiver boundary
``commit_regs_hold``              out   clock hold request (state INHIBIT)
``commit_regs_swap``              out   one-cycle swap strobe (state SWAP)
``commit_regs_done``              out   one-cycle done strobe (state RELEASE)
``commit_regs_busy``              out   state not IDLE
================================= ===== =====================================

Parameter: ``INHIBIT_US``.

Register file ports (``ps2_host_apb_regs``)
-------------------------------------------

============================ ===== ================================================
port                         dir   meaning
============================ ===== ================================================
APB4 ports of the top level  --    as in `Ports`_
``frontend_line_status``     in    ``line_status_t`` (tick and levels)
``rx_regs_busy``             in    STATUS.RX_BUSY
``rx_regs_boundary``         in    to the commit controller
``parser_fifo_event``        in    ``event_strobe_t``, for IRQ ERROR
``fifo_regs_head``           in    ``ps2_event_t``
``fifo_regs_valid``          in    head valid
``fifo_regs_full``           in    full
``fifo_regs_level``          in    level
``fifo_regs_overflow``       in    overflow strobe
``tx_regs_status``           in    ``tx_status_t`` (``TX_STATUS_IDLE`` until built)
``regs_fifo_pop``            out   DATA read of a valid head (access phase)
``regs_fifo_flush``          out   CMD.FLUSH (access phase)
``regs_active_cfg``          out   ``ps2_config_t`` ACTIVE, from flops
``regs_frontend_req``        out   ``line_req_t`` {commit hold, 0}
``regs_rx_inhibit``          out   commit hold or swap (receiver hold input)
``regs_tx_request``          out   ``tx_request_t``: TX_DATA written
``irq_o``                    out   interrupt
============================ ===== ================================================

Parameters: those of the top level except the transmit timing;
``SYNC_STAGES`` only feeds PARAM1.

Host-to-device transmit
=======================

Not built in this version; specified here so that its ports and timing are
fixed before its RTL. Per "The PS/2 Mouse/Keyboard Protocol",
host-to-device communication:

===== ======================================================================
step  action
===== ======================================================================
1     a TX_DATA write queues the byte; the commit controller serves commits
      and transmissions in request order, never overlapping
2     the controller's line sequence wins the line: boundary wait bounded by
      the active timeout, then the clock held low for INHIBIT_US (>= 100 us)
3     data pulled low (request to send), then the clock released
4     the device must clock within TX_START_US (15 ms): else TIMEOUT
5     on each device falling edge the host sets the next bit: d0 .. d7 LSB
      first, odd parity, then releases data for the stop bit
6     the device pulls data low for the acknowledge bit; data high there is
      NACK
7     the whole transfer, first clock to acknowledge, within TX_FRAME_US
      (2 ms): else TIMEOUT
8     both lines released; TX_DONE or TX_ERROR set; the receiver stays held
      (``tx_rx_inhibit``) until both lines are released and high
===== ======================================================================

The device's reply (FA, FE, ...) arrives as an ordinary event.

Bad input
=========

================================= =============================================
condition                         outcome
================================= =============================================
parity wrong (active sense)       error event PARITY with the byte; prefix
                                  flags and last make cleared
stop bit 0                        error event STOP with the byte; flags and last
                                  make cleared; re-arm on a quiet line
start bit read as 1               error event START; re-arm on a quiet line
frame stalls past the timeout     frame discarded; error event TIMEOUT; re-arm
                                  on a quiet line
glitch shorter than GLITCH_LEN    filtered out, no effect
block holds the clock mid-frame   partial frame dropped; nothing emitted
FIFO full at a push               newest event dropped; OVERFLOW set
F0 before E0                      same event as E0 F0
DATA read when empty              VALID 0, no pop, no error
unmapped APB offset               PSLVERR, no effect, read data 0
write to a read-only register     ignored, no PSLVERR
COMMIT while one is pending       joins the pending one
out-of-range CONFIG / IRQ_LEVEL   clamped as the register tables say
transmit: no clock in 15 ms or    transmit error TIMEOUT, lines released
transfer over 2 ms                (transmitter, not built)
transmit: no acknowledge          transmit error NACK (transmitter, not built)
================================= =============================================

Timing
======

400 MHz is 2.5 ns a cycle; at ASAP7's slow corner a 32-bit add stage is
about 1.1 ns. The RTL keeps counters at 16 bits or less, timers as
down-counters compared with zero or one, one compare or increment plus a
mux level per stage, registered APB read data, the FIFO head in a flop and
every output from a flop. The PS/2 inputs are asynchronous and go only into
synchronizers; the SDC says so with a false path and its reason.

Latency budget (target: event readable at most L + 4 cycles after the
synchronizer shows the stop bit's falling edge, L = ACTIVE.GLITCH_LEN):

=================== ============ ==============================================
unit                cycles       to
=================== ============ ==============================================
glitch filter       max(L, 1)    ``clk_fall`` with the filtered data
frame receiver      1            ``rx_parser_byte.valid``
prefix parser       1            ``parser_fifo_event.valid``
event FIFO          1            head valid, STATUS.EMPTY = 0 for a setup
                                 phase in this cycle
register file       0            sampled by the setup phase of a read
total               max(L,1) + 3 <= L + 4
=================== ============ ==============================================

Targets
=======

====================================== ==========================================
target                                 measured from -> to
====================================== ==========================================
event readable <= L + 4 cycles         first cycle the synchronizer output shows
                                       the stop bit's falling edge -> first cycle
                                       whose STATUS read (setup phase) shows
                                       EMPTY = 0 with the event at the DATA head
COMMIT done <= TIMEOUT_US + INHIBIT_US COMMIT write access phase -> first cycle
(in cycles: x CLK_MHZ)                 ``ps2_clk_oe_o`` is 0 with ACTIVE updated
10,000 random frames with glitches     scoreboard over the whole run: count of
shorter than L: wrong or lost events,  wrong, lost and extra events
goal 0
====================================== ==========================================

The testbench polls STATUS with back-to-back reads, one setup phase every
two cycles, so each frame's latency is bracketed to within one cycle: the
last read that still shows EMPTY = 1 and the first that shows 0. The check
fails when a read whose setup phase is L + 4 or more cycles after the edge
still shows EMPTY = 1; the figure printed is the largest latency the reads
prove.

Verification
============

Unit tests (``tests/unit/<unit>/``) and the top-level testbench
(``tests/top/``) are written from this specification, not from the RTL;
expected values come from reference models. All run under Verilator with
assertions on, fixed seeds, random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``) and a cycle watchdog. Bound checker modules in
``sva/`` carry the assertions: APB protocol, FIFO invariants, OE only under
a commit hold or transmit, no receiver or parser strobe while held, legal
states, at most one receiver strobe per frame.

Test plan and cover points:

================================ ===============================================
area                             cover points
================================ ===============================================
sync cell, tick                  tick period exact over many periods; reset to 1
glitch filter                    L = 0, 1, GLITCH_MAX, random; pulses L-1, L,
                                 L+1 on both lines
receiver                         every outcome in each parity sense; timeout 1 us
                                 before and after the limit; line stuck low;
                                 hold at every edge position; reset mid-frame;
                                 arming after each cause
parser                           reference sequences; both prefix orders;
                                 repeated prefixes; E1 and response bytes;
                                 suppression on and off, interleaved keys;
                                 error between prefix and code; raw mode
FIFO                             fill, overflow, push and pop at full and at
                                 empty, flush, random against a queue model
register file                    every register, random strobes, unmapped
                                 offsets, W1C, DATA on empty, clamps
commit                           at idle; boundary late; no boundary before the
                                 limit; coalesced COMMITs; bound; FIFO full
top level                        reference sequences Z X O P E N and INSERT ..
                                 PAGE DOWN; typematic A; every bad-input outcome;
                                 commit during a frame (boundary and forced);
                                 glitch length change mid-burst; reset
                                 mid-byte; 10,000 random frames with glitches;
                                 sigrok-cli ps2 decode of the line trace
================================ ===============================================

Known issues
============

The README keeps the current list, a line and a reason each.
