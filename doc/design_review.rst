Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and got only
the requirements and the plan. They worked concrete cases through it and reported the
faults they could show. A second reading of the plan against the requirements added
cases R2-1 to R2-5, and a comparison of the specification with the receiver added R3-1.
A review of the finished codec at its ports and of its constraint file added R4-1 to R4-7.
The plan was fixed in each case as the table says.

The last column names the test or run that covers each case and the make target that runs
it. ``make test-lane``, ``make test-dll``, ``make test-top`` and ``make test-large`` run in
CI inside ``make coverage``, and ``make formal`` runs in CI as well. Every test and proof
named here under one of these targets passed in the ``.ci/run`` of commit ``c69338c``.
``make regress`` and ``make synth`` run outside CI, and ``make regress`` last ran on the
testbenches of commit ``c69338c``, where all 16 runs passed. A covering test that fails is
listed in :doc:`known_issues`.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A bit flip in the mask character of an ALIGN word still decodes to a valid
       character. The receiver adopts a wrong mask, destripes wrongly, and the first good
       resent frame shows a sequence error, a second retry episode.
     - requirement miss
     - ALIGN carries a CRC-8. Alignment and mask are taken only from a column in which
       every named lane has an ALIGN with a good CRC-8 and the same mask.
     - ``retry_control_words`` (``make test-top``, and ``make test-large`` with ALIGN words
       on one lane and on four), ``retry_target`` (``make test-large``, one lane and four),
       and ``align_empty`` (``make test-top``, ``make test-large``) for a good ALIGN with an
       empty mask
   * - DR-2
     - The broadcast sink holds ready low. Broadcasts are accepted and acknowledged, the
       fifth finds the receive FIFO full and is dropped after the sender released it.
     - data loss
     - A broadcast is acknowledged only when it leaves the receive FIFO, which is as deep
       as the B window (4), so a slow sink holds back the far port.
     - ``bc_stall`` (``make test-dll``, ``make test-top`` and ``make test-large``) and
       ``broadcast`` (``make test-top``, ``make test-large``, sinks ready 3 % of the time)
   * - DR-3
     - A lane dies in one direction in mid-frame. The far transmitter keeps the lane in
       its mask until it sees eight LOS words, the resend starts on the dead lane, and the
       first good frame is a sequence error, a second episode.
     - requirement miss
     - A receiver that loses a lane drops it from its transmit mask at once, so its ALIGN
       arrives ahead of its NACK. A transmitter drops a lane that the far end's ALIGN mask
       no longer names. A mask change rewinds both sequence spaces to the oldest
       unacknowledged frame, keeping the polarity.
     - ``lane_loss`` (nine seeds: loss of signal, disconnect and receive reset in each
       direction) and ``degrade`` (``make test-large``), ``reconnect`` seed 17 (``make
       test-top``, ``make test-large``) and seeds 20 to 26 (``make regress``)
   * - DR-4
     - A broadcast is accepted as a maximum data frame starts and a NACK arrives near the
       frame's end. Sending up to 8 unacknowledged broadcasts first puts the broadcast on
       the wire after 51 to 59 cycles, against 49.
     - requirement miss
     - Broadcast frames nest inside data frames between any two words, skipped by the
       data CRC and word count. The B window is 4.
     - ``bc_latency`` and ``bc_latency_window`` (``make test-large``), normal traffic,
       retries with the NACK late in a maximum frame and four broadcasts unacknowledged, and
       a port offered every cycle so that the B window fills
   * - DR-5
     - A slot boundary falls just after another VC's maximum frame starts. That frame,
       ACKs inside it, a broadcast, eight FCTs and the regrant put the slot VC's SDF at
       51 to 55 cycles, against 49.
     - requirement miss
     - At the boundary a first transmission whose VC is not allowed in the new slot ends
       at once, its unsent words stay in the TX buffer and its unused credit is refunded.
       The MAC decides again at every slot change.
     - ``qos_slot_tick`` and ``qos_slot_timer`` (``make test-large``, and ``make test-top``
       against the small build's limit), boundaries at every offset into a maximum frame
       with FCTs owed and a broadcast pending
   * - DR-6
     - A bit flip in the type character of a CC word keeps it from being removed, so the
       lane slips one word. Lanes realign only every 256 columns, so the resend arrives
       misaligned and a second episode follows.
     - requirement miss
     - Every resend starts with an ALIGN column, on which the receiver realigns.
     - ``retry_control_words`` (``make test-top``, and ``make test-large`` with CC words on
       one lane and on four) and ``retry_target`` (``make test-large``, one lane and four)
   * - DR-7
     - The retry budget was counted to the first byte of the resent frame, but a 64-word
       frame leaves the VC port in 32 beats. Counted to the last beat the plan gave round
       trip + 33 + 68 to 70, against + 64.
     - requirement miss
     - The budget runs to the last beat. NACK within 3 cycles of the error word reaching
       ``sdl_rrx`` (2 to the verdict, 1 to insert), resend within 3 cycles of NACK
       arrival, B resends nested and limited to 4, giving round trip + 33 + 56.
     - ``retry_target`` (``make test-large``) end to end, and ``retry_timing``
       (``make test-dll``) for the NACK and resend segments
   * - DR-8
     - Broadcasts arrive back to back. The second one's first word is written while the
       first still waits for its CRC and sequence verdict in a one-frame holding buffer,
       so the first is corrupted or a sequence error repeats every episode.
     - data corruption
     - The broadcast holding buffer is a circular buffer with write, commit and read
       pointers, two frames plus slack.
     - ``bc_burst`` and ``positions_bc`` (``make test-dll``), ``bc_back_to_back`` and
       ``retry_bc_positions`` (``make test-top``, ``make test-large``)
   * - DR-9
     - After a reconnect with lost ACKs the retry buffer is nearly full. One frame is
       released and the next is fixed at 64 words with only 40 free, so it overwrites an
       unacknowledged frame or stalls in mid-frame.
     - data corruption
     - A frame's length also takes the data retry buffer's free space into account, and
       FULL is sent when a waiting frame lacks space.
     - ``retry_full_reconnect`` (``make test-top``, ``make test-large``), and the
       bounded ``retry`` proof that no unacknowledged word is overwritten (``make formal``)
   * - DR-10
     - With 2 KiB of receive buffer per VC and a 100 m cable, credit returns about 480
       cycles after it is spent, so one VC alone reaches only about 11 Gb/s.
     - throughput limit
     - None, because the buffer size is a requirement. The specification states the
       single-VC limit, and the share test uses reservations each VC can reach.
     - ``throughput_100m`` and ``qos_single_100m`` (``make test-large``), figures in the
       README
   * - DR-11
     - The bandwidth credit update for eight VCs takes about 3.3 ns in one stage, over
       the 3.2 ns period.
     - timing risk
     - Two pipeline stages.
     - ``make synth`` (outside CI) on the RTL of ``98edef6``, which is also the RTL of
       ``c69338c``: no negative setup slack in either build (:doc:`implementation`)
   * - R2-1
     - A reset end clears its DLL-fresh flag after sending its first frame, but the cable
       drops before the far end's link came up. At the next link-up both flags are clear,
       neither end resets, and the two ends disagree on sequence numbers for good.
     - hang
     - The flag is cleared only when a frame from the far end has been accepted. At
       link-up both ends reset their data link layer whenever either flag is set.
     - ``dll_fresh`` and ``dll_fresh_outage`` (``make test-top``, ``make test-large``),
       ``dll_fresh_outage_full_mask`` (``make test-large``), and assertion
       ``a_fresh_clears_on_accept`` in ``sdl_mlane_link``, on in every RTL simulation
   * - R2-2
     - One lane receives only error words (data stuck at zero, clock running). The bucket
       counts only an error after a good word, so it never overflows, the lane stays in
       the mask, and the link retries forever although the other lanes work.
     - hang
     - The bucket also gains its increment for every eighth consecutive error word, so an
       unbroken run of errors overflows it and disconnects the lane.
     - ``t_bucket_stuck`` in the ``sdl_lane`` unit testbench (``make test-lane``) and
       ``stuck_lane`` (``make test-large``)
   * - R2-3
     - The broadcast sink is stalled with four accepted broadcasts queued when the far end
       resets. The far end may send four new ones, which find the FIFO full, and the old
       entries' exits are later taken as acknowledgment of the new numbers.
     - data loss
     - On a peer reset the queued broadcasts are discarded and counted, except the one
       already offered at the port, which gets a fifth FIFO entry and sends no ACK.
     - ``bc_stall_peer_reset`` (``make test-top``, ``make test-large``)
   * - R2-4
     - A mask change aborts a data frame without END. The receiver still has the frame
       open, so the next start word is a framing error and a second episode follows, and a
       lane rejoining under traffic causes an episode with no error at all.
     - requirement miss
     - ALIGN carries an abort flag under its CRC-8. A good ALIGN column with the flag
       makes the receiver discard an open frame without an error.
     - ``mask_change`` and ``abort_lost`` (``make test-dll``), ``lane_rejoin`` (``make
       test-large``, zero episodes), ``reconnect`` seed 17 (``make test-top``, ``make
       test-large``) and seeds 20 to 26 (``make regress``)
   * - R2-5
     - A broadcast placed between SIF and its END is accepted before the idle frame is
       checked, so SIF's last B number is one behind, which is a sequence error on an
       error-free link.
     - requirement miss
     - No broadcast is placed between SIF and its END. This delays a broadcast by one
       word at most. A receiver that finds an SBF inside an idle frame treats it as a
       framing error.
     - assertion ``a_no_bcast_in_sif`` in ``sdl_rtx_frame``, active in every RTL
       simulation, ``clean`` and ``positions_bc`` (``make test-dll``), ``bc_idle`` (``make
       test-top``, ``make test-large``, zero episodes), and ``bc_nest_rx`` (``make
       test-dll``, a broadcast built by the testbench inside an FCT frame and inside an
       idle frame)
   * - R3-1
     - The plan repeats NACK on each old-polarity start word during an episode, and it also
       acts on start word parameters only after the END check. The polarity is such a
       parameter, so the two rules cannot both hold.
     - rule conflict
     - NACK is repeated at the END of each complete old-polarity frame, after its CRC
       check. A lost NACK is then answered one frame later at most. The retry target
       was measured with this rule.
     - ``lost_nack`` (``make test-dll``) and ``retry_lost_nack`` (``make test-top``,
       ``make test-large``)
   * - R4-1
     - The MAC held a taken frame's whole length against its VC while ``txb_words_ready``
       already fell as the words were taken, so a VC near the end of its frame looked
       empty. A saturated top-priority VC lost every other frame in the small build and
       sent short frames in the large build, and shares at one level missed their
       reservations by up to 42 % in the small build.
     - requirement miss
     - The MAC counts each granted word once: untaken and taken counts per VC, fed by
       ``txb_take`` and the frame reports (:doc:`mac`, Held words).
     - ``qos_top_priority`` (``make test-large``), ``qos_share_random`` (``make
       test-top``), ``top_wins`` (``make test-mac``)
   * - R4-2
     - After a mask change, the frame builder loaded the SDF of the VC being rolled back and
       took its first payload word in the rollback cycle, which the VC buffer drops, so the
       far port delivered a word twice and out of order (large build).
     - data corruption
     - No word is taken from a VC buffer in the cycle of a rollback (:doc:`rtx`).
     - assertion ``a_no_take_on_rollback`` in ``sdl_rtx_frame``, ``lane_loss_take``
       (``make test-large``), ``rollback_take`` (``make test-dll``)
   * - R4-3
     - The NACK gap was not restarted at a mask change, unlike the ACK and FULL gaps, so a
       repeated NACK followed the previous one on the lanes 6 to 13 words later.
     - rule violation
     - The NACK gap restarts at a mask change and while ``link_up`` is low.
     - NACK spacing check of the link monitor in every top-level test, ``nack_mask_change``
       (``make test-large``, ``make test-dll``)
   * - R4-4
     - A small codec facing a large one stopped on its own assertions at the first FCT that
       announced more than its own receive buffer, or an FCT of a VC it lacks.
     - interoperability
     - The assertions bound the credit by the 4095-word counter and let an FCT of an
       unbuilt VC pass without changing any credit (:doc:`specification`, Builds).
     - ``far_large`` (``make test-mac``, small build)
   * - R4-5
     - A far end that nests a new-polarity broadcast inside an old-polarity FCT frame across
       a NACK ended the episode with the broadcast, and the FCT's END then counted as a
       sequence error, a second episode for one error.
     - rule violation
     - The receiver keeps the stale polarities of the open frame and drops such an END
       without an error (:doc:`specification`, Frames).
     - ``nest_fct_retry``, ``nest_data_end_retry``, ``nest_data_retry`` and
       ``nest_fct_lost_start`` (``make test-dll``), property ``p_held_end`` of ``rrx_ext``
       (``make formal-deep``)
   * - R4-6
     - A lane's receive reset cleared the read side of its elastic buffer asynchronously,
       while the core registers that load from it are reset by ``rst_n`` only, so a clear
       near a clock edge could leave them with a mix of old and new bits.
     - clock domain crossing
     - The receive reset reaches the read side through ``sdl_sync`` on ``clk``, so it is
       cleared and released at core clock edges (:doc:`specification`, Clocks and resets).
     - ``t_rx_reset_phases`` (``make test-lane``), assertion ``a_rx_reset_reaches_read``
   * - R4-7
     - Every unit port had 640 ps of external delay, so a path across a unit boundary could
       take up to 2,560 ps in each unit and the block layouts did not bound the codec. The
       reset false path also cut the path between the two flip-flops of each reset
       synchronizer, and the receive clocks were timed at 3200 ps instead of their fastest
       rate.
     - timing
     - Unit port budgets that add up to one period on every connection, the reset
       exception on the clear pins only, and receive clocks at 3199.68 ps
       (:doc:`implementation`, Constraints).
     - ``make synth-sdc-check``, ``make pnr`` of every block

Every case that a simulation can show also has a cover point in the top-level testbench,
named after its id (``dr1_align_error`` to ``dr10_credit_exhausted`` and
``r2_1_outage_after_fresh_link`` to ``r2_5_bc_during_idle_frame``), and ``make coverage``
fails when one of them is never hit. DR-11 is a timing case and has none, and R3-1 shares
the cover point ``lost_nack``. R4-1 to R4-6 have no cover point of their own. Their tests
count the case and fail when it did not occur, and R4-7 is a timing case.
