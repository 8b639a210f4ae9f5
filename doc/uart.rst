=====================================================
uart: UART with automatic baud detection, APB4
=====================================================

:Version: 1.0 (ID register 0x5541_0100)
:Clock: one clock, ``pclk``, 400 MHz at ``CLK_MHZ`` = 400
:Technology: ASAP7

``uart`` is a 16550-class asynchronous serial port for a microcontroller:
5 to 8 data bits, parity none, odd, even, mark or space, 1 or 2 stop bits,
a fractional baud generator from 1,200 baud to 25 Mbaud at 400 MHz, RX and
TX FIFOs with per-character error flags, RX character timeout, CTS flow
control and automatic RTS, send break, loopback, level DMA requests, and a
baud detector that measures a sync character on the line and installs the
divisor in hardware.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

                 +---------------------------------------------------------------------+
  uart_rxd_i --->| sync cell --rxd--+--> receiver -----rx_char----> RX FIFO ---head---+ |
                 |   (reset 1)      |    (start check, 6/7/8       (flags per       | |
                 |              loop|     majority, parity,         character,      | |
                 |              back|     framing, break, noise,    RAM wrapper)    | |
                 |                  |     RX timeout)  ^ hold, resume   | level     | |
                 |                  +--> baud detector -+ (SYNC_55,      v           v |
                 |                  |    START_BIT_PAIR) --divisor--> APB register    |
                 |                  |                                  file          |
                 |   baud generator <--divisor, restart--------------- CTRL, FORMAT,  |<--> APB4
                 |   (16.4 divisor, 16x tick) --tick--> receiver,      BAUD, STATUS,  |
                 |                                      transmitter    IRQ, DMA, RTS  |--> irq_o
  uart_cts_n_i ->| sync cell --cts--> transmitter <---head--- TX FIFO <--TX_DATA      |--> dma_rx_req_o
                 |   (reset 1)        (start, data, parity,                           |--> dma_tx_req_o
  uart_txd_o  <--|------------------- stop, break; CTS gate)          auto-RTS flop  |--> uart_rts_n_o
                 +---------------------------------------------------------------------+

Every interface between units is a packed struct from ``uart_pkg``; a
stream carries a one-cycle ``valid`` strobe. The baud generator's tick is a
one-cycle strobe from a flop, shared by the receiver, the transmitter and
the RX timeout. The baud detector counts ``pclk`` cycles on the line the
receiver sees.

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
``pslverr``                    out   from a flop; high in the access phase of an unmapped offset or a
                                     refused write
``uart_rxd_i``                 in    receive data pin, asynchronous; idles high
``uart_cts_n_i``               in    clear to send, active low, asynchronous
``uart_txd_o``                 out   transmit data pin, from a flop; 1 in reset and while idle
``uart_rts_n_o``               out   request to send, active low, from a flop; 1 (deasserted) in reset
``irq_o``                      out   level interrupt, active high, from a flop
``dma_rx_req_o``               out   RX DMA request, level, from a flop
``dma_tx_req_o``               out   TX DMA request, level, from a flop
============================== ===== ==================================================================

Parameters
==========

Out-of-range values stop elaboration with a message (``$fatal`` in an
elaboration-time check).

==================== ======= ================== =============================================
parameter            default legal range        meaning
==================== ======= ================== =============================================
``CLK_MHZ``          400     1 .. 1000          ``pclk`` in MHz: the detector's microsecond
                                                tick and the BAUD reset value
``RX_FIFO_DEPTH``    16      2 .. 256, power    RX FIFO capacity in characters
                             of two
``TX_FIFO_DEPTH``    16      2 .. 256, power    TX FIFO capacity in characters
                             of two
``SYNC_STAGES``      2       2 .. 8             flops per synchronizer
``APB_ADDR_WIDTH``   12      7 .. 32            APB address width (the map needs 7 bits)
==================== ======= ================== =============================================

Fixed constants (``uart_pkg``):

===================== ============ =================================================
constant              value        meaning
===================== ============ =================================================
``AB_IDLE_US``        8,000        line high time before the detector arms: above
                                   the 6.84 ms of 8 bit times at 1,200 baud with the
                                   remote 2.5% slow, the longest high run that a
                                   character can hold before one of its own falls
``AB_EDGE_LIMIT``     2,097,151    cycles (2^21 - 1) the detector waits for the next
                                   edge of a sync character
``AB_RESUME_SYNC_55`` 8            frame bit at which the receiver resumes after a
                                   SYNC_55 measurement (d7)
``AB_RESUME_PAIR``    2            frame bit at which the receiver resumes after a
                                   START_BIT_PAIR measurement (d1)
===================== ============ =================================================

Register map
============

32-bit registers, word aligned. Offsets are from the block's base; ``paddr``
bits above the offset range are decoded, so any other offset answers
PSLVERR. Reserved bits read 0 and ignore writes.

====== ============ ====== ======================================================
offset name         access summary
====== ============ ====== ======================================================
0x000  ID           RO     0x5541_0100: ASCII "UA", version 1.0
0x004  PARAM0       RO     [15:0] CLK_MHZ, [19:16] SYNC_STAGES
0x008  PARAM1       RO     [15:0] RX_FIFO_DEPTH, [31:16] TX_FIFO_DEPTH
0x010  CTRL         RW     enables, flow control, break, DMA enables
0x014  FORMAT       RW*    character format, loopback, detector mode
0x018  BAUD         RW*    [19:0] divisor, 16.4 fixed point
0x01C  CMD          WO     [0] RX_FLUSH, [1] TX_FLUSH, [2] AUTOBAUD, [3] AB_STOP
0x020  STATUS       RO     FIFO, receiver, transmitter, detector and pin state
0x024  LEVEL        RO     [8:0] RX_LEVEL, [24:16] TX_LEVEL
0x028  RX_THRESH    RW     [8:0] RX level threshold (interrupt and DMA)
0x02C  TX_THRESH    RW     [8:0] TX level threshold (interrupt and DMA)
0x030  RTS_THRESH   RW     [8:0] RX level at which auto-RTS deasserts
0x034  RX_TIMEOUT   RW     [7:0] RX character timeout in character times
0x038  IRQ_STATUS   mixed  interrupt sources (below)
0x03C  IRQ_ENABLE   RW     [9:0] enable per IRQ_STATUS bit
0x040  RX_DATA      RO     [31] VALID, [11:8] flags, [7:0] data; a read pops
0x044  TX_DATA      WO     [7:0] character to send; reads 0
====== ============ ====== ======================================================

RW* : refused while the port is busy (below). Offsets 0x00C and everything
above 0x044 are unmapped: the access gets PSLVERR, a write changes nothing
and a read returns 0. A write to a read-only register (ID, PARAM0, PARAM1,
STATUS, LEVEL, RX_DATA) is accepted (no PSLVERR) and changes nothing.

Refused writes: each refused write gets PSLVERR in its access phase and has
no effect at all (no field of it is written, no command of it acts). The
condition is taken from the setup phase, like every read. *BUSY* below is
``CTRL.RX_EN | CTRL.TX_EN | STATUS.TX_BUSY | STATUS.AB_BUSY``.

======================== =====================================================
write                    refused when
======================== =====================================================
FORMAT, BAUD             BUSY (whatever its strobes), so no character ever
                         mixes two formats or two divisors
CTRL                     STATUS.AB_BUSY = 1 and the merged value has TX_EN = 1
                         (the detector changes the divisor under a transmitter)
CMD with ``pstrb[0]``    AUTOBAUD = 1 and any of CTRL.TX_EN, STATUS.TX_BUSY,
                         STATUS.AB_BUSY is 1
TX_DATA                  STATUS.TX_FULL = 1 (whatever its strobes)
======================== =====================================================

Reset values at the defaults: CTRL 0, FORMAT 0x0000_0003 (8N1), BAUD
0x0_0D90 (115,207 baud), RX_THRESH 1, TX_THRESH 0, RTS_THRESH 8,
RX_TIMEOUT 4, IRQ_ENABLE 0, IRQ_STATUS 0x0000_0300 (TX_LEVEL and TX_EMPTY),
STATUS 0x0000_0205 (RX_EMPTY, TX_EMPTY, RXD).

CTRL (0x010)
------------

===== ============ ===== ========================================================
bits  field        reset meaning
===== ============ ===== ========================================================
0     RX_EN        0     receiver enabled
1     TX_EN        0     transmitter enabled (characters start only while 1)
2     CTS_EN       0     CTS flow control: a character starts only while CTS is
                         asserted (``uart_cts_n_i`` low)
3     RTS_AUTO     0     auto-RTS: RTS asserted while RX_EN = 1 and
                         RX_LEVEL < RTS_THRESH
4     RTS          0     RTS asserted when RTS_AUTO = 0 (software RTS)
5     BREAK        0     send break (`Transmitter`_)
6     DMA_RX_EN    0     ``dma_rx_req_o`` enabled
7     DMA_TX_EN    0     ``dma_tx_req_o`` enabled
31:8  --           0     reserved
===== ============ ===== ========================================================

CTRL is written directly and acts from the next cycle; every field is safe
at any time because the units act on it only at character boundaries, with
one refusal (TX_EN while the detector is busy). Clearing RX_EN drops a
character in progress (nothing is pushed). Clearing TX_EN lets the character
on the line finish; no new one starts.

FORMAT (0x014)
--------------

===== ============ ===== ========================================================
bits  field        reset meaning
===== ============ ===== ========================================================
1:0   DATA_BITS    3     data bits minus 5: 0 = 5 .. 3 = 8
2     STOP2        0     0: 1 stop bit; 1: 2 stop bits (also with 5 data bits)
5:3   PARITY       0     0 none, 1 odd, 2 even, 3 mark (1), 4 space (0);
                         a write of 5, 6 or 7 stores 0
6     LOOPBACK     0     loopback (`Loopback`_)
7     --           0     reserved
8     AB_MODE      0     detector mode: 0 SYNC_55, 1 START_BIT_PAIR
9     AB_RESTART   0     AUTO_RESTART: after an error the detector re-arms
31:10 --           0     reserved
===== ============ ===== ========================================================

Odd parity: the data bits and the parity bit hold an odd number of ones;
even, an even number. The frame has F = 1 + D + P + S bits (D data bits,
P = 1 with parity, S stop bits), 7 to 12.

BAUD (0x018)
------------

===== ============ =========== ====================================================
bits  field        reset       meaning
===== ============ =========== ====================================================
3:0   DIV_FRAC     see below   fraction of the tick period, in sixteenths
19:4  DIV_INT      see below   integer part of the tick period, 1 .. 65,535
31:20 --           0           reserved
===== ============ =========== ====================================================

The 20-bit value DIV = DIV_INT x 16 + DIV_FRAC is the bit time in ``pclk``
cycles (`Baud generator`_). A write whose merged value has DIV_INT = 0
stores 0x0_0010 (DIV_INT = 1, DIV_FRAC = 0). Reset value
round(CLK_MHZ x 10^6 / 115,200), but at least 0x0_0010: 0x0_0D90 (115,207
baud) at 400 MHz; at CLK_MHZ = 1 the rounded value, 9, is below DIV_INT = 1,
so BAUD resets to 0x0_0010 (62,500 baud). The baud detector
writes it on success; a read shows the installed divisor.

CMD (0x01C)
-----------

A write with ``pstrb[0]`` set acts in its access phase on each bit set;
several may be set in one write. Reads return 0.

=== =========== =================================================================
bit command     effect
=== =========== =================================================================
0   RX_FLUSH    RX FIFO empty from the next cycle, including a character pushed
                in the same cycle
1   TX_FLUSH    TX FIFO empty from the next cycle; the character on the line,
                and one the transmitter pops in the same cycle, is sent
2   AUTOBAUD    the baud detector starts (`Baud detector`_); refused while
                TX_EN, TX_BUSY or AB_BUSY
3   AB_STOP     the detector stops at once, no flag set; the receiver re-arms
                (`Receiver`_). No effect while the detector is idle; with
                AUTOBAUD in the same write, AUTOBAUD wins
=== =========== =================================================================

STATUS (0x020)
--------------

====== ============= ==========================================================
bits   field         meaning
====== ============= ==========================================================
0      RX_EMPTY      RX FIFO empty
1      RX_FULL       RX FIFO full
2      TX_EMPTY      TX FIFO empty and the transmitter idle (TX_BUSY = 0)
3      TX_FULL       TX FIFO full; TX_DATA is refused
4      RX_BUSY       receiver inside a character (state ``RX_FRAME``)
5      TX_BUSY       transmitter not idle: character, break or mark after break
6      AB_BUSY       baud detector running (AUTOBAUD accepted, not yet ended)
7      CTS           1: CTS asserted (synchronized pin low; in loopback, the
                     block's own RTS)
8      RTS           1: RTS asserted (the value behind ``uart_rts_n_o``; also
                     in loopback, where the pin is held deasserted)
9      RXD           the line level the receiver sees (synchronized pin, or
                     the transmitter's line in loopback)
11:10  AB_CAUSE      cause of the most recent detector error: 0 none (after
                     reset), 1 RANGE, 2 MISMATCH, 3 TIMEOUT
31:12  --            reserved
====== ============= ==========================================================

LEVEL (0x024)
-------------

[8:0] RX_LEVEL, 0 .. RX_FIFO_DEPTH; [24:16] TX_LEVEL, 0 .. TX_FIFO_DEPTH.
The level is the number of characters in the FIFO (the character on the
transmitter's line is not counted).

RX_THRESH, TX_THRESH, RTS_THRESH, RX_TIMEOUT (0x028 .. 0x034)
-------------------------------------------------------------

============ ====== ======================= ======================================
register     bits   reset                   write outcome
============ ====== ======================= ======================================
RX_THRESH    8:0    1                       0 stores 1; above RX_FIFO_DEPTH stores
                                            RX_FIFO_DEPTH
TX_THRESH    8:0    0                       above TX_FIFO_DEPTH - 1 stores
                                            TX_FIFO_DEPTH - 1
RTS_THRESH   8:0    RX_FIFO_DEPTH / 2       0 stores 1; above RX_FIFO_DEPTH stores
                                            RX_FIFO_DEPTH
RX_TIMEOUT   7:0    4                       any value; 0 disables the timeout
============ ====== ======================= ======================================

The clamps act on the value after ``pstrb`` merging; a read shows what is
in effect. These registers are written directly and are never refused.

IRQ_STATUS and IRQ_ENABLE (0x038, 0x03C)
----------------------------------------

=== =============== ====== ======================================================
bit source          access set by
=== =============== ====== ======================================================
0   RX_OVERRUN      W1C    a received character found the RX FIFO full (dropped)
1   RX_ERROR        W1C    a received character carried PARITY, FRAMING or NOISE
                           (pushed or dropped)
2   RX_BREAK        W1C    a received character carried BREAK
3   RX_TIMEOUT      W1C    RX character timeout expired (`RX timeout`_)
4   AB_DONE         W1C    the detector installed a divisor
5   AB_ERROR        W1C    the detector ended with an error; STATUS.AB_CAUSE
6   CTS_CHANGE      W1C    STATUS.CTS changed
7   RX_LEVEL        RO     level: RX_LEVEL >= RX_THRESH
8   TX_LEVEL        RO     level: TX_LEVEL <= TX_THRESH
9   TX_EMPTY        RO     level: STATUS.TX_EMPTY
=== =============== ====== ======================================================

A sticky bit is set in the cycle after its event's cycle (stated with each
event below) and stays set until software writes 1 to it with ``pstrb[0]``
set. A set and a clear in the same cycle leave the bit set. The level bits
are the current comparison of flops (they ignore writes). IRQ_ENABLE
[9:0], reset 0, is written directly. ``irq_o`` is a flop: the OR of
IRQ_STATUS AND IRQ_ENABLE, one cycle later.

RX_DATA (0x040)
---------------

====== ======== ==============================================================
bits   field    meaning
====== ======== ==============================================================
31     VALID    1: bits 11:0 hold the oldest character, now popped
30:12  --       0
11     NOISE    the three samples of at least one bit of it disagreed
10     BREAK    break: start, data, parity and stop bit all 0 (data reads 0)
9      FRAMING  the stop bit was 0 (also set with BREAK)
8      PARITY   parity bit wrong for FORMAT.PARITY (0 with BREAK or no parity)
7:0    DATA     the data bits, d0 in bit 0; bits above D read 0
====== ======== ==============================================================

A read returns the FIFO head sampled in its setup phase and pops it in its
access phase. A read of an empty FIFO returns 0 (VALID 0), pops nothing and
is not an error.

TX_DATA (0x044)
---------------

A write with ``pstrb[0]`` = 1 and TX_FULL = 0 pushes bits 7:0 into the TX
FIFO in its access phase (bits above D are not sent). With ``pstrb[0]`` = 0
it changes nothing, without PSLVERR. A write while TX_FULL = 1 is refused
(PSLVERR, nothing pushed). Writes are accepted while TX_EN = 0: the
characters wait in the FIFO.

APB interface
=============

APB4 completer, zero wait states::

   cycle      |  S   |  A   |  S   |  A   |
   psel       ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   penable    ______‾‾‾‾‾‾‾______‾‾‾‾‾‾‾
   prdata     ......< rd0 >......< rd1 >     registered at the end of S
   pready     ______‾‾‾‾‾‾‾______‾‾‾‾‾‾‾     registered at the end of S
   pslverr    ______<err0 >______<err1 >     registered at the end of S
   side effect       ^ here         ^ here   (access phase, once)

* Setup phase (``psel`` and not ``penable``): the offset is decoded and
  the refusal conditions evaluated; read data, ``pready`` = 1 and
  ``pslverr`` are registered at its end.
* Access phase (``psel`` and ``penable``): the registered values are on the
  outputs; writes, W1C, commands, pushes and the RX_DATA pop take effect at
  its end, once. A written register shows the new value from the next
  cycle. Outside access phases ``pready`` and ``pslverr`` are 0 and
  ``prdata`` is 0.
* No path from an APB input to an output is combinational.

Baud generator
==============

Arithmetic
----------

DIV = DIV_INT x 16 + DIV_FRAC is the bit time in cycles; the 16x tick comes
every DIV / 16 cycles on average. A 16-bit down-counter sets the integer
part; a 4-bit accumulator spreads the fraction: each time the counter
reloads it adds DIV_FRAC, and a carry out makes the next tick period one
cycle longer::

   restart (cycle r):   count <= DIV_INT - 1 ; acc <= 0
   each cycle:          if count == 0:  {carry, acc} <= acc + DIV_FRAC
                                        count <= DIV_INT - 1 + carry
                                        tick  <= 1 (seen in the next cycle)
                        else            count <= count - 1 ; tick <= 0

The tick periods after a restart in cycle r are P1 = DIV_INT and
P(k+1) = DIV_INT + c(k), c(k) the carry of the k-th addition
(acc(k) = acc(k-1) + DIV_FRAC, acc(0) = 0). Tick k is high in cycle
r + 1 + P1 + ... + Pk. Any 16 consecutive additions carry exactly DIV_FRAC
times, so every bit of 16 ticks lasts exactly DIV cycles and the average
rate is exact: baud = CLK_MHZ x 10^6 / DIV, from 25 Mbaud (DIV = 16) down
to 381.5 baud (DIV = 0xF_FFFF) at 400 MHz.

The generator restarts (cycle r above) in every cycle in which the flops
RX_EN, TX_EN and TX_BUSY all read 0, and in cycle e + 5 of a detector
success (`Baud detector`_), with the divisor just installed. So after a
CTRL write that enables the port in access phase A (RX_EN reads 1 from
A + 1), A is the last restart and the first tick comes in cycle
A + 1 + DIV_INT. The tick paths are a 16-bit zero compare and a mux;
``DIV_INT - 1`` is a decrement of a register.

Standard rates at 400 MHz
-------------------------

DIV = round(400 x 10^6 / baud); error = (400 x 10^6 / DIV) / baud - 1.

============ =========== ======== ======= ======== ========= ==================
baud         ideal DIV   DIV      BAUD    DIV_INT  DIV_FRAC  error
============ =========== ======== ======= ======== ========= ==================
1,200        333,333.33  333,333  0x51615 20,833   5         +0.0001%
2,400        166,666.67  166,667  0x28B0B 10,416   11        -0.0002%
4,800        83,333.33   83,333   0x14585 5,208    5         +0.0004%
9,600        41,666.67   41,667   0x0A2C3 2,604    3         -0.0008%
14,400       27,777.78   27,778   0x06C82 1,736    2         -0.0008%
19,200       20,833.33   20,833   0x05161 1,302    1         +0.0016%
38,400       10,416.67   10,417   0x028B1 651      1         -0.0032%
57,600       6,944.44    6,944    0x01B20 434      0         +0.0064%
115,200      3,472.22    3,472    0x00D90 217      0         +0.0064%
230,400      1,736.11    1,736    0x006C8 108      8         +0.0064%
460,800      868.06      868      0x00364 54       4         +0.0064%
921,600      434.03      434      0x001B2 27       2         +0.0064%
1,000,000    400.00      400      0x00190 25       0         0
1,500,000    266.67      267      0x0010B 16       11        -0.1248%
2,000,000    200.00      200      0x000C8 12       8         0
3,000,000    133.33      133      0x00085 8        5         +0.2506%
25,000,000   16.00       16       0x00010 1        0         0
============ =========== ======== ======= ======== ========= ==================

Every standard rate from 1,200 to 3,000,000 baud is within 0.26% of
nominal, inside the 0.5% target. At other clocks DIV = round(CLK_MHZ x 10^6
/ baud); the error is at most 1 / (2 x DIV).

Receiver
========

Line and samples
----------------

The receiver's line is the synchronizer output (``uart_rxd_i`` through
SYNC_STAGES flops reset to 1), or in loopback the transmitter's line flop.
It is read only in tick cycles. A *sample* is the line value in a tick
cycle.

States
------

================= =============================================================
state             meaning
================= =============================================================
``RX_OFF``        RX_EN = 0; nothing is received
``RX_HELD``       the baud detector is running; nothing is received
``RX_WAIT_HIGH``  disarmed until a sample of 1 (after enable, release by the
                  detector, or a character whose stop bit was 0)
``RX_IDLE``       armed: a sample of 0 starts a character
``RX_FRAME``      inside a character: frame bit position ``pos``, tick phase
                  ``phase`` 0 .. 15
================= =============================================================

Transitions, in priority order, every cycle:

1. RX_EN = 0: to ``RX_OFF``; a character in progress is dropped, nothing
   pushed.
2. Detector resume strobe (`Baud detector`_): to ``RX_FRAME`` at the
   resume position with phase 0, marked *discard*; if the resume position
   is beyond the stop bit of FORMAT (e.g. SYNC_55 with 5 data bits), to
   ``RX_WAIT_HIGH``.
3. Detector busy: to ``RX_HELD``; a character in progress is dropped.
4. ``RX_OFF`` or ``RX_HELD``: to ``RX_WAIT_HIGH``.
5. ``RX_WAIT_HIGH``, sample 1: to ``RX_IDLE``.
6. ``RX_IDLE``, sample 0: to ``RX_FRAME``, pos 0 (start bit), phase 0. This
   tick is the *detection tick*.
7. ``RX_FRAME``, tick: phase + 1 (15 wraps to 0 and pos + 1); at the bit's
   decision tick (below) the bit is taken.

Sampling a bit
--------------

Frame bit ``pos`` p = 0 is the start bit, 1 .. D the data bits d0 ..
d(D-1), D + 1 the parity bit if any, then the (first) stop bit at
p = 1 + D + P. The samples of bit p are taken at the ticks 16p + 6, 16p + 7
and 16p + 8 after the detection tick (phases 6, 7, 8); the bit is the
majority of the three and is decided at the third (phase 8, the bit's
*sample point*). The bit's NOISE is set when the three disagree::

   line    ‾‾‾‾‾\________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
                 start bit (16 ticks)             d0
   ticks   |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |  |
   phase      x  0  1  2  3  4  5  6  7  8  9 ..15  0  1  2  3  4  5  6  7  8
                 ^ detection tick     ^  ^  ^                   ^  ^  ^
                                      samples, decision at 8    d0 samples

The detection tick comes 0 to 1 tick after the (synchronized) start edge,
so the centre of bit p lies 16p + 7 to 16p + 8 ticks after the detection
tick, between the samples. With 16 ticks a bit, a remote clock 2.5% off and edge jitter of
1/16 bit, at least two of the three samples of every bit up to the first
stop bit of a 12-bit frame lie inside the bit.

* Start bit (p = 0): majority 1 is a false start (a low shorter than about
  half a bit): nothing is pushed, no flag, back to ``RX_IDLE``. Majority 0
  validates the start.
* Data bits: d(p-1) takes the majority.
* Parity bit: PARITY is set when it differs from the expected value: odd,
  the complement of the XOR of the data bits; even, their XOR; mark 1;
  space 0.
* Stop bit (only the first is checked): FRAMING is set when it is 0. BREAK
  is set when the start bit, every data bit, the parity bit (if any) and the
  stop bit were all 0; a BREAK character has DATA 0, FRAMING 1, PARITY 0.
  NOISE is the OR over all bits of the character, start and stop included.

At the stop bit's sample point (cycle t, a tick cycle) the character is
complete. A stop bit of 1 goes to ``RX_IDLE`` (the next tick may already
detect the next start bit: back-to-back characters need no idle time); a
stop bit of 0 (framing error or break) goes to ``RX_WAIT_HIGH``, so after a
break the receiver waits for the line to go high.

Character to FIFO, cycle by cycle
---------------------------------

=========== ======================================================================
cycle       what happens
=========== ======================================================================
t           stop bit's sample point (tick cycle, third sample)
t + 1       ``rx_fifo_char`` strobe (registered) with data and flags: push into the
            RX FIFO, or dropped with OVERRUN if the FIFO is full (a pop in cycle
            t + 1 makes room); RX timeout restart
t + 2       the character is at the FIFO head: a STATUS read whose setup phase is
            in t + 2 shows RX_EMPTY = 0, an RX_DATA read returns it; LEVEL shows
            it; RX_OVERRUN, RX_ERROR, RX_BREAK show in IRQ_STATUS; the DMA
            request and RTS reflect the new level
t + 3       ``irq_o`` reflects the new IRQ_STATUS
=========== ======================================================================

The fixed latency from the stop bit's sample point to the character being
readable is **2 cycles**. A discarded (detector) character makes no strobe.

Baud detector
=============

On an AUTOBAUD command the detector measures a sync character on the
receiver's line in ``pclk`` cycles, computes DIV with shifts and adds,
checks the measurement, installs DIV in BAUD and lets the receiver resume
inside the measured character, which is not pushed. FORMAT.AB_MODE selects
the sync character. Line values below are the receiver's line in each
cycle; a *fall* is a cycle whose value is 0 after a cycle of 1, a *rise* the
reverse.

States
------

================== ============================================================
state              meaning
================== ============================================================
``AB_OFF``         idle; STATUS.AB_BUSY = 0
``AB_WAIT_IDLE``   waiting for the line to be high AB_IDLE_US
``AB_WAIT_START``  armed: the next fall is the sync character's start edge
``AB_MEASURE``     counting cycles between edges
``AB_CHECK_SUM``   one cycle (e + 1): bounds and DIV
``AB_CHECK_CMP``   one cycle (e + 2): comparisons
``AB_CHECK_PICK``  one cycle (e + 3): outcome
``AB_RESULT``      one cycle (e + 4; for TIMEOUT the cycle after the interval
                   counter reads 2^21 - 1): install or error strobe
================== ============================================================

AB_BUSY is 1 from the cycle after the AUTOBAUD access phase until the
result (or AB_STOP) is visible. While it is 1 the receiver is held.

Idle arming: a microsecond tick (down-counter of CLK_MHZ cycles, free
running) and a 14-bit counter loaded with AB_IDLE_US at the command and in
every cycle the line is 0, decremented on each microsecond tick while the
line is 1. At 0 the detector arms (``AB_WAIT_START``): the line has been
high between AB_IDLE_US - 1 and AB_IDLE_US microseconds. A fall in the
cycle the counter reads 0 is already the start edge c0; otherwise
``AB_WAIT_START`` waits for it without limit.

SYNC_55 (AB_MODE = 0)
---------------------

0x55 with 8 data bits: start, 1 0 1 0 1 0 1 0, stop. Five falls, each 2 bit
times after the previous::

   line   ‾‾‾‾\__/‾‾\__/‾‾\__/‾‾\__/‾‾\__/‾‾‾‾‾‾‾
              S  d0 d1 d2 d3 d4 d5 d6 d7 stop
   falls      c0    c1    c2    c3    c4
              |<-I1->|<-I2->|<-I3->|<-I4->|
              |<------------ T8 ------------>|       T8 = c4 - c0 (8 bit times)

Ik = ck - c(k-1), T8 = c4 - c0 (cycles). DIV = floor((T8 + 4) / 8), the
rounded bit time. Consistency: each interval within 1/8 of a quarter of
T8, checked without a divider as ``|4 x Ik - T8| <= floor(T8 / 8)`` for k = 1
.. 4. The receiver resumes at frame bit 8 (d7).

START_BIT_PAIR (AB_MODE = 1)
----------------------------

A character whose d0 is 1 and d1 is 0 ('A' 0x41, 'a' 0x61, as in AT
commands): the start edge, the rise at the end of the start bit, and the
fall of d1, 2 bit times after the start edge::

   line   ‾‾‾‾\__/‾‾\_________ ...
              S  d0 d1 d2 ..
              c0 r0 c1
              |<L>|               L  = r0 - c0 (the start bit, 1 bit time)
              |<-- T2 -->|        T2 = c1 - c0 (2 bit times)

DIV = floor((T2 + 1) / 2). Consistency: the start bit within 1/8 bit of
half of T2, ``|2 x L - T2| <= floor(T2 / 8)``. The receiver resumes at frame
bit 2 (d1).

Checks and outcomes
-------------------

Let e be the cycle of the deciding fall (c4 or c1). The arithmetic is
pipelined: e + 1 computes T - floor(T/8), T + floor(T/8) and DIV; e + 2
compares; e + 3 picks the outcome; e + 4 is the result strobe; everything
the result does is visible from e + 5. In order:

========= ========================================= ===========================
cause     condition                                 checked
========= ========================================= ===========================
TIMEOUT   a cycle in which the interval counter     each cycle of
          reads 2^21 - 1 (AB_EDGE_LIMIT cycles      ``AB_MEASURE``
          after the previous fall) and the line
          makes no fall (in START_BIT_PAIR also
          when the rise never came)
RANGE     DIV < 0x10 (below DIV_INT = 1) or         at e + 3, first
          DIV > 0xF_FFFF
MISMATCH  a consistency check fails                 at e + 3, second
========= ========================================= ===========================

* Success (cycle e + 4): BAUD := DIV (visible from e + 5); AB_DONE set
  (visible from e + 5); AB_BUSY 0 from e + 5; in cycle e + 5 the baud
  generator restarts with the new divisor and the receiver (if RX_EN)
  resumes at the resume position with phase 0, receives the rest of the
  measured character with the new divisor and discards it (no push, no
  flag, no RX timeout restart). STATUS.AB_CAUSE is unchanged.
* Error (strobe in e + 4, or for TIMEOUT in the cycle after the counter
  reads 2^21 - 1): AB_ERROR set and STATUS.AB_CAUSE := cause, both visible
  the cycle after the strobe; BAUD unchanged. With AB_RESTART = 1 the
  detector goes back to ``AB_WAIT_IDLE`` (idle counter reloaded, AB_BUSY
  stays 1); else AB_BUSY is 0 from the cycle after the strobe and the
  receiver re-arms through ``RX_WAIT_HIGH``.
* AB_STOP in access phase A: AB_BUSY 0 from A + 1, no flag; the receiver
  re-arms through ``RX_WAIT_HIGH``. An AB_STOP whose access phase is the
  ``AB_RESULT`` cycle comes too late to cancel: the result takes effect as
  above, except that an error does not re-arm. TIMEOUT also ends in
  ``AB_RESULT``, the cycle after the counter reads 2^21 - 1, so an AB_STOP
  there is too late as well.

Counters: the interval counter (21 bits, up, saturating, 1 in the cycle
after a fall) and the total counter (23 bits, up, 1 in the cycle after c0)
give Ik, L and T directly. SYNC_55's T8 is below 4 x 2^21; DIV is at most
2^20, so RANGE catches the overflow. Both falls are delayed by the same
synchronizer, so each measured interval is within one cycle of the true
one. Edge jitter J on each edge adds up to 2J to a measured interval.

Transmitter
===========

States
------

================ ============================================================
state            meaning
================ ============================================================
``TX_IDLE``      line 1
``TX_FRAME``     a character: frame bit ``pos``, ``phase`` 0 .. 15
``TX_BREAK``     line 0 (send break)
``TX_MARK``      line 1 for one bit time after a break
================ ============================================================

Bits change on ticks. The *decision* is taken on a tick in ``TX_IDLE``, on
the last tick of a character (the 16th tick of its last stop bit) and on
the last tick of ``TX_MARK``; in priority order:

1. TX_EN = 1 and BREAK = 1: to ``TX_BREAK``, line 0.
2. TX_EN = 1, the TX FIFO not empty and (CTS_EN = 0 or CTS asserted): pop
   the FIFO head into the shift register, to ``TX_FRAME`` pos 0, line 0
   (start bit).
3. Otherwise ``TX_IDLE``, line 1.

The line flop takes its new value at the end of the tick cycle, so the pin
changes in the cycle after the tick. Frame bit k (start, d0 .. d(D-1),
parity, stop bits) is on the pin from the cycle after tick 16k to the
cycle of tick 16k + 16, counting ticks from the decision tick (tick 0), so
each bit lasts exactly DIV cycles. The parity bit is computed at the pop:
odd, the complement of the XOR of the D data bits; even, their XOR; mark 1;
space 0. The decision on the last tick of a character starts the next one
at once: back-to-back characters have no idle bit between them::

   uart_txd_o ‾‾‾‾‾\_____X d0 X d1 X ... X par X‾‾stop‾‾\_____X d0 X ...
                   |start|                             |start|
   tick            0     16    32              16(F-1)  16F = 0 of the next
   TX FIFO pop     ^ at tick 0                          ^ at tick 16F

Latency: a TX_DATA write in access phase A with the transmitter idle
(TX_EN = 1, CTS allowed) is popped at the first tick in a cycle >= A + 1;
the start bit is on the pin from the cycle after that tick.

CTS flow control (CTS_EN = 1): CTS is read only at a decision. CTS
deasserted mid-character lets that character finish; the next one waits
in the FIFO until a decision finds CTS asserted.

Send break: BREAK set while a character is on the line takes effect at
that character's last tick; set while idle, at the next tick. In
``TX_BREAK`` the line is 0; a down-counter of ticks is loaded with 16F - 1
at entry, so the break lasts at least one character time (16F ticks, F of
the current FORMAT); it ends at the first tick, 16F or more ticks after
entry, at which BREAK = 0 or TX_EN = 0. Then ``TX_MARK`` holds the line 1
for 16 ticks (one bit time, so the remote sees the break end before a start
bit), and its last tick is a decision. Characters wait in the FIFO during
a break. CTS does not gate a break.

Clearing TX_EN: the character (or the break's minimum, then the mark) on
the line finishes; the decision then goes to ``TX_IDLE``. TX_BUSY is 1 in
every state but ``TX_IDLE``. TX_FLUSH empties the FIFO, not the shift
register.

Loopback
========

FORMAT.LOOPBACK = 1 (set while the port is not BUSY):

* the receiver and the detector see the transmitter's line flop instead of
  the synchronized ``uart_rxd_i``;
* ``uart_txd_o`` is held at 1 and ``uart_rts_n_o`` at 1 (deasserted);
* the transmitter's CTS is the block's own RTS (STATUS.RTS), so CTS_EN
  with RTS_AUTO throttles the transmitter on the receiver's level.

Flow control
============

RTS: with RTS_AUTO = 1, RTS is asserted while RX_EN = 1 and RX_LEVEL <
RTS_THRESH; with RTS_AUTO = 0 it is CTRL.RTS. ``uart_rts_n_o`` is a flop of
NOT RTS (1 in loopback) computed from the next-cycle RX level: it changes in
the same cycle as LEVEL.RX_LEVEL (t + 2 for a received character), with the
CTRL, RTS_THRESH and FORMAT.LOOPBACK values of the cycle before. A remote that checks CTS at
each character start sends at most one more character after RTS falls, so
RTS_THRESH <= RX_FIFO_DEPTH - 1 never overruns (RX_FIFO_DEPTH - 2 leaves a
character of margin for the remote's synchronizer).

CTS: ``uart_cts_n_i`` through a synchronizer reset to 1 (deasserted).
STATUS.CTS = NOT the synchronizer output (or RTS in loopback); CTS_CHANGE is
set in the cycle after STATUS.CTS changes.

RX timeout
==========

With the RX FIFO not empty, RX_TIMEOUT = N > 0, and no character completed
and no RX_DATA pop for N character times, RX_TIMEOUT (IRQ) is set once,
like the 16550's character timeout, so software drains a short message
without polling. A character time is 16F ticks (F of FORMAT).

* Restart: every cycle in which the RX FIFO is empty (the level of that
  cycle), N = 0, a character strobe comes (pushed or dropped, cycle t + 1)
  or a pop happens. Restart loads a tick counter with 16F - 1 and a
  character counter with N, and arms the timer.
* On each other tick while armed: a tick counter above 0 decrements; at 0
  it reloads 16F - 1 and the character counter decrements, except that a
  wrap that finds the character counter at 1 expires the timer (disarmed
  until the next restart).
* Expiry on tick x: the strobe is in x + 1, IRQ_STATUS.RX_TIMEOUT visible
  from x + 2. The expiring tick is the (N x 16F)-th tick after the last
  restart cycle.

Ticks run only while the generator runs (RX_EN | TX_EN | TX_BUSY).

FIFOs
=====

* RX FIFO: RX_FIFO_DEPTH entries of 12 bits {NOISE, BREAK, FRAMING,
  PARITY, DATA[7:0]}, the RX_DATA layout. TX FIFO: TX_FIFO_DEPTH entries of
  8 bits.
* First-word fall-through: the oldest entry sits in a head register (the
  read mux takes a flop); the ones behind it live in a DEPTH - 1 entry
  storage wrapper ``uart_ram_1w1r`` (flops at these sizes, not reset).
* A push in cycle c is at the head from c + 1 if the FIFO was empty; the
  level counts it from c + 1.
* Push when full: the newest entry is dropped; the overflow strobe is in
  the same cycle c (RX: RX_OVERRUN visible from c + 1 = t + 2). A push
  and a pop in the same cycle at full both happen: no overflow.
* Pop in cycle c: the next entry is at the head from c + 1. A pop while
  empty is ignored (the register file never makes one).
* Flush in cycle c: empty from c + 1, including a push or pop of cycle c;
  no overflow.
* Level, full and not-empty are flops, consistent in every cycle; the FIFO
  also gives its next-cycle level to the DMA requests and RTS.

DMA requests
============

``dma_rx_req_o`` = DMA_RX_EN AND RX_LEVEL >= RX_THRESH; ``dma_tx_req_o`` =
DMA_TX_EN AND TX_LEVEL <= TX_THRESH. Each is a flop computed from the
FIFO's next-cycle level, so in every cycle it agrees with that cycle's
LEVEL register, with the CTRL and threshold values of the cycle before. A
DMA transfer (RX_DATA read or TX_DATA write) in access phase A changes the
level and the request from A + 1. A DMA controller that decides its next
transfer before A + 1 must leave one entry of margin in the threshold.

Interrupt sources, cycle by cycle
=================================

========== ====================================================================
source     set visible from
========== ====================================================================
RX_OVERRUN t + 2 (character strobe at t + 1 finds the FIFO full)
RX_ERROR   t + 2
RX_BREAK   t + 2
RX_TIMEOUT x + 2 (x the expiring tick)
AB_DONE    e + 5
AB_ERROR   the cycle after the error strobe (e + 5, or TIMEOUT: two cycles
           after the cycle the interval counter reads 2^21 - 1)
CTS_CHANGE one cycle after STATUS.CTS changes
========== ====================================================================

Bad input
=========

=================================== ===========================================
condition                           outcome
=================================== ===========================================
noise: samples of a bit disagree    bit = majority; NOISE on the character;
                                    RX_ERROR
parity wrong                        PARITY on the character; RX_ERROR
stop bit 0                          FRAMING; RX_ERROR; receiver waits for a
                                    sample of 1 before the next start
break (all bits and stop 0)         one character {BREAK, FRAMING, DATA 0};
                                    RX_BREAK and RX_ERROR; then waits for the
                                    line high; a break longer than a character
                                    makes one character only
false start (start majority 1)      nothing pushed, no flag; receiver armed
RX FIFO full at a character         newest dropped; RX_OVERRUN; its flags still
                                    set RX_ERROR / RX_BREAK
not a sync character (SYNC_55)      MISMATCH (or RANGE, TIMEOUT); AB_ERROR; BAUD
                                    unchanged; re-arm with AB_RESTART
START_BIT_PAIR: d0 = 0 or d1 = 1    the start-bit check fails: MISMATCH
sync character too slow or fast     RANGE
line stuck during a measurement     TIMEOUT after AB_EDGE_LIMIT cycles
CTS deasserted mid-character        character finishes; next waits for CTS
FORMAT / BAUD write while BUSY      PSLVERR, no effect
CTRL setting TX_EN while AB_BUSY    PSLVERR, no effect
AUTOBAUD while TX_EN, TX_BUSY or    PSLVERR, no effect (no other CMD bit acts)
AB_BUSY
TX_DATA while TX_FULL               PSLVERR, nothing pushed
RX_DATA read while empty            0 (VALID 0), no pop, no error
unmapped offset                     PSLVERR, no effect, read data 0
write to a read-only register       ignored, no PSLVERR
out-of-range field                  clamped as the register tables say
=================================== ===========================================

Timing
======

400 MHz is 2.5 ns a cycle; at ASAP7's slow corner a 32-bit add is about
1.1 ns. The RTL keeps counters at 16 bits except the detector's measuring
counters (21 and 23 bits, one increment each), timers as down-counters
compared with zero, one compare or add plus a mux per stage, the detector's
arithmetic spread over three pipeline cycles with no divider, registered
APB read data, the FIFO heads in flops, and every output from a flop. The
UART pins are asynchronous and go only into synchronizers; the SDC says so
with a false path and its reason.

Constraints (``flow/uart/constraint.sdc``), at 400 MHz:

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
output delay       max 500 ps       every output, each from a flop; min is
                   (20 %), min      minus the receiving flop's hold (ASAP7
                   -25 ps           RVT fast-corner DFF D-pin hold at most
                                    22.7 ps at slews to 80 ps)
driving cell       ASAP7 BUFx2      ``BUFx2_ASAP7_75t_R`` on every input but
                                    ``pclk``, the UART pins included
output load        4 fF             every output: a few gate inputs and their
                                    wire
``uart_rxd_i``,    500 ps input     asynchronous (the remote's clock), into
``uart_cts_n_i``   delay, false     synchronizers only: no timing relation
                   path from them   to check; the delay keeps them
                                    constrained like every other port
================== ================ ==========================================

Targets
=======

======================================== ==========================================
target                                   measured from -> to
======================================== ==========================================
every standard rate 1,200 .. 3,000,000   ``uart_txd_o``: start-bit fall to the
baud generated within 0.5% of nominal,   fall of the next back-to-back start bit,
averaged over a character                divided by F, against 400 x 10^6 / baud
received character readable 2 cycles     stop bit's sample point (cycle t, the
after its stop bit's sample point        tick of the third stop sample, computed
                                         by the model from the tick arithmetic)
                                         -> first STATUS read setup phase showing
                                         RX_EMPTY = 0 with the character at the
                                         RX_DATA head: must be t + 2
10,000 random characters: zero wrong or  scoreboard over the whole run (random
lost, every bad character flagged        formats and rates, remote clock off up to
                                         +-2.5%, edge jitter up to 1/16 bit);
                                         DATA, PARITY, FRAMING and BREAK must match
                                         the sender's character; NOISE is counted,
                                         not an error (jitter legitimately trips it)
auto-baud: installed DIV within 0.5% of  one sync character at a rate from 1,200 to
the sender's true bit time (1% up to     1,000,000 (3,000,000) baud, remote offset
3,000,000 baud), then 1,000 characters   up to +-2.5%, no edge jitter; DIV read
with no error                            from BAUD after AB_DONE against the
                                         sender's bit time in cycles
======================================== ==========================================

Integration guide
=================

* Reset: ``uart_txd_o`` = 1, ``uart_rts_n_o`` = 1, requests and ``irq_o`` 0;
  the port is disabled, FORMAT 8N1, BAUD for 115,200 baud.
* Bring-up: write FORMAT and BAUD (table above), thresholds and IRQ_ENABLE,
  then CTRL with RX_EN and TX_EN. To change the format or rate: clear RX_EN
  and TX_EN, wait for TX_BUSY = 0, write, enable again.
* Auto-baud: with TX_EN = 0 and TX_BUSY = 0, write FORMAT (AB_MODE,
  AB_RESTART) and CTRL.RX_EN = 1, then CMD.AUTOBAUD. On AB_DONE, read BAUD
  if needed and enable TX. The sync character is not in the RX FIFO.
* DMA: set RX_THRESH / TX_THRESH to the burst size and DMA_*_EN; the
  requests are levels.
* Pads: ``uart_rxd_i`` and ``uart_cts_n_i`` need pull-ups when unconnected
  (idle high).

Verification
============

Unit tests (``tests/uart/unit/<unit>/``) and the top-level testbench
(``tests/uart/top/``) are written from this specification, not from the
RTL; expected values come from reference models. All run under Verilator
with assertions on, fixed seeds, random initial state and a cycle
watchdog. Runs with long physical times (AB_IDLE_US, 1,200 baud) run at
CLK_MHZ = 400 on a few directed runs; the random bulk may use a smaller
CLK_MHZ and higher rates, which scales every cycle count above.

Bound checkers (``sva/uart/``): APB protocol and zero wait states; FIFO
invariants (level, full, empty, no push when full reaches the storage);
``uart_txd_o`` only changes in the cycle after a tick; one character strobe
per frame; no strobe while held or off; the transmitter never starts with
CTS deasserted and CTS_EN; legal states; ``uart_txd_o`` high in reset and
in loopback; BAUD changes only by a write while not BUSY or a detector
install.

================================ ===============================================
area                             cover points
================================ ===============================================
baud generator                   every DIV_FRAC 0 .. 15; DIV_INT 1, 2, 65,535;
                                 tick times against the arithmetic over long
                                 runs; restart on enable and on install
receiver                         every format (5..8 bits, 5 parities, 1 and 2
                                 stop bits); each flag; false start at lows of
                                 5, 6, 7, 8, 9 ticks; noise at each sample
                                 phase; break of one and of many characters;
                                 back-to-back at +-2.5%; disable mid-character;
                                 latency t + 2 exactly
transmitter                      every format; back-to-back; CTS drop mid-
                                 character and at the decision tick; break from
                                 idle and after a character, minimum and long;
                                 TX_EN cleared mid-character; bit time = DIV
baud detector                    both modes at 1,200, 9,600, 115,200, 1 M and
                                 3 M baud, +-2.5%; each error cause; arming
                                 after AB_IDLE_US and not before; AB_RESTART on
                                 and off; AB_STOP in each state; non-sync
                                 characters; resume and discard, then back-to-
                                 back characters
FIFOs                            fill, overrun, push and pop at full and empty,
                                 flush with push, random against a queue model
register file                    every register, random strobes, unmapped
                                 offsets, each refusal, W1C with set in the
                                 same cycle, clamps, RX_DATA on empty
flow, DMA, timeout, loopback     RTS at the threshold and below; CTS_CHANGE;
                                 DMA levels at the thresholds; RX timeout
                                 N = 1, 4, 255, restart by pop; loopback of
                                 every format and of a break
top level                        10,000 random characters; auto-baud then 1,000
                                 characters; reset mid-character; random APB
                                 traffic with refusals
================================ ===============================================

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof per unit (``sva/uart/formal/``,
one ``.sby`` each). Each binds a property module into the unit: immediate
assertions over its signals and registered history, a model written from
this specification, assumptions for the environment only, and the unit's
internal state tied to the model (the invariants that close the
induction). Every input not named as environment is free in every cycle,
and reset may come in any cycle. A proof passes only as a full proof, base
case and induction step at the depth given; an undecided proof fails the
target.

============ ============ ============================================== ========================== ======== == ======
proof        unit         properties                                     parameters, environment    engine   k  result
============ ============ ============================================== ========================== ======== == ======
fifo         FIFOs        level <= DEPTH and equal to a circular-buffer  WIDTH 12 (the RX FIFO),    smtbmc   3  PASS
                          model of `FIFOs`_, next-cycle level the        DEPTH 16 (a 15-entry RAM:  bitwuzla
                          model's; FULL at DEPTH, head valid exactly     the pointers wrap at a
                          when not empty; overflow strobe exactly for a  non-power of two); push,
                          push at full with no pop and no flush          pop, flush free
                          (drop-newest); RAM pointers in range and apart
                          by the entries behind the head; the head the
                          oldest entry and every RAM entry behind it the
                          model's
rx           receiver     state, character strobe and character (data,   environment: FORMAT        smtbmc   3  PASS
                          PARITY, FRAMING, BREAK, NOISE) exactly those   changes only while RX_EN   bitwuzla
                          of a tick model of `Receiver`_: one strobe per is 0; a resume only in the
                          frame in t + 1 of the stop bit's sample point, cycle after a held one
                          none for a false start, a cut, held or         (the detector's proof);
                          discarded character; BREAK with FRAMING, DATA  parity codes 0 .. 4; the
                          0, PARITY 0; a stop bit of 0 leaves            timeout count exact while
                          RX_WAIT_HIGH only on a sample of 1; RX_TIMEOUT FORMAT is unchanged and
                          exactly on the (N x 16F)-th tick after the     the restart loaded a
                          last restart, once per restart                 nonzero N
tx           transmitter  state, TX FIFO pop and line exactly those of a environment: FORMAT        smtbmc   3  PASS
                          tick model of `Transmitter`_: decisions on an  changes only while TX_EN   bitwuzla
                          idle tick, the 16F-th tick of a character, the and TX_BUSY are 0 (the
                          16th of the mark; no start with CTS_EN and CTS refusal); tick, CTS,
                          deasserted or with TX_EN 0; every frame bit    BREAK, TX_EN and FIFO head
                          (start, data, parity, stops) as the model; a   free
                          break of 16F ticks or more, ended at the first
                          tick after with BREAK or TX_EN low; TX_BUSY
                          exactly outside TX_IDLE; the pin the line one
                          cycle late, 1 in loopback and reset
baud_detect  baud         AUTOBAUD from AB_OFF, AB_STOP ends a run in    CLK_MHZ 400, the package's smtbmc   3  PASS
             detector     any state but AB_RESULT, re-arm after an error AB_IDLE_US and edge limit; bitwuzla
                          only with AB_RESTART; arming never before      environment: AB_MODE and
                          (AB_IDLE_US - 1) us of high line, always by    AB_RESTART change only
                          AB_IDLE_US us; a run enters AB_MEASURE only on while AB_BUSY is 0; never
                          a fall; the result strobe exactly in e + 4 of  AUTOBAUD with AB_STOP (the
                          the deciding fall (the cycle after the edge    register file's proof)
                          limit for TIMEOUT), success and cause (RANGE
                          before MISMATCH) and DIV those of `Checks and
                          outcomes`_ on the measured falls; DIV in range
                          on success; resume and generator restart
                          exactly in the cycle after a success, at the
                          mode's position
apb_regs     register     pready exactly in access phases; pslverr       APB_ADDR_WIDTH 12, FIFO    smtbmc   3  PASS
             file         exactly for an unmapped offset or a write the  depths 16; environment:    bitwuzla
                          refusal table refuses; prdata 0 outside        any APB4 requester,
                          access; a refused write changes nothing and    TX_BUSY rises only with
                          starts nothing; each register changes only by  TX_EN, AB_BUSY only after
                          an accepted write to it, to the pstrb-merged,  AUTOBAUD, FIFO flags agree
                          clamped value (BAUD also by an install); CMD,  with their levels
                          TX push and RX pop strobes in the access phase
                          of their own access; W1C sticky bits set by
                          their events, cleared only by a 1 with
                          pstrb[0], a set winning; AB_CAUSE only by an
                          error; irq_o the registered OR; AB_BUSY never
                          with TX_EN or TX_BUSY; TX_EMPTY
============ ============ ============================================== ========================== ======== == ======

The proofs fit together: each environment assumption follows from another
proof's properties (the detector's resume and AB_BUSY rules, the transmitter's
TX_BUSY rule, the register file's FORMAT refusal and commands, the FIFO's
flags). Each proof takes 2 to 32 s with its elaboration.

Every property above also stands as concurrent SVA in the unit's bound
checker (the block headed "counterparts of the proof", or an assertion
above it that states the same), so it runs in ``make test`` too; the
induction invariants (counters and shift register against the model) are
proof-only. The receiver's checker suspends its model checks after a
FORMAT change inside a character (which the register file refuses) or a
resume not after a hold, until RX_EN is next 0; the detector's after an
AB_MODE or AB_RESTART change while busy.

Not proved formally: the baud generator, the synchronizers, the top
level's wiring (loopback and CTS selection, RTS, DMA requests), and the RX
timeout after an N written from 0 while characters wait (the restart
loaded 0; it expires after 256 character times).

Coverage
--------

``make coverage BLOCK=uart`` builds the benches of the runs in
``tests/uart/coverage_runs.txt`` a second time under ``$(BUILD)/coverage/``
with Verilator's line coverage and the bound cover modules
(``sva/uart/*_cover.sv``: one per unit and one for the top level, cover
properties only), runs them, merges the databases and checks the result.
Only ``rtl/uart/`` is measured. A line or branch point counts as hit when
any instance of its module hit it in any run. The target passes with at
least 90 % of the line points and 90 % of the branch points of every module
and of the block, every cover point hit and every exclusion used; a failing
run, a missing file or an unreadable database line fails it.

Instrumented runs: every unit run, the arming bench
(``tests/uart/unit/baud_detect_arming``: the detector's arming cycle, a
start edge in it and one cycle before it), the corner bench
(``tests/uart/top/corners``: a W1C clear swept across the set, STATUS.CTS
through the synchronizer, zero clamps, a reset with data on an idle bus,
LEVEL and STATUS in the cycle of a TX pop, refusals while TX_BUSY with
TX_EN 0, RX_EN cleared around a stop bit's sample point) and the top-level
runs ``registers``, ``rx_errors``, ``tx_flow``, ``flow_loopback``,
``rx_timeout``, ``latency``, ``reset_mid_char`` and ``ab55_3m`` (the
cheapest auto-baud run followed by 1,000 characters). The rate, random,
other auto-baud, ``autobaud_errors`` and ``slow_clock`` runs are not
instrumented.

The test plan's cover points above, as ``c_<name>`` labels (a format's
fields are covered one by one, not crossed):

================= ==============================================================
area              cover points
================= ==============================================================
baud generator    ``bg_frac_0`` .. ``bg_frac_15``, ``bg_int_{1,2,65535}``,
                  ``bg_long_run_fraction`` (4,096 ticks at a fractional DIV
                  without a restart), ``bg_restart_on_{enable,install}``
receiver          ``rx_bits_{5,6,7,8}``, ``rx_parity_{none,odd,even,mark,space}``,
                  ``rx_stop_{1,2}``, ``rx_flag_{noise,parity,framing,break}``,
                  ``rx_low_{5,6,7}_false_start``, ``rx_low_{8,9}_start``,
                  ``rx_noise_sample_{6,7,8}``, ``rx_break_{one_char,many_chars}``,
                  ``rx_back_to_back{,_fast,_slow}``, ``rx_disable_mid_char``,
                  ``regs_rx_latency_t2`` (a STATUS read in t + 2)
transmitter       ``tx_bits_*``, ``tx_parity_*``, ``tx_stop_*``,
                  ``tx_back_to_back``, ``tx_cts_drop_mid_char``,
                  ``tx_cts_held_at_decision``,
                  ``tx_break_{from_idle,after_char,minimum,long,ended_by_disable}``,
                  ``tx_disable_mid_char``, ``top_tx_fractional_divisor``
baud detector     ``ab_{sync_55,pair}_{1200,9600,115200,1m,3m}`` (DIV within 3 %
                  of the rate's bit time at 400 MHz),
                  ``ab_error_{range,mismatch_sync_55,mismatch_pair,timeout}``,
                  ``ab_arm``, ``ab_start_in_arming_cycle``,
                  ``ab_fall_before_arming``, ``ab_restart_{on,off}``,
                  ``ab_stop_<state>`` (all 8), ``rx_resume_discard``,
                  ``rx_resume_past_stop``, ``rx_discard_then_back_to_back``
FIFOs             ``fifo_full``, ``fifo_overflow``,
                  ``fifo_push_pop_{full,one,empty}``, ``fifo_pop_empty``,
                  ``fifo_flush_{full,push}``
register file     ``regs_read_<register>`` (17), ``regs_write_<register>`` (11),
                  ``regs_write_read_only``, ``regs_partial_strobes``,
                  ``regs_unmapped_{read,write}``,
                  ``regs_refused_{format,baud,ctrl,cmd,tx_data}``,
                  ``regs_w1c_with_set``, ``regs_clamp_*`` (7),
                  ``regs_rx_data_empty``
flow, DMA,        ``rts_deassert_at_thresh``, ``rts_assert_below_thresh``,
timeout,          ``cts_change``, ``dma_{rx,tx}_at_thresh``,
loopback          ``dma_rx_below_thresh``, ``dma_tx_above_thresh``,
                  ``rx_timeout_{n1,n4,n255}``, ``rx_timeout_restart_by_pop``,
                  ``tx_loopback_{char,break}``, ``top_loopback_bits_{5,6,7,8}``,
                  ``top_loopback_{parity,stop_2,break}``
top level         ``top_autobaud_then_1000_chars``, ``rx_reset_mid_char``,
                  ``tx_reset_mid_char``; the refusals above
================= ==============================================================

The 10,000 random characters, the tick times and bit times against the
arithmetic and the FIFO's queue model are scoreboard checks of ``make
test``, not cover points.

Exclusions (``flow/uart/coverage_waivers.txt``, matched by module, point
kind and source text): the ``default`` arm of the receiver's, the
transmitter's and the detector's state ``case``; 3 points. The receiver's
state type leaves three codes unused, reached only from the random initial
value. The detector's names every code in an arm. The transmitter's names
every code; ``TX_IDLE``, the one without an arm, reaches the ``case`` only
on a tick, and a tick in ``TX_IDLE`` is a decision, taken before it.

Result (``make coverage BLOCK=uart``, 21 runs):

================== ============== ============== ========
module             lines          branches       excluded
================== ============== ============== ========
uart               0/0            4/4 100 %      0
uart_apb_regs      47/48 97.9 %   44/46 95.7 %   0
uart_baud_detect   43/43 100 %    46/46 100 %    1
uart_baud_gen      5/5 100 %      2/2 100 %      0
uart_fifo          8/8 100 %      22/22 100 %    0
uart_ram_1w1r      1/1 100 %      2/2 100 %      0
uart_rx            29/29 100 %    42/42 100 %    1
uart_sync_cell     1/1 100 %      2/2 100 %      0
uart_tx            29/29 100 %    20/20 100 %    1
block              163/164 99.4 % 184/186 98.9 % 3
================== ============== ============== ========

180 of 180 cover points hit. Not hit: the two ``return`` arms of the
register file's clamp function, which read 0 although ``c_regs_clamp_*``
show both taken (Verilator's count of a function arm that ends in
``return``), and
AB_CAUSE's update on a detector error (only ``autobaud_errors``, not
instrumented, reaches it at the top level). On a shared 8-core machine
(load 27) the target took 12 min 21 s of wall time and 10.4 CPU-minutes,
most of it the eight instrumented builds.

Mutants
-------

``tests/uart/mutants.tsv`` holds 30 deliberate one-line faults, each
planted by ``flow/mutants.sh`` in its own copy of ``rtl/``, ``sva/`` and
``tests/`` (never in the product) and run against its killing test with the
flags of ``make test``; columns and kill rule as for ps2_host. The lines were
drawn once with seed 20261219 from the 676 candidate statements of
``rtl/uart/uart*.sv`` (the top level has logic, its two loopback muxes;
the package only declares)::

  grep -nHE '(<=| = |==|!=|&&|\|\||\bif \(|: begin$)' rtl/uart/uart*.sv \
  | grep -vE ':[0-9]+:\s*(//|localparam|parameter|input|output|typedef|\$fatal|default:)' \
  | grep -vE '_pkg\.sv:|begin : g_|if \(!presetn\)' \
  | shuf --random-source=<(yes 20261219) -n 60

The first 30 lines that qualify (a fault on the line can change the block's
ports) were taken, draws 1 to 36; six did not: four reset values of
registers always written before they are read (``uart_tx.sv:215``,
``uart_baud_detect.sv:144``, ``uart_rx.sv:182``, ``uart_rx.sv:183``), the
reset value of the RX timeout's armed flag, reloaded in the first cycle
after reset (``uart_rx.sv:275``), and the transmitter's unreachable
``default`` arm (``uart_tx.sv:176``).

============== ======= ======= ====
unit           mutants control data
============== ======= ======= ====
apb_regs       14      5       9
rx             4       3       1
tx             4       3       1
baud_detect    4       4       0
fifo           1       1       0
baud_gen       1       1       0
sync_cell      1       0       1
uart (top)     1       1       0
all            30      18      12
============== ======= ======= ====

Control lines (state, enables, compares, counter loads): m02, m04 to m06,
m10, m12, m13, m15, m17, m18, m20 to m22, m25 to m28, m30.

Result (``make mutants BLOCK=uart``): 30 of 30
killed, none waived, so no equivalence proof was needed; 20 fell to a bound
checker's assertion, 10 to a bench's model or check. 13 killing runs are
unit runs; the register file has no unit bench, so its mutants, the
synchronizer's, the top level's and m06 are killed by top-level runs
(``registers``, ``latency``, ``tx_flow`` and the 0.2 s corner run). Three
drawn faults first survived their first killing run and are caught by a
check of this specification: m06 (a stale phase after RX_EN cleared just
before a stop bit's sample point pushes a character on re-enable) by the
corner bench's RX_EN sweep, m11 (RTS and DMA requests one cycle late) by
``latency``'s t + 2 request edge, m29 (TX_BUSY read from the FIFO) by the
corner bench's TX_BUSY with a character on the line. The corner bench's
other checks were written after the draw, for drawn lines the existing runs
do not reach; each also fails on its mutant with every checker removed. On
a shared 8-core machine (load 27), with a ccache from an earlier run, the
target took 18 min 35 s of wall time and 17 CPU-minutes.

Known issues
============

The README keeps the current list, a line and a reason each.
