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

Not yet tested
--------------

- Lane skew above 8 words.
- The arbiter model handles no reset, retry or lane loss, so the per-frame arbiter check
  runs only in error-free tests. It accepts a decision from anywhere in its window, so an
  arbiter late by up to about 10 cycles passes, and lateness is caught only at slot
  boundaries.
- The ``sdl_mac`` unit testbench's cycle model was written with the RTL at hand, so it is
  not an independent model in the sense of the verification plan. The top-level arbiter
  model is independent.
- CREDIT_VIOLATION and its counters (no testbench far end breaks the credit rule),
  counter saturation, the same-cycle register cases of :doc:`registers`, and PPROT.
- Coverage is not set up.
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
- Mutants of ``sdl_mlane``, ``sdl_vcb`` and ``sdl_mgmt`` are in the table but not yet
  part of CI (``make mutants`` runs every row).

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
