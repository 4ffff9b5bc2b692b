=====================================================
olive_sync: CAN bit timing and synchronization engine
=====================================================

.. contents::
   :depth: 2

Overview
========

olive_sync is the bit-timing and synchronization layer of a classic CAN node for ARINC 825
networks on long aircraft harnesses. From one 40 MHz clock it makes time quanta, runs the four
bit segments, hard-syncs at start of frame, resyncs on recessive-to-dominant edges with an
SJW-limited correction measured at clock resolution, and gives exactly one sample point and one
transmit point per bit. At the sample point it compares the driven bit with the value read back.
It watches the bus and its own output for a stuck dominant level and holds its five timing values,
the operating mode and the triple-sampling switch in shadowed registers behind an SPI slave.

Beyond the bit timing it has what production CAN controllers and safety-rated interface parts
carry: listen-only and two loopback modes (`Operating modes`_), optional triple sampling
(`Triple sampling`_), a measurement of the node's own loop delay (`Loop-delay measurement`_),
synchronization statistics (`Register map`_), and three integrity features against single-event
upsets and corrupted host transfers (`Integrity`_): a configuration lock, parity and a
plausibility check on the active configuration with a fail-silent transmitter and recovery on the
default set, and CRC-8 on the SPI frames.

Automotive sample-point settings give sporadic bit errors on long harnesses, where loop delay and
accumulated jitter eat the margin before the sample point ("ARINC 825-2007 airborne CAN protocol",
section 5.1). Hence the default sample point at 81.25 %, a PROP_SEG that covers a 1 us round trip,
and phase error measured at clock rather than quantum resolution.

It does no bit stuffing, CRC, framing or error counting. Those belong to a bit-stream layer that
sits on the bit interface (`Bit interface`_); companion blocks provide it, each with its own
specification (the first is olive_bsp, the CAN bit-stream processor).

This text specifies olive_sync release 1.0: every feature below is in the RTL and tested at the
top level, and the release checks of `Verification and sign-off`_ pass. From 1.0 on olive_sync
changes by fixes only; new function goes into companion blocks.

::

                  +------+   +-----------+ rx_level  +--------+  action  +---------+ tx_point_r
  i_can_rx ------>| sync |-->| rx_filter |-rx_fall-->| resync |--------->| seg_fsm |--sample_point_r-->
                  +------+   +-----------+           +--------+ position +---------+  sampled_bit_r
                                  | pending            ^  ^  ^  segment   |   | sample_now, bit_end
                                  |          hs_enable |  |  +-----------+   |
                                  |          +---------+  | tx_dominant      v
                                  |          | bus_mon  |<-+------------ sample_now, rx_level
                                  |          +----------+  |
  i_tx_bit, i_tx_enable ----------+----------------->+---------+
  o_can_tx <---------------------------------------- | tx_ctrl | <-- tx_point_r, sample_now
                                  |                  +---------+
                                  v
  SPI pins -> 3 x sync -> spi_slave <--rd/wr--> regs <--shadow/active--> cfg --active timing--> all

=============  ==============================================================================
unit           what it owns
=============  ==============================================================================
``sync``       two-flop synchronizer wrapper with a reset level parameter
``rx_filter``  glitch filter with a fixed delay of one quantum; recessive-to-dominant strobe
``seg_fsm``    prescaler, position in the bit, segment state, sample and transmit points,
               the sampled bit, applying the synchronization action
``resync``     edge eligibility, phase error, hard sync or resync, the SJW limit
``bus_mon``    run of recessive sample values (hard sync enabled, bus idle), bus dominant timeout
``tx_ctrl``    transmit-bit latch, output flop, bit-error compare, transmit dominant timeout
``spi_slave``  SPI mode 0 framing, staging of writes, drop rules, read shift-out
``regs``       register file: identification, control, status, flags, mask, shadow, counters
``cfg``        shadow-to-active transfer: derived values, validation, commit at bus idle
``top``        wiring and the top-level parameters
=============  ==============================================================================

Every module is ``olive_sync_<unit>`` in ``rtl/olive_sync/olive_sync_<unit>.sv``; shared types and
constants are in ``olive_sync_pkg``.

Conventions
-----------

* Levels: 1 is recessive, 0 is dominant, on every CAN signal (``i_can_rx``, ``o_can_tx``,
  ``i_tx_bit``, ``o_sampled_bit``).
* "Clock *t*" is one cycle of ``i_clk``. A *strobe* is high for exactly one clock. A signal
  "registered" or a "flop" changes only at a rising edge of ``i_clk``.
* A *combinational* unit output (named without ``_r`` inside the RTL) is valid within the clock it
  describes. Every top-level output is driven from a flop.
* *P* is the active prescaler, *S* = 2 the synchronizer depth.

Ports
=====

Top level ``olive_sync_top``:

====================  ===  =====  =======  =======  ================================================
port                  dir  width  reset    kind     meaning
====================  ===  =====  =======  =======  ================================================
``i_clk``             in   1      n/a      clock    40 MHz, the only clock
``i_rst_n``           in   1      n/a      level    synchronous reset, active low
``i_can_rx``          in   1      n/a      async    receive line from the transceiver (RXD)
``o_can_tx``          out  1      1        level    transmit line to the transceiver (TXD)
``i_spi_sclk``        in   1      n/a      async    SPI clock, idles low (mode 0)
``i_spi_cs_n``        in   1      n/a      async    SPI chip select, active low
``i_spi_mosi``        in   1      n/a      async    SPI data in
``o_spi_miso``        out  1      0        level    SPI data out
``o_spi_miso_oe``     out  1      0        level    output enable for ``o_spi_miso``
``i_tx_bit``          in   1      n/a      level    next bit to transmit, 1 = recessive
``i_tx_enable``       in   1      n/a      level    this node transmits the bit (enables bit-error check)
``o_tx_point``        out  1      0        strobe   transmit point: ``i_tx_bit`` is taken in this clock
``o_sample_point``    out  1      0        strobe   sample point: ``o_sampled_bit`` is new
``o_sampled_bit``     out  1      1        level    value sampled at the latest sample point
``o_bit_error``       out  1      0        strobe   bit error, in the clock of ``o_sample_point``
``o_hard_sync``       out  1      0        strobe   a hard synchronization was made
``o_resync``          out  1      0        strobe   a resynchronization was made (non-zero correction)
``o_bus_idle``        out  1      0        level    at least 11 consecutive recessive sample values
``o_hs_enabled``      out  1      0        level    at least 10 consecutive recessive sample values
``o_irq``             out  1      0        level    any flag set whose mask bit is set
``o_mode``            out  2      0        level    committed operating mode (``op_mode_e``)
====================  ===  =====  =======  =======  ================================================

Parameters
==========

====================  =======  ===========  ===================================================
parameter             default  legal        meaning
====================  =======  ===========  ===================================================
``PRESCALER``         5        1..255       reset value of the prescaler (clocks per quantum)
``PROP_SEG``          8        1..32        reset value of PROP_SEG in quanta
``PHASE_SEG1``        4        1..16        reset value of PHASE_SEG1 in quanta
``PHASE_SEG2``        3        2..16        reset value of PHASE_SEG2 in quanta
``SJW``               3        1..16        reset value of SJW in quanta, at most ``PHASE_SEG2``
``DOM_TIMEOUT_CLKS``  40000    16..1048575  dominant timeout, clocks (40 000 = 1 ms)
``SPI_MAX_BYTES``     8        1..8         most data bytes in one SPI frame
====================  =======  ===========  ===================================================

The default timing is the 500 kbit/s set of "ARINC 825-2007 airborne CAN protocol", section 2.2:
a 125 ns quantum, 1 + 8 + 4 + 3 = 16 quanta = 2 us, sample point at 13/16 = 81.25 %. A parameter set
that the configuration check would refuse (`Configuration`_) stops elaboration with ``$error``.

``DOM_TIMEOUT_CLKS`` (D) sets both dominant timeouts (`Bus monitor`_, `Transmit control`_). Choose
it above the longest dominant run of legal traffic at the slowest timing set in use: 18 bits (five
dominant frame bits, the erroneous bit and 12 bits of superposed error flags). The configuration
check does not compare the two. With D = 1 200, for example, the legal set 255/8/4/3/3 (PRESCALER,
PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW; 4 080 clocks a bit) releases every dominant bit the node
transmits, an acknowledge included, before its sample point, and raises the bus timeout on every
dominant bit received. The default, 40 000 clocks, covers 18 bits of up to 2 222 clocks (about
18 kbit/s).

Clock, reset and latencies
==========================

One clock, ``i_clk``, 40 MHz. The quantum is a one-clock enable, never a clock. ``i_rst_n`` is
synchronous and active low; every control register is reset and nothing relies on an initial
value. Reset may be applied at any time, mid-frame included; after it the block integrates on the
bus again (hard sync is enabled only after 10 recessive sample values).

The four asynchronous inputs each pass one ``olive_sync_sync`` (two flops) reset to the input's
idle level: ``i_can_rx`` 1, ``i_spi_sclk`` 0, ``i_spi_cs_n`` 1, ``i_spi_mosi`` 0. Nothing else
synchronizes. The SPI port is oversampled in the clock domain.

Fixed latencies, in rising edges of ``i_clk``:

==============================================  =========  ==========================================
path                                            clocks     note
==============================================  =========  ==========================================
``i_can_rx`` to filtered level ``rx_level``     S + P      from the first edge that samples the new
                                                           level; P + 2 = 7 with the defaults
edge clock (``rx_fall``) to ``o_hard_sync``,    1          strobes are flops of the edge clock's
``o_resync``, and to ``o_tx_point`` of a bit               decision
that starts at the edge
first clock of a bit to ``o_tx_point``          1
``o_tx_point`` to ``o_can_tx``                  1          ``o_can_tx`` shows the new bit from the
                                                           clock after ``o_tx_point``
sample clock to ``o_sample_point``,             1          the three are in the same clock
``o_sampled_bit``, ``o_bit_error``
``i_spi_cs_n`` (either edge) to                 S          the synchronizer and the enable's flop,
``o_spi_miso_oe``                                          from the first edge that samples the new
                                                           level; at a frame end the enable falls
                                                           in the clock ``o_wr_apply`` rises
``i_spi_cs_n`` rise to register update          S + 1      see `SPI port`_
shadow write to derived values ready            11         see `Configuration`_
upset in the active set to ``o_can_tx``         2          see `Integrity`_
recessive
==============================================  =========  ==========================================

The modes, triple sampling, the loop-delay measurement and the integrity features add no flop to
the receive path: the latency from ``i_can_rx`` to ``rx_level`` and every sample point are the
same with them on or off.

Receive path and the glitch rule
================================

``rx_filter`` holds the filtered level ``rx_level`` (reset recessive) and a count of consecutive
synchronized samples that differ from it. The count clears in every clock whose sample equals
``rx_level``; the level takes the new value in the clock where the synchronized input has shown it
on P + 1 consecutive clocks. So:

* a real edge reaches ``rx_level`` P + 1 clocks after the synchronizer output first shows it
  (P clocks of qualification and the output flop), S + P clock edges after the first edge that
  samples it at the pin; the delay is the same for every edge;
* any pulse covering at most P samples is removed: every pulse shorter than one quantum;
* ``rx_fall`` is a strobe in the first clock in which ``rx_level`` is dominant;
* ``pending`` is high while the count is non-zero (a transition is being qualified).

Edge detection, synchronization and sampling all use ``rx_level``, so the filter shifts the whole
received frame by a constant and moves no sample point relative to the bus. The input latency
S + P is part of the node delay that PROP_SEG budgets, like the transceiver's.

Stated limit. A glitch is indistinguishable from the bounce of a real edge when it begins before the
filter has passed that edge. If a glitch starts *a* clocks after a real edge reached the
synchronizer output (a <= P) and ends *g* clocks later, the count restarts at its end and the edge
reaches ``rx_level`` at a + g + P clocks instead of P: a glitch lying within one quantum of a real
edge (a + g <= P) moves a sample point synchronized on that edge by at most one quantum. A glitch
that starts at least P + 1 clocks (one quantum and one clock) after every real edge, and ends at
least one quantum before the next, never moves a sample point and never changes a sampled value. A glitch just *before* an edge, separated from it by at least one sample of the old
level, has no effect.

Bit timing
==========

Segments and positions
----------------------

The position counts clocks from the first clock of SYNC_SEG (position 0). With TQ = P clocks:

==============  ==================  =====================  ============================
segment         quanta              positions (clocks)     defaults (P = 5)
==============  ==================  =====================  ============================
SYNC_SEG        1                   0 .. P-1               0 .. 4
PROP_SEG        PROP_SEG            P .. (1+PROP)P-1       5 .. 44
PHASE_SEG1      PHASE_SEG1          (1+PROP)P .. SP-1      45 .. 64
PHASE_SEG2      PHASE_SEG2          SP .. N-1              65 .. 79
==============  ==================  =====================  ============================

* N = (1 + PROP_SEG + PHASE_SEG1 + PHASE_SEG2) x P, the bit length in clocks (80).
* SP = (1 + PROP_SEG + PHASE_SEG1) x P, the *sample clock* (65): the boundary after quantum 13.
  ``rx_level`` in the clock at position SP is the sampled bit. Relative to the synchronizing edge the
  sampled bus instant is therefore exactly SP clocks, 1625 ns with the defaults.
* SJWP = SJW x P, the largest correction in clocks (15).
* The *transmit point* is the first clock of each bit (position 0, or the edge clock of a bit that
  starts at an edge).

These values, and (1 + PROP_SEG) x P, are computed by ``cfg`` when a configuration is prepared and
held in flops (``timing_derived_t``). The per-clock logic is counters, adders and compares; nothing
multiplies or divides per clock. The longest legal bit is 65 quanta x 255 = 16 575 clocks
(15-bit position); SJWP is at most 4 080.

The bit-end and quantum-end compares of ``seg_fsm`` are bounded, as a backstop against any value
the derived set may hold: a position at or beyond ``bit_last`` ends the bit (``>=``, not ``==``),
a position at or beyond 16 574 (the last clock of the longest legal bit) ends it whatever
``bit_last`` says, a shortening whose sum c + SJWP reaches ``bit_last`` or 16 574 and a lengthening at a position at
or beyond 16 574 end the bit in that clock (so no correction steps the position past the longest
legal bit), and a prescaler count whose next value is at or beyond P ends the quantum. With
every legal set these compares give exactly the bits of the table; with any other value bits keep
ending, so sample points, the sampled-bit stream and the bus-idle count keep running
(`Recovery on the default set`_).

The table gives the segments in quanta. The segment *register* shows PHASE1 in the sample clock
itself and PHASE2 from position SP + 1: the sample clock is the boundary between the two.

``seg_fsm`` also keeps the prescaler count (clock within the quantum, restarting with every bit
start and every synchronization) and the segment state, a register of type ``segment_e``
(SEG_SYNC, SEG_PROP, SEG_PHASE1, SEG_PHASE2). The segment moves forward only: SYNC to PROP when
the position reaches P, PROP to PHASE1 at (1+PROP)P, PHASE1 to PHASE2 at the sample clock, and back
to SYNC at a bit start or a synchronization that restarts the bit. "Before the sample point" means
segment != SEG_PHASE2; the sample clock itself is before the sample point. The segment is readable in
STATUS.

Phase error
-----------

Phase error is measured at clock resolution, from the position *c* of the edge clock (the clock in
which ``rx_fall`` is high):

* edge before the sample point (segment != SEG_PHASE2, including the sample clock): late edge,
  e = c >= 0;
* edge after the sample point (segment = SEG_PHASE2): early edge, e = c - N < 0, where N is the
  length of the current bit (the position always runs to N - 1 unless shortened, see below).

Edge eligibility
----------------

An edge is *eligible* when all hold in the edge clock:

1. ``rx_fall`` is high (a recessive-to-dominant transition of ``rx_level``);
2. the value sampled at the previous sample point (``o_sampled_bit``, reset recessive) is
   recessive;
3. no synchronization has happened since the previous sample point. The flag ``synced`` is set by
   every action other than NONE and cleared in a sample clock that takes its sample.

Action table
------------

The action is combinational in the edge clock (``sync_action_e``) and applied by ``seg_fsm`` at
the end of it:

=====================================  ================  ============================================
condition (eligible edge)              action            effect
=====================================  ================  ============================================
hard sync enabled, before the SP       ``ACT_RESTART``   edge clock becomes position 0; no transmit
                                                         point (the bit restarts, ``o_can_tx`` holds)
hard sync enabled, after the SP        ``ACT_NEW_BIT``   edge clock becomes position 0 of the next
                                                         bit, with its transmit point
late, c = 0                            ``ACT_NONE``      e = 0, no correction, not a synchronization
late, node drives dominant             ``ACT_NONE``      own echo: ignored (ISO 11898-1 transmitter
                                                         rule)
late, 0 < e <= SJWP                    ``ACT_RESTART``   full correction: as a hard sync
late, e > SJWP                         ``ACT_LENGTHEN``  PHASE_SEG1 lengthened by SJWP: next
                                                         position c + 1 - SJWP
early, -e <= SJWP                      ``ACT_NEW_BIT``   full correction: next bit starts at the edge
early, -e > SJWP                       ``ACT_SHORTEN``   PHASE_SEG2 shortened by SJWP: next position
                                                         c + 1 + SJWP, or 0 when that equals N
not eligible                           ``ACT_NONE``
=====================================  ================  ============================================

"Node drives dominant" is the transmit level (`Transmit control`_) dominant in the edge clock;
outside LOOPBACK_INTERNAL that is ``o_can_tx`` = 0. The rule never blocks a hard sync
(a transmitter hard-syncs on the echo of its own start of frame) nor an early edge.

A full correction equals a hard sync: after it the next sample clock is exactly SP clocks after the
edge clock, or the next bit starts at the edge clock. A limited correction moves the bit by exactly
SJWP, a whole number of quanta, so the prescaler count is not disturbed. Position invariants: the
position is always below N; after ``ACT_RESTART`` and ``ACT_NEW_BIT`` it is 1 in the next clock.

Strobe ordering
---------------

::

   position   0 1 2 ........ SP ........ N-1 | 0 1 ...
   tx_point   ^ (internal)                   | ^
   sample          ..........^.............. |
   o_tx_point   ^ (one clock later)          |   ^
   o_can_tx       new bit -------------------|----- next bit

* Transmit points and sample points strictly alternate, one of each per bit.
* ``ACT_NEW_BIT`` and ``ACT_SHORTEN`` end a bit early; the next transmit point is at the edge clock
  (``ACT_NEW_BIT``) or at the shortened end.
* ``ACT_RESTART`` before the sample point issues no second transmit point and the transmitted value
  holds; the bit's one sample point comes in the restarted timing. A hard sync at position 0 is a
  restart that changes no timing; its transmit point is the ordinary one of position 0.
* An edge in the sample clock is a late edge: the sample is not taken in that clock, and comes at
  the corrected position.
* At most one synchronization per sample-point interval.

Difference from ISO 11898-1
---------------------------

ISO 11898-1 (CAN data link layer and physical signalling, clause on bit timing and
synchronization) measures phase error in whole quanta: an edge inside SYNC_SEG has e = 0 and is not
corrected. Here e is measured in clocks and an edge inside SYNC_SEG at position 1..P-1 is corrected
by that many clocks. The residual error of a fully corrected bit is at most the one-clock
uncertainty of the synchronizer, not one quantum: on a long harness with the default P = 5 this
keeps the sample point within 25 ns of its ideal place instead of 125 ns. The SJW limit is applied to
the clock-resolution error, so "limited" means ``|e| > SJW x P`` clocks. Eligibility, the transmitter
rule and one synchronization between two sample points follow ISO 11898-1.

Information processing time
---------------------------

The next ``o_tx_point`` comes at the earliest in the clock after ``o_sample_point`` (an early
edge in the clock after the sample clock): a layer that registers its next ``i_tx_bit`` in the
clock after ``o_sample_point`` always meets the transmit point. Without an early edge the interval is (PHASE_SEG2 - SJW) x P
clocks or more.

Triple sampling
---------------

With SAM set in the set in use (the active configuration, SAM 0 on the default set of
`Recovery on the default set`_) the sampled bit is the majority of three samples of
``rx_level``: at position SP - 2P (``sam_first_pos``), at SP - P (``sam_second_pos``), and in the
sample clock SP itself. SP - 2P = (PROP_SEG + PHASE_SEG1 - 1) x P is at least P, so all three lie in
PROP_SEG or PHASE_SEG1. Both positions are computed by ``cfg`` with the other derived values.

* ``seg_fsm`` takes the first and second samples in a clock at their position whose action is
  ``ACT_NONE``, and marks each as taken. Every synchronization (action other than ``ACT_NONE``) and
  every sample clock that takes its sample clear both marks: samples taken before a
  synchronization are discarded, and the positions are passed again in the corrected timing
  (a restart runs from position 1; a lengthening steps the position back by SJWP - 1).
* In the sample clock the *sample value* is the majority of the three when both earlier samples are
  marked taken, and ``rx_level`` alone otherwise. (With one sample missing the majority of the
  remaining two and the sample-clock value, counted twice, is the sample-clock value.) A missing
  sample happens only after a lengthening that steps the position back to beyond that sample's
  position: an edge at c > SP - 2P + SJWP - 1 for the first sample, c > SP - P + SJWP - 1 for the
  second, which needs SJW <= 2.
* The sample value is what ``o_sampled_bit`` shows, what the bit-error compare uses and what the bus
  monitor counts. Edge detection and synchronization are unchanged: they use ``rx_level``.
* With SAM clear the sample value is ``rx_level`` in the sample clock, exactly as without the
  feature. The sample clock does not move in either case.

So a disturbance that covers only one of the three samples, even one long enough to pass the
filter, does not change the sampled bit; one that covers two of them does.

Bit interface
=============

* ``o_tx_point``: ``tx_ctrl`` latches ``i_tx_bit`` and ``i_tx_enable`` in this clock; ``o_can_tx``
  drives the latched bit from the next clock until the next transmit point.
* ``o_sample_point`` with ``o_sampled_bit``: the value at the sample clock. ``o_sampled_bit`` holds
  until the next sample point.
* ``o_bit_error``: with ``o_sample_point``, when the latched ``i_tx_enable`` is 1 and the bit on
  ``o_can_tx`` differs from the sampled one. Arbitration and ACK masking are the bit-stream layer's.
* ``o_hard_sync``, ``o_resync``: one clock after the edge clock. A full or limited resync raises
  ``o_resync``; a hard sync raises ``o_hard_sync``; ``ACT_NONE`` raises neither.
* ``o_bus_idle``, ``o_hs_enabled``: levels from the bus monitor.
* ``o_mode``: the committed operating mode, from the active-set flop; while FAIL_SILENT is set it
  shows the flop as hit, and the mode in use is NORMAL (`Recovery on the default set`_). In
  LISTEN_ONLY the layer
  sends no acknowledge and no error flag; in the loopbacks it acknowledges its own frames.

Bus monitor
===========

``bus_mon`` counts consecutive recessive sample values (saturating at 11); a dominant sample clears
the count and so does reset. The value counted is the sample value of `Triple sampling`_ (with SAM
clear, ``rx_level`` in the sample clock). The count and its two levels change at the end of the sample clock,
so they are valid in the clock of ``o_sample_point``:

* count >= 10: hard sync enabled. Ten recessive bits end only after the second intermission bit
  (ACK delimiter + 7 EOF + 2, or an error or overload delimiter + 2), so the next
  recessive-to-dominant edge is a start of frame, including one in the third intermission bit.
* count >= 11: bus idle, the condition for committing a configuration.

Bus dominant timeout: ``rx_level`` dominant for more than ``DOM_TIMEOUT_CLKS`` consecutive clocks.
The level BUS_DOM_TIMEOUT is high from the clock after the (D + 1)-th consecutive dominant clock
(D = ``DOM_TIMEOUT_CLKS``) until the clock after ``rx_level`` is recessive again; its rise sets the
sticky flag. A run of exactly D dominant clocks raises nothing.

Transmit control
================

``tx_ctrl`` holds ``o_can_tx`` (reset recessive) and the latched enable (reset 0).

``tx_ctrl`` has two output flops: the *transmit level* ``tx_level`` (the bit the node transmits,
after the dominant-timeout release and the holds of `Operating modes`_ and `Integrity`_) and the
pin flop ``o_can_tx``. In NORMAL and LOOPBACK_EXTERNAL the two are equal in every clock. The
transmit level drives the transmitter rule of resync, the bit-error compare and, in
LOOPBACK_INTERNAL, the receive path.

Bit error: in the sample clock, when the latched enable is 1, the mode is not LISTEN_ONLY and the
transmit level differs from the sample value (`Triple sampling`_), ``o_bit_error`` is high in the
next clock (with ``o_sample_point``).

Transmit dominant timeout: the transmit level is never dominant for more than D + 1 consecutive
clocks. In the (D + 1)-th consecutive dominant clock the output flop is loaded recessive, the release
level TX_DOM_RELEASE rises and the sticky flag is set. This releases the bus as a transceiver's TXD
timeout does ("ARINC 825-2007 airborne CAN protocol", section 2.4). While released, ``o_can_tx``
stays recessive; the release ends at the first transmit point at which ``i_tx_bit`` is recessive,
and the following transmit points drive normally. A release that starts in the clock of a transmit
point is not ended by that transmit point; it ends at a later one with a recessive bit. A transmit
point with a dominant bit while released keeps the output recessive and the release on. The
timeout works the same in every mode; in LOOPBACK_INTERNAL it watches the transmit level that feeds
the receive path.

Loop-delay measurement
----------------------

In NORMAL and LOOPBACK_EXTERNAL ``tx_ctrl`` measures the node's own loop delay: TXD through the
transceiver and the cable and back to RXD.

* Start: a clock in which ``o_can_tx`` goes from recessive to dominant (the pin flop is loaded
  dominant while it holds recessive) arms the measurement; the count is 0 in the first dominant
  clock of the pin and rises by one every clock (saturating at 0xFFFF).
* End: the first clock with ``rx_fall`` while armed. With count M in that clock and
  LAT = S + P + 1 = P + 3 clocks (synchronizer, filter, and the clock in which the pin changes),
  M >= LAT records a measurement: ``o_loop_valid`` is high in the next clock with
  ``o_loop_delay`` = M - LAT. An edge with M < LAT cannot be the node's echo and disarms without a
  record. A sample clock while armed without ``rx_fall`` closes the window without a record (an
  echo that never comes is a bit error already).
* Late echo: a recorded echo whose edge clock has segment PHASE_SEG1 or PHASE_SEG2 (position at or
  after (1 + PROP_SEG) x P, the end of PROP_SEG) also raises ``o_loop_late``, the event of the flag
  LOOP_DELAY_LATE: the node's own loop delay has used the arbitration budget of PROP_SEG.

With the pin changing right after a clock edge and the echo arriving L ns later, the register reads
floor(L / 25 ns): within one clock of the pin-to-pin delay, never above it. For a bit that starts
at its transmit point the pin goes dominant at position 2, so the echo is late exactly when

  LOOP_DELAY >= PROP_SEG x P - S - 3 clocks, the *own-loop budget*: 35 clocks = 875 ns with the
  defaults.

LOOP_DELAY_LAST holds the latest record, LOOP_DELAY_MAX the largest since reset or CLEAR_COUNTERS.
The measurement ends at the first receive edge of the window, whoever drove it: when another node
starts its dominant bit together with this one (a start of frame in arbitration) the record can be
shorter than the own loop.
In LISTEN_ONLY and LOOPBACK_INTERNAL the pin never goes dominant and nothing is measured.

Operating modes
===============

The mode is a configuration field like the five timing fields: written to SHADOW_MODE, checked and
committed with the timing set at the idle bit boundary (`Configuration`_), so that a mode change
never cuts a frame. Reset gives NORMAL.

==================  ====  ====================================================================
mode                code  behaviour
==================  ====  ====================================================================
NORMAL              0     as described above
LISTEN_ONLY         1     transmit level and ``o_can_tx`` held recessive in every clock, whatever
                          ``i_tx_bit`` and ``i_tx_enable`` say; no bit error; synchronization,
                          sampling, the bus monitor and every diagnostic run. Since the node never
                          drives dominant, the transmitter rule never applies.
LOOPBACK_INTERNAL   2     the receive filter takes the transmit level instead of the synchronized
                          pin (the selection is after the synchronizer, so no asynchronous signal
                          is multiplexed); ``o_can_tx`` is held recessive and ``i_can_rx`` is
                          ignored. The transmit level reaches ``rx_level`` P + 1 clocks after it
                          changes. Transmit timeout, transmitter rule and bit error work as in
                          NORMAL.
LOOPBACK_EXTERNAL   3     drives and receives the pins as NORMAL
==================  ====  ====================================================================

Codes 4 .. 255 are refused at commit. The committed mode is the output ``o_mode`` and STATUS2 bits
2..1; while FAIL_SILENT is set the mode in use is NORMAL whatever they show
(`Recovery on the default set`_). The holds act on the flops in the clock after the commit, the
first clock of the next bit. When a hold ends, the transmit level and ``o_can_tx`` stay recessive
until the next transmit point loads a bit; a bit offered during the hold is not kept.

Configuration
=============

Seven 8-bit fields: the five timing fields PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW
(``timing_t``), and MODE and SAM (``mode_cfg_t``).

==============  ===========  ===============================================
field           legal        why
==============  ===========  ===============================================
PRESCALER       1 .. 255     clocks per quantum
PROP_SEG        1 .. 32      quanta
PHASE_SEG1      1 .. 16      quanta
PHASE_SEG2      2 .. 16      two quanta of information processing time
SJW             1 .. 16      and SJW <= PHASE_SEG2
MODE            0 .. 3       ``op_mode_e``; reset NORMAL (0)
SAM             0 .. 1       1 = triple sampling; reset 0
==============  ===========  ===============================================

A set is *refused* when a field is outside its range, SJW > PHASE_SEG2, or the parity of a shadow
field does not match the parity stored with its write (`Integrity`_); nothing else refuses it.

Shadow and active sets:

* SPI writes go to the shadow registers (any 8-bit value is stored) and set *pending*.
* After every shadow write ``cfg`` recomputes the shadow set's derived values with a sequential
  shift-and-add multiplier and then their parity. With the write in clock w (``o_shadow_written``
  high), the derived values and their parity are *ready* from clock w + 11; a write in between
  restarts the count. The commit waits for ready.
* Commit condition, all in one clock: pending, derived values ready, the last clock of a bit that
  ends normally (``bit_end``: position N - 1 and ``ACT_NONE``), bus idle, no SPI frame in progress
  (``busy`` low), filter ``pending`` low and ``rx_level`` recessive.
* At commit the whole shadow set is checked. Accepted: the active set and its derived values change
  together at the end of that clock (the *commit clock*), so the next bit is the first with the new
  timing and mode, and the flag CONFIG_COMMITTED is set. Refused: the active set is unchanged, the
  flag CONFIG_REFUSED is set and its counter counts. Either way pending clears; the shadow keeps
  what was written. The flag's event is the first clock of the next bit, the clock after the commit
  clock; the flag reads 1 (for a refusal, CONFIG_REFUSED_COUNT its new value) and ``o_irq`` rises
  (with the flag's mask bit set) two clocks after the commit clock.
* STATUS.SHADOW_VALID shows whether the current shadow set would be accepted.
* A write in the middle of a frame therefore takes effect only after that frame and 11 recessive
  bits. If the bus never goes idle, pending stays set and the active set does not change.
* Reset puts the parameter values (and NORMAL, SAM 0) in shadow and active sets and clears
  pending.

SPI port
========

Mode 0 (CPOL = 0, CPHA = 0), MSB first. The three inputs are synchronized and oversampled:
SCLK up to 5 MHz (8 clocks a period) with high and low phases of at least 4 clocks; CS_n low at least
4 clocks before the first SCLK rise and after the last SCLK fall, and high at least 4 clocks between
frames; MOSI stable 2 clocks either side of the SCLK rise.

::

   CS_n  ‾‾\____________________________________ ... ______/‾‾‾
   SCLK  ____/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_ ... _/‾\___
   MOSI  ---<W/R><A6 ><A5 >...<A0 ><D7 >..........<D0 >-------
   MISO  ___0____0____0_..._0____<D7 ><D6 >...... <D0 >_______   (read frame)
          master samples MOSI and MISO on the SCLK rise

Frame: a command byte, bit 7 = 1 for write and 0 for read, bits 6..0 the address; then 1 to
``SPI_MAX_BYTES`` data bytes to consecutive addresses (the address wraps from 0x7F to 0x00).

* Write frames are staged whole in ``spi_slave`` and applied together in one clock after CS_n rises,
  so the registers written in one frame change together: the five timing fields need
  ``SPI_MAX_BYTES`` >= 5 and the whole set 0x08 .. 0x0E needs 7. A set written in several frames
  can be committed in part, or refused, when the bus is idle between the frames (`Configuration`_).
  ``o_wr_apply`` is high from the S-th clock edge after the first edge that samples CS_n high, and
  the registers hold the new values from the (S + 1)-th.
* Drop rules, applied when CS_n rises, to read and write frames alike: a frame whose SCLK rise count
  is not a multiple of 8, or with no data byte (including an empty frame), or with more than
  ``SPI_MAX_BYTES`` data bytes, is dropped whole: no register changes, SPI_DROP_COUNT counts and the
  flag SPI_DROPPED is set.
* Reads: MISO is 0 during the command byte. Each data byte is fetched when the previous byte's last
  bit is sampled and its MSB is driven at once; every later bit is driven after the SCLK rise that
  sampled the previous one, about 3 clocks after that rise, leaving the master at least 4 clocks of
  set-up at 5 MHz. Registers 0x18..0x2F (counters and statistics) are read from a snapshot taken
  when the command byte of a read frame completes, so a 16-bit value read in one frame is
  consistent; other registers are read live when their byte is fetched. Reads have no side effects.
* ``o_spi_miso_oe`` is the synchronized CS_n inverted: high while a frame is in progress. It
  changes at the S-th clock edge after the first edge that samples the new CS_n level, either edge
  (`Clock, reset and latencies`_). ``o_spi_miso`` is 0 whenever the enable is low.
* ``busy`` (to ``cfg``) is high from the synchronized CS_n fall through the clock in which its rise
  is seen, and for a write frame through the clock in which it is applied.
* A frame that is already in progress when reset ends is ignored: a frame is tracked only from a
  CS_n fall after the synchronized CS_n has been high for three clocks.
* Unmapped addresses read 0x00 and ignore writes; read-only registers ignore writes. Neither drops
  the frame.

CRC-protected frames
--------------------

CONTROL.SPI_CRC_EN selects the frame format. The slave takes the bit when it sees a frame start
(synchronized CS_n fall), so a write to it takes effect from the next frame; the frame that writes it
is checked by the rule in force at its start.

CRC-8: polynomial x^8 + x^2 + x + 1 (0x07), initial value 0xFF, bits processed MSB first as they
are shifted, no reflection, no final XOR. Its Hamming distance is 4 for codewords up to 127 bits
(the x + 1 factor catches every odd number of bit errors, and the degree-7 primitive factor gives
x a period of 127), so every 1-, 2- and 3-bit error in the covered bytes of any frame of this port
(at most 88 bits: the command, LEN, eight data bytes and the CRC byte, under 127) is detected. With no final XOR, running the CRC over a message followed by its own CRC byte leaves 0.

* Write frame: ``CMD, LEN, D0 .. D(LEN-1), CRC`` with CRC over CMD, LEN and the data bytes. The
  slave runs the CRC over every MOSI bit of the frame; the *residue* is the CRC over all its bytes,
  the last (the CRC byte) included. The frame is applied only when the residue is 0, its byte count
  after CMD is exactly LEN + 2 and LEN is 1 .. ``SPI_MAX_BYTES``; it then writes LEN data bytes.
  Frames without CRC keep the format ``CMD, D0 .. D(n-1)``.
* Read frame: MOSI carries ``CMD, LEN`` and then don't-care bytes; MISO carries 0x00 during CMD,
  then ``D0 .. D(LEN-1), CRC`` with CRC over CMD and the LEN returned data bytes. D0 goes out
  during the LEN byte (it is fetched when CMD completes, as without CRC), so the slave knows LEN
  before it needs to choose the byte after D0: after data byte j - 1 the slave sends D(j) while
  j < LEN, the CRC when j = LEN, and 0x00 after it. LEN must be 1 .. ``SPI_MAX_BYTES``.
* Drop rules at CS_n rise, in this order, with CRC on:

  1. SCLK rise count not a multiple of 8, or no byte after CMD: dropped (SPI_DROPPED, counted), as
     without CRC;
  2. write frame whose CRC over all bytes is not 0: *CRC error*, dropped whole: no register
     changes, SPI_CRC_ERROR_COUNT counts and the flag SPI_CRC_ERROR is set; SPI_DROP_COUNT does not
     count it;
  3. write frame with a residue of 0 whose LEN is outside 1 .. ``SPI_MAX_BYTES`` or whose byte
     count after CMD is not LEN + 2, or read frame whose LEN is outside 1 .. ``SPI_MAX_BYTES`` or
     whose byte count after CMD is not LEN + 1: dropped (SPI_DROPPED, counted).

  A dropped read frame has no side effect besides the count and the flag, as without CRC.
* A write frame cut short at any byte boundary is refused: cut inside the data or before its CRC
  byte, it is either a CRC error or, when its last byte happens to equal the CRC of the bytes before
  it, a frame whose byte count after CMD is below LEN + 2, dropped by rule 3. A cut right after
  CMD is dropped by rule 1.
* A bit error in the command's write bit turns a write frame into a read frame, which carries no
  CRC from the host: it is never applied, and it is dropped (its byte count after CMD is LEN + 2,
  not LEN + 1), not counted as a CRC error.

Worked examples (computed by ``tests/olive_sync/common/spi_crc8.py``, a Python model independent of
the RTL):

======================================================  ======================================
frame                                                   bytes
======================================================  ======================================
write the default timing set to 0x08 .. 0x0C            MOSI ``88 05 05 08 04 03 03 69``
read ID (0x00), LEN 1                                   MOSI ``00 01 00``, MISO ``00 5C 44``
======================================================  ======================================

Register map
============

=======  ==========================  ======  ==========  ==================================================
addr     name                        access  reset       fields
=======  ==========================  ======  ==========  ==================================================
0x00     ID                          RO      0x5C        block identifier
0x01     VERSION                     RO      0x10        major 1, minor 0
0x02     CONTROL                     RW      0x00        bit 0 CLEAR_COUNTERS: writing 1 clears 0x18..0x2F,
                                                         reads 0; bit 1 LOCK: writing 1 sets it, only reset
                                                         clears it, reads back; bit 2 SPI_CRC_EN: reads
                                                         back, in force from the next frame. Bits 7..3
                                                         reserved, read 0
0x03     STATUS                      RO      0x08        bit 0 BUS_IDLE, 1 HS_ENABLED, 2 SHADOW_PENDING,
                                                         3 SHADOW_VALID, 4 BUS_DOM_TIMEOUT, 5 TX_DOM_RELEASE,
                                                         7..6 SEGMENT (0 SYNC, 1 PROP, 2 PHASE1, 3 PHASE2)
0x04     FLAGS                       W1C     0x00        bit 0 BIT_ERROR, 1 BUS_DOM_TIMEOUT,
                                                         2 TX_DOM_TIMEOUT, 3 CONFIG_REFUSED,
                                                         4 CONFIG_COMMITTED, 5 SPI_DROPPED,
                                                         6 RESYNC_LIMITED, 7 reserved (0)
0x05     IRQ_MASK                    RW (L)  0x00        one bit per FLAGS bit; bit 7 reads 0
0x06     FLAGS2                      W1C     0x00        bit 0 LOOP_DELAY_LATE, 1 LOCKED_WRITE,
                                                         2 CONFIG_FAULT, 3 SPI_CRC_ERROR, 7..4 reserved (0)
0x07     IRQ_MASK2                   RW (L)  0x00        one bit per FLAGS2 bit; bits 7..4 read 0
0x08     SHADOW_PRESCALER            RW (L)  PRESC.      any value; checked at commit
0x09     SHADOW_PROP_SEG             RW (L)  PROP_SEG
0x0A     SHADOW_PHASE_SEG1           RW (L)  PHASE_SEG1
0x0B     SHADOW_PHASE_SEG2           RW (L)  PHASE_SEG2
0x0C     SHADOW_SJW                  RW (L)  SJW
0x0D     SHADOW_MODE                 RW (L)  0x00        operating mode code, 0..3 accepted
0x0E     SHADOW_SAM                  RW (L)  0x00        triple sampling, 0..1 accepted
0x0F     STATUS2                     RO      0x00        bit 0 FAIL_SILENT, 2..1 MODE (active),
                                                         3 SAM (active), 7..4 read 0
0x10     ACTIVE_PRESCALER            RO      PRESC.      the timing in use
0x11     ACTIVE_PROP_SEG             RO      PROP_SEG
0x12     ACTIVE_PHASE_SEG1           RO      PHASE_SEG1
0x13     ACTIVE_PHASE_SEG2           RO      PHASE_SEG2
0x14     ACTIVE_SJW                  RO      SJW
0x15     ACTIVE_MODE                 RO      0x00        the mode in use
0x16     ACTIVE_SAM                  RO      0x00        the triple-sampling switch in use
0x18     BIT_ERROR_COUNT_LO          RO      0x00        16-bit, saturates at 0xFFFF
0x19     BIT_ERROR_COUNT_HI          RO      0x00
0x1A     RESYNC_LIMITED_COUNT_LO     RO      0x00        16-bit, resyncs limited by SJW, saturates
0x1B     RESYNC_LIMITED_COUNT_HI     RO      0x00
0x1C     SPI_DROP_COUNT              RO      0x00        8-bit, saturates at 0xFF
0x1D     CONFIG_REFUSED_COUNT        RO      0x00        8-bit, saturates at 0xFF
0x1E     PHASE_ERROR_LAST_LO         RO      0x00        signed 16-bit two's complement, clocks
0x1F     PHASE_ERROR_LAST_HI         RO      0x00
0x20     PHASE_ERROR_MAX_LO          RO      0x00        largest magnitude, unsigned 16-bit, clocks
0x21     PHASE_ERROR_MAX_HI          RO      0x00
0x22     PHASE_ERROR_LATE_MAX_LO     RO      0x00        largest late error (e >= 0), signed 16-bit
0x23     PHASE_ERROR_LATE_MAX_HI     RO      0x00
0x24     PHASE_ERROR_EARLY_MAX_LO    RO      0x00        most negative early error (e < 0), signed
0x25     PHASE_ERROR_EARLY_MAX_HI    RO      0x00        16-bit; 0 until an early edge is measured
0x26     RESYNC_COUNT_LO             RO      0x00        16-bit, every ``o_resync``, saturates
0x27     RESYNC_COUNT_HI             RO      0x00
0x28     HARD_SYNC_COUNT_LO          RO      0x00        16-bit, every ``o_hard_sync``, saturates
0x29     HARD_SYNC_COUNT_HI          RO      0x00
0x2A     LOOP_DELAY_LAST_LO          RO      0x00        16-bit, clocks, latest loop-delay record
0x2B     LOOP_DELAY_LAST_HI          RO      0x00
0x2C     LOOP_DELAY_MAX_LO           RO      0x00        16-bit, clocks, largest record
0x2D     LOOP_DELAY_MAX_HI           RO      0x00
0x2E     LOCKED_WRITE_COUNT          RO      0x00        8-bit, frames with a locked write, saturates
0x2F     SPI_CRC_ERROR_COUNT         RO      0x00        8-bit, frames with a CRC error, saturates
other    (unmapped)                          0x00        reads 0x00, writes ignored
=======  ==========================  ======  ==========  ==================================================

(L): ignored while CONTROL.LOCK is set (`Integrity`_). STATUS reset value 0x08: only SHADOW_VALID is
set (the parameter set is legal); STATUS2 resets to 0x00 (NORMAL, SAM off, not fail-silent).

Flags are sticky: an event sets its bit; writing 1 clears it; an event in the clock of the clearing
write wins. Flag events: BIT_ERROR on ``o_bit_error``; BUS_DOM_TIMEOUT on the rise of the bus
timeout level; TX_DOM_TIMEOUT when the transmit release starts; CONFIG_REFUSED and
CONFIG_COMMITTED at commit; SPI_DROPPED on a dropped frame; RESYNC_LIMITED on ``ACT_LENGTHEN`` or
``ACT_SHORTEN``; LOOP_DELAY_LATE on a late echo; LOCKED_WRITE on an applied frame that carried a
locked write; CONFIG_FAULT when FAIL_SILENT rises; SPI_CRC_ERROR on a CRC error. ``o_irq`` is a flop
loaded from the next flag and mask values of both flag registers, so it is high exactly while a flag
with its mask bit set reads 1 (from the clock after the event).

CONFIG_REFUSED and CONFIG_COMMITTED are events of the first clock of the next bit (the clock after
the commit clock); RESYNC_LIMITED is an event of the clock of its ``o_resync``. So with the commit
in clock k, CONFIG_COMMITTED (or CONFIG_REFUSED) reads 1, and ``o_irq`` rises when the flag's mask
bit is set, from clock k + 2.

The phase-error registers take every eligible edge that is not a hard sync, e = 0 and edges ignored
under the transmitter rule included: LAST holds its e, MAX the largest ``|e|``, LATE_MAX the largest
e >= 0 and EARLY_MAX the most negative e < 0, since reset or CLEAR_COUNTERS. RESYNC_COUNT counts
full and limited resyncs alike, HARD_SYNC_COUNT every hard sync (one per frame on a clean bus).
An edge's phase error, RESYNC_COUNT and HARD_SYNC_COUNT are events of the clock after its edge clock
(the clock of its ``o_hard_sync`` or ``o_resync``, or where these would be for an edge with
``ACT_NONE``); each register takes its new value at the end of its event clock, like a flag.
Counters saturate. CLEAR_COUNTERS takes priority over an event in the same clock. Registers
0x18..0x2F are read from the snapshot of `SPI port`_.

Integrity
=========

Aircraft electronics see single-event upsets in flops and corrupted transfers on the host link.
Three features guard the configuration and the register port.

Configuration lock
------------------

CONTROL.LOCK is set by a write with bit 1 = 1 and cleared only by reset; writing 0 to it does
nothing. While it is set, writes to the *locked registers* IRQ_MASK, IRQ_MASK2 and 0x08..0x0E (the
shadow timing, mode and triple-sampling registers) are ignored: the bytes are discarded, the shadow
is not marked written, pending does not change. An applied write frame that carries one or more
locked bytes counts once in LOCKED_WRITE_COUNT and sets the flag LOCKED_WRITE; the rest of the frame
(CONTROL, FLAGS, FLAGS2) is applied as usual. Reads, flag clearing and CLEAR_COUNTERS keep working.
The lock that applies is the one in force before the frame: a frame that sets LOCK and writes the
shadow in one go is applied whole. A dropped frame is dropped, locked or not, and is not counted as
a locked write.

Parity on the active configuration
----------------------------------

Every field of the configuration and every derived value carries an odd parity bit (the bit makes
the number of ones in value and bit odd): seven field bits (``fields_parity``) and seven derived
bits (``derived_parity``), in the bit orders of ``olive_sync_pkg``.

* The shadow carries parity from its write: ``regs`` stores the parity of each byte written to
  0x08..0x0E with it (``o_shadow_parity``); at reset it holds the parity of the reset values.
* ``cfg`` computes the parity of the shadow's derived values when it prepares them (after the
  multiplier, within the 11 clocks of `Configuration`_).
* At commit a shadow set whose stored field parity differs from the parity of its fields is refused
  like an illegal set (CONFIG_REFUSED, counted); SHADOW_VALID is 0 for it. An accepted commit loads
  the active fields with their stored parity (carried, not recomputed) and the derived values with
  their prepared parity.
* In every clock ``cfg`` recomputes the parity of the active fields and derived values and compares
  it with the stored bits, and checks the active set for plausibility (`Plausibility of the active
  configuration`_). A *configuration fault now* is a parity mismatch or a failed plausibility check.
  A fault now in clock f sets FAIL_SILENT from clock f + 1 (``o_fail_silent``, STATUS2 bit 0) and
  raises ``o_config_fault_set`` in clock f + 1, the event of the sticky flag CONFIG_FAULT; the flag
  reads 1 and ``o_irq`` rises (when IRQ_MASK2 bit 2 is set) from clock f + 2.
* While FAIL_SILENT is set, ``tx_ctrl`` holds the transmit level and ``o_can_tx`` recessive
  (from clock f + 2: the pin is recessive from the second clock after the upset's first clock), and
  the timing units run on the default set (`Recovery on the default set`_). FAIL_SILENT clears at
  the end of the clock of the next accepted commit (the host rewrites the shadow, and the commit
  follows at the idle bit boundary as always) or by reset. A refused commit leaves it set. An
  accepted commit in the clock of a fault now clears it and raises no CONFIG_FAULT: the commit
  replaces the whole active set, the faulty values included. The flag rises once per fault; a
  fault that persists does not set it again after a clear.

Plausibility of the active configuration
----------------------------------------

Parity catches every odd number of flipped bits in one value, and no even number. In every clock
``cfg`` also checks the active flops against the relations that every accepted set satisfies, with
compares, additions, subtractions and constant shifts only (P here is the derived prescaler, which
the check requires to equal the PRESCALER field; sums and differences are formed one bit wider than
the positions, so none wraps):

====  ===============================================  =========================================
row   the active set is plausible when                 it holds for every accepted set because
====  ===============================================  =========================================
1     1 <= PRESCALER <= 255, 1 <= PROP_SEG <= 32,      the legal ranges of `Configuration`_
      1 <= PHASE_SEG1 <= 16, 2 <= PHASE_SEG2 <= 16,
      1 <= SJW <= 16
2     SJW <= PHASE_SEG2                                the refusal rule
3     MODE <= 3 and SAM <= 1                           the legal codes
4     derived prescaler = PRESCALER                    it is copied at preparation
5     2P <= ``ps1_start``                              PROP_SEG >= 1
6     ``ps1_start`` + P <= ``sp_pos``                  PHASE_SEG1 >= 1
7     P <= ``sam_first_pos``                           PROP_SEG + PHASE_SEG1 - 1 >= 1
8     ``sam_first_pos`` + P = ``sam_second_pos``       their definitions
9     ``sam_second_pos`` + P = ``sp_pos``              their definitions
10    ``sp_pos`` + 2P <= ``bit_last`` + 1              PHASE_SEG2 >= 2
11    ``bit_last`` <= 16 574                           the longest legal bit
12    P <= ``sjw_clks``                                SJW >= 1
13    ``sp_pos`` + ``sjw_clks`` <= ``bit_last`` + 1    SJW <= PHASE_SEG2
14    ``ps1_start`` <= 32P + P                         PROP_SEG <= 32
15    ``sp_pos`` <= ``ps1_start`` + 16P                PHASE_SEG1 <= 16
16    ``bit_last`` + 1 <= ``sp_pos`` + 16P             PHASE_SEG2 <= 16
17    ``sjw_clks`` <= 16P                              SJW <= 16
====  ===============================================  =========================================

``ps1_start`` is not ordered against the triple-sampling positions (with PHASE_SEG1 = 1 or 2,
``sam_first_pos`` lies at or before it), so rows 5, 6, 14 and 15 bound it from both sides
instead; 16P and 32P are constant shifts of P. Row 7 follows from rows 5, 6, 8 and 9, and row 17
from rows 13 and 16, so the hardware does not compute them. Rows 8
and 9 are exact: any change of ``sam_first_pos``, ``sam_second_pos`` or ``sp_pos`` alone, an even
number of flipped bits included, fails one of them, and so does any change of the derived
prescaler (row 4). An even number of flips in a field is caught when it leaves the field's range
or breaks row 2 or 3; in ``ps1_start``, ``bit_last`` or ``sjw_clks`` when it breaks an order or a
bound. The check cannot tell whether a position is the right multiple of P (that would need a
multiply): an even number of flips that keeps every relation passes it (`Known limits`_).

The check is made on the active flops in the same clock as the parity compare (clock f above);
its result goes only to the FAIL_SILENT flop and the fault event, never to the position compares
of that clock, so its path runs from the active flops through one 16-bit addition and compare per
row and the AND of the rows to a flop.

Recovery on the default set
---------------------------

An upset must never need a reset to recover in an avionics part. While FAIL_SILENT is set the
timing units therefore run on the *default set*: the top-level parameters PRESCALER, PROP_SEG,
PHASE_SEG1, PHASE_SEG2 and SJW with their derived values computed at elaboration, mode NORMAL and
SAM 0 (the reset values of the active set). That set is legal by construction (an illegal
parameter set stops elaboration), so it is always reachable, and the node never transmits while it
runs on it, because FAIL_SILENT holds ``o_can_tx`` recessive.

* The selection is made by the FAIL_SILENT flop: the default set is in use from clock f + 1 to the
  clock of the accepted commit that clears FAIL_SILENT, both included. In clock f itself the units
  still see the hit values; the bounded compares of `Segments and positions`_ keep that one clock
  harmless. Selecting on the flop keeps the parity and plausibility logic off the per-clock
  position path; the selection adds one 2:1 multiplexer level behind flops.
* Units on the default set: ``rx_filter`` (prescaler and the internal-loopback selection),
  ``seg_fsm`` and ``resync`` (derived values, SAM) and ``tx_ctrl`` (prescaler and mode).
  ``bus_mon`` counts the sample values of the default timing.
* The active flops keep what they hold: ACTIVE_PRESCALER .. ACTIVE_SAM (0x10 .. 0x16), STATUS2
  bits 3..1 and the output ``o_mode`` read the flops, so the host sees what was hit, until the next
  accepted commit or reset.
* A change into the default set in the middle of a bit moves the position compares to the default
  values: a position at or beyond the default ``bit_last`` ends that bit at once. From the next bit
  start every bit is a default bit; sample points come, the bus-idle count runs, and the next
  accepted commit (the host writes the shadow, the commit follows at the end of a default bit on
  an idle bus) loads the new active set, clears FAIL_SILENT and ends the default set in the same
  clock edge: the next bit is the first with the new timing and mode.
* An undetected upset (one that keeps parity and every plausibility relation) runs on the hit
  values as before; the bounded compares still end every bit.

Fault injection in the tests flips bits of the configuration flops by name, from the testbench (a
simulation force on the flop, outside the design): in ``cfg`` ``active_r`` (``timing_t``), ``active_mode_r``
(``mode_cfg_t``), ``field_parity_r``, ``derived_r`` (``timing_derived_t``) and ``derived_parity_r``;
in ``regs`` ``shadow_r`` (``timing_t``), ``shadow_mode_r`` (``mode_cfg_t``) and ``shadow_parity_r``.

CRC on SPI frames
-----------------

See `CRC-protected frames`_.

Top-level assertions
====================

``olive_sync_top`` ends with assertions on the invariants that span units, all seen at the pins or
the unit boundaries: transmit and sample points alternate; ``o_can_tx`` changes only in the clock
after a transmit point, at a dominant-timeout release, at a fail-silent hold or at a mode change;
``o_hard_sync`` and ``o_resync`` never come together; the active set changes only at the end of a
bit on an idle bus; ``o_irq`` equals the OR of both flag registers masked; ``o_can_tx`` is
recessive in LISTEN_ONLY, LOOPBACK_INTERNAL and FAIL_SILENT; the prescaler changes only while the
receive filter is quiet; the timing units run on the active set outside FAIL_SILENT and on the
default set inside it. ``seg_fsm`` asserts that a position at or beyond the last clock of the
longest legal bit ends the bit and that, with an intact set, no bit runs longer than the longest
legal bit and one legal lengthening; ``cfg`` that the default set is in use from the clock after a
fault and that an accepted commit clears FAIL_SILENT. Assertions whose invariant assumes an
intact configuration are disabled while ``cfg`` reports a configuration fault (``o_config_fault``:
a configuration fault now, or FAIL_SILENT).

Unit interfaces
===============

All units have ``i_clk`` and ``i_rst_n``. Types are from ``olive_sync_pkg``.

``olive_sync_sync #(RESET_LEVEL)``: ``i_async`` -> ``o_sync`` (two flops, both reset to
RESET_LEVEL).

``olive_sync_rx_filter``: in ``i_rx_sync``, ``i_tx_level`` (transmit level of ``tx_ctrl``),
``i_loopback`` (mode in use is LOOPBACK_INTERNAL: filter ``i_tx_level`` instead of ``i_rx_sync``),
``i_prescaler [7:0]`` (prescaler of the set in use), ``i_config_fault`` (assertions only); out
``o_rx_level`` (flop, reset 1), ``o_rx_fall`` (flop strobe, first
dominant clock of ``o_rx_level``), ``o_pending`` (count non-zero).

``olive_sync_resync``: in ``i_rx_fall``, ``i_position [POS_W-1:0]``, ``i_segment``,
``i_prev_sample`` (``o_sampled_bit`` of ``seg_fsm``), ``i_sample_now``, ``i_hs_enable``,
``i_tx_dominant`` (transmit level dominant), ``i_derived`` (``timing_derived_t``),
``i_config_fault`` (assertions only); out ``o_action`` (combinational), ``o_hard_sync`` and
``o_resync`` (flop strobes), ``o_limited`` (flop strobe), ``o_phase_valid`` (flop strobe) with
``o_phase_error [PHASE_W-1:0]`` (flop, signed).

``olive_sync_seg_fsm``: in ``i_derived`` (derived values in use), ``i_action``, ``i_rx_level``,
``i_sam`` (triple sampling in use), ``i_config_fault`` (assertions only); out ``o_position`` and
``o_segment`` (flops),
``o_sample_now``, ``o_sample_value`` and ``o_bit_end`` (combinational), ``o_tx_point``,
``o_sample_point`` (flop strobes), ``o_sampled_bit`` (flop, reset 1). Reset: position 0, segment
SEG_SYNC, both triple-sampling marks clear, so the first clock after reset is a bit start.

``olive_sync_bus_mon #(DOM_TIMEOUT_CLKS)``: in ``i_sample_now``, ``i_sample_value`` (counted at the
sample clock), ``i_rx_level`` (for the dominant timeout); out ``o_hs_enable``, ``o_bus_idle``,
``o_dom_timeout`` (flop levels), ``o_dom_timeout_set`` (flop strobe).

``olive_sync_tx_ctrl #(DOM_TIMEOUT_CLKS)``: in ``i_tx_point`` (``o_tx_point`` of ``seg_fsm``),
``i_tx_bit``, ``i_tx_enable``, ``i_sample_now``, ``i_sample_value``, ``i_rx_fall``, ``i_segment``,
``i_prescaler [7:0]`` and ``i_mode`` (``op_mode_e``) of the set in use, ``i_fail_silent``; out
``o_can_tx`` (pin flop,
reset 1), ``o_tx_level`` (transmit-level flop, reset 1), ``o_bit_error`` (flop strobe),
``o_tx_timeout_set`` (flop strobe), ``o_tx_released`` (flop level), ``o_loop_valid`` (flop strobe)
with ``o_loop_delay [15:0]`` (flop), ``o_loop_late`` (flop strobe, only with ``o_loop_valid``).

``olive_sync_spi_slave #(MAX_BYTES)``: in ``i_sclk``, ``i_cs_n``, ``i_mosi`` (synchronized),
``i_rd_data [7:0]``, ``i_crc_enable`` (CONTROL.SPI_CRC_EN); out ``o_miso``, ``o_miso_oe`` (flops),
``o_rd_addr [6:0]``, ``o_rd_snapshot`` (strobe), ``o_wr_apply`` (flop strobe) with
``o_wr_addr [6:0]``, ``o_wr_count [3:0]`` (1..8) and ``o_wr_data [63:0]`` (byte k in bits
8k+7..8k, for address ``o_wr_addr`` + k), ``o_drop`` (flop strobe), ``o_crc_error`` (flop strobe;
at most one of apply, drop and CRC error per frame, in the same clock an apply would have),
``o_busy``.

``olive_sync_regs``: in the SPI write and read signals above and ``i_spi_crc_error``; status levels
(bus idle, hard sync enabled, shadow pending, shadow valid, bus timeout, transmit release, segment,
fail-silent); event strobes (bit error, bus timeout set, transmit timeout set, refused, committed,
drop, limited, phase valid with phase error, ``i_hard_sync``, ``i_resync``, loop valid with loop
delay, loop late, config fault set); the active set ``i_active`` and ``i_active_mode``
(``mode_cfg_t``). Out ``o_rd_data`` (combinational), ``o_shadow`` (``timing_t``), ``o_shadow_mode``
(``mode_cfg_t``), ``o_shadow_parity [6:0]``, ``o_shadow_written`` (strobe in the clock the shadow
changes), ``o_spi_crc_enable`` (CONTROL.SPI_CRC_EN), ``o_irq`` (flop).

``olive_sync_cfg #(PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW)``: in ``i_shadow``,
``i_shadow_mode``, ``i_shadow_parity``, ``i_shadow_written``, ``i_bit_end``, ``i_bus_idle``,
``i_spi_busy``, ``i_rx_pending``, ``i_rx_level``; out ``o_active`` (``timing_t``),
``o_active_mode`` (``mode_cfg_t``) and ``o_derived`` (``timing_derived_t``) (flops), ``o_mode``
(``op_mode_e``, low bits of the active mode flop), ``o_sam`` (bit 0 of the active SAM flop),
``o_run_derived`` (``timing_derived_t``), ``o_run_mode`` (``op_mode_e``) and ``o_run_sam``: the
set in use by the timing units, the active flops or the default set while FAIL_SILENT is set,
``o_pending``, ``o_shadow_valid``, ``o_commit``, ``o_refused`` (flop strobes), ``o_fail_silent``
(flop), ``o_config_fault_set`` (flop strobe), ``o_config_fault`` (combinational: a configuration
fault now, or FAIL_SILENT).

Targets
=======

The customer's figures, each printed by the make target named:

=========================================================================  ===============================
target (the customer's words)                                              measured by
=========================================================================  ===============================
"On a clean bus, the sample point lands within one 25 ns clock of          ``make test``,
quantum 13."                                                               ``tb_top_sample_point``
"No sampling errors occur on frames from a remote node whose bit rate is   ``make test``,
off by +/-1%."                                                             ``tb_top_rate_offset``
"No arbitration disagreement occurs with a round-trip loop delay of up to  ``make test``,
1.0 us."                                                                   ``tb_top_loop_delay``
sky130hd, 40 MHz, slow and fast corners                                    ``make pnr``
=========================================================================  ===============================

How they are met:

* Sample point: the sampled bus instant is SP clocks after the synchronizing edge because the
  filter delay is common to edge and sample. The test moves the end of a dominant pulse across the
  sample point in 1 ns steps and reports where the sampled value flips, relative to the bus edge.
* Remote node at +/-1 %: 1 % is 20 ns a bit; at most 10 bits pass between resync edges (stuffing),
  so the drift between edges stays near 200 ns. The first resync edge after a start of frame also
  carries the remote node's own loop delay (it restarts its SOF bit on its own echo), which brings
  the largest phase error measured to SJW (375 ns); every resync in the test is full.
* Loop delay: the remote's bit must reach this node's sample point, SP = 1625 ns after the bit
  start; PROP_SEG is 1000 ns and PHASE_SEG1 adds 500 ns of margin.

Verification and sign-off
=========================

Release 1.0 passes six make targets (``make lint test elab coverage formal mutants``, the test
command of CI) and the layout step ``make pnr`` with ``make gatesim``:

======================  ================================================================================
target                  what it checks
======================  ================================================================================
``lint``                Verilator ``-Wall``, slang and Verible's format check, every waiver with its reason
``test``                self-checking unit and top-level tests on the named seeds, assertions on, random
                        initial state, reset in operation, bad input; each target printed as a figure
``elab``                Yosys: no latch, combinational loop, undriven or multiply driven net
``coverage``            90 % of lines and branches, every exclusion with its reason, every cover point of
                        the `Test plan`_
``formal``              the properties below, proved by SymbiYosys in prove mode
``mutants``             30 one-line RTL faults drawn once with ``shuf`` across the units, each applied to a
                        copy and killed by its named test (``tests/olive_sync/mutants/mutants.tsv``)
``pnr``, ``gatesim``    the stock OpenROAD flow on sky130hd at the slow and fast corners, and the netlist
                        in Icarus from unknown state and in two top-level tests
======================  ================================================================================

``make pnr`` constrains every port but ``i_clk`` with a maximum delay of 5 ns and a minimum delay:
0 ns on the inputs, and on the outputs the receiving flop's hold, 0.05 ns, plus a 0.50 ns skew
budget between the two blocks' clock trees, i.e. -0.55 ns. It fails on a negative worst setup
slack at the slow corner, a negative worst hold slack at the fast corner, a router DRC count above
0, an antenna violation count above 0, or a missing or unparsable report.

Formal properties (harnesses in ``tests/olive_sync/formal/``; each property is also concurrent SVA
at the end of its module and runs in every Verilator test):

====================================  ==========================================================
property                              statement
====================================  ==========================================================
position_within_bit                   the position never passes the bit end
position_within_longest_bit           the position never passes 16 574, the last clock of the
                                      longest legal bit, whatever the derived set holds
position_beyond_longest_ends          a position beyond 16 574 is followed by position 0
tx_sample_alternate                   exactly one sample point between two transmit points
correction_within_sjw                 outside a hard sync a correction never exceeds SJW x P clocks
one_sync_per_interval                 at most one synchronization per sample-point interval
transmitter_rule                      no resync on an edge the node itself drove dominant
tx_dominant_bounded                   the transmit level is never dominant for more than
                                      DOM_TIMEOUT_CLKS + 1 clocks
holds_keep_pin_recessive              FAIL_SILENT, LISTEN_ONLY and LOOPBACK_INTERNAL keep
                                      ``o_can_tx`` recessive
active_changes_at_commit              the active set changes only at an accepted commit at an idle
                                      bit end
refused_set_never_active              a set with SJW > PHASE_SEG2 (or any illegal field) never
                                      becomes active
run_set_changes_at_commit_or_fault    the set in use changes only at a commit, or to the default
                                      set while fail-silent
bad_frame_changes_nothing             a truncated, bad-CRC, wrong-LEN or over-long write frame
                                      changes no register
====================================  ==========================================================

The proofs are unit by unit (bit-timing core, transmit control, configuration transfer, SPI slave
with the register file), each unit's proved rules taken as assumptions where they are another
unit's inputs; the harnesses limit PRESCALER to 1 .. 3 and DOM_TIMEOUT_CLKS to 16, as their file
headers state.

Known limits
============

* A glitch within one quantum after a real edge moves the sample point by up to one quantum
  (`Receive path and the glitch rule`_).
* If the bus never goes idle for 11 bits, a shadow write never takes effect.
* An upset of an even number of bits that keeps parity and every plausibility relation (for
  example two flipped bits of ``bit_last`` that keep it in order) is not detected; the node runs on
  the hit values, and the bounded compares still end every bit
  (`Plausibility of the active configuration`_).
* On the default set the bus-idle count runs at the default bit rate. When the network runs at
  another rate, a long enough recessive run inside another node's frame can pass for 11 idle
  default bits, so the repairing commit can fall inside a frame (`Recovery on the default set`_).
* With SAM set and SJW <= 2, a lengthening late in PHASE_SEG1 can leave a bit with the sample-clock
  value alone (`Triple sampling`_).
* The bit-stream layer must present ``i_tx_bit`` within one clock of ``o_sample_point`` in the worst
  case (an early edge right after the sample point).

Test plan
=========

``make coverage`` builds every test of ``make test`` a second time, with Verilator's line, branch
and user coverage, runs each on the same named seeds, merges the data with
``verilator_coverage`` and checks it with ``tests/coverage_check.py``:

* at least 90 % of the RTL's lines and 90 % of its branch arms (every ``if`` and ``else`` arm, every
  ``case`` item and every arm of a ``?:`` choice), counted over all instances of a unit; the
  benches, models and the reference model carry no points;
* every exclusion listed, with its reason, in ``tests/olive_sync/coverage_exclusions.txt``; an
  exclusion that matches no point, or one that a test hits, fails;
* every cover point below hit at least once. The points are ``cover property`` statements in
  ``tests/olive_sync/cover/``, bound into the units and the top in the coverage build only, so
  that a unit test and a top-level test both count. Counts are read from the coverage data
  (Verilator's ``get_coverage()`` returns 0), and the properties are single-clock conditions
  (Verilator does not check the sequence operators ``or``, ``within`` and ``[->N]``).

A run that fails writes no coverage data; ``make coverage`` then fails and names it. The phase
errors are in clocks: SJWP = SJW x P, N the bit length. ``make coverage`` prints the line, branch
and cover-point figures of the revision it runs on. The last column names the tests whose runs hit
the point in the run the table was written from, a development revision on which five tests still
sent CRC write frames without LEN and left no data (lines 99.0 %, branches 98.5 % with two
exclusions, 72 of 82 points over the 57 runs that passed); those tests now pass, and the column is
not regenerated by the target.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - cover point
     - what it covers
     - hit by
   * - ``c_late_below_sjw``
     - late edge with e = SJW x P - 1 clocks: full correction
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_limited_resync, tb_top_loop_delay, tb_top_rate_offset
   * - ``c_late_at_sjw``
     - late edge with e = SJW x P: the largest full correction
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_worst_case
   * - ``c_late_above_sjw``
     - late edge with e = SJW x P + 1: PHASE_SEG1 lengthened by SJW x P only
     - tb_sam, tb_timing, tb_top_limited_resync, tb_top_loop_delay, tb_top_rate_offset, tb_top_worst_case
   * - ``c_early_below_sjw``
     - early edge with -e = SJW x P - 1: full correction, next bit at the edge
     - tb_sam, tb_timing, tb_top_loop_delay
   * - ``c_early_at_sjw``
     - early edge with -e = SJW x P: the largest full correction
     - tb_sam, tb_timing
   * - ``c_early_above_sjw``
     - early edge with -e = SJW x P + 1: PHASE_SEG2 shortened by SJW x P only
     - tb_sam, tb_timing
   * - ``c_edge_in_phase_seg2``
     - eligible edge inside PHASE_SEG2 (early edge)
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_gate_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_worst_case
   * - ``c_edge_in_sample_clock``
     - eligible edge in the sample clock (a late edge; the sample moves)
     - tb_sam, tb_timing
   * - ``c_edge_in_sync_seg``
     - edge at position 1 .. P-1, corrected here, not in ISO 11898-1
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_worst_case
   * - ``c_edge_at_bit_start``
     - edge at position 0: e = 0, no correction
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_gate_traffic, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_worst_case
   * - ``c_own_echo_ignored``
     - late edge while driving dominant: the transmitter rule
     - tb_timing, tb_top_error_traffic, tb_top_gate_traffic, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_worst_case
   * - ``c_hard_sync_before_sp``
     - hard sync before the sample point: the bit restarts
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_gate_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point, tb_top_worst_case
   * - ``c_hard_sync_after_sp``
     - hard sync after the sample point: the next bit starts at the edge
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_modes, tb_top_rate_offset, tb_top_sample_point, tb_top_worst_case
   * - ``c_second_edge_ignored``
     - second edge in one sample-point interval: not eligible
     - tb_sam, tb_timing, tb_top_sam, tb_top_sample_point
   * - ``c_edge_after_dominant_sample``
     - edge after a dominant sample: not eligible
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_sam
   * - ``c_limited_lengthen``
     - limited resync, ACT_LENGTHEN
     - tb_sam, tb_timing, tb_top_error_traffic, tb_top_gate_traffic, tb_top_limited_resync, tb_top_loop_delay, tb_top_rate_offset, tb_top_sam, tb_top_worst_case
   * - ``c_limited_shorten``
     - limited resync, ACT_SHORTEN
     - tb_sam, tb_timing
   * - ``c_shorten_to_bit_end``
     - a shortening whose new position is the bit end
     - tb_sam, tb_timing
   * - ``c_sam_discard_on_sync``
     - triple sampling: samples taken before a synchronization discarded
     - tb_sam, tb_timing, tb_top_rate_offset, tb_top_sam
   * - ``c_sam_outvoted``
     - triple sampling: the majority outvotes the sample-clock level
     - tb_sam, tb_timing, tb_top_sam, tb_top_sample_point
   * - ``c_sam_sample_missing``
     - triple sampling: a sample clock with an earlier sample missing (known limit)
     - tb_sam, tb_timing
   * - ``c_prescaler_one``
     - the shortest quantum, P = 1, in use
     - tb_sam, tb_timing, tb_top_sample_point
   * - ``c_glitch_filtered``
     - a pulse of at most P samples removed by the filter
     - tb_rx_filter, tb_sam, tb_top_glitch, tb_top_sample_point, tb_top_worst_case
   * - ``c_loopback_internal_edge``
     - LOOPBACK_INTERNAL: a receive edge from the transmit level
     - tb_rx_filter, tb_top_modes
   * - ``c_hs_enabled_not_idle``
     - ten recessive samples, not eleven: hard sync enabled, bus not idle
     - tb_bus_mon, tb_top_error_traffic, tb_top_gate_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point, tb_top_worst_case
   * - ``c_dominant_after_idle``
     - a dominant sample on an idle bus
     - tb_bus_mon, tb_top_error_traffic, tb_top_gate_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point, tb_top_worst_case
   * - ``c_bus_dom_timeout``
     - bus dominant timeout raised
     - tb_bus_mon, tb_top_modes
   * - ``c_bus_dom_exact_limit``
     - a dominant run of exactly DOM_TIMEOUT_CLKS: no timeout
     - tb_bus_mon
   * - ``c_bit_error``
     - bit error
     - tb_top_error_traffic, tb_top_gate_traffic, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_worst_case, tb_tx_ctrl
   * - ``c_tx_dom_timeout``
     - transmit dominant timeout: output released
     - tb_top_modes, tb_tx_ctrl
   * - ``c_tx_dom_timeout_loopback``
     - transmit dominant timeout in LOOPBACK_INTERNAL
     - tb_top_modes, tb_tx_ctrl
   * - ``c_tx_release_kept``
     - a dominant bit at a transmit point while released: release kept
     - tb_top_modes, tb_tx_ctrl
   * - ``c_tx_release_ended``
     - a recessive bit at a transmit point while released: release ends
     - tb_top_modes, tb_tx_ctrl
   * - ``c_listen_only_hold``
     - LISTEN_ONLY: a dominant bit offered, the output stays recessive
     - tb_top_modes, tb_tx_ctrl
   * - ``c_fail_silent_hold``
     - fail-silent: a dominant bit offered, the output stays recessive
     - tb_tx_ctrl
   * - ``c_loop_delay_record``
     - loop-delay record
     - tb_top_error_traffic, tb_top_gate_traffic, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_worst_case, tb_tx_ctrl
   * - ``c_loop_delay_late``
     - late echo: LOOP_DELAY_LATE
     - tb_top_loop_delay, tb_tx_ctrl
   * - ``c_loop_edge_too_early``
     - an edge sooner than the receive latency: no record
     - tb_top_error_traffic, tb_top_loop_delay, tb_top_worst_case, tb_tx_ctrl
   * - ``c_loop_window_closed``
     - no edge before the sample clock: window closed, no record
     - tb_top_error_traffic, tb_top_loop_delay, tb_top_sam, tb_top_worst_case, tb_tx_ctrl
   * - ``c_spi_truncated``
     - SPI frame cut inside a byte: dropped
     - not hit: make coverage fails on it
   * - ``c_spi_no_data``
     - SPI frame with no data byte: dropped
     - not hit: make coverage fails on it
   * - ``c_spi_too_long``
     - SPI frame with more data bytes than SPI_MAX_BYTES: dropped
     - not hit: make coverage fails on it
   * - ``c_spi_max_write``
     - a write of SPI_MAX_BYTES bytes applied
     - not hit: make coverage fails on it
   * - ``c_spi_crc_error``
     - CRC-format write with a bad CRC: CRC error
     - not hit: make coverage fails on it
   * - ``c_spi_crc_write``
     - CRC-format write with a good CRC
     - not hit: make coverage fails on it
   * - ``c_spi_crc_read``
     - CRC-format read
     - not hit: make coverage fails on it
   * - ``c_spi_crc_length_drop``
     - CRC-format frame with a bad length: dropped
     - not hit: make coverage fails on it
   * - ``c_spi_address_wrap``
     - a read byte fetched from 0x7F: the address wraps
     - not hit: make coverage fails on it
   * - ``c_spi_frame_over_reset``
     - SCLK in a frame that began before reset ended: ignored
     - tb_top_sample_point
   * - ``c_counter16_saturated``
     - a 16-bit counter at 0xFFFF with a new event: saturation
     - tb_regs
   * - ``c_counter8_saturated``
     - an 8-bit counter at 0xFF with a new event: saturation
     - tb_regs
   * - ``c_clear_counters``
     - CLEAR_COUNTERS
     - tb_regs, tb_top_limited_resync, tb_top_loop_delay
   * - ``c_clear_with_event``
     - CLEAR_COUNTERS in the clock of a counted event: the clear wins
     - tb_regs
   * - ``c_flag_clear_with_event``
     - a flag cleared in the clock of its event: the event wins
     - tb_regs
   * - ``c_locked_write``
     - a frame with a locked write under CONTROL.LOCK
     - tb_regs
   * - ``c_irq_raised``
     - o_irq rises
     - tb_regs, tb_top_gate_traffic
   * - ``c_read_snapshot``
     - a read frame takes the counter snapshot
     - tb_regs, tb_top_error_traffic, tb_top_gate_traffic, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point, tb_top_worst_case
   * - ``c_config_write_mid_frame``
     - a shadow write while the bus is not idle
     - tb_cfg, tb_cov_plausibility, tb_top_error_traffic, tb_top_gate_traffic, tb_top_modes, tb_top_sample_point
   * - ``c_config_committed``
     - an accepted commit
     - tb_cfg, tb_cov_plausibility, tb_top_error_traffic, tb_top_gate_traffic, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point
   * - ``c_refused_sjw``
     - refused configuration: SJW larger than PHASE_SEG2
     - tb_cfg
   * - ``c_refused_range``
     - refused configuration: a field out of its range
     - tb_cfg
   * - ``c_refused_mode``
     - refused configuration: an illegal mode code
     - tb_cfg, tb_top_modes
   * - ``c_refused_parity``
     - refused configuration: shadow parity mismatch
     - tb_cfg
   * - ``c_write_while_preparing``
     - a shadow write while the derived values are prepared
     - tb_cfg, tb_cov_plausibility, tb_top_error_traffic, tb_top_gate_traffic, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point
   * - ``c_commit_waits_ready``
     - an idle bit end with a pending set not yet ready
     - tb_cfg, tb_top_modes, tb_top_sample_point
   * - ``c_commit_held_by_spi``
     - commit held off by an SPI frame in progress
     - tb_cfg, tb_top_modes
   * - ``c_commit_held_by_filter``
     - commit held off by a transition under qualification
     - tb_cfg, tb_top_error_traffic
   * - ``c_parity_fault``
     - parity fault on the active set: fail-silent entered
     - tb_cfg, tb_cov_plausibility
   * - ``c_fault_recovered``
     - fail-silent left by an accepted commit
     - tb_cfg, tb_cov_plausibility
   * - ``c_refused_in_fail_silent``
     - a refused commit while fail-silent: it stays set
     - tb_cfg
   * - ``c_commit_over_mismatch``
     - an accepted commit in the clock of a mismatch
     - tb_cov_plausibility
   * - ``c_mode_normal``
     - a sample point in NORMAL
     - tb_top_error_traffic, tb_top_gate_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point, tb_top_worst_case
   * - ``c_mode_listen_only``
     - a sample point in LISTEN_ONLY
     - tb_top_modes
   * - ``c_mode_loopback_internal``
     - a sample point in LOOPBACK_INTERNAL
     - tb_top_modes
   * - ``c_mode_loopback_external``
     - a sample point in LOOPBACK_EXTERNAL
     - tb_top_error_traffic, tb_top_modes
   * - ``c_sam_in_use``
     - a sample point with triple sampling on
     - tb_top_rate_offset, tb_top_sam, tb_top_sample_point
   * - ``c_hard_sync_intermission``
     - hard sync in the third intermission bit
     - tb_top_error_traffic
   * - ``c_hard_sync_idle``
     - hard sync (start of frame) on an idle bus
     - tb_top_error_traffic, tb_top_gate_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_modes, tb_top_rate_offset, tb_top_sam, tb_top_sample_point, tb_top_worst_case
   * - ``c_reset_mid_frame``
     - reset in operation inside a frame
     - tb_top_error_traffic, tb_top_glitch, tb_top_limited_resync, tb_top_loop_delay, tb_top_rate_offset, tb_top_sample_point
   * - ``c_reset_while_transmitting``
     - reset in operation while driving dominant
     - tb_top_error_traffic, tb_top_loop_delay, tb_top_rate_offset, tb_top_sample_point
   * - ``c_implausible_fault``
     - an upset that keeps parity but fails the plausibility check
     - tb_cov_plausibility
   * - ``c_fail_silent_receiving``
     - a sample point while fail-silent, on the default set
     - not hit: make coverage fails on it
