Multi-lane layer
================

``sdl_mlane`` sits between the data link layer and the lanes. On the transmit side it
stripes the word stream of ``sdl_rtx`` over the lanes of the transmit mask, one column (one
word per lane) every second cycle, and inserts CC and ALIGN columns. On the receive side it
deskews the lanes on ALIGN columns, destripes them in lane order and hands the words to
``sdl_rrx``. It also owns the transmit mask, the link state and the DLL-fresh rule that
decides between a data link reset and a link restart.

.. code-block:: text

   tx_words -> gearbox queue -> column select -> lane_tx_word[NL], tx_strobe
                                     ^
   lane_stat -> transmit mask, link state -> mask_change, link_up, dll_reset, link_restart
                     ^ far mask
   lane_rx_word[NL] -> classify -> deskew FIFO per lane -> column check -> output queue -> rx_words

The files are listed in ``rtl/mlane.f`` and need ``sdl_pkg`` and ``sdl_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sdl_mlane``
     - top, status struct, configuration check
   * - ``sdl_mlane_tx``
     - gearbox queue, column choice, CC and ALIGN insertion, ``tx_strobe``
   * - ``sdl_mlane_rx``
     - word classification, ALIGN column check, deskew control, destriping, output queue
   * - ``sdl_mlane_deskew``
     - one deskew FIFO, on ``sdl_ram_1r1w``
   * - ``sdl_mlane_link``
     - transmit mask, link state, DLL-fresh flag

Parameters and ports
--------------------

The only parameter is ``CFG``. NL is ``CFG.num_lanes`` (1 to 4) and DP is
``CFG.dp_words`` (1 or 2). NL must not exceed 2 x DP, because the receive side delivers at
most DP words a cycle and every lane brings one word every second cycle. Other values stop
elaboration. The layer uses the package constants ``CC_INTERVAL`` (500),
``ALIGN_INTERVAL`` (256) and ``DESKEW_WORDS`` (16).

Every port is on ``clk``. ``rst_n`` is the core reset, active low and asserted
asynchronously.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``tx_strobe``
     - out
     - high every second cycle, common to all lanes, first high in the second cycle after
       reset
   * - ``lane_tx_word[NL]``
     - out
     - column word per lane, valid in the cycles in which ``tx_strobe`` is high
   * - ``dll_fresh``
     - out
     - DLL-fresh flag, sent by the lanes in INIT3
   * - ``lane_rx_word[NL]``, ``lane_rx_valid[NL]``, ``lane_rx_err[NL]``
     - in
     - received words, at most one per lane and cycle, CC already removed
   * - ``lane_stat[NL]``
     - in
     - lane status, ``state``, ``far_active`` and ``far_dll_fresh`` are used
   * - ``tx_words[DP]``, ``tx_valid[DP]``
     - in
     - transmit beat, valid words contiguous from word 0
   * - ``tx_frame_end[DP]``
     - in
     - marks the END words of D and FCT frames, which are counted when placed on the lanes
   * - ``tx_ready``
     - out
     - the beat is taken in a cycle in which ``tx_ready`` and ``tx_valid[0]`` are high
   * - ``frame_end_sent``
     - out
     - marked words in the column the lanes take in this cycle, zero when it is recalled
   * - ``mask_change``
     - out
     - one-cycle pulse in the first cycle with a new transmit mask, ``tx_ready`` is low
   * - ``rx_words[DP]``, ``rx_valid[DP]``, ``rx_err[DP]``
     - out
     - received words in order, valid words contiguous from word 0, no backpressure
   * - ``frame_accepted``
     - in
     - pulse from ``sdl_rrx``, clears the DLL-fresh flag
   * - ``link_up``
     - out
     - at least one lane is in the transmit mask
   * - ``dll_reset``
     - out
     - pulse: reset the data link layer, in the first cycle of ``link_up``
   * - ``dll_reset_next``
     - out
     - combinational from ``lane_stat`` and the link registers: ``dll_reset`` of the next
       cycle, which ``sdl_rtx`` registers into its own copy
   * - ``link_restart``
     - out
     - pulse: the link came up again without a reset, in the first cycle of ``link_up``
   * - ``stat``
     - out
     - ``sdl_link_stat_t``, see Status

Transmit
--------

``tx_strobe`` toggles every cycle. A column is chosen in each cycle in which
``tx_strobe`` is low and is on ``lane_tx_word`` in the next cycle, in which ``tx_strobe``
is high and the lanes take it. It stays there for two cycles, unless it is recalled as
described under the mask change below.

Beats from ``sdl_rtx`` enter a gearbox queue of NL + 2 x DP words (8 in the large build, 3
in the small build). A data column takes its words from the front of the queue and, behind
them, from the beat taken in the same cycle, so a word can reach the lanes in the cycle
after it was taken. Words that are not used stay in the queue in order. ``tx_ready`` is a
register. It is high when the queue will have at least DP free words and the transmit mask
does not change at the end of the cycle. A full column leaves every second cycle, so the
layer takes NL words every two cycles: 2 words a cycle with four lanes, one word in two
with one lane.

Each word keeps its ``tx_frame_end`` mark in the queue and in the column. The marks of a
column are reported on ``frame_end_sent`` in the cycle in which the lanes take it, so END
words dropped with the queue or with a recalled column are never reported. No marked word
is reported after the cycle of ``mask_change``, because the column then on its way is the
abort ALIGN or has already been taken.

The column is chosen in this order:

#. an ALIGN column with ``abort_frame`` set and the new mask, when the transmit mask changes
   at the end of this cycle, or an IDLE column if the new mask is empty;
#. a CC column, when 499 columns have gone out since the last CC column;
#. an IDLE column, while the transmit mask is empty;
#. an ALIGN column with ``abort_frame`` set, when the mask changed in a cycle without a
   column choice and the column in flight was not recalled (see below);
#. an ALIGN column with ``abort_frame`` clear, when 255 columns have gone out since the
   last ALIGN column of any kind;
#. an ALIGN column with the ``abort_frame`` flag of the word, when the first word waiting
   is a CW_ALIGN word from ``sdl_rtx`` (the word is used up);
#. a data column.

So a CC column is the 500th column, one column later for each abort ALIGN of a mask change
that takes its place, within the 512 columns that the far elastic buffer needs. An ALIGN
column is the 256th column at the latest, the 257th when it meets a CC column.

A data column takes the waiting words in order up to the first CW_ALIGN word, at most one
for each lane of the transmit mask. The k-th word goes to the k-th lane of the mask in
ascending lane order. Mask lanes without a word, and all lanes outside the mask, carry
IDLE. A CW_ALIGN word from ``sdl_rtx`` therefore ends the column in progress (padded with
IDLE) and becomes the next ALIGN column, in stream order. Only its ``abort_frame`` field is
used.

CC and ALIGN columns carry the same word on every lane, also on lanes outside the mask,
because the far elastic buffer of every lane needs CC and the far receiver also looks for
ALIGN words on lanes that are about to join. A lane that is not Active sends its own words
and ignores ``lane_tx_word``.

.. list-table::
   :header-rows: 1

   * - Word
     - Value
   * - IDLE
     - ``cw_word(CW_IDLE, 0)``
   * - CC
     - ``cw_word(CW_CC, 0)``
   * - ALIGN
     - ``cw_word_crc8(CW_ALIGN, p[7:0])`` with ``p.mask`` = transmit mask (lanes NL and
       above zero), ``p.abort_frame`` as above, ``p.zero`` = 0, and CRC-8 in character 3

When the transmit mask changes, the words in the queue and the beat taken in that cycle
are dropped, the mask is switched, and the next column is the abort ALIGN with the new
mask. ``mask_change`` is high in the first cycle with the new mask, and ``tx_ready`` is
low in that cycle, so ``sdl_rtx`` can rewind before it offers the next beat. Words that
the lanes have taken are not recalled.

A lane that leaves Active sends its own words (LOS, STANDBY or nothing) from the next
``tx_strobe``. If it leaves in the cycle between a column choice and the strobe that hands
the column to the lanes, the other lanes would send their words of that column and the far
end would see a frame with a hole in it. In that cycle, a change of the mask that drops a
lane which has left Active therefore replaces the column on ``lane_tx_word`` by the abort
ALIGN of the new mask (IDLE if the new mask is empty). Its words are dropped with the
queue, and no abort ALIGN is left pending. A CC column in flight is kept, because it is no
part of the stripe, and the abort ALIGN follows in the next column. The path from
``lane_stat`` to ``lane_tx_word`` is therefore combinational in that cycle.

We keep this path combinational because the lane status shows a lane leaving Active only
in the cycle in which it has left, and that is the strobe cycle itself. A registered
recall would need to know one cycle earlier that the lane is about to leave, which the
lane state machine has (its next state) but ``sdl_lane_stat_t`` does not carry. The path
is the state compare, the mask update, a CRC-8 over the four mask bits (two levels of XOR,
because the CRC is linear in them) and a 2-to-1 multiplexer in front of the lane word
register. ``make synth`` reports it as a watched path (see the synthesis results in
:doc:`implementation`). Carrying the lane's
next state in ``sdl_lane_stat_t`` would let the column be chosen with the new mask in the
cycle before the strobe and remove the recall multiplexer. A lane that still sends the
column of the strobe at which it leaves Active would remove the recall altogether, at the
cost of one more word on that lane before its LOS or STANDBY words. Both change interfaces
outside this layer, so neither is done here.

A change to an empty mask (link down) sends no ALIGN, because the far end rejects an
ALIGN with an empty mask. Lanes that are still Active carry IDLE and CC columns until the
mask is not empty again, and the abort ALIGN of that change closes any frame that the
outage cut short.

Transmit mask and link state
----------------------------

A lane is Active when ``lane_stat.state`` is Active. The mask is a register and changes
one cycle after its cause.

- A lane enters the mask when it is Active, ``far_active`` is set, and it is not blocked.
- A lane leaves the mask in the cycle after it leaves Active.
- A lane leaves the mask when a good far ALIGN column (see Receive) no longer names it
  after an earlier good far ALIGN column named it while the lane was Active. The lane is
  then blocked until it leaves Active, so it returns only after it has initialized again.
  Lanes that the far end has not yet named are never dropped this way. This covers the
  start of the link, when no ALIGN has been received yet, and the time after a rejoin,
  when the far end may still send ALIGN columns with its old mask.

``link_up`` is high while the mask is not empty. In the cycle in which ``link_up`` rises:

- ``dll_reset`` pulses if our DLL-fresh flag is set, or if ``far_dll_fresh`` is set on any
  lane entering the mask in that change. Both ends apply the same rule, so both reset their
  data link layers and their sequence numbers stay equal. ``stat.ev_peer_reset`` pulses
  with it when the far flag was set.
- Otherwise ``link_restart`` pulses if the link has been up before since reset.
- At the first link-up after reset our flag is still set, so the first link-up always
  gives ``dll_reset``.

``dll_reset_next`` is the D input of the ``dll_reset`` register. ``sdl_rtx`` loads its own
copy of the register from it, and ``sdl_rrx``, ``sdl_mac`` and ``sdl_vcb`` take
``dll_reset`` itself.

The DLL-fresh flag is set by reset and cleared by ``frame_accepted``. Nothing else sets it
again, and ``dll_reset`` does not change it.

Receive
-------

Every word a lane delivers is classified on entry and written with its class into that
lane's deskew FIFO. The FIFO holds 16 words (``DESKEW_WORDS``) in an ``sdl_ram_1r1w`` of 41
bits, plus the head word in the RAM read register. A FIFO is emptied while its lane is not
Active. A word written in cycle t is at the head in cycle t + 2. A word that finds the FIFO
full is dropped, and if the lane is in the receive mask one error word is sent at the next
opportunity.

.. list-table::
   :header-rows: 1

   * - Class
     - Words
   * - good ALIGN
     - ALIGN control word without a code error, with a good CRC-8 and a mask that is not
       empty
   * - ALIGN
     - ALIGN control word, good or not
   * - hold
     - a word whose character 1 is the ALIGN type character (not K), or an error word,
       because either can be a damaged ALIGN
   * - error
     - a word with ``lane_rx_err``, or K28.7 in character 0 with a type character that is
       not in the table or with a K flag on characters 1 to 3
   * - fill
     - IDLE, CC, INIT1, INIT2, INIT3, STANDBY and LOS control words, removed

The receive mask (``stat.rx_mask``) is the far end's transmit mask, taken from good ALIGN
columns. The reading lanes are the lanes of the receive mask that are Active and not
stalled. They are read in lockstep, so their heads always belong to one column. A lane
outside the reading lanes drains its FIFO every cycle, but keeps a good ALIGN that names
that lane at its head for up to 20 cycles, because the word can belong to a column that
adds the lane.

Column check
~~~~~~~~~~~~

The reference ALIGN is the head of the lowest reading lane that holds a good ALIGN. If
there is none, it is the lowest other lane holding a good ALIGN that names it, and among
those a lane whose own column is already complete comes first. Its mask is the reference
mask.

A column is complete when the reference mask names only lanes below NL and every lane it
names is Active and holds a good ALIGN with the same mask and the same ``abort_frame``.
Alignment and the receive mask are taken only from a complete column. In every other case
the layer keeps the mask and alignment it has.

The preference for a complete column matters at link-up. Each lane that joins the far
transmit mask brings its own abort ALIGN, so the far end sends a few ALIGN columns with
growing masks, one or two columns apart (for example 8, then 9, then f). With skew, a late
lane can still hold the ALIGN of a smaller mask at its head while the early lanes already
hold the next column. That older column is complete on its own and is consumed first. The
newer column behind it then reaches the head of the late lane while the early lanes still
keep their copies, which they do for 20 cycles, enough for 8 words of skew. With the lowest
waiting lane as the reference instead, its column could not complete, every copy would
time out, and the link would carry no data until the first periodic ALIGN column.

An ALIGN word with an empty mask is invalid, because the transmitter never sends one. One
that passes its CRC-8 is a damaged word and is classed like an ALIGN with a bad CRC-8. It
is never adopted, and on a reading lane it leads to a bad column, a slip or a release, each
with a stripe error. One damaged ALIGN word therefore cannot clear the receive mask.

Each cycle takes exactly one of these actions, the first that applies:

.. list-table::
   :header-rows: 1

   * - Action
     - Condition
     - Effect
   * - consume
     - the column is complete
     - pops the named lanes and every reading lane with a hold word, and other lanes whose
       good ALIGN matches. The receive mask becomes the reference mask and stalled flags
       clear. If ``abort_frame`` is set, one CW_ALIGN word (the reference word) is sent.
   * - wait
     - every reading lane has a hold word, at least one is an ALIGN, the column is not
       complete only because named lanes outside the reading lanes have no matching ALIGN
       yet, and the wait has lasted less than 20 cycles
     - nothing is popped
   * - bad column
     - every reading lane has a hold word, at least one is an ALIGN, and neither of the
       above
     - pops all reading lanes together (alignment is kept) and sends one error word
   * - slip
     - some reading lanes hold a good ALIGN and the others do not hold, for less than 20
       cycles, every reading lane without a hold word has a head, and the release below
       does not apply at once
     - pops the reading lanes without a hold word and sends one error word. This moves the
       late lanes up to the early ones.
   * - release
     - as slip, but for 20 cycles, or at once when every reading lane without a hold word
       is early or every reading lane with a hold word is late
     - pops the reading lanes with a hold word and sends one error word
   * - data
     - none of the above and every reading lane has a head
     - pops all reading lanes and destripes the column

A new wait or slip starts its 20 cycles again.

A lane is early when the data column popped just before took a possible ALIGN from it (a
hold word whose character 1 is the ALIGN type character, or a K28.7 word with a code
error) while another reading lane held an ordinary word. Such a lane has run one word
ahead and its ALIGN was damaged. Slipping it would move it further ahead, so the release
pops the ALIGN words of the other lanes instead, which brings them level with it.

A lane is late when the bad column popped just before took an error word from it that
was not an ALIGN. Such a lane has run one word behind and its word ahead of the ALIGN was
damaged, so its ALIGN arrives alone after the bad column. Releasing that ALIGN brings the
lane level with the others, where a slip would move the others further ahead.

Both marks last until the next column action. The receive side testbench
(``dv/unit/lane/tb_sdl_mlane_rx.sv``) runs an early and a late lane, alone and with each
of these damaged words, and checks that every data column after the ALIGN column arrives
whole and in order. It also runs link-ups with three abort ALIGN columns of growing
masks and up to 8 words of skew, and checks that each mask is adopted in turn and every
data column after the full-mask ALIGN arrives whole.

In a data column the lanes of the receive mask are taken in ascending lane order. Fill
words are removed. An error word or an ALIGN word in a data column is sent as an error
word with the lane's word. Other words are sent unchanged. A data column in which a lane
of the receive mask is not Active or is stalled is replaced by one error word with zero
data, so the lanes that do deliver can work off their backlog at one column a cycle. A
column is popped only when the output queue has room for NL + 1 words.

A reading lane is stalled when it has no head word while another reading lane holds 14 or
more words, outside a wait, slip or release. It then gives error words until the next
complete column. This keeps a lane that has stopped delivering, but is still Active, from
blocking the other lanes and the ALIGN column that drops it.

The hold limit of 20 cycles covers a skew of 8 words between lanes (16 cycles) plus the
pipeline. More skew than this can make a column fail to complete, and the lanes are then
read at the alignment they had.

Output
~~~~~~

Words leave through an output queue of 2 x (NL + 1) words (10 in the large build, 4 in the
small one), DP words a cycle from the front, in order. An error word has ``rx_err`` set.
One error word for a FIFO overflow is placed after the words of the column of that cycle.
``sdl_rrx`` treats every error word like a code error. CW_ALIGN words are sent only for
complete columns with ``abort_frame`` set, and never with ``rx_err``.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``link_up``
     - same as the port
   * - ``dll_fresh``
     - DLL-fresh flag
   * - ``tx_mask``
     - transmit mask, lanes NL and above zero
   * - ``rx_mask``
     - receive mask from the last complete ALIGN column, lanes NL and above zero
   * - ``ev_peer_reset``
     - pulse with ``dll_reset`` when a lane entering the mask had ``far_dll_fresh`` set
   * - ``ev_stripe_err``
     - pulse in the cycle after the layer made an error word itself (bad column, slip,
       release, overflow, missing lane) or a lane became stalled. It is one bit, so
       several such errors in one cycle give one pulse, and two lanes stalling together
       are checked in the ``sdl_mlane`` receive unit testbench (``make test-lane``)
   * - ``ev_align_err``
     - pulse in the cycle after a bad column or a release

Resets
------

While ``rst_n`` is low, ``tx_ready``, ``rx_valid``, ``mask_change``, ``link_up``,
``dll_reset``, ``dll_reset_next`` and ``link_restart`` are low, ``lane_tx_word`` is IDLE on
every lane, both masks are empty and the DLL-fresh flag is set. After release the first column is chosen in
the first cycle. Reset of one lane's receive side is seen only through its ``lane_stat``.

Latency and throughput
----------------------

These are design values, by construction.

.. list-table::
   :header-rows: 1

   * - Segment
     - Cycles
     - Budget
   * - beat taken in cycle t to the cycle in which the lanes take the word (queue empty)
     - 1 or 2, by ``tx_strobe`` phase
     - 4 together with the lane's 2
   * - ``lane_rx_valid`` in cycle t to ``rx_valid`` (no skew, no hold)
     - 3
     - 3

A CC or ALIGN column in front adds two cycles on the transmit side. Skew adds its own
length on the receive side, because columns wait for the last lane. Throughput is one
column every two cycles, less one column in 256 for ALIGN and one in 500 for CC.

With four lanes in the mask the transmit side takes a full beat of 2 words in every
cycle. The gearbox queue then alternates between 0 and 2 words, and ``tx_ready`` drops
only for a CC or ALIGN column (two cycles each) and in the cycle after a mask change. A
CW_ALIGN word from ``sdl_rtx`` also ends the column before it, so up to three lanes of
that column carry IDLE. With three, two or one lanes the transmit side takes 3, 2 or 1
words every two cycles. The receive side pops a column as soon as every reading lane has
a head, and its output queue drains DP words a cycle, so the only gaps in ``rx_valid`` are
the removed fill, CC and ALIGN words.

Assertions
----------

Each file ends with concurrent assertions. They check that the gearbox queue and the output
queue never overflow and a column takes only words that are there, that ``tx_valid`` and
``rx_valid`` are contiguous, that ``tx_strobe`` alternates, that a due CC column is sent,
that ``tx_ready`` is low with ``mask_change``, that the transmit mask names only lanes that
were Active and no blocked lane, that ``link_up`` follows the mask, that ``dll_reset`` and
``link_restart`` come only at a link-up and never together, that at most one column action
happens per cycle, that only FIFOs with a head word are popped, and that FIFO pointers and
hold timers stay in range. They also check that every lane of the mask a data column was
built for is Active when the lanes take the column, that no ALIGN column carries an empty
mask, that marked words are counted only from a data column that was not recalled and at
most one in two words, that an empty receive mask is never adopted, and that the DLL-fresh flag clears only
with ``frame_accepted``.

Limits
------

- Two faults close together can still cost an ALIGN column. A late lane whose word two
  ahead of its ALIGN is a damaged control word looks like an early lane with a damaged
  ALIGN, so the column is released and the lane falls one more word behind. A slip of
  more than one word combined with a damaged ALIGN is not resolved either. The lanes are
  then read misaligned until the next complete column, which comes within 256 columns or
  with the resend that the errors cause. The testbench checks the first case against the
  ALIGN column after the next.
- A column is never complete while the reference mask names a lane that is not Active
  here. The far end then learns of the loss from our own ALIGN columns and drops the lane.
- A data word whose character 1 happens to equal the ALIGN type character is a hold word.
  That only matters in a column that also holds a good ALIGN, which is a misaligned column
  anyway.
