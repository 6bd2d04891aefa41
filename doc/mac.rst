Medium access controller
========================

``sdl_mac`` decides which VC starts the next data frame and how many payload words that
frame carries. It keeps the far end's credit for each VC, a bandwidth credit counter for
each VC and the 64-slot schedule, and it offers one registered grant to ``sdl_rtx``. The
grant for the next frame is worked out while the current frame is on the wire, so a new
frame can follow the END of the previous one without a gap.

A VC is eligible when it has words in its TX buffer, the far end has room for them and the
current slot allows it. Among the eligible VCs the highest priority level wins, then the
larger bandwidth credit, then the lower VC number. Broadcasts and FCTs do not pass through
the MAC and are not subject to slots.

The unit is built from three modules: ``sdl_mac`` (credit, arbitration and grant),
``sdl_mac_bw`` (bandwidth credit counters) and ``sdl_mac_slot`` (slot table and timer).

Ports
-----

NV is the number of VCs in the build. All ports are on ``clk``.

====================  ======  ==================  =============================================
Port                  Dir     Type                Meaning
====================  ======  ==================  =============================================
``fct_rx``            in      ``sdl_fct_t``       good FCT received: VC and multiplier
``txb_words_ready``   in      NV x 12 bits        words in each TX buffer not yet taken
``txb_take``          in      2 bits              words taken from the TX buffer of ``txb_vc``
``txb_vc``            in      ``VC_W`` bits       VC whose TX buffer ``txb_take`` takes from
``retry_free_words``  in      12 bits             free space in the data retry buffer, words
``grant``             out     ``sdl_grant_t``     registered grant: valid, VC, length 1 to 64
``grant_take``        in      1 bit               ``sdl_rtx`` starts a frame with ``grant``
``refund``            in      ``sdl_vc_words_t``  words of a started frame that were not sent
``frame_done``        in      ``sdl_vc_words_t``  END of a first transmission, payload words
``dll_reset``         in      1 bit               pulse, data link layer reset
``link_up``           in      1 bit               link is up
``slot_tick``         in      1 bit               external slot clock, sampled on ``clk``
``slot_cut``          out     1 bit               pulse in the first cycle of a new slot
``slot_mask``         out     8 bits              VCs allowed in the current slot
``ctrl``              in      ``sdl_mac_ctrl_t``  QoS and slot settings from ``sdl_mgmt``
``slot_wr``           in      ``sdl_slot_wr_t``   slot table write from ``sdl_mgmt``
``slot_read``         in      1 bit               slot table read from ``sdl_mgmt``
``slot_read_index``   in      6 bits              entry to read
``slot_read_mask``    out     8 bits              entry read in the cycle before, else zero
``credit``            out     NV x 12 bits        far-end credit per VC, for status
``stat``              out     ``sdl_mac_stat_t``  current slot, over-use and under-use pulses
====================  ======  ==================  =============================================

Far-end credit
--------------

Credit is counted in words per VC. It starts at zero and changes as follows.

- An FCT adds its multiplier times 16 words. The credit output shows it in the cycle after
  ``fct_rx``.
- A take subtracts ``grant.len`` from the granted VC, shown in the cycle after the take.
- A refund adds its words back, shown two cycles after the ``refund`` pulse. A refund is
  limited to the sum of the untaken and taken counts of its VC (see below) in the cycle
  after the pulse, so it never adds more than was granted and not yet reported.
- ``dll_reset`` sets every VC's credit and both word counts to zero. An FCT, take or
  refund in the same cycle, and a refund in the cycle before, are dropped. The word counts
  also drop the ``txb_take`` words and the ``frame_done`` and ``refund`` pulses of the same
  cycle and the cycle before.
- An FCT for a VC that the build lacks changes no credit. A large far end announces all
  eight VCs to a small build.

Credit saturates at 4095 words, which a far end with at most 4095 words of receive buffer
per VC never reaches. A grant never exceeds its VC's credit, and credit never goes below
zero, so no VC is ever sent beyond the far end's room.

Held words
----------

``txb_words_ready`` falls only as ``sdl_rtx`` takes the words of a frame, over the length
of the frame. The words that a taken frame has not yet taken are held against its VC, so
they are not granted a second time, and a word that has been taken is counted only by
``txb_words_ready``. For this the MAC keeps two counts per VC, both zero after reset:

- the untaken count, which gains ``grant.len`` in the cycle after a take of the VC;
- the taken count, which gains the ``txb_take`` words of the VC two cycles after they are
  taken, while the untaken count loses them in the same cycle.

A report in cycle f is the ``frame_done`` words plus the ``refund`` words of that cycle for
one VC, R words in all, and T is the VC's taken count in cycle f + 1. In cycle f + 2 the
taken count loses the smaller of R and T, and the untaken count loses the rest of R
(R - T when R is larger, else nothing). A frame that ran to its END has taken all its
words, so its report only empties the taken count. The refund of a slot cut covers words
that were never taken, and the refund of a rolled-back frame covers words that the TX
buffer shows again, so both leave the untaken count. Neither count goes below zero.

The held words of a VC in cycle c are its untaken count less the ``txb_take`` words of the
VC in cycle c - 1, or zero when those are more. They are the words granted to the VC's
open frames and not taken by cycle c - 1, the same point that ``txb_words_ready`` of cycle
c shows. The words ready for the next grant are ``txb_words_ready`` less the held words,
or zero when the held words are more.

For example, a 64-word frame of VC1 is taken in cycle t together with its first word, and
one word is taken in each cycle from t + 1 to t + 63. In cycle t + 10 the untaken count is
55, the taken count 9 and the held words 54, while ``txb_words_ready`` has lost the 10
words taken by cycle t + 9. Its ``frame_done`` of 64 words comes in a cycle f after
t + 63 and empties the taken count in cycle f + 2.

Grant
-----

For each VC the MAC computes a length, the smallest of:

- 64 words;
- the words ready less the held words;
- the VC's credit;
- the retry room, which is ``retry_free_words`` less the length of a take made in the
  same cycle or in one of the two cycles before.

A VC is eligible when its bit in the current slot mask is set and its length is at least 1.
The winner is the eligible VC with the highest ``ctrl.priority_level``, then the largest
bandwidth credit counter (signed), then the lowest number. ``grant.len`` is the winner's
length.

The grant is a pipeline of two registers. The grant in cycle t is computed from the state of
cycle t - 2: credit, held words, ``txb_words_ready``, slot mask, priority levels and
bandwidth counters, and the retry room from ``retry_free_words`` of cycle t - 3.

``grant.valid`` is low in cycles t + 1 and t + 2 after any of these events in cycle t:

- a take (``grant_take`` with ``grant.valid``);
- a change of the slot mask, at a slot boundary or by a write to the current slot's entry;
- ``dll_reset``;
- ``link_up`` low.

After a take in cycle t, the next grant is offered in cycle t + 3 at the earliest and is
computed from counts that include the take, so the same credit or words are never granted
twice. In every other cycle the grant follows the state two cycles earlier and may change
from cycle to cycle. ``sdl_rtx`` uses ``grant.vc`` and ``grant.len`` of the cycle in which it
asserts ``grant_take``.

Decision time
~~~~~~~~~~~~~

Seen at ``phy_tx_data``, the decision for a new data frame is placed as follows. The SDF is
loaded by ``sdl_rtx`` in some cycle x with the grant of that cycle, so the frame is
decided by the state of cycle x - 2. The SDF is on ``tx_words`` in x + 1, its column is
chosen in x + 1 at the earliest, and the first half of a column chosen in cycle c is on
``phy_tx_data`` in c + 3. At most NL + 4 x DP words of ``sdl_rtx`` (12 in the large build,
5 in the small build) fit between the load and the column choice, in the two-beat output
stage and the gearbox queue. The word of ``sdl_rtx`` that went out that many words ahead
of the SDF was therefore in a column chosen by cycle x. Words are counted in stream order
over all lanes. IDLE, CC, ALIGN and lane words are not counted, and neither is the ALIGN
word of a resend.

For an SDF whose first half is on ``phy_tx_data`` in cycle p, with that earlier word's
first half on ``phy_tx_data`` in cycle q, the deciding state is that of a cycle from
q - 5 to p - 6. With every lane carrying data words, q is p - 6 in the large build and
p - 10 in the small build.

Bandwidth credit
----------------

Each VC has a signed 16-bit counter. For a ``frame_done`` of W words on VC u, every VC v
gains ``reservation[v]`` times W, and VC u also loses 256 times W. Refunded and resent
words do not count. The sum is clamped: at or above ``bw_max`` the counter takes
``bw_max``, at or below ``bw_min`` it takes ``bw_min``. The update is two pipeline stages
deep, so a ``frame_done`` in cycle f is seen in the counters from cycle f + 2. Counters
reset to zero with ``rst_n`` and keep their value across ``dll_reset``.

- Over-use: ``stat.ev_overuse[v]`` pulses in cycle f + 2 when that update brings the
  counter from above ``bw_min`` to ``bw_min``.
- Under-use: when ``under_time[v]`` is not zero, ``stat.ev_underuse[v]`` pulses once in
  cycle m + ``under_time`` + 1 if the counter is at or above ``bw_max`` in every cycle from
  m to m + ``under_time``. It pulses again only after the counter has been below the
  maximum.

With every VC at one priority and saturated, the counters of the VCs sum to a constant
while none of them is clamped, so each VC's lag behind its reservation stays within the
counter range. The reservations must then add up to 256.

Slots
-----

The slot table has 64 entries, each a mask of the VCs that may start data frames in that
slot. ``slot_wr`` writes one entry at the end of its cycle. After reset every entry allows
every VC, which also makes VC0 allowed in every slot.

- Internal timer (``ctrl.slot_external`` = 0): the slot advances every ``slot_period``
  cycles. Counting the first cycle after reset as cycle 0, ``slot_cut`` pulses in cycles
  P + 1, 2P + 1, 3P + 1 and so on for a period P. A period of zero stops the timer. A new
  period takes effect at once, and a timer that is already past it expires in the next
  cycle.
- External (``ctrl.slot_external`` = 1): ``slot_tick`` is registered twice, and a rising
  edge (high in cycle c, low in cycle c - 1) gives ``slot_cut`` in cycle c + 3. The timer
  is held at zero.

The slot number wraps from 63 to 0. ``slot_cut``, ``stat.slot`` and ``slot_mask`` change
in the same cycle. ``slot_mask`` is the mask of the current slot. It also follows a write to
the current slot's entry two cycles after ``slot_wr``, without a ``slot_cut``.

Register reads of the table use a read port of its own. In the cycle after ``slot_read``,
``slot_read_mask`` holds entry ``slot_read_index`` as it stands after that cycle, so a
``slot_wr`` to the same entry in the cycle of the read is included. After a cycle without
``slot_read`` it is zero. The port is registered and sits beside the path from the table to
``slot_mask``, which it does not lengthen.

On ``slot_cut``, ``sdl_rtx`` ends a first transmission whose VC is not in ``slot_mask``
and refunds its unsent words. The grant is low in the cycle of ``slot_cut`` and the cycle
after, and from the second cycle after ``slot_cut`` it is computed with the new mask.

Single-VC throughput
--------------------

Credit comes back only when the far end has drained words and sent an FCT. With 2 KiB of
receive buffer per VC and a 100 m cable, credit returns about 480 cycles after it is spent,
so one VC alone is limited to about 11 Gb/s. ``qos_single_100m`` (``make test-large``)
measured 13.2 Gb/s, above this estimate. The full link rate needs two or more VCs with data.

Slot start latency
------------------

We count the path from the first cycle of a new slot (``slot_cut``) to the SDF of the
slot's VC on ``tx_data`` in the large build. The VC is alone in its slot and has words and
credit, the boundary falls inside another VC's maximum frame, every RX VC owes FCTs and a
broadcast is pending. This is a count from the RTL. The measured figures, from
``qos_slot_tick`` and ``qos_slot_timer`` in ``make test-large``, are in :doc:`verification`,
section Scheduler model and tests.

- The cut held in ``sdl_rtx`` acts in the cycle after ``slot_cut``, and its END takes one
  word.
- The grant for the slot's VC is offered from the second cycle after ``slot_cut``, while
  the frame builder sends what goes ahead of it.
- Ahead of the SDF go up to 12 words already in the ``sdl_rtx`` output stage and the
  ``sdl_mlane`` queue, the broadcast frame (4 words), the END (1), the FCT frames (at most
  16, 32 words, because a VC with more than 496 words of room announces twice), ACK words
  (4) and a FULL word (1). That is 54 words, 27 cycles at 2 words per cycle.
- A CC column and an ALIGN column can fall in that time (4 cycles), and the lane encoder
  adds about 2.

This gives about 34 cycles after ``slot_cut``, and 37 after a rising edge of ``slot_tick``
with the external source, against the target of one maximum frame time plus 16 cycles (49).

Unit testbench
--------------

The testbench in ``dv/unit/mac`` runs ``sdl_mac`` alone in both builds. Models of the frame
builder, the TX buffers, the retry buffer and the far end drive it within the rules below,
and a cycle model written from this chapter predicts the grant, the credit, the slot
outputs and the over-use and under-use pulses, which are compared in every cycle. A
quarter of the cycles also read a random table entry, half of them the entry written in
the same cycle, and the read port is compared with the model's table. The testbench also checks that no frame takes words that its TX buffer does not hold and that
no VC sends beyond the credit that the far end announced. The ``share`` test runs 10,000
frames with every VC at one priority and saturated, and fails when a VC's share of the
words is more than 2 % of its reservation away from it.

The frame builder model takes up to DP words per cycle and, in the large build, the first
payload word in the cycle of the take in half of the frames, as ``sdl_rtx`` does when the
SDF leaves room in its beat. Two more tests check the rules above without the cycle model
as the only judge:

- ``top_wins`` saturates every VC with ample credit and sets one VC above the rest (VC1 at
  priority 7 over VC0 at 5 in the small build, VC3 at 5 over VC2 at 2 and the others at 0
  to 2 in the large build). After the first four frames, every frame must go to that VC
  and be 64 words long, and at least 200 such frames must be seen.
- ``far_large`` faces the build with a far end of 512 words per VC on all eight VCs. It
  first announces that room with FCTs of random multipliers, half of them for VCs that the
  build may lack, and checks in the cycle after each FCT that the credit of every built VC
  equals the words announced, as the test counts them. Traffic then runs against the cycle
  model with the same far end.

The ``bw_limit`` test checks the rule of :doc:`registers` that a bandwidth credit update
uses the limits that hold in the cycle after its ``frame_done``. It does not use the cycle
model. Its expected values are worked out in the testbench from the formula of the
Bandwidth credit section, with the limits that ``ctrl`` carries in cycle f + 1 for a
``frame_done`` in cycle f. The test runs 16 cases, each from reset. In each case one
``frame_done`` of VC1 lands on a counter that the clamp decides, and VC1's limits change
once, in cycle f - 1, f, f + 1 or f + 2. The four changes are:

- the minimum raised from -12,000 to -6,000 and lowered from -6,000 to -12,000, with the
  counter at 0 and a 64-word frame (-8,192 before the clamp);
- the maximum lowered from 32,767 to 4,000 and raised from 4,000 to 32,767, with the
  counter at 8,192 from a frame of VC0 and a 16-word frame (6,144 before the clamp).

The over-use pulses are compared in every cycle. The counter is then read back by a
one-word frame of VC1 with the minimum set 128 below the lower of the two possible
results, so an over-use pulse follows only from that result. A case in which both sets of
limits would give the same counter is reported as an error. The test reads the limits at
the ``ctrl`` port and says nothing about the delay from a BW_LIMIT write to ``ctrl``, which
no document gives.

Rules for the neighbours
------------------------

The MAC relies on these rules. The assertions at the end of ``sdl_mac`` check the ones that
it can see.

- ``grant_take`` is asserted only while ``grant.valid`` is high, and at most once for each
  grant.
- Every taken frame is reported with words that add up to its ``grant.len``: a
  ``frame_done`` with the words sent, a ``refund`` with the rest, or both. A frame started
  before ``dll_reset`` is not reported after it.
- A frame takes at most ``grant.len`` words, all from the TX buffer of its own VC, from
  the cycle of its take to the cycle before its ``frame_done`` or ``refund``. Only taken
  frames take words.
- ``txb_words_ready`` shows the words of a ``txb_take`` as taken no later than the next
  cycle.
- ``sdl_rtx`` reserves a frame's whole length in the data retry buffer at the take, and
  ``retry_free_words`` shows the reservation within two cycles of the take.
- FCTs never announce more than the far receive buffer, which can be that of the other
  build, and never more than the 4095 words that the credit counter holds. FCTs may come
  for VCs that the build lacks.
