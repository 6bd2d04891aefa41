Data link layer, receive side
=============================

``sdl_rrx`` takes the word stream of ``sdl_mlane``, DP words per cycle with no
backpressure, and sorts it into frames. It checks each frame's CRC-16, number and
polarity, hands good data frames to ``sdl_vcb`` from a holding buffer, passes broadcasts,
FCTs and the ACK, NACK and FULL words it receives to the units that use them, and tells
``sdl_rtx`` which ACK and NACK words to send back. It starts a retry episode on every
error that is not already covered by one.

The unit is a two-stage pipeline built from six modules:

- ``sdl_rrx`` wires the others together.
- ``sdl_rrx_ident`` is the word identification stage. It keeps the frame state machine,
  registers one action per word and checks the CRC-8 of ACK, NACK and FULL.
- ``sdl_rrx_frame`` keeps the start word parameters, running CRC-16 and error mark of the
  open data, FCT or idle frame and of the open broadcast frame, and checks each END.
- ``sdl_rrx_seq`` runs the sequence and polarity checks, the retry episode and the ACK and
  NACK requests, in word order within the beat.
- ``sdl_rrx_hold`` is the data holding buffer and its drain.
- ``sdl_rrx_bc_hold`` is the broadcast holding buffer.

``sdl_rrx_pkg`` holds the types passed between them. The file list is ``rtl/rrx.f``.

Ports
-----

DP is ``CFG.dp_words`` (1 or 2). All ports are on ``clk``.

======================  ======  =====================  ================================================
Port                    Dir     Type                   Meaning
======================  ======  =====================  ================================================
``rx_words``            in      DP x ``sdl_word_t``    received words
``rx_valid``            in      DP bits                words present, contiguous from word 0
``rx_err``              in      DP bits                word had a code, disparity or stripe error
``link_up``             in      1 bit                  link is up
``dll_reset``           in      1 bit                  pulse, reset the data link layer
``link_restart``        in      1 bit                  pulse, link came up without a peer reset
``frame_accepted``      out     1 bit                  registered pulse, a data, FCT or broadcast frame accepted
``ack_rx``              out     ``sdl_ack_t``          registered, good ACK received
``nack_rx``             out     ``sdl_nack_t``         registered, good NACK received
``full_rx``             out     1 bit                  registered pulse, good FULL received
``ack_req``             out     ``sdl_ack_req_t``      registered, ACK and NACK words wanted
``ack_sent``            in      ``sdl_ack_sent_t``     pulses, word built from ``ack_req`` of the same cycle
``rxd_words``           out     DP x ``sdl_word_t``    committed payload words
``rxd_valid``           out     DP bits                registered, contiguous from word 0
``rxd_vc``              out     3 bits                 registered, VC of the words
``bc_rx``               out     ``sdl_bc_req_t``       one cycle per good broadcast, ``valid`` registered
``bc_exit``             in      1 bit                  pulse, one broadcast left the receive FIFO
``fct_rx``              out     ``sdl_fct_t``          registered, good FCT received
``ev``                  out     ``sdl_rrx_ev_t``       registered event pulses
======================  ======  =====================  ================================================

``rxd_words`` and ``bc_rx.data`` come straight from the read ports of the holding buffer
RAMs and are meaningful only with their valid bits.

Word identification
-------------------

Words are taken in order, word 0 of a beat first. A word whose character 0 is K28.7 with
only K flag 0 set is a control word, and every other word is a data word. IDLE words are
ignored wherever they appear, and so are INIT, STANDBY, LOS, CC and ALIGN words without
``abort_frame``, which the multi-lane layer does not pass on.

The state machine has an outer frame (none, data, FCT or idle) and a broadcast frame that
can be open inside it. For each word:

- ``rx_err`` set: a code error. The word is otherwise ignored, and the open frames are
  marked bad.
- A K28.7 word with an unknown type character or with K flags on characters 1 to 3: a
  framing error, and the open frames are marked bad.
- SDF, SFCT or SIF: opens the outer frame. If any frame is open this is a framing error,
  the open frames are dropped and the new one is opened all the same.
- SBF: opens a broadcast frame, nested or not. An SBF inside an open broadcast or idle
  frame is a framing error, and that frame is dropped.
- END: closes the open broadcast frame if there is one, and otherwise the outer frame.
  An END that would close a broadcast frame with fewer than 2 payload words is a framing
  error. An END that finds no frame open is marked for the sequence check, which takes it
  as a framing error unless a stale polarity is held (see `Sequence check`_).
- ACK, NACK or FULL: with a good CRC-8 the word is passed to ``ack_rx``, ``nack_rx`` or
  ``full_rx``, and with a bad one it is a CRC error. The open frames are not affected.
  The spacing rules keep two words of one kind out of a beat, and if it happens the later
  one is passed.
- ALIGN with ``abort_frame``: the open frames are dropped without an error.
- Data word: the next payload word of the open broadcast frame (2 words), or of the open
  data frame (up to 64 words). A third broadcast payload word, a 65th data payload word,
  a payload word in an FCT or idle frame, or a data word with no frame open is a framing
  error, and the open frame is marked bad.

A frame marked bad is dropped at its END without a second error. Broadcast payload words
must be data characters, and their K flags are not kept. A data frame with no payload words
is accepted and uses its number, although ``sdl_rtx`` never sends one.

``link_restart``, ``dll_reset`` and a fall of ``link_up`` close every open frame before the
words of that cycle are taken, so words arriving with a restart or reset belong to the new
link.

CRC
---

The CRC-16 of a frame runs over its start word parameter field and then each payload word
as the 36 bits ``{k, data}``, with the package's ``crc16_bits16`` and ``crc16_word``. A
data frame's CRC skips every nested word. END is good when its parameter field equals the
CRC of the words before it. FCT and idle frames have a CRC over the parameter field only.

Holding buffers
---------------

The data holding buffer is DP banks of ``sdl_ram_1r1w``, one word wide, with 64 / DP rows
plus 8 rows of slack: 40 rows of 2 words in the large build and 72 rows of 1 word in the
small one. A row holds DP consecutive payload words of one frame, and every data frame
starts on a new row, so a row never mixes frames. Per row, a flip-flop tag holds the VC
and whether only word 0 is used.

- The SDF sets the write pointer to the commit pointer, and payload words are written as
  they arrive.
- A good END with an accepted number moves the commit pointer past the frame's last row.
  Any other outcome leaves it, so the next SDF overwrites the rejected frame.
- The drain reads one committed row per cycle, from the read pointer, and shows it on
  ``rxd_words`` with ``rxd_valid`` and ``rxd_vc`` one cycle later.

One row per cycle is as fast as words arrive, so the buffer holds at most one maximum frame
being received, the committed frame draining ahead of it and the rows written during the
3 cycles from END to the first read. The slack of 8 rows covers that with margin.

The broadcast holding buffer has 4 entries, two frames and slack, in two ``sdl_ram_1r1w``
of 32 bits, one per payload word. The SBF fills the entry at the commit pointer, its
channel and delayed flag go to flip-flop tags, and a good END with an accepted number
commits the entry. The drain reads one committed entry per cycle onto ``bc_rx``.
``bc_rx.data[31:0]`` is the first payload word (bytes 0 to 3) and ``data[63:32]`` the
second.

Sequence check
--------------

The receiver keeps one expected polarity, the last accepted number of space D (data and
FCT frames) and of space B (broadcasts), and an episode flag. After reset the polarity is 0,
both last accepted numbers are 127 and no episode is under way. A frame whose END has a good
CRC and was not marked bad is judged on its start word parameters, and an END that finds
no frame open on the stale flags alone (last two rows):

============================================  ===================================================
Case                                          Outcome
============================================  ===================================================
other polarity, episode under way             dropped, NACK repeated
stale data or FCT frame                       dropped silently
other polarity, no episode                    sequence error
current polarity, number = last + 1           accepted, the episode ends
current polarity, last + 1 - number in 1..64  duplicate, dropped silently, the episode ends
current polarity, any other number            the episode ends, then a sequence error
no frame open, a stale flag set               dropped silently, also during an episode
no frame open, both stale flags clear         framing error
============================================  ===================================================

The rows are tried in order. A data or FCT frame is stale when its polarity is one of the
stale polarities of :doc:`specification` ("Frames"). ``sdl_rrx_seq`` keeps them as two
flags. A broadcast END that ends an episode sets the flag of the polarity before the
episode, and every SDF, SFCT, SIF and outer END clears both, the END after its own
verdict. An END that finds no frame open clears both as well. With a flag set it closes a
stale frame whose start word arrived as an error word, which was counted then, so the END
counts no error and repeats no NACK. Every other way to such an END also follows an
error counted when it was seen (``link_restart``, an SBF inside an idle frame) or a fall
of ``link_up``, after which the far end sends the cut frame again whole.

Numbers are taken modulo 128, and in general modulo ``2 ** CFG.seq_w`` with a duplicate
range of half that. Broadcasts are checked against space B and the others
against space D. An idle frame of the current polarity ends the episode and is a sequence
error when its ``last_d`` or ``last_b`` differs from our last accepted number, which is how
a lost trailing frame is found. Because the numbers must match exactly, an idle frame has to
carry the highest number sent in each space. A lower one, as when an ACK overtakes a
broadcast resend and the last broadcasts are not sent again, is taken as a sequence error.

An accepted data frame is committed to the holding buffer, an accepted FCT pulses
``fct_rx`` with its VC and multiplier, and an accepted broadcast is committed to the
broadcast buffer. Each pulses ``frame_accepted`` and ``ev.ev_frame_ok``. An idle frame is
never counted as accepted.

Errors and retry episodes
-------------------------

These are errors: an error word, a framing error, a CRC-16 or CRC-8 error, a sequence error
and ``link_restart``. An error when no episode is under way starts one: the expected
polarity flips and ``ack_req.nack_pending`` is set, with ``nack_pol`` the new polarity and
``nack_last_d`` the last accepted D number. An error during an episode starts nothing, so
one error gives exactly one episode. A sequence error in the frame that ended an episode
starts a new one, as a second error during a resend should.

While the episode lasts, every complete frame of the old polarity (good CRC) sets
``nack_pending`` again, and so does ``link_restart``. Error words do not. The first frame of
the new polarity with a good CRC ends the episode, whatever its number, and clears a NACK
request that has not been sent. A broadcast counts as such a frame too. The start word's
polarity is used only after the END check.

Within a beat the words are handled in order. A frame accepted in word 0 uses the state
before an error in word 1, and an END in word 1 sees the polarity as left by word 0.

ACK and NACK requests
---------------------

``ack_req.d_seq`` is the last accepted D number, and ``d_pending`` is set while it differs
from the number last acknowledged. ``b_seq`` counts ``bc_exit`` pulses from 127, so a
broadcast is acknowledged only once it has left the receive FIFO, and ``b_pending`` is set
while it differs from the number last acknowledged. A good FULL sets both pending flags until
the next ACK of each space, even with nothing new to acknowledge.

``ack_sent`` refers to ``ack_req`` of the same cycle. ``ack_sent.ack_d`` and ``ack_b`` record
the number shown then as acknowledged, and ``ack_sent.nack`` clears ``nack_pending`` unless
a new request comes in the same cycle. The 16-word spacing of ACK words and of NACK repeats
is kept by ``sdl_rtx`` on its own stream. A NACK does not count as an ACK here, because a
NACK of the transmitter's current polarity is ignored there.

Reset and link events
---------------------

- ``dll_reset`` returns the polarity, both last accepted numbers, the exit count, the
  acknowledged numbers and the pending flags to their initial values, ends any episode,
  and empties both holding buffers, committed rows included. It follows a link outage, so
  in practice nothing committed is still waiting. The words of that cycle are taken as the
  first words of the new link.
- ``link_restart`` closes the open frames and counts one error (``ev.ev_code_err``). It
  starts an episode, or repeats NACK if one is under way.
- A fall of ``link_up`` closes the open frames without an error.

The core reset ``rst_n`` puts every register into the same state as ``dll_reset``.

Latency
-------

These figures follow from the pipeline and were seen in a unit harness that is not yet a
committed test, for both builds.

.. list-table::
   :header-rows: 1

   * - From
     - Cycles
   * - END of a data frame on ``rx_words`` to its first word on ``rxd_valid``
     - 3
   * - END of a broadcast on ``rx_words`` to ``bc_rx.valid``
     - 3
   * - END of an FCT on ``rx_words`` to ``fct_rx.valid``
     - 2
   * - ACK, NACK or FULL word on ``rx_words`` to ``ack_rx``, ``nack_rx`` or ``full_rx``
     - 1
   * - error word or failing END on ``rx_words`` to ``ack_req.nack_pending``
     - 2

The drain adds a cycle of waiting per row still ahead of the frame, which happens only when
frames follow each other closely.

The NACK path is the one figure with a limit of its own. The specification allows at most
3 cycles from the error word (or the failing END) at the ``sdl_rrx`` input to the NACK word
on ``tx_words`` of the same end: the 2 cycles above to the verdict and 1 for ``sdl_rtx`` to
insert the word. The ``retry_timing`` case of ``make test-dll`` checks it in both builds.
The rest of the retry budget is given in :doc:`rtx`.

``sdl_rrx`` takes DP words in every cycle, and the drain reads one row per cycle, so the
holding buffer keeps up with back-to-back maximum frames. The ``line_rate`` case of
``make test-dll`` checks that delivery keeps pace with the frames sent in both builds.

Choices
-------

The specification leaves these points open, and the unit settles them as follows.

- The 16-word gap between NACK repeats is left to ``sdl_rtx``.
- A good broadcast of the new polarity ends an episode like any other frame.
- A data frame with no payload words is accepted, although ``sdl_rtx`` never sends one.
- ``link_restart`` is counted as a code error, because the event struct has no field of its
  own for it.
- ``dll_reset`` discards committed words that have not drained yet.

Events
------

All events are registered, two cycles after the word that causes them. ``ev_nack_tx`` and
``ev_full_rx`` are pulses. The other fields count the events of their kind in the beat, so
two frames accepted or two error words in one beat give 2, and a ``link_restart`` adds one
code error and can add one episode.

=================  ==============================================================
Field              Cause
=================  ==============================================================
``ev_crc_err``     CRC-16 error at an END, or ACK, NACK or FULL with a bad CRC-8
``ev_seq_err``     sequence error, including an idle frame that shows a lost frame
``ev_frame_err``   framing error
``ev_code_err``    error word, or ``link_restart``
``ev_nack_tx``     ``ack_sent.nack``
``ev_episode``     a retry episode starts
``ev_full_rx``     good FULL received
``ev_frame_ok``    data, FCT or broadcast frame accepted
=================  ==============================================================

Assertions
----------

Each module ends with concurrent assertions. They check that ``rx_valid`` is contiguous,
that a word gives at most one frame action, that the payload counts stay in range, that
every END closes a frame that was opened, that the commit pointer only moves forward and by
at most one maximum frame, that no write of either holding buffer lands on a row or entry
still waiting to drain, that no broadcast is committed ahead of its own payload in a beat,
that an episode starts only when none is under way and always flips the polarity and sets
``nack_pending``, that nothing is accepted during an episode, that a polarity turns stale
only when an episode ends, that an END with no frame open is dropped only after an episode
has ended, that ``ack_sent`` comes only for a pending ACK, and that
broadcast exits never pass accepted broadcasts.
