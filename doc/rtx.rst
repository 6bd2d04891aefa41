Data link layer, transmit side
==============================

``sdl_rtx`` turns the TX VC buffers, the FCT requests, the broadcast port and the receive
side's ACK and NACK requests into one word stream of DP words per cycle for ``sdl_mlane``.
It numbers and protects every frame, keeps the three retry buffers, releases them on
cumulative ACKs and resends on NACK. The stream runs without gaps between frames as long as
``tx_ready`` is high and something is ready.

The unit is built from seven modules:

- ``sdl_rtx`` wires the others together and watches which broadcast start words leave on
  ``tx_words``.
- ``sdl_rtx_frame`` is the frame scheduler. It chooses the next frame, builds start words,
  END words and CRCs, decides when FULL is due, and owns the polarity, the next D number
  and the allocation pointer of the data retry buffer.
- ``sdl_rtx_beat`` fills each beat with NACK, ACK, FULL, broadcast and main-stream words.
- ``sdl_rtx_out`` holds the two-beat output stage and counts the spacing of NACK, ACK and
  FULL words.
- ``sdl_rtx_retry`` holds the data retry buffer, the D frame descriptors (which also serve
  as the FCT retry buffer), the cumulative release of space D and the resend fetch.
- ``sdl_rtx_bcast`` holds the B window, the broadcast retry buffer and the broadcast frame
  builder.
- ``sdl_rtx_resent``, inside ``sdl_rtx_frame``, follows the D numbers of the END words in
  flight to the lanes and counts those that close a frame again (FRAMES_RESENT).

``sdl_rtx_pkg`` holds the types passed between them. The file list is ``rtl/rtx.f``.

Ports
-----

DP is ``CFG.dp_words`` (1 or 2). All ports are on ``clk``. "Same cycle" means the output
is combinational from the request shown in that cycle and the unit's registers.

======================  ======  ====================  ================================================
Port                    Dir     Type                  Meaning
======================  ======  ====================  ================================================
``tx_words``            out     DP x ``sdl_word_t``   beat to ``sdl_mlane``, registered
``tx_valid``            out     DP bits               words of the beat, contiguous from word 0
``tx_frame_end``        out     DP bits               the word is the END of a D or FCT frame
``tx_ready``            in      1 bit                 beat taken
``frame_end_sent``      in      3 bits                marked words placed on the lanes this cycle
``mask_change``         in      1 bit                 pulse, transmit mask changed (``tx_ready`` low)
``link_up``             in      1 bit                 link is up
``dll_reset_next``      in      1 bit                 D input of ``dll_reset`` in ``sdl_mlane``
``grant``               in      ``sdl_grant_t``       next data frame offered by ``sdl_mac``
``grant_take``          out     1 bit                 same cycle: SDF of ``grant`` loaded
``refund``              out     ``sdl_vc_words_t``    registered: words of a started frame not sent
``frame_done``          out     ``sdl_vc_words_t``    registered: END of a first transmission loaded
``retry_free_words``    out     12 bits               registered: free data retry space in words
``slot_cut``            in      1 bit                 pulse, a new slot has begun
``slot_mask``           in      8 bits                VCs allowed in the current slot
``txb_vc``              out     3 bits                registered: VC whose head words are shown
``txb_take``            out     2 bits                same cycle: words taken from the head, 0 to DP
``txb_words``           in      DP x ``sdl_word_t``   head words of ``txb_vc``
``txb_avail``           in      DP bits               head words present, contiguous from word 0
``txb_commit``          out     ``sdl_vc_words_t``    registered: free these words, first END loaded
``txb_rollback_valid``  out     1 bit                 registered: unsent words go back to the head
``txb_rollback_vc``     out     3 bits                VC of the rollback
``fct_req``             in      ``sdl_fct_t``         FCT to send
``fct_take``            out     1 bit                 same cycle: SFCT of ``fct_req`` loaded
``bc_req``              in      ``sdl_bc_req_t``      broadcast to send (``delayed`` ignored)
``bc_take``             out     1 bit                 same cycle: broadcast accepted
``bc_room``             out     1 bit                 same cycle: the B window has room next cycle
``bc_waiting``          in      1 bit                 a broadcast is refused at the port
``ack_rx``              in      ``sdl_ack_t``         good ACK received
``nack_rx``             in      ``sdl_nack_t``        good NACK received
``full_rx``             in      1 bit                 good FULL received, not used here
``ack_req``             in      ``sdl_ack_req_t``     ACK and NACK words wanted by ``sdl_rrx``
``ack_sent``            out     ``sdl_ack_sent_t``    same cycle: word built from ``ack_req`` loaded
``ev``                  out     ``sdl_rtx_ev_t``      registered event pulses
======================  ======  ====================  ================================================

``txb_words`` and ``txb_avail`` must follow ``txb_vc`` in the same cycle, and a take in
cycle t must show the next head words in cycle t + 1. The VC buffer may offer fewer words
than DP at any time, and the frame then waits. ``txb_vc`` shows the VC of the first
transmission that is taking words and otherwise ``grant.vc``, so a new frame can take its
first payload word in the beat of its SDF.

A beat is loaded into a two-beat output stage and every choice depends on registered state,
``ack_req``, ``grant``, ``fct_req``, ``bc_req`` and the head words, never on ``tx_ready``. A
beat on ``tx_words`` stays unchanged until it is taken, except that ``mask_change`` and
``dll_reset`` empty the output stage.

Word stream
-----------

Frames are as in the specification: data (SDF, 1 to 64 payload words, END), broadcast
(SBF, 2 payload words, END), FCT (SFCT, END) and idle (SIF, END). The broadcast's 8 bytes go
out in order, bytes 0 to 3 as the first payload word (``data[31:0]`` of ``bc_req``) and
bytes 4 to 7 as the second, all with K flags clear. Parameter fields are the package's
``sdl_*_param_t`` layouts. CRC-16 and CRC-8 are computed as each start word, END, ACK, NACK,
FULL or ALIGN is built, so a resend carries the current polarity and a new CRC.

Each beat is filled in this order, up to DP words:

1. a NACK word, when ``ack_req.nack_pending`` is set and at least 16 words of the stream
   have been loaded since the previous NACK word;
2. one ACK word, when ``ack_req.d_pending`` or ``ack_req.b_pending`` is set and at least 16
   words have been loaded since the previous ACK word. When both are pending the space not
   acknowledged last goes first;
3. a FULL word, when the FULL condition holds and at least 64 words have been loaded since
   the previous FULL word;
4. broadcast frame words;
5. words of the main stream, that is data, FCT and idle frames and the ALIGN word.

Nesting
~~~~~~~

We nest less than the specification allows. These are rules of the design, and the
assertions check the second one:

- NACK, ACK and FULL are never placed inside a broadcast frame. They wait for its END,
  which is at most three words away.
- A broadcast frame starts only between two main-stream frames or between two words of a
  data frame, never inside an FCT or idle frame. Inside an idle frame it is a framing
  error. An FCT frame is two words long, so a broadcast gains at most one word by
  nesting in it.
- After a NACK of the other polarity no broadcast frame starts, and no NACK, ACK or FULL
  word is loaded, until the ALIGN word has been loaded. This keeps the resend start short.

``ack_sent`` pulses in the cycle the ACK or NACK word is loaded, so the numbers sent are
those shown on ``ack_req`` in that cycle. The 16-word gap is counted over words loaded
into the output stage. The NACK, ACK and FULL gaps restart from zero at ``mask_change``
and while ``link_up`` is low, because the multi-lane layer drops words that were already
loaded.

Main stream
-----------

At most one start word is placed per beat. The next frame is chosen in this order:

1. the ALIGN word, after a NACK of the other polarity;
2. the next resent frame, while a resend is under way (the stream waits if its descriptor
   or words have not been fetched yet);
3. an FCT, when ``fct_req.valid`` is set and the D window has room;
4. a new data frame, when ``grant.valid`` is set with a nonzero length, the D window has
   room and the data retry buffer has at least ``ceil(grant.len / DP)`` free entries;
5. an idle frame, when nothing above is ready and the broadcast side has nothing taken
   in this cycle, queued or being fetched.

A frame that starts from ``grant``, ``fct_req`` or the resend queue is fixed at its start
word. The grant and the FCT request are sampled in that cycle, and ``grant_take`` or
``fct_take`` pulses with it. Payload words of a first transmission come from the VC buffer
head, those of a resend from the resend queue, and a frame waits while its source is empty.
No payload word is taken from the VC buffers in a cycle of ``txb_rollback_valid``, because
``sdl_vcb`` does not allow a take from the VC it rolls back. A frame whose SDF is loaded in
that cycle takes its first payload word in a later one.

The ALIGN word is ``cw_word_crc8`` of ALIGN with ``abort_frame`` set and a zero mask.
``sdl_mlane`` replaces it by an ALIGN column with the current mask.

An idle frame carries the current polarity, ``last_d`` equal to the next D number less one
and ``last_b`` equal to the next B number less one. Both are the highest numbers taken,
which the far end has accepted once every frame has gone out. An ACK can overtake a
resend, so the frames it covers are not sent again and the last start word sent can carry
a lower number. Because no idle frame starts while a resend or a broadcast is still under
way, every number up to these two has been sent in the current polarity or acknowledged
by then.

Sequence numbers and windows
----------------------------

Both spaces start at number 0 with polarity 0, and the acknowledged numbers start at 127.

- A new data frame or FCT takes the next D number when its start word is loaded.
- A broadcast takes the next B number when ``bc_take`` pulses, which needs ``bc_req.valid``,
  ``link_up`` and room in the B window, and no NACK, mask change or DLL reset in the cycle.
- The D window is full at ``CFG.d_window`` unacknowledged frames (63) and the B window at
  ``CFG.b_window`` (4). Numbers are ``CFG.seq_w`` bits wide (7). A D number counts
  as unacknowledged from its start word until an ACK or NACK covers it, and a B number
  from ``bc_take``.
- ``bc_room`` is set when the B window will have fewer than 4 unacknowledged broadcasts in
  the next cycle, counting a ``bc_take`` and a B ACK of this cycle, and always in a cycle
  of ``dll_reset``. ``sdl_vcb`` loads the ready register of its broadcast port from it, so
  in the codec ``bc_req`` is never offered with the window full. The unit still waits for
  room when it is, which the unit testbench uses.

Data retry buffer
-----------------

The buffer is one ``sdl_ram_1rw`` of ``CFG.retry_words / DP`` entries of DP words. A data
frame is given ``ceil(len / DP)`` entries from the allocation pointer when its SDF is
loaded, so every frame starts on an entry boundary. Its payload is gathered into entries
and written as each entry fills, the last, partly used entry when END is loaded. The
payload passes a register stage and the write itself is registered, so an entry reaches the
RAM two cycles after its last word was loaded. Writes take the port, and the resend fetch
reads only in cycles without a write.
A frame cut by a slot change keeps its whole allocation until it is acknowledged.

``retry_free_words`` is the number of free entries times DP. It is a register that
already counts the allocation made in its cycle, so a frame of that many words always
fits. A grant whose length does not fit waits, and FULL is sent while it waits.

Each D number has a descriptor (FCT or data, VC, multiplier, first entry) written when its
start word is loaded, a length written when the END of a data frame is loaded, and a second
copy of the first entry for the release path. The tables have ``CFG.desc_entries``
entries (64 in both builds) indexed by the low bits of the number. They are flip-flop arrays behind ``sdl_ram_1r1w``.

Release
-------

An ACK for space D whose number lies between the acknowledged number plus one and the next
D number less one acknowledges every D frame up to it. A NACK of the other polarity does the
same with its ``last_d``, and when both come in one cycle the later number wins. Any other
number is ignored. The acknowledged number moves at the end of that cycle. The buffer's
release point follows one cycle later, once the first entry of the oldest frame still held
has been read, and ``retry_free_words`` shows the release three cycles after the ACK
arrives. The free space used for the fit check of a grant is the same register, so a grant
may wait up to three cycles longer than the space itself.

An ACK for space B in the same range of the B window releases B frames the same way, at the
end of its cycle.

During a resend the released frames are not fetched again. The descriptor cursor and the
broadcast fetch pointer both move to the acknowledged number plus one when an ACK passes
them. Frames already fetched, and the resent frame in progress, still go out whole, and
the far end drops them as duplicates. The retry RAM is not written during a resend,
because new frames start only after the last resent frame, so the released entries still
hold their words.

FULL
----

The FULL condition holds in a cycle when any of these is true:

- ``grant.valid`` is set and the D window is full or the grant does not fit;
- ``fct_req.valid`` is set and the D window is full;
- the B window is full and ``bc_req.valid`` or ``bc_waiting`` is set;
- the main stream is between frames or in an idle frame with no ALIGN, resend, FCT or
  grant waiting, less than 64 words of the data retry buffer are free and at least one D
  frame is unacknowledged;
- the main stream is in the same state, no broadcast is waiting and at least one D or B
  frame is unacknowledged.

``sdl_mac`` shortens every grant to the free space and offers none when no space is free.
A frame that lacks space therefore shows up here as an idle main stream with little space
left, which is the fourth case. It also holds while only broadcasts are being sent,
because their ACKs release nothing in space D. Note that it can also hold when the VCs
simply have no data while most of the buffer is still unacknowledged, so FULL is then sent
somewhat more often than the rule needs.

The last case recovers a lost trailing ACK. Without it an idle link would hold those
frames until new traffic came, because an idle frame with the right numbers asks the far
end for nothing. The far end answers FULL with an ACK for each space. On a long cable we
send FULL every 64 words for about one round trip after each burst.

``full_rx`` needs no action here, because ``sdl_rrx`` answers it with ACKs.

Retry
-----

A NACK whose polarity equals ours is ignored, its number included. A NACK of the other
polarity in cycle n acts as follows.

- No beat is loaded in cycle n. At its end the polarity flips, D frames up to ``last_d``
  are released and the data frame in progress is dropped. An FCT or idle frame whose END
  is still to come keeps it and sends it first.
- A dropped first transmission is rolled back: ``txb_rollback_valid`` and a ``refund`` of
  its whole length pulse in cycle n + 1, and its D number and retry space are reclaimed.
- The output stage is not emptied. Beats already in it go out ahead of the ALIGN word,
  and the far end, which waits for the new polarity, drops them or closes the open frame
  at the ALIGN word.
- The ALIGN word is loaded in cycle n + 1 unless a kept END or the rest of a broadcast
  frame comes first. With ``tx_ready`` high it is on ``tx_words`` in cycle n + 2.
- The resend sends every D frame from the acknowledged number plus one up to the next D
  number less one, data and FCT frames merged in number order, with the new polarity. The
  broadcast side refetches every unacknowledged B frame. A broadcast frame already started
  is finished first, with the old polarity, and is sent again later.
- Every broadcast in the B window at the NACK, sent or not, carries the delayed flag from
  then on, and so does every broadcast accepted while the episode lasts. The episode lasts
  until the ALIGN word has been loaded and the last resent frame has started.
- A further NACK of the other polarity during the resend starts a new episode from its own
  acknowledgment point in the same way.

New data frames and FCTs start only after the last resent frame has started.

Mask change
-----------

``mask_change`` in cycle m empties the output stage and drops the frame in progress,
whatever its kind, rolling back a first transmission as above. Both spaces rewind to their
oldest unacknowledged frame without a change of polarity and without an ALIGN word of ours,
because ``sdl_mlane`` sends its own ALIGN column with ``abort_frame``. A broadcast frame in
progress is dropped and sent again. The far end drops the copies that it already has as
duplicates. A broadcast whose SBF has already been taken by ``sdl_mlane`` is marked
delayed, because the rewind sends it again. A broadcast not yet sent keeps its flag, which
is set only if it was accepted during a retry episode.
``sdl_mlane`` changes the mask, and pulses ``mask_change``, when the link goes down and
when it comes up again, so a frame cut short by an outage is always sent again whole.

Slot cut
--------

``slot_cut`` is held until it can act. It ends a first transmission in its payload whose
VC is not set in ``slot_mask`` once at least one payload word has been loaded, and END goes
out in the next main-stream slot. The frame's length becomes the words sent, which
``txb_commit`` and ``frame_done`` report, and ``refund`` returns the rest of the granted
length in the same cycle as them. The held cut is dropped after a beat in which no first
transmission was in its payload. Resends are never cut.

Link down and DLL reset
-----------------------

While ``link_up`` is low no beat is loaded and no broadcast is accepted. The stream, with
any frame in progress, continues where it stopped when the link comes back, and the far
end's NACK then starts an episode as usual.

The unit registers ``dll_reset_next`` into its own ``dll_reset``, on the same reset as the
register in ``sdl_mlane``, so the two pulse in the same cycle. The path from that pulse
through ``grant_take`` into ``sdl_mac`` then starts at a register of this unit.

``dll_reset`` empties the output stage and all three retry buffers and returns every
number, both windows and the polarity to their initial values. The data frame in progress
is dropped without a rollback or refund, because the VC buffers and the MAC reset their
own state on the same pulse. ``ev.lost_frames`` reports the unacknowledged D and B frames
that were flushed, with ``ev.ev_lost_valid``, in the next cycle.

Retry protocol decisions
------------------------

The retry protocol models leave some choices to the design (see :doc:`retry_model`). We
take them as follows.

- ACK and NACK numbers count from the oldest unacknowledged frame. A number that would
  release more frames than were sent, or none, is ignored.
- A NACK of our own polarity is ignored, its acknowledgment included.
- Every abort is followed by an abort marker, whether or not a frame was open. After a
  NACK it is our ALIGN word, after a mask change the ALIGN column of ``sdl_mlane``. This
  covers words of a complete frame that were still in the output stage or in
  ``sdl_mlane`` when the abort came.
- At a NACK the retry RAM read in flight and the resend queues are flushed. The output
  stage is kept, as described under Retry, and the model's flush of it is not needed
  because its beats are complete words that the far end drops.
- A resent frame is fixed at its start word. An ACK that releases it lets it finish.
- Space for the whole granted length is reserved at the SDF, and an abort gives all of it
  back. A frame cut by a slot change writes the words sent into its descriptor at END but
  keeps its whole reservation until it is acknowledged. This only delays the reuse of at
  most 63 words.
- A slot cut waits for the first payload word. After that it takes no further word, also
  while the output stage is full, and END follows when there is room.
- An aborted first transmission rolls the VC buffer head back to its first word
  (``txb_rollback_valid``).

``sdl_rtx`` relies on ``sdl_mac`` not to offer a grant in the cycle after ``grant_take``,
because a one-word frame can end and the next SDF can be loaded in that cycle.

Events
------

All events are registered, one cycle after their cause. ``ev_frame_resent`` is a count
and the others are pulses.

=====================  ==================================================================
Field                  Cause
=====================  ==================================================================
``ev_nack_rx``         any good NACK received
``ev_episode``         NACK of the other polarity, a retry episode starts
``ev_frame_resent``    ``frame_end_sent``, D and FCT ENDs placed on the lanes again
``ev_full_tx``         FULL word loaded
``ev_lost_valid``      ``dll_reset``, with ``lost_frames`` set to the frames flushed
=====================  ==================================================================

``ev_frame_resent`` follows the FRAMES_RESENT rule of :doc:`registers`. Every D and FCT END
is marked on ``tx_frame_end``, and ``sdl_rtx_resent`` keeps the D numbers of the marked ENDs
between the output stage and the lanes, in order, in a FIFO of 16 entries (8 in the small
build). The ENDs that ``frame_end_sent`` reports take their numbers from the head of the
FIFO. A number that follows the last first close is a new first close, and one within the 64
numbers up to it is counted. ``mask_change`` empties the FIFO, because every END still in it
is dropped with the output stage, the gearbox queue or the recalled column, and
``dll_reset`` also restarts the numbering.

Latency
-------

These figures follow from the pipeline. The ``retry_timing`` case of ``make test-dll``
checks the two NACK figures in both builds, and the others are not yet measured by a
committed test.

- Grant to SDF on ``tx_words``: one cycle when the main stream is between frames, since
  the SDF is loaded in the cycle the grant is seen. An idle frame in front adds up to two.
- ``bc_req`` to SBF on ``tx_words``: the broadcast is accepted in its first cycle, read from
  the buffer in the next and queued as a frame in the one after. It is loaded in the
  fourth cycle and is on ``tx_words`` in the fifth. No idle frame starts from the cycle of
  acceptance on, but an FCT or idle frame already open, or the ALIGN word after a NACK,
  comes first.
- NACK arrival to ALIGN on ``tx_words``: two cycles, more when a kept END or the rest of a
  broadcast frame stands in front.
- ``ack_req.nack_pending`` to NACK on ``tx_words``: one cycle, more while a broadcast frame
  is being sent, while the ALIGN word of our own resend is due, or within 16 words of the
  previous NACK or of a mask change without a DLL reset.

In the large build ``tx_ready`` is high in nearly every cycle, because four lanes take two
words a cycle, so the output stage holds one beat and a word in front costs half a cycle.

The small build has the same pipeline and the same cycle counts when nothing stands in
front. Its longer figures come from the single lane alone. The datapath is one word wide,
so every word in front takes a beat of its own, and ``sdl_mlane`` takes one word in two
cycles, so the output stage fills to two words and every word in front costs two cycles.
The worst case is the rest of a broadcast frame (three words) ahead of an SBF or ALIGN
word, with two words in the output stage, which adds up to about seven cycles to the
figures above. Shortening the pipeline would not remove any of it.

Retry budget
~~~~~~~~~~~~

The requirement is that a corrupted frame is fully delivered within the measured round
trip plus one maximum frame time (33 cycles in the large build) plus 64 cycles. The time
runs from the corrupted frame's END at the far ``sdl_rrx`` to the last beat of its resent
copy leaving the far VC port. The round trip is the sum of the two one-way times from an
``sdl_rtx`` output to the far ``sdl_rrx`` input. The specification allows the receiver at
most 3 cycles from the error word at the ``sdl_rrx`` input to the NACK word on
``tx_words`` of the same end, 2 to the verdict and 1 to insert it. We budget the rest of
the path as follows, for the large build.

=====================================================================  ======
Segment                                                                Cycles
=====================================================================  ======
error word at ``sdl_rrx`` to NACK on ``tx_words``                      3
NACK arrival at ``sdl_rtx`` to the resend on ``tx_words``              3
ALIGN column                                                           2
four B resends nested in the resent frame                              8
ACK words inside the resent frame                                      2
the resent maximum frame                                               33
``sdl_rrx`` and ``sdl_vcb`` of the far end                             7
drain of 32 beats at the far VC port                                   31
total beyond the round trip                                            89
=====================================================================  ======

That is the round trip + 33 + 56 against the required round trip + 33 + 64. No committed
test measures the whole sum yet.

Assertions
----------

Each module ends with concurrent assertions. They check that both windows are never
exceeded, that a retry buffer write lands only in allocated space, that the retry RAM is
never read and written in one cycle, that grants, FCTs and broadcasts are taken only while
offered and words only while available and never in a rollback cycle, that ``tx_valid`` is contiguous and an offered beat
stays unchanged until taken, that the frame, word and broadcast queues never overflow or
underflow, that frames are allocated in number order, that a descriptor is fetched only
for a frame still held, that no broadcast frame starts inside an FCT or idle frame, that
no idle frame starts while a broadcast is still to be sent, that no NACK, ACK or FULL
word goes ahead of the ALIGN word of a resend or into a broadcast frame, that a beat holds
at most one SBF and the main stream at most one END, that only END words and valid words
carry the resend mark, that a broadcast already sent is built again only with the delayed flag,
and that ``bc_room`` matches the B window of the next cycle.
