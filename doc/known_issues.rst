Known issues
============

Each entry is a failing test, a missed or unmeasured target, or a feature that is not yet
built or not yet tested, with its reason.

Failing tests
-------------

These tests stay in the suite and are listed in the known-failure file beside their test
list, so they are reported but do not fail ``make test``.

- ``reconnect`` seed 17 in the large build (``make test-large``): after the A to B cable
  is pulled on four lanes, the wire monitor sees a start word inside an open frame on end
  B's transmit stream. The small build passes the same test.
- ``retry_timing`` seed 18 in the data link layer unit testbench (``make test-dll``, both
  builds): the NACK reaches the transmit stream 3 cycles after the error word reaches
  ``sdl_rrx``, against 2 cycles in the retry budget. The receiver takes 2 cycles to reach
  its verdict and the transmitter 1 to insert the NACK. The budget counts from
  detection, so either the verdict moves one cycle earlier or the budget is read from the
  verdict, and the specification has to settle which.

Targets not yet measured
------------------------

- Latency (48 core cycles), retry (round trip + 33 + 64 cycles), broadcast (one maximum
  frame time + 16 cycles), slot start and share. No make target measures them yet. The
  unit chapters give the pipeline figures of each unit by construction or from unit
  harnesses that are not part of the repository.
- Timing after placement and routing (``make pnr``), and hold at the fast corner.
  ``make synth`` times the synthesized netlist before placement only.

Not yet tested
--------------

- Multi-lane operation beyond the small-build test list run on four lanes: the skew sweep,
  a lane dying in mid-frame (DR-3), degradation and rejoin, and Standby under traffic.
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
