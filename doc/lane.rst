Lane
====

``sdl_lane`` is one serial lane. It encodes the words of the multi-lane layer into 8b/10b
symbols, two per core cycle, and on the receive side it finds symbol and word alignment on
the K28.7 comma, decodes with running disparity, and carries the words from the recovered
clock ``rx_clk`` into the core clock ``clk`` through an elastic buffer. Its initialization
state machine brings the lane up with the far end, and a leaky-bucket error counter takes
it down when the receive error rate is too high. There is one instance per lane.

The lane follows the simplified lane initialization state machine of the reference
slides "SpaceFibre: retry, lane initialization and QoS" (section "Lane initialization
state machine"), with the states, counts and timers given here.

.. code-block:: text

   clk domain                                    rx_clk domain
   tx_word -> word select -> 8b/10b encode -> phy_tx_data
                 ^
   ctrl -> initialization FSM <- elastic buffer <- decode <- align <- polarity <- phy_rx_data
                 |   bucket         read side      write side
                 +-> rx_word, rx_valid, rx_err, stat

Files are listed in ``rtl/lane.f``: ``sdl_lane_pkg`` (constants, code tables and local
types), ``sdl_enc8b10b``, ``sdl_dec8b10b``, ``sdl_lane_rx`` (receive front end),
``sdl_lane_eb`` (elastic buffer), ``sdl_lane_bucket``, ``sdl_lane_fsm``, ``sdl_lane_tx``
and the top ``sdl_lane``.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``CFG``
     - ``SDL_CFG_LARGE``
     - only checked: ``LANE_INDEX`` must be below ``CFG.num_lanes``
   * - ``LANE_INDEX``
     - 0
     - lane number sent in the INIT words (2 bits)

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Clock
     - Description
   * - ``clk``, ``rst_n``
     - in
     -
     - core clock and its reset, active low, asserted asynchronously
   * - ``rx_clk``, ``rx_rst_n``
     - in
     -
     - recovered receive clock and its reset (already synchronized to ``rx_clk``)
   * - ``phy_tx_data[19:0]``
     - out
     - ``clk``
     - two symbols per cycle, ``[9:0]`` first, bit 0 of a symbol first on the line
   * - ``phy_tx_en``
     - out
     - ``clk``
     - transmitter on; ``phy_tx_data`` is zero while it is low
   * - ``phy_rx_data[19:0]``
     - in
     - ``rx_clk``
     - received bits in the same order, at any bit offset
   * - ``phy_rx_en``
     - out
     - ``clk``
     - receiver on
   * - ``phy_rx_los``
     - in
     - async
     - loss of signal from the PHY, synchronized by two ``clk`` flip-flops (reset value 1)
   * - ``ctrl``
     - in
     - ``clk``
     - ``lane_start``, ``auto_start``, ``bucket_inc``, ``bucket_leak``, ``bucket_limit``,
       ``init_timeout``
   * - ``tx_strobe``
     - in
     - ``clk``
     - starts a word slot; must be high every second cycle, in phase on all lanes
   * - ``tx_word``
     - in
     - ``clk``
     - word sent in the slot while Active, sampled when ``tx_strobe`` is high
   * - ``dll_fresh``
     - in
     - ``clk``
     - flag sent in INIT3
   * - ``rx_word``, ``rx_valid``, ``rx_err``
     - out
     - ``clk``
     - received word, valid for one cycle, at most every second cycle, only while Active
   * - ``stat``
     - out
     - ``clk``
     - status and event pulses (see `Status`_)

Every output is driven by a flip-flop.

Constants
---------

The constants are localparams of ``sdl_lane_pkg``. ``EB_WORDS`` comes from ``sdl_pkg``.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``INIT_RUN``
     - 3
     - INIT words in a row that advance the state machine
   * - ``STOP_RUN``
     - 8
     - LOS or STANDBY words in a row that clear the line
   * - ``BURST_WORDS``
     - 32
     - LOS or STANDBY words sent when leaving Active
   * - ``CLEAR_LINE_CYCLES``
     - 1024
     - core cycles spent in ClearLine with the transmitter off
   * - ``NO_SIGNAL_CYCLES``
     - 64
     - core cycles without a word from the elastic buffer that count as no signal
   * - ``REALIGN_COMMAS``
     - 3
     - commas in a row at one new position that move the alignment
   * - ``ERROR_RUN_STEP``
     - 8
     - the bucket adds again on every eighth word of an unbroken run of error words
   * - ``EB_WORDS``
     - 8
     - elastic buffer entries
   * - ``EB_HIGH_MARK``
     - 2
     - the write side drops a CC word when its fill is above this
   * - ``EB_LOW_MARK``
     - 1
     - the read side reads when its fill is at least this

Transmitter
-----------

A word slot starts in every cycle in which ``tx_strobe`` is high. If a strobe is missing,
a slot also starts two cycles after the previous one, so the lane keeps sending without
the multi-lane layer. With a steady strobe the two rules give the same slots. Because the
strobe is common to all lanes, the lanes send the same slot in the same cycle.

The word of a slot is chosen from the state in the slot's cycle (the value of
``stat.state`` in that cycle).

.. list-table::
   :header-rows: 1

   * - State
     - Word sent
     - ``phy_tx_en``
   * - ColdReset, ClearLine, Disabled, Wait
     - none
     - 0
   * - Started, InvertRxPolarity
     - INIT1
     - 1
   * - Connecting
     - INIT2
     - 1
   * - Connected
     - INIT3
     - 1
   * - Active
     - ``tx_word``, or IDLE in a slot without ``tx_strobe``
     - 1
   * - PrepareStandby
     - STANDBY
     - 1
   * - LossOfSignal
     - LOS
     - 1

INIT words carry ``lane = LANE_INDEX`` and ``dll_fresh`` (the input, taken in the slot's
cycle) in INIT3 only. The other parameter bits are zero, and STANDBY, LOS and IDLE carry
zero.

Characters 0 and 1 of a slot's word are on ``phy_tx_data`` two cycles after the slot
starts (``[9:0]`` character 0, ``[19:10]`` character 1), and characters 2 and 3 one cycle
later. ``phy_tx_en`` follows the same timing, so it changes only between words. Running
disparity starts negative after reset and is held while the transmitter is off. The
encoder accepts D characters and the K characters K28.0 to K28.7, K23.7, K27.7, K29.7 and
K30.7. An assertion flags any other K character in a word that is sent.

Receive front end
-----------------

The front end runs on ``rx_clk``. The receiver enable and ``stat.rx_inverted`` reach it
through a two-flip-flop ``sdl_sync``, so they take effect two ``rx_clk`` edges after they
change.

Polarity
   While ``rx_inverted`` is set, every received bit is complemented as it is registered.

Comma search
   The aligner looks at the last two cycles of input, 40 bits in line order, and compares
   the 10 bits at each of the 20 offsets with K28.7 in both disparities (``0011111000`` and
   ``1100000111`` in line order). A control word always has K28.7 in character 0, so a
   comma fixes both the symbol boundary and which cycle of a word holds characters 0
   and 1. The position of a comma is its offset together with this word phase.

Alignment
   - While unlocked, the first comma found (lowest offset) is taken as character 0, and
     the aligner locks there.
   - While locked, a comma at the locked position confirms it. A comma anywhere else (a
     different offset, or the locked offset in the cycle of characters 2 and 3) is a
     candidate. The alignment moves to a candidate position when it has seen
     ``REALIGN_COMMAS`` (3) commas at that position with no confirming comma between
     them. A candidate at yet another position starts the count again at one.
   - The lock is released only while the receiver is disabled (``phy_rx_en`` low, as
     synchronized) or in receive reset. Errors never unlock it.

   A bit error can make false commas only in the two cycles in which it is in the
   window, and commas at one position are at least two cycles apart, so one error adds
   at most one to any count. One error, or a few scattered ones, never moves the
   alignment. After a lock or a move, the word that holds the comma is not passed on,
   because its characters 0 and 1 were taken at the old alignment. The next word is the
   first one written.

Decoding
   Both symbols of a cycle are decoded, the second at the running disparity left by the
   first. A symbol has a code error when it is not a code at either disparity, and a
   disparity error when it is a code only at the other disparity. After any symbol, even
   a bad one, running disparity is positive if the symbol has more ones than zeros,
   negative if fewer, and unchanged if balanced. After a lock or a move, decoding starts
   from the disparity after the comma word's type character: the K28.7 form gives the
   disparity before it, and the type character changes it if it is unbalanced.

Word flags
   Each word carries a code error flag and a disparity error flag, each the OR over its
   four characters. It is a CC word when it equals ``cw_word(CW_CC, 0)`` with neither
   flag set. It is marked as an inverted INIT word when character 0 decodes as K28.7
   without a code error and the second symbol, with every bit complemented, decodes
   without a code error as the INIT1 or INIT2 type character.

A word is written into the elastic buffer on the third ``rx_clk`` edge counted from the
edge that samples its last bit (input register, aligned pair register, buffer entry).
Words are written only while the receiver is enabled and locked.

Elastic buffer
--------------

The buffer holds ``EB_WORDS`` (8) entries of 40 bits (word, the two error flags, the
inverted INIT flag and the CC flag) in flip-flops. The write side is on ``rx_clk``, the
read side on ``clk``, and the 4-bit pointers cross in Gray code through ``sdl_sync``. Each
side computes its fill from its own pointer and the other side's synchronized pointer.
The write side sees a fill that is too high and the read side one that is too low, so
the buffer cannot overrun or underrun because of the crossing.

- Write side: a CC word is dropped when the write side fill is above ``EB_HIGH_MARK``
  (2). A word that finds the buffer full (fill 8) is dropped, and an assertion reports it.
  This cannot happen while the far end sends a CC column at least every 512 words and the
  clocks are within the specification's ±100 ppm.
- Read side: one entry is read when the read side fill is at least ``EB_LOW_MARK`` (1)
  and no entry was read in the previous cycle, so at most one word leaves every second
  cycle. A CC entry is consumed but not passed on. A cycle with nothing to read, or with
  a CC entry, delivers nothing, which is the CC insertion. CC words are never delivered.
- The read side is cleared at once by ``rst_n``. It sees ``rx_rst_n`` only through an
  ``sdl_sync`` on ``clk`` (``u_rx_rst_sync``) followed by an ``sdl_reset_sync``
  (``u_eb_reset_sync``), so a receive reset clears and releases it at ``clk`` edges (see
  `Resets`_).
- Nothing on ``clk`` waits for ``rx_clk``. If ``rx_clk`` stops, the read side simply finds
  the buffer empty.

The read side keeps reading in every state, so entries left over when the receiver is
disabled are drained before it is enabled again. Only the state machine sees words read
outside Active.

Delivery
--------

A word read from the buffer (not a CC entry) is shown in the next cycle. The state
machine sees it in that cycle, and it is delivered on ``rx_word`` with ``rx_valid`` high
for that cycle if the state (``stat.state``) is Active in it. ``rx_err`` is set when
either error flag is set, and the data of such a word is undefined. Every word but CC is
delivered as received, including INIT, IDLE, ALIGN and error words. The multi-lane layer
removes what it does not need.

Initialization state machine
----------------------------

The state machine runs on ``clk`` and has the eleven states of ``sdl_lane_state_e``.
After ``rst_n`` is released it is in ColdReset, which clears ``rx_inverted``.

.. list-table::
   :header-rows: 1

   * - State
     - Transmitter
     - Receiver (``phy_rx_en``)
     - Timer
   * - ColdReset
     - off
     - off
     -
   * - ClearLine
     - off
     - off
     - ``CLEAR_LINE_CYCLES``
   * - Disabled
     - off
     - off
     -
   * - Wait
     - off
     - on
     -
   * - Started
     - INIT1
     - on
     - initialization timer starts
   * - InvertRxPolarity
     - INIT1
     - on
     - initialization timer runs
   * - Connecting
     - INIT2
     - on
     - initialization timer runs
   * - Connected
     - INIT3
     - on
     - initialization timer runs
   * - Active
     - ``tx_word``
     - on
     -
   * - PrepareStandby
     - 32 STANDBY
     - on
     -
   * - LossOfSignal
     - 32 LOS
     - on
     -

``phy_rx_en`` is a flip-flop that follows the state, so it is high exactly in the cycles
in which the state is one with the receiver on.

Received word runs
   Every word seen while the receiver is on gets a class. A word without
   errors that is a control word INIT1, INIT2, INIT3, STANDBY or LOS has that class.
   Otherwise, a word marked as an inverted INIT word has the class "inverted", and any
   other word has the class "other". The state machine counts runs of words of one class
   in a row. A run counts only words seen in the current state, and every state
   change starts from an empty run, so a word seen in the cycle of a state change counts
   for neither state. "Three INIT1" below means a run of at least ``INIT_RUN`` INIT1
   words, and "eight LOS" a run of at least ``STOP_RUN`` LOS words. A condition holds from
   the cycle after the word that completes the run, and the state changes at the end of
   that cycle.

No signal
   There is no signal when the synchronized ``phy_rx_los`` is high, or when no entry (CC
   included) has been read from the buffer for ``NO_SIGNAL_CYCLES`` (64) cycles. The count
   is held at 64 while the receiver is off, so on entering Wait there is no signal until
   the first word arrives.

Initialization timer
   The timer is cleared in every state outside Started, InvertRxPolarity, Connecting and
   Connected, and counts cycles in those four states without restarting between them. It
   expires when it reaches ``ctrl.init_timeout``, so a lane that stays in these states
   leaves them ``init_timeout + 1`` cycles after entering Started. A PHY that delivers
   constant data with ``rx_clk`` running is ended only by this timer. Started does not
   act on no signal, and a lane that has locked turns constant data into error words,
   which keep the no-signal count from running out in the later states.

Transitions are checked in the order listed for each state, and the first that holds is
taken.

.. list-table::
   :header-rows: 1

   * - From
     - Condition
     - To
   * - ColdReset
     - always, after one cycle
     - ClearLine
   * - ClearLine
     - ``CLEAR_LINE_CYCLES`` (1024) cycles in ClearLine
     - Disabled
   * - Disabled
     - ``lane_start`` or ``auto_start``
     - Wait
   * - Wait
     - neither ``lane_start`` nor ``auto_start``
     - Disabled
   * - Wait
     - ``lane_start``, or a signal (no "no signal")
     - Started
   * - Started
     - timer expired, or eight LOS, or eight STANDBY
     - ClearLine
   * - Started
     - three INIT1, or three INIT2
     - Connecting
   * - Started
     - three inverted
     - InvertRxPolarity
   * - InvertRxPolarity
     - timer expired, no signal, eight LOS, or eight STANDBY
     - ClearLine
   * - InvertRxPolarity
     - three INIT1, or three INIT2
     - Connecting
   * - Connecting
     - timer expired, no signal, eight LOS, or eight STANDBY
     - ClearLine
   * - Connecting
     - three INIT2, or three INIT3
     - Connected
   * - Connected
     - timer expired, no signal, eight LOS, or eight STANDBY
     - ClearLine
   * - Connected
     - three INIT3
     - Active
   * - Active
     - no signal, or bucket overflow
     - LossOfSignal
   * - Active
     - eight LOS, eight STANDBY, three INIT1, or three INIT2 (the far end restarted)
     - ClearLine
   * - Active
     - neither ``lane_start`` nor ``auto_start``
     - PrepareStandby
   * - PrepareStandby
     - the 32nd STANDBY word has started
     - Disabled
   * - LossOfSignal
     - the 32nd LOS word has started
     - ClearLine

``rx_inverted`` toggles on every entry to InvertRxPolarity and is cleared only in
ColdReset, so it survives a ClearLine. Words decoded at the old polarity can still be in
the pipeline for about ten cycles after the toggle. They are inverted words, and
InvertRxPolarity ignores them.

In ClearLine the transmitter is off for 1024 cycles (3.3 µs). The far end sees this as
loss of signal through its PHY (``rx_los``), through its no-signal count if the PHY stops
``rx_clk``, or, if the PHY delivers a constant level with ``rx_clk`` running, through a
bucket overflow, which takes 56 error words (about 112 cycles) with the reset values of
the bucket registers.

Error bucket
------------

The bucket counts only while the state is Active and is cleared, with its counters, in
every other state. An error word is a word seen with a code or disparity error flag, and
any other word seen is a good word. While Active these are exactly the delivered words.

- An error word adds ``ctrl.bucket_inc`` when it follows a good word or is the first word
  in Active. An unbroken run of error words also adds ``bucket_inc`` on its 8th, 16th,
  24th and every further eighth word, so a receiver that decodes only errors (for
  example a PHY that delivers zeros) still overflows.
- The good words are counted, and the good word that brings the count to
  ``ctrl.bucket_leak`` subtracts one from the level (if it is not zero) and restarts the
  count. Error words do not restart it. A ``bucket_leak`` of 0 or 1 leaks on every good
  word.
- The level saturates at 255 and is shown in ``stat.bucket`` from the cycle after the
  word. The bucket overflows when the level is above ``ctrl.bucket_limit``. The overflow
  flag is registered, so the state machine leaves Active for LossOfSignal at the end of
  the cycle after the level first exceeds the limit.

The suggested reset values in the registers are ``bucket_inc`` 4, ``bucket_leak`` 1024,
``bucket_limit`` 31 and ``init_timeout`` 8192. With them, eight isolated errors within a
few thousand words overflow the bucket.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``state``
     - current state
   * - ``rx_inverted``
     - receive polarity is inverted
   * - ``far_active``
     - set in the cycle after a good word other than INIT1, INIT2 or INIT3 is delivered
       (if the state stays Active), cleared when the state leaves Active
   * - ``far_dll_fresh``
     - DLL-fresh flag of the last good INIT3 word seen while the receiver was on
   * - ``bucket``
     - bucket level
   * - ``ev_code_err``
     - pulse in the cycle after ``rx_valid`` for a delivered word with a code error
   * - ``ev_disp_err``
     - the same for a disparity error
   * - ``ev_bucket_overflow``
     - pulse when Active is left for LossOfSignal because of a bucket overflow
   * - ``ev_los``
     - pulse when a state is left because of no signal

Resets
------

- While ``rst_n`` is low, ``phy_tx_en``, ``phy_rx_en`` and ``rx_valid`` are low and the
  state is ColdReset. After release the lane spends one cycle in ColdReset and 1024 in
  ClearLine, then one in Disabled and one in Wait (with ``lane_start`` set) before it
  sends INIT1.
- ``rx_rst_n`` must be low whenever ``rst_n`` is, because the write side of the buffer is
  reset only by it. ``sdl_codec`` does this.
- ``rx_rst_n`` alone clears the front end and the write side of the buffer at once. The
  read side is cleared at the second ``clk`` edge after the fall, or the third when the
  first edge meets the fall in the synchronizer's metastability window. Until then it can
  still deliver words that are in the buffer. It is released at the fourth or fifth
  ``clk`` edge after ``rx_rst_n`` rises.
- ``rx_rst_n`` must be held low for at least three ``clk`` cycles, so that the read side
  is cleared before the write side restarts. The assertion ``a_rx_reset_reaches_read``
  checks this at every release.
- No words are read while the read side is in reset. After 64 cycles without a word the
  state machine sees no signal and leaves Active for LossOfSignal, or a handshake state
  for ClearLine, and after release the lane initializes again. A shorter reset can leave
  the state Active. The lane then delivers words again from the first word written after
  the front end has locked on a comma, and the words received in between are lost.

We clear the read side at ``clk`` edges because the ``clk`` registers that load from it
are reset by ``rst_n`` alone: the deskew FIFO of ``sdl_mlane``, the run, no-signal and
bucket counters and far flags of the state machine, and the overflow flag of the
multi-lane receiver. A clear that fell between edges could leave them with a mix of old
and new bits. Every other reset that crosses into another domain is safe for these
reasons:

- ``rst_n`` clears every ``clk`` register of the lane and, in ``sdl_codec``, the receive
  domain as well, so every register that could load a mixed value is cleared with it and
  held until the release at a clock edge. The same holds for the core reset of the codec,
  which clears all of ``sdl_mlane`` and the other units together. The port ready registers,
  released one edge ahead of the rest of the core, are cleared with it.
- ``rx_rst_n`` clears the whole receive domain. Its only loads on ``clk`` are the write
  pointer synchronizer and the buffer storage. The write pointer falls to zero, which is
  not a Gray step, so the read side can take a mixed pointer from its synchronizer. That
  value can be loaded into the read registers at the third ``clk`` edge after the fall at
  the earliest, one edge after the earliest clear, and the read side is cleared at that
  edge at the latest, before any register downstream samples it. The storage is not
  written while the write side is in reset.
- The clear of the read side is launched by a ``clk`` flip-flop in ``u_eb_reset_sync``
  just after an edge. Static timing checks its release at the read registers (recovery
  and removal, after placement) but does not time the clear arcs, so the cleared outputs
  are relied on to settle within that cycle.
- The read pointer falls to zero when the read side is cleared. Its synchronizer on
  ``rx_clk`` is then held in reset by ``rx_rst_n``, because the reset lasts at least three
  ``clk`` cycles. The receiver enable and polarity reach ``rx_clk`` through ``sdl_sync``,
  which takes any change.

The ``sdl_lane`` unit testbench (``make test-lane``) lets ``rx_rst_n`` fall between
``clk`` edges at six phases, for 4 to 200 cycles, and checks the clear and release edges
above on the reset input of the read side, that the lane comes back with the far end's
words in order, and after a short reset that the first word written is delivered within
the buffer latency below. A word cannot be delivered in the first cycle after the read
side leaves reset, because the buffer is empty then and the front end needs a comma to
lock.

Latency
-------

These are design values, by construction.

.. list-table::
   :header-rows: 1

   * - Segment
     - Cycles
     - Budget
   * - ``tx_strobe`` to characters 0 and 1 on ``phy_tx_data``
     - 2 ``clk``
     - 4 together with the multi-lane transmit side
   * - last bit on ``phy_rx_data`` to elastic buffer entry
     - 3 ``rx_clk``
     - 3
   * - elastic buffer entry to ``rx_valid``
     - 3 to 5 ``clk``
     - 6

The buffer segment is the Gray pointer register, two synchronizer flip-flops and the read
register, plus up to one cycle of clock phase and one cycle when the read side read in the
previous cycle. The write side drops CC words down to a fill of 2, so the buffer adds no
standing delay when the far clock is faster.

Assertions
----------

Each file ends with concurrent assertions (immediate ones in the two combinational codec
files). They check that the buffer never overflows and its fills stay in range, that at
most one word leaves the buffer every second cycle and no CC word is passed on, that
words are delivered only in Active, that a receive reset lasts until the read side of the
buffer is cleared, that the state is legal, Active is entered only from Connected after
three INIT3 words and ClearLine lasts its full count, that the bucket adds and leaks as
above, that the transmitter switches only between words and sends only
legal K characters, and that every encoded symbol keeps the running disparity.
