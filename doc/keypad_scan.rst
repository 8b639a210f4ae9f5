==============================================
keypad_scan: matrix keypad scanner, APB4
==============================================

:Version: 1.0 (ID register 0x4B50_0100)
:Clock: one clock, ``pclk``, 400 MHz at ``CLK_MHZ`` = 400
:Technology: ASAP7

``keypad_scan`` scans a ROWS x COLS key matrix of up to 8 x 8 keys, one
column at a time, debounces every key on its own, optionally refuses the
phantom keys of a matrix without diodes (ghost guard), and queues one event
per key action for software behind an APB4 completer. With no key down it
can park in an idle mode that pulls every column low and waits for any row
to fall, so a key press wakes it without the CPU.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                +----------------------------------------------------------------------+
   kp_row_i  -->| scan sequencer        sample       ghost guard      guarded   debounce|
   [ROWS-1:0]   | sync cells, us       ---------->  raw matrix R,    -------->  per-key |
                | prescaler, dwell /   {col, rows}  rectangle check  {col,rows, counters|
 kp_col_oe_o <--| settle timers, OE    (1/dwell)    (2 stages),       guard}    (RAM    |
  [COLS-1:0]    | flops, idle / wake                 GHOST status              wrapper),|
                |   ^ software config   | active config        |                state   |
                |   |                   v                      v ghost          flops,  |
                | +----------------------------------------------+  event     event    |
   APB4 <------>| | APB register file: CONFIG, TIMING, ACTIVE,   |<-- FIFO <-- serializer
   irq_o <------| | STATUS, IRQ, DATA, KEYS bitmap               |   (RAM     (1 event |
                | +----------------------------------------------+   wrapper,  a cycle)|
                |                                   keys bitmap <-------- head flop)     |
                +----------------------------------------------------------------------+

Every interface between units is a packed struct from ``keypad_scan_pkg``;
a stream carries a one-cycle ``valid`` strobe. There is no backpressure:
a column sample comes at most once every 2 x CLK_MHZ cycles (`Scan
timing`_) and every unit finishes one sample long before the next. Only the
FIFO can refuse an item (full: the newest event is dropped and the sticky
OVERFLOW bit is set).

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
                                     or a refused write
``kp_row_i[ROWS-1:0]``         in    row pin levels, asynchronous; pulled up outside the block;
                                     0 = a pressed key on a driven column
``kp_col_oe_o[COLS-1:0]``      out   1 pulls that column low, 0 releases it; from flops, 0 in reset
``irq_o``                      out   level interrupt, active high, from a flop
============================== ===== ==================================================================

The columns are open drain: the core never drives a 1. A pad ring ties each
``kp_col_oe_o`` bit to the pad's output enable with the output value fixed
at 0. The rows need a pull-up (external or the pad's); the matrix's settle
time is the time a row takes to rise through that pull-up once its column is
released (`Scan timing`_).

Parameters
==========

Out-of-range values stop elaboration with a message (``$fatal`` in an
elaboration-time check).

==================== ======= ================== =============================================
parameter            default legal range        meaning
==================== ======= ================== =============================================
``CLK_MHZ``          400     10 .. 1000         ``pclk`` in MHz; the microsecond tick period.
                                                At least 10 so that a 1 us settle outlasts
                                                the deepest synchronizer and samples come
                                                at least 20 cycles apart
``ROWS``             4       1 .. 8             matrix rows (``kp_row_i`` width)
``COLS``             4       1 .. 8             matrix columns (``kp_col_oe_o`` width)
``FIFO_DEPTH``       16      2 .. 256, power    event FIFO capacity in events
                             of two
``SYNC_STAGES``      2       2 .. 8             flops per row synchronizer
``APB_ADDR_WIDTH``   12      6 .. 32            APB address width
``DEBOUNCE_MS``      10      1 .. 63            debounce time at reset, converted to the
                                                reset value of CONFIG.DEBOUNCE (below)
==================== ======= ================== =============================================

Reset values of the run-time settings (constants of ``keypad_scan_pkg``):
DWELL_US 250, SETTLE_US 10, IDLE_SCANS 64, and

   DEBOUNCE_RESET = ceil(DEBOUNCE_MS x 1000 / (COLS x 250)) = ceil(4 x DEBOUNCE_MS / COLS)

which lies in 1 .. 252 over the legal ranges. At the defaults (COLS 4) a
scan takes 4 x 250 us = 1 ms and the debounce is 10 scans, 10 ms.

Register map
============

32-bit registers, word aligned. Offsets are from the block's base; ``paddr``
bits above the offset range are decoded, so any other offset answers
PSLVERR. Reserved bits read 0 and ignore writes.

====== ============== ====== ======================================================
offset name           access summary
====== ============== ====== ======================================================
0x000  ID             RO     0x4B50_0100: ASCII "KP", version 1.0
0x004  PARAM0         RO     [15:0] CLK_MHZ, [31:16] FIFO_DEPTH
0x008  PARAM1         RO     [3:0] ROWS, [7:4] COLS, [11:8] SYNC_STAGES,
                             [21:16] DEBOUNCE_MS
0x010  CONFIG         RW     enables, debounce and idle settings (below)
0x014  TIMING         RW     [7:0] DWELL_US, [15:8] SETTLE_US (below)
0x018  ACTIVE_CONFIG  RO     settings of the scan in progress, CONFIG layout
0x01C  ACTIVE_TIMING  RO     settings of the scan in progress, TIMING layout
0x020  CMD            WO     [0] FLUSH; write 1 to act; reads 0
0x024  STATUS         RO     FIFO, sequencer and matrix state (below)
0x028  IRQ_STATUS     mixed  interrupt sources (below)
0x02C  IRQ_ENABLE     RW     [3:0] enable per IRQ_STATUS bit
0x030  IRQ_LEVEL      RW     [8:0] FIFO level threshold of the FIFO_LEVEL source
0x034  DATA           RO     [31] VALID, event word (below); a read pops
0x038  KEYS0          RO     debounced state of columns 0 .. 3 (below)
0x03C  KEYS1          RO     debounced state of columns 4 .. 7
====== ============== ====== ======================================================

Offsets 0x00C and everything above 0x03C are unmapped: the access gets
PSLVERR, a write changes nothing and a read returns 0. A write to a
read-only register is accepted (no PSLVERR) and changes nothing.

CONFIG
------

===== ============ ================ ===============================================
bits  field        reset            meaning
===== ============ ================ ===============================================
0     ENABLE       0                scanning enabled
1     GHOST_EN     1                ghost guard on (matrix without diodes)
2     IDLE_EN      0                idle mode allowed
7:3   --           0                reserved
15:8  DEBOUNCE     DEBOUNCE_RESET   consecutive scans a change must be seen
                                    before it is reported; a write of 0 stores 1
23:16 IDLE_SCANS   64               empty scans before idle; a write of 0 stores 1
31:24 --           0                reserved
===== ============ ================ ===============================================

TIMING
------

===== ============ ======== =======================================================
bits  field        reset    meaning
===== ============ ======== =======================================================
7:0   DWELL_US     250      time each column is pulled low, in microseconds
15:8  SETTLE_US    10       time from a column's pull to its row sample, in
                            microseconds
31:16 --           0        reserved
===== ============ ======== =======================================================

A TIMING write whose merged value (after ``pstrb``) has SETTLE_US = 0 or
SETTLE_US >= DWELL_US is refused: PSLVERR, and TIMING keeps its old value.
So the register always holds 1 <= SETTLE_US < DWELL_US, and DWELL_US >= 2.
The check is made in the setup phase on the merged value.

CONFIG and TIMING are the software copy: a write changes them at once
(visible to a read in the next cycle) and nothing on the pins changes. The
scan sequencer copies both into ACTIVE_CONFIG and ACTIVE_TIMING at the start
of every scan (`Settings`_). The clamps apply to the value a write leaves
in the register, after ``pstrb`` merging, so a read shows what the next scan
installs.

ACTIVE_CONFIG and ACTIVE_TIMING
-------------------------------

Same layouts. Every field but ENABLE is the copy taken at the most recent
scan start (the reset values until the first one). ACTIVE_CONFIG.ENABLE is
1 while the sequencer scans or idles and 0 while it is off.

CMD
---

A write with ``pstrb[0]`` set and bit 0 = 1 flushes the FIFO in its access
phase: the FIFO is empty from the next cycle, including an event pushed in
the same cycle; no OVERFLOW. The debounced state is not touched.

STATUS
------

====== ============= ==========================================================
bits   field         meaning
====== ============= ==========================================================
0      EMPTY         FIFO empty
1      FULL          FIFO full
2      SCANNING      sequencer in ``SEQ_SCAN``
3      IDLE          sequencer in ``SEQ_IDLE`` (every column pulled low)
4      GHOST         a rectangle exists in the raw matrix (`Ghost guard`_);
                     0 while ACTIVE_CONFIG.GHOST_EN = 0
5      KEY_DOWN      at least one debounced key is pressed
7:6    --            reserved
10:8   COLUMN        column being driven while SCANNING, else 0
15:11  --            reserved
24:16  LEVEL         FIFO level, 0 .. FIFO_DEPTH
31:25  --            reserved
====== ============= ==========================================================

IRQ_STATUS, IRQ_ENABLE, IRQ_LEVEL
---------------------------------

=== =============== ====== ======================================================
bit source          access set by
=== =============== ====== ======================================================
0   OVERFLOW        W1C    an event dropped because the FIFO was full; set two
                           cycles after the dropped push
1   GHOST           W1C    STATUS.GHOST rose from 0 to 1
2   WAKE            W1C    the sequencer left ``SEQ_IDLE`` on a row going low
3   FIFO_LEVEL      RO     level source: FIFO level >= IRQ_LEVEL threshold
=== =============== ====== ======================================================

Sticky bits are set in the cycle after their event strobe and stay set until
software writes 1 to them (with ``pstrb[0]``). A set and a clear in the same
cycle leave the bit set. ``irq_o`` is a flop: the OR of IRQ_STATUS AND
IRQ_ENABLE, one cycle later. IRQ_ENABLE resets to 0. IRQ_LEVEL holds the
threshold, reset 1 (interrupt while the FIFO is not empty); a write of 0
stores 1 and a write above FIFO_DEPTH stores FIFO_DEPTH.

DATA and the event word
-----------------------

====== ======== ==============================================
bits   field    meaning
====== ======== ==============================================
31     VALID    1: the fields below hold the oldest event, now popped
30:9   --       0
8      PRESS    1 key pressed, 0 key released
7      --       0
6:4    ROW      row of the key, 0 .. ROWS-1
3      --       0
2:0    COLUMN   column of the key, 0 .. COLS-1
====== ======== ==============================================

So a read of 0x8000_0123 is "row 2, column 3 pressed" and 0x8000_0023 its
release. The FIFO holds the 7-bit word ``kp_event_t`` = {press, row[2:0],
column[2:0]}. A read returns the FIFO head sampled in its setup phase and
pops it in its access phase. A read of an empty FIFO returns 0 (VALID 0),
pops nothing and is not an error.

KEYS0 and KEYS1
---------------

The debounced state of every key, 1 = pressed: key (row r, column c) is bit
(c mod 4) x 8 + r of KEYS0 for c < 4 and of KEYS1 for c >= 4. Bits of rows
and columns the matrix does not have read 0. The bitmap is the state the
events describe: after every event has been read, pressed keys and 1 bits
agree, even after an OVERFLOW, so software resynchronises from it.

APB interface
=============

APB4 completer, zero wait states, exactly as the family's other blocks::

   cycle      |  S   |  A   |  S   |  A   |
   psel       ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   penable    ______‾‾‾‾‾‾‾______‾‾‾‾‾‾‾
   prdata     ......< rd0 >......< rd1 >     registered at the end of S
   pready     ______‾‾‾‾‾‾‾______‾‾‾‾‾‾‾     registered at the end of S
   side effect       ^ here         ^ here   (access phase, once)

* Setup phase (``psel`` and not ``penable``): the offset is decoded, the
  TIMING refusal checked; read data, ``pready`` = 1 and ``pslverr`` are
  registered at its end. A read shows the registers as they are in the
  setup-phase cycle.
* Access phase (``psel`` and ``penable``): the registered values are on the
  outputs; writes, W1C, FLUSH and the DATA pop take effect at its end, once
  (visible from the next cycle). Outside access phases ``pready`` and
  ``pslverr`` are 0 and ``prdata`` is 0.
* No path from an APB input to an output is combinational.

Scan timing
===========

Time base
---------

C = CLK_MHZ. The sequencer has a prescaler: a down-counter held at C - 1
while the sequencer is off or idle and loaded with C - 1 in every cycle
that starts a scan from off or idle; while scanning it counts down and
wraps from 0 to C - 1. A tick is a scanning cycle in which it is 0. So the
k-th tick after a scan start in cycle t0 comes in cycle t0 + k x C exactly,
and every later dwell stays on that grid.

Columns
-------

Let D = DWELL_US and S = SETTLE_US as taken at the scan start. A column
start is a decision in cycle t (a scan start, or the tick that ends the
previous column); then:

* ``kp_col_oe_o`` shows only that column's bit set in cycles t + 1 ..
  t + D x C: the dwell is D x C cycles exactly, and the next column's start
  is the tick in cycle t + D x C, with no gap and no overlap.
* The row sample is taken in the tick cycle ts = t + S x C: the sequencer
  registers the synchronizer outputs of cycle ts, which show the pins of
  cycle ts - SYNC_STAGES. The matrix therefore has S x C - SYNC_STAGES - 1
  cycles after the column's pull (and after the previous column's release)
  to settle; a row that has not risen by then reads as pressed.
* Columns go 0, 1, .. COLS - 1; a scan is one pass. Its period is

     P = COLS x D x C cycles (COLS x D microseconds).

::

   cycle       t    t+1                    ts=t+S*C            t+D*C  t+D*C+1
   tick        ^                              ^                  ^
   col_oe[c]   ____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_______
   col_oe[c+1] _____________________________________________________/‾‾‾‾‾‾
   row pin     ‾‾‾‾‾‾\_____ (key on c) ________________________________/‾‾‾ rises
                                                                     (RC) through the
   sync row    ‾‾‾‾‾‾‾‾‾‾‾‾\___ (SYNC_STAGES later) ________________   next settle
   sample                                     X  rows of cycle ts
               |<---------- S x C ---------->|
               |<------------------ D x C dwell ---------------->|

Samples are at least 2 x C cycles apart (S >= 1 and D - S >= 1), which is
what lets every later unit finish one sample before the next.

Sequencer states
----------------

=============== =================== ===================================================
state           ``kp_col_oe_o``     leaves
=============== =================== ===================================================
``SEQ_OFF``     all 0 (released)    CONFIG.ENABLE reads 1: scan start
``SEQ_SCAN``    one column          at the end of the last column (below)
``SEQ_IDLE``    all 1 (pulled low)  CONFIG.ENABLE reads 0: to ``SEQ_OFF``; else any
                                    synchronized row reads 0: wake, scan start
=============== =================== ===================================================

At the tick that ends column COLS - 1 (the scan end), in priority order:

1. CONFIG.ENABLE = 0: to ``SEQ_OFF``; ``kp_col_oe_o`` = 0 from the next
   cycle. The scan in progress always finishes first.
2. Idle due (`Idle mode`_): to ``SEQ_IDLE``; every column pulled from the
   next cycle.
3. Otherwise a scan start: column 0, settings copied.

A scan start copies CONFIG and TIMING into ACTIVE (visible from the next
cycle) and uses the copied DWELL_US and SETTLE_US for its first column at
once. Scan starts happen (a) in the first cycle ``SEQ_OFF`` sees
CONFIG.ENABLE = 1, which is the cycle after the enabling write's access
phase; (b) at a scan end; (c) at a wake. In case (a) column 0 is driven from
the second cycle after the write's access phase.

In ``SEQ_OFF`` and ``SEQ_IDLE`` no sample is taken, so the debounced state,
the counters and the raw matrix keep their values: disabling the block
freezes them, and a key released while the block is off is reported as a
release after re-enabling.

Debounce
========

Rule
----

N = ACTIVE_CONFIG.DEBOUNCE (1 .. 255). Each key has a debounced state
(reset 0, released) and an 8-bit counter (reset 0). At each sample of the
key's column, with x = 1 when the key's row read 0 (pressed):

============================================ ====================================
condition (first match)                      effect
============================================ ====================================
key guarded (`Ghost guard`_)                 counter := 0; state holds; no event
x = state                                    counter := 0
x /= state and counter + 1 >= N              state := x; counter := 0; event
                                             {press = x, row, column}
x /= state                                   counter := counter + 1
============================================ ====================================

So a change must be read on N consecutive samples (N scans) before the
state flips; the event comes with the N-th. The comparison uses N as it is
when the sample is processed, so a DEBOUNCE change at a scan start applies
to counts in progress (a count already at or above the new N - 1 flips at
the next differing sample).

Debounce time and the conversion from milliseconds: the debounce time is
N x P cycles (N x COLS x DWELL_US microseconds). For a wanted time of
DEBOUNCE_MS milliseconds software writes

   N = ceil(DEBOUNCE_MS x 1000 / (COLS x DWELL_US))

rounded up, so the debounce is never shorter than asked and at most one scan
longer. The reset value DEBOUNCE_RESET is this formula with DWELL_US = 250.

What passes and what does not, for a key not guarded, settings constant and
the sequencer scanning (samples of a column are P cycles apart):

* An excursion from the debounced state that lasts at most (N - 1) x P
  cycles at the pin is read by at most N - 1 samples: no event.
* A state held at the pin for N x P cycles or more is read by N consecutive
  samples: exactly one event.
* Contact chatter around a key action that lasts less than N x P cycles,
  followed by the new state held for at least N x P + P cycles, makes
  exactly one event (the chatter holds fewer than N samples, so at most one
  flip, towards the new state, fits in it or after it).

Latency
-------

Let p be the cycle from which a key's new state is stable at the pin (the
last contact change). The first sample that reads it is the first sample of
its column at or after p + SYNC_STAGES; the event comes with the N-th.
Pipeline from the sample's tick cycle ts of that N-th sample:

=================== =========== ================================================
unit                cycle       what is visible
=================== =========== ================================================
scan sequencer      ts + 1      sample {column, rows} registered
ghost guard         ts + 2      raw matrix R updated; pair terms registered
ghost guard         ts + 3      guarded sample registered
debouncer           ts + 4      state and counters written (KEYS shows the new
                                state); changed rows pending
debouncer           ts + 5 + k  k-th changed row's event on the FIFO push
                                (k = 0 for the lowest changed row)
event FIFO          ts + 6 + k  event counted in STATUS.LEVEL (at the DATA head
                                if the FIFO held nothing before)
ghost guard         ts + 4      STATUS.GHOST reflects R
debouncer           ts + 5      STATUS.KEY_DOWN reflects the new state
=================== =========== ================================================

Several keys of one column that flip on the same sample give their events
in ascending row order, one a cycle. Events of different samples are in scan
order.

Bounds, from p to the cycle the event is counted in STATUS.LEVEL, with k <=
ROWS - 1 the number of lower rows of the same column flipping on that
sample:

* while scanning continuously: from SYNC_STAGES + (N - 1) x P + 6 to
  SYNC_STAGES + N x P + ROWS + 4 cycles;
* when the action wakes the sequencer from idle or comes as it enters idle:
  at most N x P + 2 x SYNC_STAGES + ROWS + 5 cycles.

So every event is counted within N x P + 2 x SYNC_STAGES + ROWS + 5 cycles
of p (13 + N x P at the defaults with ROWS 4): two scan periods inside the
target (`Targets`_).

Ghost guard
===========

Why
---

In a matrix without diodes, three pressed keys on three corners of a
rectangle connect the fourth corner's row and column: driving that column
pulls that row low through the other three keys, so the fourth key reads as
pressed although it is not (a ghost, or phantom key)::

   driven column c2 pulls row r2 low through B, A and C:

            c1        c2
   r1  ----[A]-------[B]----      A, B, C pressed (X)
             |         |          G reads pressed, but is not
   r2  ----[C]-------[G]----
             |         |
   read:    c1  c2
       r1   X   X
       r2   X   X  <- G

No scan can tell which of the four corners is the ghost, so the guard
refuses every press inside such a rectangle until the rectangle goes away.

Raw matrix
----------

R is a ROWS x COLS bit matrix in the ghost guard, reset 0: R[r][c] = 1 when
row r read pressed at the most recent sample of column c. A sample of column
c replaces column c of R (`Latency`_: visible at ts + 2). R is kept whatever
GHOST_EN is.

Rule
----

A rectangle is a pair of rows r1 /= r2 and a pair of columns c1 /= c2. It
*exists* when at least three of its four corners are 1 in R. (Three pressed
corners make the fourth read as pressed, so in a settled matrix an existing
rectangle has all four corners at 1; the guard also acts on three because the
columns are sampled at different times and the fourth corner's column may
not have been sampled since the third key closed.)

With ACTIVE_CONFIG.GHOST_EN = 1, at a sample of column c, key (r, c) is
*guarded* when it is a corner of an existing rectangle, judged on R with
column c already replaced by this sample. A guarded key's counter is held at
0 and its debounced state holds: no press inside a rectangle is reported,
and a key already pressed inside it stays pressed. When the rectangle goes
away, each of its keys starts its debounce afresh from the next sample of
its column, so a real key is reported N scans later and a ghost, which now
reads released, never is. Keys that are not corners of an existing rectangle
are not affected, even if they lie between its corners.

Examples (X = 1 in R, G = the ghost, # = guarded at its column's sample)::

   1) three keys and a ghost     2) an L, fourth corner       3) two keys in a row,
                                    not read yet                 one in another column
        c0 c1 c2 c3                  c0 c1 c2 c3                  c0 c1 c2 c3
   r0   X  X  .  .               r0  X  X  .  .               r0  X  .  X  .
   r1   X  G  .  .               r1  X  .  .  .               r1  .  X  .  .
   r2   .  .  .  X               r2  .  .  .  .               r2  .  .  .  .
   guarded: (0,0) (0,1) (1,0)    guarded: (0,0) (0,1) (1,0)   guarded: none
            (1,1); (2,3) is not           (1,1) (the empty             (no rectangle has
            (no rectangle)                corner too)                  three corners)

   4) a 2 x 3 block: every rectangle     5) two separate pairs sharing rows only
      inside it exists                      through different columns
        c0 c1 c2                              c0 c1 c2 c3
   r0   X  X  X                          r0   X  .  .  .
   r1   X  X  X                          r1   X  .  .  .
   guarded: all six                      r2   .  .  X  .
                                         r3   .  .  X  .
                                         guarded: none (two keys per column,
                                         no row shared across columns)

Status and interrupt: STATUS.GHOST is 1 while a rectangle exists anywhere
in R and ACTIVE_CONFIG.GHOST_EN = 1; it is computed from R in two
registered stages, so it shows R of two cycles earlier (a sample at ts moves
it at ts + 4). GHOST_EN masks the second stage, so STATUS.GHOST follows a
GHOST_EN change one cycle later. IRQ_STATUS.GHOST is set in the cycle after STATUS.GHOST rises.

With GHOST_EN = 0 (matrices with a diode per key) nothing is guarded and
STATUS.GHOST stays 0: every key is reported (n-key rollover). Three keys on
rectangle corners of a diode matrix are also refused with GHOST_EN = 1;
that is the price of the guard.

Limit: the guard sees another column only through that column's most recent
sample. A ghost whose two real keys on the other column are both open at
every sample of that column and both closed at N consecutive samples of the
ghost's column (contacts chattering in step with the scan, N times over)
is not seen; no realistic chatter does that for N >= 2.

Idle mode
=========

With ACTIVE_CONFIG.IDLE_EN = 1 the sequencer counts *empty scans*: scans in
which every sample read all rows released and after which no debounced key
is down (STATUS.KEY_DOWN = 0 at the scan end tick). An empty scan
increments the idle count (reset 0); any other scan, IDLE_EN = 0 or
ENABLE = 0 clears it. At the end of the scan that makes the count reach ACTIVE_CONFIG.IDLE_SCANS
(the value of that scan), the sequencer enters ``SEQ_IDLE`` instead of
starting a new scan, and the count returns to 0:

* ``kp_col_oe_o`` is all 1 from the next cycle: every key connects its row
  to a pulled column, so any press pulls a row low. No sample is taken and
  the prescaler is held.
* Wake: in the first cycle w in which any synchronized row reads 0 (the pin
  went low in cycle w - SYNC_STAGES), the sequencer starts a scan: column 0
  is driven alone from w + 1, the prescaler restarts, settings are copied,
  the idle count is 0 and IRQ_STATUS.WAKE is set from w + 2. The scan then
  runs exactly as any other, so the key that woke the sequencer is debounced
  as usual, from the first sample of its column.
* Nothing is lost: idle is entered only when every debounced key is released
  and no key read pressed in the last scan, so no release is pending; and
  any key that closes after its column's last sample, whether before or
  during idle, pulls its row low in idle and wakes the sequencer. A press
  shorter than the time to its column's first sample is a bounce and is
  correctly not reported.
* A glitch on a row also wakes the sequencer; it finds nothing and returns
  to idle after IDLE_SCANS empty scans.

::

   scans      | empty 1 | empty 2 | .. | empty IDLE_SCANS |  idle ...........| scan from col 0
   col_oe     | 1 col at a time ......................... |‾‾‾ all ‾‾‾‾‾‾‾‾‾‾| col 0 | col 1 ..
   row (sync) ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___ key ____
   STATUS.IDLE ____________________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\______________
                                                                  w ^ wake, WAKE set at w+2

Settings
========

Software writes CONFIG and TIMING at any time; nothing in a scan in
progress changes. At each scan start both are copied into ACTIVE (visible
from the next cycle) and every unit uses ACTIVE for the whole scan: dwell
and settle times, DEBOUNCE (for every sample of the scan, the last column's
included, whose processing ends long before the next scan start), GHOST_EN
and the idle settings. ENABLE acts at scan boundaries: clearing it stops
the sequencer at the end of the scan in progress (or at once in idle);
setting it while off starts a scan at once. IRQ_ENABLE, IRQ_LEVEL and CMD
act at once: they never touch the pins.

Outcomes
========

================================= ==============================================
condition                         outcome
================================= ==============================================
contact chatter at an action,     exactly one event, once the new state has been
shorter than N x P                read on N consecutive samples
glitch on a stable key, at most   no event; the counter returns to 0
(N - 1) x P
three keys on rectangle corners   the four corners are guarded: no press among
(GHOST_EN = 1)                    them reported, their states hold; STATUS.GHOST,
                                  IRQ GHOST; presses of real keys are reported
                                  N scans after the rectangle goes away
FIFO full at an event             newest event dropped; OVERFLOW set; KEYS still
                                  updated
a key pressed during wake         debounced as usual in the scan the wake starts
(after the waking key, before     (from the first sample of its column)
its column's first sample)
a key pressed as idle is entered  its row falls in idle: wake, then debounced
(after its column's last sample)
settings changed mid-scan         CONFIG / TIMING updated at once; the scan in
                                  progress finishes with the old ACTIVE values;
                                  the next scan start copies the new ones
ENABLE cleared mid-scan           the scan finishes; then ``SEQ_OFF``, columns
                                  released; state and counters frozen
TIMING with SETTLE_US = 0 or      PSLVERR, TIMING unchanged
SETTLE_US >= DWELL_US
CONFIG.DEBOUNCE or IDLE_SCANS 0   stores 1
IRQ_LEVEL 0 or above FIFO_DEPTH   stores 1 or FIFO_DEPTH
reset mid-scan (``presetn`` low)  columns released at once (OE flops reset);
                                  every state, counter, R, FIFO and register at
                                  its reset value; no event; disabled until
                                  software sets ENABLE. A key held across reset
                                  is reported as a press N scans after enabling
DATA read when empty              VALID 0, no pop, no error
unmapped APB offset               PSLVERR, no effect, read data 0
write to a read-only register     ignored, no PSLVERR
================================= ==============================================

Units
=====

Package ``keypad_scan_pkg``
---------------------------

===================== ================================================================
type / constant       contents
===================== ================================================================
``kp_event_t``        {press, row[2:0], col[2:0]}, 7 bits
``kp_event_strobe_t`` {valid, word (``kp_event_t``)}
``kp_config_t``       {idle_scans[7:0], debounce[7:0], settle_us[7:0], dwell_us[7:0],
                      idle_en, ghost_en, enable}
``kp_sample_t``       {valid, col[2:0], rows[7:0]}: rows bit r = 1 when row r read
                      pressed; bits at and above ROWS are 0
``kp_guarded_t``      {valid, col[2:0], rows[7:0], guard[7:0]}
``kp_seq_status_t``   {scanning, idle, col[2:0], wake}: wake is a one-cycle strobe
``seq_state_e``       ``SEQ_OFF``, ``SEQ_SCAN``, ``SEQ_IDLE``
constants             MAX_ROWS = MAX_COLS = 8, DWELL_US_RESET = 250,
                      SETTLE_US_RESET = 10, IDLE_SCANS_RESET = 64, register offsets,
                      ID value, IRQ bit positions
===================== ================================================================

Synchronizer ``keypad_scan_sync_cell``
--------------------------------------

Ports ``pclk``, ``presetn``, ``async_i``, ``sync_o``; parameters ``STAGES``
(at least 2) and ``RESET_VALUE``. ``STAGES`` flops in a chain, reset to
``RESET_VALUE`` (1 for the rows: released, so reset never makes a false
press or wake); ``sync_o`` in cycle n is ``async_i`` as sampled at the end of
cycle n - STAGES. It is the only place an asynchronous input is sampled.

RAM wrapper ``keypad_scan_ram_1w1r``
------------------------------------

Ports ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_addr``,
``rd_data``; parameters ``WIDTH``, ``DEPTH``. One synchronous write port,
one combinational read port from a flop array, not reset (contents are
defined by writes alone). Used for the FIFO storage and the debounce
counters.

Scan sequencer ``keypad_scan_scan_seq``
---------------------------------------

================================ ===== ===============================================
port                             dir   meaning
================================ ===== ===============================================
``pclk``, ``presetn``            in    clock, reset
``kp_row_i[ROWS-1:0]``           in    row pins, through one sync cell each
``regs_seq_config``              in    ``kp_config_t``: CONFIG and TIMING as stored
``debounce_seq_key_down``        in    a debounced key is down (for the idle check)
``kp_col_oe_o[COLS-1:0]``        out   column OE flops
``seq_ghost_sample``             out   ``kp_sample_t``, registered: valid in cycle
                                       ts + 1 of a sample tick ts, rows of cycle ts
``seq_active_config``            out   ``kp_config_t`` ACTIVE, from flops; enable is
                                       1 in ``SEQ_SCAN`` and ``SEQ_IDLE``
``seq_regs_status``              out   ``kp_seq_status_t``, from flops: state,
                                       driven column, wake strobe (cycle w + 1)
================================ ===== ===============================================

Parameters ``CLK_MHZ``, ``ROWS``, ``COLS``, ``SYNC_STAGES``. Internals: the
prescaler; a dwell down-counter loaded with D - 1 at a column start and
decremented on each tick, whose tick at 0 ends the column; a settle
down-counter loaded with S - 1 at a column start and decremented on each
tick until the tick that finds it at 0, which is the sample; the column
index; the scan's "any row pressed" flag; the 8-bit idle count. The
scanning / idle / column status and ``kp_col_oe_o`` change in the cycle
after the decision, together.

Ghost guard ``keypad_scan_ghost_guard``
---------------------------------------

================================ ===== ===============================================
port                             dir   meaning
================================ ===== ===============================================
``pclk``, ``presetn``            in    clock, reset
``seq_ghost_sample``             in    ``kp_sample_t``
``regs_ghost_en``                in    ACTIVE_CONFIG.GHOST_EN
``ghost_debounce_sample``        out   ``kp_guarded_t``, registered
``ghost_regs_ghost``             out   STATUS.GHOST, from a flop
================================ ===== ===============================================

Parameters ``ROWS``, ``COLS``. For a sample valid in cycle u with column c
and rows x:

* End of u: R[.][c] := x. Stage 1 registers, for every row pair, BOTH[r][r2]
  = OR over c2 /= c of (R[r][c2] AND R[r2][c2]), and for every row ANY[r] =
  OR over c2 /= c of R[r][c2] (other columns only, so the write does not
  matter), with x and c.
* End of u + 1: guard[r] = GHOST_EN AND OR over r2 /= r of
  ((x[r] OR x[r2]) AND BOTH[r][r2]) OR (x[r] AND x[r2] AND (ANY[r] OR ANY[r2])),
  which is "(r, c) is a corner of a rectangle with at least three corners at
  1", registered with x and c: ``ghost_debounce_sample.valid`` in u + 2.
  GHOST_EN is the value in cycle u + 1.
* Global: every cycle, per row pair, PAIR = (some column has both rows at 1)
  AND (at least two columns have either row at 1), from R; registered; then
  ``ghost_regs_ghost`` := GHOST_EN AND OR of the PAIR flops. So the output in
  cycle n is GHOST_EN of cycle n - 1 AND "a rectangle exists in R as visible
  in cycle n - 2".

Debouncer ``keypad_scan_debounce``
----------------------------------

================================ ===== ===============================================
port                             dir   meaning
================================ ===== ===============================================
``pclk``, ``presetn``            in    clock, reset
``ghost_debounce_sample``        in    ``kp_guarded_t``
``regs_debounce_count[7:0]``     in    ACTIVE_CONFIG.DEBOUNCE (0 acts as 1)
``debounce_fifo_event``          out   ``kp_event_strobe_t``, registered
``debounce_regs_keys[63:0]``     out   debounced state, bit c x 8 + r, from flops
``debounce_seq_key_down``        out   OR of the debounced state, from a flop
================================ ===== ===============================================

Parameters ``ROWS``, ``COLS``. For an input valid in cycle v with column c:
one read-modify-write of column c, the rule of `Debounce`_ applied to all
its rows at once: the counters of column c are read from the RAM wrapper
(COLS words of ROWS x 8 bits; a per-column valid flop, reset 0, makes a
never-written word read as all-zero counters) and written back at the end
of v, with the column's state flops; the changed rows are kept as pending.
From v + 1, each cycle with a pending row takes the lowest one and
registers its event: ``debounce_fifo_event.valid`` in v + 2 + k for the
k-th. ``debounce_regs_keys`` shows the new state from v + 1 and
``debounce_seq_key_down`` from v + 2. Contract: inputs come at least ROWS + 2
cycles apart (at the top level they are at least 2 x CLK_MHZ apart).

Event FIFO ``keypad_scan_event_fifo``
-------------------------------------

As the family's event FIFO, with the 7-bit word:

* Capacity FIFO_DEPTH events; the head in a register, the rest behind
  ``keypad_scan_ram_1w1r`` (FIFO_DEPTH - 1 words, not reset).
* Push (``debounce_fifo_event.valid``) in cycle c: counted in the level from
  c + 1, at the head from c + 1 if the FIFO was empty.
* Push when full: dropped, ``fifo_regs_overflow`` high for one cycle in
  c + 1. A push and a pop in the same cycle at full both happen: no overflow.
* Pop (``regs_fifo_pop``) in cycle c: the next event at the head from c + 1;
  a pop while empty is ignored.
* Flush (``regs_fifo_flush``) in cycle c: empty from c + 1, including a push
  or pop of cycle c; no overflow.
* Outputs ``fifo_regs_head`` (``kp_event_t``), ``fifo_regs_valid``,
  ``fifo_regs_full``, ``fifo_regs_level[$clog2(FIFO_DEPTH + 1) - 1:0]``,
  ``fifo_regs_overflow``, all from flops.

Register file ``keypad_scan_apb_regs``
--------------------------------------

================================ ===== ===============================================
port                             dir   meaning
================================ ===== ===============================================
APB4 ports of the top level      --    as in `Ports`_
``seq_active_config``            in    ACTIVE views
``seq_regs_status``              in    STATUS fields, WAKE strobe
``ghost_regs_ghost``             in    STATUS.GHOST, IRQ GHOST
``debounce_regs_keys[63:0]``     in    KEYS0, KEYS1
``debounce_seq_key_down``        in    STATUS.KEY_DOWN
``fifo_regs_head``, ``_valid``,  in    FIFO head, status, level, overflow strobe
``_full``, ``_level``,
``_overflow``
``regs_seq_config``              out   ``kp_config_t``: CONFIG and TIMING, from flops
``regs_fifo_pop``                out   DATA read of a valid head (access phase)
``regs_fifo_flush``              out   CMD.FLUSH (access phase)
``irq_o``                        out   interrupt
================================ ===== ===============================================

Parameters: those of the top level. ``regs_seq_config.enable`` is
CONFIG.ENABLE.

Timing
======

400 MHz is 2.5 ns a cycle; at ASAP7's slow corner a 32-bit add stage is
about 1.1 ns. The widest arithmetic is an 8-bit counter increment and
compare; the rectangle check over 8 rows is split in two registered stages
(pair terms over the other columns, then the per-row combination); the
global GHOST flag also takes two; APB read data, every output and every unit
interface are registered. Sign-off is at ROWS = COLS = 8, the largest
matrix. The row inputs are asynchronous and go only into the synchronizers;
the SDC says so with a false path and its reason.

Constraints (``flow/keypad_scan/constraint.sdc``), at 400 MHz:

================== ================ ==========================================
constraint         value            reason
================== ================ ==========================================
clock ``pclk``     2,500 ps         the family's clock
clock uncertainty  setup 50 ps,     jitter and skew estimate; hold sees no
                   hold 20 ps       cycle-to-cycle jitter
input delay        max 500 ps       APB inputs and ``presetn``: the fabric
                   (20 %), min 0    and reset synchronizer have 80 %; min 0
                                    credits the fabric's shortest path with
                                    no delay
output delay       max 500 ps       every output (``kp_col_oe_o`` included),
                   (20 %), min      each from a flop; min is minus the
                   -25 ps           receiving flop's hold (ASAP7 RVT
                                    fast-corner DFF D-pin hold at most
                                    22.7 ps at slews to 80 ps)
driving cell       ASAP7 BUFx2      ``BUFx2_ASAP7_75t_R`` on every input but
                                    ``pclk``, the rows included
output load        4 fF             every output: a few gate inputs and their
                                    wire
``kp_row_i``       500 ps input     asynchronous (a key closes at any time),
                   delay, false     into synchronizers only: no timing
                   path from them   relation to check; the delay keeps them
                                    constrained like every other port
================== ================ ==========================================

Targets
=======

N = ACTIVE_CONFIG.DEBOUNCE, P = COLS x DWELL_US x CLK_MHZ (one scan), settings
constant over the measurement.

====================================== ==========================================
target                                 measured from -> to
====================================== ==========================================
every press or release held stable     scoreboard over the run: one event per
for at least N x P + P makes exactly   such action, none for the chatter
one event
that event is readable within N x P +  last contact change of the key at the pin
2 x P + 2 x SYNC_STAGES + ROWS + 5     (the bench's matrix model) -> first cycle
cycles (this specification's bound     whose STATUS read (setup phase) shows LEVEL
is N x P + 2 x SYNC_STAGES + ROWS +    counting the event; the figure printed is
5, two scans tighter)                  the largest latency the reads prove
10,000 random key actions with         scoreboard against the reference model:
chatter shorter than N x P: zero       count of wrong, lost and extra events
wrong, lost or extra events
GHOST_EN = 1: no phantom key ever      every press event names a key that was
reported                               physically closed at the sample that
                                       completed its debounce; count of phantoms
====================================== ==========================================

The testbench polls STATUS with back-to-back reads, one setup phase every
two cycles, so each latency is bracketed to within one cycle.

Verification
============

Unit tests (``tests/keypad_scan/unit/<unit>/``) and the top-level testbench
(``tests/keypad_scan/top/``) are written from this specification; expected
values come from reference models. All run under Verilator with assertions
on, fixed seeds, random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``) and a cycle watchdog. The top-level bench
models the matrix: a row pin is 0 when a driven column reaches it through
closed keys (in a matrix without diodes, through any chain of closed keys;
with diodes, only through the key itself), with an optional rise delay
shorter than the settle margin.

Time scaling: a few directed runs use CLK_MHZ 400 and the reset settings
(1 ms scans, 10 ms debounce); the random bulk uses CLK_MHZ 10 to 20,
DWELL_US 2 to 8, SETTLE_US 1 to DWELL_US - 1 and DEBOUNCE 2 to 8, so that
10,000 actions fit in the block's share of make test.

Bound checker modules (``sva/keypad_scan/``) carry the assertions: APB
protocol, at most one column pulled while scanning, all pulled in idle, none
when off; sample strobes at least 2 x CLK_MHZ apart; FIFO invariants; no
event for a guarded key; an event only where the bitmap changes; legal
states.

================================ ===============================================
area                             cover points
================================ ===============================================
sync cell                        reset to 1; delay exact for STAGES 2 and 8
scan sequencer                   dwell and settle exact (D = 2, S = 1; D = 255,
                                 S = 254; defaults); column order and wrap; scan
                                 period; ENABLE set while off, cleared mid-scan
                                 and in idle; settings written mid-scan; idle
                                 entry after exactly IDLE_SCANS empty scans
                                 (1, 2, 255); a pressed or debounced-down key
                                 resetting the idle count; wake on each row;
                                 wake in the first cycle of idle
ghost guard                      each example of `Ghost guard`_; every corner as
                                 the third key; rectangle from stale R;
                                 GHOST_EN 0 and 1; GHOST rise, fall, IRQ;
                                 ROWS or COLS = 1 (no rectangle possible); 8 x 8
debouncer                        N = 1, 2, 255; glitch of N - 1 samples; change
                                 on the N-th; N lowered below a count in
                                 progress; several rows of one column at once
                                 (event order); guard holding press and release;
                                 counters from random initial RAM contents
event FIFO                       fill, overflow, push and pop at full and at
                                 empty, flush, random against a queue model
register file                    every register and field, random strobes,
                                 unmapped offsets, W1C, set-and-clear, DATA on
                                 empty, clamps, TIMING refusals, ACTIVE copy at
                                 the scan start only
top level                        directed at the defaults; 10,000 random actions
                                 with chatter, diode and diode-less matrices,
                                 GHOST_EN on and off; latency figure; overflow
                                 and resync from KEYS; reset mid-scan and
                                 mid-event-burst; idle and wake with presses at
                                 every column position; every outcome above
================================ ===============================================

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``sva/keypad_scan/formal/``,
one ``.sby`` each: one per unit but the sync cell and the RAM wrapper, and
the sequencer and the debouncer again at 8 x 8. Each binds a
property module into the unit: immediate assertions over the unit's signals
and registered history, a model written from this specification, assumptions
for the environment only, and the unit's internal state tied to the model
(the invariants that close the induction). Every other input is free in
every cycle, and reset may come in any cycle. A proof passes only as a full
proof, base case and induction step; none is a bounded check.

============ ============= ============================================ ===================== ======== == ======
proof        unit          properties                                   parameters used       engine   k  result
============ ============= ============================================ ===================== ======== == ======
scan_seq     scan          over a count of the cycles each column has   CLK_MHZ 400, ROWS 4,  smtbmc   4  PASS
             sequencer     been driven: no column pulled in reset or    COLS 4, SYNC_STAGES   bitwuzla
                           off, exactly column STATUS.COLUMN while      2; DWELL_US and
                           scanning, every column in idle; each dwell   SETTLE_US any legal
                           exactly DWELL_US x CLK_MHZ cycles, columns   pair (1 <= S < D, the
                           in order, a scan stops only after the last;  register file's
                           one sample per column, registered in drive   proof), every other
                           cycle SETTLE_US x CLK_MHZ + 1, of the driven setting free
                           column, with the pins of SYNC_STAGES + 1
                           cycles earlier; at a scan end off, idle or
                           a new scan as `Sequencer states`_ orders
                           them, idle exactly after IDLE_SCANS empty
                           scans; from off a scan as ENABLE reads 1;
                           from idle off, or a wake at column 0 on any
                           synchronized row low, and the WAKE strobe
                           exactly then; ACTIVE copied from the
                           settings read at a scan start and held
                           otherwise, ACTIVE_CONFIG.ENABLE 1 exactly
                           while scanning or idle
scan_seq_8x8 scan          as scan_seq                                  CLK_MHZ 10, ROWS 8,   smtbmc   11 PASS
             sequencer                                                  COLS 8, SYNC_STAGES   bitwuzla
                                                                        8
ghost_guard  ghost guard   R is the latest sample of each column; a key ROWS 4, COLS 4;       smtbmc   4  PASS
                           guarded exactly when GHOST_EN and it is a    environment: samples  bitwuzla
                           corner of a rectangle with three or four     three cycles apart
                           corners set in R, its column just replaced   or more, inside the
                           (counted corner by corner over every         matrix
                           rectangle); the guarded sample the sample
                           of u in u + 2; GHOST = GHOST_EN of n - 1
                           AND a rectangle in R of n - 2
debounce     debouncer     the debounced state of every key the rule    ROWS 4, COLS 4;       smtbmc   3  PASS
                           of `Debounce`_ (guard, then equal, then the  DEBOUNCE any 0 .. 255 bitwuzla
                           N-th differing sample, N of that sample):    in every cycle;
                           no flip before N consecutive differing       environment: samples
                           samples, none while guarded; one event per   ROWS + 2 cycles apart
                           flip, with its direction, in v + 2 + k for   or more
                           the k-th changed row in ascending order, no
                           other event; KEY_DOWN the OR of the state a
                           cycle late; counters in the RAM wrapper the
                           model's
debounce_8x8 debouncer     as debounce                                  ROWS 8, COLS 8        smtbmc   3  PASS
                                                                                              bitwuzla
event_fifo   event FIFO    level equal to a circular-buffer model, FULL FIFO_DEPTH 16 (a      smtbmc   3  PASS
                           at FIFO_DEPTH, head valid exactly when not   15-entry RAM:         bitwuzla
                           empty; drop-newest: OVERFLOW in c + 1        pointers wrap at a
                           exactly for a push at full with no pop and   non-power of two)
                           no flush; flush empties; head the oldest
                           unread event and the RAM behind it in order
apb_regs     register file pready exactly in access phases, pslverr     APB_ADDR_WIDTH 12,    smtbmc   3  PASS
                           only with it and exactly for an unmapped     FIFO_DEPTH 16;        bitwuzla
                           offset or a refused TIMING write, prdata 0   environment: any APB4
                           outside access phases; TIMING always 1 <=    requester
                           SETTLE_US < DWELL_US, a refused write
                           changes nothing, an accepted one stores the
                           merged value; DEBOUNCE, IDLE_SCANS and
                           IRQ_LEVEL clamps; DATA pop and FLUSH strobes
                           exactly in their access phase; CONFIG,
                           TIMING, IRQ_ENABLE, IRQ_LEVEL change only
                           after a write access to them; sticky IRQ
                           bits set the cycle after their event, clear
                           only by their W1C with pstrb[0], a set
                           winning over a clear; irq_o the registered
                           OR of IRQ_STATUS AND IRQ_ENABLE
============ ============= ============================================ ===================== ======== == ======

The proofs fit together: the sequencer's TIMING assumption is the register
file's proved invariant; the ghost guard's and the debouncer's sample
spacing follow from the sequencer's proved sample time (samples at least
2 x CLK_MHZ apart). Each proof takes 4 to 27 s with its elaboration
(scan_seq_8x8 the longest), and ``make -j2 formal`` about 55 s.

Every property above also stands as concurrent SVA in the unit's bound
checker (the block headed "counterparts of the proof" at the end of each
checker, or an assertion above it that states the same), so it runs in
``make test`` too; the register file's checker is bound in the top-level
benches. Not in the checkers: the induction invariants on the sequencer's
timers and the debouncer's RAM and pending rows, whose observable
consequences the checkers state. The sequencer's checker runs at COLS = 1
too, where a column start is the end of the count, not a new drive.

Not proved formally: the synchronizer and the RAM wrapper on their own, the
top level's wiring, the ghost guard at 8 x 8 (its unit test covers every
rectangle there), and the latency
and event-count targets (`Targets`_), which the tests measure.

Coverage
--------

``make coverage BLOCK=keypad_scan`` (``-j3``) builds the benches of the runs
in ``tests/keypad_scan/coverage_runs.txt`` a second time under
``$(BUILD)/coverage/`` with Verilator's line coverage and the bound cover
modules (``sva/keypad_scan/*_cover.sv``, one per unit and one for the top
level, cover properties only), runs them and checks the merged database as
the PS/2 host's specification (section Coverage) describes: line and branch
points of ``rtl/keypad_scan/``, merged over instances, at least 90 % of each
in every module, every cover point hit, every waiver used.

Instrumented runs: every unit run (``apb_regs``, ``debounce``,
``event_fifo``, ``ghost_guard``, ``scan_seq``, ``sync_cell``; 10 runs) and
seven directed top-level tests in the CLK_MHZ 10 build (``top/random_4x4``):
``registers``, ``idle``, ``reset``, ``overflow``, ``ghost``, and ``defaults``
and ``settings`` as coverage-only runs (a scan at the reset settings is
10,000 cycles there, 400,000 at CLK_MHZ 400). The random bulk and the
400 MHz and 8 x 8 top-level runs are not instrumented.

======================= =====================================================
area                    cover points (``c_<name>``)
======================= =====================================================
sync cell               a reset that finds a 0 in the chain,
                        ``sync_reset_to_one``; an edge through in exactly
                        STAGES cycles, ``sync_delay_stages_{2,8}``
scan sequencer          a column ending D x C cycles after its start and
                        sampled S x C cycles in (counted in the cover module),
                        ``seq_timing_{d2_s1,d255_s254,defaults}``;
                        ``seq_column_{next,wrap}``; a scan ending
                        COLS x D x C cycles after its start,
                        ``seq_scan_period``; ``seq_enable_while_off``,
                        ``seq_enable_cleared_{mid_scan,in_idle}``,
                        ``seq_off_at_scan_end``;
                        ``seq_settings_written_mid_scan``,
                        ``seq_active_copy_at_start``;
                        ``seq_idle_after_{1,2,255}``;
                        ``seq_idle_count_cleared_by_{row,key_down}``;
                        ``seq_wake_row_{0..7}``, ``seq_wake_first_idle_cycle``
ghost guard             R equal to each example of `Ghost guard`_ with the
                        guard exactly as listed, ``ghost_example_{1..5}``;
                        each corner as the third to close,
                        ``ghost_third_corner_{low,high}_{low,high}``; a
                        released corner guarded (three corners, one from an
                        older sample), ``ghost_stale_rectangle``;
                        ``ghost_en_off_rectangle``, ``ghost_en_on_guard``;
                        ``ghost_status_{rise,fall}``; ROWS or COLS 1,
                        ``ghost_single_line``; ``ghost_8x8_far_corner``
debouncer               ``db_flip_n_{0,1,2,255}``; ``db_glitch_n_minus_1``;
                        ``db_change_on_nth``; ``db_n_lowered``;
                        ``db_rows_flip_together``;
                        ``db_guard_holds_{press,release}``,
                        ``db_guard_clears_count``; a column's first sample
                        over non-zero, never-written RAM,
                        ``db_random_initial_counters``
event FIFO              ``fifo_full``, ``fifo_overflow``,
                        ``fifo_push_pop_{full,one,empty}``,
                        ``fifo_pop_empty``, ``fifo_flush``,
                        ``fifo_flush_{push,pop}``, ``fifo_ram_wrap``
register file           a read of each register, ``regs_read_<name>`` (15);
                        ``regs_write_{config,timing,flush,irq_status,``
                        ``irq_enable,irq_level,read_only}``,
                        ``regs_write_{partial,no}_strobe``;
                        ``regs_unmapped_{read,write}``; ``regs_w1c``,
                        ``regs_set_and_clear``;
                        ``regs_data_{read_empty,pop}``;
                        ``regs_clamp_{debounce,idle_scans,irq_level_zero,``
                        ``irq_level_depth}``;
                        ``regs_timing_refused_{settle_zero,settle_dwell}``;
                        ``regs_irq_{overflow,ghost,wake,fifo_level,raised}``
top level               ``top_reset_mid_{scan,event_burst}`` (sampled at the
                        falling edge of ``presetn``, from the second reset);
                        ``top_event_at_defaults``;
                        ``top_event_ghost_en_{on,off}``;
                        ``top_keys_read_after_overflow``; a press at every
                        column as the first event after a wake,
                        ``top_wake_every_column``
======================= =====================================================

The plan's items that are runs or figures rather than RTL conditions (the
random bulk with its matrices and GHOST_EN settings, the latency figure, the
FIFO against its queue model, every outcome) are measured by ``make test``,
not by cover points. Exclusions: none; ``flow/keypad_scan/coverage_waivers.txt``
holds no waiver.

Result: every module at 100 % of its line and branch points (block: 144 of
144 lines, 134 of 134 branches; the top level has no point of its own) and
115 of 115 cover points hit. On a shared 8-core machine (load about 25),
``make -j3 coverage BLOCK=keypad_scan`` took 8 min 18 s of wall time and
11 CPU-minutes with all seven instrumented benches rebuilt, most of it
building them.

Mutants
-------

``make mutants BLOCK=keypad_scan`` plants the deliberate faults of
``tests/keypad_scan/mutants.tsv`` one at a time in a copy of ``rtl/``,
``sva/`` and ``tests/`` (never in the product) and runs each against its
killing run, with the table, kill rule and 600 s time-out of the PS/2 host's
specification (section Mutants).

The lines were drawn once, with seed 20261219, from the 467 candidate
statements of the units ``rtl/keypad_scan/keypad_scan_*.sv`` (the top level
``keypad_scan.sv`` only checks parameters and wires the units, so it is no
candidate; the package only declares):

::

  grep -nHE '(<=| = |==|!=|&&|\|\||\bif \(|: begin$)' rtl/keypad_scan/keypad_scan_*.sv \
  | grep -vE ':[0-9]+:\s*(//|localparam|parameter|input|output|typedef|\$fatal|default:)' \
  | grep -vE '_pkg\.sv:|begin : g_|if \(!presetn\)' \
  | shuf --random-source=<(yes 20261219) -n 60

The first 30 lines that qualify were taken, in drawn order (draws 1 to 32).
Two did not qualify, each the all-zero default of a struct or vector whose
every bit is assigned below it (``scan_seq.sv:351``, ``apb_regs.sv:403``).

============== ======= ======= ====
unit           mutants control data
============== ======= ======= ====
scan_seq       12      12      0
apb_regs       12      4       8
ghost_guard    4       1       3
event_fifo     1       1       0
sync_cell      1       0       1
all            30      18      12
============== ======= ======= ====

The draw put no line in the debouncer.

Result: 30 of 30 killed, none waived, so no equivalence proof was needed;
22 fell to a bound checker's assertion, 8 to a bench's model or direct
checks. Every killing run is a unit run (``seed_1`` of ``scan_seq``,
``apb_regs``, ``ghost_guard``, ``event_fifo`` and ``sync_cell``). One
survived the first run: m25 computes the TIMING refusal in every setup
phase, not only a write's, which changes PSLVERR only for a read of TIMING
with PSTRB set, which APB4 forbids; the register-file unit test now also
reads with PSTRB and PWDATA left set (a read is no refused write, so by the
``pslverr`` rule of `Ports`_ it never answers PSLVERR at a mapped offset),
and that kills it. On a
shared 8-core machine (load 20 to 27 from other work), ``make -j3 mutants
BLOCK=keypad_scan`` took 12 min 17 s of wall time and 12 CPU-minutes with
the ccache of an earlier run, the five unmutated runs included; the first
run of the 30 rows from an empty cache took 17 min and 18 CPU-minutes.

Known issues
============

The README keeps the current list, a line and a reason each.
