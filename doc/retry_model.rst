Retry protocol models
=====================

We check the retry protocol with two Murphi models, run by the rumur model checker. The
message model covers the protocol between two ends over a lossy, corrupting channel. The
pipeline model covers the ``sdl_rtx`` retry buffer and the ``sdl_rrx`` holding buffer
cycle by cycle. Both run at the smallest sizes at which requests collide, and both leave
idle fields undefined, so their state counts stay small. They are run by ``make model``,
outside CI, with these commands for each model (``model/sdl_retry_msg.m`` and
``model/sdl_retry_pipe.m``):

.. code-block:: sh

   rumur model/sdl_retry_msg.m -o build/model/sdl_retry_msg.c
   cc -O2 -mcx16 build/model/sdl_retry_msg.c -o build/model/sdl_retry_msg -lpthread
   build/model/sdl_retry_msg

A run passes when the checker prints ``No error found``. Any other ending (an error trace,
a failed compile, a run killed by a time limit) is a failure. The checker uses as many
threads as the machine has, so its run time depends on the load.

Message model
-------------

End A sends data frames to end B, and B returns ACK and NACK. A data frame is its start
word and its END word. The END word carries the frame's identity, which stands for the
CRC-16, so a start word paired with the END of another frame fails the check.

.. list-table::
   :header-rows: 1

   * - Item
     - Design
     - Model
   * - Sequence numbers
     - 7 bits
     - modulo 8
   * - D window
     - 63 frames
     - 3 frames
   * - Duplicate range
     - 64 numbers
     - 4 numbers
   * - Frames offered
     - unbounded
     - 10, so the numbers wrap once
   * - Words in flight
     - cable and pipeline
     - 3 from A to B, 2 back
   * - Faults per run
     - unbounded
     - 3

The transmitter at A keeps the polarity, the oldest unacknowledged frame, the next new
frame and a resend cursor. It sends new frames within the window, resends from the cursor,
and, when idle, sends SIF with its last sent number. ACK releases frames cumulatively. A
NACK of the other polarity releases frames up to its number, flips the polarity, aborts
the frame in progress with an abort marker and resends from the oldest unacknowledged
frame. An aborted first transmission is rolled back and keeps its number.

The receiver at B keeps the expected polarity, the waiting flag of a retry episode, the
frames delivered and the open frame. It accepts, drops duplicates and flags sequence
errors as the specification says, checks SIF against its last accepted number, answers
FULL with ACK, and repeats NACK on old-polarity frames while waiting.

The faults are a lost word, a corrupted word (seen by B as an error word), a lost ACK or
NACK, a change of A's transmit mask (abort marker and rewind, polarity kept) and a link
outage without peer reset (everything in flight lost, A rewinds, B counts one error and
sends NACK). After the last fault, or when the checker chooses, the channel stops failing.
From then on a waiting ACK or NACK is sent and taken ahead of other steps, as the
hardware does within a few cycles.

Properties:

- A frame is accepted only if it is the next one in the source order (no loss,
  duplicate or reorder), and a frame dropped as a duplicate was delivered before.
- The window is never exceeded, no frame is released before it is delivered, and every
  start word in flight lies within the duplicate range of the receiver.
- An ACK or NACK never names a frame that was not sent (a message that no state expects).
- A retry episode starts only if a fault has happened since the previous episode
  started, which is the rule that one error causes one retry episode.
- Bounded progress: once the channel stops failing, a frame is delivered or released
  within 40 steps until every frame is delivered and released. The channel can stop
  failing in every state, so this also shows that from every state all frames can still
  be delivered and released. We use this bounded check instead of rumur liveness
  properties, because those more than double the run time.

Left out: the reverse data direction (ACK and NACK travel alone, and a corrupted one is
lost), the B space and broadcasts, FCT frames and credit, peer reset and the DLL-fresh
flag, ACK, NACK and FULL spacing, payload words, and corruption that the receiver does
not see.

Pipeline model
--------------

One synchronous rule is one core cycle. Its inputs are the lane taking a word, the credit
the MAC sees, a slot cut and the faults (a corrupted word on the line, a lost ACK or NACK,
a transmit mask change).

.. list-table::
   :header-rows: 1

   * - Item
     - Design (small build)
     - Model
   * - Payload words per frame
     - 1 to 64
     - 1 to 2
   * - Data retry buffer
     - 256 words
     - 4 words
   * - Descriptors, D window
     - 63 frames
     - 4 entries, 3 frames
   * - Holding buffer
     - one maximum frame plus slack
     - 4 words
   * - Holding buffer END to first read
     - 3 cycles
     - 3 cycles
   * - ACK and NACK return path
     - cable and pipeline
     - 2 stages
   * - Payload words offered
     - unbounded
     - 6, one VC
   * - Faults per run
     - unbounded
     - 3

The model contains:

- the MAC grant, registered from the retry buffer free space and the words ready that
  ``sdl_rtx`` registered a cycle earlier, not offered again in the cycle after it is
  taken;
- the retry RAM with an ownership flag per word, written only by first transmissions and
  read by resends with one cycle of read latency;
- the descriptor table with release, write and resend pointers, and the frame fields
  latched at the start word;
- the two-word output register of ``sdl_rtx`` with the lane's ready;
- abort on a NACK of the other polarity and on a mask change, with rollback of a first
  transmission and an abort marker;
- the slot cut of a first transmission;
- the holding buffer with write, commit and read pointers, rolled back on a bad END, an
  abort marker or a framing error, and read one word per cycle;
- the sequence checks and the ACK and NACK generation of ``sdl_rrx``.

Properties: no first transmission writes a retry buffer word that is not released, every
resend reads the data that was written, the grant never exceeds the free retry buffer
space or the words in the TX buffer, the holding buffer never overruns, words leave it in
source order with none lost or repeated, and a retry episode starts only after a new
fault. Progress is the same bounded check as above (a word delivered or a frame released
within 40 cycles once faults stop, until all are delivered and released). Any cycle can
end the faults.

Left out: two words per cycle, more than one VC, the broadcast and FCT retry buffers and
their merge into the resend, ACK and NACK insertion into the transmit stream, broadcast
nesting, credit (a free input), and the multi-lane layer (one register and a ready input).

Results
-------

Both models pass. The figures are from the last run by ``make model``, with 8 threads.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
   * - ``sdl_retry_msg``
     - 13,840,498
     - 34,203,553
     - 56 s
   * - ``sdl_retry_pipe``
     - 727,760
     - 8,072,288
     - 29 s

We also applied faults to copies of the models to show that the properties can fail.
Each of these breaks a property: an episode that flips again while waiting, a window of 5
against a duplicate range of 4, no NACK repeat, no rewind on a mask change, no SIF check,
no abort marker, an abort marker sent only while a frame is open, FULL only when the
window is full, an END that does not identify its
frame, a resend cursor that does not follow a release, retry buffer space counted per
word written instead of reserved at the start, a TX buffer head that is not rolled back
on abort, a cut frame that keeps its granted length in its descriptor, a holding buffer
of one maximum frame, words ready that include the frame in progress, and a progress
bound of 10 cycles.

Decisions
---------

The specification leaves these open. The models take the choice given here, and the
specification chapters of ``sdl_rtx`` and ``sdl_rrx`` must agree with it.

- A retry episode ends at the first good frame (data, FCT or idle) of the new polarity,
  whatever its number. That frame is then judged as usual, so a wrong number starts a new
  episode, which is the second error during a resend.
- While waiting, NACK is repeated after each complete old-polarity frame (good END) and
  each old-polarity idle frame, because start word parameters count only after the END
  check. Error words while waiting do not trigger a repeat.
- A start word while a frame is open is a framing error for the open frame, and the new
  start word opens a new frame. We expect that dropping it would cost a second episode
  when an END is lost during an episode, but the models do not check that choice.
- Outside an episode, a good frame of the other polarity is a sequence error.
- ACK and NACK numbers release ``(n + 1 - oldest) mod 128`` frames. A larger count than
  the frames sent never occurs.
- A NACK of the current polarity is ignored, its acknowledgment included.
- An ACK that releases the frame being resent lets it finish, and the far end drops it
  as a duplicate. An ACK that releases frames ahead of the resend cursor moves the cursor
  with the release pointer.
- A link-up NACK while an episode is under way does not flip the polarity again and only
  repeats NACK.
- FULL sets the ACK due flag even when nothing new was accepted, also during an episode.
- The transmitter also sends FULL every 64 words while it has unacknowledged frames and
  nothing else to send (case RM-1).
- Retry buffer space is reserved for the whole granted length when a frame starts. A cut
  gives back the unused part and writes the sent length into the descriptor, and an
  abort gives back all of it.
- A slot cut before the first payload word waits for that word, because a frame carries 1
  to 64 payload words. A cut after it ends the frame at once, also while the output is
  stalled.
- An abort flushes the ``sdl_rtx`` output register and any retry RAM read in flight, then
  sends the abort marker, also when no frame is open, because words of a complete frame
  can still be dropped on a mask change.
- The words ready that the MAC uses exclude the words that the first transmission in
  progress has still to take (case RM-2).

Counterexamples
---------------

Each case is a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Id
     - Case found
     - Test
   * - RM-1
     - The source stops with one frame unacknowledged, and the last ACK is lost. The
       transmitter sends only idle frames, whose last sent number matches the receiver,
       and no window is full, so no FULL is sent and the frame is never released. Fixed by
       sending FULL while frames wait for acknowledgment.
     - Idle link after traffic, the CRC-8 of the last ACK corrupted. FULL appears on the
       wire and the retry buffer empties.
   * - RM-2
     - A VC has 6 words and a 2-word frame takes words 4 and 5. After word 4 the MAC sees
       one word ready and grants a 1-word frame, which starts with no word in the TX
       buffer. Fixed by excluding the words the frame in progress still has to take.
     - One VC, packets that are not a multiple of 64 words, source stopped after the
       last one. Every frame has its granted length or is cut, and no frame stalls.
   * - RM-3
     - Two maximum frames back to back. The first word of the first frame leaves the
       holding buffer 3 cycles after its END, and the second frame's first word arrives
       2 cycles after it, so a buffer of one maximum frame overruns. One extra word per
       cycle of read latency beyond 2, per datapath word, removes it.
     - Back-to-back maximum frames at full rate, with and without a short frame between
       them, checked by the holding buffer assertions.
   * - RM-4
     - A mask change aborts a first transmission whose start word has arrived, and the
       abort marker and the resent start word are lost. Without the start word in the
       CRC, the receiver pairs the aborted start word with the next END and accepts the
       wrong frame.
     - Mask change in the middle of a first transmission with the ALIGN column
       corrupted. One retry episode, and no frame is delivered twice or spliced.
