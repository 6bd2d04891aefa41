Sadalsuud-LNK specification
===========================

Sadalsuud-LNK is a serial link codec. Two codecs face each other over one to four 8b/10b
lanes and carry packets on up to eight virtual channels (VCs), with link-level retry and
scheduled quality of service. The protocol is our own. It follows the architecture of the
reference slides "SpaceFibre: retry, lane initialization and QoS" (sections "Retry Layer",
"Lane initialization state machine", "Robust control words encoding" and "Medium Access
Control and QoS rules") and does not claim to implement any published standard.

The design is seven units on one core clock, plus one recovered receive clock per lane.

.. code-block:: text

   TX: AXI-S per VC -> sdl_vcb -> sdl_rtx -> sdl_mlane stripe -> sdl_lane x N -> PHY
   RX: PHY -> sdl_lane x N -> sdl_mlane deskew -> sdl_rrx -> sdl_vcb -> AXI-S per VC
   sdl_mac:  words ready (vcb) + credit (FCTs from rrx) + slot table -> grant to rtx
   sdl_mgmt: APB4 registers, counters and interrupt for all units

Builds
------

Both builds come from the same RTL and differ only in the configuration struct
``sdl_cfg_t`` (``SDL_CFG_LARGE`` and ``SDL_CFG_SMALL`` in ``sdl_pkg``). Both set the
sequence width (``seq_w``) to 7 bits, the D window (``d_window``) to 63 frames, the
descriptor count (``desc_entries``) to 64 and the B window (``b_window``) to 4 frames,
the figures of this specification. The formal proofs set them smaller. The number fields
of the words stay 7 bits wide, with the bits above ``seq_w`` zero.

.. list-table::
   :header-rows: 1

   * - Build
     - Lanes
     - Datapath
     - VCs
     - Data retry buffer
     - RX buffer per VC
     - TX buffer per VC
   * - large (``sdl_codec_large``)
     - 4
     - 2 words (64 bits) per cycle
     - 8, VC0 for configuration
     - 1024 words (4 KiB)
     - 512 words (2 KiB)
     - 256 words (1 KiB)
   * - small (``sdl_codec_small``)
     - 1
     - 1 word (32 bits) per cycle
     - 2
     - 256 words (1 KiB)
     - 256 words (1 KiB)
     - 128 words (512 B)

A word is 32 bits, four characters, 40 bits on the line. A lane moves 20 bits per cycle,
so one word every two cycles, and four lanes fill the 64-bit datapath at 312.5 MHz
(2.5 GB/s).

A small build can face a large one. The link then runs on lane 0 and carries VCs 0 and 1.
Credit is counted up to 4095 words in either build, whatever the far end's buffer size, and
an FCT for a VC that a build lacks is ignored.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - ``clk``, 312.5 MHz
     - ``rst_n``
     - everything except the lane receive front ends, including the PHY transmit
       interface and APB
   * - lane receive, one per lane
     - ``rx_clk[l]``, 312.5 MHz +/-100 ppm
     - ``rx_rst_n[l]`` or ``rst_n``
     - polarity inversion, comma alignment, 8b/10b decode, elastic buffer write side

Resets are asserted asynchronously and released through ``sdl_reset_sync`` in the clock
they reset. A lane's receive domain is held in reset while either ``rx_rst_n[l]`` or
``rst_n`` is low. The read side of the lane's elastic buffer is in the core domain.
``rst_n`` clears it at once, and ``rx_rst_n[l]`` reaches it through ``sdl_sync`` on
``clk``, so a receive reset clears and releases it at core clock edges, in step with the
core registers that load from it. Every crossing goes through a wrapper: ``sdl_sync`` for
levels and the elastic buffer for lane words. Nothing in the core domain waits on
``rx_clk``, because it can stop at any time.

- Core reset alone: the codec restarts from ColdReset. While it is held, every port
  refuses transfers (``tready``, ``pready`` and broadcast ``ready`` are low). The far end
  sees its lanes fail and then a peer reset when the link comes back (see
  :doc:`mlane`).
- One lane's receive reset alone: ``rx_rst_n[l]`` must be held low for at least three
  ``clk`` cycles. The lane's receive domain is cleared at once and the read side of its
  elastic buffer at the second or third ``clk`` edge after the fall, so words already in
  the buffer can still be delivered until then. The receive domain leaves reset at the
  second or third ``rx_clk[l]`` edge after the rise and the read side at the fourth or
  fifth ``clk`` edge after that. The lane delivers no words in between. A reset that stops its
  words for the no-signal count of 64 cycles takes its initialization state machine
  through loss of signal to ClearLine, and the link continues on the other lanes, or goes
  down if it was the last. After release the lane initializes again and rejoins. A
  shorter reset can leave the lane Active, and it then delivers words again once its
  receiver has locked on a comma. The words received in between are lost, like words
  dropped on the line.

Characters and words
--------------------

Character ``i`` of a word is ``data[8*i +: 8]`` with K flag ``k[i]``, and character 0 is
sent first. On the PHY interface ``tx_data[9:0]`` is the earlier 10-bit symbol and bit 0
of a symbol (``a``) is sent first.

Data words carry four N-characters: data bytes, or the packet markers below, which are K
characters other than the comma K28.7.

.. list-table::
   :header-rows: 1

   * - Marker
     - Character
     - Meaning
   * - EOP
     - K29.7 (``FD``)
     - end of packet
   * - EEP
     - K30.7 (``FE``)
     - errored end of packet
   * - FILL
     - K27.7 (``FB``)
     - pads the rest of a word after EOP or EEP

Every packet starts on a word boundary. Its last data byte is followed by EOP, or by EEP
where the source marked an errored end with ``tuser``, and FILL pads the word. A packet
that ends on a word boundary therefore takes one more word (EOP and three FILL).

Control words
-------------

A control word is K28.7, a type character and a 16-bit parameter field ``p`` in
characters 2 and 3 (``p = data[31:16]``). K28.7 is used because a single bit flip cannot
turn a data character into it. Type characters are D characters of non-zero disparity, so
a bit flip that turns one into another valid character shows up as a disparity error at a
later character. Any two of them differ in at least 4 bits in both running-disparity
forms, and none forms a false comma after K28.7. The table is a generated constant
(``rtl/sdl_ctrl_table.svh``, written by ``rtl/sdl_ctrl_table_gen.py``, which checks these
properties; ``make lint`` checks that the committed table matches its generator).

.. list-table::
   :header-rows: 1

   * - Word
     - Type
     - Parameters ``p``
     - Protection
     - Layer
   * - INIT1, INIT2, INIT3
     - D27.6, D14.0, D2.1
     - ``[1:0]`` lane index, ``[2]`` DLL-fresh flag (INIT3 only)
     - three identical words in a row
     - lane
   * - STANDBY, LOS
     - D16.1, D7.7
     - zero
     - eight in a row
     - lane
   * - IDLE
     - D17.4
     - zero
     - none needed, ignored by the data link layer anywhere
     - lane fill
   * - CC
     - D31.5
     - zero
     - sent as a column on all lanes
     - clock compensation
   * - ALIGN
     - D2.6
     - ``[3:0]`` transmit lane mask, ``[4]`` abort flag, ``[15:8]`` CRC-8
     - CRC-8, sent as a column on all lanes
     - multi-lane
   * - SDF
     - D4.5
     - ``[6:0]`` D number, ``[7]`` polarity, ``[10:8]`` VC
     - frame CRC-16
     - data link
   * - SBF
     - D27.1
     - ``[6:0]`` B number, ``[7]`` polarity, ``[14:8]`` channel, ``[15]`` delayed
     - broadcast CRC-16
     - data link
   * - SFCT
     - D30.2
     - ``[6:0]`` D number, ``[7]`` polarity, ``[10:8]`` VC, ``[15:11]`` multiplier
     - frame CRC-16
     - data link
   * - SIF
     - D15.3
     - ``[6:0]`` last D number sent, ``[7]`` polarity, ``[14:8]`` last B number sent
     - frame CRC-16
     - data link
   * - END
     - D16.6
     - CRC-16 of the frame
     -
     - data link
   * - ACK
     - D29.3
     - ``[6:0]`` number, ``[7]`` space (0 for D, 1 for B), ``[15:8]`` CRC-8
     - CRC-8
     - data link
   * - NACK
     - D4.2
     - ``[6:0]`` last accepted D number, ``[7]`` polarity, ``[15:8]`` CRC-8
     - CRC-8
     - data link
   * - FULL
     - D8.3
     - ``[7:0]`` zero, ``[15:8]`` CRC-8
     - CRC-8
     - data link

Bits of ``p`` not listed are zero. The CRC-8 is x^8 + x^2 + x + 1 (``07``), starting
from all ones, over the 16 bits ``{data[23:16], data[15:8]}``, most significant bit first.
ACK, NACK, FULL and ALIGN are acted on only after their CRC-8 check.

Frames
------

.. list-table::
   :header-rows: 1

   * - Frame
     - Words
     - Nesting
   * - data
     - SDF, 1 to 64 payload words, END
     - never nested
   * - broadcast
     - SBF, 2 payload words (8 bytes), END
     - between frames, or between two words of a data or FCT frame
   * - flow-control token (FCT)
     - SFCT, END
     - never nested
   * - idle
     - SIF, END
     - never nested

ACK, NACK, FULL, IDLE and ALIGN words can appear between any two words, also inside a
frame, and a frame's CRC and word count skip them. A broadcast frame nested in a data or
FCT frame is skipped in the same way. An SBF inside an idle frame or inside another
broadcast frame is a framing error, because SIF names the last B number sent before it and
a broadcast accepted before the idle frame's END would put the receiver one number ahead.
A transmitter may nest less than this, and ``sdl_rtx`` nests broadcasts only in data
frames. Frames and packets are independent, so a data frame can end one packet and start
the next.

FCT frames are never aborted, so a far end can keep an FCT frame of the old polarity open
across our NACK and nest a broadcast of the new polarity in it. That broadcast ends the
retry episode while the FCT frame is still open. A far end aborts its data frame at our
NACK, but the rule below also covers a data frame of the old polarity that is still open
when such a broadcast arrives. The receiver therefore keeps a set of stale polarities for the open
data or FCT frame:

- when a broadcast ends a retry episode, the polarity that was current before that episode
  is added to the set, so several episodes that end inside one frame add one each;
- the set is emptied when a data, FCT or idle frame opens and when the outer frame closes.

At its END, a frame whose polarity is in the set and whose CRC-16 is good is dropped
without an error and without a NACK, and it neither ends an episode nor is accepted,
unless an episode is under way and the frame has the other polarity, which repeats the
NACK as in `Retry`_. A stale frame was started before the far end turned to the new
polarity, so it is sent again in the resend. One error therefore still gives one episode.

The start word of such a frame can itself be the error word that began the episode, and
the receiver then has no frame open when the frame's END arrives. While the set is not
empty, an END that finds no frame open is therefore taken as the END of a stale frame.
It is dropped without an error, ends no episode and empties the set, as the close of the
outer frame does. Its polarity and CRC-16 cannot be checked, so it repeats no NACK during
an episode either. A lost start word always reaches the receiver as an error word, which
was counted when it arrived, so the dropped END hides no error. With the set empty, an END
that finds no frame open is a framing error as in `Retry`_.

The CRC-16 is x^16 + x^12 + x^5 + 1 (``1021``), starting from all ones, fed most
significant bit first over the start word's ``p`` and then each payload word as the
36-bit value ``{k[3:0], data[31:0]}``. END carries the result in ``p``. Both CRCs are
computed when a word is sent, so a resend with a new polarity gets a new CRC. The
parameters of a start word are acted on only after its END passes the check, because a
flipped parameter character is otherwise caught by running disparity only at a later
character.

Sequence numbers and polarity
-----------------------------

There are two sequence spaces with 7-bit numbers and one polarity bit per direction,
shared by both spaces. Space D numbers data frames and FCTs in transmission order. Space B
numbers broadcasts, so a new broadcast can overtake a data resend without breaking the
order of either space. The first frame in each space is number 0 with polarity 0.

- The transmitter keeps at most 63 D frames and 4 B frames unacknowledged.
- The receiver accepts a frame whose number is the next expected in its space and whose
  polarity is current. It drops a duplicate, one of the 64 numbers before the expected
  one, silently. Anything else is a sequence error.
- ACK is cumulative: it acknowledges every frame of its space up to its number. NACK also
  acknowledges D frames up to its number. There are at least 16 words of a transmit stream
  between two ACK words.

Retry
-----

The retry layer recovers any error without timeouts.

- An error is a code or disparity error, a CRC-16 or CRC-8 error, a sequence error, a
  framing error (END with no frame open, a start word inside a frame, an SBF inside an
  idle or broadcast frame, a payload word in an FCT or idle frame, or more than 64
  payload words) or a stripe error from the multi-lane layer. A K28.7 word whose type
  character is not in the table, or which has a K flag on characters 1 to 3, is not a
  control word. The multi-lane layer passes it on as an error word, so it counts as a code
  error.
- On an error the receiver flips its expected polarity and sends NACK with the new
  polarity and the last accepted D number. Until a frame of the new polarity arrives, it
  drops every frame and repeats NACK at the END of each complete old-polarity frame, once
  the END has passed its CRC check, with at least 16 words between repeats. The repeat
  waits for the END because the polarity is a start word parameter. Further errors in that
  time start no new episode, so a lost NACK is recovered and one error causes exactly one
  retry episode.
- A NACK whose polarity differs from the transmitter's flips its polarity, releases D
  frames up to the NACK's number, aborts the data frame in progress and starts a resend
  with an ALIGN column. A NACK of the current polarity is ignored.
- The resend sends every unacknowledged D frame in sequence order, data and FCT frames
  merged, and every unacknowledged B frame nested ahead of the D words. New broadcasts
  follow the B resends and also go ahead of D words. A broadcast carries the delayed flag
  when it is itself a resend, or when it waited while a retry episode was under way.
- An aborted first transmission is rolled back, not resent. Its data stays in the TX VC
  buffer, its retry buffer space and sequence number are reclaimed, and its credit is
  refunded. Broadcast and FCT frames are short and are never aborted.
- FULL is sent when something waits for a retry buffer, when the data retry buffer has
  less free space than a waiting frame needs, when a window is full, or when frames are
  unacknowledged and nothing else is ready to send, and is repeated every 64 words while
  that lasts. The last condition was found by the retry model: a lost trailing ACK on an
  otherwise idle link would hold its frames forever. A receiver answers FULL with an ACK for each space at
  the next allowed point.
- When nothing else is ready the transmitter sends idle frames, which carry the next D
  and B numbers minus one. A receiver whose last accepted number differs from the idle
  frame's number, in the current polarity, has lost a trailing frame and treats it as a
  sequence error.
- A broadcast is acknowledged only when it has left the receive broadcast FIFO, which is
  as deep as the B window, so a broadcast is never dropped at the receiver and a slow
  broadcast sink holds back the far port instead.

The transmit side is detailed in :doc:`rtx`, the receive side in :doc:`rrx`, and the
Murphi models that check these rules in :doc:`retry_model`. The rules for lane loss, mask
changes, link restart and peer reset are in :doc:`mlane`.

Flow control and scheduling
---------------------------

Credit is counted in words. The FCT generator in ``sdl_vcb`` tracks each RX VC's free
space minus the credit already granted, and when that reaches 16 words it sends an FCT
with a multiplier of 1 to 31 units of 16 words. ``sdl_mac`` adds received credit per VC
and debits a frame's length when the frame starts. A frame's length is fixed at its start
as the smallest of 64 words, the VC's words ready in its TX buffer, its credit and the
free space in the data retry buffer, so no VC is ever sent beyond credit.

A VC may start a frame when it has data, has credit and is allowed in the current time
slot. Among those, the highest priority level wins, then the larger bandwidth credit, then
the lower VC number. The details, the bandwidth credit counters and the 64-slot table are
in :doc:`mac`.

With 2 KiB of receive buffer per VC and a 100 m cable, credit returns about 480 cycles
after it is spent, so one VC alone is credit-bound to about 11 Gb/s, and the full link
rate needs two or more VCs. This limit follows from the buffer size in the requirements.

Targets
-------

These are the requirements' targets, measured in the large build. One maximum frame time
is 66 words, 33 cycles in the large build.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
   * - Last payload byte accepted at the near end to first byte out at the far end,
       without PHY and cable
     - 48 core cycles
   * - Corrupted frame fully delivered, single-bit errors, 100 m cable model
     - measured round trip + one maximum frame time + 64 cycles
   * - Broadcast to the wire, also during a retry
     - one maximum frame time + 16 cycles
   * - Share of 10,000 frames per VC, all VCs at one priority and saturated
     - within 2 % of its reservation
   * - VC in its own deterministic slot, start after the slot boundary
     - one maximum frame time + 16 cycles

Measured figures, with the make target that measured each, are in the README and in
:doc:`known_issues` where a target is missed or not yet measured.
