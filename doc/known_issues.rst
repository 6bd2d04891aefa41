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
  stood in front of a slot start reached 3 (5 in the small build), against a worst case
  of one or two per VC, because the FCT generator cannot be driven that far from the
  ports.
- ``make pnr`` has been run on ``sdl_lane`` alone (every net routed, no router violation,
  no negative setup or hold slack at either corner). The other blocks of the layout plan
  are not run, and the reduced one-VC ``sdl_vcb`` needs a configuration override that
  ``syn/config.mk`` does not pass yet. The gate-level check from X in Icarus is not set up.
- ``make pnr PNR_BLOCK=sdl_rtx`` (RTL of ``ca18a44``) routed every net with no router
  violation after four iterations, but the flow's final report stopped on the power grid
  check, because the VDD pins of a data retry buffer macro are not connected to the grid.
  No slack was reported. Blocks with memory macros need power straps over the macros in
  the flow configuration before they can pass ``make pnr``.
- CI (``.ci/run``) took 45 minutes on 8 cores, with a synthesis run beside it, against
  the half-hour aim of the requirements. On a machine with 2 cores it will take well over
  an hour. Most of the time goes into building the top-level testbenches and the mutant
  copies, and into the large build's share tests of 10,000 frames. ``lane_ppm`` in the
  large build takes about 83 s, over the 60 s aim for one test, because two CC words per
  cable at 80 ppm need 87,500 cycles of traffic.

Not yet tested
--------------

- Lane skew above 8 words.
- The per-frame arbiter check leaves about five cycles of slack in the large build with
  four lanes, because its window is bounded by the transmit pipeline's capacity and that
  pipeline is nearly empty there. After a peer reset it checks priority levels only.
  The tightened check has not yet been run against the deliberately late arbiter of the
  verification plan, so it is not yet shown to fail one, and it has not been run on the
  large build's test list.
- The ``sdl_mac`` unit testbench's cycle model was written with the RTL at hand, so it is
  not an independent model in the sense of the verification plan. The top-level arbiter
  model is independent.
- Counter saturation cannot be reached in simulation, because the counters are 32 bits
  wide and read-only and nothing presets them. ``sdl_mgmt_counter`` saturating is the one
  uncovered line of ``sdl_mgmt``.
- The same-cycle register rules are tested with loss-of-signal events only
  (``same_cycle``). The BW_LIMIT rule is stated at the internal ``frame_done`` input,
  which the ports do not show to the cycle, so it is not tested.
- The new management checks (``pprot``, ``credit_violation``, ``same_cycle``,
  ``slot_mask_write``) have not been made to fail once on a wrong expectation, apart from
  the slot mask check, which killed mutant m27.
- ``frame_counts`` (large build, exact FRAMES_OK and FRAMES_RESENT against the wire)
  fails and stands in the known-failure list of the large build. FRAMES_RESENT reads 207
  at end a against 197 data and FCT frames sent again on the wire (seed 63). We take it to
  be the overcount listed for ``sdl_mgmt`` below, but it was not traced frame by frame.
- ``make coverage`` is not part of CI, because its instrumented builds cost about twice
  the plain ones and CI is already over its aim. Its one measurement (lines 99.2 %,
  branches 98.9 % of ``rtl/``) ran the suites by hand, before the ppm, management and
  mutant-row tests were added. The cover points ``lost_nack`` and ``r2_4_lane_rejoin`` were
  rewritten after that run and have not been measured since, and
  ``r2_1_outage_after_fresh_link`` was not measured in its present form.
- Lines and branches reachable but never reached (``make coverage``): the initialization
  timer of ``sdl_lane_fsm`` at its maximum, deskew FIFO overflow and the group timer limit
  of ``sdl_mlane_rx`` (skew beyond 8 words), a CC column due while an ALIGN column holds it
  back in ``sdl_mlane_tx``, a control word with a good comma and an unknown type character
  in ``sdl_rrx_ident``, the END of an other-polarity frame outside an episode in
  ``sdl_rrx_seq``, and a receive buffer overflow in ``sdl_vcb_fct`` and ``sdl_vcb_rx``
  outside ``credit_violation``.
- Verilator 5.052 does not count an ``if`` arm that ends in ``return`` inside a function,
  so three such ranges are excluded from the coverage figures
  (``dv/coverage/exclusions.tsv``).
- The formal proof of the data retry buffer (``retry``, ``make formal``) is bounded to 16
  cycles, because the sequence width and the 64 descriptors are fixed in the package, and
  its frame builder is a model of the documented rules, not ``sdl_rtx_frame``.
- The two-clock elastic buffer proof assumes equal clock frequencies and moves the
  synchronized pointers as whole words, so it covers neither a frequency offset nor bit
  skew.
- The proofs read a copy of ``rtl/`` in which every ```ifndef SYNTHESIS`` block is switched
  off, because Yosys does not take the implication assertions. Logic placed in such a
  block would drop out of the proofs unnoticed.
- ``make test`` simulates the behavioural RAM models only. The RAM wrappers as synthesis
  maps them are checked by ``make synth-ram-check``, which is not part of CI.
- The mutant rows of ``sdl_mgmt`` are not part of CI. m27 is killed by
  ``slot_mask_write`` and m29 and m30 are shown equivalent by eqy with
  ``dv/mutants/prove_mgmt.sh`` (about 37 minutes per proof on a loaded machine). m28
  survives every test: it changes ``prdata`` only outside an APB transfer, where neither
  APB4 nor :doc:`registers` defines it, so no test written from the documents can catch
  it, eqy cannot show it equivalent at the ports, and both waivers are used. A rule for
  ``prdata`` between transfers in :doc:`registers`, or a third waiver, is the architect's
  decision.

Weaknesses found by reasoning or by unit harnesses
--------------------------------------------------

- ``sdl_mlane``: two faults close together can still cost one ALIGN column. A late lane
  whose word two ahead of its ALIGN is a damaged control word looks early, and a slip of
  more than one word together with a damaged ALIGN is not resolved (untested). Lane skew
  above 8 words can keep a column from completing. An Active but silent lane gives error
  words, and so a NACK, up to 64 cycles before it leaves Active, so our ALIGN follows our
  NACK in that case (still one episode by reasoning). The column recall path makes
  ``lane_stat`` to ``lane_tx_word`` combinational for one cycle, with +2374 ps of slack in
  the large build and +2775 ps in the small one (``make synth``).
- ``sdl_rtx``: FULL is also sent while the main stream idles with less than 64 words of
  retry space free and a D frame unacknowledged, even when no VC has data waiting,
  because ``sdl_rtx`` cannot see data that ``sdl_mac`` does not grant. Broadcast frames
  are never nested inside FCT or idle frames, which is narrower than the nesting rule.
- ``sdl_rrx``: NACK is repeated at the END of each old-polarity frame, once its start
  word's parameters have passed the CRC, not at the start word itself.
- ``sdl_lane``: a PHY that delivers constant data with ``rx_clk`` running during the
  handshake states is ended only by the initialization timeout (checked by
  ``t_constant_handshake``, ``make test-lane``).
- ``sdl_vcb``: a stream of full beats stops at 254 or 255 words of the 256-word TX
  buffer, because ``tready`` is a register and must leave room for a three-word last
  beat. A slot cut still held in ``sdl_rtx`` lets a later ``SLOT_MASK`` write cut the
  frame in progress.
- ``sdl_mgmt``: FRAMES_RESENT also counts a frame whose first END was dropped at a transmit
  mask change and which is then sent from the retry buffer. This happens at link-up in the
  large build, while the lanes join the mask one at a time (93 against 85 resent frames on
  the wire in ``counters`` seed 21). An exact count would need ``sdl_rtx`` to remember
  which new frames lost their END.
- ``sdl_mlane``: STRIPE_ERR counts cycles, so an overflow and a column error in one cycle,
  or stalls of several lanes in one cycle, count once (found by reasoning, untested).
- ``sdl_rrx_ident`` keeps one ACK, one NACK and one FULL word per beat. The far end's
  16-word spacing keeps them to one per beat, but a far end that breaks the spacing would
  lose one from NACK_RX or FULL_RX.
- Up to 16 FCT frames (two per VC) can stand in front of a slot start, against 8 in the
  plan's budget, because a VC with more than 496 words of room announces twice. The slot
  start figure is still within its target.
- The VC buffers take 55 % of the large build's standard cells (122,318, ``make
  synth-units``). The rings cut a TX buffer by 14 to 20 % and an RX buffer by 3 to 9 %
  against the shifting version, and a buffer is still about 7,500 cells.
- ``sdl_rtx``: a NACK input reaches ``txb_take`` in the same cycle, 1,616 ps inside the
  unit, which leaves +304 ps with 20 % port budgets before wires (``make
  synth-sdc-check``). It does not fail, but it may after a unit-by-unit layout.
- ``sdl_mgmt`` keeps a flip-flop shadow of the slot table for read-back (512 flip-flops and
  a 64-way multiplexer), which a read port on the table in ``sdl_mac`` could replace.
