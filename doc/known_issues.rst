Known issues
============

Each entry is a failing test, a missed or unmeasured target, or a feature that is not yet
built or not yet tested, with its reason. No test in the suite fails at present
(``dv/tests/cases/known_fail.list`` is empty).

Targets not yet measured
------------------------

- Latency (48 core cycles), retry (round trip + 33 + 64 cycles), broadcast (one maximum
  frame time + 16 cycles), slot start and share. No make target measures them yet, and the
  large build has not yet been run through its own test list. The unit chapters give the
  pipeline figures of each unit by construction only.
- Timing at 312.5 MHz. ``make synth`` is set up but its figures are recorded in
  :doc:`implementation` only where a run finished.

Not yet tested
--------------

- Multi-lane operation: striping on 2 to 4 lanes, the skew sweep, a lane dying in
  mid-frame (DR-3), degradation and rejoin, and Standby under traffic.
- Error injection beyond random single bit flips: flips aimed at each word type, bursts,
  lost NACK, a second error during a resend, a full retry buffer across a reconnect
  (DR-9), and the design review cases marked "not yet covered" in :doc:`design_review`.
- The retry model's counterexamples RM-1 to RM-4 (:doc:`retry_model`) as top-level tests.
- The scheduler at the top level: bandwidth shares, slots, slot cuts and the arbiter's
  choice on each frame, which the reference model does not yet predict.
- Register access of every register from the top-level testbench, counters against the
  events seen on the line, and the interrupt.
- Coverage, formal proofs and mutants are not set up.

Weaknesses found by reasoning or by unit harnesses
--------------------------------------------------

- ``sdl_mlane``: two faults close together (a slipped lane and a damaged word at its
  ALIGN) can cost one ALIGN column, so lanes stay misaligned until the next complete
  column. Lane skew above 8 words can keep a column from completing. An ALIGN column with
  an empty mask counts as good and clears the receive mask.
- ``sdl_rtx``: FULL is also sent whenever less than 64 words of the data retry buffer are
  free and a D frame is unacknowledged, more often than the rule needs. Broadcasts in the
  B window at a mask change are marked delayed, not only those that waited in a NACK
  episode. Broadcast frames are never nested inside FCT or idle frames, which is narrower
  than the nesting rule of the specification.
- ``sdl_lane``: a PHY that delivers constant data with ``rx_clk`` running is not "no
  signal" during the handshake states, where only the initialization timeout ends it.
- ``sdl_vcb``: RX credit is capped one word below the RX buffer size, and the TX buffer
  holds at most one word less than its size, because one word is kept for an errored end.
- ``sdl_mgmt``: ``PPROT`` is not checked.
