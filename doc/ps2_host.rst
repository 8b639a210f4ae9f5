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
the line. It also sends host-to-device command bytes (`Host-to-device
transmit`_), so that the same port serves a keyboard's LEDs and rates and a
mouse in raw mode. With receive flow control on (`Flow hold`_) it holds the
device off while the FIFO is filled to a set level, so that a slow reader
loses no key: the device buffers its bytes and sends them after the release.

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
                 |   frame transmitter: line_req, start, status; holds the receiver  |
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
``TIMEOUT_US``       1000    123 .. 65535       reset value of the run-time timeout
                                                (123 is the smallest timeout for which
                                                the commit bound holds, `Bounds`_)
``INHIBIT_US``       200     100 .. 65535       clock hold of a commit (the protocol's
                                                minimum inhibit is 100 us)
``SYNC_STAGES``      2       2 .. 8             flops per synchronizer
``APB_ADDR_WIDTH``   12      6 .. 32            APB address width
``TX_START_US``      15000   1000 .. 65535      transmit: longest wait for the device's
                                                first clock after request-to-send
``TX_FRAME_US``      2000    1000 .. 65535      transmit: longest time from the first device
                                                clock to both lines high after the
                                                acknowledge
==================== ======= ================== =============================================

Fixed constants of the receiver's quiet counter (``ps2_host_pkg``):
``LINE_QUIET_US`` = 70, the counter's load and the clock-high time of a
frame boundary. It lies above the protocol's longest in-frame high phase
(50 us) and below the 110 us the reference device leaves between bytes
(reference article, section 6, steps 9, 1, 2 and 5: 20 + 50 + 20 + 20 us).
``REARM_QUIET_US`` = 52, the clock-high time after which the receiver
re-arms after reset or a STOP, START or TIMEOUT error. It lies above the
protocol's longest in-frame high phase (50 us), so a mid-frame edge is
never taken for a start bit, and below the 55 us after a stop bit's rising
edge at which a legal device's next start edge can fall: the clock high at
least 50 us before the device transmits, then data at least 5 us before the
falling edge ("The PS/2 Mouse/Keyboard Protocol", communication).

Fixed constants of the post-stop guard (`Post-stop guard`_):
``POST_STOP_US`` = 50, the clock-high time after a stop edge by which the
device has retested the clock (the reference device retests 20 us after the
stop bit's rising edge, reference article, section 6, step 9), and
``GUARD_MAX_US`` = 120, the longest guard when the clock stays low (the
protocol's clock low phase is at most 50 us, plus 50 us high, plus margin).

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
0x01C  STATUS       RO     FIFO, receiver, sequencer, transmit and line state
0x020  IRQ_STATUS   mixed  interrupt sources (below)
0x024  IRQ_ENABLE   RW     [5:0] enable per IRQ_STATUS bit; written directly
0x028  IRQ_LEVEL    RW     [8:0] FIFO level threshold of the FIFO_LEVEL source
0x02C  DATA         RO     [31] VALID, [12:0] event word; a read pops
0x030  TX_DATA      WO     [7:0] byte to send to the device (below); reads 0
0x034  FLOW_CONFIG  RW     shadow receive flow control (below)
0x038  FLOW_ACTIVE  RO     active receive flow control, same layout as FLOW_CONFIG
====== ============ ====== ======================================================

Offsets 0x00C and everything above 0x038 are unmapped: the access gets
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
31:16 TIMEOUT_US   TIMEOUT_US    frame timeout in microseconds; a write below
                                 TIMEOUT_MIN_US = 123 stores 123 (`Bounds`_)
===== ============ ============= ===============================================

CONFIG is the shadow: software writes it at any time and nothing on the line
or in the decode changes. ACTIVE is what the units use; it changes only in
the SWAP cycle of a commit, when every field is copied at once. The clamps
apply to the value a write leaves in the register, after ``pstrb`` merging,
so a read shows what a commit will install. After reset both copies hold
the reset values, so the port is disabled until software writes ENABLE and
commits.

TIMEOUT_US below 123 would not be a usable frame timeout anyway: a legal
frame takes 10 clock periods of at least 60 us from its start edge to its
stop edge. The clamp exists so that the commit bound holds for every value
the field can hold (`Bounds`_ shows the arithmetic).

FLOW_CONFIG and FLOW_ACTIVE
---------------------------

CONFIG has no room for a 9-bit level, so receive flow control has a shadow
and an active register of its own. They are one configuration with CONFIG
and ACTIVE: the SWAP cycle of a commit copies CONFIG into ACTIVE and
FLOW_CONFIG into FLOW_ACTIVE in the same cycle, and nothing else changes
FLOW_ACTIVE.

===== ============ ============= ===============================================
bits  field        reset         meaning
===== ============ ============= ===============================================
0     FLOW_EN      0             receive flow control on (`Flow hold`_)
15:1  --           0             reserved
24:16 FLOW_LEVEL   FIFO_DEPTH    FIFO level at which the device is held; a
                                 write of 0 stores 1, a write above
                                 FLOW_LEVEL_MAX = FIFO_DEPTH stores FIFO_DEPTH
                                 (`Largest safe FLOW_LEVEL`_)
31:25 --           0             reserved
===== ============ ============= ===============================================

The clamps act on the merged value, as for CONFIG. FLOW_LEVEL 0 would hold
the device for good (the level is never below 0), so it is stored as 1:
the strictest setting, one event in the FIFO holds the device. FLOW_EN = 0
(the reset value) keeps the block's behaviour without flow control: the
FIFO drops the newest event when full and sets OVERFLOW.

CMD
---

A write with ``pstrb[0]`` set acts on bit 0 (COMMIT) and bit 1 (FLUSH) in
its access phase; both may be set in one write. FLUSH empties the FIFO at
once, including an event pushed in the same cycle. COMMIT starts the commit
sequence (`Line sequence (commit, transmit, flow hold)`_).

STATUS
------

====== ============= ==========================================================
bits   field         meaning
====== ============= ==========================================================
0      EMPTY         FIFO empty
1      FULL          FIFO full
2      RX_BUSY       receiver inside a frame
3      COMMIT_BUSY   a commit is queued or being served
4      TX_BUSY       a transmit is queued or being served; TX_DATA is refused
5      INHIBIT       the line sequencer holds the clock low (inhibit of a
                     commit or a transmit, or a flow hold)
6      CLK_LEVEL     filtered clock line level
7      DATA_LEVEL    filtered data line level
9:8    TX_CAUSE      cause of the most recent transmit error: 0 none (after
                     reset), 1 NO_CLOCK, 2 TIMEOUT, 3 NACK
10     FLOW_HOLD     the clock is held for flow control: a FLOW job in
                     ``SEQ_INHIBIT``, or ``SEQ_FLOW_HOLD``, ``SEQ_FLOW_SWAP``,
                     ``SEQ_FLOW_DONE``
15:11  --            reserved
24:16  LEVEL         FIFO level, 0 .. FIFO_DEPTH
====== ============= ==========================================================

IRQ_STATUS, IRQ_ENABLE, IRQ_LEVEL
---------------------------------

=== =============== ====== ======================================================
bit source          access set by
=== =============== ====== ======================================================
0   OVERFLOW        W1C    a push dropped because the FIFO was full; set in
                           push + 2, the cycle after the FIFO's overflow strobe
1   ERROR           W1C    the parser emitted an error event (queued or dropped)
2   COMMIT_DONE     W1C    a commit reached ``SEQ_RELEASE`` or, served from a
                           flow hold, ``SEQ_FLOW_DONE``
3   TX_DONE         W1C    a transfer was acknowledged and both lines are high
4   TX_ERROR        W1C    a transfer failed; STATUS.TX_CAUSE says why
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

TX_DATA
-------

A write with ``pstrb[0]`` = 1 while STATUS.TX_BUSY = 0 and ACTIVE.ENABLE =
1 loads bits 7:0 into the transmitter and queues a TRANSMIT job. A write
while TX_BUSY = 1 or ACTIVE.ENABLE = 0 gets PSLVERR and changes nothing. A
write with ``pstrb[0]`` = 0 otherwise changes nothing, without PSLVERR.
Both conditions are taken from the setup phase, like every read.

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
strobes to the receiver, the register file and the transmitter.

Output enables
--------------

``ps2_clk_oe_o`` is a flop of the OR of the two requests' ``clk_low``
(sequencer clock hold, transmitter clock low); ``ps2_data_oe_o`` a flop of
the OR of their ``data_low`` (the sequencer never pulls data, so in
practice the transmitter's). Both reset to 0.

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
``RX_WAIT_QUIET`` disarmed; arms when the clock has been high REARM_QUIET_US
``RX_WAIT_HIGH``  after the block's own clock hold; arms when the clock is high
``RX_IDLE``       armed; the next falling edge is a start bit
``RX_FRAME``      inside a frame, counting edges 2 .. 11
``RX_HELD``       the block holds the clock (commit inhibit or transmit)
================= =============================================================

Transitions, in priority order, every cycle:

1. Hold input high (any sequencer clock hold or swap, or the
   transmitter not idle): to
   ``RX_HELD``; a partial frame is dropped silently, no byte and no error.
   The device sees the low clock and resends the whole byte (reference
   article, section 6, steps 6 and 9). A device that resends the whole
   chunk instead ("The PS/2 Mouse/Keyboard Protocol", communication)
   repeats the codes of that chunk already taken when a hold cuts a later
   byte of it (Print Screen, Pause, a mouse packet); prefixes are
   idempotent, so every other key arrives once.
2. ACTIVE.ENABLE = 0: to ``RX_OFF``; a partial frame is dropped, nothing
   emitted.
3. ``RX_OFF``: to ``RX_WAIT_QUIET`` (only after reset; ENABLE changes only in
   a commit's swap, while the hold is high).
4. ``RX_HELD``, hold low: to ``RX_WAIT_HIGH``. The device has aborted, so a
   high clock is enough.
5. ``RX_WAIT_HIGH``: filtered clock high: to ``RX_IDLE``.
6. ``RX_WAIT_QUIET``: quiet count at or below LINE_QUIET_US -
   REARM_QUIET_US (18): to ``RX_IDLE``. A clock already high that long when
   the state is entered arms in the next cycle.
7. ``RX_IDLE``, ``clk_fall``: data 0: to ``RX_FRAME`` and the timeout starts;
   data 1: emit START, to ``RX_WAIT_QUIET``.
8. ``RX_FRAME``, ``clk_fall`` on edge 11: stop 0: emit STOP, to
   ``RX_WAIT_QUIET``; else parity bad: emit PARITY, to ``RX_IDLE``; else emit
   the good byte, to ``RX_IDLE``.
9. ``RX_FRAME``, timeout expired (and this cycle is not the ``clk_fall`` of
   edge 11, which completes the frame): emit TIMEOUT with byte 0, to
   ``RX_WAIT_QUIET``. A fall on edges 2 .. 10 in the expiring cycle loses to
   the timeout, so a stall is never stretched past the bound below.

START, STOP and TIMEOUT errors (and reset) re-arm after REARM_QUIET_US of
high clock, longer than any in-frame high phase, so the receiver never takes
a mid-frame edge for a start bit and recovers after one corrupted frame. A
legal device at the protocol's shortest gap (next start edge 55 us after the
stop bit's rising edge) satisfies it, so the frames right behind an error
are received. A parity error keeps the frame alignment, so it re-arms at
once.

Timers
------

* Timeout: a 16-bit down-counter loaded with ACTIVE.TIMEOUT_US at the start
  edge and decremented on each ``us_tick`` in ``RX_FRAME``; a tick that
  finds it at 0 expires the frame. A frame whose stop edge comes within
  TIMEOUT_US microseconds of its start edge is never timed out; a stalled
  frame is discarded no later than TIMEOUT_US + 1 microseconds after its
  start edge.
* Quiet: a 7-bit down-counter, reset to LINE_QUIET_US, loaded with
  LINE_QUIET_US while the filtered clock is low and decremented on each
  ``us_tick`` while it is high, resting at 0. Arming (transition 6) is a
  count at or below LINE_QUIET_US - REARM_QUIET_US, reached on the 52nd
  tick at or after the rising edge, 51 to 52 us after it; quiet (the frame
  boundary) is a count of 0, 69 to 70 us after it.
* Guard: an 8-bit down-counter, `Post-stop guard`_.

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
* ``rx_regs_guard``: the post-stop guard, below.

Post-stop guard
---------------

A stop edge is a ``clk_fall`` on edge 11 that the receiver takes in
``RX_FRAME`` (whatever its outcome: good, PARITY or STOP; it wins over an
expiring timeout, transition 9); a hold or a disable in that cycle takes
priority and makes no stop edge. The guard tells the sequencer that a forced hold now could
duplicate the byte just taken.

* ``guard_q`` is set by a stop edge; the guard counter is loaded with
  GUARD_MAX_US at the stop edge and decremented on each ``us_tick`` while
  ``guard_q`` is set.
* On a ``us_tick`` with ``guard_q`` set, ``guard_q`` clears when the quiet
  counter is at or below LINE_QUIET_US - POST_STOP_US (the clock has been
  high for at least POST_STOP_US ticks) or the guard counter is at 1 (the
  GUARD_MAX_US-th tick since the stop edge). It is 0 from the next cycle.
* ``rx_regs_guard`` = ``guard_q`` OR the stop edge itself, so the guard is
  high in the stop edge's own cycle, with no gap for a forced hold to slip
  through. A reset clears it.

The guard ends on the 51st tick at or after the filtered clock's rising
edge if the clock is still high then (50 to 51 us after the edge), and no
later than the GUARD_MAX_US-th tick after the stop edge, counting ticks
after the stop edge's cycle; a clock that falls again before that tick
restarts the high-time count. The boundary (69 to 70 us after the rising
edge) never comes while the guard is high.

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
``tx_rx_inhibit``             in    transmitter not idle
``rx_parser_byte``            out   ``rx_byte_t``, registered
``rx_regs_busy``              out   inside a frame
``rx_regs_boundary``          out   frame boundary for the commit controller
``rx_regs_guard``             out   post-stop guard for the commit controller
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

Line sequence (commit, transmit, flow hold)
===========================================

The commit controller (``ps2_host_commit_ctrl``, inside the register file)
is the block's one line owner. It serves three kinds of job, one at a time:

* COMMIT: boundary wait, clock held for INHIBIT_US, swap, release.
* TRANSMIT: boundary wait, clock held for INHIBIT_US, then the line is
  handed to the frame transmitter until it reports done or error.
* FLOW: boundary wait, clock held for INHIBIT_US, then held for as long as
  the FIFO level demands it (`Flow hold`_).

All three share one boundary wait with one guard-safe forced path, and one
inhibit timer. COMMIT and TRANSMIT jobs are served in the order they were
requested. A FLOW job is started by the FIFO level, never by software; a
COMMIT or TRANSMIT requested while a flow hold holds the clock is served
from the held line.

States
------

===================== ==========================================================
state                 meaning
===================== ==========================================================
``SEQ_IDLE``          no job
``SEQ_WAIT_BOUNDARY`` waiting for a frame boundary; forced at the wait limit
``SEQ_INHIBIT``       clock held low for INHIBIT_US ticks
``SEQ_SWAP``          COMMIT, one cycle: every shadow field copied into the
                      active set
``SEQ_RELEASE``       COMMIT, one cycle: clock released, COMMIT_DONE set
``SEQ_TX_START``      TRANSMIT, one cycle: start strobe to the transmitter; the
                      clock is still held
``SEQ_TX_RUN``        TRANSMIT: the transmitter owns the line until its done or
                      error strobe
``SEQ_FLOW_HOLD``     FLOW: clock held, no time limit, while the level demands it
``SEQ_FLOW_SWAP``     COMMIT served from a flow hold, one cycle: every shadow
                      field copied; the clock stays held
``SEQ_FLOW_DONE``     COMMIT served from a flow hold, one cycle: COMMIT_DONE
                      set; the clock stays held
===================== ==========================================================

::

   IDLE -> WAIT_BOUNDARY -> INHIBIT -> SWAP -> RELEASE        (job_q = COMMIT)
   IDLE -> WAIT_BOUNDARY -> INHIBIT -> TX_START -> TX_RUN     (job_q = TRANSMIT)
   IDLE -> WAIT_BOUNDARY -> INHIBIT -> FLOW_HOLD              (job_q = FLOW)

   from a flow hold, the clock held throughout:
           FLOW_HOLD -> FLOW_SWAP -> FLOW_DONE -> FLOW_HOLD   (job_q = COMMIT,
                                                               then FLOW)
           FLOW_HOLD -> TX_START -> TX_RUN                    (job_q = TRANSMIT)

   RELEASE and the end of TX_RUN go to IDLE, or straight to WAIT_BOUNDARY
   when another job waits or the level demands a flow hold. FLOW_HOLD goes
   to IDLE (the release) once the level no longer demands the hold. A FLOW
   job in WAIT_BOUNDARY goes back to IDLE, holding nothing, if the level
   falls before its hold begins.

Requests and the queue
----------------------

``job_q`` is the kind of the job being served. Besides it, at most one
COMMIT and one TRANSMIT wait: ``commit_queued`` and ``tx_queued``. Both
wait only behind a FLOW job; ``tx_ahead`` then says the TRANSMIT was
requested first. A request is the access-phase strobe of a COMMIT write or
of an accepted TX_DATA write (`TX_DATA`_: refused while a transmit is
queued or running, so one transmit at most waits).

================================================= =============================================
request, and the sequencer in the cycle it comes  effect
================================================= =============================================
COMMIT; ``SEQ_IDLE``                              a COMMIT job starts
COMMIT; COMMIT job in ``WAIT_BOUNDARY``,          joins it: the swap takes the shadow values of
``INHIBIT``, ``SWAP`` or ``FLOW_SWAP``            the swap cycle (also while a transmit waits)
COMMIT; COMMIT job in ``RELEASE``, no transmit    a new COMMIT job starts from ``RELEASE``
waiting
COMMIT; COMMIT job in ``RELEASE`` with a          ``commit_queued`` set: served after the
transmit waiting, or any TRANSMIT job state but   transmit; a later COMMIT joins it
the cycle of the transmitter's end strobe
COMMIT; FLOW job in ``WAIT_BOUNDARY``             takes the job over: it becomes a COMMIT job
                                                  and its wait restarts with W, as from
                                                  ``SEQ_IDLE`` (nothing is held yet); a tick
                                                  in the takeover cycle does not act
COMMIT; FLOW job in ``INHIBIT``                   ``commit_queued`` set: served from the held
                                                  line once ``FLOW_HOLD`` is reached
COMMIT; ``FLOW_HOLD``, or COMMIT job in           served from the held line: ``FLOW_SWAP`` in
``FLOW_DONE``                                     the next cycle (after a transmit that waits
                                                  from earlier)
TRANSMIT; ``SEQ_IDLE``                            a TRANSMIT job starts
TRANSMIT; any COMMIT job state but ``RELEASE``    ``tx_queued`` set: served after the commit
TRANSMIT; FLOW job in ``WAIT_BOUNDARY``           takes the job over, as for COMMIT (a tick
                                                  in the takeover cycle does not act)
TRANSMIT; FLOW job in ``INHIBIT``                 ``tx_queued`` set: served from the held line
                                                  once ``FLOW_HOLD`` is reached
TRANSMIT; ``FLOW_HOLD``                           served from the held line: ``TX_START`` in
                                                  the next cycle (after a COMMIT that waits
                                                  from earlier)
================================================= =============================================

At the end of a job (the ``RELEASE`` cycle, the cycle of the transmitter's
done or error strobe in ``TX_RUN``, the ``FLOW_DONE`` cycle) and in every
``FLOW_HOLD`` cycle, a COMMIT or TRANSMIT that waits or arrives in that
cycle is served at once; when both do, the one requested first. After
``RELEASE`` or ``TX_RUN`` the line is released and the job starts in
``SEQ_WAIT_BOUNDARY``. From ``FLOW_HOLD`` or ``FLOW_DONE`` the line has been
held for at least INHIBIT_US, so the job needs no wait and no inhibit of
its own: a COMMIT goes to ``SEQ_FLOW_SWAP``, a TRANSMIT to ``SEQ_TX_START``.
With neither to serve: a FLOW job starts from ``SEQ_IDLE``, ``RELEASE`` or
the end of ``TX_RUN`` when ``flow_demand`` is high; ``FLOW_DONE`` returns to
``FLOW_HOLD`` (``job_q`` = FLOW); otherwise the state returns to
``SEQ_IDLE``.

A job starts in cycle *s*: the state becomes ``SEQ_WAIT_BOUNDARY`` and the
wait counter (16 bits) is loaded with the wait limit. For a COMMIT or a
TRANSMIT it is W = T - GUARD_MAX_US - 2 = T - 122, T = ACTIVE.TIMEOUT_US in
cycle *s*; T >= TIMEOUT_MIN_US = 123 (`CONFIG and ACTIVE`_), so W >= 1. A
FLOW job loads W_F = 1: its hold is due at once and waits only for a
boundary or for the end of the post-stop guard.

Boundary wait and the forced path
---------------------------------

``SEQ_WAIT_BOUNDARY`` acts only on ``us_tick`` cycles, so the hold is tick
aligned. On a tick, in priority order:

1. FLOW job and ``flow_demand`` low: to ``SEQ_IDLE``; the level fell before
   the hold began, and nothing is held.
2. ``rx_regs_boundary`` high: to ``SEQ_INHIBIT``.
3. (wait counter at 1, or ``flow_demand`` high) and ``rx_regs_guard`` low:
   to ``SEQ_INHIBIT`` (forced).
4. otherwise the counter decrements if it is above 1; at 1 it stays, and
   the hold starts on the first later tick with the guard low.

``flow_demand`` makes the hold of every waiting job due at once: a COMMIT or
TRANSMIT that waits when the FIFO reaches FLOW_LEVEL holds the line on the
first tick with the guard low, and so holds the device off too. Its own
bound only gets shorter.

A forced hold cuts the frame in progress, if any; the receiver drops it
silently and the device resends the whole byte. It never starts inside the
receiver's post-stop guard (`Post-stop guard`_): a hold between a stop edge
and the device's retest of the clock would make the device resend a byte
the receiver has already taken, a duplicated event.

::

   clock (filtered) ‾‾\__/‾‾\__/‾‾ ... \____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\____
                                       ^ stop edge    ^ device retest
   rx_regs_guard    ___________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________
                                       |<- low ->|<- POST_STOP_US ->|
   wait counter      ... 3 | 2 | 1 ................................|
   forced due       ____________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\
   clock hold req   ___________________________________________________/‾‾‾
                                                           first tick with
                                                           the guard low

Inhibit and hand-over
---------------------

* ``SEQ_INHIBIT``: the clock hold request is high; the inhibit counter is
  loaded with INHIBIT_US at entry and decremented on each tick; the tick
  that finds it at 1 ends the state, to ``SEQ_SWAP`` (COMMIT),
  ``SEQ_TX_START`` (TRANSMIT) or ``SEQ_FLOW_HOLD`` (FLOW). The state lasts
  exactly INHIBIT_US x CLK_MHZ cycles, and so does ``ps2_clk_oe_o`` for a
  commit, one cycle later.
* ``SEQ_SWAP``, one cycle: every shadow field (CONFIG and FLOW_CONFIG) is
  copied into the active set. The pin is still held in this cycle (the OE
  flop), so the filter and the receiver never see a setting change
  mid-frame. ACTIVE shows the new values in the cycle the pin is released.
* ``SEQ_RELEASE``, one cycle: the commit is done (COMMIT_DONE set, visible
  the next cycle).
* ``SEQ_TX_START``, one cycle: the clock hold request stays high and the
  transmitter's start strobe (``regs_tx_start``) is high; the transmitter
  holds the clock from the next cycle (``TX_RTS``), so the pin stays low
  without a gap.
* ``SEQ_TX_RUN``: no request of the sequencer's own; it waits for the
  transmitter's done or error strobe. Every transmitter state is bounded by
  a timer, so this wait ends.
* A full FIFO does not block a job. The prefix parser's state is kept.

One line owner: the clock OE is the registered OR of the sequencer's hold
request and the transmitter's clock request. The transmitter leaves
``TX_IDLE`` only at the start strobe and is back in it by its end strobe, so
it is busy only while the sequencer is in ``SEQ_TX_RUN``, where the
sequencer requests nothing: at most one of them requests the clock in any
cycle, and the hand-over in ``SEQ_TX_START`` has no gap. An asynchronous reset returns the sequencer to
``SEQ_IDLE``, the transmitter to ``TX_IDLE`` and the OE flops to 0: the
line is released, and FLOW_ACTIVE.FLOW_EN is 0.

Outputs:

========================= =====================================================
signal                    high when
========================= =====================================================
clock hold request        ``SEQ_INHIBIT``, ``SEQ_TX_START``, ``SEQ_FLOW_HOLD``,
                          ``SEQ_FLOW_SWAP`` or ``SEQ_FLOW_DONE``; this is also
                          STATUS.INHIBIT
receiver hold             the clock hold request or the swap strobe
                          (``regs_rx_inhibit``); the transmitter holds the
                          receiver from ``TX_RTS`` on (``tx_rx_inhibit``)
swap strobe               ``SEQ_SWAP`` or ``SEQ_FLOW_SWAP``
commit done strobe        ``SEQ_RELEASE`` or ``SEQ_FLOW_DONE``
transmit start strobe     ``SEQ_TX_START``
STATUS.COMMIT_BUSY        a COMMIT job is served (any state but ``SEQ_IDLE``)
                          or ``commit_queued``
STATUS.TX_BUSY            a TRANSMIT job is served or ``tx_queued``
STATUS.FLOW_HOLD          FLOW job in ``SEQ_INHIBIT``, or ``SEQ_FLOW_HOLD``,
                          ``SEQ_FLOW_SWAP`` or ``SEQ_FLOW_DONE``
========================= =====================================================

Flow hold
---------

Receive flow control (FLOW_ACTIVE.FLOW_EN = 1) holds the device off while
software has not read the FIFO below FLOW_LEVEL. The protocol's device
buffers what it has to send while the host holds the clock, and sends it
after the release; the byte a hold cuts is resent whole.

* ``flow_demand`` is a flop: in cycle c + 1 it is FLOW_ACTIVE.FLOW_EN AND
  (LEVEL >= FLOW_ACTIVE.FLOW_LEVEL) of cycle c, LEVEL being the FIFO's level
  flop. A push in cycle *p* shows in LEVEL in p + 1 and in ``flow_demand``
  in p + 2; a pop likewise. The compare is registered so that the
  sequencer's next-state logic starts from flops only.
* Start: a FLOW job starts when ``flow_demand`` is high and the sequencer
  is free (`Requests and the queue`_). It waits with W_F = 1 and the forced
  path of `Boundary wait and the forced path`_, then holds the clock for
  INHIBIT_US in ``SEQ_INHIBIT``, like every job.
* ``SEQ_FLOW_HOLD``: the clock hold request stays high, with no time limit.
  In each cycle, in priority order: a waiting or arriving COMMIT or
  TRANSMIT is served from the held line; else, ``flow_demand`` low: to
  ``SEQ_IDLE``, so the hold request is 0 in the next cycle and
  ``ps2_clk_oe_o`` one cycle after that; else the state stays.
  ``SEQ_FLOW_HOLD`` is entered only after the job's ``SEQ_INHIBIT`` or
  from ``SEQ_FLOW_DONE``, so every flow hold lasts at least INHIBIT_US, the
  protocol's minimum inhibit.
* The receiver is held throughout (``RX_HELD``) and re-arms on the high
  clock after the release.

Hold start and release, the sequencer idle when the level is reached (F =
FLOW_LEVEL; *e* is the cycle of the stop edge whose event brings LEVEL to
F; *t* the first tick at or after e + 5 with the guard low, or with the
boundary; *r* the access phase of the DATA read that brings LEVEL below
F)::

   cycle         e     e+1   e+2   e+3   e+4   e+5 .. t     t+1   t+2 .. t+IC  t+IC+1
   stop edge     ^
   rx strobe           ^
   push                      ^
   LEVEL         F-1   F-1   F-1   F     F     F   .. F     F     F   .. F     F
   flow_demand   0     0     0     0     1     1   .. 1     1     1   .. 1     1
   state         IDLE  IDLE  IDLE  IDLE  IDLE  WB  .. WB    INH   INH .. INH   FLOW_HOLD
   hold request  0     0     0     0     0     0   .. 0     1     1   .. 1     1
   ps2_clk_oe_o  0     0     0     0     0     0   .. 0     0     1   .. 1     1

   cycle         r          r+1        r+2        r+3        r+4
   DATA pop      ^
   LEVEL         F          F-1        F-1        F-1        F-1
   flow_demand   1          1          0          0          0
   state         FLOW_HOLD  FLOW_HOLD  FLOW_HOLD  IDLE       IDLE
   hold request  1          1          1          0          0
   ps2_clk_oe_o  1          1          1          1          0

   WB = SEQ_WAIT_BOUNDARY, INH = SEQ_INHIBIT; t is a tick.

IC is INHIBIT_US x CLK_MHZ. With the guard high from the stop edge, *t* is
at the latest the (GUARD_MAX_US + 1)-th tick after *e*, so the pin is low
by e + (GUARD_MAX_US + 1) x CLK_MHZ + 2 (about 121 us). The release comes
four cycles after the pop, but never before the INHIBIT_US of the job's
``SEQ_INHIBIT`` have passed.

COMMIT from a flow hold. ``SEQ_FLOW_SWAP`` copies the shadow set in one
cycle with the clock held; in ``SEQ_FLOW_DONE`` ACTIVE and FLOW_ACTIVE show
the new values and COMMIT_DONE is set (visible the next cycle), the clock
still held; then ``SEQ_FLOW_HOLD``, where ``flow_demand``, now computed from
the new FLOW_ACTIVE, decides. The line is held without a gap from before the
request until the hold ends: it had been held for at least INHIBIT_US, so
any byte in flight was aborted and the swap needs no inhibit of its own. A
COMMIT that clears FLOW_EN (or sets FLOW_LEVEL above LEVEL) ends the hold
with its own release: swap in cycle f, ``FLOW_DONE`` in f + 1,
``FLOW_HOLD`` with ``flow_demand`` low in f + 2, ``SEQ_IDLE`` in f + 3,
``ps2_clk_oe_o`` 0 in f + 4.

TRANSMIT from a flow hold. ``SEQ_TX_START`` follows ``FLOW_HOLD`` directly:
the clock has been held at least INHIBIT_US, the protocol's minimum before a
request to send. The transfer runs as any other. In the cycle of the
transmitter's end strobe, if no job waits and ``flow_demand`` is high, a
FLOW job starts; the receiver was held for the whole transfer and took no
stop edge, so the guard is low and the hold begins on the first tick, at
most CLK_MHZ + 2 cycles after the strobe. The device needs the clock high
for 50 us before it sends, so its reply (FA, FE, or a longer answer such as
a mouse's FA AA 00 or a keyboard's FA AB 83) waits in the device.

FIFO room for a transmit's replies. Under flow control the replies are
device traffic like any other: they arrive after the hold has ended, and
the flow hold keeps room for them as for keys. So a TRANSMIT needs no FIFO
room of its own, and the transfer never waits for room: every transmitter
state is bounded by its timer, and the hold that follows ends when software
reads the FIFO below FLOW_LEVEL, so nothing hangs. Software that waits for a
reply must read the FIFO to reach it, which releases the hold. With
FLOW_EN = 0, a reply that finds the FIFO full is dropped with OVERFLOW (the
FIFO's rule), never silently.

The device's side. A keyboard held off buffers its keystrokes (the
protocol's keyboard keeps 16 bytes and queues an overrun code when that
buffer fills). A hold that software leaves in place long enough to fill the
device's buffer loses keys in the device; the overrun code then arrives as
an ordinary event. That limit is the device's, not the FIFO's.

Largest safe FLOW_LEVEL
-----------------------

FLOW_LEVEL = F is safe when device traffic can never overflow the FIFO:
no event may be pushed while LEVEL = FIFO_DEPTH. Count the events that can
still be pushed after the one that brings LEVEL to F, before the hold cuts
the device off:

* Only a frame pushes an event, at most one per byte: the parser emits one
  event per code byte and none for the prefixes E0 and F0, so the events
  are at most the frames completed. A frame completes at its stop edge.
* Let the push that brings LEVEL to F come from the stop edge in cycle *e*
  (push in e + 2, ``flow_demand`` high in e + 4). In cycle e + 4 the
  sequencer cannot be in a held state entered after *e* (no hold starts
  while the guard is high, and the boundary never comes while it is high),
  and no frame completes while the receiver is held (by the sequencer or
  the transmitter); so it is idle or waiting in ``SEQ_WAIT_BOUNDARY``.
  Idle: the FLOW job waits from e + 5 with W_F = 1. Waiting:
  ``flow_demand`` makes the waiting job's hold due at once.
* Boundary wait, forced path and guard: the hold begins on the first tick
  with the guard low (or at a boundary, which comes later still), by the
  (GUARD_MAX_US + 1)-th tick after *e*; ``ps2_clk_oe_o`` is 1 by
  e + 121 x CLK_MHZ + 2, about 121 us after the stop edge.
* Frames in flight: the device's next frame starts at least one clock period
  after *e* and takes ten more to its stop edge; at the protocol's fastest
  clock, 16.7 kHz (60 us period), its stop edge is at least 660 us after
  *e*. The hold cuts it first; it is dropped and resent after the release,
  never duplicated (the guard).
* A demand raised by a COMMIT (FLOW_EN set, FLOW_LEVEL lowered) comes while
  the line is held for that commit; the hold either goes on (from a flow
  hold) or starts again on the first tick after the release (a guard needs
  a stop edge, and none was taken), at most CLK_MHZ + 3 cycles later, far
  below the 50 us of high clock the device waits before it sends. After a
  transmit the same holds.

So N = 0 events are pushed between LEVEL reaching F and the hold, and none
during it: device traffic pushes only while LEVEL < F, and LEVEL never
exceeds F through device traffic. The margin is the 539 us between the
hold (121 us) and the earliest next stop edge (660 us), enough for a device
clocking five times faster than the protocol allows.

The largest safe level is FLOW_LEVEL_MAX = FIFO_DEPTH - N = FIFO_DEPTH: 16
at the default FIFO_DEPTH = 16, 2 at the smallest legal depth, 2. A write
above it stores FIFO_DEPTH. The count is N = 0 only because the FLOW job
waits with W_F = 1: with the COMMIT limit W = T - 122 a device sending back
to back (no 70 us boundary between its frames) could complete about
(T - 1) / 660 frames before the forced hold, up to 99 at TIMEOUT_US =
65535, more than any FIFO_DEPTH; so the FLOW job does not use W.

Bounds
------

Let T be ACTIVE.TIMEOUT_US when the job starts and C = CLK_MHZ. The ticks
after a cycle *w* come no later than w + k x C. The guard is low at the
latest on the (GUARD_MAX_US + 1)-th tick after its stop edge, and a guard
that is high at the W-th tick began at a stop edge at or before that tick;
so the hold starts no later than the (W + GUARD_MAX_US + 1)-th tick after
the job starts, the (T - 1)-th. ``flow_demand`` only makes the hold due
earlier.

* COMMIT: from the COMMIT write's access phase (the job starts there when
  the sequencer is idle) to the first cycle ``ps2_clk_oe_o`` is 0 with
  ACTIVE updated: the hold starts by s + (T - 1) x C, ``SEQ_INHIBIT`` lasts
  INHIBIT_US x C cycles, then ``SEQ_SWAP``, and in ``SEQ_RELEASE`` the pin is
  released with ACTIVE updated: at most (T - 1 + INHIBIT_US) x C + 2 cycles,
  within the target (T + INHIBIT_US) x C since C >= 2.
* The smallest timeout. W is at least 1 whatever T, so the hold can come as
  late as the (1 + GUARD_MAX_US + 1) = 122nd tick (a stop edge in the cycle
  of the first tick), and the release at (122 + INHIBIT_US) x C + 2. That
  is within (T + INHIBIT_US) x C when 122 x C + 2 <= T x C, i.e.
  T >= 122 + 2 / C. With C >= 2 the smallest such integer is 123 (at C = 2,
  T >= 123 exactly; at C = 400, T >= 122.005). So TIMEOUT_MIN_US =
  GUARD_MAX_US + 3 = 123 is the smallest storable timeout (a CONFIG write
  below it stores it, and the TIMEOUT_US parameter's range starts there),
  and for every storable T the wait limit W = T - 122 is at least 1 and the
  bound holds with no exception.
* COMMIT served from a flow hold (requested in ``FLOW_HOLD`` or
  ``FLOW_DONE``, access phase *a*): ``SEQ_FLOW_SWAP`` in a + 1, ACTIVE and
  FLOW_ACTIVE updated in a + 2, COMMIT_DONE visible in a + 3. The clock
  stays held by the flow hold; if the new settings end it, ``ps2_clk_oe_o``
  is 0 in a + 5. Requested in the FLOW job's ``SEQ_INHIBIT``, the commit
  waits for that inhibit's end: ACTIVE updated by a + INHIBIT_US x C + 2,
  the release (if any) by a + INHIBIT_US x C + 5. Both are within
  (T + INHIBIT_US) x C for every storable T; the target's end point for
  such a commit is ACTIVE updated, with the clock released when the new
  settings end the hold.
* A COMMIT that takes over a waiting FLOW job starts there: its bound is
  that of a COMMIT from ``SEQ_IDLE``.
* A COMMIT written while a transmit is queued or running misses the
  target: its job starts only at the end of that transfer, so from the
  COMMIT write it takes up to the transmit bound plus its own,
  (T + INHIBIT_US + TX_START_US + TX_FRAME_US + 3) x C +
  (T - 1 + INHIBIT_US) x C + 2 cycles: 7,760,802 cycles (19.4 ms) at the
  defaults, 16 times the target. The design does not meet the target in
  this case; it is a known issue. Software that needs the target writes
  COMMIT only with STATUS.TX_BUSY = 0.
* TRANSMIT: `Transmit bound`_.

Commit controller ports (``ps2_host_commit_ctrl``, inside the register file)
-------------------------------------------------------------------------------

================================= ===== ========================================
port                              dir   meaning
================================= ===== ========================================
``pclk``, ``presetn``             in    clock, reset
``us_tick``                       in    microsecond tick
``regs_commit_write``             in    COMMIT written (access-phase strobe)
``regs_commit_tx_write``          in    TX_DATA accepted (access-phase strobe)
``regs_commit_timeout_us[15:0]``  in    ACTIVE.TIMEOUT_US
``regs_commit_flow_en``           in    FLOW_ACTIVE.FLOW_EN
``regs_commit_flow_level[8:0]``   in    FLOW_ACTIVE.FLOW_LEVEL
``regs_commit_fifo_level[8:0]``   in    FIFO level (LEVEL), zero-extended
``rx_commit_boundary``            in    receiver boundary
``rx_commit_guard``               in    receiver post-stop guard
``tx_commit_end``                 in    transmitter done or error strobe
``commit_regs_hold``              out   clock hold request (``SEQ_INHIBIT``,
                                        ``SEQ_TX_START``, ``SEQ_FLOW_HOLD``,
                                        ``SEQ_FLOW_SWAP``, ``SEQ_FLOW_DONE``)
``commit_regs_swap``              out   swap strobe (``SEQ_SWAP``,
                                        ``SEQ_FLOW_SWAP``)
``commit_regs_done``              out   commit done strobe (``SEQ_RELEASE``,
                                        ``SEQ_FLOW_DONE``)
``commit_regs_tx_start``          out   transmit start strobe (``SEQ_TX_START``)
``commit_regs_commit_busy``       out   STATUS.COMMIT_BUSY
``commit_regs_tx_busy``           out   STATUS.TX_BUSY
``commit_regs_flow_hold``         out   STATUS.FLOW_HOLD
================================= ===== ========================================

Parameter: ``INHIBIT_US``. Every output is a decode of the state and job
flops (and the queue flags), so none depends on an input in the same cycle.

Register file ports (``ps2_host_apb_regs``)
-------------------------------------------

============================ ===== ================================================
port                         dir   meaning
============================ ===== ================================================
APB4 ports of the top level  --    as in `Ports`_
``frontend_line_status``     in    ``line_status_t`` (tick and levels)
``rx_regs_busy``             in    STATUS.RX_BUSY
``rx_regs_boundary``         in    to the commit controller
``rx_regs_guard``            in    to the commit controller
``parser_fifo_event``        in    ``event_strobe_t``, for IRQ ERROR
``fifo_regs_head``           in    ``ps2_event_t``
``fifo_regs_valid``          in    head valid
``fifo_regs_full``           in    full
``fifo_regs_level``          in    level, to STATUS, IRQ_LEVEL and the flow demand
``fifo_regs_overflow``       in    overflow strobe
``tx_regs_status``           in    ``tx_status_t``: done and error to the sequencer,
                                   IRQ and STATUS.TX_CAUSE
``regs_fifo_pop``            out   DATA read of a valid head (access phase)
``regs_fifo_flush``          out   CMD.FLUSH (access phase)
``regs_active_cfg``          out   ``ps2_config_t`` ACTIVE, from flops
``regs_frontend_req``        out   ``line_req_t`` {sequencer clock hold, 0}
``regs_rx_inhibit``          out   sequencer clock hold request or swap strobe
``regs_tx_request``          out   ``tx_request_t``: TX_DATA accepted (access phase)
``regs_tx_start``            out   transmit start strobe
``irq_o``                    out   interrupt
============================ ===== ================================================

Parameters: those of the top level except the transmit timing;
``SYNC_STAGES`` only feeds PARAM1. FLOW_ACTIVE stays inside the register
file: only the sequencer uses it.

Host-to-device transmit
=======================

Per "The PS/2 Mouse/Keyboard Protocol", host-to-device communication. The
frame transmitter (``ps2_host_frame_tx``) holds one byte, loaded by an
accepted TX_DATA write, and sends it when the line sequencer hands it the
line (`Line sequence (commit, transmit, flow hold)`_).

Transfer
--------

::

   clock pin  ‾‾\___ hold ____________/‾‾‾‾\__/‾‾\__/‾‾ .. \__/‾‾\__/‾‾‾\__/‾‾‾‾‾‾‾
   data pin   ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\______________X d0  X d1 .. X par X‾‾‾‾‾\___/‾‾‾‾‾‾‾
   device falls                             1     2         9   10    11
   sequencer  |WAIT_B|INHIBIT_US |TX_START|TX_RUN ...................................
   tx state   IDLE ..............|RTS 1 us|WAIT_CLOCK|BITS ........  |ACK|WAIT_IDLE|IDLE
   host sets                     data low  release   d0 at fall 1 ..   release   check
                                 (request  clock     parity at 9       data at 10 ack at 11
                                 to send)

1. The sequencer holds the clock for INHIBIT_US (``SEQ_INHIBIT``) and gives
   the start strobe (``SEQ_TX_START``).
2. ``TX_RTS``: the transmitter pulls the clock and the data low (request to
   send) until the next ``us_tick``, so data is low for about 1 us before the
   clock is released and the clock has been held at least INHIBIT_US
   (>= 100 us, the protocol's minimum).
3. ``TX_WAIT_CLOCK``: the clock is released; data stays low (the start bit,
   which the device reads as it takes the clock); the start timer runs.
4. ``TX_BITS``: in the ``clk_fall`` cycle of the device's falling edge k, the
   data request takes bit k: d0 at fall 1 .. d7 at fall 8, odd parity at
   fall 9 (1 when d0 .. d7 hold an even number of ones), and released data
   (the stop bit, 1) at fall 10. The request shows the new bit in the
   ``clk_fall`` cycle itself (decoded from the strobe, not registered), and
   ``ps2_data_oe_o`` follows one cycle later, while the clock is low; the
   device reads each bit at its rising edge. A fall in the cycle of an
   expiring tick is not taken. The frame timer is loaded at fall 1 (the load
   wins over a tick in that cycle).
5. ``TX_ACK``: at fall 11 the device must hold data low (acknowledge). The
   filtered data in that ``clk_fall`` cycle is sampled: 0 is ACK, 1 is NACK.
6. ``TX_WAIT_IDLE``: after the ACK the host waits until the filtered clock
   and data are both high (the device released both lines): done.

The transmitter sees only the filtered levels and strobes of the front end,
so a pulse on either line shorter than ACTIVE.GLITCH_LEN has no effect on a
transfer. It changes the data request only in a ``clk_fall`` cycle, at
``TX_RTS`` entry (clock held low by the host), and when it releases data at
an error; every other data change happens while the filtered clock is low.

States
------

================== ========================= ============= ====================
state              lines requested low       timer         leaves on
================== ========================= ============= ====================
``TX_IDLE``        none                      --            start strobe
``TX_RTS``         clock and data            --            next ``us_tick``
``TX_WAIT_CLOCK``  data                      TX_START_US   fall 1; timer: NO_CLOCK
``TX_BITS``        data when bit is 0        TX_FRAME_US   fall 10; timer: TIMEOUT
``TX_ACK``         none                      TX_FRAME_US   fall 11: ACK or NACK;
                                                           timer: TIMEOUT
``TX_WAIT_IDLE``   none                      TX_FRAME_US   both lines high: done;
                                                           timer: TIMEOUT
================== ========================= ============= ====================

Timer: one 16-bit down-counter, loaded with TX_START_US when
``TX_WAIT_CLOCK`` is entered and with TX_FRAME_US at fall 1, decremented on
each ``us_tick`` in the timed states. A tick that finds it at 0 ends the
transfer with the state's error, and wins over a ``clk_fall`` or an idle
line in the same cycle. So NO_CLOCK comes TX_START_US to TX_START_US + 1 us
after the clock release, and TIMEOUT TX_FRAME_US to TX_FRAME_US + 1 us after
fall 1. The protocol's 15 ms for the first clock counts from the start of
the hold, so a device inside it always passes TX_START_US.

Outcomes
--------

Every accepted byte ends in exactly one outcome. In the cycle after the
deciding cycle the state is ``TX_IDLE``, both requests are 0 (both pins
released one cycle later) and ``tx_regs_status`` carries a one-cycle strobe:

===== ============ ============ ===================================================
cause name         strobe       condition
===== ============ ============ ===================================================
--    done         ``done``     ACK at fall 11, then both lines high
1     NO_CLOCK     ``error``    no device falling edge within TX_START_US of the
                                clock release
2     TIMEOUT      ``error``    fall 1 to both lines high longer than TX_FRAME_US
3     NACK         ``error``    data high at fall 11
===== ============ ============ ===================================================

Cause 0 (NONE) is never reported with an error; it is STATUS.TX_CAUSE's
value after reset. The register file sets TX_DONE or TX_ERROR in IRQ_STATUS
the cycle after the strobe and keeps the error's cause in STATUS.TX_CAUSE
until the next error.

Receiver: ``tx_rx_inhibit`` is high in every state but ``TX_IDLE``, so the
receiver is held for the whole transfer, drops nothing (it has no frame in
progress after the inhibit) and re-arms as soon as the filtered clock is
high after the release: after a done both lines are already high, so the
device's reply (FA, FE, EE, ...) arrives as an ordinary event. After an
error the receiver re-arms the same way; a device that goes on clocking
after an aborted transfer can produce a framing error event.

Reset: an asynchronous reset mid-transfer returns the transmitter to
``TX_IDLE`` and the OE flops to 0, so both lines are released at once.

A transmit queued behind a COMMIT that clears ENABLE is still sent; the
receiver is then off and the reply is not queued.

Transmit bound
--------------

From the access phase of an accepted TX_DATA write with the sequencer idle,
T = ACTIVE.TIMEOUT_US, C = CLK_MHZ: IRQ_STATUS shows TX_DONE or
TX_ERROR within (T + INHIBIT_US + TX_START_US + TX_FRAME_US + 3) x C cycles
(18,203 us at the defaults). The terms: the hold starts by (T - 1) x C
(`Bounds`_), INHIBIT_US x C, one cycle of ``SEQ_TX_START``, ``TX_RTS`` up to
C, the start timer up to (TX_START_US + 1) x C, the frame timer up to
(TX_FRAME_US + 1) x C, then the strobe and the sticky bit, one cycle each.
It holds for every storable T (T >= 123). A transmit queued behind a commit
adds that commit's bound. A transmit served from a flow hold has no wait and
no inhibit of its own: requested in ``SEQ_FLOW_HOLD`` the terms before
``SEQ_TX_START`` shrink to one cycle, and requested in the FLOW job's
``SEQ_INHIBIT`` to the rest of that inhibit (at most INHIBIT_US x C + 1); a
transmit that takes over a waiting FLOW job has the bound from idle.

Transmitter ports (``ps2_host_frame_tx``)
-----------------------------------------

========================== ===== ==================================================
port                       dir   meaning
========================== ===== ==================================================
``pclk``, ``presetn``      in    clock, reset
``frontend_line_status``   in    ``line_status_t``: us_tick, clk_level, data_level,
                                 clk_fall
``regs_tx_request``        in    ``tx_request_t``: accepted TX_DATA write; loads the
                                 holding register
``regs_tx_start``          in    start strobe (sequencer ``SEQ_TX_START``)
``tx_frontend_req``        out   ``line_req_t``: clock low in ``TX_RTS``, data low
                                 per the table above
``tx_rx_inhibit``          out   state not ``TX_IDLE``
``tx_regs_status``         out   ``tx_status_t``: busy (state not ``TX_IDLE``), done
                                 and error strobes (registered), cause
========================== ===== ==================================================

Parameters: ``TX_START_US``, ``TX_FRAME_US``.

Bad input
=========

================================= =============================================
condition                         outcome
================================= =============================================
parity wrong (active sense)       error event PARITY with the byte; prefix
                                  flags and last make cleared
stop bit 0                        error event STOP with the byte; flags and last
                                  make cleared; re-arm after REARM_QUIET_US of
                                  high clock
start bit read as 1               error event START; re-arm after
                                  REARM_QUIET_US of high clock
frame stalls past the timeout     frame discarded; error event TIMEOUT; re-arm
                                  after REARM_QUIET_US of high clock
glitch shorter than GLITCH_LEN    filtered out, no effect
block holds the clock mid-frame   partial frame dropped; nothing emitted
FIFO full at a push               newest event dropped; OVERFLOW set
F0 before E0                      same event as E0 F0
DATA read when empty              VALID 0, no pop, no error
unmapped APB offset               PSLVERR, no effect, read data 0
write to a read-only register     ignored, no PSLVERR
COMMIT while one is pending       joins the pending one (`Requests and the
                                  queue`_)
out-of-range CONFIG, FLOW_CONFIG  clamped as the register tables say
or IRQ_LEVEL                      (TIMEOUT_US below 123 stores 123,
                                  FLOW_LEVEL 0 stores 1, above FIFO_DEPTH
                                  stores FIFO_DEPTH)
transmit: no device clock within  TX_ERROR, cause NO_CLOCK; lines released
TX_START_US
transmit: transfer over           TX_ERROR, cause TIMEOUT; lines released
TX_FRAME_US
transmit: data high at fall 11    TX_ERROR, cause NACK; lines released
TX_DATA while a transmit is       PSLVERR, no effect
queued or running, or ENABLE 0
forced hold due inside the        the hold waits for the guard's end; no byte
post-stop guard                   duplicated
FLOW_EN, LEVEL reaches FLOW_LEVEL the device is held from the first tick with
                                  the guard low; a frame the hold cuts is
                                  dropped and resent; device traffic never
                                  overflows the FIFO (`Largest safe
                                  FLOW_LEVEL`_)
level falls while a FLOW job      the job ends on the next tick without a
waits for its hold                hold
COMMIT or TRANSMIT during a flow  served from the held line, the clock held
hold                              without a gap; after a TRANSMIT the hold
                                  starts again if the level still demands it
COMMIT that clears FLOW_EN during the hold ends with the commit: clock
a flow hold                       released 3 cycles after ``SEQ_FLOW_DONE``
TRANSMIT while the FIFO is at or  the transfer runs; the reply waits in the
above FLOW_LEVEL (FLOW_EN)        device until the hold ends; no hang
reply or key with the FIFO full,  newest event dropped; OVERFLOW set (never a
FLOW_EN = 0                       loss without it)
reset during a flow hold          line released; FLOW_EN 0
================================= =============================================

Timing
======

400 MHz is 2.5 ns a cycle; at ASAP7's slow corner a 32-bit add stage is
about 1.1 ns. The RTL keeps counters at 16 bits or less, timers as
down-counters compared with zero or one, one compare or increment plus a
mux level per stage, registered APB read data, the FIFO head in a flop and
every output from a flop. The PS/2 inputs are asynchronous and go only into
synchronizers; the SDC says so with a false path and its reason.

The flow level compare (9 bits) is registered as ``flow_demand`` one cycle
after the FIFO level and FLOW_ACTIVE it compares (`Flow hold`_), so the
sequencer's next-state logic starts from flops only. The commit wait limit
W = T - 122 is one 16-bit subtract from the ACTIVE flop into the counter's
load mux; the TIMEOUT_US clamp is one 16-bit compare and a mux in front of
the shadow flop.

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
(in cycles: x CLK_MHZ; every storable  ``ps2_clk_oe_o`` is 0 with ACTIVE updated;
TIMEOUT_US, 123 .. 65535)              for a commit served from a flow hold, first
                                       cycle ACTIVE is updated (the clock then
                                       stays held or is released, `Bounds`_)
transmit outcome <= (TIMEOUT_US +      TX_DATA write access phase -> first cycle
INHIBIT_US + TX_START_US +             IRQ_STATUS shows TX_DONE or TX_ERROR
TX_FRAME_US + 3) x CLK_MHZ (this
specification's bound)
10,000 random frames with glitches     scoreboard over the whole run: count of
shorter than L: wrong or lost events,  wrong, lost and extra events
goal 0
FLOW_EN = 1, random runs with a reader scoreboard over the whole run: OVERFLOW
far slower than the device (device     never set; count of wrong, lost,
model buffering while held): zero      reordered and extra events; goal 0
OVERFLOW, zero wrong, lost or
reordered events
FLOW_EN = 1: commit and transmit       the commit and transmit targets above,
bounds met                             for every COMMIT and TRANSMIT of those
                                       runs, held or not
FLOW_EN = 1, sequencer idle: hold      filtered stop edge (``clk_fall``, max(L, 1)
starts <= (GUARD_MAX_US + 1) x         cycles after the synchronizer shows it)
CLK_MHZ + 2 cycles                     whose event brings LEVEL to FLOW_LEVEL ->
                                       first cycle ``ps2_clk_oe_o`` is 1
flow release 4 cycles after the pop,   DATA read access phase that brings LEVEL
never before INHIBIT_US of hold        below FLOW_LEVEL -> first cycle
                                       ``ps2_clk_oe_o`` is 0; hold start ->
                                       release >= INHIBIT_US x CLK_MHZ
====================================== ==========================================

The testbench polls STATUS with back-to-back reads, one setup phase every
two cycles, so each frame's latency is bracketed to within one cycle: the
last read that still shows EMPTY = 1 and the first that shows 0. The check
fails when a read whose setup phase is L + 4 or more cycles after the edge
still shows EMPTY = 1; the figure printed is the largest latency the reads
prove.

Integration guide
=================

What an engineer who puts ``ps2_host`` into a microcontroller needs: the
pins, the clock and reset, the files and parameters, the constraints and
the measured block, and the driver's side of the register map. Register
offsets and bits are those of `Register map`_; behaviour is that of the
chapters above.

Pin connection
--------------

Each PS/2 line is an open-drain wire with one pull-up, shared by host and
device; either side pulls it low, nobody drives it high. The block has a
separate input and output enable per line, meant for a bidirectional pad
used as an open-drain driver:

::

                                  +5 V (connector pin 4, also the device's supply)
                                    |
                                   [Rp]  pull-up, 1 .. 10 kOhm (4.7 kOhm typical)
   ps2_host          pad            |
                  +----------+      |      [Rs]                mini-DIN
   ps2_clk_oe_o ->| OE       |      |    series                 connector
         0 ------>| A        |------+----/\/\/----+----------o pin 5 CLK
   ps2_clk_i   <--| Y   (rx) |                    |
                  +----------+                  [ESD]  clamp to ground,
                                                  |     at the connector
                                                 GND
   ps2_data_oe_o, 0, ps2_data_i: the same, to pin 1 DATA; pin 3 ground.

==================================== ===========================================
block port                           pad connection
==================================== ===========================================
``ps2_clk_oe_o``, ``ps2_data_oe_o``  pad output enable: 1 turns the pull-down on
                                     (line low), 0 leaves the pad in high
                                     impedance (line pulled high)
(none)                               pad output value: tied to 0, so the pad can
                                     only pull low
``ps2_clk_i``, ``ps2_data_i``        pad receiver output; asynchronous,
                                     synchronized inside the block
                                     (`Synchronizers`_); a Schmitt-trigger input
                                     is preferred, so that the cable's slow RC
                                     edges give one clean transition
==================================== ===========================================

The OE ports come from flops and are 0 in reset, so the lines are released
from the first moment of reset. Never tie the pad's output value to 1 or
use a push-pull output: the device drives the same wire low.

Pull-ups. "The PS/2 Mouse/Keyboard Protocol" (electrical interface) gives
the lines as open collector with pull-up resistors to +5 V (4.5 to 5.5 V,
at most 275 mA for the device). The PC interface's usual logic levels are a
driven low of at most 0.5 V, a receiver low up to 0.8 V and a receiver high
from 2.0 V. Hosts use pull-ups of 1 to 10 kOhm; 4.7 kOhm is the usual middle
choice. Size them on two limits:

* Sink current: the pad must hold the line at 0.5 V or less against the
  pull-up: (5.5 - 0.5) V / Rp is 5 mA at 1 kOhm, 1.1 mA at 4.7 kOhm, 0.5 mA
  at 10 kOhm. Check the pad's output-low current at that voltage.
* Rise time: Rp with the cable and input capacitance (a few hundred pF)
  gives about 1.5 us at 4.7 kOhm and 300 pF, 3 us at 10 kOhm. The shortest
  clock phase is 30 us and data changes at least 5 us before a clock edge,
  so stay at or below about 4.7 kOhm on long or curled cables.

Voltage. The connector's lines are pulled to +5 V. An ASAP7 core, and most
low-voltage I/O, cannot take that at its pins. Either the pad is 5 V
tolerant as an open-drain output and receiver (fail-safe, no clamp diode
to its own supply), or a level shifter sits between the pad and the
connector: an open-drain bidirectional translator (a pass transistor with
pull-ups on both sides, or a dedicated open-drain translator) keeps the
wired-AND behaviour on both sides. Whatever is chosen, the pad's receiver
must see the device's 0.5 V low as a 0 and the pulled-up high as a 1.

Protection is the integrator's: the connector is user-accessible and
hot-plugged in practice. Put ESD clamps (a TVS array) on CLK, DATA and
+5 V at the connector; a series resistor of some tens of ohms between the
clamp and the pad limits the pad's current during a strike (keep it small:
it adds to the low level, Rs x 5 mA is 0.5 V at 100 ohms and 1 kOhm
pull-up); a current limit or resettable fuse on the +5 V pin protects the
board when a device or cable shorts. None of this is inside the block.

Clock and reset
---------------

``pclk`` is the block's only clock; the PS/2 clock is sampled as data.
``CLK_MHZ`` must be ``pclk`` in MHz, an integer from 2 to 1000; every time
the block keeps (timeout, inhibit, quiet line, guard, transmit timers) is a
count of microsecond ticks, so those times do not change with the clock
rate. What does change:

================== ================================ ===========================
item               rule                             at 400 / 100 / 10 / 2 MHz
================== ================================ ===========================
microsecond tick   one pulse every CLK_MHZ cycles,  9 / 7 / 4 / 1 bits
                   ``$clog2(CLK_MHZ)``-bit
                   prescaler
tick accuracy      pclk / CLK_MHZ: a 399.5 MHz      exact when pclk is an
                   clock run at CLK_MHZ = 400 makes integer number of MHz
                   every time 0.1 % long
glitch filter      GLITCH_LEN cycles, 0 ..          255 cycles last
                   GLITCH_MAX                       0.64 / 2.55 / 25.5 /
                                                    127.5 us
event latency      max(L, 1) + 3 cycles             in ns: x 2.5 / 10 / 100 /
                                                    500
SYNC_STAGES        flops per synchronizer; each     2 is the default; a third
                   adds one cycle                   stage for margin at
                                                    400 MHz if the library's
                                                    flop MTBF asks for it
================== ================================ ===========================

The filter must stay well below the protocol's shortest phase: the clock is
low or high for 30 to 50 us, and data is stable 5 us around each edge.
Keep GLITCH_LEN / CLK_MHZ at a few microseconds at most. At low clock rates
GLITCH_MAX limits this: GLITCH_LEN resets to GLITCH_MAX, so set GLITCH_MAX
itself to a safe length (at 2 MHz, GLITCH_MAX = 10 is a 5 us filter; the
default 255 would be 127.5 us and would swallow clock phases).

Reset. ``presetn`` is active low; assert it asynchronously at any time,
deassert it synchronously to ``pclk``, from the SoC's reset synchronizer.
Every control flop of the block resets asynchronously (FIFO storage is not
reset and needs no reset); the constraints time ``presetn`` as an input
with the APB delay, so a deassertion that is not synchronous to ``pclk``
breaks the recovery and removal checks of those flops.

::

   pclk       _/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_
   presetn    ‾‾‾‾‾\_______________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾
                   ^ any time               ^ after a pclk edge
   *_oe_o     XXXXX\____________________________________  0 from the assertion on
   ACTIVE     old  | reset values: ENABLE = 0, port disabled until a COMMIT

In reset both lines are released, so a device may go on sending; its bytes
are not taken (the receiver is off until ENABLE is committed). A keyboard's
power-on self-test result (AA) is therefore usually lost: software resets
the device after enabling the port (`Keyboard bring-up`_) instead of
waiting for it. A reset while the device is mid-byte is harmless: the
COMMIT that enables the port holds the clock low, and the device starts its
byte again.

Files, parameters and constraints
---------------------------------

``rtl/ps2_host/ps2_host.f`` lists the RTL in compile order, paths from the
repository root, package first: ``ps2_host_pkg``, ``ps2_host_sync_cell``,
``ps2_host_line_frontend``, ``ps2_host_frame_rx``, ``ps2_host_set2_parser``,
``ps2_host_ram_1w1r``, ``ps2_host_event_fifo``, ``ps2_host_commit_ctrl``,
``ps2_host_apb_regs``, ``ps2_host_frame_tx``, ``ps2_host`` (the top). Only
the package must come first; the modules may follow in any order. There are
no include files, macros or ``ifdef`` switches. The bound checkers in
``sva/ps2_host/`` are for simulation only: add them to a simulation's file
list and each attaches itself with its ``bind``; never synthesize them.

Two wrappers are the places to put technology cells: ``ps2_host_sync_cell``
(a foundry synchronizer cell with the same ports can replace its body) and
``ps2_host_ram_1w1r`` (flops; at most 256 x 13 = 3,328 bits, so it stays in
flops at every legal depth).

Parameters (`Parameters`_ gives the meaning; an illegal value stops
elaboration with ``$fatal``):

================== ======= ============== =====================================
parameter          default legal          integrator's note
================== ======= ============== =====================================
``CLK_MHZ``        400     2 .. 1000      ``pclk`` in MHz, an integer
``FIFO_DEPTH``     16      2 .. 256,      events held while software is late;
                           power of two   also the largest FLOW_LEVEL
``GLITCH_MAX``     255     0 .. 255       largest filter and its reset value,
                                          in cycles (see above)
``TIMEOUT_US``     1000    123 .. 65535   reset value of CONFIG.TIMEOUT_US;
                                          see the note below
``INHIBIT_US``     200     100 .. 65535   hold of every commit and transmit
``SYNC_STAGES``    2       2 .. 8         synchronizer depth
``APB_ADDR_WIDTH`` 12      6 .. 32        width of ``paddr``; see below
``TX_START_US``    15000   1000 .. 65535  the protocol's 15 ms for the first
                                          device clock
``TX_FRAME_US``    2000    1000 .. 65535  the protocol's 2 ms for the transfer
================== ======= ============== =====================================

Timeout. The timeout runs from a frame's start edge to its stop edge, ten
clock periods: 800 us at the reference article's 12.5 kHz, but 1,000 us at
the protocol's slowest clock, 10 kHz ("The PS/2 Mouse/Keyboard Protocol",
communication). The default 1000 us has no margin for such a device; write
CONFIG.TIMEOUT_US = 1500 if slow devices must work. A longer timeout only
delays the discarding of a stalled frame and lengthens the commit and
transmit bounds by the same amount.

APB. Every ``paddr`` bit above bit 1 is decoded: offsets 0x00C and 0x03C up
to the top of the ``APB_ADDR_WIDTH`` space answer PSLVERR. Give the block
the offset inside its window (the interconnect decodes the base and drives
``psel``), with ``APB_ADDR_WIDTH`` the window's width: 12 for a 4 KiB slot.
``pprot`` is ignored, so privilege or security filtering, if wanted, is the
interconnect's. ``pready`` is 1 in every access phase (no wait states).
PSLVERR also answers a refused TX_DATA write (`TX_DATA`_); a CPU that takes
a bus fault on PSLVERR must check STATUS before writing TX_DATA (the driver
below does). A DATA read pops an event: keep DATA out of debugger memory
views and out of speculative or prefetching read paths.

Constraints (``flow/ps2_host/constraint.sdc``), at the default 400 MHz:

======================== ============== =======================================
constraint               value          reason
======================== ============== =======================================
clock ``pclk``           2,500 ps       400 MHz, the family's clock
clock uncertainty        setup 50 ps,   jitter and skew estimate; hold sees no
                         hold 20 ps     cycle-to-cycle jitter
input delay              max 500 ps     on the APB inputs and ``presetn``: the
                         (20 %), min 0  SoC's APB fabric and reset synchronizer
                                        have the other 80 %; min 0 credits the
                                        fabric's shortest path with no delay
output delay             max 500 ps     on every output (``prdata``,
                         (20 %), min    ``pready``, ``pslverr``, ``irq_o``, both
                         -25 ps         ``ps2_*_oe_o``), each from a flop; min
                                        is minus the receiving flop's hold
                                        (ASAP7 RVT fast-corner DFF D-pin hold
                                        at most 22.7 ps at slews to 80 ps)
driving cell             ASAP7 BUFx2    ``BUFx2_ASAP7_75t_R`` on every input
                                        but ``pclk``, the PS/2 pins included
output load              4 fF           on every output: a few gate inputs and
                                        their wire
PS/2 inputs              500 ps input   ``ps2_clk_i`` and ``ps2_data_i`` are
                         delay, and a   asynchronous and enter only through the
                         false path     synchronizer cells: there is no timing
                         from them      relation to check. The delay keeps the
                                        ports constrained like every other; the
                                        false path removes the check
======================== ============== =======================================

In the SoC's constraints keep that false path ending at the first flop of
each ``ps2_host_sync_cell`` and nowhere else, keep
the synchronizer flops together (no retiming, no logic between them), and
give the pad paths of ``ps2_*_oe_o`` the budget of any slow pad output: the
protocol acts on microseconds, so their delay is uncritical but must not be
left unconstrained by accident. At another clock rate, set ``clk_period``
in the SDC to match; the maximum port delays follow as 20 % of it.

The block as measured (``make pnr BLOCK=ps2_host``: the stock OpenROAD flow
on ASAP7 at the default parameters and the constraints above, routed and
extracted, then the sign-off check; worst slack per corner; the flow took
about 45 minutes on a loaded 8-core machine):

============================ ==================================================
item                         figure
============================ ==================================================
standard cells               4,257 after routing (594 flops, 51 clock buffers
                             and 16 clock inverters, 515 timing-repair
                             buffers, most of them hold buffers on the APB
                             inputs' minimum delay, 399 tie cells, 296 tap
                             cells), besides 4,598 filler cells; 3,225 after
                             synthesis
cell area                    528.2 um^2 after routing (sequential 222.3), 52 %
                             of the core; 467.8 um^2 after synthesis
routing                      3,984 signal nets, every one routed; 0
                             detailed-route DRC violations
setup slack, WC / BC         +1,439.2 ps / +1,725.8 ps (at 2,500 ps)
hold slack, WC / BC          +36.8 ps / +4.8 ps, on a synchronizer
                             flop-to-flop path
============================ ==================================================

Software
--------

Register names, offsets and bits as in `Register map`_, written out for C:

::

   #define PS2_ID           0x000u   /* RO  0x50320100                      */
   #define PS2_PARAM0       0x004u   /* RO  [15:0] CLK_MHZ, [31:16] DEPTH    */
   #define PS2_PARAM1       0x008u   /* RO  [7:0] GLITCH_MAX, [11:8] SYNC,
                                        [31:16] INHIBIT_US                  */
   #define PS2_CONFIG       0x010u   /* RW  shadow configuration            */
   #define PS2_ACTIVE       0x014u   /* RO  active configuration            */
   #define PS2_CMD          0x018u   /* WO                                  */
   #define PS2_STATUS       0x01Cu   /* RO                                  */
   #define PS2_IRQ_STATUS   0x020u   /* W1C [4:0], RO [5]                   */
   #define PS2_IRQ_ENABLE   0x024u   /* RW  written directly                */
   #define PS2_IRQ_LEVEL    0x028u   /* RW  [8:0]                           */
   #define PS2_DATA         0x02Cu   /* RO  a read pops                     */
   #define PS2_TX_DATA      0x030u   /* WO  [7:0]                           */
   #define PS2_FLOW_CONFIG  0x034u   /* RW  shadow flow control             */
   #define PS2_FLOW_ACTIVE  0x038u   /* RO  active flow control             */

   #define CFG_ENABLE           (1u << 0)
   #define CFG_PARITY_ODD       (0u << 1)
   #define CFG_PARITY_EVEN      (1u << 1)
   #define CFG_PARITY_IGNORE    (2u << 1)
   #define CFG_SUPPRESS         (1u << 3)
   #define CFG_RAW              (1u << 4)
   #define CFG_GLITCH_LEN(n)    ((uint32_t)(n) << 8)     /* cycles, 8 bits */
   #define CFG_TIMEOUT_US(t)    ((uint32_t)(t) << 16)    /* 123 .. 65535   */

   #define CMD_COMMIT           (1u << 0)
   #define CMD_FLUSH            (1u << 1)

   #define ST_EMPTY             (1u << 0)
   #define ST_FULL              (1u << 1)
   #define ST_RX_BUSY           (1u << 2)
   #define ST_COMMIT_BUSY       (1u << 3)
   #define ST_TX_BUSY           (1u << 4)
   #define ST_INHIBIT           (1u << 5)
   #define ST_CLK_LEVEL         (1u << 6)
   #define ST_DATA_LEVEL        (1u << 7)
   #define ST_TX_CAUSE(s)       (((s) >> 8) & 3u)  /* 1 NO_CLOCK, 2 TIMEOUT,
                                                      3 NACK               */
   #define ST_FLOW_HOLD         (1u << 10)
   #define ST_LEVEL(s)          (((s) >> 16) & 0x1FFu)

   #define IRQ_OVERFLOW         (1u << 0)
   #define IRQ_ERROR            (1u << 1)
   #define IRQ_COMMIT_DONE      (1u << 2)
   #define IRQ_TX_DONE          (1u << 3)
   #define IRQ_TX_ERROR         (1u << 4)
   #define IRQ_FIFO_LEVEL       (1u << 5)     /* level, not sticky */
   #define IRQ_STICKY           0x1Fu

   #define DATA_VALID           (1u << 31)
   #define EV_ERROR             (1u << 12)
   #define EV_CAUSE(w)          (((w) >> 10) & 3u) /* 0 PARITY, 1 STOP,
                                                      2 TIMEOUT, 3 START  */
   #define EV_BREAK             (1u << 9)
   #define EV_EXTENDED          (1u << 8)
   #define EV_CODE(w)           ((w) & 0xFFu)

   #define FLOW_EN              (1u << 0)
   #define FLOW_LEVEL(n)        ((uint32_t)(n) << 16)    /* 1 .. FIFO_DEPTH */

Bring-up
~~~~~~~~

After reset the port is disabled and every interrupt is off (IRQ_ENABLE
resets to 0). Every line or decode setting goes through CONFIG (and
FLOW_CONFIG) and a COMMIT; IRQ_ENABLE and IRQ_LEVEL act at once.

::

   int ps2_configure(uint32_t config, uint32_t flow)
   {
       if (rd(PS2_ID) != 0x50320100u)
           return -ENODEV;
       wr(PS2_CONFIG, config);            /* e.g. CFG_ENABLE | CFG_GLITCH_LEN(200)
                                             | CFG_TIMEOUT_US(1000)            */
       wr(PS2_FLOW_CONFIG, flow);         /* 0, or FLOW_EN | FLOW_LEVEL(n)    */
       /* CONFIG reads back clamped: what the commit will install.          */
       wr(PS2_IRQ_STATUS, IRQ_COMMIT_DONE);
       wr(PS2_CMD, CMD_COMMIT);
       /* Done within TIMEOUT_US + INHIBIT_US of the write (1.2 ms at the
          defaults) when no transmit is queued or running; behind a
          transmit up to 19.4 ms (Bounds). Poll, or take COMMIT_DONE.    */
       while (!(rd(PS2_IRQ_STATUS) & IRQ_COMMIT_DONE))
           ;
       wr(PS2_IRQ_STATUS, IRQ_COMMIT_DONE);
       return rd(PS2_ACTIVE) == rd(PS2_CONFIG) ? 0 : -EIO;
   }

   void ps2_start(void)
   {
       wr(PS2_IRQ_STATUS, IRQ_STICKY);    /* start from clear sticky bits     */
       wr(PS2_IRQ_LEVEL, 1);              /* interrupt while not empty        */
       wr(PS2_IRQ_ENABLE, IRQ_FIFO_LEVEL | IRQ_OVERFLOW | IRQ_ERROR);
   }

A COMMIT may be written at any time, keys pressed or not: it waits for a
frame boundary, holds the clock low INHIBIT_US, swaps and releases; a
second COMMIT before the first is done joins it, and the swap takes the
CONFIG values of its own cycle. Write every field first, then COMMIT once.

Reading events
~~~~~~~~~~~~~~

``irq_o`` is a level: the OR of IRQ_STATUS AND IRQ_ENABLE, from a flop.
FIFO_LEVEL is itself a level (FIFO level >= IRQ_LEVEL), so it stays high
until the FIFO is read below the threshold, and no event is missed between
the last read and the return from the handler.

::

   void ps2_isr(void)
   {
       uint32_t irq = rd(PS2_IRQ_STATUS);
       wr(PS2_IRQ_STATUS, irq & (IRQ_OVERFLOW | IRQ_ERROR));
                                               /* W1C what was seen; a source
                                                  that fires again stays set */
       for (;;) {
           uint32_t w = rd(PS2_DATA);          /* reads and pops in one access */
           if (!(w & DATA_VALID))
               break;                          /* empty: VALID 0, nothing popped */
           if (w & EV_ERROR)
               ps2_rx_error(EV_CAUSE(w), EV_CODE(w));
           else if (cmd_pending && is_reply(EV_CODE(w)))
               reply_put(EV_CODE(w));          /* FA, FE, EE, AA, FC, 00; a
                                                  mouse before F4: any byte  */
           else
               key_event(EV_CODE(w), (w & EV_EXTENDED) != 0, (w & EV_BREAK) != 0);
       }
       if (irq & IRQ_OVERFLOW)
           ps2_overflow();                     /* events were dropped        */
   }

A reply byte is a code like any other (`Set 2 prefix parser`_): it arrives
with BREAK and EXTENDED as the prefix flags left them, so compare
``EV_CODE`` only. In set 2 the response bytes (00, AA, EE, FA, FC, FD, FE,
FF) are no key's make code; in raw mode every value is possible (see the
mouse below). STATUS.LEVEL gives the fill at any time; a batch reader may
read LEVEL once and then pop that many DATA words.

Overflow and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~

With FLOW_EN = 0 (the reset value) a full FIFO drops the newest event and
sets OVERFLOW. Events after the drop are intact, but the lost ones may
include a break or a prefix, so the driver cannot trust its table of
pressed keys: release every key it holds as pressed and carry on (or reset
the keyboard). OVERFLOW and ERROR are set even for an event that was itself
dropped.

With FLOW_EN = 1 the block holds the device off (clock low) while the FIFO
level is at or above FLOW_LEVEL; the device buffers what it has to send and
sends it after the release. Device traffic then never overflows the FIFO
(`Largest safe FLOW_LEVEL`_), at any FLOW_LEVEL up to FIFO_DEPTH.

::

   /* Hold the keyboard when 12 of 16 events wait; interrupt from 4. */
   ps2_configure(CFG_ENABLE | CFG_GLITCH_LEN(200) | CFG_TIMEOUT_US(1000),
                 FLOW_EN | FLOW_LEVEL(12));
   wr(PS2_IRQ_LEVEL, 4);

* Keep IRQ_LEVEL below FLOW_LEVEL, so the interrupt comes before the hold.
* The device's own buffer is finite: a keyboard keeps about 16 bytes and
  then reports an overrun (00 in set 2), which arrives as an ordinary
  event. A hold is only as lossless as the software's reading is prompt
  on the scale of the device's buffer.
* A command sent while the FIFO is at or above FLOW_LEVEL is transmitted,
  but its reply waits in the device until the hold ends: a driver that
  waits for a reply must keep reading DATA.
* STATUS.FLOW_HOLD shows the hold; STATUS.INHIBIT shows any clock hold.

Sending a command
~~~~~~~~~~~~~~~~~

One byte is queued at most, and only while the port is enabled; a TX_DATA
write otherwise gets PSLVERR. The transfer waits for a frame boundary,
holds the clock INHIBIT_US, sends the byte (odd parity, always), checks the
device's acknowledge and waits for both lines high. The device's reply
then arrives as an event.

::

   /* One attempt. 0: acknowledged; 1 NO_CLOCK, 2 TIMEOUT, 3 NACK;
      -EPERM: the port is disabled. Polls TX_DONE and TX_ERROR; a driver
      that takes them as interrupts enables them and waits for its handler. */
   int ps2_send(uint8_t byte)
   {
       if (!(rd(PS2_ACTIVE) & CFG_ENABLE))
           return -EPERM;                    /* TX_DATA would get PSLVERR */
       while (rd(PS2_STATUS) & ST_TX_BUSY)
           ;                                 /* a byte is queued or running */
       wr(PS2_IRQ_STATUS, IRQ_TX_DONE | IRQ_TX_ERROR);
       wr(PS2_TX_DATA, byte);
       /* Outcome within TIMEOUT_US + INHIBIT_US + TX_START_US + TX_FRAME_US:
          18.2 ms at the defaults; 1.5 to about 12 ms for a present device,
          which looks for a request to send every 10 ms at most.          */
       uint32_t irq;
       while (!((irq = rd(PS2_IRQ_STATUS)) & (IRQ_TX_DONE | IRQ_TX_ERROR)))
           ;
       wr(PS2_IRQ_STATUS, irq & (IRQ_TX_DONE | IRQ_TX_ERROR));
       if (irq & IRQ_TX_ERROR)
           return (int)ST_TX_CAUSE(rd(PS2_STATUS));
       return 0;
   }

   /* Send a byte and collect its n reply bytes within wait_ms (the ISR
      hands reply bytes to reply_put while cmd_pending is set); FE asks for
      the byte again. */
   int ps2_command(uint8_t byte, uint8_t *reply, int n, unsigned wait_ms)
   {
       int rc = -EIO;
       for (int attempt = 0; attempt < 3; attempt++) {
           reply_flush();
           cmd_pending = 1;
           int tx = ps2_send(byte);
           if (tx < 0)
               { rc = tx; break; }           /* port disabled */
           if (tx == 1)
               { delay_ms(20); continue; }   /* NO_CLOCK: absent or busy */
           if (tx > 0)
               continue;                     /* TIMEOUT or NACK: send again */
           int got = reply_get(reply, n, wait_ms);
           if (got >= 1 && reply[0] == 0xFE)
               continue;                     /* resend request */
           rc = (got == n) ? 0 : -ETIMEDOUT;
           break;
       }
       cmd_pending = 0;
       return rc;
   }

A command with an argument is two calls, each acknowledged with FA. A
device answers within 20 ms, except for the self-test after a reset.

Keyboard bring-up
~~~~~~~~~~~~~~~~~

Command bytes and replies as "The PS/2 Mouse/Keyboard Protocol" gives them
(the top-level test's keyboard bring-up sends these commands and more):

============= ================== ==============================================
host sends    keyboard replies   meaning
============= ================== ==============================================
FF            FA, then AA        reset; AA after the self-test (hundreds of
                                 ms); FC instead of AA is a failed self-test
ED, then LEDs FA, FA             LEDs: bit 0 Scroll, 1 Num, 2 Caps Lock
F3, then rate FA, FA             typematic: bits 4:0 repeat rate (0 fastest,
                                 30 per s), bits 6:5 delay 250 .. 1000 ms
F4            FA                 enable scanning
============= ================== ==============================================

::

   uint8_t r[2];
   ps2_configure(CFG_ENABLE | CFG_GLITCH_LEN(200) | CFG_TIMEOUT_US(1000), 0);
   ps2_start();
   if (ps2_command(0xFF, r, 2, 1000) || r[0] != 0xFA)  return -ENODEV;
   if (r[1] != 0xAA)                                   return -EIO;  /* FC: failed */
   ps2_command(0xED, r, 1, 20);  ps2_command(0x02, r, 1, 20);  /* Num Lock on */
   ps2_command(0xF3, r, 1, 20);  ps2_command(0x20, r, 1, 20);  /* 500 ms, 30/s */
   /* optional: CFG_SUPPRESS drops the make codes of typematic repeats     */

Keys then arrive as one event each: make ``{0, 0, 0, ext, code}``, break
``{0, 0, 1, ext, code}``; END released is ``CODE`` 69 with BREAK and
EXTENDED set. Pause (E1 14 77 E1 F0 14 F0 77) passes through as codes, for
software to match.

Mouse bring-up (raw mode)
~~~~~~~~~~~~~~~~~~~~~~~~~

A mouse's bytes are not scan codes: set CONFIG.RAW, so that every good byte
is an event as it is (no prefixes, no suppression).

::

   uint8_t r[3];
   ps2_configure(CFG_ENABLE | CFG_RAW | CFG_GLITCH_LEN(200) | CFG_TIMEOUT_US(1000), 0);
   ps2_start();
   ps2_command(0xFF, r, 3, 1000);         /* FA AA 00: self-test passed, ID 0 */
   ps2_command(0xF4, r, 1, 20);           /* FA: stream packets from now on   */

   /* Then 3-byte packets:
      byte 0: bit 7 Y overflow, 6 X overflow, 5 Y sign, 4 X sign,
              bit 3 always 1, bit 2 middle, 1 right, 0 left button
      byte 1: X movement, byte 2: Y movement (9-bit two's complement with
              the sign bits)                                               */
   void mouse_byte(uint8_t b)
   {
       if (pos == 0 && !(b & 0x08))
           return;                        /* not a first byte: resynchronize */
       pkt[pos++] = b;
       if (pos == 3) { mouse_packet(pkt); pos = 0; }
   }

In raw mode a movement byte can take any value, FA included, so a reply
cannot be told from packet data by value. Before any other command to a
streaming mouse send F5 (disable reporting), read DATA until the FA arrives
and a packet time has passed with nothing more, then send the command, and
F4 again at the end. After any receive error event, drop the partial packet
(``pos = 0``).

Error handling
--------------

Receive errors arrive in the event stream, in order, with ERROR = 1 and
IRQ_STATUS.ERROR set. Each clears the parser's prefix flags and its last
make, so the byte that failed is lost and a prefix before it is forgotten.

===== ========= ================================== ============================
CAUSE name      what happened                      what the driver does
===== ========= ================================== ============================
0     PARITY    the device's byte arrived with the keyboard: count it; a lost
                wrong parity for the active sense  byte may have been a break,
                (noise, a wrong PARITY setting);   so on repeated errors release
                CODE is the received byte          every held key or reset the
                                                   keyboard. Mouse: drop the
                                                   partial packet
1     STOP      stop bit read as 0: framing lost   as PARITY; the receiver
                (noise, a glitch longer than       re-arms after 52 us of high
                GLITCH_LEN); CODE is the byte      clock, in time for the
                                                   device's next byte
2     TIMEOUT   a frame did not finish within      read STATUS.CLK_LEVEL: low
                TIMEOUT_US of its start (device    for long is a wiring fault
                unplugged mid-frame, clock stuck   or an absent device; else as
                low); CODE 0                       PARITY. A device plugged in
                                                   later sends AA: run the
                                                   bring-up again on an AA
3     START     a falling clock edge with data     noise on the clock line;
                high: not a frame start; CODE 0    frequent STARTs ask for a
                                                   longer GLITCH_LEN (commit)
--    OVERFLOW  FIFO full, newest event dropped    drain, clear, release held
      (IRQ)     (FLOW_EN = 0)                      keys; read faster, raise
                                                   IRQ priority or set FLOW_EN
===== ========= ================================== ============================

A keyboard answers a byte it received badly with FE (resend); the host may
likewise send FE to a keyboard to ask for its last byte again after a
PARITY or STOP error, but only when no command is outstanding. The
receiver drops a frame that the block's own clock hold cuts (a COMMIT, a
transmit, a flow hold) without any event: the device resends it whole.
A device that resends the whole chunk instead ("The PS/2 Mouse/Keyboard
Protocol", communication) repeats the codes of that chunk already taken
when a hold cuts a later byte of it (Print Screen, Pause, a mouse packet);
prefixes are idempotent, so every other key arrives once.

Transmit outcomes (IRQ_STATUS.TX_DONE or TX_ERROR, with STATUS.TX_CAUSE
kept until the next error):

============ ====================================== ===========================
outcome      meaning                                what the driver does
============ ====================================== ===========================
TX_DONE      the device clocked the byte in,        wait for the reply (FA; on
             acknowledged it and released both      FE send the byte again)
             lines
NO_CLOCK (1) no device clock within TX_START_US     no device, or one busy in
             after the request to send              its self-test: retry after
                                                    some ms; after a few tries
                                                    report no device
TIMEOUT (2)  the device started clocking but the    send the byte again; the
             transfer took over TX_FRAME_US         device may send FE first
NACK (3)     the device did not pull data low at    send the byte again
             the acknowledge clock
PSLVERR      TX_DATA written while a byte was       a driver error: check
             queued or running, or with the port    STATUS.TX_BUSY and
             disabled; nothing was sent             ACTIVE.ENABLE first
============ ====================================== ===========================

After a transmit error both lines are released at once and the receiver
re-arms on a high clock; a device that goes on clocking the aborted
transfer can then make one START or STOP error event. A driver that has
just seen TX_ERROR discards receive error events of the next few
milliseconds.

Verification
============

Unit tests (``tests/ps2_host/unit/<unit>/``) and the top-level testbench
(``tests/ps2_host/top/``) are written from this specification, not from the RTL;
expected values come from reference models. All run under Verilator with
assertions on, fixed seeds, random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``) and a cycle watchdog. Bound checker modules in
``sva/`` carry the assertions: APB protocol, FIFO invariants, OE only under
a sequencer hold or transmit, no receiver or parser strobe while held,
legal states, at most one receiver strobe per frame, the host changing data
only while the filtered clock is low, data OE only during a transfer, one
outcome per accepted byte, lines released in every idle state.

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
                                 arming after each cause and after reset,
                                 start edge swept cycle by cycle across the
                                 re-arm point; frames 55 to 60 us after an
                                 error; boundary still at LINE_QUIET_US
parser                           reference sequences; both prefix orders;
                                 repeated prefixes; E1 and response bytes;
                                 suppression on and off, interleaved keys;
                                 error between prefix and code; raw mode
FIFO                             fill, overflow, push and pop at full and at
                                 empty, flush, random against a queue model
register file                    every register, random strobes, unmapped
                                 offsets, W1C, DATA on empty, clamps
sequencer                        commit at idle; boundary late; no boundary
                                 before the limit; coalesced COMMITs; FIFO full;
                                 COMMIT then TRANSMIT and the reverse; COMMIT
                                 joining while a TRANSMIT waits; TX_DATA busy
                                 and disabled; forced hold at every offset
                                 around a stop edge; bound at the default and
                                 at the smallest storable timeout (123; writes
                                 of 0, 122, 123)
flow control                     FLOW_CONFIG / FLOW_ACTIVE reset, strobes,
                                 clamps (0, 1, FIFO_DEPTH, above); swap with
                                 CONFIG; STATUS.FLOW_HOLD; hold start at the
                                 boundary and forced, at every offset around a
                                 stop edge; release exactly 4 cycles after the
                                 pop and not before INHIBIT_US; level falling
                                 while the FLOW job waits; COMMIT and TRANSMIT
                                 taking over a waiting FLOW job; COMMIT and
                                 TRANSMIT in the FLOW job's INHIBIT (both
                                 orders, both waiting) and in FLOW_HOLD;
                                 COMMIT clearing FLOW_EN, raising and lowering
                                 FLOW_LEVEL; TRANSMIT from the hold and the
                                 hold's return; FLUSH and reset during a hold;
                                 FLOW_LEVEL 1 and FIFO_DEPTH at depth 16 and 2
transmitter                      every byte value; device clock at 10 and 16.7
                                 kHz; NACK; no clock; stall past TX_FRAME_US;
                                 glitches on both lines; reset at every bit;
                                 lines released after each outcome
top level                        reference sequences Z X O P E N and INSERT ..
                                 PAGE DOWN; typematic A; every bad-input outcome;
                                 commit during a frame (boundary and forced);
                                 glitch length change mid-burst; reset
                                 mid-byte; 10,000 random frames with glitches;
                                 sigrok-cli ps2 decode of the line trace;
                                 keyboard and mouse bring-up with replies; each
                                 transmit error; transmit during a device frame;
                                 forced hold across the post-stop window;
                                 random runs with transmits, timeouts, FLUSH
                                 and resets; FLOW_EN random runs with a slow
                                 reader (zero OVERFLOW, no wrong, lost or
                                 reordered event), with commits and transmits
                                 during holds; no gap in ``ps2_clk_oe_o``
                                 while a held COMMIT or TRANSMIT is served
================================ ===============================================

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof per unit (``sva/ps2_host/formal/``,
one ``.sby`` each, in parallel under ``make -j``). Each binds a property
module into the unit: immediate assertions over the unit's signals and
registered history, a model written from this specification, assumptions
for the environment only, and the unit's internal state tied to the model
(the invariants that close the induction). Every input not named as
environment is free in every cycle, and reset may come in any cycle. A
proof passes only as a full proof, base case and induction step at the
depth given; an undecided proof fails the target. None is a bounded check.

============= ============= ============================================ ====================== ======== == ======
proof         unit          properties                                   parameters used        engine   k  result
============= ============= ============================================ ====================== ======== == ======
event_fifo    event FIFO    level <= FIFO_DEPTH and equal to a circular  FIFO_DEPTH 16 (a       smtbmc   3  PASS
                            buffer model; FULL at FIFO_DEPTH, head valid 15-entry RAM, so the   bitwuzla
                            exactly when not empty; RAM pointers in      pointers wrap at a
                            range and apart by the events behind the     non-power of two)
                            head; overflow in c + 1 exactly for a push
                            at full with no pop and no flush; the head
                            is the oldest unread event and every RAM
                            entry behind it the model's: no unread
                            entry overwritten or reordered
commit_ctrl   line          legal states and jobs, each phase in its     INHIBIT_US 200;        smtbmc   3  PASS
              sequencer     job; one job at a time: a wait starts only   environment: one       bitwuzla
                            from IDLE, a released line or by taking a    request per cycle,
                            waiting FLOW job over; COMMIT and TRANSMIT   TX_DATA only while
                            served in request order (a request-order     TX_BUSY = 0,
                            model), COMMIT_BUSY and TX_BUSY exactly the  ACTIVE.TIMEOUT_US >=
                            outstanding requests; the clock held only in 123 (the register
                            INHIBIT, TX_START and the FLOW states, and   file's proof)
                            only for a request or the level; the wait
                            exits in the order of `Boundary wait and
                            the forced path`_, its counter W minus the
                            ticks (W_F = 1); no hold starts but on a
                            tick with the boundary or the guard low;
                            INHIBIT exactly INHIBIT_US ticks; swap and
                            transmit start only after INHIBIT_US ticks
                            of hold; flow hold: a FLOW job starts on the
                            demand from a released line with no request,
                            ends on a tick with the demand low while it
                            waits, enters FLOW_HOLD only after its
                            INHIBIT or from FLOW_DONE, serves requests
                            from the held line, releases only with the
                            demand low, and no hold ends before
                            INHIBIT_US ticks
frame_tx      transmitter   clock request exactly from the start strobe  TX_START_US 15000,     smtbmc   3  PASS
                            to the next tick (request to send); data     TX_FRAME_US 2000;      bitwuzla
                            request exactly the frame's bits from the    environment: start
                            request to send to fall 10 (start bit, d0 .. only while idle
                            d7, odd parity, released at fall 10) and
                            none outside; done and error strobes the
                            outcome table's (NO_CLOCK on the
                            (TX_START_US + 1)-th tick before fall 1,
                            TIMEOUT on the (TX_FRAME_US + 1)-th after
                            it, NACK, done), one per start, busy exactly
                            while a start has no outcome; every state
                            left within its timer, the outcome within
                            TX_START_US + TX_FRAME_US + 2 ticks
frame_rx      receiver      every byte strobe ends a frame begun by a    LINE_QUIET_US 70,      smtbmc   3  PASS
                            start edge since the last strobe, hold or    REARM_QUIET_US 52,     bitwuzla
                            disable: at most one per frame, none for a   POST_STOP_US 50,
                            cut frame; never two cycles in a row; none   GUARD_MAX_US 120 (the
                            after a cycle held or disabled, none in      package's); timeout
                            RX_HELD or RX_OFF; guard and boundary        free; environment: a
                            exactly as `Post-stop guard`_ and `Outputs`_ fall strobe only in
                            define them, never high together;            the first low cycle
                            RX_WAIT_QUIET to RX_IDLE in the next cycle   (the front end's
                            exactly at a quiet count at or below         proof)
                            LINE_QUIET_US - REARM_QUIET_US, else kept;
                            a hold, then a disable, first
line_frontend line front    synchronizer output the pin SYNC_STAGES      CLK_MHZ 400,           smtbmc   3  PASS
              end           cycles late, 1 from reset; each filtered     GLITCH_MAX 255,        bitwuzla
                            level follows the exact rule of `Glitch      SYNC_STAGES 2; L any
                            filter`_: the new value in t + max(L, 1)     0 .. 255, held for the
                            after a run of that many differing samples,  trace
                            never otherwise; edge strobes exactly in the
                            first cycle of the new level; one tick every
                            CLK_MHZ cycles, the first within CLK_MHZ of
                            reset; OEs the registered OR of the requests
apb_regs      APB register  pready in every access phase and only there; APB_ADDR_WIDTH 12,     smtbmc   3  PASS
              file (with    pslverr only with it, exactly for an         FIFO_DEPTH 16,         bitwuzla
              the           unmapped offset or a refused TX_DATA write;  INHIBIT_US 200,
              sequencer)    prdata 0 outside access phases; DATA pop,    TIMEOUT_US 1000;
                            FLUSH, COMMIT and TX_DATA strobes exactly in environment: any APB4
                            the access phase of their own access; CONFIG requester
                            FLOW_CONFIG, IRQ_ENABLE and IRQ_LEVEL change
                            only after a write access to them, a sticky
                            IRQ bit clears only by its W1C, ACTIVE and
                            FLOW_ACTIVE only in a swap; no timeout below
                            TIMEOUT_MIN_US stored
============= ============= ============================================ ====================== ======== == ======

The proofs fit together: the receiver's assumption on the fall strobe is
the front end's proved edge rule; the sequencer's on TX_DATA, one request per
cycle and the timeout are the register file's proved strobe and clamp
rules. The INHIBIT_US of the sequencer's proof is counted in ticks; the
front end's proof makes a tick exactly CLK_MHZ cycles. Each proof takes 8 to
13 s with its elaboration, and ``make -j8 formal`` about 15 s of wall time.

Every property above also stands as concurrent SVA in the unit's bound
checker (the block headed "counterparts of the proof" at the end of each
checker, or an assertion above it that states the same), so it runs in
``make test`` too, with two exceptions: the synchronizer delay (the front
end's checker has no SYNC_STAGES parameter to model it with) and the
transmitter's shift-register and bit-count invariants, whose observable
consequence, the bits on the data request, the checker does state.

Not proved formally: the parser, the top level's wiring of the units, and
the cycle bounds of a COMMIT and a TRANSMIT (`Bounds`_, `Transmit bound`_),
which the tests measure; the proofs show the per-tick steps those bounds
are built from.

Coverage
--------

``make coverage`` (with ``-j3`` or ``-j4``) builds the benches of the runs
in ``tests/ps2_host/coverage_runs.txt`` a second time under
``$(BUILD)/coverage/``, with Verilator's line coverage and the bound cover
modules (``sva/ps2_host/*_cover.sv``, one per unit, cover properties only),
runs them, merges the databases with ``verilator_coverage`` and checks the
result. Only ``rtl/ps2_host/`` is measured; the benches and checkers are not
instrumented. Verilator's line coverage has two kinds of point, counted
apart: *line* points (a block of statements, including an ``if`` or
``case`` arm that holds statements) and *branch* points (an arm with no
statement of its own, such as a missing ``else``, and each side of
``?:``). A point counts as hit when any instance of its module hit it in
any run, unit bench or top level. The target passes with at least 90 % of
the line points and 90 % of the branch points of every module and of the
block, and every cover point hit at least once. A run that fails (as in
``make test``), a missing tool or file, a database line it cannot read or a
waiver that matches no point fails it too.

Instrumented runs (a subset, to keep the target near 6 minutes on 8 cores):
every unit run except three of the four register-file seeds (each of its
runs holds every directed test; the seeds change data and timing) and the
two transmitter runs at 16 MHz that repeat a test of the 8 MHz set; the
reset-state bench (``tests/ps2_host/unit/reset_states``, a reset in every
sequencer state, one-cycle states included); and the top-level runs
``fifo``, ``tx_reset``, ``reset_mid_byte``, ``commit_forced``,
``tx_refused`` and a 40-frame ``random_mix`` run. The other top-level runs
of ``make test`` are not instrumented.

======================= =====================================================
unit                    cover points (``c_<name>``)
======================= =====================================================
front end               on each line, a pulse of L - 1 cycles rejected and a
                        pulse of exactly L cycles passed (L >= 2):
                        ``fe_{clk,data}_pulse_l_minus_1_rejected``,
                        ``fe_{clk,data}_pulse_l_passed``
receiver                a good stop bit in each parity sense with each
                        parity sum: ``rx_odd_pass``, ``rx_odd_fail``,
                        ``rx_even_pass``, ``rx_even_fail``,
                        ``rx_ignore_sum_odd``, ``rx_ignore_sum_even``; a
                        frame cut by a hold, ``rx_frame_dropped``; a
                        re-arm after each error that waits for the clock,
                        ``rx_rearm_after_{stop,start,timeout}``; a reset
                        in each state, ``rx_reset_<state>`` (6)
parser                  every event kind: ``evt_make``, ``evt_break``,
                        ``evt_extended_make``, ``evt_extended_break``,
                        ``evt_response``, ``evt_raw``,
                        ``evt_repeat_dropped``; every error cause:
                        ``evt_error_{parity,stop,timeout,start}``; F0 before
                        E0, ``prefix_break_before_extended``; an error after
                        a prefix, ``error_after_prefix``
FIFO                    ``fifo_full``, ``fifo_overflow``; a push and a pop in
                        one cycle at one entry, in the middle and at full,
                        ``fifo_push_pop_{one,middle,full}``; a pop when
                        empty, ``fifo_pop_empty``; a flush of a filled FIFO
                        and with a push, ``fifo_flush``, ``fifo_flush_push``
sequencer               each COMMIT path: ``commit_idle`` (the first tick
                        finds the boundary), ``commit_boundary`` (found
                        later), ``commit_forced``,
                        ``commit_forced_after_guard`` (the limit tick found
                        the post-stop guard), ``commit_joined``; the flow
                        hold: ``flow_hold_boundary``, ``flow_hold_forced``,
                        ``flow_wait_cancelled``, ``flow_job_taken_over``,
                        ``flow_commit_in_hold``, ``flow_transmit_in_hold``,
                        ``flow_resume_after_transmit``, ``flow_release``; a
                        reset in each state, ``seq_reset_<state>`` (10)
register file           ``regs_commit_during_frame``,
                        ``regs_swap_fifo_full``, ``regs_swap_glitch_change``,
                        ``regs_tx_refused_busy``,
                        ``regs_tx_refused_disabled``,
                        ``regs_flush_in_flow_hold``
transmitter             every outcome and cause: ``tx_done``,
                        ``tx_no_clock``, ``tx_nack``, the timeout in each
                        state that has one, ``tx_timeout_{bits,ack,wait_idle}``;
                        a reset in each state, ``tx_reset_<state>`` (6)
======================= =====================================================

A reset point samples the state at the falling edge of ``presetn``, from the
second reset on (the first finds the random initial state).

Exclusions (``flow/ps2_host/coverage_waivers.txt``, matched by module, point
kind and source text, so a moved line keeps its waiver and a changed one
fails the target): the ``default`` arm of the receiver's, the transmitter's
and the sequencer's state ``case``. Their state types leave codes unused
(two, two and six), every transition names a used code, so the arm is
reached only from the random initial value before the first reset; 3
points in all.

Mutants
-------

``make mutants`` plants deliberate one-line faults in the RTL, one at a
time, each in its own copy of ``rtl/``, ``sva/`` and ``tests/`` (never in
the product), builds the bench of the test that must catch it from the copy
and runs that test with the flags of ``make test``. The table
``tests/ps2_host/mutants.tsv`` holds, for each mutant, the file and line,
the old text (it must occur exactly once on the line), the new text, the
killing run (test directory and run name from its ``runs.txt``) and a
waiver column.

The lines were drawn once, with seed 20261219, from the 647 candidate
statements of ``rtl/ps2_host/ps2_host_*.sv`` (assignments, conditions and
case items; not comments, declarations, ports, parameters, elaboration
checks or reset conditions; the package only declares, the top level only
wires the units):

::

  grep -nHE '(<=| = |==|!=|&&|\|\||\bif \(|: begin$)' rtl/ps2_host/ps2_host_*.sv \
  | grep -vE ':[0-9]+:\s*(//|localparam|parameter|input|output|typedef|\$fatal|default:)' \
  | grep -vE '_pkg\.sv:|begin : g_|if \(!presetn\)' \
  | shuf --random-source=<(yes 20261219) -n 60

The first 30 lines that qualify were taken, in drawn order. A line qualifies
when a one-line fault on it can change the unit's ports; three did not,
each the reset value of a payload register that is always written before
it is read (``set2_parser.sv:139``, ``frame_rx.sv:251``, ``frame_rx.sv:114``,
lines of the RTL drawn on; a row whose statement has moved since names its
current line).
The fault on each line is a slip a designer could make there: a dropped,
inverted or extra condition term, a wrong state, constant, operand, field
offset or decode default.

============== ======= ======= ====
unit           mutants control data
============== ======= ======= ====
frame_tx       7       5       2
apb_regs       13      7       6
commit_ctrl    1       1       0
frame_rx       4       4       0
set2_parser    3       2       1
line_frontend  1       1       0
event_fifo     1       1       0
all            30      21      9
============== ======= ======= ====

A mutant is killed when its run fails on a check: a non-zero exit or no
``TEST PASSED``, with ``TEST FAILED``, ``%Error`` or ``%Fatal`` in the log
(an assertion, a model mismatch or a cycle watchdog). A build error, a
time-out (600 s) or a run that fails without a failing check is no kill and
fails the target, and so does a killing run that fails unmutated (each
killing run is first run on the repository's RTL, as ``make test`` runs it).

Result: 30 of 30 killed, none waived, so no test was added and no
equivalence proof was needed; 22 fell to a bound checker's assertion, 8 to
a bench's reference model. Every killing run is a unit bench run. On a
shared 8-core machine (load 9 to 14 from other work), ``make -j3 mutants``
took 11 min 19 s of wall time and 32 CPU-minutes from an empty build folder
(the six unmutated benches built and run first), and 11 min 25 s and 30
CPU-minutes with those benches already built by ``make test``. ccache,
where installed, shares the objects a mutant leaves unchanged between the
copies (a rerun that finds an earlier run's cache: 4 min 33 s and 11
CPU-minutes); a register-file mutant still rebuilds most of its bench,
since the RTL is inlined into the bench module whose header every object
includes.

Known issues
============

The README keeps the current list, a line and a reason each.
