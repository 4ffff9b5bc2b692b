==============================================
olive_bsp: CAN bit-stream processor
==============================================

.. contents::
   :depth: 2

Overview
========

olive_bsp is the protocol layer of a classical CAN node: it sits on the bit interface of a
bit-timing engine (olive_sync, or any engine that keeps the same bit contract) and turns bits into
frames and back, as ISO 11898-1 (CAN data link layer), clauses on frame coding, frame formats,
error detection, error signalling and fault confinement, defines them for the classical frame
format. It is its own block: it never imports olive_sync's package, and olive_sync never needs it.

It carries base (11-bit) and extended (29-bit) identifiers, data and remote frames, DLC 0 to 15
(kept as received, min(DLC, 8) data bytes), bit stuffing and destuffing, CRC-15, arbitration with
loss detection, ACK, every error kind (bit, stuff, CRC, form, acknowledgement), active and passive
error flags, overload frames, suspend transmission, bus integration, bus-off silence, listen-only
and loopback, and the fault-confinement events that an error-counter companion needs. The error
counters themselves are not here: error passive and bus-off are inputs.

::

                sampled bit, strobes                              host
   bit engine ----------------------> stuff ----> proto <-----> tx_frame <---- tx request (valid/ready)
              <----------------------           |   ^   \----> rx_frame ----> rx frame  (valid/ready)
                tx_bit, tx_enable       crc <---+   |    \---> status, captures, FC events, levels
                                         +----------+

======================  =======================================================================
module                  role
======================  =======================================================================
``olive_bsp_pkg``       frame record, field codes, error, event and status kinds, constants
``olive_bsp_stuff``     stuff monitor on the bus stream: stuff bit position, value and error
``olive_bsp_crc``       the one CRC-15 register over the destuffed bus bits
``olive_bsp_proto``     protocol FSM, field sequencer and bit counter; next bit and enable;
                        error detection, arbitration, validity, events, captures
``olive_bsp_tx_frame``  two-deep transmit path (holding and active record), serializer, status
``olive_bsp_rx_frame``  deserializer into an assembly record, output register, overrun
``olive_bsp_top``       wiring and cross-unit assertions
======================  =======================================================================

One clock, ``i_clk`` (40 MHz), synchronous active-low reset ``i_rst_n``. Every input is synchronous
to ``i_clk`` (the bit engine's strobes are flops, the host side is on-chip logic), so the block
has no synchronizer. All state is flops (two transmit records, two receive records, the protocol
state: well under 1,000 bits). No multiplier, no divider.

Terms used below. A *step* is a clock in which ``i_sample_point`` is high. The *current bit* is
the bit whose value is ``i_sampled_bit`` in that step. Bits on the bus include stuff bits; *frame
bits* are the bits that are not stuff bits. "In the clock after the step" means the next rising
edge of ``i_clk`` has loaded the value: it is visible from the clock that follows the step.

Bit contract
============

The bit engine side is olive_sync's bit interface (olive_sync specification, sections "Bit
interface" and "Information processing time"):

===================  =========  ==============================================================
signal               used for   meaning here
===================  =========  ==============================================================
``i_sample_point``   protocol   one-clock strobe: the protocol steps once, in this clock
``i_sampled_bit``    protocol   the bus value of the current bit (1 = recessive), valid in the step
``i_bit_error``      assertion  the engine's bit-error strobe, cross-checked, never used to decide
``i_tx_point``       assertion  the engine latches ``o_tx_bit`` and ``o_tx_enable`` in this clock
``o_tx_bit``         out        the bit to send from the next transmit point, 1 = recessive
``o_tx_enable``      out        this node drives the bit (the engine compares it with the bus)
===================  =========  ==============================================================

``o_tx_enable`` is 1 only for a transmitter's bits of its own frame, stuff bits included, from SOF
(from ID-28 when it joins at a sampled SOF) to the last EOF bit or until an error, an arbitration
loss or bus-off ends the frame; for a receiver's ACK bit; and for the bits of an own active error
or overload flag. It is 0 in every other bit (a receiver's other bits, passive flags, wait,
delimiters, intermission, suspend, idle, integration and bus-off) and in every bit in listen-only.
The bit already loaded when ``i_bus_off`` rises is still sent (see `Bus-off`_).

The engine's hard-sync strobe and bus-idle level are not inputs: start of frame and bus
integration are defined on sampled bits (ISO 11898-1, bus integration and start of frame), and the
block counts them itself.

The one-clock bit step. Everything the protocol decides about the current bit (stuff bit or not,
stuff error, field step, arbitration, error detection, the next bit to send and whether it is a
stuff bit) is one combinational step from ``i_sampled_bit`` to flops, in the step clock.
``o_tx_bit`` and ``o_tx_enable`` are flops loaded at the end of the step and held until the end of
the next step, so they are stable from the clock after the sample point, which is the earliest
transmit point of the next bit (an early edge right after the sample point). Between steps the
protocol state does not change; only the host handshakes run.

::

   i_clk            _/~\_/~\_/~\_/~\_/~\_/~\_ ... _/~\_/~\_/~\_
   i_sample_point   ____/~~~\__________________..._____________
   i_sampled_bit    ====X bit k ==========================...==
   o_tx_bit         ========X bit k+1 =====================...==   loaded at the end of the step
   i_tx_point       ________/~~~\_____ (earliest: the clock after the step)

With olive_sync a hard sync before the sample point restarts the bit without a second transmit
point, and transmit and sample points strictly alternate, so the bit latched at the transmit point
of bit k+1 is always the value loaded at the step of bit k.

Ports and parameters
====================

``olive_bsp_top`` has no parameters: every constant is in ``olive_bsp_pkg``. Kinds: *strobe* is
high for one clock; *level* holds. Every output is a flop or a decode of flops (no input to
output combinational path). Reset values are those after a clock with ``i_rst_n`` low.

======================  ===  =====  =====  ======  =================================================
port                    dir  width  reset  kind    meaning
======================  ===  =====  =====  ======  =================================================
``i_clk``               in   1      n/a    clock   40 MHz, the only clock
``i_rst_n``             in   1      n/a    level   synchronous reset, active low
``i_sample_point``      in   1      n/a    strobe  bit step (bit contract)
``i_sampled_bit``       in   1      n/a    level   sampled bus value, 1 = recessive
``i_bit_error``         in   1      n/a    strobe  engine's bit error, with ``i_sample_point``
``i_tx_point``          in   1      n/a    strobe  engine's transmit point
``o_tx_bit``            out  1      1      level   next bit to send, 1 = recessive
``o_tx_enable``         out  1      0      level   the node drives the bit
``i_listen_only``       in   1      n/a    level   listen-only (bus monitoring), see `Modes`_
``i_loopback``          in   1      n/a    level   loopback: own frame accepted without ACK
``i_self_rx``           in   1      n/a    level   deliver own successful frames to the receive path
``i_single_shot``       in   1      n/a    level   no automatic retransmission
``i_error_passive``     in   1      n/a    level   node is error passive (from the error counters)
``i_bus_off``           in   1      n/a    level   node is bus-off (from the error counters)
``i_tx_valid``          in   1      n/a    level   transmit request valid
``o_tx_ready``          out  1      1      level   holding register empty
``i_tx_frame``          in   99     n/a    record  request record, ``frame_t``
``i_tx_abort``          in   1      n/a    strobe  abort every request held in this clock
``o_tx_status_valid``   out  1      0      strobe  a request has finished
``o_tx_status``         out  2      0      level   its status, ``tx_status_e``
``o_rx_valid``          out  1      0      level   received record valid
``i_rx_ready``          in   1      n/a    level   host takes the record
``o_rx_frame``          out  99     0      record  received record, ``frame_t``
``o_rx_overrun``        out  1      0      strobe  a valid frame was dropped (output still full)
``o_arb_lost_valid``    out  1      0      strobe  arbitration lost
``o_arb_lost_pos``      out  5      0      level   position of the lost bit, see `Arbitration`_
``o_err_valid``         out  1      0      strobe  an error was detected
``o_err_kind``          out  3      0      level   ``err_kind_e``
``o_err_tx``            out  1      0      level   1: detected as transmitter, 0: as receiver
``o_err_field``         out  5      0      level   ``field_e`` of the position at the error
``o_err_index``         out  6      0      level   bit counter at the error
``o_fc_valid``          out  1      0      strobe  fault-confinement event
``o_fc_kind``           out  3      0      level   ``fc_kind_e``
``o_sof``               out  1      0      strobe  a start of frame was sampled
``o_eof``               out  1      0      strobe  the last end-of-frame bit was sampled
``o_transmitting``      out  1      0      level   transmitter of the frame in progress
``o_receiving``         out  1      0      level   receiver of the frame in progress
``o_idle``              out  1      0      level   bus idle (integrated, no frame, no suspend)
``o_integrated``        out  1      0      level   integrated on the bus and not bus-off
``o_error_frame``       out  1      0      level   error or overload frame in progress
======================  ===  =====  =====  ======  =================================================

Captures (``o_arb_lost_pos``, ``o_err_*``), ``o_fc_kind`` and ``o_tx_status`` hold their last value
until the next strobe. Mode inputs are read in every step; change them only while ``o_idle`` is
high or ``o_integrated`` is low (a change inside a frame takes effect at the next step, which is
defined but not tested).

Frame record
============

``frame_t`` (packed, 99 bits, most significant first):

==========  ======  ==============================================================================
member      width   meaning
==========  ======  ==============================================================================
``id``      29      identifier. Base identifier in ``id[28:18]`` (ID-28 .. ID-18 of ISO 11898-1,
                    sent first, most significant first); extension in ``id[17:0]`` (ID-17 .. ID-0).
                    A base-format frame uses ``id[28:18]``; the receiver writes ``id[17:0]`` = 0
                    and the transmitter ignores it.
``ide``     1       1: extended format
``rtr``     1       1: remote frame
``dlc``     4       data length code as sent or received, 0 .. 15
``data``    8 x 8   ``data[0]`` is the first byte on the bus, ``data[7]`` the last; each byte most
                    significant bit first. Bytes not on the bus (``n`` = 0 for remote frames, else
                    min(dlc, 8), bytes ``n`` .. 7) are ignored by the transmitter and 0 in a
                    received record.
==========  ======  ==============================================================================

Frame formats and field codes
=============================

Frame bits in bus order (ISO 11898-1, data frame and remote frame). *index* is the bit counter
within the field, from 0. *n* is the number of data bytes, 0 for a remote frame, else min(DLC, 8).

====================  ====  =================  =================  ========================================
field (``field_e``)   code  base format        extended format    value sent
====================  ====  =================  =================  ========================================
``FLD_SOF``           2     1                  1                  dominant
``FLD_ID_A``          3     11, index 0..10    11, index 0..10    ``id[28 - index]``
``FLD_SRR_RTR``       4     1: RTR             1: SRR             base ``rtr``, extended recessive
``FLD_IDE``           5     1                  1                  ``ide``
``FLD_ID_B``          6     --                 18, index 0..17    ``id[17 - index]``
``FLD_RTR``           7     --                 1                  ``rtr``
``FLD_R1``            8     --                 1                  dominant
``FLD_R0``            9     1                  1                  dominant
``FLD_DLC``           10    4, index 0..3      4, index 0..3      ``dlc[3 - index]``
``FLD_DATA``          11    8n, index 0..8n-1  8n, index 0..8n-1  ``data[index/8][7 - index%8]``
``FLD_CRC``           12    15, index 0..14    15, index 0..14    CRC, most significant first
``FLD_CRC_DELIM``     13    1                  1                  recessive
``FLD_ACK_SLOT``      14    1                  1                  transmitter recessive, receiver dominant
``FLD_ACK_DELIM``     15    1                  1                  recessive
``FLD_EOF``           16    7, index 0..6      7, index 0..6      recessive
``FLD_INTERMISSION``  17    3, index 0..2      3, index 0..2      recessive
====================  ====  =================  =================  ========================================

``index/8`` and ``index%8`` are bit fields of the counter (``index[5:3]``, ``index[2:0]``), not
arithmetic. Receivers accept SRR, R1 and R0 at either level (no form error); the bit at
``FLD_SRR_RTR`` is the RTR bit when IDE is dominant. The field after ``FLD_IDE`` follows the IDE bit
on the bus, the field after ``FLD_DLC`` follows the received RTR and DLC: ``FLD_DATA`` if n > 0,
else ``FLD_CRC``. Sequencing always follows the sampled bits: a transmitter's sampled bits equal its
sent bits until an error or a loss ends its transmission, so one sequencer serves both roles.

States outside a frame, with the meaning of the bit counter:

===================  ======  ===========================================================================
field                code    index
===================  ======  ===========================================================================
``FLD_INTEGRATE``    0       consecutive recessive bits sampled so far, 0 .. 10
``FLD_IDLE``         1       0
``FLD_SUSPEND``      18      suspend bits so far, 0 .. 7
``FLD_ERR_FLAG``     19      active: flag bits sent so far, 0 .. 5; passive: equal consecutive bits so far
``FLD_ERR_WAIT``     20      dominant bits sampled since the flag, modulo 8
``FLD_ERR_DELIM``    21      0 .. 6: delimiter bits 2 .. 8 (bit 1 is the recessive bit that ended the wait)
``FLD_OVL_FLAG``     22      as ``FLD_ERR_FLAG``
``FLD_OVL_WAIT``     23      as ``FLD_ERR_WAIT``
``FLD_OVL_DELIM``    24      as ``FLD_ERR_DELIM``
``FLD_BUS_OFF``      25      consecutive recessive bits, modulo 11
===================  ======  ===========================================================================

The *position* (field and index, ``o_field``/``o_index`` of the proto FSM) names the current frame
bit; while the current bit is a stuff bit it names the frame bit that follows the stuff bit (a
stuff bit never advances the position).

Stuffing
========

ISO 11898-1, bit stuffing: from SOF to the end of the CRC sequence, after five consecutive bits of
equal value the transmitter inserts one bit of the opposite value; the stuff bit counts as the first
bit of the next run. The region includes a stuff bit right after the last CRC bit (when the last
five bits of the CRC sequence are equal it comes before the CRC delimiter). A sixth consecutive
equal bit where a stuff bit is due is a stuff error.

``olive_bsp_stuff`` watches the sampled stream, not the sent one: a transmitter's bits equal the bus
bits until an error ends the frame, so one monitor tells the transmitter where to insert and the
receiver where to remove.

* SOF starts a run of 1 (``i_sof``). Each frame bit equal to the previous bit lengthens the run,
  a different one restarts it at 1.
* When the run reaches 5 the next bit is a stuff bit (``o_next_stuff``) of value ``~i_bit``.
* On a stuff bit (``o_stuff_bit``) the run restarts at 1 with the stuff bit's sampled value; if that
  value equals the previous bit, ``o_stuff_error``.
* After the last CRC bit (``i_last``) only a due stuff bit is still checked; then the monitor stops.
* ``i_clear`` (error, bus-off, reset) stops it at once.

CRC-15
======

ISO 11898-1, CRC sequence: generator x^15 + x^14 + x^10 + x^8 + x^7 + x^4 + x^3 + 1 (``0x4599``),
initial value 0, over the destuffed bits from SOF to the end of the data field (or of the control
field when n = 0). Per frame bit ``b``::

   feedback = b ^ crc[14]
   crc      = {crc[13:0], 1'b0} ^ (feedback ? 15'h4599 : 15'h0000)

One register serves transmit and receive. During the CRC sequence it keeps shifting in the
received bits. A transmitter sends, as each CRC bit, bit 14 of the register value after the
preceding frame bit (``o_next_msb``): shifting that same bit back in clears the feedback, so the
register walks the remainder out, most significant first. Every node checks at the CRC delimiter
that the register is zero after the fifteenth CRC bit (``o_zero``); a non-zero remainder is a CRC
error.

Worked examples. The table is generated by ``tests/olive_bsp/common/bsp_crc15.py --table`` (a model
written from this section alone); ``make test`` runs ``bsp_crc15.py --check``, which recomputes it.
Bit strings are bus order, 0 = dominant; "stuffed" includes the stuff bits from SOF to the end of
the CRC sequence, and a stuff bit after the last CRC bit when one is due.

* base data: ID ``123``, DLC 2, data ``11 22``
  SOF to data ``00010010001100000100001000100100010``
  CRC ``04B7``, 2 stuff bits, remainder after the CRC bits 0
  stuffed SOF to CRC ``0001001000110000011000010001001000100000110010110111``
* base data, all zero: ID ``000``, DLC 1, data ``00``
  SOF to data ``000000000000000000100000000``
  CRC ``4426``, 4 stuff bits, remainder after the CRC bits 0
  stuffed SOF to CRC ``0000010000010000010001000001000100010000100110``
* extended remote: ID ``1ABCDE01``, DLC 3, data ``none``
  SOF to data ``011010101111110011011110000000011000011``
  CRC ``56D8``, 2 stuff bits, remainder after the CRC bits 0
  stuffed SOF to CRC ``01101010111110100110111100000100011000011101011011011000``
* extended data: ID ``0CF00400``, DLC 8, data ``FF 7D 7D 00 FF FF FF FF``
  SOF to data ``0011001111001100000001000000000000010001111111101111101011111010000000011111111111111111111111111111111``
  CRC ``5BE3``, 14 stuff bits, remainder after the CRC bits 0
  stuffed SOF to CRC ``001100111100110000010010000010000010001000111110111011111001011111001000001000111110111110111110111110111110111110111011011111000011``

Protocol
========

The rules of ISO 11898-1 (frame coding, error detection, error signalling, overload frame,
interframe space, bus integration) as the block applies them. "Error at bit k, flag from bit k+1"
means: the error is detected in the step of bit k, and ``o_tx_bit``/``o_tx_enable`` loaded in that
step are the first bit of the flag.

Bus integration
---------------

After reset, and after bus-off ends, the node is in ``FLD_INTEGRATE``: it sends recessive, receives
nothing, issues no event. A dominant bit restarts the count. In the step of the eleventh
consecutive recessive bit it enters ``FLD_IDLE`` (``o_integrated`` rises in the clock after); a
request pending in that step sends SOF in the next bit.

Start of frame and back-to-back timing
--------------------------------------

A dominant bit sampled in ``FLD_IDLE``, in the third intermission bit (``FLD_INTERMISSION`` index 2)
or in ``FLD_SUSPEND`` is SOF: stuff monitor and CRC start with it (``o_frame_sof``), the next
position is ``FLD_ID_A`` index 0, ``o_sof`` follows. The node is then a receiver, except when it
may transmit and a request is pending in that step (``i_tx_pending``) in ``FLD_IDLE`` or at the
third intermission bit (unless it would go to suspend): then it joins as transmitter without sending SOF and sends ``id[28]`` in
the next bit (ISO 11898-1, intermission). In ``FLD_SUSPEND`` it stays a receiver.

*May transmit*: integrated, not ``i_bus_off``, not ``i_listen_only``.

A node that may transmit with a request pending sends SOF (next position ``FLD_SOF``, tx dominant,
enable 1) in the bit after a step that samples recessive in:

* the eleventh recessive bit of integration,
* any ``FLD_IDLE`` bit,
* the third intermission bit, unless it goes to suspend,
* the eighth suspend bit.

A dominant bit during integration or bus-off is never SOF.

So queued frames leave with exactly three recessive intermission bits between the last EOF bit and
SOF (the *back-to-back* timing), and an error-passive former transmitter adds eight suspend bits.
The step that decides SOF or joins is the attempt's start (``o_tx_start``).

Arbitration
-----------

Arbitration bits: ``FLD_ID_A``, ``FLD_SRR_RTR``, ``FLD_IDE``, ``FLD_ID_B``, ``FLD_RTR`` (frame
bits only). A transmitter that sent recessive and samples dominant on an arbitration bit has lost:
no error, from that bit on it is a receiver and the sampled bit is its received bit; the next bit
is recessive with enable 0; ``o_tx_lost`` ends the attempt and ``o_arb_lost_valid`` reports the
position:

=========  ==============================  ==============================
position   base format                     extended format
=========  ==============================  ==============================
0 .. 10    ID_A index 0 .. 10 (ID-28..18)  ID_A index 0 .. 10
11         RTR (``FLD_SRR_RTR``)           SRR (``FLD_SRR_RTR``)
12         IDE                             IDE
13 .. 30   --                              ID_B index 0 .. 17 (ID-17..0)
31         --                              RTR
=========  ==============================  ==============================

So base data beats extended with the same base identifier at position 11, base remote beats
extended at 12, data beats remote at the RTR bit. Sent dominant and sampled recessive on an
arbitration bit is a bit error. A stuff bit is never an arbitration bit (see `Error detection`_).

ACK
---

A receiver (not listen-only) that found no error up to the end of the CRC sequence (CRC delimiter
sampled recessive and ``i_crc_zero`` in the step of the CRC delimiter) sends dominant with enable 1
in ``FLD_ACK_SLOT``. The transmitter sends recessive with enable 1 and requires dominant; in
loopback it accepts either level.

End of frame and frame validity
-------------------------------

* Transmitter: the frame is valid when no error was found up to and including the last EOF bit
  (``FLD_EOF`` index 6 sampled recessive): ``o_tx_done``, event ``FC_TX_SUCCESS``; with loopback or
  self-reception the record is delivered (``o_rx_deliver``) in the same step.
* Receiver: the frame is valid when no error was found up to and including the next-to-last EOF bit
  (index 5 sampled recessive): ``o_rx_deliver`` in that step. A dominant last EOF bit is then an
  overload condition for the receiver, not an error, and the frame stays delivered.
* ``o_eof`` follows every step at ``FLD_EOF`` index 6.

Intermission and suspend
------------------------

After EOF and after every error or overload delimiter: ``FLD_INTERMISSION``, three recessive bits.
Dominant at index 0 or 1 is an overload condition; dominant at index 2 is SOF. In the step of index
2 (recessive) a node that was the transmitter of the frame just ended (successful or not, unless
it lost arbitration) and has ``i_error_passive`` high goes to ``FLD_SUSPEND`` for eight recessive
bits; a dominant bit there is SOF of another node and the node is its receiver. Otherwise it goes to
``FLD_IDLE`` or sends SOF.

Error detection
---------------

Priority in one step: a transmitter's stuff bit before the RTR bit, sent recessive and sampled
dominant (the arbitration stuff case below), is ``ERR_STUFF``; otherwise a bit error wins over a
stuff or form error of the same bit. The stuff bit in front of a base frame's IDE lies after the RTR
bit (IDE is in the control field), so it is not the arbitration stuff case. (In the extended format
the bit before IDE is SRR, recessive, so a stuff bit there is dominant.) Error at bit k, flag from
bit k+1, except CRC.

=========================================  =========================================  ===========
current bit                                condition                                  kind
=========================================  =========================================  ===========
any bit sent with enable 1                 sampled differs from sent, except the      ``ERR_BIT``
                                           masked cases below
arbitration bit, sent recessive            sampled dominant: loss, not an error       --
``FLD_ACK_SLOT``, transmitter              sampled dominant: normal                   --
stuff bit                                  sampled equals the previous bit            ``ERR_STUFF``
stuff bit before the RTR bit               position field ``FLD_ID_A``,               ``ERR_STUFF``
                                           ``FLD_SRR_RTR``, ``FLD_ID_B`` or
                                           ``FLD_RTR``; transmitter sent recessive,
                                           sampled dominant (no transmit-error
                                           event)
``FLD_CRC_DELIM``, ``FLD_ACK_DELIM``       sampled dominant (receiver; a              ``ERR_FORM``
                                           transmitter has a bit error)
``FLD_EOF`` index 0..5                     sampled dominant (receiver; a              ``ERR_FORM``
                                           transmitter has a bit error)
``FLD_EOF`` index 6                        transmitter: sampled dominant              ``ERR_BIT``
``FLD_CRC_DELIM``                          remainder non-zero: detected here,         ``ERR_CRC``
                                           reported in the step of ``FLD_ACK_DELIM``
                                           whatever it samples, flag from EOF bit 1
``FLD_ACK_SLOT``, transmitter              sampled recessive, not loopback            ``ERR_ACK``
active error or overload flag              sampled recessive                          ``ERR_BIT``
``FLD_ERR_DELIM``/``FLD_OVL_DELIM`` 0..5   sampled dominant                           ``ERR_FORM``
=========================================  =========================================  ===========

A form error and a non-zero remainder at the CRC delimiter give ``ERR_FORM`` (flag from the ACK
slot). Receivers' SRR, R1 and R0 are never errors. A receiver that sends its dominant ACK and
samples recessive has a bit error. Listen-only sends nothing with enable 1, so it finds no bit
errors.

Example, the transmitter of a base data frame, ID ``010``, DLC 1. Bits sent: SOF 0, ID-28 .. ID-25
``0000``, stuff bit 1, ID-24 .. ID-18 ``0010000``, RTR 0. ID-21 .. ID-18 and RTR are five dominant
bits, so the next bit is a recessive stuff bit in front of IDE (position ``FLD_IDE`` index 0).
Sampled dominant, it is ``ERR_BIT`` with ``o_err_tx`` 1, ``o_err_field`` ``FLD_IDE``,
``o_err_index`` 0, and ``FC_TX_ERROR``. The recessive stuff bit after ID-25 (position ``FLD_ID_A``
index 4) sampled dominant is the arbitration stuff case: ``ERR_STUFF`` with ``o_err_tx`` 1,
``o_err_field`` ``FLD_ID_A``, ``o_err_index`` 4, and no event.

On every error: ``o_frame_clear`` (stuff monitor stops), the error-code capture (kind, direction =
role, position field and index of the current bit), ``o_tx_error`` if it ends an attempt of this
node, the fault-confinement event of `Fault-confinement events`_, and the error flag from the next
bit.

Error and overload frames
-------------------------

* Flag: active (``i_error_passive`` low and not listen-only, read in the step of the error): six
  dominant bits with enable 1. Passive: recessive, enable 0, complete when six consecutive equal
  bits have been sampled from its first bit (bits of other nodes' flags may superpose). An overload
  flag is always active except in listen-only, where both run as passive flags internally.
* Wait: recessive, enable 0, until a recessive bit is sampled; that bit is delimiter bit 1.
  Dominant bits here are other nodes' flags (superposition), not errors.
* Delimiter: seven more recessive bits (index 0 .. 6). Dominant at index 0 .. 5: form error, a new
  error flag. Dominant at index 6 (the eighth delimiter bit): overload condition. Then
  intermission.
* A bit error in an own active flag (sampled recessive) starts a new error flag in the next bit
  (index 0), for an error flag and for an overload flag alike; it is active or passive as
  ``i_error_passive`` reads in that step.

Overload conditions (ISO 11898-1, overload frame), each starting an overload flag in the next bit:
dominant at intermission index 0 or 1, a receiver's dominant last EOF bit, dominant at the eighth
bit of an error or overload delimiter. The block never requests an overload frame itself.

Tolerated dominant bits: after an own flag every node tolerates seven dominant bits. In the wait,
the eighth consecutive dominant bit after the flag (the 14th after an active flag) and each further
eighth is an event (transmitter ``FC_TX_ERROR``, receiver ``FC_RX_ERROR_8``).

Bus-off
-------

In a step with ``i_bus_off`` high the node enters ``FLD_BUS_OFF`` from any state: recessive,
enable 0, no delivery, no captures; an attempt in progress ends with ``o_tx_error``. In the entry
step nothing else happens (no error, SOF, EOF, delivery, capture or event). It counts
consecutive recessive bits from the next step; every eleventh gives ``FC_IDLE_11`` and the count
restarts, a dominant bit restarts it. In a step in ``FLD_BUS_OFF`` with ``i_bus_off`` low the node
goes to ``FLD_INTEGRATE`` with a count of 0. The bit already loaded when bus-off arrives (for
instance the first bit of an error flag) is still sent: the counters raise ``i_bus_off`` after the
event of the step.

Modes
-----

* Listen-only: never a dominant bit, never enable 1: no ACK, no transmission starts (requests stay
  queued), error and overload flags run as passive flags, valid frames are delivered, no
  fault-confinement events.
* Loopback: the transmitter accepts its own frame without an ACK from others (a recessive ACK slot
  is no error) and delivers it to the receive path at its validity point. The loop itself (internal
  or external) is the bit engine's; events are issued as in normal operation.
* Self-reception (outside loopback): own successful frames are delivered to the receive path too.
* Single-shot: a lost or failed attempt is not retried (``TXS_LOST``, ``TXS_ERROR``).

Fault-confinement events
========================

One strobe ``o_fc_valid`` with ``o_fc_kind``, in the clock after the step that ISO 11898-1's fault
confinement rules name. Direction is the role: the transmitter of a frame stays transmitter through
its error and overload frames until the next SOF, unless it lost arbitration.

====================  ============================================================================
kind                  issued in the step of
====================  ============================================================================
``FC_RX_ERROR``       a receiver's error detection (any kind, including form errors in delimiters),
                      except a bit error in its own active error or overload flag
``FC_RX_ERROR_8``     a receiver's bit error in its own active error or overload flag; the first
                      bit after a receiver's own error flag (active or passive) when dominant; the
                      8th, 16th ... consecutive dominant bit in a wait, receiver
``FC_TX_ERROR``       a transmitter's error detection (including a bit error in its own flag), and
                      the 8th, 16th ... dominant bit in a wait, transmitter; with the two exceptions
                      below
``FC_TX_SUCCESS``     the transmitter's last EOF bit sampled recessive (frame valid)
``FC_RX_SUCCESS``     a receiver's ACK slot in which it sent dominant and sampled dominant
``FC_IDLE_11``        every eleventh consecutive recessive bit in bus-off
====================  ============================================================================

Exceptions (ISO 11898-1, fault confinement):

* Error-passive transmitter, ACK error: no event at the ACK slot. ``FC_TX_ERROR`` is issued in the
  step of the first dominant bit sampled during its passive error flag; if the flag completes
  without one, no event.
* Stuff error of a transmitter's stuff bit before the RTR bit (position field ``FLD_ID_A``,
  ``FLD_SRR_RTR``, ``FLD_ID_B`` or ``FLD_RTR``), sent recessive and sampled dominant
  (`Error detection`_): ``ERR_STUFF``, no event. The stuff bit in front of a base frame's IDE lies
  after the RTR bit and is not exempt: sent recessive and sampled dominant it is ``ERR_BIT`` with
  ``FC_TX_ERROR``.

Two events in one bit. The rules as applied here never give two in one step: an error detection
gives one event and starts a flag; the flag-bit error replaces the +1 of detection; the deferred
ACK event falls in a passive flag bit, where nothing else can happen; the first-bit rule falls in
the first wait bit, where the dominant count is 1; success events fall in bits without errors.
``olive_bsp_proto`` computes each rule separately and asserts that at most one is due per step;
the output carries exactly that one. Listen-only issues none.

Host side
=========

Transmit
--------

Valid/ready: a request is accepted in a clock with ``i_tx_valid`` and ``o_tx_ready``;
``o_tx_ready`` is high while the holding register is empty. At the end of every clock in which the
holding register is full and the active register empty, the holding record moves to the active
register. A request accepted in clock c is in the holding register in c+1 and, with the active
register empty, in the active register from c+2: ``o_pending`` is high from c+2 and a step in c+2
or later may start it. The active register empties at the end of the clock in which its request
finishes. So the host can queue the next frame while one is on the bus.

An active request finishes on:

==================================  =====================================================
event (proto strobe, in the step)   status
==================================  =====================================================
``o_tx_done``                       ``TXS_SENT`` (even if an abort was requested)
``o_tx_lost``                       retry; ``TXS_LOST`` if single-shot; ``TXS_ABORTED`` if
                                    an abort was requested
``o_tx_error``                      retry; ``TXS_ERROR`` if single-shot; ``TXS_ABORTED``
                                    if an abort was requested
==================================  =====================================================

Abort: ``i_tx_abort`` in clock c marks every request held in that clock (active and holding; a
request accepted in clock c is not marked). An active request is *on the bus* from the end of the
step with ``o_tx_start`` until the end of the step that ends its attempt; a start in clock c wins
over an abort in clock c (the request goes on the bus, marked). A marked request finishes as
``TXS_ABORTED`` in the first clock in which it is in the active register and not on the bus: the
active request of clock c in clock c itself (status in c+1); a marked holding request then moves in
at the end of c+1 and finishes in c+2 (status in c+3). A marked request on the bus finishes at the
end of its attempt, as in the table. Statuses stay in request order, at most one per clock, and a
frame is never cut.

``o_tx_status_valid`` is high in the clock after the request finishes, with ``o_tx_status``.
Exactly one status per accepted request, in request order.

Receive
-------

The assembly record fills from the bus in every frame (own frames included); SOF clears it. In the
step with ``o_rx_deliver``: if the output register is empty, or the host takes it in that clock
(``o_rx_valid`` and ``i_rx_ready``), the assembly record is copied into it and ``o_rx_valid`` is high
from the clock after; otherwise the new frame is dropped, the held one kept, and ``o_rx_overrun``
is high in the clock after. A transfer happens in a clock with ``o_rx_valid`` and ``i_rx_ready``;
``o_rx_valid`` falls in the clock after unless a new record is loaded. The next frame assembles
while the host holds the previous one: the host has at least a whole frame time.

Captures and levels
-------------------

* Arbitration lost: ``o_arb_lost_valid`` in the clock after the losing step, ``o_arb_lost_pos``.
* Error code: ``o_err_valid`` in the clock after the detecting step (for CRC: the ACK delimiter's),
  with kind, direction, field and index of the position in that step (for a stuff bit: the frame
  bit that follows it).
* ``o_sof``: the clock after a step with ``o_frame_sof``. ``o_eof``: the clock after the step of
  the last EOF bit.
* Levels, decoded from the state loaded in the step: ``o_transmitting`` (role transmitter, field
  ``FLD_SOF`` .. ``FLD_EOF``), ``o_receiving`` (role receiver, field ``FLD_ID_A`` .. ``FLD_EOF``),
  ``o_idle`` (``FLD_IDLE``), ``o_integrated`` (not ``FLD_INTEGRATE``, not ``FLD_BUS_OFF``),
  ``o_error_frame`` (``FLD_ERR_FLAG`` .. ``FLD_OVL_DELIM``).

Latencies, in clocks after the step (clock of ``i_sample_point``):

=====================================================  ======
output                                                 clocks
=====================================================  ======
``o_tx_bit``, ``o_tx_enable``                          1
``o_fc_valid``, ``o_err_valid``, ``o_arb_lost_valid``  1
``o_sof``, ``o_eof``, levels                           1
``o_rx_valid`` or ``o_rx_overrun`` after a delivery    1
``o_tx_status_valid`` after done, lost or error        1
=====================================================  ======

Unit interfaces
===============

Every unit has ``i_clk`` and ``i_rst_n``. *comb* outputs are combinational in the step clock and
only meaningful while ``i_sample_point`` (``i_step``) is high; *flop* outputs are registers or
decodes of registers. Inputs named "comb from X" come from unit X in the same clock. The step
path is: ``i_sampled_bit`` -> stuff (``o_stuff_error``, ``o_next_stuff``) and crc
(``o_next_msb``) -> proto (position, decisions) -> tx_frame (``o_bit``) -> proto -> flops.

olive_bsp_stuff
---------------

==================  ===  =====  =====  ===============================================================
port                dir  width  kind   meaning
==================  ===  =====  =====  ===============================================================
``i_step``          in   1      level  step (``i_sample_point``)
``i_bit``           in   1      level  sampled bit
``i_sof``           in   1      comb   the current bit is SOF: run := 1, monitor on
``i_last``          in   1      comb   the current frame bit is the last CRC bit
``i_clear``         in   1      comb   stop now (error, bus-off)
``o_stuff_bit``     out  1      flop   the current bit is a stuff bit (monitor on and run = 5)
``o_stuff_error``   out  1      comb   ``i_step`` and ``o_stuff_bit`` and ``i_bit`` = previous bit
``o_next_stuff``    out  1      comb   the next bit is a stuff bit (ignores ``i_clear``)
``o_stuff_value``   out  1      comb   value of that stuff bit: ``~i_bit``
==================  ===  =====  =====  ===============================================================

State: monitor on, tail (after ``i_last``), run length 0 .. 5, previous bit; all reset to off,
0, 0, recessive. In a step: ``i_clear``: off. Else ``i_sof``: on, run 1, previous = bit, tail off.
Else if on: a stuff bit restarts the run at 1 with its value and, with tail set, turns the monitor
off; a frame bit lengthens or restarts the run; with ``i_last`` the tail is set and the monitor
stays on only if the run is now 5. ``o_next_stuff`` = on after the step and run = 5 after the step.
``i_sof`` and ``i_last`` never come together; ``i_sof`` does not depend on any stuff output.

olive_bsp_crc
-------------

==================  ===  =====  =====  ===============================================================
port                dir  width  kind   meaning
==================  ===  =====  =====  ===============================================================
``i_step``          in   1      level  step
``i_bit``           in   1      level  sampled bit
``i_sof``           in   1      comb   start from ``CRC_INIT`` before shifting the current bit
``i_shift``         in   1      comb   shift the current bit in (frame bit, SOF .. last CRC bit)
``o_crc``           out  15     flop   the register
``o_next_msb``      out  1      comb   bit 14 of the register after this step: next CRC bit to send
``o_zero``          out  1      flop   register = 0
==================  ===  =====  =====  ===============================================================

``base = i_sof ? CRC_INIT : crc``, ``next = i_shift ? shift(base, i_bit) : base``, loaded in a step.
Reset value 0.

olive_bsp_tx_frame
------------------

=====================  ===  =====  ======  ================================================================
port                   dir  width  kind    meaning
=====================  ===  =====  ======  ================================================================
``i_single_shot``      in   1      level   no retry
``i_tx_valid``         in   1      level   host request valid
``o_tx_ready``         out  1      flop    holding register empty (reset 1)
``i_tx_frame``         in   99     level   host request record
``i_tx_abort``         in   1      strobe  abort every request held in this clock
``o_tx_status_valid``  out  1      flop    a request finished (in the clock after)
``o_tx_status``        out  2      flop    ``tx_status_e``
``o_pending``          out  1      flop    an active request, not marked for abort, not on the bus
``i_field``            in   5      comb    position of the next frame bit to send (proto ``o_next_field``)
``i_index``            in   6      comb    its bit counter (proto ``o_next_index``)
``o_bit``              out  1      comb    the active record's bit at ``i_field``/``i_index`` per the field
                                           table (SOF dominant); recessive for any other field
``i_start``            in   1      comb    attempt starts (step)
``i_done``             in   1      comb    attempt valid (step)
``i_lost``             in   1      comb    arbitration lost (step)
``i_error``            in   1      comb    attempt ended by an error or bus-off (step)
=====================  ===  =====  ======  ================================================================

``i_start``, ``i_done``, ``i_lost``, ``i_error`` come only in steps, at most one per step;
``i_start`` only with ``o_pending``, the other three only while an attempt is on the bus. ``o_bit``
reads only registers and the two position inputs (a mux over the record, no arithmetic).

olive_bsp_rx_frame
------------------

==================  ===  =====  =====  ===============================================================
port                dir  width  kind   meaning
==================  ===  =====  =====  ===============================================================
``i_step``          in   1      level  step
``i_bit``           in   1      level  sampled bit
``i_sof``           in   1      comb   current bit is SOF: clear the assembly record
``i_store``         in   1      comb   current bit is a frame bit of ``FLD_ID_A`` .. ``FLD_DATA``
``i_field``         in   5      flop   position field of the current bit (proto ``o_field``)
``i_index``         in   6      flop   position index (proto ``o_index``)
``i_deliver``       in   1      comb   frame valid: copy assembly to output (or overrun)
``o_rx_valid``      out  1      flop   output record valid (reset 0)
``i_rx_ready``      in   1      level  host takes it
``o_rx_frame``      out  99     flop   output record (reset 0)
``o_rx_overrun``    out  1      flop   strobe, clock after a dropped delivery
==================  ===  =====  =====  ===============================================================

Storing: ``FLD_ID_A`` index i to ``id[28 - i]``; ``FLD_SRR_RTR`` to ``rtr``; ``FLD_IDE`` to
``ide``; ``FLD_ID_B`` index i to ``id[17 - i]``; ``FLD_RTR`` to ``rtr`` (overwriting the SRR);
``FLD_DLC`` index i to ``dlc[3 - i]``; ``FLD_DATA`` index i to ``data[i[5:3]][7 - i[2:0]]``.
Other fields are not stored.

olive_bsp_proto
---------------

====================  ===  =====  =====  ================================================================
port                  dir  width  kind   meaning
====================  ===  =====  =====  ================================================================
``i_sample_point``    in   1      level  step
``i_sampled_bit``     in   1      level  sampled bit
``i_listen_only``     in   1      level  listen-only, read in each step
``i_loopback``        in   1      level  loopback, read in each step
``i_self_rx``         in   1      level  self-reception, read in each step
``i_error_passive``   in   1      level  from the error counters, read in each step
``i_bus_off``         in   1      level  from the error counters, read in each step
``i_stuff_bit``       in   1      flop   from stuff ``o_stuff_bit``
``i_stuff_error``     in   1      comb   from stuff ``o_stuff_error``
``i_next_stuff``      in   1      comb   from stuff ``o_next_stuff``
``i_stuff_value``     in   1      comb   from stuff ``o_stuff_value``
``i_crc_next_msb``    in   1      comb   from crc ``o_next_msb``
``i_crc_zero``        in   1      flop   from crc ``o_zero``
``i_tx_pending``      in   1      flop   from tx_frame ``o_pending``
``i_tx_field_bit``    in   1      comb   from tx_frame ``o_bit``
``o_tx_bit``          out  1      flop   next bit (reset recessive)
``o_tx_enable``       out  1      flop   drives it (reset 0)
``o_frame_sof``       out  1      comb   current bit is SOF, sampled dominant (stuff, crc, rx_frame ``i_sof``)
``o_stuff_last``      out  1      comb   current bit is the frame bit ``FLD_CRC`` index 14
``o_frame_clear``     out  1      comb   error or bus-off entry in this step (stuff ``i_clear``)
``o_crc_shift``       out  1      comb   current bit is SOF or a frame bit of ``FLD_ID_A`` .. ``FLD_CRC``
``o_next_field``      out  5      comb   position after this step (tx_frame read port)
``o_next_index``      out  6      comb   its bit counter
``o_field``           out  5      flop   position (rx_frame, captures)
``o_index``           out  6      flop   its bit counter
``o_rx_store``        out  1      comb   current bit is a frame bit of ``FLD_ID_A`` .. ``FLD_DATA``
``o_rx_deliver``      out  1      comb   frame valid to deliver (validity, modes)
``o_tx_start``        out  1      comb   attempt starts (SOF decided or joined)
``o_tx_done``         out  1      comb   transmitter's frame valid
``o_tx_lost``         out  1      comb   arbitration lost
``o_tx_error``        out  1      comb   the attempt ends by an error or bus-off
``o_sof``             out  1      flop   strobe, clock after a step with ``o_frame_sof``
``o_eof``             out  1      flop   strobe, clock after the step of the last EOF bit
``o_arb_lost_valid``  out  1      flop   strobe
``o_arb_lost_pos``    out  5      flop   position
``o_err_valid``       out  1      flop   strobe
``o_err_kind``        out  3      flop   ``err_kind_e``
``o_err_tx``          out  1      flop   direction, 1 = transmitter
``o_err_field``       out  5      flop   position field
``o_err_index``       out  6      flop   position index
``o_fc_valid``        out  1      flop   event strobe
``o_fc_kind``         out  3      flop   ``fc_kind_e``
``o_transmitting``    out  1      flop   level
``o_receiving``       out  1      flop   level
``o_idle``            out  1      flop   level
``o_integrated``      out  1      flop   level
``o_error_frame``     out  1      flop   level
====================  ===  =====  =====  ================================================================

Next bit (loaded in every step, first rule that applies):

==============================================================  ===================  ======
case                                                            ``o_tx_bit``         enable
==============================================================  ===================  ======
``i_bus_off``, listen-only, integrating, bus-off                recessive            0
error detected (or CRC reported), active flag                   dominant             1
error detected, passive flag                                    recessive            0
overload condition (active, not listen-only)                    dominant             1
arbitration lost                                                recessive            0
in an active flag, not complete                                 dominant             1
transmitter in a frame, next bit a stuff bit                    ``i_stuff_value``    1
transmitter, next frame bit in SOF .. DATA                      ``i_tx_field_bit``   1
transmitter, next frame bit in CRC                              ``i_crc_next_msb``   1
transmitter, next frame bit CRC delimiter .. last EOF bit       recessive            1
receiver, next frame bit ACK slot, ACK due                      dominant             1
SOF decided                                                     dominant             1
joined at a sampled SOF                                         ``i_tx_field_bit``   1
otherwise                                                       recessive            0
==============================================================  ===================  ======

(SOF decided: ``o_next_field`` = ``FLD_SOF``, for which ``o_bit`` of tx_frame is dominant too.)

olive_bsp_top
-------------

Wiring only: the ports of `Ports and parameters`_, ``i_sample_point`` as every unit's step,
``i_sampled_bit`` as every unit's bit. No logic but the assertions.

Assertions
==========

At the end of each module, active after reset:

* top: ``o_tx_bit`` and ``o_tx_enable`` change only in the clock after a step (stable from the clock
  after the sample point to the end of the next step); ``i_tx_point`` never comes in a step clock.
* top: the bits sent with enable 1 in a frame never hold six equal bits in the stuffed region (the
  stuff rule on the bits sent).
* top: from the first transmit point after reset, when ``i_bit_error`` is high, ``o_tx_enable`` is
  1 and the sampled bit differs from ``o_tx_bit``; outside listen-only the converse holds too.
* top: captures and events only in the clock after a step; frame strobes only in a step; the CRC
  zero flag agrees with the register; one transmit status per accepted request, at most two
  requests held.
* proto: at most one fault-confinement rule due per step; only one of ``o_tx_start``,
  ``o_tx_done``, ``o_tx_lost``, ``o_tx_error`` per step; no enable and no delivery in listen-only
  (enable), integration or bus-off; no event in listen-only or integration, and none but
  ``FC_IDLE_11`` in bus-off.
* tx_frame: status only for a held request, one per clock; ready low while the holding register is
  full. rx_frame: the output record is stable while ``o_rx_valid`` is high and ``i_rx_ready`` low.
* stuff: run length never above 5; crc: ``i_shift`` only in a step.

Targets
=======

The figures of the architecture's targets for this block, each printed as a ``FIGURE`` line by the
test that measures it (``make test`` unless stated):

=============================================================  =====================================
target                                                         measured by
=============================================================  =====================================
500 kbit/s back-to-back: queued frames leave with exactly the  top bench: recessive bits between the
three intermission bits between EOF and SOF; received          last EOF bit and the next SOF of a
back-to-back frames all delivered to a host ready within a     queued frame (target 3, every frame);
frame time                                                     frames delivered with the host taking
                                                               each record just under one frame time
                                                               after ``o_rx_valid`` (target all, no
                                                               overrun)
no frame error in the system test: random frames of every      system bench (olive_sync and olive_bsp,
format, +/-1 % remote oscillators, 1.0 us round-trip loop      sigrok-cli): frames decoded by
delay, decoded identically by sigrok-cli's CAN decoder and by  sigrok-cli and by the model that differ
the reference model                                            (target 0)
arbitration among at least three nodes with shared             top bench, three or more behavioural
identifier prefixes, base against extended, data against       nodes: contests won by other than the
remote: the lowest identifier wins, losers retry, every frame  lowest identifier, frames lost or
delivered exactly once, in priority order                      duplicated, out of order (target 0)
every error kind injected at every field where it can occur    top bench with bus flips: detections
is detected at the bit ISO 11898-1 names, its flag starts at   at a bit other than the model's, flags
the right bit, and the fault-confinement events equal the      at another bit, event lists that differ
reference model's                                              (target 0)
the bit step meets 40 MHz on sky130hd at the slow corner with  synthesis and layout run of the block
margin                                                         (``make pnr``, at its release)
=============================================================  =====================================

Verification plan
=================

Written from this specification by engineers other than the designers, never from the RTL.

* Unit benches ``tests/olive_bsp/unit/tb_bsp_<unit>.sv``: stuff (runs, stuff errors, the bit after
  the last CRC bit, clear), crc (the worked examples, random frames against a model, zero
  remainder), tx_frame (handshake, two-deep queue, retry, single-shot, abort in every phase, status
  order), rx_frame (every field, DLC 0 .. 15, overrun, ready back-pressure), proto (field sequence
  of every format, arbitration loss at every position, every error row, flags, superposition,
  overload, suspend, integration, bus-off, modes, events).
* Bit-level top bench ``tests/olive_bsp/top/tb_bsp_*.sv``: a bit-strobe source for the bit engine
  (fixed and random bit lengths, the transmit point in the clock right after the sample point in
  the worst case), a wired-AND bit bus, at least three behavioural bit-level CAN nodes written from
  ISO 11898-1 and this text, error injection by flipping the bus at chosen fields and bits, and a
  reference model that predicts host results, captures and events.
* System bench under ``tests/system/``: olive_sync_top and olive_bsp_top with the transceiver,
  cable, remote-node, noise and SPI-master models, sigrok-cli decoding the bus.
* Random tests on the named seeds amber (1), basalt (2), cobalt (3); bad input (every error kind,
  stuck dominant, malformed frames from the nodes), reset in operation, random initial state,
  assertions on. Each bench ends with ``RESULT <tb> cases=N errors=M``.

Known limits
============

* After bus-off the node integrates again (eleven recessive bits) even when the counters release it
  right after an eleven-bit sequence.
* The bit loaded before ``i_bus_off`` rises is still sent (one bit of an error flag at most).
* Mode inputs changed inside a frame act from the next step; only changes while idle are tested.
* The block never requests an overload frame of its own (no receiver-side delay is needed).
* A transmitter's recessive stuff bit sampled dominant before the RTR bit (position field
  ``FLD_ID_A``, ``FLD_SRR_RTR``, ``FLD_ID_B`` or ``FLD_RTR``) is reported as ``ERR_STUFF`` (ISO
  11898-1 names it so in its fault-confinement exception), not as a bit error; the stuff bit in
  front of a base frame's IDE follows the RTR bit and is a bit error.
* The ``i_bit_error`` cross-check assumes that the bit engine drives what the block sends: it does
  not hold while the engine's transmit dominant timeout has released the bus, or when the engine's
  mode and the block's mode inputs disagree.
