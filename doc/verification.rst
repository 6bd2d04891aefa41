Verification
============

The top-level testbench runs two codecs back to back. Each codec has its own core clock,
and every lane in each direction passes through a PHY and cable model. Traffic sources and
sinks sit on every VC port and on both broadcast ports, and an APB master sits on each
register port. A transaction-level reference model predicts what leaves every port of the
far end, and passive monitors decode the symbols that each codec puts on the line. The
testbench is written from the specification only.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/sdl_tb_top.sv``
     - the two codecs, clocks and resets, all models, the checks that span both ends and
       the tests, selected with ``+TEST=name`` and seeded with ``+SEED=n``
   * - ``dv/tb/sdl_tb_pkg.sv``
     - error count, seeded random generator, packet and broadcast streams with their
       matching rules, 8b/10b tables, CRC-16 and CRC-8
   * - ``dv/tb/sdl_tb_cable.sv``
     - PHY and cable for one lane in one direction
   * - ``dv/tb/sdl_tb_axis_source.sv``, ``dv/tb/sdl_tb_axis_sink.sv``
     - random packet source and backpressuring sink for one VC
   * - ``dv/tb/sdl_tb_bc_source.sv``, ``dv/tb/sdl_tb_bc_sink.sv``
     - random broadcast source and backpressuring sink
   * - ``dv/tb/sdl_tb_apb_master.sv``
     - APB4 read and write tasks with a ``pslverr`` check and a ``pready`` time-out
   * - ``dv/tb/sdl_tb_scoreboard.sv``
     - reference model and scoreboard for one direction
   * - ``dv/tb/sdl_tb_lane_monitor.sv``, ``dv/tb/sdl_tb_link_monitor.sv``
     - passive decoders of the transmit symbols of one lane and of one codec's frames
   * - ``dv/tb/sdl_tb_selftest.sv``
     - a separate top that feeds faulty streams to the reference model and checks that
       each fault is reported

Every model draws its random numbers from its own generator, seeded from the test seed
and a fixed salt, so a run repeats exactly for a given seed.

Cable model
~~~~~~~~~~~

The cable carries ``tx_data`` and ``tx_en`` of one codec to the other codec's
``rx_data`` after a set number of transmit clock cycles. The 100 m cable is 156 cycles
each way. The recovered ``rx_clk`` is the sender's core clock delayed by a set phase,
because a PHY's clock recovery follows the far transmitter. A ppm offset is therefore set
on the two core clocks, and each elastic buffer sees the difference between them. The
model also has:

- A receive bit offset of 0 to 19 bits, so that the codec must find symbol alignment
  itself.
- Receive polarity inversion.
- Loss of signal, raised when the sender's ``tx_en`` is low, when the cable is
  disconnected or when the receiver's ``rx_en`` is low. Random bits are on ``rx_data``
  meanwhile, and ``rx_clk`` can be set to stop.
- Single bit flips at a chosen receive cycle and bit, bursts of adjacent bits, one flip
  at a random bit on request, and random single flips at a set rate.
- Stuck data: ``rx_data`` held at a set value while ``rx_clk`` runs and ``rx_los`` stays
  low, as from a PHY that has lost the far transmitter without noticing.
- Rewriting of control words: the transmit symbols are decoded on their way into the
  cable, and the parameter field of the next control words of a chosen type is replaced
  by a set value. Every later symbol of that lane is then encoded again at the cable's
  own running disparity, so the crafted word and everything after it are valid code.

Per-lane skew is set with the delay of each lane's cable before power-up. The stuck data
and rewrite controls are variables inside the cable, set through ``cable_stuck``,
``cable_replace_type``, ``cable_replace_param`` and ``cable_replace_requests`` in
``sdl_tb_top`` and copied on the falling edge of the sending clock, so that all lanes of
one direction take a request at the same rising edge.

Reference model
~~~~~~~~~~~~~~~

The model watches the ports, not the design. A packet enters its VC's expected stream at
its first accepted beat on the sending end, with its bytes and its errored-end flag, and
is compared with the next packet delivered on the same VC at the far end. Broadcasts are
compared the same way, by channel and data, in one stream per direction. Without a reset,
every packet must be delivered exactly once, in order, with the same bytes and flag.

A core reset of either end opens a loss window for the direction in each sense, as the
peer reset rules of the specification allow:

- Every packet and broadcast accepted before the reset and not yet delivered may be lost.
- Such a packet may instead arrive cut short, as a prefix of its bytes ending with
  ``tlast`` and ``tuser``, or cut by the reset of the receiving port itself.
- After a reset of the receiving end, the sending end can start packets until its own
  lanes leave Active. Packets that it accepted up to the point where its transmit symbols
  show every lane out of Active are in the window too.

A packet accepted after that point must be delivered intact. A delivered packet that
cannot be explained by these rules is an error, and so is a packet left undelivered at the
end of a test outside a loss window. A receive reset of one lane opens no loss window.

Checks on the line and at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The monitors decode each codec's transmit symbols with their own 8b/10b tables. They
check that:

- every symbol is a valid code at the current running disparity, and K28.7 is only ever
  the first symbol of a cycle and of a word;
- every control word has a known type character, and ACK, NACK, FULL and ALIGN carry a
  good CRC-8;
- frames follow the nesting rules, data frames carry 1 to 64 payload words, broadcast
  frames 2 and FCT and idle frames none, and every END carries the frame's CRC-16;
- idle frames name the last D and B numbers sent;
- a data frame never stalls, which is taken as 2,000 IDLE words in a row inside it, since
  its length was fixed at its start from words already buffered;
- the payload words of the first transmissions on each VC never exceed the credit granted
  by the far end's first FCT transmissions.

After a core reset both sequence spaces and all credit start over. Each monitor takes the
restart point from its own stream, at the first frame numbered 0 with polarity 0 in a
space, and the credit check pauses until both streams have shown it.

The monitors also count frames, resends, ACK, NACK and FULL words, ALIGN columns, aborts
and polarity flips, and print them at the end of a test. A change of polarity between two
frames of one stream marks a retry episode. ``+WIRE_TRACE`` prints every decoded symbol
pair.

At the ports, while ``rst_n`` is low, ``tready`` of every slave port, broadcast ``ready``
and ``pready`` must be low, and ``tvalid`` and broadcast ``valid`` of the master ports
must be low. The sinks check that the codec holds a stalled beat stable and that
``tkeep`` follows the port rules.

Tests
-----

The small build runs the list ``dv/tests/cases/small.list``, one test name and seed a
line, with optional plusargs. Each test ends by stopping the sources, waiting until every
expected packet and broadcast is delivered, and printing ``PASS`` or ``FAIL`` with the
test name and seed. A watchdog fails a test that runs past its cycle limit
(``+TIMEOUT=n``, 2,000,000 cycles by default).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``bringup``
     - both ends with Lane_Start from reset, then light traffic
     - link up within 50,000 cycles, LINK_STATUS and LANE_STATUS show the link up and the
       lane Active, traffic delivered
   * - ``bringup_invert``
     - as ``bringup``, with the receive polarity of end B inverted on the cable
     - as ``bringup``, and RX_INVERTED set at end B only
   * - ``autostart``
     - end B set to neither Lane_Start nor AutoStart, end A to AutoStart, then end B to
       Lane_Start
     - while end B is off, end A is in Wait with ``tx_en`` low and sends no INIT words,
       and end B is Disabled; then the link comes up and carries traffic
   * - ``traffic``
     - random packets of 1 to 300 bytes on both VCs in both directions (VC0 light, VC1
       heavy), random gaps, random backpressure, some errored ends, some empty ``tlast``
       beats, ``tuser`` on some beats that are not last, and broadcasts
     - every packet and broadcast delivered once, in order, intact
   * - ``traffic_100m``
     - as ``traffic`` with packets up to 600 bytes over the 100 m cable
     - as ``traffic``, with credit held over the long round trip
   * - ``broadcast``
     - frequent broadcasts both ways into sinks that are ready 3 % of the time, with
       traffic, then fast sinks
     - every broadcast delivered in order, none lost, at least 20 each way
   * - ``ppm_plus``, ``ppm_minus``, ``ppm_wide``
     - traffic with end B's clock at +100 ppm, at -100 ppm, and end A at -100 ppm with
       end B at +100 ppm
     - as ``traffic``
   * - ``traffic`` and ``bringup`` with ``+verilator+rand+reset+2``
     - every register without a reset starts from a random value
     - as without
   * - ``core_reset_a``, ``core_reset_b``
     - traffic and broadcasts both ways, then a 40-cycle core reset of one end
     - only the losses the model allows, link up again, at least 10 packets delivered
       each way after the reset, all of them intact
   * - ``rx_reset``
     - traffic both ways, then a 30-cycle receive reset of end B's lane 0
     - nothing lost, link up again, traffic resumes
   * - ``reset_access``
     - sources hold beats through reset, and an APB read of CONFIG at each end has its
       setup phase in the first cycle after reset, at power-up and after a core reset of
       end A
     - ready signals low in reset, the read completes with the build's CONFIG value and
       no ``pslverr``, traffic delivered
   * - ``packet_ends``
     - single packets of 1 to 600 bytes, each with a normal end, an errored end and, where
       the length fills whole beats, an empty ``tlast`` beat, first on VC0 of end A alone
       and then on every port at once
     - each packet delivered intact within 5,000 cycles, before the next is sent
   * - ``reconnect``
     - traffic both ways, then the A to B cable is pulled for 3,000 cycles with its
       recovered clock stopped, and plugged back in
     - link up again without a peer reset, nothing lost or duplicated, traffic resumes
   * - ``flips``
     - traffic with 24 single bit flips, 2,500 cycles apart, alternating between the
       directions, each on a random lane and bit
     - nothing lost or duplicated, every flip placed, and each direction has exactly as
       many retry episodes as bit flips

The tests that fail are listed in ``dv/tests/cases/known_fail.list`` with their reason.

Multi-lane tests
~~~~~~~~~~~~~~~~

These tests are in ``dv/tests/lane_tests.svh`` and run in the large build (4 lanes, 8 VCs)
from ``dv/tests/cases/large.list``. ``traffic_mixed``, ``align_empty`` and ``dll_fresh``
also run in the small build. Every VC and both broadcast ports stay under the reference
model, so each test also checks that nothing is lost, duplicated or reordered, and the
wire monitors keep checking both transmit streams.

We count retry episodes per direction as the polarity flips on the sending end's stream,
because a receiver's NACK with a new polarity is what flips it. Lane masks are read from
LINK_STATUS at both ends, and a test that expects a mask polls until it appears or a limit
passes. While a lane fault is held, a watcher fails the test if either end sends an ALIGN
column with an empty mask (the link went down) or if a lane that should stay up stops
carrying link words. Settings come from plusargs, listed with each test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``traffic_mixed``
     - 50,000 cycles of traffic on every VC with its own sink readiness (5 % to 100 %),
       gap and packet sizes (1 to 2,000 bytes), frequent broadcasts into a sink that is
       ready 20 % of the time
     - at least 10 packets delivered on every VC in both directions and at least 20
       broadcasts each way
   * - ``skew`` (``+SKEW=n``)
     - n words of skew between the lanes, spread over lanes 0 to 3 from A to B and over
       lanes 3 to 0 from B to A (0 to 8 words), then 20,000 cycles of traffic
     - every lane in both masks, no retry episode, traffic in both directions
   * - ``lane_loss`` (``+FAULT``, ``+DIRECTION``, ``+LANE``)
     - a lane fails in one direction while a data frame is on it, by loss of signal
       (``los``), by a pulled cable with its clock stopped (``disconnect``) or by the
       receive reset of the receiving end (``rx_reset``), held for 3,000 cycles, then
       removed
     - the receiving end sends an ALIGN column without the lane ahead of its first NACK
       (printed only for ``rx_reset``, which the lane sees as no signal after 64 cycles),
       the lane leaves both masks, exactly one retry episode in the broken direction and
       none in the other, traffic continues, the lane rejoins within 60,000 cycles with
       no further episode
   * - ``degrade``
     - lanes pulled in both directions one after another (order from the seed) until one
       is left, each in the middle of a data frame, then all plugged back in
     - masks follow every step, at most one episode per direction for each lane lost,
       traffic at every width, all lanes back with no episode
   * - ``standby`` (``+LANE``)
     - end A clears Lane_Start and AutoStart of one lane under traffic, holds it for
       5,000 cycles, then sets Lane_Start again
     - LANE_STATUS shows Disabled, then Active, the lane leaves and rejoins both masks, at
       most one episode per direction when it leaves, none when it rejoins
   * - ``lane_rejoin`` (``+LANES_OFF=mask``)
     - the lanes of the mask are held off at both ends from reset, the link carries
       traffic on the others, then the lanes are started
     - the lanes join both masks under traffic with no retry episode in the whole test
   * - ``align_empty`` (``+ALIGN_LANES=mask``)
     - the next ALIGN column from A is rewritten on the lanes of the mask into an ALIGN
       with an empty mask and a good CRC-8 (default every lane)
     - B does not adopt it: one episode from A to B, none back, STRIPE_ERR at B counts,
       both masks keep every lane and no lane leaves Active. The rewritten lanes must show
       no code or disparity error at B, which checks the rewrite itself
   * - ``dll_fresh``
     - traffic, drained, then a core reset of A. Each A to B lane is cut just before
       A's first non-INIT word would leave the cable, so A's link comes up on B's words
       while B's never does. The cable is restored after 2,000 cycles (up to four
       attempts until this case is reached)
     - A sent frames and B none in the cut window, PEER_RESET at B counts at the next
       link-up, the link comes up on every lane, traffic resumes and drains
   * - ``stuck_lane`` (``+DIRECTION``, ``+LANE``)
     - one lane receives all zeros with its clock running and no LOS, for 5,000 cycles
     - LANE_BUCKET_OVF counts at the receiving end, the lane leaves both masks, the link
       stays up and carries traffic, and the lane rejoins after the fault. The episodes
       are printed, not checked, because the lane delivers error words until its
       bucket overflows
   * - ``latency`` (``+PACKETS=n``)
     - every cable delay set to zero, single-beat packets of 1 to 8 bytes one at a time on
       a random VC, alternating direction, with 20 to 400 idle cycles between them
     - the worst case from the accepting edge of the ``tlast`` beat to the rise of
       ``tvalid`` at the far port, minus the configured cable delay, is at most 48 core
       cycles, and every packet gives a sample
   * - ``throughput``
     - all VCs saturated in both directions (packets of 256 to 2,048 bytes, sinks always
       ready)
     - payload bytes delivered at the far ports over 20,000 cycles, printed, and above
       zero and at most the line rate of 8 bytes a cycle
   * - ``throughput_100m``
     - the 100 m cable, first VC7 alone saturated from A to B, then every VC
     - as ``throughput``, for each of the two phases

The latency figure keeps the cable model's own output register and recovered clock
phase, under two cycles, because only the configured delay is subtracted. Latency and
payload are measured by ``dv/tb/sdl_tb_port_probe.sv``, one instance per direction, which
watches the ports only.

Not yet covered
~~~~~~~~~~~~~~~

- Error injection beyond single flips: bursts, flips aimed at a given word, lost
  NACKs, a second error during a resend and the design review cases.
- Multi-lane: a ppm offset between the lanes of one direction (every lane follows the
  sender's core clock), skew above 8 words, and a lane that fails during the link-up
  handshake.
- The arbiter's choice of each frame, the slot table and the bandwidth credit limits. The
  model predicts packet streams, not frame order.
- The retry, broadcast, slot and share targets are not measured. The latency target is
  measured by ``latency`` (see `Multi-lane tests`_).
- The reset port checks sample at clock edges only, from the third edge after power-up,
  because a register with an asynchronous reset takes its reset value only at the first
  clock edge when the reset is low from time zero.

Running
-------

The testbench needs these Verilator options besides the design and testbench file lists:
``--timing --assert --timescale 1ps/1fs --no-sched-zero-delay --x-initial unique``. The
file list ``dv/tb.f`` names files relative to ``dv/``, so it is passed with ``-F``. The
parameter ``BUILD_SMALL`` selects the build (1 for the small build, 0 for the large one).

.. code-block:: sh

   make test
   build/tb_small/Vsdl_tb_top +TEST=traffic +SEED=4
   dv/run_tests.sh build/tb_small/Vsdl_tb_top dv/tests/cases/small.list build/tb_small \
       dv/tests/cases/known_fail.list

``run_tests.sh`` prints one line per test and ends with ``N passed, N failed``. A test
named in ``dv/tests/cases/known_fail.list`` (name, or name and seed) is reported but does
not fail the run.

The reference model's self-check builds on its own:

.. code-block:: sh

   verilator --binary --timing --timescale 1ps/1fs dv/tb/sdl_tb_pkg.sv \
       dv/tb/sdl_tb_selftest.sv --top-module sdl_tb_selftest

Data link layer unit testbench
------------------------------

The unit testbench in ``dv/unit/dll/`` (top ``tb_sdl_dll``) runs two ends back to back.
Each end is an ``sdl_rtx`` and ``sdl_rrx`` pair, wired to each other as in ``sdl_codec``.
Everything around them is a model written from the specification:

- one word channel per direction in place of ``sdl_mlane`` and the lanes, with a fixed
  delay, random ``tx_ready`` backpressure, gaps and IDLE words on the receive side, and at a
  mask change the loss of the last beat and an abort ALIGN word in stream order;
- per end, the head words of each TX VC buffer with commit and rollback, a grant model that
  keeps to the rules of :doc:`mac` for its neighbours, an FCT source that announces the
  free space of its own receive side, a broadcast source, and a receive broadcast FIFO that
  pulses ``bc_exit``.

The parameter ``LARGE`` selects the build (0 for ``SDL_CFG_SMALL``, 1 for
``SDL_CFG_LARGE``).

Faults
~~~~~~

A fault is placed in a channel by frame kind and word position (start word, payload word
n or END of a data, broadcast, FCT or idle frame, or an ACK, NACK, FULL or ALIGN word). It
can be held back until the resend after the previous fault has started, that is, until
an ALIGN word and then an END have passed. A fault flips one bit of the word, marks it as
an error word with ``rx_err``, or drops it. A flip in a control word goes into its
parameter field, so the receiver sees a CRC error rather than a new word type. A fault can
also cover several words in a row.

Checks
~~~~~~

- Each VC's words are delivered exactly once and in order, broadcasts by their number and
  FCTs by VC and multiplier.
- After each fault the test waits for the retry to settle and compares the episodes at the
  receiver (``ev.ev_episode``) with the faults injected, and at the end of each case every
  receiver episode must match one transmitter episode at the far end.
- The transmit stream is checked on its way into the channel: framing and nesting, CRC-16
  and CRC-8 recomputed by the testbench, contiguous ``tx_valid``, a beat held unchanged
  until taken, and no data frame waiting more than 32 cycles with ``tx_ready`` high.
- Every taken grant is reported by ``frame_done`` and ``refund`` that add up to its length,
  ``txb_commit`` equals ``frame_done``, and no take exceeds the words shown or meets a
  rollback of its VC.
- No word arrives beyond the credit announced by FCTs, a receive FIFO never holds more than
  4 broadcasts, and an end never takes more than 4 broadcasts beyond the far end's exits.
- In a case without errors every broadcast arrives with ``delayed`` clear.
- At the end of a case both data retry buffers are empty (``retry_free_words`` back to the
  buffer size).

After a DLL reset, words whose frame END was sent but not delivered, and broadcasts that
were taken but not delivered, are counted as lost, as the peer reset rules allow. Every
other loss is an error.

Cases
~~~~~

The list is ``dv/unit/dll/dll.list``, one case name and seed a line. Each case has a cycle
watchdog of 400,000 cycles and waits up to 30,000 cycles for each fault to find its word.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks
   * - ``clean``
     - traffic on all VCs both ways, broadcasts and FCTs, backpressure
     - all delivered, no episode, no broadcast delayed
   * - ``positions_data``
     - one fault at each word of a 64-word data frame (SDF, 64 payload words, END), flips
       and error words alternately, in both directions
     - one episode per fault, all delivered
   * - ``positions_bc``, ``positions_fct``, ``positions_idle``
     - the same for each word of broadcast, FCT and idle frames
     - as above
   * - ``control_words``
     - ACK, NACK and FULL words flipped or made error words, on a long channel that fills
       the retry buffer so that FULL is sent
     - one episode at the end that receives the word
   * - ``lost_nack``
     - an error, and the NACK that answers it dropped once or twice
     - one episode, NACK repeated, all delivered
   * - ``second_error``
     - an error, then a second one in the resend after its first frame
     - two episodes
   * - ``burst``
     - 8 error words in a frame, 10 flipped words across two frames, 4 words dropped, 12
       error words on any words
     - one episode each
   * - ``bc_burst``
     - broadcasts back to back both ways, flips in each of their words, then an error in
       the B resend burst that follows a data error
     - one episode per fault, two for the burst case
   * - ``bc_stall``
     - the broadcast sink of end B stopped for 4,000 cycles
     - the FIFO fills to the B window and no further, end A takes no more, nothing lost
   * - ``trailing_ack``
     - model case RM-1: end A sends and stops, every ACK back to it is dropped for 200
       cycles
     - FULL sent, retry buffer empties, no episode
   * - ``grant_length``
     - model case RM-2: one VC, words written in bursts of 1 to 100 with pauses
     - no frame stalls, every frame reported with its length
   * - ``max_frames``
     - model case RM-3: full rate, no backpressure, frame lengths 64 and 1 in a fixed
       pattern
     - all delivered, holding buffer assertions quiet
   * - ``abort_lost``
     - model case RM-4: mask change in the middle of a first transmission, with the abort
       ALIGN made an error word, or dropped together with the next start word
     - one episode, nothing delivered twice or spliced
   * - ``mask_change``
     - twelve mask changes, most in the middle of data frames
     - no episode, nothing lost or delivered twice
   * - ``dll_reset``
     - three link outages with a DLL reset at both ends, in traffic
     - only the losses above, traffic resumes, no episode
   * - ``lost_frame``
     - a whole 8-word data frame dropped on a nearly idle link
     - one episode, found by the next idle frame or start word
   * - ``retry_timing``
     - isolated errors with no backpressure
     - error word at ``sdl_rrx`` to NACK on ``tx_words`` of the same end within 2 cycles,
       ``nack_rx`` at ``sdl_rtx`` to the ALIGN word of the resend on ``tx_words`` within 3
       cycles

Every case prints the retry timing it saw, and ``+TRACE`` prints each word entering a
channel and every event of the two units.

Running
~~~~~~~

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl \
       -F rtl/sdl.f -F dv/unit/dll/dll_tb.f --top-module tb_sdl_dll -Mdir build/tb_dll
   dv/run_tests.sh build/tb_dll/Vtb_sdl_dll dv/unit/dll/dll.list build/tb_dll

Adding ``-GLARGE=1`` builds the large set. Without ``+TEST`` the binary runs every case of
``dv/unit/dll/dll.list`` (or of ``+LIST=file``) in one process and ends with
``N passed, N failed``. An assertion in the design stops that process, so the per-case run
is the one to use when the design fails.
