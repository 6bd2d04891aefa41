Known issues
============

Each entry is a failing test, a missed or unmeasured target, or a feature that is not yet
built or not yet tested, with its reason.

Failing tests
-------------

A failing test stays in the suite and is listed in the known-failure file beside its test
list, so it is reported but does not fail ``make test``. No test is listed at present.

Targets
-------

The four targets of the requirements are measured by ``make test-large``. The figures
are in the README and in :doc:`verification`.

- Slot start is measured from the port and wire side only. The count of FCT frames that
  stood in front of a slot start reached 4 (6 in the small build) on ``c69338c``, against
  a worst case of one or two per VC, because the FCT generator cannot be driven that far
  from the ports.
- Layout (:doc:`implementation`, section Layout) passes for all seven blocks on the RTL of
  ``bb579bc`` with the constraint file of ``fc9eadd``, but the one-VC ``sdl_vcb`` keeps
  only +19.2 ps of slow-corner setup slack, at the broadcast port's ready register, and
  passes only with a setup margin for hold repair that was added after its run in ``make
  pnr-all`` missed setup by -29.9 ps on ``bc_take``. The eight-VC ``sdl_vcb`` of the
  codec, whose clock tree would be larger, was not laid out.
- The unit port budgets add up to one period on every connection between units, but they
  leave out the wire between two blocks and the skew between their clock trees, and the
  assembled codec has not been timed from the routed blocks. The budget table was written
  from the RTL of ``bb579bc``, and ``make synth-unit-budgets-check`` passed on it. That
  check runs outside CI. Any change of the RTL, even of an assertion alone, moves Yosys's
  mapping of every unit a little and with it many entries (98 of 138 after one such
  change), so after each RTL change the table must be written again and the blocks laid
  out again.
- Only one seed of one test runs on a netlist (``traffic_short`` seed 19).
  ``make gls-small`` and ``make gls-large`` passed on the netlists that ``make synth``
  wrote from the RTL of ``bb579bc`` (:doc:`verification`, section Gate-level simulation).
- ``.ci/run`` took 1,917 s (32 minutes) on two cores, a clean clone of commit ``e32c688``
  with an empty HOME pinned with ``taskset -c 6,7`` while block layouts ran on the other six
  cores. That is just over the half hour the requirements aim at. Its work is about
  3,800 s of CPU (61 minutes user time in that run), so two fully used cores cannot go far
  below the half hour. The steps took 460 s (lint, elaboration and the testbench builds),
  776 s (the tests with coverage) and 681 s (RAM check, proofs and mutants).

Not yet tested
--------------

- Lane skew above 8 words.
- The per-frame arbiter check leaves about five cycles of slack in the large build with
  four lanes, because its window is bounded by the transmit pipeline's capacity and that
  pipeline is nearly empty there. After a peer reset it checks priority levels only, and
  while credit comes back freshly a VC counts as possibly eligible only, because the lower
  bound on credit follows the end's own ACK numbers. An arbiter that decides three cycles
  late is caught in the large build (mutant m35) but passes ``qos_priority`` and
  ``qos_priority_tick`` in the small build. With the arbiter model whose lower bound on
  words ready takes each frame off once, eight cycles late in the small build (m36, the
  patch on a copy of the present RTL, testbench built by hand outside the runner) fails
  ``qos_priority`` 41 with 111 errors and ``qos_priority_tick`` 47 with 103, and passes
  ``qos_top_priority`` 90. Three cycles late was not tried in the small build with this
  model. The m36 row names the ``sdl_mac`` unit test ``top_wins`` 27, which also catches it. The limits of the check
  are in :doc:`verification`, section Scheduler model and tests. With
  this model both lists passed in full with coverage in the ``.ci/run`` of commit
  ``c69338c`` (59 runs of the small build's list in ``make test-top`` and 105 of the large
  build's list in ``make test-large``).
- The ``sdl_mac`` unit testbench's cycle model was written with the RTL at hand, so it is
  not an independent model in the sense of the verification plan. The top-level arbiter
  model is independent.
- Counter saturation cannot be reached in simulation, because the counters are 32 bits
  wide and read-only and nothing presets them. ``sdl_mgmt_counter`` saturating (lines 25
  and 26) gives the two uncovered lines of ``sdl_mgmt``.
- The same-cycle register rules are tested at the top level with loss-of-signal events
  only (``same_cycle``). The BW_LIMIT rule is stated at the internal ``frame_done`` input,
  which the ports do not show to the cycle. It is tested at the ``ctrl`` input of
  ``sdl_mac`` by the ``bw_limit`` test of the unit testbench (``make test-mac``), which
  reads "the limits that hold in the cycle after" as the ``ctrl`` limits of that cycle.
  The delay from a BW_LIMIT write to ``ctrl`` is given in no document and is not tested,
  so the rule as software sees it is not checked.
- The two-lane stall case of the ``sdl_mlane`` receive unit testbench, which shows that
  two stripe errors in one cycle give one STRIPE_ERR step, finds the cycle of the two
  stalls from the internal ``stall`` vector of ``sdl_mlane_rx``. STRIPE_ERR itself is not
  read in that case, and no top-level test places two stripe errors in one cycle.
- Lines and branches reachable but never reached in ``make coverage`` (the ``.ci/run`` of
  commit ``0591804``): the initialization timer of ``sdl_lane_fsm`` at its maximum, and
  deskew FIFO overflow and the group timer limit of ``sdl_mlane_rx`` (skew beyond 8 words).
  The END of an other-polarity frame outside an episode in ``sdl_rrx_seq`` (the second
  outcome at line 87) is now reached by ``retry_other_polarity`` in both builds.
- The arm of ``sdl_rrx_ident`` for a K28.7 word with an unknown type character or with K
  flags on its later characters (lines 97 to 100) cannot be reached from the codec's ports.
  ``sdl_mlane_rx`` passes a word with an unknown type character on as an error word, as
  :doc:`mlane` says, and ``retry_cw_k_flags`` shows that it does the same with a K flag in
  character 3. A K character as type character has a value outside the table. Runs of
  ``retry_unknown_cw`` and ``retry_cw_k_flags`` in both builds left the arm at zero. The
  data link layer case ``unknown_cw`` (``make test-dll``) puts both words straight into
  ``sdl_rrx`` and reaches the arm in both builds, with one framing error and one episode
  per word, and ``make coverage`` merges the data of that case. In the codec the check in
  the arm is never used.
- Verilator 5.052 does not count an ``if`` arm that ends in ``return`` inside a function,
  so three such ranges are excluded from the coverage figures
  (``dv/coverage/exclusions.tsv``): the arms of ``gap_after`` in ``sdl_rtx_out`` and of
  ``end_verdict`` and ``seq_check`` in ``sdl_rrx_seq``. The rows name line numbers, so they
  must be moved by hand when those functions move.
- The proofs of the retry path (``retry`` on ``sdl_rtx_frame`` with ``sdl_rtx_retry``,
  ``rrx`` on ``sdl_rrx``, ``make formal``) are bounded at 12 and 15 cycles at 3-bit
  numbers, which reach no wrap (about 24 cycles). At 2-bit numbers ``retry_wrap`` (D
  window 1, 15 cycles) and ``rrx_wrap`` (16 cycles) reach a wrap, a new frame taking
  number 0 again at step 14 and a delivery after the wrap at step 15, but not a resend or
  NACK across it. A resend after the wrap first comes at step 19, and the bounded check
  of ``retry_wrap`` reached 16 cycles in 163 s with each cycle doubling the time, so 20
  cycles would take about 45 minutes. ``abc pdr`` proved the 2-bit retry harness without
  a bound in 668 s (``retry_wrap_prove``), which covers a resend across the wrap at that
  size, but it runs in ``make formal-deep`` only, outside CI. The invariants that
  k-induction would need at 3-bit numbers (retry RAM and descriptors against the model)
  are not written, and ``sdl_rrx`` has no unbounded proof (``abc pdr`` on ``rrx_wrap``
  gave no result in 15 minutes). At 3-bit numbers the second payload word of a resent
  frame is reached only by ``retry_deep`` of ``make formal-deep`` (14 cycles, 137 s),
  which is not part of CI, and a second NACK during a resend only with short frames.
  These cases are shown by the random simulation twins.
- ``make formal`` took 6 minutes 59 seconds on one core, one proof at a time, while
  other jobs used the other cores (368 s of it in the proofs and cover checks, 245 s of
  those in the four new 2-bit runs). It now runs as many proofs at a time as ``.ci/run``
  has cores. On two cores it took 263 s in the ``.ci/run`` of commit ``c69338c`` and 202 s
  in that of ``44820b5``, within the aim of 8 minutes.
- ``rrx`` in ``make formal`` drives data and FCT frames and ``dll_reset`` only. Received
  ACK, NACK and FULL words, broadcasts and a fall of ``link_up`` are proved by ``rrx_ext``
  in ``make formal-deep``, outside CI, bounded at 18 cycles, on a line that loses no word
  silently and at one word per cycle. Their simulation twins run in
  ``make formal-deep-sim``, also outside CI. ``rrx`` proves the NACK request two cycles after an
  error word. The third cycle, the NACK word loaded by ``sdl_rtx``, is checked by
  ``retry_timing`` of ``make test-dll``, not proved.
- The two-clock elastic buffer proof assumes equal clock frequencies and moves the
  synchronized pointers as whole words, so it covers neither a frequency offset nor bit
  skew.
- The gate-level checks of ``make gls`` run every cell with zero delay, so they check
  function and reset, not timing. The top-level test on the netlist runs the cells as the
  functions of their Liberty views, written out by Yosys, because Verilator did not fit
  in memory with the platform's Verilog models. Only the check from X in Icarus uses those
  models. On a netlist the RTL assertions, the link one-way probes and the multi-lane
  reset check are off, so the retry target tests and ``clean_counters`` cannot run there.
- ``make test`` simulates the behavioural RAM models only. The RAM wrappers as synthesis
  maps them, on models of the memory macros, are checked by ``make synth-ram-check``, which
  ``.ci/run`` runs after ``make coverage`` (it passed on ``c69338c`` with 203,815 reads
  checked).
- m29 and m30 of the mutant table are shown equivalent by ``dv/mutants/prove_mgmt.sh``,
  which runs outside CI (about 5 minutes of eqy per row in the small build and 10 in the
  large one). The proofs were run again on the present ``sdl_mgmt``, after the slot table
  copy was removed and the read data register was made to clear after each transfer, and
  both rows are still equivalent in both builds.

Weaknesses found by reasoning or by unit harnesses
--------------------------------------------------

- ``sdl_mlane``: two faults close together can still cost one ALIGN column. A late lane
  whose word two ahead of its ALIGN is a damaged control word looks early, and a slip of
  more than one word together with a damaged ALIGN is not resolved (untested). Lane skew
  above 8 words can keep a column from completing. An Active but silent lane gives error
  words, and so a NACK, up to 64 cycles before it leaves Active, so our ALIGN follows our
  NACK in that case (still one episode by reasoning). The column recall path makes
  ``lane_stat`` to ``lane_tx_word`` combinational for one cycle, with +2350 ps of slack in
  the large build and +2746 ps in the small one (``make synth`` on ``6559e58``, RTL of
  ``98edef6``).
- ``sdl_rtx``: FULL is also sent while the main stream idles with less than 64 words of
  retry space free and a D frame unacknowledged, even when no VC has data waiting,
  because ``sdl_rtx`` cannot see data that ``sdl_mac`` does not grant. Broadcast frames
  are never nested inside FCT frames, which the specification allows.
- ``sdl_lane``: a PHY that delivers constant data with ``rx_clk`` running during the
  handshake states is ended only by the initialization timeout (checked by
  ``t_constant_handshake``, ``make test-lane``).
- ``sdl_vcb``: a stream of full beats stops at 254 or 255 words of the 256-word TX
  buffer, because ``tready`` is a register and must leave room for a three-word last
  beat. A slot cut still held in ``sdl_rtx`` lets a later ``SLOT_MASK`` write cut the
  frame in progress.
- ``sdl_rrx``: when the SDF of a data frame arrives as the error word, a far end that
  kept sending that frame's payload after our NACK, behind a nested broadcast of the new
  polarity, would give payload words with no frame open after the episode ended. Those are
  framing errors, so one error would give two episodes. The specification has a far end
  abort its data frame at our NACK, so a far end that keeps to it never sends them, and
  ``sdl_rtx`` keeps to it. Found by reasoning, no test places it.
- ``sdl_rrx_ident`` keeps one ACK, one NACK and one FULL word per beat. The far end's
  16-word spacing keeps them to one per beat, but a far end that breaks the spacing would
  lose one from NACK_RX or FULL_RX.
- Up to 16 FCT frames (two per VC) can stand in front of a slot start, against 8 in the
  plan's budget, because a VC with more than 496 words of room announces twice. The slot
  start figure is still within its target.
- The VC buffers take 45 % of the large build's standard cells (79,210 of 176,885, ``make
  synth-units`` on ``c69338c``), against 55 % with the earlier store. A buffer is still
  4,400 to 5,800 cells beside its RAM.
- ``sdl_rtx``: a NACK input reaches ``grant_take`` in the same cycle, 1,646 ps inside the
  unit of the large build, which leaves +250 ps between its unit port budgets before wires
  (``make synth-unit-budgets`` on the netlist of ``make synth-units-large`` on
  ``bb579bc``, constraint file of ``fc9eadd``). On older RTL the same input to ``txb_take``
  was the worst path, at 1,616 ps and +304 ps, and after detailed placement in ``make
  pnr`` that path had +540 ps (1,380 ps inside the unit, slow corner, ideal clocks). The
  routed run of ``sdl_rtx`` on the RTL of ``98edef6``, with the earlier constraint file (a
  50 ps minimum input delay and no clock tree allowance), ended with +149.3 ps at
  ``grant_take``, about 410 ps of the path being hold buffers behind ``nack_rx``
  (:doc:`implementation`). The present constraint file gives unit inputs a minimum input
  delay of 150 ps for that reason. A register on ``nack_rx`` would remove the path, but it
  adds one cycle from NACK arrival to the resend. ``retry_timing`` (``make test-dll``)
  measured that step at 2 cycles in the large build and 2 to 3 in the small build, against
  the 3 of the retry budget, so the register would put the small build over its budget and
  was not added.
- The path from ``sdl_rtx`` through ``grant_take`` into the held-word counters of
  ``sdl_mac`` has 309 ps of slack in the unit reports of ``make synth-unit-budgets`` on the
  netlist of ``make synth-units-large`` on ``bb579bc`` (+282.2 ps in the build top), before
  placement. With the clock tree allowance and ideal clocks, the unit port budgets leave
  +472 ps of it in ``sdl_rtx`` and -163 ps in ``sdl_mac``, and ``make
  synth-sdc-check-large`` shows -163.1 ps on ``sdl_mac``. The capture clock tree of
  ``sdl_mac`` gives the 300 ps back after clock tree synthesis, and the routed ``sdl_mac``
  met its budgets with +132.2 ps of setup slack at the slow corner (``make pnr``). The
  ``nack_rx``, ``grant``, ``mask_change``, ``link_up`` and ``txb_avail`` registers reach the
  same counters through ``sdl_rtx`` across three units. The budgets hold every such path to
  one period (:doc:`implementation`, Constraints). In the earlier layout of ``sdl_rtx``
  (earlier constraint file) the NACK path to ``grant_take`` ended with 168 ps less slack
  after routing (+149.3 ps) than in the netlist with the units kept (+317 ps).
- The frame CRC-16 covers a start word's parameters and payload but not its type character
  (:doc:`specification`, section Frames), so an SBF and an SDF with equal parameter fields
  start the same CRC-16. The ``rrx_ext`` proof found two traces in which a word lost
  without an error word let broadcast payload pass as data payload or the reverse. A real
  line reports a lost word as an error word, from the 8b/10b decoder or the deskew FIFO.
  The type characters of SDF (D4.5) and SBF (D27.1) differ in 4 of 10 bits with the same
  disparity, so exactly four bit errors inside that character swap them with no code,
  disparity or CRC error. If the parameter field also fits the other type (an SBF with a
  channel below 8, the delayed flag clear and a number equal to the next D number expected),
  the broadcast's 8 bytes are delivered on a VC and the data frame of that number is later
  dropped as a duplicate. Fewer than four errors in a type character give a code error or
  a type character outside the table. The multi-lane layer passes a K28.7 word with a type
  character outside the table on as an error word, which is counted as a code error, and
  both start a retry. SFCT and
  SIF are also four bits from SBF and from each other, and SIF four from SDF. Which of
  those swaps pass the receiver's checks was not worked out. Starting the CRC-16 from a
  value that depends on the start word's type would close the case. That is a change of
  the protocol's frame check, so it was not made.
