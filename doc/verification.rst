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
     - the two codecs, clocks and resets, all models and the checks that span both ends
   * - ``dv/tests/*_tests.svh``
     - the tests, one file per group (link, retry, lane, QoS, management), included in
       the top and selected with ``+TEST=name`` and seeded with ``+SEED=n``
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
     - APB4 read and write tasks with a ``pslverr`` check and a ``pready`` time-out, and
       the response rules of the APB port checked in every cycle
   * - ``dv/tb/sdl_tb_scoreboard.sv``
     - reference model and scoreboard for one direction
   * - ``dv/tb/sdl_tb_lane_monitor.sv``, ``dv/tb/sdl_tb_link_monitor.sv``
     - passive decoders of the transmit symbols of one lane and of one codec's frames,
       with the spacing of NACK words checked in every test
   * - ``dv/tb/sdl_tb_selftest.sv``
     - a separate top that feeds faulty streams to the reference model and checks that
       each fault is reported

Every model draws its random numbers from its own generator, seeded from the test seed
and a fixed salt, so a run repeats exactly for a given seed.

Cable model
~~~~~~~~~~~

The cable carries ``tx_data`` and ``tx_en`` of one codec to the other codec's
``rx_data`` after a set number of transmit clock cycles. The 100 m cable is 156 cycles
each way. By default the recovered ``rx_clk`` is the sender's core clock delayed by a set
phase, because a PHY's clock recovery follows the far transmitter. A ppm offset set on the
two core clocks is then the offset that each elastic buffer sees, and every lane of one
direction runs at the same rate.

A cable can instead run its lane on a clock of its own (``cable_own_clock`` and
``cable_lane_ppm`` in ``sdl_tb_top``, read at the first transmit edge), as a retiming
repeater in the cable would:

- The lane clock has a period of 3,200 ps x (1 - ppm x 1e-6), the same rule as the core
  clocks, so a positive offset is a faster clock. It starts one phase after the first
  transmit edge and drives ``rx_clk``, which keeps the phase, ``stop_clock`` and loss of
  signal behaviour of the default clock.
- Beats enter the cable's buffer on the sender's clock and leave on the lane clock. The
  buffer holds its fill near the set delay (at least 4 beats). When a CC word passes and
  the fill is off by more than one word (2 beats), the whole word, both beats, is deleted
  or sent twice. Beats without ``tx_en`` carry no signal and are deleted or repeated one
  at a time.
- A deleted or repeated CC word changes the running disparity, so from the first change on
  every symbol of the lane is encoded again at the cable's own running disparity, as for a
  rewritten control word.
- The cable counts the CC words deleted and repeated (``cable_cc_deleted``,
  ``cable_cc_repeated``) and the beats without signal, and measures the mean period of
  its recovered clock (``cable_lane_period``).
- Every beat that leaves the buffer is decoded again at its own running disparity. A
  symbol that is not valid code there, or a buffer that runs dry, is a testbench error,
  because either would be a fault of the retiming and not of the design.

The elastic buffer is used only with a lane clock of its own. Aimed flips (`Aiming a
flip`_) count on a fixed cable delay, so they need the default clock.

The model also has:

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

Tests that set ``mlane_reset_check`` (today ``clean_counters``) also check the outputs of
the ``u_mlane`` instance of each codec at the same edges, against the reset values of
:doc:`mlane`. While ``rst_n`` is low, ``tx_ready``, ``rx_valid``, ``mask_change``,
``link_up``, ``dll_reset``, ``dll_reset_next`` and ``link_restart`` must be low, every
``lane_tx_word`` must be IDLE, both masks in ``stat`` must be empty with the DLL-fresh flag
set, and no event of ``stat`` may pulse. These outputs reach no port of the codec, so the ports alone cannot
show them.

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
   * - ``traffic_short``
     - from random register values (``+verilator+rand+reset+2``), 3,000 cycles of packets
       up to 64 bytes on every VC in both directions with broadcasts, short enough for
       the gate-level run (`Gate-level simulation`_)
     - LINK_STATUS and LANE_STATUS show the link up, every packet and broadcast delivered
       once, in order, intact, and at least one packet on each VC and one broadcast in each
       direction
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
   * - ``clean_counters`` (large build only)
     - traffic and broadcasts both ways with no fault, then a 40-cycle core reset of end A,
       more traffic and a drain
     - STRIPE_ERR, ALIGN_ERR and CODE_ERR read zero at both ends after power-up and at
       end A after its reset, no retry episode before the reset, and the multi-lane layer
       checked in reset as described above
   * - ``flips``
     - traffic with 24 single bit flips, 2,500 cycles apart, alternating between the
       directions, each on a random lane and bit
     - nothing lost or duplicated, every flip placed, and each direction has exactly as
       many retry episodes as bit flips

A test that fails is listed in ``dv/tests/cases/known_fail.list`` (``known_fail_large.list``
for the large build) with its reason. On the present RTL both lists are empty.

Multi-lane tests
~~~~~~~~~~~~~~~~

These tests are in ``dv/tests/lane_tests.svh`` and run in the large build (4 lanes, 8 VCs)
from ``dv/tests/cases/large.list``. ``traffic_mixed``, ``align_empty``, ``dll_fresh``,
``dll_fresh_outage``, ``lane_ppm`` and ``init_cut`` also run in the small build. Every VC
and both broadcast ports stay under the reference model, so each test also checks that
nothing is lost, duplicated or reordered, and the wire monitors keep checking both
transmit streams.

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
   * - ``dll_fresh_outage``
     - traffic, then a 300-cycle core reset of A, with 8-cycle cables. Each A to B lane is
       held at zeros from just before A's first non-INIT word reaches B until A has closed
       a frame. Lane 0 is then released, so B's link comes up on it alone, and both
       directions of the cable drop a searched number of cycles later. The search takes up
       to twelve attempts, each with its own reset of A, until the drop takes every lane
       of B down after B's first link word and before its first END. The cable is restored
       after 2,000 cycles
     - A's DLL_FRESH still reads 1 in the outage and B's reads 0. PEER_RESET at B counts
       once at its link-up after the reset of A and once at the link-up after the outage,
       and A's does not count. After the outage there is no retry episode, traffic
       resumes and drains with nothing lost, and A's DLL_FRESH reads 0
   * - ``dll_fresh_outage_full_mask``
     - as ``dll_fresh_outage``, but every A to B lane is released at once, so B's link
       comes up with every lane in its mask. The first eight attempts count only a drop
       that takes every lane of B down after B's first link word and before its first
       END, and the last four also count a drop that finds B's first END still in the B to
       A cable, which loses it
     - B's ALIGN mask names every lane at its first link word, and the checks of
       ``dll_fresh_outage`` follow. Large build only, because with one lane this is
       ``dll_fresh_outage``
   * - ``stuck_lane`` (``+DIRECTION``, ``+LANE``)
     - one lane receives all zeros with its clock running and no LOS, for 5,000 cycles
     - LANE_BUCKET_OVF counts at the receiving end, the lane leaves both masks, the link
       stays up and carries traffic, and the lane rejoins after the fault. The episodes
       are printed, not checked, because the lane delivers error words until its
       bucket overflows
   * - ``lane_loss_take`` (``+ROUNDS``, 48 unless set, ``+CABLE``, 2 cycles unless set)
     - a short cable, only VC0 of end A sending, saturated with 600-byte packets, and no
       data from B, so A's frames have 64 words and the frames ahead of the one in
       progress are acknowledged. In each round a random lane from B to A fails by loss of
       signal or by constant zeros (alternating) at a delay of 0 to 40 cycles after a VC0
       SDF on A's wire, so A's mask change meets VC0 frames at every offset. The lane then
       rejoins
     - nothing lost, duplicated or reordered, both masks follow each loss and rejoin, and
       the count of end A's VC0 rollbacks followed by the SDF of the next VC0 frame within
       eight cycles is above zero. These are seen on the ports between ``sdl_rtx`` and
       ``sdl_vcb`` (``txb_rollback_valid``, ``grant``, ``grant_take``). A take from the VC
       being rolled back in the rollback cycle fails every test that runs
   * - ``nack_mask_change`` (``+ROUNDS``, 40 unless set)
     - light traffic of short packets both ways. In each round an error from B to A puts
       A's receiver in a retry episode while every NACK of A is rewritten on the cable
       into a NACK of B's own polarity, which B ignores, so A repeats its NACK at each
       old-polarity END from B. A random lane from A to B then loses its signal at B, so B
       and then A drop it from their masks while B's stream still reaches A. After 600
       cycles A's NACKs reach B again and the lane rejoins
     - at least 16 words between two NACK words of A on its lanes, counted on the lanes
       of its transmit mask, and NACK repeats with a mask change within 32 words after
       the first of them counted above zero. The spacing check is in the wire monitor and
       runs in every test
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
   * - ``lane_ppm`` (``+PPM_A``, ``+PPM_B``, ``+LANE_PPM``, ``+RUN_CYCLES``)
     - core clocks at +60 and -60 ppm and every cable on a lane clock of its own (see
       `Lane clock tests`_), with traffic on every VC, sinks ready 60 % to 95 % of the
       time and broadcasts, long enough for every cable to drift 7 beats
     - nothing lost, duplicated or reordered, no retry episode, no lane leaves Active and
       no bucket overflow or loss of signal is counted, and the lane clock checks below
       with at least two CC words moved on every cable
   * - ``lane_ppm_loss`` (``+DIRECTION``, ``+LANE``)
     - the lane clocks of ``lane_ppm``, then ``lane_loss`` with loss of signal
     - as ``lane_loss``, and the lane clock checks below
   * - ``init_cut`` (``+FAULT``, ``+DIRECTION``, ``+LANE``, ``+INIT``, ``+CUT_CYCLES``)
     - one lane's cable is cut when the sending end first puts INIT1, INIT2 or INIT3
       (``+INIT=1`` to ``3``) on it after power-up, by loss of signal or by a pull with the
       clock stopped, held for 20,000 cycles with traffic, then restored
     - the link comes up on the other lanes and carries traffic while the lane stays out
       of both masks, and the lane joins both masks after the cable is back. With one
       lane (small build) no frame is sent while the cable is cut and the link comes up
       after. No retry episode in the whole test

``dll_fresh_outage_full_mask`` checks the outage of ``dll_fresh_outage`` with every lane
in B's mask. We had expected B's first start word and that frame's END to leave in one
column then, so that no drop could fall between them. In runs with seeds 72 and 1 to 4
that held in every attempt whose first frame from B was an idle frame. With seed 72 (run
with ``+RETRY_TRACE``) the counted attempt is the sixth. B sent a NACK and then the start
word of an FCT frame, and the drop took B's lanes down before that frame's END, as in
``dll_fresh_outage``. With seeds 1 to 4 the drop also took B's lanes down before its first
END, by the eleventh attempt at the latest, so the attempts that also count an END lost in
the cable were not needed.

The latency figure keeps the cable model's own output register and recovered clock
phase, under two cycles, because only the configured delay is subtracted. Latency and
payload are measured by ``dv/tb/sdl_tb_port_probe.sv``, one instance per direction, which
watches the ports only.

Lane clock tests
~~~~~~~~~~~~~~~~

``lane_ppm`` and ``lane_ppm_loss`` put every cable on a lane clock of its own. In the
large build the core clocks are at +60 ppm (A) and -60 ppm (B) and the lanes are at these
offsets:

.. list-table::
   :header-rows: 1

   * - Cable
     - Lane 0
     - Lane 1
     - Lane 2
     - Lane 3
   * - A to B, ppm
     - -40
     - -100
     - -20
     - -75
   * - B to A, ppm
     - +75
     - +20
     - +100
     - +40

Every cable is then at least 80 ppm from its sender's clock. The A to B cables are slower
than their sender and delete CC words, and the B to A cables are faster and repeat them.
The lanes of each direction are on both sides of the receiving core clock (from -40 to
+40 ppm against it), so the receiving elastic buffers of one end both delete and insert,
each at its own rate. In the small build the lane is at -100 ppm from A to B and +100 ppm
from B to A in seed 80, and the other way round with the core offsets swapped in seed 81,
so the lane clock sees both offsets in each direction.

After the traffic has drained, each cable is checked against its offsets alone:

- The measured mean period of the recovered clock is within 0.005 ps of
  3,200 ps x (1 - ppm x 1e-6).
- The drift expected from the two offsets over the cable's running time, in beats, is
  made up by the cable: twice the repeated CC words minus twice the deleted ones, plus the
  beats without signal repeated minus those deleted, is within 4 beats of it. No CC word
  moves against the drift.
- In ``lane_ppm`` every cable has moved at least two CC words. The run length is 7 beats
  of drift on the slowest cable (87,500 cycles at 80 ppm in the large build, 43,750 at
  160 ppm in the small build), because the first change needs 3 beats of error and each
  later one 2 more. This makes ``lane_ppm`` the longest lane test in the large build. In
  the ``.ci/run`` of commit ``c69338c`` it took 40 s in the large build and 4 s in the
  small build, on the coverage binaries.

Not yet covered
~~~~~~~~~~~~~~~

- Multi-lane: skew above 8 words.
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
not fail the run. The binaries carry coverage, so a run by hand writes ``coverage.dat`` in
the current folder unless ``+verilator+coverage+file+`` names another file, and
``run_tests.sh`` gives each test its own file in the folder named by ``COVERAGE_DIR``.

The reference model's self-check builds on its own:

.. code-block:: sh

   verilator --binary --timing --timescale 1ps/1fs dv/tb/sdl_tb_pkg.sv \
       dv/tb/sdl_tb_selftest.sv --top-module sdl_tb_selftest

Retry layer at the top level
----------------------------

These tests put errors on the cable between the two codecs and check the retry layer from
the outside. They run in both builds except the two target tests and
``bc_latency_window``, which run in the large build only, because the targets are the
large build's.

Aiming a flip
~~~~~~~~~~~~~

A test arms the link monitor of the sending end with a word kind and position (start word,
payload word n or END of a data, broadcast, FCT or idle frame, an ACK, NACK, FULL, CC,
ALIGN or IDLE word, optionally only inside a resent frame). The monitor marks the first
word that matches, and the testbench then schedules the flip with the cable's
``flip_burst`` for the receive cycle that carries that word, from the cable delay, the
receive bit offset and the character and bit chosen. A flip can cover one character bit,
a burst of adjacent line bits, or the same column word on every lane.

A receive-side check (``sdl_tb_flip_check``, one per lane and direction) rebuilds the line
bits from ``rx_data`` and the bit offset, and compares them with the bits that the sender
put on ``tx_data``. Every flip must show up as exactly the chosen bits inverted, or the test
fails. The same check measures the one-way time of a lane, from the transmit edge that
takes a cycle to the receive edge at which the far codec samples its first bit.

A test can also replace the aimed word by a word of its own (``aim_replace`` and
``aim_word`` in ``sdl_tb_top``). The testbench keeps the running disparity of each lane's
transmit symbols, encodes the new word at the disparity in front of the old one, and moves
character 2 to the next value until the disparity after the word is the one after the old
word, so every later symbol stays valid code and no lane counts a code or disparity error.
The flips are the difference of the two words in line bits, placed and checked like any
other flip. A hit where the new word would form a comma anywhere but at its own K28.7 is
not used, and the target is armed again. An ACK word can be aimed at only outside every
frame (``aim_outside_frames``).

Polarity swap
~~~~~~~~~~~~~

The sending end changes polarity only on a NACK of the other polarity, and words arrive in
order, so every frame of the old polarity reaches the far end before the first frame of the
new one, which ends the episode there. A far end that nests a broadcast of the new
polarity inside an FCT frame of the old one ends the episode before that frame closes, but
the frame is then stale and dropped (:doc:`specification`, "Frames"). A good frame of the
other polarity outside an episode therefore takes an error that the CRC-16 does not find,
and we make one on the cable. A block in ``sdl_tb_top`` decodes ``tx_data`` of every lane of one
direction a quarter cycle after each edge, as the credit boost below does, and uses the
rewrite controls of the lane that carries each word. The next SIF or SFCT gets its
polarity bit inverted, and the END that closes the frame gets the CRC-16 of the new
parameter field. The wire monitor still sees the frame as it was sent.

Checks
~~~~~~

- Every packet and broadcast arrives once and in order (the scoreboards), and the wire
  checks of the link monitors hold throughout.
- A flip on the cable from end X is answered by the far end's NACK, so X's transmit stream
  changes polarity once. After each error we wait for the expected episodes and then for a
  quiet time of about two round trips plus six frame times, and the counts of polarity
  changes on both streams must be exactly as expected. At the end the totals must match the
  errors placed.
- The retry tests set BUCKET.LEAK to 16 good words at both ends. They place an error every
  thousand-odd cycles, and with the reset value of 1024 about eight isolated errors in a few
  thousand words take a lane down, which is specified behaviour and not a retry episode.
  At the end no lane may show a bucket overflow or a loss of signal (LANE_BUCKET_OVF and
  LANE_LOS read over APB).
- When a lane that carried link words stops in the middle of a frame, the link monitor
  expects the abort ALIGN of the mask change in place of that column and closes the open
  frames only on its abort flag, so a column with a hole in it is reported as a framing
  fault.
- The link monitor also faults a broadcast frame placed inside an FCT frame, besides the
  idle frame check it had.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``retry_data_positions``
     - one flip in each word of a data frame, the start word and END in each character
       and payload words 1 to 64 with the character rotating, alternating directions,
       traffic with packets up to 1,000 bytes
     - one episode per flip, nothing lost
   * - ``retry_bc_positions``, ``retry_fct_positions``, ``retry_idle_positions``
     - one flip in each character of each word of broadcast, FCT and idle frames
     - as above
   * - ``retry_control_words``
     - flips in each character of ACK, FULL, CC and ALIGN words, and in the large build
       also of CC and ALIGN on all four lanes at once and of IDLE fill words
     - as above (DR-1, DR-6)
   * - ``retry_lost_nack``
     - an error from A to B, then B's NACK damaged in each character in turn, and in a
       fifth round the repeated NACK damaged as well
     - one episode in each direction per round, B sends at least two NACK words (three in
       the fifth round)
   * - ``retry_second_error``
     - an error, then a second one in the start word, a payload word or END of a resent
       frame, 100 m cable
     - two episodes per round, nothing lost
   * - ``retry_bursts``
     - bursts of 2 to 40 adjacent line bits starting in payload words, start words and
       END words
     - one episode per burst
   * - ``retry_idle_link``
     - 24 single flips at random bits of an idle link, alternating directions
     - one episode per flip
   * - ``bc_back_to_back``
     - broadcasts as fast as the ports take them, flips in each character of their words,
       then errors in the B resend burst that follows a data error, aimed at a resent
       broadcast that the far end had not accepted
     - one episode per flip, two per resend round, at least eight resend rounds placed,
       at least 200 broadcasts each way (DR-8)
   * - ``bc_stall``
     - B's broadcast sink stopped for 4,000 cycles while A offers broadcasts every cycle
     - A's port refuses for at least 3,000 of those cycles and never runs more than the B
       window plus its transmit register (5) ahead of B's deliveries, nothing lost, no
       episode (DR-2)
   * - ``bc_stall_peer_reset``
     - B's sink stopped with at least four of A's broadcasts waiting, then a core reset of
       A, then new broadcasts from A with the sink still stopped
     - A accepts at least 4 and at most 5 new broadcasts, and every new broadcast arrives
       once the sink runs again (R2-3)
   * - ``bc_idle``
     - broadcasts at random times on a link without data traffic for 60,000 cycles
     - no retry episode, no broadcast inside an idle or FCT frame, at least 500
       broadcasts each way (R2-5)
   * - ``retry_reset_a``, ``retry_reset_b``
     - an error from A to B, and a core reset of A or of B as B's NACK goes out
     - only the losses of a peer reset, PEER_RESET set in IRQ_STATUS at the other end, no
       episode after the link is back, at least 10 packets each way after the reset
   * - ``retry_full_reconnect``
     - mixed frame lengths from A to B at full rate over the 100 m cable, the B to A cable
       pulled for 3,000 cycles and plugged back
     - nothing lost or duplicated, FULL and resent data frames on A's wire after the
       reconnect, traffic resumes (DR-9)
   * - ``retry_unknown_cw``
     - a K28.7 word with the type character D21.0, which has non-zero disparity and is not
       in the control-word table, in place of payload word 1 to 8 of a data frame under
       full traffic, then in place of an ACK word outside every frame on a quiet link, in
       each direction
     - per word one episode in its direction and none in the other, CODE_ERR and RETRY_RX
       at the receiving end and RETRY_TX at the sending end rise by one, NACK_TX there and
       NACK_RX at the sending end by at least one, every other counter of the two ends
       among CRC_ERR, SEQ_ERR, FRAME_ERR, CODE_ERR, STRIPE_ERR, NACK_TX, NACK_RX, RETRY_TX,
       RETRY_RX and the lane code and disparity counters stays, nothing lost
   * - ``retry_cw_k_flags``
     - as ``retry_unknown_cw``, with an ACK type character and a FILL (K27.7) in character
       3 of the word
     - as ``retry_unknown_cw``, because such a word is not a control word and the
       multi-lane layer passes it on as an error word (:doc:`specification`, section Retry)
   * - ``retry_other_polarity``
     - an idle frame, then an FCT frame, then an idle frame given the other polarity on
       the cable (`Polarity swap`_), in each direction, on a lightly loaded link without
       broadcasts
     - as ``retry_unknown_cw``, with SEQ_ERR in place of CODE_ERR
   * - ``retry_target``
     - see below
     - retry target (DR-7), also for ALIGN and CC words (DR-1, DR-6)
   * - ``bc_latency``, ``bc_latency_window``
     - see below
     - broadcast target (DR-4)

``retry_cw_k_flags`` first expected a framing error, because :doc:`mlane` named only an
unknown type character among the control words it turns into error words, and
:doc:`rrx` counts K flags on characters 1 to 3 as a framing error. It failed in both
builds with a code error instead. The multi-lane layer takes a control word to be K28.7
with K flags on character 0 alone and a type character from the table, and
:doc:`registers` names no such word among the framing errors. We kept that
classification and completed :doc:`specification` (section Retry) and :doc:`mlane` to
state it. The test now expects a code error, and :doc:`rrx` still describes ``sdl_rrx``
alone, which the data link layer case ``unknown_cw`` checks.

Targets
~~~~~~~

Both targets are measured on the wire and at the ports, in the large build.

- Retry (``retry_target``): 100 m cable (156 cycles each way), one single-bit error in
  each position of a maximum data frame from A to B (start word, 64 payload words, END),
  and in each character of an ALIGN and of a CC word placed inside such a frame, on one
  lane and on every lane.
  The round trip is the one the specification defines, the sum of the two one-way times
  from an ``sdl_rtx`` output to the far ``sdl_rrx`` input. ``sdl_tb_link_probe`` measures
  them in the same run, while traffic flows, from data and FCT start words matched by
  their parameters, and the shortest time seen in each direction is used. The corrupted
  frame's END is found at A's ``sdl_rtx`` output as the last END with its CRC field sent
  no later than the END's own edge at A's PHY, because a later frame (an FCT frame resent
  in the same episode, for example) can carry the same field. Its arrival at B's
  ``sdl_rrx`` is taken as that time plus the one-way time. We time the beat at B's VC port
  that completes the resent copy against the round trip plus 33 plus 64 cycles.
  Packets of 1,023 bytes keep the maximum frames on beat boundaries, and only frames whose
  last word completes a beat are measured, because a beat shared with the next frame of
  the VC leaves the port only when that frame arrives.
- Broadcast (``bc_latency``): from acceptance at the broadcast port to the clock edge at
  which the PHY takes the first half of its SBF, against 33 + 16 cycles. In normal traffic
  the broadcasts are offered one at a time, 120 to 300 cycles apart, so the B window never
  fills. In the retry phase, 40 rounds each provoke a NACK and offer four broadcasts at A
  timed to arrive about when the NACK does, with a varying lead. At least one round must
  have the resend cut a maximum frame after 48 or more payload words with four broadcasts
  unacknowledged. A sends on VC1 to VC7 alone in this phase, saturated at one priority.
  VC0 is left off because at its top priority a saturated VC0 runs at the far end's
  credit, and its frames are then only as long as the credit that has come back since the
  last one, so few of A's frames reach 64 words. Each round prints one line with the
  aimed word, the lead, the payload words of the aborted frame and the broadcasts
  unacknowledged.
- ``bc_latency_window`` offers broadcasts as fast as the ports take them over the 100 m
  cable, so the B window is full most of the time, and holds every accepted broadcast to
  the same limit.

.. list-table::
   :header-rows: 1

   * - Figure (large build)
     - Measured
     - Limit
     - Make target
   * - Retry, worst of the 66 frame positions
     - 437 cycles after the END, error in payload word 64
     - 456 (359 + 33 + 64)
     - ``make test-large``
   * - Retry, worst of the 16 ALIGN and CC positions
     - 436 cycles
     - 456
     - ``make test-large``
   * - Broadcast, normal traffic
     - 13 cycles
     - 49
     - ``make test-large``
   * - Broadcast, during a retry
     - 18 cycles
     - 49
     - ``make test-large``
   * - Broadcast, B window full
     - 14 cycles
     - 49
     - ``make test-large``

The figures are from the ``.ci/run`` of commit ``e32c688``, whose RTL is that of
``bb579bc``, each test with its seed from the list of ``make test-large``, and
``retry_target`` measured all 82 retry positions. Every position is within its limit. The
retry latency grows with the position of the error by about one frame time, because a
later error sends the NACK later. With the B window full the port refuses further
broadcasts, so an accepted broadcast never waits for an ACK.

Limits of these tests
~~~~~~~~~~~~~~~~~~~~~

- A flip is aimed only at the first word of the chosen kind after the test arms the
  monitor, so which frame of the traffic is hit is left to the traffic.
- A resent broadcast that the far end already holds is dropped as a duplicate, and an
  error in it falls into the first episode. ``bc_back_to_back`` therefore aims its second
  error only at resent broadcasts numbered after the last one the far end had accepted.
- With one lane the word stream has no gaps, so IDLE fill words, CC and ALIGN on all lanes
  are aimed at in the large build only.
- ``retry_control_words`` checks the episode and delivery after a flip in an ALIGN or CC
  word on the 40-cycle cable. The delivery time after such a flip is measured by
  ``retry_target`` only, for words inside a maximum frame.

Registers, counters, interrupts and resets
------------------------------------------

These tests drive the APB port of each codec and compare what the registers show with a
register model and with the monitors on the line. They are in ``dv/tests/mgmt_tests.svh``
and run in both builds unless the table names one.

Register model
~~~~~~~~~~~~~~

``dv/tb/sdl_tb_reg_pkg.sv`` holds the register map of :doc:`registers` for a given
number of lanes, datapath words and VCs. Each register has its offset, access type (RO,
RW, W1C or counter), reset value, writable bits and defined bits, and a flag for registers
that the hardware changes. The model keeps the value written to each RW register, with
byte strobes applied, and every address it does not list is unmapped. It is written from
the register tables alone. The offsets, field masks and state values of
``sw/sdl_lnk_regs.h`` agree with it.

The APB master (``dv/tb/sdl_tb_apb_master.sv``) takes a byte strobe on writes and records
the wait states of each access. A test can set the ``PPROT`` value that it drives with
every transfer (zero otherwise). Outside reset every access of these tests must complete in
its first access cycle.

The master also checks the response rules of :doc:`interface` ("APB port") at the falling
edge of every cycle, in every top-level test and from the start of the simulation. It
reports ``prdata`` other than zero in any cycle that is not the last access cycle of a read
(wait states included), and ``pslverr`` high in any cycle that is not the last access cycle
of a transfer. Its ``read`` and ``write`` tasks leave one idle cycle between transfers.
A test can also queue a batch of transfers, which the master drives back to back as APB4
allows: the setup phase of each transfer is the cycle after the last access cycle of the
one before, with ``psel`` held high. The response rules, the ``pslverr`` expectation and
the wait-state record apply to every transfer of a batch. The master also counts the
cycles with ``psel`` low inside a batch, and ``apb_back_to_back`` requires none, so a read
right behind a write is driven at the top level. The slot table read port that such a
read relies on is also checked in the ``sdl_mac`` unit testbench (see :doc:`mac`).

Forged credit and frame starts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``credit_violation`` test needs a far end that breaks the credit rule. A block in
``dv/tb/sdl_tb_top.sv`` watches ``tx_data`` of lane 0 in one direction with its own 8b/10b
decoder, a quarter cycle after each edge, and uses the cable's rewrite controls on the next
SFCT of a chosen VC. Its parameters become those of another VC with a chosen multiplier,
and the END that follows gets the CRC-16 of the new parameters, so the receiving end takes
the forged FCT as a good frame. The wire monitor still sees the FCT as it was sent.

The same block counts the SDF words of each VC on each transmit stream, with the cycle of
the latest one, for the slot mask test.

Wire counts
~~~~~~~~~~~

Counters are compared on a quiet link, after the sources have stopped and every packet
has been delivered. The link monitors give the words that each codec put on its own
transmit stream. ``dv/tb/sdl_tb_ack_monitor.sv`` adds the ACK and NACK numbers of one
stream with the cycle in which each was sent. The cables give the bit flips they placed,
per lane and direction. A counter is checked exactly where the wire shows each event, and
within a bound where one flip can cause a varying number of events. In the table, f is
the number of flips into the end that owns the counter (f out for those of the far
direction).

.. list-table::
   :header-rows: 1

   * - Counter
     - Expected
   * - ``NACK_TX``, ``FULL_TX``
     - NACK and FULL words on our own transmit stream
   * - ``NACK_RX``, ``FULL_RX``
     - those words on the far stream, less at most f that a flip hit
   * - ``RETRY_RX``
     - f, one episode per error
   * - ``RETRY_TX``
     - f out, and equal to the polarity changes on our own stream
   * - ``FRAMES_RESENT``
     - data and FCT frames on our own stream whose END closes a number that an earlier
       END already closed, by the rule of :doc:`registers`
   * - ``FRAMES_OK``
     - data, FCT and broadcast frames sent for the first time on the far stream. In the
       large build a broadcast END and another END can share a beat and give one pulse,
       so the count may be lower by up to the number of broadcasts.
   * - ``VC_CREDIT(v)``
     - credit of the far end's first FCT transmissions for VC v, less the payload words of
       our first transmissions on VC v
   * - ``LANE_CODE_ERR(l)`` + ``LANE_DISP_ERR(l)``
     - f(l) to 4 f(l). A flip gives a code error, a disparity error at a later character,
       or both, so one or two error words, and a word can be in both counters.
   * - ``CODE_ERR``
     - f to 4 f, because every flip reaches the data link layer as an error word
   * - ``CRC_ERR``, ``STRIPE_ERR``
     - 0 to 2 f
   * - ``SEQ_ERR``, ``ALIGN_ERR``
     - 0 to f
   * - ``FRAME_ERR``
     - 0 to 66 f, because a start word lost to a flip makes each payload word and the END
       a framing error
   * - ``PEER_RESET``
     - the link-ups at which the far end was fresh. The first link-up after power-up is
       one of them, because both ends send the DLL-fresh flag in INIT3.
   * - ``FRAMES_LOST``
     - after a core reset of the far end, from the D and B numbers of our last frames on
       the wire less the far end's ACK and NACK numbers sent before the reset (lower
       bound). The upper bound takes only the ACKs sent at least the cable delay plus
       100 cycles before the reset, and adds one data frame cut in flight and a full B
       window numbered but not yet sent.
   * - ``BC_LOST``
     - 0 to 5 per peer reset (the receive broadcast FIFO)
   * - ``LANE_BUCKET_OVF``, ``LANE_LOS``, ``CREDIT_VIOL``
     - 0 unless the test provokes them

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``registers``
     - one APB read at each end with its setup phase in reset, then with the lanes
       stopped: every register read after reset, ones written to every RO register and
       counter, four patterns and each byte strobe alone into every RW register, a read
       and a write of ones at every unmapped word and at seven unaligned addresses, and
       the slot with the timer stopped, on 70 ``slot_tick`` pulses and on a 40-cycle
       period; then the lanes started and light traffic
     - PREADY low in reset and the reads in reset return reset values; every register
       at its reset value in ClearLine; RO registers unchanged, counters cleared, RW
       registers as the model, reserved bits zero; PSLVERR on every unmapped or unaligned
       address and no register changed by those writes; the slot moves by exactly the
       ticks and 19 to 21 times in 20 periods; LINK_STATUS, LANE_STATUS and IRQ_STATUS
       after link-up; counters against the wire
   * - ``counters``
     - traffic and broadcasts both ways with 12 single flips, 2,500 cycles apart,
       alternating between directions, each on a random lane (bucket leak 16 so that no
       lane drops)
     - every counter of both ends against the wire as in the table above, the RETRY
       interrupt bit, then each counter cleared by a write with a different strobe
   * - ``interrupts``
     - link-up; VC1 of end a alone saturated with bandwidth limits of -1,024 and 1,024
       and an under-use time of 200; one flip; a 200-cycle receive reset of every lane
       of end b at once; a 40-cycle core reset of end b in traffic
     - for each source set (LINK_UP, OVERUSE of VC1 only, UNDERUSE of every other VC,
       RETRY at both ends, LANE_FAULT at end b, LINK_DOWN and LINK_UP at both ends,
       PEER_RESET and FRAMES_LOST at end a): a write of zeros keeps the bit, ``irq``
       rises exactly two cycles after the access phase that enables it and falls two
       cycles after the one that masks or clears it, and clearing one bit leaves the
       others; no PEER_RESET or FRAMES_LOST bit at the end that was reset
   * - ``reset_core_a``, ``reset_core_b``
     - BUCKET, IRQ_ENABLE and a slot mask moved away from reset, then a 40-cycle core
       reset of one end in traffic; an APB read has its setup phase in the first cycle
       after ``rst_n`` rises, and the sources hold beats through the reset
     - ``tready`` low at the first two edges after release and high within six; the read
       returns the BUCKET reset value; every register at its reset value afterwards;
       traffic resumes; PEER_RESET 2 at the other end and 0 at the reset end, FRAMES_LOST
       within the wire bound and BC_LOST within the FIFO
   * - ``reset_lanes``
     - a 200-cycle receive reset of each lane of each end in turn, in traffic
     - LANE_STATUS in LossOfSignal or ClearLine with an empty bucket in the first cycle
       after release, link back on every lane, nothing lost, LANE_LOS counting exactly
       the resets of its own lane at both ends, LANE_FAULT at both ends, no peer reset
   * - ``bucket``
     - bucket increment 4, limit 10 and leak 4,095, then single flips on lane 0 from a to
       b until the bucket overflows; then leak 256 and one flip
     - the level rises by 4 or 8 per flip (3 or 7 after a leak), the overflow comes only
       once the level can exceed 10 and is counted once in LANE_BUCKET_OVF, the lane
       rejoins with an empty bucket and no LANE_LOS, LANE_FAULT set; after the last flip
       the level is 3 to 8 and leaks back to 0
   * - ``lane_control``
     - AutoStart alone at both ends, then Lane_Start at end a, traffic, Standby of every
       lane of end a, then Lane_Start again
     - both ends in Wait and silent with LINK_STATUS down; link up; PrepareStandby then
       Disabled at end a with its transmitters off and end b never Active; LINK_DOWN at
       both ends; link back without a peer reset, LINK_UP set, every lane Active with
       FAR_ACTIVE and FAR_DLL_FRESH clear

   * - ``pprot``
     - small build; the sweeps of ``registers`` (read-only, read-write with strobes,
       unmapped and unaligned addresses) with each ``PPROT`` value from 1 to 7, a read in
       reset, then the lanes started, a LINK_UP clear and light traffic, all with ``PPROT``
       nonzero
     - every result as in ``registers``: the same read data and register values, PSLVERR
       exactly on unmapped and unaligned addresses, no wait state, the counters against
       the wire and cleared by writes
   * - ``credit_violation``
     - small build (in the large build the test stops lanes 1 to 3, but it is not in
       that list yet); end b's sink on VC1 never ready, end a
       sends VC1 packets of 252 bytes (64 words, one frame each) until b's RX buffer is
       full; then one FCT of VC0 from b is forged into 4 units of VC1, so end a sends one
       frame beyond b's credit; then b's sink is released. End a's VC0 source, which keeps
       the reset priority of 7 over VC1, is idle in 90 % of its cycles, so VC1 still wins
       grants
     - end a sends exactly up to the forged credit and VC_CREDIT(1) reads 0; at end b
       CREDIT_VIOL(1) is 1 and every other CREDIT_VIOL is 0, CREDIT_VIOLATION is set and
       drives ``irq`` when enabled; end a has neither; no retry at either end; the packet
       that met the full buffer is delivered cut, as a prefix with ``tuser`` set. Then,
       with the buffer still full, four more forged FCTs of one unit each let end a send
       four frames of 16 words, so its 64-word packets are spread over several frames.
       CREDIT_VIOL(1) must grow by the packets that had words in those frames, counted on
       the wire, and more frames than packets must have gone out, so a count of frames
       would fail. Those packets are lost whole and every other packet arrives intact.
       After the drain CREDIT_VIOL(1) still holds both counts
   * - ``same_cycle``
     - small build; lane 0 from a to b is cut at an edge of b's clock and reconnected,
       and one APB access per cut is placed at a chosen cycle from the cut: reads of
       LANE_LOS(0) and of IRQ_STATUS swept across the event, then clears of LANE_LOS(0)
       and writes of one to LANE_FAULT at the event's cycle and one cycle each side
     - each cut adds exactly one to LANE_LOS(0); the reads switch once from old to new,
       which by the read rule places the event's cycle two cycles before the first access
       phase that shows it; a clear in that cycle leaves 1, one cycle later 0 and one
       cycle earlier 1; a write of one in that cycle leaves LANE_FAULT set, one cycle
       later clears it, one cycle earlier leaves it set
   * - ``slot_mask_write``
     - small build, external slot source, VC1 of end a saturated and allowed in every
       slot; the entry of the next slot is written to VC0 alone with the write's access
       phase from 6 cycles before to 6 cycles after the ``slot_tick`` rising edge, and the
       slot is held for 1,500 cycles
     - VC1 starts frames in the slot before; no SDF of VC1 in the new slot later than 48
       cycles after the later of the tick and the third cycle after the write;
       SLOT_STATUS moves by one
   * - ``frame_counts``
     - large build, traffic and broadcasts both ways (packets up to 64 bytes, so many
       data frames end in the same two-word beat as a broadcast); 12 episodes of one flip
       from a to b followed 40 to 240 cycles later by a 400-cycle cut of one lane from b
       to a, so that end a drops a lane from its transmit mask during its resend
     - at each end FRAMES_OK equals the data, FCT and broadcast frames sent for the first
       time on the far stream, and FRAMES_RESENT equals the data and FCT frames closed
       again by an END on its own stream
   * - ``apb_back_to_back``
     - batches of transfers with no idle cycle between them, with random data (inside the
       writable fields for half of the writes, over all 32 bits for the rest) and a random
       byte strobe on some writes. With both ends stopped: for every RW register other than
       LANE_CTRL, a read right behind a write, a read behind two writes and two reads behind
       a write; for every slot table entry, a write followed at once by reads of the entry
       and both neighbours, a write followed by reads of the next entry and the entry,
       writes to the entry and the next one followed by reads of both, and a read behind
       two writes; 60 random batches of 2 to 16 transfers over the slot table, the other RW
       registers, CONFIG, the counters and unmapped words; LANE_CTRL one end at a time.
       Then the link up with traffic, the slot moving on ``slot_tick`` at end a and on a
       150-cycle timer at end b, the slot table sequences ten times at each end, and random
       batches that also read and write the registers that the hardware changes
     - every checked read returns what the register model holds after every earlier write
       of its batch (writable fields, reserved bits zero, counters zero after a write,
       CONFIG unchanged, zero at unmapped words); PSLVERR exactly on unmapped words; no
       wait state and no idle cycle inside a batch; the response rules in every cycle; the
       arbiter model's grant checks while the slot table is rewritten; all traffic
       delivered; RW registers as the model after the drain

Each check of the tests up to ``lane_control`` was made to fail once with a deliberately
wrong expectation in a scratch copy of the tests. The exception is the check that no
FRAMES_LOST interrupt follows a peer reset that flushed nothing, because every peer reset
in these tests flushes frames. The slot mask check failed on m27 of the mutant table, which
dropped every slot table write. The checks of ``frame_counts`` have not been made to fail.

The checks of ``pprot``, ``credit_violation``, ``same_cycle`` and ``apb_back_to_back`` were
each run once against a deliberate fault placed in a copy of ``rtl/``, with the small
top-level testbench built from that copy. The table gives the fault and the first error
that the test reported.

.. list-table::
   :header-rows: 1

   * - Test
     - Fault
     - Result
   * - ``pprot``
     - ``rtl/sdl_mgmt.sv``, the write strobe: ``... && apb_req.pwrite;`` becomes
       ``... && apb_req.pwrite && !apb_req.pprot[1];``, so a non-secure write is dropped
     - FAIL with 2,167 errors, the first ``end a: LANE_CTRL(0) reads 00000001, expected
       00000000 under mask ffffffff (PPROT 1)`` (the lanes were stopped by a write with
       PPROT 7), then IRQ_ENABLE, BUCKET, INIT_TIMEOUT and SLOT_CTRL at both ends
       unchanged after the pattern and strobe writes (only the first 50 errors are printed)
   * - ``credit_violation``
     - ``rtl/sdl_mgmt_events.sv``, the CREDIT_VIOL counters: ``.step
       (vcb_ev.ev_rx_overflow[v])`` becomes ``.step (vcb_ev.ev_rx_overflow[0])``, so every
       counter counts the violations of VC0
     - FAIL with 2 errors: ``end b: CREDIT_VIOL(1) reads 00000000, expected 00000001``
       after the frame beyond the credit and again after the drain
   * - ``same_cycle``
     - ``rtl/sdl_mgmt_counter.sv``, the clear: ``count_q <= COUNT_W'(step);`` becomes
       ``count_q <= '0;``, so a clear drops an event of its own cycle
     - FAIL with 1 error: ``end b: LANE_LOS(0) cleared in the cycle of its event is 0,
       expected 1 to 1 (the event is kept)``
   * - ``apb_back_to_back``
     - ``rtl/sdl_mac.sv``, the module is renamed and placed inside a wrapper of the same
       ports that keeps its own copy of the slot table from ``slot_wr``. When the table
       read port addresses an entry in the cycle of a ``slot_wr`` to that entry, the
       wrapper returns the entry as it was before the write, so the read port loses its
       forwarding of a write in the same cycle
     - FAIL with 1,829 errors, the first ``end b: SLOT_MASK(0) reads 00000003, expected
       00000000, transfer 1 of the back-to-back batch W SLOT_MASK(0), R SLOT_MASK(0)``.
       ``registers`` 31 and ``slot_mask_write`` 61 passed on the same copy

The idle-cycle check of ``apb_back_to_back`` was run once with a scratch copy of the APB
master that drove ``psel`` low for one cycle between the transfers of a batch. The test
failed with 1,952 errors, the first ``end a: 7 idle cycles inside a back-to-back batch (RW
register)``.

``frame_counts`` runs seeds 63 to 67 in the large list. All five passed in ``make
coverage`` on the RTL that counts FRAMES_RESENT from the END words placed on the lanes,
last in the ``.ci/run`` of commit ``c69338c``, and they have left the known-failure list. On the RTL before, seed 63 read
207 against 197. The excess was not traced frame by frame in simulation. The cause found
by reasoning, a frame whose first END was dropped at a mask change and was counted when
its copy ended, is the case that the new count removes.

We read the same-cycle rules of :doc:`registers` as follows, where the documents leave
room:

- The event's cycle is not visible at the ports, so ``same_cycle`` finds it from the
  read rule and then checks the clear and write-of-one rules against it. A design whose
  read and clear rules were both off by the same cycle would pass.
- LANE_LOS and LANE_FAULT are taken to come from one event pulse, and the test finds the
  cycle of each separately.
- CREDIT_VIOL counts packets that lose words to a full RX buffer, once per packet cut or
  dropped, as :doc:`registers` and :doc:`vcb` both state. The test makes the violating
  words one frame and one packet, so it expects 1. A frame that carries words of several
  such packets is not tested.
- A far end that announces more credit than the build's receive buffer trips the
  ``sdl_mac`` assertion on the credit bound (see :doc:`mac`, "Rules for the neighbours"), so the test
  forges credit only up to the buffer size.
- ``slot_mask_write`` allows 48 cycles from the mask taking force to the SDF on the
  lane monitor, so a mask that takes force a few cycles late passes.

The list also runs ``registers`` with ``+verilator+rand+reset+2``, so that every register
without a reset starts from a random value.

Not covered
~~~~~~~~~~~

- Counter saturation at ``0xFFFFFFFF``. The counters are 32 bits wide and cannot be
  written, and the documents give no way to preset them, so saturation cannot be reached
  in simulation.
- A write to BW_LIMIT next to a bandwidth credit update, seen from the APB port. The rule
  is stated at the ``frame_done`` input of ``sdl_mac``, which the ports do not show to the
  cycle, and no document gives the delay from a BW_LIMIT write to the ``ctrl`` input of
  ``sdl_mac``. The rule is checked at that input by the ``bw_limit`` test of the
  ``sdl_mac`` unit testbench (see `Medium access controller unit testbench`_).
- The same-cycle rules for events other than a loss of signal.
- An AXI4-Stream transfer in the first cycle after a receive reset is not checked on its
  own. Receive resets do not touch the ports, and the scoreboard checks the traffic.

Data link layer unit testbench
------------------------------

The unit testbench in ``dv/unit/dll/`` (top ``tb_sdl_dll``) runs two ends back to back.
Each end is an ``sdl_rtx`` and ``sdl_rrx`` pair, wired to each other as in ``sdl_codec``.
Everything around them is a model written from the specification:

- one word channel per direction in place of ``sdl_mlane`` and the lanes, with a fixed
  delay, random ``tx_ready`` backpressure, gaps and IDLE words on the receive side, and at a
  mask change the loss of the beats of the last one to three cycles and an abort ALIGN word
  in stream order;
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
also cover several words in a row, or replace the word by a K28.7 word with a type
character outside the table (D21.0) or by an ACK word with a FILL (K27.7) in character 3.
In the codec the multi-lane layer turns both into error words, so only this channel brings
them to ``sdl_rrx`` as they are.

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
   * - ``link_restart``
     - three link outages without a peer reset, in traffic
     - exactly one episode at each end per outage, nothing lost
   * - ``line_rate``
     - maximum frames both ways with no backpressure
     - every beat filled in both directions, delivery keeps pace
   * - ``retry_timing``
     - isolated errors with no backpressure
     - error word at ``sdl_rrx`` to NACK on ``tx_words`` of the same end within 3 cycles,
       ``nack_rx`` at ``sdl_rtx`` to the ALIGN word of the resend on ``tx_words`` within 3
       cycles
   * - ``bc_nest_rx``
     - a broadcast frame built by the channel, with a number four behind the last SBF on
       the stream (so a duplicate at B), placed after the start word of an FCT frame and
       then of an idle frame of A's stream, four times each
     - in the FCT frame no framing error and no episode; in the idle frame one episode
       and two framing errors at B (the SBF, and then the idle frame's END with no frame
       open); traffic delivered intact
   * - ``unknown_cw``
     - a K28.7 word with a type character outside the table in place of a payload word of
       a data frame and of an ACK word on A's stream, then the same with an ACK type
       character and K27.7 in character 3
     - one episode and one framing error at B per word (:doc:`rrx`), traffic delivered
       intact
   * - ``rollback_take``
     - only VC0 of end A sends, in 64-word frames on a 2-cycle channel, and sixteen mask
       changes fall late in a frame, so the grant for VC0 is offered in the rollback cycle
     - at least one SDF of the rolled-back VC loaded in its rollback cycle, no take of that
       VC in that cycle, all delivered once and in order
   * - ``nack_mask_change``
     - six errors on A's stream with a 60-cycle channel and 4-word frames, so B repeats its
       NACK, and B's mask changes 3 or 4 cycles after its second NACK word of each episode,
       dropping the beats of the last three cycles
     - one episode each; at A's channel output at least one NACK repeat across an abort
       ALIGN, and at least 16 words between two NACK words and between two ACK words and
       64 between two FULL words
   * - ``nest_fct_retry``
     - B's receiver takes a word script in place of A's stream: an error word just before
       an FCT frame, the FCT held open with IDLE and ACK words until B's NACK is out and
       the channel delay has passed, a broadcast of the new polarity nested in it, the
       FCT's END, the abort ALIGN and the resend, then a data frame and an idle frame
     - one episode and no sequence error at B, every frame delivered once and in order
   * - ``nest_data_retry``
     - as ``nest_fct_retry`` with a data frame of the old polarity open when the
       broadcast arrives, ended by the abort ALIGN and sent again whole
     - as ``nest_fct_retry``
   * - ``nest_data_end_retry``
     - as ``nest_data_retry``, with one more payload word after the broadcast and the data
       frame closed by END before the abort ALIGN
     - as ``nest_fct_retry``
   * - ``nest_fct_lost_start``
     - as ``nest_fct_retry``, but the SFCT itself arrives as the error word, so B sees no
       frame open when the broadcast and the FCT's END arrive
     - as ``nest_fct_retry``, no framing error at B, and every NACK word from B carries the
       new polarity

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

Medium access controller unit testbench
---------------------------------------

The ``sdl_mac`` unit testbench and its tests are described in :doc:`mac`, section Unit
testbench. ``make test-mac`` builds it in both builds and runs ``dv/unit/mac/mac.list`` in
each.

The ``bw_limit`` test checks the BW_LIMIT rule of :doc:`registers` at the ``ctrl`` input
of ``sdl_mac``, with its expected values taken from the formula of :doc:`mac` and not from
the cycle model. It passed in both builds in ``make test-mac``, with 12 over-use pulses in
its 16 cases, each in its expected cycle. Its check was made to fail twice in a scratch
copy of the test. An expectation that takes the limits of cycle f gave 6 errors, all in
the cases with the change in cycle f + 1, and one that takes the limits of cycle f + 2 gave
6 errors, all in the cases with the change in cycle f + 2. The rule as seen from the APB
port is not tested (see `Not covered`_).

``top_wins`` and ``far_large`` were run in both builds on the RTL before and after the
change that counts each held word once and bounds the credit by its counter. Before it,
``top_wins`` failed in the small build (seed 27, 649 errors, with frames of 2, 6 and 62
words to VC1) and passed in the large build, where the saturated 256-word TX buffer of the
testbench leaves more than 64 words beside the double count. ``far_large`` stopped in the
small build on ``a_credit_bound`` (seed 26) and ``a_fct_vc`` (seed 28) and passed in the
large build. After the change ``make test-mac`` passed in both builds, and so did seeds 100
to 140 of ``random``, ``abort``, ``dll_reset``, ``top_wins`` and ``far_large`` in each
build, which are not in the list.

Scheduler model and tests
-------------------------

Each end has an arbiter model (``dv/tb/sdl_tb_arbiter_model.sv``) beside the top-level
testbench. It sees only what is visible outside the codec: the end's own transmit words
from the lane monitors, the beats accepted on its AXI4-Stream slave ports, ``slot_tick``,
the credit that the far wire monitor has decoded from the far end's new FCTs, and every
APB write that completes on the end's own register port (taken at the end of its access
phase, with ``PSTRB``). From these it keeps, per VC:

- the words accepted on the port (DP words per beat, floor(n/4) + 1 words for a ``tlast``
  beat of n bytes) and the payload words of every new data frame, whose difference is the
  data available;
- the far end's credit, which is the FCT credit less the payload words sent;
- the slot and its mask, from the internal timer (``slot_cut`` in cycles P + 1, 2P + 1 and
  so on, counted from the first cycle after reset) or from ``slot_tick`` (three cycles after
  the cycle in which the tick is high);
- the bandwidth credit counter, updated at the END of every new data frame by the rules of
  :doc:`mac` and clamped to the BW_LIMIT values, with the over-use and under-use events
  that follow from it.

A new data frame is an SDF that carries the next D number. Resends are not arbitrated and
are not checked.

The data available at a state cycle t counts the beats accepted up to t - 1, because
``txb_words_ready`` counts a beat from the cycle after it is accepted (see :doc:`vcb`).

Decision window
~~~~~~~~~~~~~~~

The model decodes a word three cycles after its first half is on the PHY, so the decision
time of :doc:`mac` places the state that chose a frame as follows. For an SDF decoded in
cycle s, with the word of ``sdl_rtx`` NL + 4 x DP words ahead of it decoded in cycle d,
the state cycle lies from d - 8 to s - 9. We add one cycle of margin on the late side,
giving the window d - 8 to s - 8. The early side has no margin, because it follows from
the sizes of the transmit pipeline alone, and it is the side on which an arbiter that
decides late shows. Until NL + 4 x DP words have been seen since reset the window opens
to s - 64.

.. list-table::
   :header-rows: 1

   * - Window for the state cycle
     - Large build
     - Small build
   * - every lane carrying data words
     - s - 14 to s - 8
     - s - 18 to s - 8
   * - the former fixed window, from the pipeline figures without the words ahead
     - s - 19 to s - 8
     - s - 23 to s - 8

The words ahead place the decision exactly only when the pipeline is full. By the
figures of :doc:`rtx` the small build's output stage fills to two words whenever the frame
builder keeps up, so we expect its decisions at or next to the early end of the window.
In the large build with four lanes the output stage holds one beat and the gearbox queue
at most two words, so decisions lie near the late end and the early end leaves about five
cycles of slack. With fewer lanes in the mask the words ahead take longer to leave and the
window widens with them. The model prints the mean and widest window of each test.

``frame_done`` is registered one cycle after its END is loaded and reaches the bandwidth
counters two cycles later (see :doc:`rtx` and :doc:`mac`), and an END is decoded at least
seven cycles after its load. An END decoded in cycle e is therefore in the counters from
e - 4 at the latest. For a state cycle t the model takes every frame whose END was decoded
by t + 3 as counted, which leaves one cycle of margin. A later END ahead of the SDF may
have waited behind other words in the transmit pipeline, so the counters with and without
each such frame are both tried. The rule depends on the state cycle, because the window
is up to seven cycles wide and a frame can be counted at its late end and not at its
early end.

The data available and the credit are given as two bounds. The upper bound uses every
accepted word and every FCT decoded on the far wire up to the state cycle less the cable
delay. Every earlier frame is already counted in the payload words sent, and the MAC holds
only the words that it granted and has not yet taken, so the lower bound on the data
subtracts nothing more, except 64 words in the 24 cycles after the END of a frame of the
VC that a slot boundary may have cut, whose refund is still outstanding. The lower bound
on credit counts only the FCTs up to the far D frame named by the latest ACK or NACK on
the end's own wire. The far wire monitor records its credit count at every new D number,
and the end's receiver has taken every far frame up to the number that it acknowledges,
while an FCT after it may still be lost on the line and arrive only with the far end's
resend.
A slot is allowed surely when the mask allows the VC from one cycle before the state cycle
to one after (three with the internal timer, whose phase after a period write is known only
to that tolerance), and possibly when it allows it in any of those cycles.

A frame passes when, for some cycle of the window and one of the counter choices, its VC was
possibly eligible and no VC that was surely eligible came before it by priority, then
larger bandwidth counter, then lower VC number. Otherwise the model reports the frame with
the states of both ends of the window, and says whether the former fixed window would have
accepted it. The model also counts the frames that pass at the earliest cycle of their
window alone. Checks pause for 104 cycles after every register write except one to
SLOT_PERIOD, which moves only later boundaries.

Errors, resets and lane loss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model follows retry episodes, resets and lane loss from the same ports. Every rule
below makes a bound weaker or skips a frame, and none of them looks inside the codec.

- Resent frames carry D numbers that the model has already seen, so they are not new data
  frames. An abort (an ALIGN column with ``abort_frame`` set on the end's own wire, after a
  NACK or a mask change) can drop frames whose END was loaded but never reached the lanes.
  Those are sent again ahead of any new decision, with numbers the model has not seen, and
  their ENDs fit in the transmit pipeline. New frames after an abort are therefore counted
  but not checked until NL + 4 x DP + 2 of their words have passed. Such a frame is in the
  MAC's bandwidth counters from its first END but in the model's only from its decode,
  which the counter choices above cover, because it is decoded ahead of the next SDF.
- A retry episode of the far stream, a receive reset or a lost lane needs no rule of its
  own for credit, because the lower bound follows the end's own ACK and NACK numbers.
- A core reset of the end restarts the model: words accepted, registers, bandwidth
  counters, slot and sequence numbers.
- A reset of the data link layer without a core reset of this end (a peer reset) is taken
  at the first start word numbered 0 with polarity 0, or an idle frame naming 127 for both
  spaces, after every lane of the end has stopped carrying link words, while the end's
  wire monitor expects a restart. The TX VC buffers go back to their commit point and drop
  the rest of a packet cut there (see :doc:`vcb`). Frames whose END was loaded but never
  sent were committed, so the model knows the commit point only to within a range. The
  range is NL + 4 x DP words of the output stage and gearbox queue, 3 x NL words of the
  recalled column and the lane stages, and the payload words seen of a new data frame that
  an abort, a lane error or the link going down cut on the line since the last new frame
  closed. Such a frame may have had its END loaded, and so been committed, while its END
  never reached the PHY. The two bounds on the data available follow both ends of the
  range, and each waits for the packet end that it needs.
- The far end's credit starts again at the far wire monitor's restart, and until that
  restart the credit counts as unknown.
- The bandwidth counters keep their value across a peer reset and include the frames that
  were committed but never sent, which the model cannot see. After a peer reset the order
  of VCs at one priority level is therefore not checked until the next core reset of the
  end, and only priority levels decide.
- Checks pause for 192 cycles after every reset.

Failures traced in the large build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first version of these rules rejected a frame in eight tests of the large build. We
traced the rejected frames of six of them with the MAC's own state (``txb_words_ready``,
held words, credit, bandwidth counters, slot mask and grant) printed cycle by cycle beside
the model's bounds, from a bind module that is not part of the testbench. Cycles count the
edges of the end's core clock from time zero, as the model does. In every traced case the
RTL followed the precedence rule of :doc:`mac` on its own state, and a bound of the model
was wrong. The rules above are the fixed ones. ``reset_lanes`` and
``retry_full_reconnect`` passed once the credit bound was fixed, before their rejected
frames had been printed, so their cause is inferred and not shown.

.. list-table::
   :header-rows: 1

   * - Test, seed, end
     - Frame rejected
     - State in the window
     - Model fault and fix
   * - ``rx_reset`` 14, B
     - VC3 decoded in 9,372, then VC1, VC1 and VC2, state windows from 9,358
     - VC0 (level 7) had about 190 words ready but a credit of 0 in the MAC from 9,212 to
       9,468, while the model counted 96 to 144 words from FCTs decoded on the far wire.
       Those FCTs were lost with lane 0 during its receive reset
     - The lower bound on credit counted every FCT decoded on the far wire up to 40
       cycles plus the cable delay before, and a NACK of the end lowered it only from the
       NACK on. It now follows the end's own ACK and NACK numbers
   * - ``interrupts`` 33, B
     - VC1 decoded in 15,856 (taken in 15,849), then VC2 in 15,990
     - VC0 (level 7) had 4 words of credit until it took them in 15,846 and none in
       15,847, the state of the VC1 grant. The model counted up to 240 words from the far
       wire, during the retry episodes of the test (nine NACKs sent by B)
     - As for ``rx_reset``
   * - ``reset_lanes`` 36, ``retry_full_reconnect`` 56
     - not recorded
     - receive resets and reconnects with NACKs from the end checked
     - Both pass once the credit bound follows the end's own ACK and NACK numbers. The
       rejected frames of the first runs were not traced in the RTL
   * - ``traffic_mixed`` 30, A
     - VC3 decoded in 20,030, state window 20,014 to 20,022
     - The MAC granted VC3 in 20,019 from the state of 20,017, where VC3's counter was
       -20,000 and VC1's -22,272. VC3's previous frame (``frame_done`` in 20,016, END
       decoded in 20,022) brought VC3 to -32,768 from 20,018 on
     - A frame whose END was decoded by s - 8 counted as in the counters for every cycle of
       the window, which reached back to s - 16. The counters are now chosen per state
       cycle
   * - ``retry_control_words`` 44, B
     - VC4 decoded in 11,424, state window 11,408 to 11,416
     - The grant for VC4 came from the state of 11,412, where VC1's counter was 32,127 and
       VC4's 32,767. A ``frame_done`` of VC0 in 11,411 (END decoded in 11,416) brought VC1
       to 32,767 from 11,413 on
     - As for ``traffic_mixed``
   * - ``frame_counts`` 67, B
     - VC2 decoded in 27,892 (taken in 27,882), state window 27,876 to 27,884
     - VC1 and VC2 eligible in the MAC throughout, VC1's counter at 18,431 and VC2's at
       32,767. A 64-word VC1 frame had its ``frame_done`` in 27,676, was dropped from the
       pipeline by the abort of a lane cut in 27,684, and was sent again with its END
       decoded in 27,892, in the cycle of the VC2 SDF. The model had VC1 at 32,767
     - The model counts that frame at its decode, and the band of the first version
       left out an END decoded after s - 2. With every END ahead of the SDF tried, the
       counters with the frame are among the choices
   * - ``reset_access`` 15, B
     - 34 frames from 8,871 to 9,847, the first of VC2 with state window 8,857 to 8,863
     - VC0 (level 7) had 10 words in ``txb_words_ready`` in 8,844, which the MAC took in
       8,856, and none after. The model's lower bound was 33 words. The new VC0 frame whose
       SDF was decoded in 4,341 was cut by the link going down (abort in 4,375, end A in
       reset), and the peer reset followed in 5,697 before any resend
     - The range of the commit point after a peer reset covered only the output stage and
       gearbox queue, not the words of a frame whose END was loaded but never sent. It now
       does

In none of the traced frames did the RTL break the precedence rule, so no test of them
is in a known-failure list.

Late arbiter
~~~~~~~~~~~~

The window is meant to fail an arbiter that decides late. Rows m35 and m36 of the mutant
table are deliberate test bugs of this kind, applied by a patch beside the table to a copy
of ``rtl/`` and never a switch in the product. Stage A of ``sdl_mac`` registers
``eligible_next`` ANDed with its own value of N cycles before, and ``key_next`` of N
cycles before. A VC that becomes eligible, and every change of priority level or bandwidth
counter, reaches the grant N cycles late, so the grant follows the state of t - 2 - N in
place of t - 2. A VC that stops being eligible still drops out at once, so no grant exceeds
credit or words and only the arbiter check can see the fault. The fault needs new
registers, so the runner applies the patch in place of a line
(``make mutants-ci MUTANT_CI_UNITS="m35 m36"``).

The results below come from builds of the patched copies made by hand with the
testbench's flags at ``-O0`` without coverage, each run on its test once. Through the
runner, in ``make mutants-ci`` of the ``.ci/run`` of commit ``c69338c``, m35 and m36 were
both killed by a test check (316 s and 259 s for the copy, build and run of each).

.. list-table::
   :header-rows: 1

   * - Row
     - Build, N
     - Test
     - Result
   * - m35 (``late_arbiter.patch``)
     - large, 3 cycles
     - ``qos_priority`` 41
     - killed: end A's model rejected 37 of 10,501 frames checked, and no other check
       failed
   * - m36 (``late_arbiter_small.patch``)
     - small, 8 cycles
     - ``qos_priority`` 41
     - killed: end A's model rejected 2 of 1,276 frames checked, both of which the former
       fixed window would have accepted, and no other check failed
   * - not a row
     - small, 3 cycles
     - ``qos_priority`` 41 and ``qos_priority_tick`` 47
     - survived both (1,380 and 1,107 frames checked, mean window 11 cycles)

In the small build a word takes two cycles, the window is 11 cycles wide on average, and
with two VCs the state that decides a frame seldom changes within three cycles of the
decision. An arbiter three cycles late therefore passed the two QoS tests tried in the
small build, and the row of that build uses eight cycles.

Once the MAC counted each held word once, ``dv/mutants/run.sh mac`` killed m35 again
(``qos_priority`` 41, large build), and m36 survived ``qos_priority`` 41 of the small
build. End A's model checked 3,490 of 3,502 new data frames and rejected none. The same
patch on the RTL before that change was killed by the same test in the same runner. Run
against the ``sdl_mac`` unit testbench of the small build in a scratch copy of the table,
m36 was killed by ``basic`` 1, ``random`` 9 and ``top_wins`` 27, each by a test check.
The row of m36 therefore names ``top_wins`` 27 of the small build.

Tests
~~~~~

All of them run in the large build (``make test-large``). The credit check on the wire,
the scoreboard and the monitors stay on as in every other test.

The arbiter check of both ends is on in every top-level test of both builds, with traffic,
retry episodes, resets and lane loss. ``credit_violation`` alone stops the check of end A
when it arms the forged FCT and keeps it off to the end of the test. The forged FCT gives
end A credit on VC1 and takes it from VC0, and the far wire monitor decodes the FCT as
sent, so from then on end A's credit differs from anything the model can see. End B's
check stays on. Each test prints the frames checked and skipped by each end's model.

With the rules above, both top-level lists passed in full in the ``.ci/run`` of commit
``c69338c``, on the coverage binaries of ``make tbs``: 59 of 59 runs of
``dv/tests/cases/small.list`` (``make test-top``) and 105 of 105 of
``dv/tests/cases/large.list`` (``make test-large``), with the check of both ends on in every
run and that of end A in ``credit_violation`` on up to the forged FCT. The eight
large-build tests of `Failures traced in the large build`_ are among them.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``qos_share``
     - every VC of end A at priority 0 and saturated, reservations 64, 48, 40, 32, 24, 20,
       16 and 12, short cable, internal slot timer of 997 cycles with every slot open
     - over 10,000 new data frames after 300 frames of warm-up, each VC's share of the
       payload words is within 2 % of its reservation, relative
   * - ``qos_share_random``
     - small build, both VCs of end A at priority 0 and saturated, the reservation of VC0
       drawn from the seed (48 to 208) and VC1 given the rest of 256
     - as ``qos_share``
   * - ``qos_top_priority``
     - every VC of end A fed with 600-byte packets and the far end always ready. Large
       build: VC3 at level 5, VC2 and VC6 at 2, the others at 0 and 1. Small build: VC1 at
       7, VC0 at 5. In eight rounds the top VC is left out of every slot until its TX buffer
       is full, then every slot is opened. In the large build its source then runs
       slower than the link (25 % idle cycles), so its words ready fall from a full
       buffer to a few. In the small build the source outruns the link and the 128-word
       buffer stays full
     - a frame is judged when the top VC was allowed in every slot and had at least one
       word ready (words accepted before the earliest state cycle, 24 cycles ahead of the
       SDF, less its earlier frames) in every state cycle that may have decided it. Every
       judged frame goes to the top VC, and one judged with at least 64 words ready has 64
       words. At least 40 frames are judged, and at least 40 with 64 words ready. The far
       credit acknowledged by the earliest state cycle, less the top VC's earlier frames,
       must cover 64 words at every judged frame
   * - ``qos_share_100m``
     - as ``qos_share`` over the 100 m cable, with ``slot_tick`` every 499 cycles
     - as ``qos_share``. Each reservation is at most a quarter of the link, below the
       single-VC limit of the specification
   * - ``qos_single_100m``
     - VC1 of end A alone and saturated over the 100 m cable
     - payload rate over 20,000 cycles is recorded (no limit is judged), delivery and
       credit as usual
   * - ``qos_slot_tick``
     - odd slots allow only VC3, even slots every other VC. Every VC of end A saturated,
       end B saturating every VC towards A (so that A owes FCTs on all of its RX VCs), a
       broadcast always waiting at A. A ``slot_tick`` into an odd slot is placed at a
       swept delay after the SDF of another VC
     - VC3's SDF on the PHY within one maximum frame time plus 16 cycles (49) of the
       boundary, every offset of the boundary into the frame on the PHY reached (0 to 32
       cycles after its SDF, which spans the 66 words of a maximum frame), the cut frames
       delivered intact
   * - ``qos_slot_timer``
     - as ``qos_slot_tick`` with the internal timer. Odd slots last 90 cycles and each
       even slot one cycle longer than the one before (90 to 146 cycles), so the
       boundaries move through the frames
     - as ``qos_slot_tick``, measured from the earliest boundary the model allows.
       SLOT_STATUS read every eighth case and compared with the model's slot away from
       boundaries
   * - ``qos_priority``, ``qos_priority_tick``
     - end A with levels 7, 6, 6, 4, 4, 2, 0 and 0, light traffic on the higher levels and
       saturated lower ones, and one VC left out of every fourth slot. Internal timer
       (613 cycles) and ``slot_tick`` (every 257 cycles)
     - every frame against the model, so no VC wins while a higher level is surely
       eligible and equal levels follow the bandwidth counters. The lowest level sends at
       least one frame
   * - ``qos_flags``
     - VC2 at a higher level with reservation 16 and minimum -8000, VC5 idle with maximum
       6000 and UNDER_TIME 400, VC6 idle with UNDER_TIME 0, VC7 idle with the reset limits.
       Later VC2 sends lightly and VC5 sends for a while
     - IRQ_STATUS against the model's events at three points, before and after a write
       of ones clears the bits, ``irq`` against the enabled bits, a new under-use only
       after the counter left its maximum, ``irq`` low with IRQ_ENABLE clear

In the small build ``qos_slot_tick``, ``qos_slot_timer``, ``qos_priority`` and
``qos_flags`` run from ``dv/tests/cases/small.list`` (``make test-top``). There the offsets
are counted in word times of two cycles, because the lane carries one word every two
cycles, and the slot start limit is the small build's maximum frame time plus 16 cycles
(148). The sweep runs over one and a half frame times, because broadcasts nested in a
data frame stretch it on the PHY.

The offset of a boundary is taken from the SDF of the frame on the PHY in the boundary
cycle, so the frame seen there may already be one that the boundary cuts short.
``+QOS_TRACE`` prints every slot case with its frame and start latency.

In the small build the top VC of ``qos_top_priority`` has just under 64 words ready (63
with seed 90) right after each of its own frames, and an arbiter that counts the taken
words twice gives exactly those frames away. We therefore judge the winner from one word
ready and the length from 64. With both judged from 64 words ready, the test passed in the
small build on the RTL before the MAC counted each taken word once (the parent of commit
``a7eb644``). The ``qos_`` tests of both lists were run with ``dv/run_tests.sh`` on that RTL
and on the present one, each with its seed from the list.

.. list-table::
   :header-rows: 1

   * - Test
     - Present RTL
     - RTL with the taken words counted twice
   * - ``qos_top_priority`` 90, small build
     - passed, 240 frames judged, 121 of them with 64 words ready
     - failed, 119 of the 240 judged frames went to VC0
   * - ``qos_top_priority`` 90, large build
     - passed, 171 frames judged, 85 of them with 64 words ready
     - failed, 43 of 591 judged frames went to other VCs and 89 of 179 were short
   * - ``qos_share_random`` 91, small build
     - passed
     - failed, VC0 share 0.5000 against 0.5938
   * - the other ``qos_`` tests of both lists
     - passed
     - passed

The column for that RTL was taken with the model's former lower bound on the data, which
also took off the VC's frames that ended in the last 24 cycles. With the bound given above
the model itself rejects frames on that RTL in ``qos_priority``, ``qos_flags``,
``qos_top_priority`` and ``qos_share_random`` of the small build and in ``qos_priority``,
``qos_priority_tick``, ``qos_flags`` and ``qos_top_priority`` of the large build (125
faults in 268 checked frames in ``qos_top_priority`` 90 of the small build). On the
present RTL with that bound, ``dv/run_tests.sh`` passed 64 of 64 runs of
``dv/tests/cases/small.list`` and 114 of 114 of ``dv/tests/cases/large.list``.

Results
~~~~~~~

The figures are from the ``.ci/run`` of commit ``e32c688``, whose RTL is that of
``bb579bc``, each test with its seed from the list of the make target in the table.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - worst share error of a VC over 10,000 frames, short cable
     - 2 %
     - 0.16 %
     - ``qos_share`` (``make test-large``)
   * - worst share error of a VC over 10,000 frames, 100 m cable
     - 2 %
     - 0.16 %
     - ``qos_share_100m`` (``make test-large``)
   * - slot VC start after the boundary, ``slot_tick``
     - 49 cycles
     - 14 cycles over 148 boundaries
     - ``qos_slot_tick`` (``make test-large``)
   * - slot VC start after the boundary, internal timer
     - 49 cycles
     - 16 cycles over 190 boundaries
     - ``qos_slot_timer`` (``make test-large``)
   * - slot VC start after the boundary, small build, ``slot_tick`` and internal timer
     - 148 cycles
     - 52 and 60 cycles over 582 and 265 boundaries
     - ``qos_slot_tick`` and ``qos_slot_timer`` (``make test-top``)
   * - one VC alone over the 100 m cable
     - none (the specification gives about 11 Gb/s)
     - 1.319 payload words a cycle (13.19 Gb/s)
     - ``qos_single_100m`` (``make test-large``)

Limits of the check
~~~~~~~~~~~~~~~~~~~

- A frame may come from the state of any cycle of its window. In the large build with four
  lanes it leaves about five cycles of slack, yet an arbiter three cycles late was caught
  there. In the small build the window is 11 cycles wide on average, and an arbiter three
  cycles late passed its QoS tests while one eight cycles late was caught (see `Late
  arbiter`_).
- The lower bound on credit follows the end's own ACKs, which are at least 16 words apart
  and come after the cable delay and the receive pipeline. A VC that lives on freshly
  returned credit therefore counts as possibly eligible only for that long, which weakens
  the check in credit-bound tests.
- A frame whose ``frame_done`` came before an abort and which is sent again afterwards is
  in the MAC's counters from its first END, and in the model's only from its decode, as in
  ``frame_counts`` 67 above. Up to that decode the model's sure counters lag the MAC's, and
  only the choice with every frame ahead of the SDF covers the difference.
- Near a slot boundary the mask counts as uncertain for one cycle each side (three with
  the internal timer), and a VC whose frame may have been cut counts as possibly eligible
  only, because its refund timing is not visible outside.
- The slot tests reach the boundary with end B saturating every VC towards end A, but at
  most 4 FCTs (6 in the small build) were seen between a boundary and the slot VC's SDF,
  where the worst case is one waiting FCT per VC. The FCT generator offers one request at
  a time, so a larger pile-up cannot be forced from the ports.
- The share is judged in payload words. With saturated VCs every frame carries 64 words,
  so the frame counts give the same shares.
- Around retry episodes, resets and lane loss the check is weaker or skips frames, by the
  rules above. After a peer reset only priority levels are checked.

Formal proofs
-------------

SymbiYosys proves the properties that simulation reaches worst on five units, at small
sizes. Each proof has a harness in ``dv/formal`` that instantiates the unit, leaves its
inputs free apart from the rules listed below, and keeps its own account of what must
come out. ``make formal-proofs`` runs every proof and fails on a failed, undecided or
unfinished proof, and ``make formal`` runs it and then the simulation twins below.
Yosys takes a formal property as an immediate assertion or a clocked assertion of one
expression, so each harness writes its properties that way over registered history and
repeats them as concurrent SVA for Verilator.

Yosys does not accept the implication assertions at the end of the RTL modules. Each of
those blocks sits inside ```ifndef SDL_FORMAL`` within its ```ifndef SYNTHESIS``, and the
proofs read ``rtl/`` itself with ``SDL_FORMAL`` defined. ``SYNTHESIS`` is not defined, so
the RAM wrappers use their behavioral models. ``make formal-guards``, which runs first,
checks with ``dv/formal/check_guards.py`` that every ``SDL_FORMAL`` block of ``rtl/``
holds only assertions, covers, assumptions and signals declared in the block itself, and
fails on an assignment to any other signal or on an instance, so no logic can drop out of
a proof. Faults planted in copies made it fail: an ``assign`` to a register of
``sdl_rtx_retry`` inside its block, and an ``always_ff`` assignment to a register of
``sdl_rtx_frame`` together with an instance of ``sdl_sync`` inside its block.

The proofs of the retry path run the RTL at small sizes. The sequence width, the D
window, the descriptor count and the broadcast window are fields of ``sdl_cfg_t``
(``seq_w``, ``d_window``, ``desc_entries``, ``b_window``), which both builds set to 7, 63,
64 and 4, and the data retry buffer is ``retry_words`` as before. ``sdl_rtx`` takes at
most 2 ** (``seq_w`` - 1) descriptors and a D window below that, so at 2-bit numbers the
D window is 1.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
     - Method
     - Result
   * - ``deskew``
     - ``sdl_mlane_deskew``, depth 4, 8-bit words
     - two tracked words leave in order and once, ``level`` equals the words held,
       ``overflow`` on a push exactly when 5 words are held, the head is valid at most one
       cycle after the FIFO stops being empty
     - PDR
     - proved
   * - ``eb``
     - ``sdl_lane_eb`` (8 entries), ``rx_clk`` and ``clk`` one clock
     - two tracked entries leave in order and once, no data word is refused, no CC word is
       passed on, an entry leaves at least every 24 read cycles while any is held
     - k-induction, depth 8
     - proved
   * - ``eb_two_clocks``
     - ``sdl_lane_eb``, two free clocks
     - as ``eb``
     - k-induction, depth 16 steps
     - proved
   * - ``mac``
     - ``sdl_mac``, small build (2 VCs)
     - no take exceeds the far end's credit, the credit output never exceeds it, a grant
       never exceeds the credit output
     - k-induction, depth 6
     - proved
   * - ``retry``
     - ``sdl_rtx_frame`` and ``sdl_rtx_retry`` together, one word per cycle, 3-bit
       numbers, D window 3, 4 descriptors, 4 retry entries of one word, grants of 1 or 2
       words, 2 VCs
     - see `Retry path`_
     - BMC, 12 cycles
     - no failure within 12 cycles
   * - ``retry_wrap``
     - as ``retry``, with 2-bit numbers, D window 1 and 2 descriptors
     - as ``retry``
     - BMC, 15 cycles
     - no failure within 15 cycles
   * - ``retry_deep`` (``make formal-deep``, not in CI)
     - as ``retry``
     - as ``retry``
     - BMC, 14 cycles
     - no failure within 14 cycles
   * - ``retry_wrap_prove`` (``make formal-deep``, not in CI)
     - as ``retry_wrap``
     - as ``retry``
     - PDR
     - proved
   * - ``rrx``
     - ``sdl_rrx`` whole, one word per cycle, 3-bit numbers, data frames of 1 or 2 words
       and FCT frames, ``dll_reset``
     - see `Receive delivery`_
     - BMC, 15 cycles
     - no failure within 15 cycles
   * - ``rrx_wrap``
     - as ``rrx``, with 2-bit numbers
     - as ``rrx``
     - BMC, 16 cycles
     - no failure within 16 cycles
   * - ``rrx_ext`` (``make formal-deep``, not in CI)
     - as ``rrx``, with received ACK, NACK and FULL words, broadcasts and a free
       ``link_up``
     - see `Receive control words, broadcasts and link_up`_
     - BMC, 18 cycles
     - no failure within 18 cycles

``make formal-proofs`` also runs one cover check per harness and size (``deskew_cover``,
``eb_cover``, ``eb_two_clocks_cover``, ``mac_cover``, ``retry_cover``,
``retry_wrap_cover``, ``rrx_cover`` and ``rrx_wrap_cover``), and ``make formal-deep`` runs
``retry_deep_cover`` and ``rrx_ext_cover``. Each fails unless the harness reaches its case under its rules: the
second tracked word leaving a full FIFO, a tracked entry leaving after the storage address
has wrapped (step 50 with two clocks), a take of all the remaining credit, and for the
retry path the cases listed with each proof below.

Retry path
~~~~~~~~~~

The ``retry`` harness (``dv/formal/sdl_fv_retry.sv``) wires the RTL's own frame builder
and data retry buffer as ``sdl_rtx`` does, and watches the main words that the beat
assembly loads. Its model, written from :doc:`rtx`, keeps the polarity, the next D
number, the acknowledged number and every frame of the window as it was first sent
(kind, VC, FCT multiplier and length). Of the payload it keeps one word, the tracked
word, named by a frame number and a word position that the harness takes from free inputs
at every reset and DLL reset. The solver may choose any number and position, so a proof
covers every payload word of every frame without storing them all. The model applies ACK
and NACK release by the rules of the specification, rolls back a first transmission cut
by an abort, and after an abort expects the resend from the acknowledged number plus one.
In every cycle these hold for the loaded main word:

- start words come only between frames, and payload words and END only inside a data
  frame of at most its granted length (``p_framing``);
- after a NACK of the other polarity the next start word is the ALIGN word, and no ALIGN
  word comes otherwise (``p_align``);
- an SDF or SFCT carries the current polarity and either the next D number, once nothing
  is left to resend, or the next number of the resend. An ACK may overtake the resend,
  and then only frames up to the acknowledged one plus one that were already on their way
  may still come, in order. No frame is sent twice in one resend and none is skipped
  unless acknowledged (``p_number``);
- a resent start word repeats the kind, VC and multiplier of the first transmission
  (``p_resend_header``). Every resent payload word has clear K flags and bits 15 to 2,
  as sent, and the tracked word repeats its first transmission in bits 1 and 0
  (``p_resent_word``). The upper 16 bits are the END's CRC field in the same mux and are
  not compared. A resent data frame ends after exactly as many words as the first
  (``p_resent_length``);
- an idle frame carries the polarity and the last D number taken, and never starts while
  frames are left to resend (``p_idle``);
- END follows at least one payload word (``p_end_crc``). With the harness parameter
  ``CHECK_CRC`` it also compares the CRC-16 of every END, which we leave off in
  ``make formal`` because it makes each step several times slower.

``retry_cover`` reaches, within 12 cycles, a resent payload word compared with the
tracked word (step 11), a resent frame after an ACK overtook the resend (step 7) and a
resent frame after a second NACK of the other polarity arrived during a resend (step 8).
``retry_deep_cover`` reaches the second payload word of a resent frame compared with the
tracked word (step 13), and ``retry_wrap_cover`` a new frame that takes number 0 again
after number 3 (step 14).

``retry`` is bounded at 12 cycles (steps 0 to 11) in ``make formal``. That bound covers
the first payload word of a resent data frame and a second NACK during a resend, but not
the second payload word of a resent frame, which comes at step 13 at the earliest.
``make formal-deep`` runs the same harness to 14 cycles (``retry_deep``), which took
135 s of one core while other jobs ran on the other cores, and catches a word fetch fault
that spares the first word (see `Faults that the proofs catch`_). Each further cycle
takes about twice as long as the one before (steps 10 to 13 took 6, 15, 33 and 72 s), so
we keep the deeper bound out of CI.

Wrap of the numbers
~~~~~~~~~~~~~~~~~~~

At 3-bit numbers a wrap needs at least 8 frames (about 24 cycles), far past the bounds
above. We made two attempts to get a wrap into a proof:

- Smaller numbers. ``retry_wrap`` and ``rrx_wrap`` run the same harnesses at 2-bit
  numbers. With a D window of 1 every frame waits for its ACK, and the shortest way
  round the numbers is four FCT frames, so a new frame takes number 0 again at step 14.
  ``retry_wrap`` is bounded at 15 cycles, which holds that wrap. A resend after the wrap
  first comes at step 19 (a cover check of 20 steps, 60 s, with a cover statement that
  was then taken out of the harness).
  The bounded check reached 16 cycles in 163 s of solver time, each step about twice the
  one before (steps 12 to 15 took 11, 24, 38 and 78 s), and was stopped there, because 20
  cycles would take about 45 minutes at that rate. In ``rrx_wrap`` the sender model may
  keep 2 frames unacknowledged, which the duplicate range of 2 at 2-bit numbers allows,
  and a frame numbered after the wrap is delivered at step 15. ``rrx_wrap`` is bounded at
  16 cycles (64 s). A delivery after both a wrap and a NACK was not reached within 18
  steps.
- An unbounded proof. ``abc pdr`` on the ``retry_wrap`` harness proved every property of
  ``retry`` at 2-bit numbers, D window 1 and 2 descriptors in 668 s on one core, and
  again in 719 s as ``retry_wrap_prove`` of ``make formal-deep``. The proof holds for runs of any
  length, so at that size it covers the wrap, resends and second NACKs across it and
  every resent payload word. The same engine had run for 25 minutes on the 3-bit harness
  without a result.

So the retry path is proved without a bound at 2-bit numbers, outside CI, and both units
meet a wrap inside the bounded proofs of ``make formal``. At 3-bit numbers, and in
``sdl_rrx`` at any size, a resend, a NACK or a duplicate across the wrap is shown only by
the simulation twins (below). ``abc pdr`` on ``rrx_wrap`` ran for 15 minutes on one core
without a result and was stopped. The invariants that k-induction would need on the 3-bit
retry harness (the retry RAM and the descriptors against the model's table) are not
written.

Receive delivery
~~~~~~~~~~~~~~~~

The ``rrx`` harness (``dv/formal/sdl_fv_rrx.sv``) drives the whole ``sdl_rrx`` from a
go-back-N sender model. Frame i of the sender carries number i modulo the number space.
Whether it is an FCT frame or a data frame, and whether a data frame has 1 or 2 payload
words, follows i modulo 4 in a pattern that the harness takes from free inputs at every
reset and DLL reset. Each payload word is stamped with i, its position and an epoch bit
that changes at every DLL reset, and an FCT carries i and the epoch bit in its VC and
multiplier fields. The sender keeps at most 3 frames unacknowledged (2 at 2-bit numbers),
sends an idle frame with its last number when it has nothing to send, and after a NACK of
the other polarity sends the abort ALIGN word and resends from the frame after the NACK's
number. At any time it may also rewind as at a mask change, with the abort ALIGN word and
a resend from its oldest unacknowledged frame in the same polarity, so the receiver sees
frames it already has. ``dll_reset`` is free. With it the sender starts again from frame 0
and polarity 0, sends nothing in that cycle, and the ACK and NACK words on their way back
are lost. The line may turn any word into an error word (``rx_err``), lose any word, and
give any END a wrong CRC, in any cycle. ``link_restart`` is free. The receiver's ACK and
NACK requests are sent back when pending at free times, and each waits in a one-word slot
until it is delivered to the sender or overwritten, so ACKs and NACKs are delayed and lost
freely. The properties are:

- every word on ``rxd_words`` is the next data word of the frame stream since the last
  reset or DLL reset, so each data frame is delivered at most once, whole and in order,
  no number is skipped and no word of the old link comes out after a DLL reset
  (``p_delivery``);
- every FCT on ``fct_rx`` is the next FCT frame of the same stream (``p_fct``);
- an error word that reaches ``sdl_rrx`` while no retry episode is under way, and is not
  followed by ``dll_reset`` in the next cycle, sets ``ack_req.nack_pending`` two cycles
  later (``p_nack_time``). ``sdl_rtx`` loads the NACK word in that cycle when its output
  stage has room, no broadcast frame is open, no ALIGN word of its own resend is due and
  16 words have passed since its last NACK, as :doc:`rtx` states, which gives the 3
  cycles of the specification. That last step is not part of this proof.
  ``retry_timing`` of ``make test-dll`` measures it.

The premise of ``p_nack_time`` reads the episode flag of ``sdl_rrx_seq`` by hierarchical
name. These stay unproved in ``rrx``, and ``rrx_ext`` takes up the first three (see
`Receive control words, broadcasts and link_up`_):

- broadcasts: the SBF frames of space B, their nesting inside a data frame, the
  broadcast holding buffer, ``bc_rx``, ``bc_exit`` and the B numbers of ACKs and idle
  frames (``bc_exit`` is held low and no SBF is sent);
- a fall of ``link_up``, which is held high;
- ACK, NACK and FULL words arriving on the receive stream, and ``ack_rx``, ``nack_rx``
  and ``full_rx``;
- a word corrupted into another valid word, because the solver would then forge a
  matching CRC.

``rrx_cover`` reaches, within 15 cycles, the NACK case (step 4), an FCT delivered
(step 5), a delivery after a DLL reset (step 8), a second payload word delivered
(step 9), a data frame delivered after an FCT frame (step 9) and a delivery after the
sender has taken a NACK and resent (step 12).

``make formal`` runs ``FORMAL_JOBS`` proofs at a time (``JOBS``, 2 by default), the
longest first. In one run from an empty build folder on one core (``taskset``,
``FORMAL_JOBS=1`` and ``JOBS=1``, so one proof at a time) while other jobs used the other
cores, the proofs took 24 s (``retry``), 107 s (``retry_wrap``), 42 s (``rrx``), 76 s
(``rrx_wrap``) and 27 s for the other four together, the cover checks 92 s in all (49 s of
it ``rrx_wrap_cover``), and the whole target with the Verilator build and the simulation
twins 6 minutes 59 seconds. That is 368 s of proofs. On two cores ``make formal`` took
263 s and 202 s in the ``.ci/run`` of commits ``c69338c`` and ``44820b5`` (see
`Measured time`_). ``make formal-deep`` is not part of CI. One run on one core (``FORMAL_JOBS=1``) took 14 minutes
24 seconds, of which 719 s for ``retry_wrap_prove``, 137 s for ``retry_deep`` and 8 s for
``retry_deep_cover``. With ``rrx_ext`` and ``rrx_ext_cover`` added, a second run on one core
(``taskset``, ``FORMAL_JOBS=1``, ``JOBS=1``) while other jobs loaded the other cores took
20 minutes 39 seconds: 811 s for ``retry_wrap_prove``, 196 s for ``retry_deep``, 200 s for
``rrx_ext``, 22 s for ``rrx_ext_cover`` and 10 s for ``retry_deep_cover``. That run came
before ``make formal-deep-sim`` was added to the target and before the harness nested
broadcasts in FCT frames and proved ``p_b_ack``. On the harness with frames held across a
NACK and ``p_held_end``, ``rrx_ext`` took 289 s and ``rrx_ext_cover`` 9 s, one after the
other on one core, and ``make formal-deep-sim`` 21 s. In ``rrx_ext`` each cycle of depth
takes up to twice the one before (steps 15 to 17 took 47, 64 and 142 s), so 20 cycles
would take about 20 minutes. ``rrx_ext`` has not been run again since ``p_cut_end`` took
in the END with no frame open that a stale polarity drops (:doc:`specification`,
"Frames"). Its simulation twin passes in ``make formal-deep-sim`` with seeds 1 to 3, and
the earlier form of ``a_cut_end`` fails there on the present RTL with seed 1.

Receive control words, broadcasts and link_up
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rrx_ext`` and ``rrx_ext_cover`` run the ``rrx`` harness with its parameter ``EXTENDED``
set, at 3-bit numbers. They are slower than the ``rrx`` pair and add cases that CI does
not need on every run, so ``make formal-deep`` runs them. With ``EXTENDED`` clear the
new sender state is constant and the new inputs are unused, so the netlists of ``rrx`` and
``rrx_wrap`` keep the latches and gates they had before (3,142 latches and 43,686 AND gates
for ``rrx``).

The harness adds three things to the sender and the line of `Receive delivery`_:

- Received control words. In any cycle an ACK, NACK or FULL of the other direction may
  take the place of the sender's word, with a free parameter field and a free CRC-8. The
  numbers above the harness width are zero and the low byte of FULL is zero, as on the
  line. The harness decides whether the CRC-8 is good with its own copy of the rule in
  :doc:`specification` ("Control words").
- Broadcasts. The sender opens an SBF frame (SBF, 2 payload words, END) between frames or
  inside a data or FCT frame, never inside an idle frame. ``sdl_rtx`` nests broadcasts in
  data frames only, but the specification allows both, so the receiver must take both. It keeps at most 4 broadcasts
  unacknowledged, numbered in space B with the current polarity, and after a NACK of the
  other polarity or a rewind it resends every unacknowledged broadcast. Each payload word
  carries the broadcast index, its position and the epoch bit, the channel carries the
  index and the epoch bit, and the delayed flag is the low bit of the index. An idle frame
  carries the last B number sent and waits until no broadcast is left to resend. The
  receive FIFO of the port is a count, and ``bc_exit`` is free while it holds a broadcast.
  ACKs of space B go back through a one-word slot of their own, like those of space D.
- ``link_up`` is free in every cycle, and words keep arriving while it is low.
- Held frames. When a NACK of the other polarity arrives while a data or FCT frame is
  open and no broadcast is open, the free input ``hold_request`` may keep that frame open
  with its old polarity and CRC. Broadcasts of the new polarity can then nest in it, and
  after its END the sender sends the abort ALIGN and resends from the NACK's number. An
  FCT frame held this way is what the specification allows, because FCT frames are never
  aborted. A held data frame goes beyond it, and the receiver takes it the same way.

The line of ``rrx_ext`` loses no word and shows every fault as an error word, an END with a
wrong CRC or a control word with a wrong CRC-8. An SBF and an SDF with equal parameter
fields (channel 0, number 0, polarity 0 and VC 0, number 0, polarity 0) start the same
CRC-16. With silent loss the proof found two traces in which payload of one kind was taken
as the other: a lost SBF inside a data frame, and a lost abort ALIGN and SDF behind an open
broadcast. A real line reports a lost word as an error word, from the 8b/10b decoder or the
deskew FIFO (see :doc:`mlane`), so we keep silent loss in ``rrx`` and ``rrx_wrap`` only.

The properties, from :doc:`rrx` ("Word identification", "ACK and NACK requests", "Reset
and link events", "Latency" and "Events") and :doc:`specification` ("Retry"), are these:

- a good ACK or NACK word comes out on ``ack_rx`` or ``nack_rx`` one cycle later with its
  space and number, or its polarity and number, and neither pulses for anything else
  (``p_ack_rx``, ``p_nack_rx``). ``full_rx`` pulses exactly one cycle after each good FULL
  (``p_full_rx``);
- from the second cycle after a good FULL, ``ack_req.d_pending`` and ``b_pending`` stay set
  until an ACK of their space is sent, unless a DLL reset comes first (``p_full_ack``).
  :doc:`rrx` gives no cycle count for this step, so we take the two cycles of the NACK
  request, which passes through the same two stages;
- an ACK, NACK or FULL with a bad CRC-8 that reaches ``sdl_rrx`` while no retry episode is
  under way sets ``ack_req.nack_pending`` two cycles later, as an error word does
  (``p_crc8_nack``);
- every broadcast on ``bc_rx`` is the next broadcast of the stream since the last reset or
  DLL reset, with its channel, delayed flag and both payload words in place, so each is
  delivered at most once and in order (``p_broadcast``). ``p_delivery`` and ``p_fct``
  keep holding with broadcasts nested in data and FCT frames, and with control words
  anywhere;
- ``ack_req.b_seq`` counts the ``bc_exit`` pulses up to the cycle before, from the initial
  number (all ones) at reset or DLL reset, so a broadcast is never offered for
  acknowledgment before it has left the receive FIFO (``p_b_ack``);
- an END that follows a fall of ``link_up`` before any SDF, SFCT, SIF or SBF finds no
  frame open, so two cycles later ``ev.ev_frame_ok`` is zero and ``ev.ev_frame_err``
  counts it, or counts nothing when a stale polarity is held at the sequence check
  (``p_cut_end``);
- a fall of ``link_up`` in a cycle without a word, ``link_restart`` or ``dll_reset`` gives
  no error event and starts no episode (``p_fall_quiet``);
- the END of a held frame with a good CRC, which reaches ``sdl_rrx`` while its outer frame
  is open and no broadcast is open there, without ``link_restart``, ``dll_reset`` or a fall
  of ``link_up``, counts no CRC, sequence or framing error and starts no episode two
  cycles later (``p_held_end``). A new-polarity broadcast nested in the held frame may
  have ended the episode before it, so one error gives one episode in that case too.

A fall that cleared the last accepted numbers or the committed rows would let a resent
frame be delivered twice or skip a frame, which ``p_delivery`` forbids. No fault of that
kind was planted.

``rrx_ext_cover`` reaches, within 16 cycles, each of ``ack_rx``, ``nack_rx`` and
``full_rx`` (step 3), the CRC-8 NACK case and an ACK of each space sent while a FULL is
owed (step 4), the ``p_cut_end`` and ``p_fall_quiet`` cases (step 5), a data frame with a
nested control word accepted and a delivery after a fall of ``link_up`` (step 7), a
broadcast delivered (step 8), an FCT with a nested broadcast delivered (step 9), a data
frame with a nested broadcast accepted and an ACK of space B sent after a broadcast left
the FIFO (step 10), a broadcast released by an ACK of space B (step 11) and a broadcast
delivered after the sender has taken a NACK and resent (step 13). ``c_held_old_end``, the
END of a held frame that finds no episode under way and the other polarity, is reached
at step 12. That is the case of the stale frame rule.

Harness rules
~~~~~~~~~~~~~

Every harness holds reset in the first cycle and may assert it again at any time.

- ``deskew``: ``pop`` is given only while ``head_valid`` is set. Everything else is free,
  ``flush`` included.
- ``eb``: a write comes at most every other ``rx_clk`` cycle, as the lane receiver gives
  it. The four flag bits are free, so CC words come at any rate, and the word carries one
  free bit with the rest zero, which is enough because the buffer never looks at the word.
  Both sides share one reset. In ``eb_two_clocks`` the rising edges of the two clocks
  alternate, and two may fall on one step, which is equal frequency at any phase and with
  jitter. Every step outside reset has a rising edge, because a step without one changes
  no state. A frequency offset is not modelled, so CC deletion is exercised but never
  needed.
- ``mac``: FCTs, ``frame_done``, ``txb_words_ready``, ``txb_take``, ``txb_vc``,
  ``retry_free_words``, ``link_up``, ``slot_tick``, ``slot_wr`` and all of ``ctrl`` are
  free in every cycle. VC numbers are
  below 2 and ``frame_done`` carries 1 to 64 words. ``grant_take`` comes only with
  ``grant.valid``. A refund returns only words taken and not yet reported by
  ``frame_done`` or a refund, as the rules for the neighbours in :doc:`mac` require. The
  harness's credit is the announced words less the words taken plus the words refunded,
  counted from ``dll_reset`` without saturation up to 8191, so the unit's saturation at
  4095 is reached.
- ``retry``: the VC buffer offers a free word (two free low bits, the rest zero) in any
  cycle, ``grant`` is free apart from its length of 1 or 2 words and a VC below 2, and
  ``sdl_mac``'s rule of no grant in the cycle after ``grant_take`` is kept. FCT requests,
  ``slot_cut``, ``slot_mask``, ``mask_change``, ``dll_reset`` and ``b_busy`` are free, and
  so are the tracked frame number and word position at each reset and DLL reset. The
  beat assembly loads in any cycle without an abort or DLL reset and takes the main word
  when it is offered, or not. The far end acknowledges and NACKs only frames whose END
  has been loaded at least once, or numbers outside the window, which the unit must
  ignore, with either polarity on a NACK.
- ``rrx``: the rules of the sender and the line are given under `Receive delivery`_.
  ``link_up`` is held high and ``bc_exit`` low, and ``dll_reset`` is free. ``rrx_ext``
  adds the rules under `Receive control words, broadcasts and link_up`_.

The ``eb`` inductions also prove invariants that tie the harness counts to the pointers
inside ``sdl_lane_eb``: the counts match the binary pointers, the Gray pointers match the
binary ones, each side's fill lies between the true fill and the limit of 8 (the same
statements as ``a_write_fill_legal`` and ``a_read_fill_legal``), and a tracked entry still
held is in the storage.

Simulation twins
~~~~~~~~~~~~~~~~

``make formal-sim`` builds the harnesses into one Verilator testbench
(``dv/formal/sdl_fv_sim.sv``) with random stimulus, which runs every property as
concurrent SVA together with the RTL's own assertions. The stimulus keeps to the harness
rules, and the MAC stimulus also keeps FCTs within the far receive buffer and reports
every taken frame in full, as the RTL assertions of ``sdl_mac`` expect. The two elastic
buffers are written on clocks 100 ppm slower and 100 ppm faster than ``clk``, so here CC
deletion and insertion are both needed. The ``retry`` harness runs twice, at the sizes of
``retry`` and ``retry_wrap``, with a DLL reset about every 3,000 cycles, so the tracked
word changes that often. The ``rrx`` harness also runs twice, at the sizes of ``rrx`` and
``rrx_wrap``, with a DLL reset about every 4,000 cycles and a new frame pattern with it. A run lasts 200,000 cycles with a reset about every 20,000. It fails
unless:

- each FIFO harness checked at least 1,000 tracked words and the MAC made 1,000 takes;
- ``retry`` at each size resent 1,000 frames and 1,000 payload words and compared 100 of
  them with the tracked word;
- ``retry`` saw 100 NACKs of the other polarity arrive during a resend after the numbers
  had wrapped at 3-bit numbers, and resent 100 frames after number 0 was taken again at
  2-bit numbers;
- ``rrx`` at each size delivered 1,000 words, 100 FCTs and 100 words after a DLL reset,
  and checked the NACK time 100 times.

.. list-table::
   :header-rows: 1

   * - Proof property
     - Concurrent twin
   * - ``deskew``: ``p_first_in_order``, ``p_second_in_order``, ``p_second_behind``,
       ``p_tracked_held``, ``p_level``, ``p_overflow``, ``p_head_latency``
     - ``a_`` assertions of the same names in ``sdl_fv_deskew``
   * - ``eb``: ``p_first_in_order``, ``p_second_in_order``, ``p_data_accepted``,
       ``p_no_extra_word``, ``p_read_wait``, the invariants
     - ``a_`` assertions of the same names in ``sdl_fv_eb`` (``a_tracked_stored`` for
       both stored entries)
   * - ``eb``: ``p_no_cc_out``
     - ``a_no_cc_out`` in ``sdl_lane_eb``
   * - ``mac``: ``p_take_within_model``, ``p_credit_within_model``
     - ``a_take_within_model``, ``a_credit_within_model`` in ``sdl_fv_mac``
   * - ``mac``: ``p_grant_within_credit``, ``p_grant_vc``
     - ``a_grant_within_credit``, ``a_grant_vc`` in ``sdl_mac``
   * - ``retry``: ``p_framing``, ``p_align``, ``p_number``, ``p_resend_header``,
       ``p_resent_word``, ``p_resent_length``, ``p_end_crc``, ``p_idle``
     - ``a_`` assertions of the same names in ``sdl_fv_retry``
   * - ``rrx``: ``p_delivery``, ``p_fct``, ``p_nack_time``
     - ``a_delivery``, ``a_fct``, ``a_nack_time`` in ``sdl_fv_rrx``
   * - ``rrx_ext``: ``p_ack_rx``, ``p_nack_rx``, ``p_full_rx``, ``p_full_ack``,
       ``p_crc8_nack``, ``p_broadcast``, ``p_b_ack``, ``p_cut_end``, ``p_fall_quiet``,
       ``p_held_end``
     - ``a_`` assertions of the same names in ``sdl_fv_rrx``, run by
       ``make formal-deep-sim`` (below)

Seeds 1, 2 and 3 pass, each in about 3 s. In ``make formal`` of the ``.ci/run`` of commit
``c69338c``, in each of them ``retry`` at 3-bit numbers
resent about 4,200 frames and 3,600 to 3,900 payload words, compared more than 200 of them
with the tracked word and saw more than 200 NACKs arrive during a resend after a wrap. At
2-bit numbers it resent about 1,700 frames, more than 1,500 of them after number 0 was
taken again, and compared 179 to 201 words with the tracked word. ``rrx`` delivered
24,000 to 27,000 words and 6,000 to 8,000 FCTs at 3-bit numbers, 19,000 to 22,000 words
and 4,100 to 6,200 FCTs at 2-bit numbers, more than 13,000 words after a DLL reset at each
size, and checked the NACK time more than 400 times at each size. With the read address
of the elastic buffer storage moved by one entry, the simulation stops on ``a_first_in_order``.

``make formal-deep-sim``, which ``make formal-deep`` runs first, builds the ``rrx`` harness
with ``EXTENDED`` set at both sizes into a testbench of its own
(``dv/formal/sdl_fv_rrx_sim.sv``) and runs it for 200,000 cycles with the same seeds. The
stimulus of ``formal-sim`` is kept, with no lost words, and adds a control word in one
cycle of ten (one in eight of them with a random CRC-8), a broadcast request in one of six,
``bc_exit`` in one of three and a fall of ``link_up`` about every 800 cycles, up again
after about 20. ``hold_request`` is set in one cycle of two. A run fails unless each size
saw at least 50 of each case: ACK, NACK and FULL passed on, an ACK sent while a FULL was
owed, the CRC-8 NACK time, a broadcast delivered, a data frame with a nested broadcast
accepted, a cut END, a quiet fall, the END of a held frame, such an END that found no
episode and the other polarity, and a delivered word. Seeds 1, 2 and 3 pass. Each checked more than 8,000 ACKs, 4,000 NACKs and
FULLs, 1,800 CRC-8 NACK times, 8,000 broadcasts, 2,600 data frames with a nested broadcast,
130 cut ENDs and 55 quiet falls at each size. With held frames, the three seeds checked 333
to 439 ENDs of held frames at each size, 73 to 100 of them with no episode under way and
the other polarity. The build and the three runs took 30 to 34 s
on one core. On a copy of ``rtl/`` where a fall of ``link_up`` closes no frame, seed 1
stops on ``a_cut_end`` after about 1,100 cycles.

Faults that the proofs catch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To check the harnesses we put one-line faults into copies of ``rtl/`` by hand and ran the
proof on each copy. These are deliberate test bugs, outside every make target and apart
from the mutant table. Every one stopped its proof. A failure means a counterexample, and
undecided means the induction step failed and the base case of the proof's depth passed,
which ``make formal`` also counts as a failure.

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault in the copy
     - Outcome
   * - ``deskew``
     - full one word early (``stored == DEPTH - 1``)
     - fails ``p_overflow``
   * - ``deskew``
     - write address wrong on the second pass (top pointer bit folded in)
     - fails ``p_second_in_order``
   * - ``deskew``
     - head dropped on a push without a pop
     - fails ``p_level``
   * - ``eb``, ``eb_two_clocks``
     - storage read one entry ahead
     - fails ``p_first_in_order``, ``p_second_in_order``
   * - ``eb_two_clocks``
     - every word, not only CC, dropped above the high mark
     - undecided on ``p_data_accepted``
   * - ``eb_two_clocks``
     - write pointer copy one ahead before its synchronizer
     - fails ``p_read_fill``
   * - ``mac``
     - credit left out of the grant length
     - fails ``p_grant_within_credit``
   * - ``mac``
     - FCT credited twice over
     - fails ``p_credit_within_model``
   * - ``mac``
     - a take no longer marks the pipeline stale
     - undecided on ``p_grant_within_credit``
   * - ``retry``
     - ``sdl_rtx_retry``: the descriptor cursor restarts two past the acknowledged number
       at a rewind
     - fails ``p_idle`` at step 4 (an idle frame while a frame is left to resend)
   * - ``retry_deep``
     - ``sdl_rtx_retry``: the word fetch does not advance within a frame
       (``cursor_addr <= fetch_addr``), which spares the first word of every resent frame
     - fails ``p_resent_word`` at step 13 (the second word of a resent frame repeats the
       first). ``retry`` at 12 cycles does not reach it
   * - ``retry``
     - ``sdl_rtx_frame``: an aborted first transmission does not give back its number
     - fails ``p_idle`` at step 6 (the idle frame names a number never sent)
   * - ``rrx``
     - ``sdl_rrx_seq``: a repeat of the last accepted number is accepted again
     - fails ``p_fct`` at step 9 (an FCT delivered twice)
   * - ``rrx``
     - ``sdl_rrx_hold``: every END commits its frame, accepted or not
     - fails ``p_delivery`` at step 8
   * - ``rrx``
     - ``sdl_rrx_seq``: an episode start does not request a NACK
     - fails ``p_nack_time`` at step 4
   * - ``rrx``
     - ``sdl_rrx_seq``: ``fct_rx`` is not cleared by ``dll_reset``
     - fails ``p_fct`` at step 5 (an FCT of the old link after the DLL reset)
   * - ``rrx``
     - ``sdl_rrx_hold``: ``dll_reset`` leaves the pointers of the holding buffer
     - fails ``p_delivery`` at step 7
   * - ``rrx_ext``
     - ``sdl_rrx_ident``: every good ACK is passed as one of space D
     - fails ``p_ack_rx`` at step 3
   * - ``rrx_ext``
     - ``sdl_rrx_ident``: the polarity of a good NACK is passed inverted
     - fails ``p_nack_rx`` at step 3
   * - ``rrx_ext``
     - ``sdl_rrx_ident``: FULL is passed without its CRC-8 check
     - fails ``p_full_rx`` at step 3
   * - ``rrx_ext``
     - ``sdl_rrx_seq``: a good FULL forces only the ACK of space D
     - fails ``p_full_ack`` at step 4
   * - ``rrx_ext``
     - ``sdl_rrx_seq``: a CRC-8 error is counted but is no error of the retry episode
     - fails ``p_crc8_nack`` at step 4
   * - ``rrx_ext``
     - ``sdl_rrx_bc_hold``: every broadcast END commits its entry, accepted or not
     - fails ``p_broadcast`` at step 11
   * - ``rrx_ext``
     - ``sdl_rrx_seq``: the B number offered for an ACK is the last accepted B number, not
       the exit count
     - fails ``p_b_ack`` at step 7
   * - ``rrx_ext``
     - ``sdl_rrx_ident``: a fall of ``link_up`` closes no frame
     - fails ``p_cut_end`` at step 5
   * - ``rrx_ext``
     - ``sdl_rrx_ident``: a fall of ``link_up`` counts as a ``link_restart``
     - fails ``p_fall_quiet`` at step 5
   * - ``rrx_ext``
     - ``sdl_rrx_seq`` without the stale frame rule of :doc:`specification` ("Frames"),
       as it was before that rule
     - fails ``p_held_end`` at step 12 (12 s on one core). The simulation twin stops on
       ``a_held_end`` of the 2-bit instance after about 2,400 cycles with seed 1
   * - ``rrx_ext_cover``
     - ``sdl_rrx_frame``: the words of a nested broadcast enter the CRC-16 of the frame
       around it
     - ``c_broadcast_nested`` and ``c_broadcast_in_fct`` unreached within 16 cycles
       (143 s), so the cover check fails. The safety properties cannot see this fault,
       because the frame around the broadcast is only rejected and resent

The ``rrx_ext`` and ``rrx_ext_cover`` rows were run on the harness as committed, at the
depths of ``make formal-deep``, and each run took 8 to 12 s on one core apart from the
cover check.

The ``retry`` harness with a model of the frame builder was replaced by the one above.
Two of its faults (the rewind and the word fetch) were run again on the new harness, with
a third in the frame builder. The word fetch fault shows only in the second payload word
of a resent frame. The harness before the tracked word compared every resent word too, but
did not reach the second one within 13 cycles (757 s on the loaded machine), so the fault
survived it. With the tracked word, ``retry_deep`` (14 cycles) found the counterexample at
step 13 after 124 s of solver time, 131 s for the whole run on one core. The simulation
twins built on the same copy stop on ``a_resent_word`` of the 3-bit instance with seeds 1,
2 and 3, after about 4,150, 280 and 9,920 cycles. SBY reports an ``rrx``
counterexample as ERROR, because converting its trace fails (an assertion in Yosys's
witness tool), and ``make formal`` counts that as a failure as well. The failing
assertion is the output number that ``abc bmc3`` names in the log. The rows of ``retry``
and ``rrx`` were run again on the present harnesses, the tracked word and the FCT frames
and ``dll_reset`` of the receive sender included, and each of those runs took 6 to 10 s on
one core.

Limits of the proofs
~~~~~~~~~~~~~~~~~~~~

- ``retry`` and ``rrx`` are bounded at 12 and 15 cycles at 3-bit numbers, which reach
  no wrap. In ``make formal`` the 2-bit proofs reach a wrap of the numbers
  (``retry_wrap`` at step 14 of 15, ``rrx_wrap`` at step 15 of 16), but no resend, NACK
  or duplicate across it. The unbounded ``retry_wrap_prove`` covers those cases for the
  retry path at 2-bit numbers, in ``make formal-deep`` only. At 3-bit numbers ``retry``
  reaches the second payload word of a resent frame only in ``make formal-deep`` (14
  cycles), and a second NACK during a resend only of short frames. Only the simulation
  twins run past these cases at 3-bit numbers and in ``sdl_rrx``.
- ``retry`` checks the END CRC only with ``CHECK_CRC`` set, which ``make formal`` does
  not set, and compares the low 16 bits and K flags of each resent payload word.
- ``retry`` watches the main words at the beat assembly, so the output stage, broadcast
  nesting and ``sdl_rtx_bcast`` are not part of it. ``rrx`` leaves out broadcasts, a fall
  of ``link_up`` and received ACK, NACK and FULL words (see `Receive delivery`_). Those are
  proved by ``rrx_ext`` in ``make formal-deep`` only, bounded at 18 cycles, on a line
  without silent word loss and at one word per cycle. The last cycle of the NACK path, in ``sdl_rtx``, is measured by a test and not
  proved.
- The simulation twins of the ``rrx_ext`` properties run in ``make formal-deep-sim``, which
  is part of ``make formal-deep`` and not of CI.
- The clock model of ``eb_two_clocks`` moves a pointer copy through the synchronizers
  as a whole word, so it says nothing about metastability or skew between bits, which the
  Gray code is there for. ``eb`` proves the same properties with one clock.
- The ``mac`` proof takes ``frame_done``, ``txb_take`` and ``txb_vc`` free, so it shows
  that credit holds whatever the frame builder reports, but not that the held words follow
  it.

Coverage
--------

Every testbench of ``make test`` is built once, with Verilator's ``--coverage-line`` and
``--coverage-user``, and ``make test`` runs the lists on those binaries. Each test writes
its own data file under ``build/coverage/data``, named after its suite, test and seed,
because tests run side by side. ``make coverage`` runs ``make test`` and then
``dv/coverage/report.py``, which merges the data of ``rtl/`` with ``verilator_coverage``
and writes a report per unit and file and in total to ``build/coverage/coverage.txt``,
with the uncovered lines and branches in ``build/coverage/uncovered.txt``. The rules live
in ``dv/coverage/coverage.mk``, which the Makefile includes. CI runs ``make coverage`` in
place of ``make test``, so the lists run once and there is no second build.

The target fails when a list run fails, when a test of a list left no data file (a test
listed as a known failure is noted instead), when ``verilator_coverage`` fails on the data,
when an exclusion matches no point, when line or branch coverage of ``rtl/`` is below 90 %,
when a cover point of the test plan was never hit (a bin listed with its reason in
``dv/coverage/known_unhit.txt`` is reported instead, and the list is now empty), or when a
bin named in ``dv/coverage/cover_points.txt`` (the bins of the table below) is missing
from the data.

Counting
~~~~~~~~

Verilator's line coverage gives two kinds of point. A line point counts the entries into a
block of statements, and each ``case`` item has one of its own. A branch point counts one
arm of an ``if`` (the ``else`` arm too, even when it is not written) or one side of a
``?:`` operator. We count:

- lines: every source line that a line or branch point spans, covered when any point that
  spans it was reached;
- branches: every branch point, covered when it was reached.

Points are keyed by file, line and column, so every instance of a module adds to one count,
and the two builds and all testbenches are merged. Code that no build elaborates (a
``generate`` arm that neither build takes) has no points and is not counted. Concurrent
assertions give no line points.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` holds one row per excluded range: file, lines, kind (line,
branch or both) and the reason.

We exclude only code that cannot run in the codec or that the tool cannot count:

- the assertion block of ``sdl_dec8b10b``, whose guarding ``if`` reads 0 although its
  immediate assertions fire when violated;
- the constant functions of ``sdl_ram_1r1w`` that choose the memory macro at elaboration;
- ``if`` arms that end in ``return`` inside a function (``end_verdict`` and ``seq_check``
  in ``sdl_rrx_seq``, ``gap_after`` in ``sdl_rtx_out``). Verilator 5.052 never counts
  such an arm, which we reproduced on a module of 20 lines;
- the ``sdl_rrx_ident`` arm for an ALIGN word without the abort flag, because
  ``sdl_mlane_rx`` passes an ALIGN of a consumed column to ``sdl_rrx`` only with the flag
  set.

The report fails on a row that matches no point, so a row left behind by an RTL change
is found. Rows name line numbers and have to be checked when the file changes.

Cover points
~~~~~~~~~~~~

``dv/tb/sdl_tb_cover.sv`` holds one covergroup per direction of the top-level testbench.
It watches only the ports, the cable and the wire monitors' decoded streams, and samples
on the falling edge of the sending end's clock. Both directions add to the same bins.
Each requirement corner case and each design-review case that a simulation can show has a
bin. DR-11 is a timing case, checked by ``make synth``, and has none. A flip counts as
aimed when the link monitor's aim hits the word, so random flips are not attributed.

.. list-table::
   :header-rows: 1

   * - Bin
     - Case
     - Taken when
   * - ``lost_nack``
     - a lost NACK
     - an aimed flip damages a NACK word, and the same end then sends a NACK of the same
       polarity
   * - ``second_error_in_resend``
     - a second error during a resend
     - the sending end's stream changes polarity twice with resent data frames and no new
       data frame between
   * - ``full_after_reconnect``
     - a full retry buffer after ACKs are lost across a reconnect (DR-9)
     - every lane of the sending end left the link without a core reset, and after its
       first frame back the end sends FULL and a resent data frame within 50,000 cycles
   * - ``lane_loss_in_frame``
     - a lane dying mid-frame
     - a lane that carried link words stops while a frame is open (the link monitor's lane
       loss count)
   * - ``slot_boundary_in_frame``
     - a slot boundary inside a frame
     - the arbiter model's slot changes while a data frame is open on the wire
   * - ``slot_cuts_frame``
     - the same, with the frame's VC excluded (DR-5)
     - as above, and the new slot does not allow the VC of the open frame
   * - ``dr1_align_error``
     - DR-1
     - an aimed flip hits an ALIGN word
   * - ``dr2_bc_backpressure``
     - DR-2
     - the sending end's broadcast port has refused for 100 cycles while the far sink has
       stalled for as long
   * - ``dr3_align_before_nack``
     - DR-3
     - an end's ALIGN mask loses a lane and its next NACK follows within 200 cycles
   * - ``dr4_bc_during_resend``
     - DR-4
     - a broadcast is accepted while a resent data frame is open on the wire
   * - ``dr6_cc_error``
     - DR-6
     - an aimed flip hits a CC word
   * - ``dr7_late_error_max_frame``
     - DR-7
     - an aimed flip hits payload word 48 or later, or the END, of a 64-word data frame
   * - ``dr8_bc_back_to_back``
     - DR-8
     - an SBF follows the END of a broadcast frame with no word between
   * - ``dr8_error_in_bc_resend``
     - DR-8
     - an aimed flip hits a word of a resent broadcast frame
   * - ``dr10_credit_exhausted``
     - DR-10
     - a new data frame uses the last of the far end's credit for its VC
   * - ``r2_1_outage_after_fresh_link``
     - R2-1
     - after a core reset an end closes a frame, and then every lane of the far end goes
       down after at least one of them carried a link word, before the far end closes a
       frame
   * - ``r2_2_stuck_rx_data``
     - R2-2
     - ``rx_data`` of a lane stays at one value for 64 receive cycles with ``rx_los`` low
   * - ``r2_3_bc_stall_peer_reset``
     - R2-3
     - the core reset of an end asserts while the far broadcast sink has stalled for 100
       cycles
   * - ``r2_4_abort_in_data_frame``
     - R2-4
     - an abort ALIGN column closes an open data frame
   * - ``r2_4_lane_rejoin``
     - R2-4
     - an ALIGN mask that named at least one lane gains a lane
   * - ``r2_5_bc_during_idle_frame``
     - R2-5
     - a broadcast is accepted while an idle frame is open on the wire

Measured coverage
~~~~~~~~~~~~~~~~~

The figures below are those of ``make coverage`` in the ``.ci/run`` of commit ``0591804``,
on a clean clone with two cores. Every list passed and every run left its data file: 62
runs of ``small.list``, 109 of ``large.list``, the 23 cases of ``dll.list`` and the 25 of
``mac.list`` in each build, and the two lane testbenches, 269 runs in all. Each of the six exclusion rows matched a
point. Lines and branches of ``rtl/`` per unit, after the exclusions above:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - ``sdl_lane``
     - 390 of 390
     - 100.0
     - 133 of 134
     - 99.3
   * - ``sdl_mlane``
     - 377 of 380
     - 99.2
     - 100 of 102
     - 98.0
   * - ``sdl_rtx``
     - 625 of 626
     - 99.8
     - 185 of 186
     - 99.5
   * - ``sdl_rrx``
     - 398 of 399
     - 99.7
     - 92 of 94
     - 97.9
   * - ``sdl_mac``
     - 229 of 229
     - 100.0
     - 72 of 72
     - 100.0
   * - ``sdl_vcb``
     - 382 of 382
     - 100.0
     - 128 of 128
     - 100.0
   * - ``sdl_mgmt``
     - 254 of 256
     - 99.2
     - 36 of 36
     - 100.0
   * - common
     - 34 of 34
     - 100.0
     - 16 of 16
     - 100.0
   * - total
     - 2689 of 2696
     - 99.7
     - 762 of 768
     - 99.2

The ``sdl_rrx`` figures rose from 391 lines and 91 branches in the ``.ci/run`` of
``c69338c``, through the data link layer case ``unknown_cw`` and ``retry_other_polarity``.
Every other unit gave the same figures as there. Hits per cover point, both directions
summed, in the ``.ci/run`` of ``c69338c`` (59 and 105 top-level runs):

.. list-table::
   :header-rows: 1

   * - Bin
     - Small build
     - Large build
   * - ``dr10_credit_exhausted``
     - 1682
     - 1959
   * - ``dr1_align_error``
     - 4
     - 28
   * - ``dr2_bc_backpressure``
     - 4
     - 11
   * - ``dr3_align_before_nack``
     - 0
     - 100
   * - ``dr4_bc_during_resend``
     - 354
     - 1204
   * - ``dr6_cc_error``
     - 4
     - 27
   * - ``dr7_late_error_max_frame``
     - 41
     - 60
   * - ``dr8_bc_back_to_back``
     - 6138
     - 4144
   * - ``dr8_error_in_bc_resend``
     - 8
     - 8
   * - ``full_after_reconnect``
     - 30
     - 101
   * - ``lane_loss_in_frame``
     - 70
     - 135
   * - ``lost_nack``
     - 5
     - 5
   * - ``r2_1_outage_after_fresh_link``
     - 1
     - 1
   * - ``r2_2_stuck_rx_data``
     - 0
     - 4
   * - ``r2_3_bc_stall_peer_reset``
     - 1
     - 1
   * - ``r2_4_abort_in_data_frame``
     - 229
     - 897
   * - ``r2_4_lane_rejoin``
     - 0
     - 891
   * - ``r2_5_bc_during_idle_frame``
     - 1156
     - 1092
   * - ``second_error_in_resend``
     - 5
     - 12
   * - ``slot_boundary_in_frame``
     - 1333
     - 1945
   * - ``slot_cuts_frame``
     - 1099
     - 501

Every bin is hit in at least one build, and ``dv/coverage/known_unhit.txt`` lists none.
Of the three bins with no hit in the small build, ``r2_4_lane_rejoin`` needs a second lane,
``r2_2_stuck_rx_data`` comes from ``stuck_lane``, which is in the large list only, and
``dr3_align_before_nack`` was not reached with one lane.

A second ``.ci/run`` of the same commit on two cores gave the same coverage report, and
its ``build/coverage/uncovered.txt`` names 14 lines and 7 branches. Of those, these are
reachable and were not reached, and each needs a new test:

- ``sdl_lane_fsm``: the initialization timer held at its maximum, which needs
  INIT_TIMEOUT at its largest value and a handshake that never completes.
- ``sdl_mlane_rx``: overflow of a lane's deskew FIFO and the group timer held at its limit,
  which need skew beyond 8 words.
- ``sdl_rrx_ident``: a control word with a good comma and an unknown type character, or
  with K flags on its later characters. This one has since turned out not to be reachable
  from the codec's ports. ``retry_unknown_cw`` and ``retry_cw_k_flags`` put both forms on
  the wire, and in both builds the arm (lines 97 to 100) stayed at zero, because
  ``sdl_mlane_rx`` passes both on as error words (see :doc:`known_issues`). The data link
  layer case ``unknown_cw`` reaches it in both builds.
- ``sdl_rrx_seq``: the END of a frame of the other polarity outside an episode, the second
  outcome at line 84. ``retry_other_polarity`` reaches it in both builds with a frame whose
  polarity is rewritten on the cable (`Polarity swap`_).
- ``sdl_mgmt_counter``: a counter held at its maximum.

The rest are ``if`` arms that end in ``return`` inside a function, which Verilator does not
count (see `Exclusions`_), and which the exclusion rows of that run did not span:
``gap_after`` in ``sdl_rtx_out`` at lines 80 and 81, and ``end_verdict`` and
``seq_check`` in ``sdl_rrx_seq`` at lines 83 and 97 to 98. The rows now span every such
arm.

Cost of coverage
~~~~~~~~~~~~~~~~

These figures were recorded with commit ``0bb41b9``, when the lists were shorter than
today. They were measured on this machine while it ran other jobs (load average about 22
on 8 cores), so the CPU times are the figures to compare:

.. list-table::
   :header-rows: 1

   * - Step
     - Plain
     - Coverage
   * - build of the small top-level testbench, CPU
     - 689 s
     - 1,520 s
   * - build of the large top-level testbench, CPU
     - not measured
     - 1,765 s
   * - builds of the unit testbenches, CPU
     - not measured
     - 1,305 s
   * - the 57 tests of ``small.list``, CPU
     - 316 s
     - 489 s
   * - the 98 tests of ``large.list``, CPU
     - 1,559 s
     - 2,455 s
   * - the 90 unit tests of ``dll.list`` and ``mac.list``, both builds, CPU
     - 15 s
     - 21 s

The plain run times come from an earlier run of the same sources without the cover
points, at a lighter load, so the ratio of about 1.57 for the runs is an upper bound. The
builds are the larger cost, about 2.2 times the CPU of a plain build for the small
testbench.

These figures led us to drop the plain builds. ``make tbs`` now builds the coverage
binaries only, and CI runs ``make coverage`` in place of ``make test``, so every list runs
once and no testbench is built twice.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults. These are deliberate test bugs, drawn
once by ``dv/mutants/draw.sh`` with ``shuf`` across the seven units, half of them in
control logic, each with its fault taken from a fixed list of operators. Rows m35 and m36
are not drawn: they are the late arbiter of `Late arbiter`_, one fault run on each build.
It needs new registers, so its row names ``dv/mutants/late_arbiter.patch`` in the file
column, and the runner applies that patch to the copy in place of a line. ``make mutants``
applies each to a copy of ``rtl/`` and runs the test named in its row. A test failure,
including the cycle watchdog, is a kill. A build error, a moved line that cannot be found
or the wall-clock limit is not. A survivor listed in ``dv/mutants/equivalent.tsv`` is
compared with the original module by eqy, and ``dv/mutants/waived.tsv`` holds the waived
rows with their reasons (at most two). A row of ``equivalent.tsv`` names its proof: either
the runner's own eqy flow, or a script that runs outside the runner and outside CI. The
runner does not run rows of the second kind and lists each of them with the command that
proves it.

CI runs the rows of all seven units and m35 and m36 (``make mutants-ci``), every row
except m29 and m30, whose proof runs outside CI (see `Rows of sdl_mgmt`_). In the
``.ci/run`` of commit ``c69338c`` every base test passed, and of the 30 rows run, 26 were
killed (9 of them by an assertion), m03 and m22 were shown equivalent by eqy, and m09 and
m24 survived as waived: m09 changes hold words that are never read, and m24 differs only
when BW_MIN is not below BW_MAX, which the register description forbids. The rows of
``sdl_mlane``, ``sdl_vcb`` and ``sdl_mgmt`` are described in more detail below.

Runner
~~~~~~

The runner first makes sure that each testbench that the selected rows name exists for
the unmodified ``rtl/``, and runs every named test on it once. A row whose test does not
pass there is reported as NO BASE and counts as neither killed nor equivalent, because a
kill by a test that already fails means nothing. The testbench files are copied into the
output folder when the run starts, so every build of one run sees the same testbench.

``make mutants`` and ``make mutants-ci`` pass the folder of ``make tbs`` (``TB_BUILD``) and
its Verilator flags (``TB_CC_FLAGS``). The base runs then use the binaries of ``make tbs``
themselves, so there is no base build. Each copy is verilated with the same flags into a
folder of the same relative name as its testbench in ``make tbs``. Every generated file
that the fault leaves alone is then identical to the one of ``make tbs``. It takes that
file's time stamp, and the objects of ``make tbs`` are copied beside it, so make compiles
only the files that the fault changed, at ``-O0``. When the fault changes a header, as
the two late-arbiter patches do by adding registers, every file is compiled again at
``-O0``. The build log of each row lists the files that changed. The report ends with the
seconds each row and each base run took.

Without ``TB_BUILD`` (``dv/mutants/run.sh`` called on its own) the runner builds each base
testbench itself and then each copy in full, through ``ccache`` when it is installed, with
the cache in ``mutants/ccache`` of the build folder. The verdicts do not depend on either
way of building.

The runner uses as many jobs as ``nproc`` reports (``MUTANT_JOBS`` overrides it). Rows
applied as patches start first, then the rows of the top-level testbenches, because they
take longest. A row listed in ``dv/mutants/equivalent.tsv`` goes to eqy before it is
built. When eqy shows the module unchanged, no test can kill the row and it is not built.
Otherwise it is built and run like any other row. The wall-clock limit of a row's test is
1,800 s (``MUTANT_TIME_LIMIT``), high enough for a loaded machine. It never counts as a
kill.

The table gives the seconds per row of earlier runs of the runner on its own, without
``TB_BUILD``, with ``MUTANT_JOBS=2`` and ``JOBS=2`` on a shared machine (about 22 runnable processes on 8 cores). The two lane runs came one after
the other and gave the same verdicts. Each row's time covers its copy, build and run, and
eqy where it applies. Without the cache a large top-level row also pays the full C++
compile that the base build shows.

.. list-table::
   :header-rows: 1

   * - Run
     - Rows
     - Without cache
     - With cache
   * - ``run.sh lane``
     - m01 to m04
     - 108, 110, 146, 137 (4 min 14 s in all, the runner without base runs)
     - 13, 15, 30, 26 after a 42 s base build and a 3 s base run (1 min 27 s in all)
   * - ``run.sh mlane vcb``
     - base build of ``top_large``
     - 869 (245 verilating, 615 compiling)
     - not applicable
   * - ``run.sh mlane vcb``
     - m05, m06, m08, m31, m33 (one row each)
     - not run
     - 571, 554, 499, 542, 419 (330 to 515 of each is verilation, 18 to 50 compiling)
   * - ``run.sh m06 m08 m33``
     - base build, then m06, m08, m33 (lighter load)
     - not run
     - 500 for the base build (251 verilating, 243 compiling), then 279, 284, 277
   * - ``run.sh mlane vcb``
     - m07, m32, m22 (m22 with eqy)
     - not run
     - 1,259, 1,049 and 1,418, because these changes reach most of the generated files
       (710 to 790 compiling)

Verilation of the large top level is not cached and takes most of a row's time. The
C++ compile of a row drops from about 615 s to 18 to 50 s for five of the eight rows. For
m07, m22 and m32 it does not drop, and on the loaded machine it took longer than the base
build. The whole run of 8 rows took 72 minutes.

Rows of sdl_mlane and sdl_vcb
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The old text of the rows m19, m20 and m21 of ``sdl_vcb`` is no longer anywhere in their
files, so the runner's exact line search finds nothing (LINE GONE), and the rows have left
the table with the reason in its comment. They were taken out before the run, not run. ``dv/mutants/draw.sh 31 vcb 3`` drew m31 to m33 in their place. A later draw
names a seed, a unit and a number of rows. Each added row takes the class that has fewer
rows in the table (control on a tie), so the table stays half in control logic. The lines
come from ``shuf`` with a random source made from the seed, a line is skipped when a row
of the same file already names its line number or its text, and the ids continue after the
highest one that the table or its comments name.

The old text of m22 appears three times in ``sdl_vcb_bc``. The runner takes the copy
nearest the recorded line, which is the loop that counts the broadcasts dropped by a peer
reset. Its extra pass reads one entry beyond the FIFO, and eqy shows the module unchanged.

The results are those of ``bash dv/mutants/run.sh mlane vcb``. Every base test passed.
``make mutants-ci`` in the ``.ci/run`` of commit ``c69338c`` gave every row the same
verdict.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Verdict
   * - m05
     - ``sdl_mlane_tx``, line 84: a control word other than CW_ALIGN is taken for an ALIGN
     - ``top_large flips 16``
     - killed by a test check (the link never comes up)
   * - m06
     - ``sdl_mlane_tx``, line 235: ``tx_ready`` resets high
     - ``top_large clean_counters 19``
     - survived ``flips 16``, killed by the reset check of the multi-lane layer
   * - m07
     - ``sdl_mlane_rx``, line 241: a bad column whenever the column is not complete
     - ``mlane_rx`` (every case of the multi-lane receive testbench)
     - killed by an assertion (``a_pop_head`` of ``sdl_mlane_rx``), first on
       ``top_large flips 16`` and again on ``mlane_rx`` with ``run.sh m07``
   * - m08
     - ``sdl_mlane_rx``, line 382: ``ev_stripe_err`` resets high
     - ``top_large clean_counters 19``
     - survived ``flips 16``, killed by the reset check and by STRIPE_ERR reading 1 at
       both ends after power-up
   * - m22
     - ``sdl_vcb_bc``, line 141: one pass too many in the peer reset count
     - ``top_large traffic 4``
     - survived the test, shown equivalent by eqy (see above)
   * - m31
     - ``sdl_vcb_fct``, line 111: words on ``rxd`` take credit from every other VC
     - ``top_large traffic 4``
     - killed by an assertion (``a_credit_bound`` of ``sdl_vcb_fct``)
   * - m32
     - ``sdl_vcb_rx``, line 189: a beat takes one word beyond the head count
     - ``top_large traffic 4``
     - killed by an assertion (``a_prefetch_bound`` of ``sdl_vcb_store``)
   * - m33
     - ``sdl_vcb_rx``, line 145: the EEP word of a peer reset lowers the append count
     - ``top_large core_reset_a 12``
     - survived ``traffic 4``, killed by a test check (packets from before the peer reset
       delivered without their EEP end, joined to later words)

m06 and m08 change only reset values inside the multi-lane layer, which no port of the
codec shows while it is in reset, so they survived ``flips``. Their rows now name
``clean_counters``, which checks the outputs of ``u_mlane`` in reset against the reset
rules of :doc:`mlane` and reads the stripe counters after a clean link-up. m33 loses the
EEP word that closes an open packet at a peer reset, which ``traffic`` never causes. Its
row now names ``core_reset_a``, where end B's peer reset cuts packets in progress and the
reference model finds them joined to later words. ``bash dv/mutants/run.sh m06 m08 m33``
with the new test names passed both tests on the unmodified ``rtl/`` and killed all three
rows, so every row of ``sdl_mlane`` and ``sdl_vcb`` is now killed or shown equivalent.

Rows of sdl_mgmt
~~~~~~~~~~~~~~~~

``MUTANT_CI_UNITS`` includes ``sdl_mgmt``, so ``make mutants-ci`` runs m28 and m34 against
their tests in the small top-level testbench. m29 and m30 are shown equivalent by
``dv/mutants/prove_mgmt.sh``, which runs eqy on ``sdl_mgmt`` as elaborated in each build
top. On the present ``sdl_mgmt`` eqy needed about 5 minutes of CPU time per row in the
small build and 10 in the large one (3,557 and 5,674 partitions, one core), so it runs
outside CI, and the runner only lists these two rows.

Two changes of ``sdl_mgmt`` touched these rows. The register block no longer keeps its own
copy of the slot table and reads the table through a read port of ``sdl_mac``, and the
read data register is cleared after each transfer (see :doc:`interface`, "APB port").

- m27 has left the table. Its line, the valid bit of a slot table write at line 276, was
  realigned by Verible when the copy's write beside it went away, so its old text is no
  longer in the file. ``dv/mutants/draw.sh 34 mgmt 1`` drew m34 in its place, a control
  row as the class count asks. Chance gave it the same statement in its new form, with the
  same fault.
- m28 sets the setup strobe in every cycle of a legal APB sequence, the last access cycle
  included, so the read data register is loaded between transfers as well. Before the read data rule, ``prdata``
  changed only where nothing defined it, and the row survived every test. Under the rule,
  ``prdata`` shows the data of the last address after each access, which the response
  check of the APB master reports. Its line did not change, so its old and new text stand.
- The lines of m29 and m30 moved but did not change. ``prove_mgmt.sh`` takes the nearest
  copy of a moved line, as the runner does, which is now line 328 for m29 and line 322 for
  m30. Both proofs were run again after the two changes above, with ``bash
  dv/mutants/prove_mgmt.sh m29 m30`` on the present ``sdl_mgmt``, and eqy showed both rows
  equivalent in both builds.

Before ``make mutants-ci`` ran with ``sdl_mgmt`` in its list, m28 was run by hand in the
runner's way: a copy of ``rtl/``, the row applied by the same line search and line
replacement, a build of the small top-level testbench from the copy, and the row's test.
The unmodified RTL passed ``reset_access`` (seed 15, 21 s), ``registers`` (seed 31, 84 s)
and ``slot_mask_write`` (seed 61, 58 s). The first error of m28 in the table is from that
run. In the ``.ci/run`` of commit ``c69338c`` the runner's base runs of ``reset_access`` 15
and ``slot_mask_write`` 61 passed, and both m28 and m34 were killed by a test check.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Verdict
   * - m28
     - ``sdl_mgmt``, line 86: the setup strobe is set between transfers and in the last
       access cycle
     - ``top_small reset_access 15``
     - killed by a test check, the response check of the APB master: ``apb b: prdata
       00000211 outside the completion of a read (psel 0 penable 0 pwrite 0 pready 1)``
       from 113 ns, the CONFIG value read at reset release shown again in idle cycles
   * - m29
     - ``sdl_mgmt``, line 328: one pass too many in the link counter clears
     - ``top_small reset_access 15``
     - shown equivalent by ``prove_mgmt.sh`` in both builds, on the present ``sdl_mgmt``
   * - m30
     - ``sdl_mgmt``, line 322: one pass too many in the lane counter clears
     - ``top_small reset_access 15``
     - shown equivalent by ``prove_mgmt.sh`` in both builds, on the present ``sdl_mgmt``
   * - m34
     - ``sdl_mgmt``, line 273: no slot table write is passed to ``sdl_mac``
     - ``top_small slot_mask_write 61``
     - killed by a test check in ``make mutants-ci`` of the ``.ci/run`` of ``c69338c``.
       The same fault on the old form of the line (m27) was killed by this test before.

Continuous integration
----------------------

``.ci/run`` installs the packages it is missing, checks that every tool it calls is on the
path, and runs the test command of the README with ``N`` set to what ``nproc`` reports, so
the same script fills two cores or eight:

.. list-table::
   :header-rows: 1

   * - Step
     - Contents
   * - ``make -jN lint elab tbs JOBS=N``
     - Verilator and slang lint of both builds, the control word table against its
       generator, the Yosys elaboration checks, and the eight testbenches, each built once
       with line and user coverage of ``rtl/``, the two top-level ones first because they
       take longest
   * - ``make coverage``
     - every list of ``make test`` on those binaries, then the coverage report and its
       thresholds
   * - ``make -jN synth-ram-check formal mutants-ci JOBS=N``
     - the mapped RAM wrappers on the macro models, the SymbiYosys proofs, ``N`` at a
       time, and their simulation twins, and the mutant rows of the units in
       ``MUTANT_CI_UNITS``, each copy compiled from the objects of ``make tbs``

The first and the last step run targets side by side. Lint and elaboration are serial and
take about 20 s, and the proofs and the mutant rows each end on a few long jobs, so beside
each other neither leaves a core idle. The tests run alone, because each has a time limit.

``run_tests.sh`` takes several lists, each with its own coverage folder, time limit and
known failures, and runs them from one pool of as many jobs as ``nproc`` reports. ``make
test`` hands it the six lists of the top-level, data link and MAC testbenches at once, so
no list waits for the longest test of the list before it. The lane testbenches, about 3 s
in all, run ahead of the pool. The longest tests (``LONG_TESTS`` in the Makefile) start
first, in the order named, across all lists. The proofs and the mutant runner also start
as many proofs or builds as ``nproc`` reports. The script prints the seconds of each step.

Every case of the lists runs in CI. The one random test that runs fewer seeds there is
``reconnect``, which ``make test`` runs with seed 17 in each build. ``make regress`` runs
its whole seed set (17 and 20 to 26) in both builds from ``dv/tests/cases/regress_small.list``
and ``regress_large.list``. It passed all 16 runs on the testbenches of commit
``c69338c``, whose RTL and tests are those of the measured run below (``TEST_JOBS=1`` on
one core, 63 s). The seven seeds that left CI took 1 to 2 s each in the small build and 5
to 8 s each in the large one.

Build and run time
~~~~~~~~~~~~~~~~~~

Most of the CI time goes into the C++ compile of the testbenches, the top-level lists and
the mutant rows on top-level tests. On one core (``taskset -c 7``, ``JOBS=1``,
``TEST_JOBS=1``, ``MUTANT_JOBS=1``), while block layouts loaded the rest of the machine,
the RTL and tests of commit ``3d07e27`` took these times:

.. list-table::
   :header-rows: 1

   * - Target
     - Time
     - Parts
   * - ``make tbs``
     - 948 s
     - ``tb_large`` 359 s, of which 45 s to verilate, ``tb_small`` 263 s, the two data
       link testbenches 93 s and 102 s, ``tb_lane`` 45 s, ``tb_mlane_rx`` 39 s, the two
       MAC testbenches 20 s and 27 s
   * - ``make test``
     - 1,666 s
     - large top-level list 1,255 s (``qos_share_100m`` 113 s, ``qos_share``
       110 s, ``retry_target`` 81 s, ``lane_ppm`` 41 s, the other 110 runs 24 s or less
       each), small top-level list 386 s, data link lists 13 s, MAC lists 10 s, lane
       testbenches 3 s
   * - ``make mutants-ci``
     - 1,621 s
     - m35 390 s (288 s to build the copy wholly at ``-O0`` and 102 s for
       ``qos_priority``, which takes 18 s on the CI binary), the other top-level rows 48 s
       to 104 s each, of which 37 s to verilate a large-build copy, the unit rows 16 s to
       49 s each

The run of the large list was stopped for 37 s during ``qos_share_100m`` for another
measurement, and the figures above leave that out. The build folder was given by an
absolute path, so each mutant copy also
compiled the five Verilator run-time objects again (about 12 s a row), which a copy in
the relative ``build`` folder of ``.ci/run`` does not. With ``make formal`` (368 s of
proofs on one core in the run that `Formal proofs`_ gives) and the lint, the work of ``.ci/run`` is about
4,200 s of CPU, so two cores cannot finish it in half an hour in any order. We keep it
down in these ways, and none of them removes a test or a check:

- The APB master drives every transfer from one process. ``access`` hands that process
  the request and waits for it in the same time step, so the bus timing is unchanged.
  When each call site drove the request itself, Verilator inlined a copy of the task at
  every call site and kept a set flag for each nonblocking assignment of each copy, about
  2,400 per APB port in the large build, and tested all of them in every evaluation. perf put 43 % of the run
  time of ``traffic`` (seed 4, large build) in that code. With one driver the test takes
  15.4 s against 28.2 s, and the small top-level testbench verilates in 22 s against the
  224 s of CPU measured before.
- The testbench carries no line or branch counters (``dv/coverage/testbench.vlt``),
  because the coverage report reads ``rtl/`` only. Covergroups are not affected, and the
  report finds every cover point of the plan as before.
- Verilator inlines every test task into the ``initial`` block that calls them, which
  becomes one C++ coroutine, about 100,000 lines in the top-level testbench (140,000
  before the APB change). gcc took 439 s on the 140,000-line file at ``-O1`` and 43 s at
  ``-O0``, so the build compiles every file with a coroutine over 10,000 lines at ``-O0``,
  in the unit testbenches too. Until the last tests were added only the file with the
  longest coroutine was, and a second one of 59,000 lines then took 14 minutes at ``-O1``
  (36 s at ``-O0``). Every generated file is compiled on its own (``--output-groups 0``),
  so that a coroutine shares no compile unit with design code. ``qos_share`` ran in 250 s with
  the coroutine at ``-O0`` and no testbench counters, the same as before either change, so
  the test code costs no measurable run time at ``-O0``.
- The design is compiled at ``-O1`` and code that runs once (constructors, the coverage
  point table) at ``-O0``. ``-O2`` for the design gave no measurable gain. The small
  top-level testbench built in 307 s at ``-O2`` against 263 s at ``-O1`` on one core, and
  two runs each of ``qos_slot_tick`` (seed 43) took 37.1 s and 32.0 s at ``-O2`` against
  34.4 s and 37.4 s at ``-O1``, and of ``qos_priority`` (seed 41) 10.7 s and 10.0 s
  against 10.5 s and 11.9 s.
- A file compiled at ``-O0`` uses the precompiled header of the run-once code, which is
  built at ``-O0`` with the same flags, in place of the headers of the model. gcc took
  2.3 s on a 13-line file of the large top-level testbench without it and 0.3 s with it.
  This applies to the long coroutine files of ``make tbs`` and to the changed files of
  every mutant copy.
- Every list of ``make test`` runs from one pool. On one core the small top-level list
  took 384 s, 135 s of it in ``qos_share_random``, the 51st of its 64 entries. The 50
  entries before it took 212 s, so on two cores it started after about 106 s and ran
  alone for about 100 s at the end of the list, by our estimate. It is now the first
  test of ``LONG_TESTS``.
- ``/*verilator no_inline_task*/`` on the test tasks, or on the five ``run_*_test``
  tasks, is rejected by Verilator 5.052 (``IMPURE``), because every test task reads
  testbench signals, and ``no_inline`` for a task in a control file is not supported. A
  ``fork`` around each test group in ``run_test`` did split the coroutine, but the largest
  group still gave 136,000 lines, so that change was not kept.
- The Verilator run-time objects (``verilated.o`` and four more) are compiled with the
  same flags in all eight testbenches, so ``make tbs`` compiles them through ``ccache``
  (cache in ``ccache`` of the build folder) and only the first testbench builds them. They
  were 24 s of the 33 s that the small MAC testbench took to build on one core.
- The mutant runner verilates each copy with the flags of ``make tbs`` into a folder of
  the same relative name as its CI testbench (``build/tb_large``, for example), so every
  generated file that the fault leaves alone is identical to the CI one. Those files take
  the time stamps of the CI files, the CI objects are copied beside them, and make
  compiles only the files that changed, at ``-O0``. Row m28 changed two generated files.
  The rest of the copy keeps the ``-O1`` objects, so its test runs at about the speed of
  CI, while the old copies compiled wholly at ``-O0`` took 56 s for ``qos_priority``
  (seed 41, small build) against 10 s on the CI binary. The base run of each row's test
  uses the CI binary, so the runner builds no base copy. When ``make test`` has passed the
  same test and seed on that binary since it was built, from a list line without
  plusargs, the runner takes that verdict and does not run the test again. A fault that
  adds a variable changes the model header, so every file is compiled at ``-O0``, as in
  rows m35 and m36, whose patches add registers. Those rows start first. On one core
  (``taskset -c 2``) the 30 rows of ``make mutants-ci`` gave the same verdicts this way
  as the run before the change, in 1,816 s.

Measured time
~~~~~~~~~~~~~

We ran the three-step ``.ci/run`` above on a clean clone of commit ``e32c688`` with an
empty home folder, pinned to two cores (``taskset -c 6,7``, so ``nproc`` reported 2), while
block layouts used the other six cores. It passed in 1,917 s (32 minutes, 61 minutes of
user time), just over the half hour that the requirements aim at:

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Notes
   * - ``make -j2 lint elab tbs JOBS=2``
     - 460 s
     -
   * - ``make coverage``
     - 776 s
     - 296 runs, 99.9 % of lines and 99.7 % of branches, every cover point hit
   * - ``make -j2 synth-ram-check formal mutants-ci JOBS=2``
     - 681 s
     - 28 of 30 rows killed or shown equivalent, m24 and m09 waived, m29 and m30 listed

The runs below used the six steps of the older script, one after the other.

We ran the whole of ``.ci/run`` on a clean clone of commit ``44820b5`` with an empty home
folder, pinned to two cores (``taskset -c 0,1``, so ``nproc`` reported 2), while other jobs
used the other six cores. It passed in 2,437 s (41 minutes), which is over the half hour that the
requirements aim at:

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Notes
   * - ``make lint elab``
     - 24 s
     -
   * - ``make -j2 tbs JOBS=2``
     - 633 s
     - 33 of the 40 run-time objects came from the cache
   * - ``make coverage``
     - 767 s
     - unit lists 14 s, small top-level list 88 s, large top-level list 662 s, every test
       passed, 99.5 % of lines and 99.1 % of branches of ``rtl/``, every cover point of
       the plan hit
   * - ``make synth-ram-check JOBS=2``
     - 13 s
     -
   * - ``make formal JOBS=2``
     - 202 s
     - proofs and cover checks 176 s, simulation twins 26 s
   * - ``make mutants-ci JOBS=2``
     - 798 s
     - base runs on the CI binaries in the first 35 s, m35 410 s and m36 252 s, 30 rows
       run, 28 killed or shown equivalent, m09 and m24 surviving as waived, m29 and m30
       listed with their proof outside CI
   * - total
     - 2,437 s
     -

The longest tests of the large list in that run were ``qos_share_100m`` (121 s),
``qos_share`` (121 s), ``retry_target`` (97 s) and ``lane_ppm`` (39 s). The proofs left
neither core idle for more than a few seconds at the end, because they start longest
first.

The same script on a clean clone of ``c69338c``, the commit before the last two changes
above, ran the same way and passed in 3,801 s (63 minutes): ``make lint
elab`` 26 s, ``make -j2 tbs`` 903 s, ``make coverage`` 906 s, ``make synth-ram-check`` 14 s,
``make formal`` 263 s and ``make mutants-ci`` 1,689 s, of which the six base builds took
424 s and the base runs at ``-O0`` 198 s. Every mutant verdict was the same in both runs.
The cached run-time objects save about 80 s of ``make -j2 tbs`` on two cores. We put the
rest of the difference in that step, and the one in ``make coverage``, whose targets did
not change, down to the load of the other jobs on the machine, which we did not control.
Commit ``79d721b``, before the arbiter check, the test ``dll_fresh_outage``, the 2-bit
proofs and rows m35 and m36, took 3,294 s.

The same run on a clean clone of ``6ee57c3``, which adds the layout notes, the gate-level
results and the extended receive proof of ``make formal-deep`` (outside CI) to ``44820b5``,
passed in 2,555 s (43 minutes): ``make lint elab`` 22 s, ``make -j2 tbs`` 617 s, ``make
coverage`` 741 s, ``make synth-ram-check`` 8 s, ``make formal`` 202 s and ``make
mutants-ci`` 965 s, with the same mutant verdicts and coverage figures.

The release commit ``0591804`` adds six tests (``dll_fresh_outage_full_mask``,
``retry_unknown_cw``, ``retry_cw_k_flags``, ``retry_other_polarity``, the data link layer
case ``unknown_cw`` and the ``sdl_mac`` unit test ``bw_limit``) and compiles every long
coroutine at ``-O0``. On a clean clone, pinned the same way, it passed in 2,226 s
(37 minutes): ``make lint elab`` 17 s, ``make -j2 tbs`` 522 s, ``make coverage`` 860 s,
``make synth-ram-check`` 8 s, ``make formal`` 143 s and ``make mutants-ci`` 676 s (m35 343 s,
m36 215 s). Every test passed, 62 runs of the small top-level list and 109 of the large
one, with 99.7 % of lines and 99.2 % of branches of ``rtl/`` and every cover point of the
plan hit, and the mutant verdicts were those above. The same commit on six cores
(``taskset -c 2-7``), run beside it, passed in 1,042 s with the same results. The longest
tests of the large list were ``qos_share`` (130 s), ``qos_share_100m`` (126 s),
``retry_target`` (108 s) and ``lane_ppm`` (53 s).

Commit ``1fbe190`` adds the tests of the mended arbitration, rollback take, NACK spacing,
receive reset and nested broadcasts, and moves m36 to the ``sdl_mac`` unit testbench. It
was not run on two cores. On a clean clone with an empty home folder, pinned to four cores
(``taskset -c 0-3``, so ``nproc`` reported 4) while block layouts ran on the machine, it
passed in 997 s: ``make lint elab`` 11 s, ``make -j4 tbs`` 182 s, ``make coverage`` 448 s,
``make synth-ram-check`` 6 s, ``make formal`` 60 s and ``make mutants-ci`` 290 s. Every
test passed, 64 runs of the small top-level list and 114 of the large one, with 99.9 % of
lines and 99.4 % of branches of ``rtl/`` and every cover point of the plan hit. 28 of the
30 mutant rows were killed or shown equivalent, m09 and m24 survived as waived, and m29
and m30 are proved outside the runner.

Gate-level simulation
---------------------

``make gls`` takes the synthesized netlist of each build through two checks. How the
netlists and cell models are set up is in :doc:`implementation`.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``SDL_GLS_TOP`` defined, ``sdl_tb_top`` instantiates the build top by that name for
both ends, so both codecs are netlists, and the rest of the testbench is unchanged. The
test is ``traffic_short`` (seed 19, registers without reset started from random values),
which also runs on the RTL from both test lists. It needs a link-up read back from the
registers, packets on every VC in both directions and broadcasts each way, all checked
by the same reference model and wire monitors as on the RTL.

A netlist keeps no internal names, so these checks are off in the gate-level build:

- the concurrent assertions at the end of every RTL module, ``a_no_read_during_write`` of
  the RAM wrappers among them;
- the link one-way probes, which read ``link_tx_words`` and ``link_rx_words`` inside each
  codec and are tied idle, so the retry target tests that use them cannot run on a
  netlist;
- the check of the ``u_mlane`` outputs in reset (``mlane_reset_check``), so
  ``clean_counters`` cannot run on a netlist.

The scoreboards, the wire monitors with the credit invariant, the port checks in reset,
the sink checks, the register reads and the cover points only watch ports and stay on.

Reset from X
~~~~~~~~~~~~

``syn/sim/tb_reset_x.sv`` runs one netlist in Icarus, in which every net and state
element starts at X and nothing is preset. Every input is known from time zero. Each lane's
``tx_data`` is looped back to its ``rx_data`` on a receive clock a fixed phase after
``clk``, so the receive side and the initialization state machine run as well. ``rst_n``
and every ``rx_rst_n`` fall together, are held for 16 clock edges and rise together. From
the first falling edge after that, for 2,000 cycles, these outputs are sampled on every
falling edge, and any X or Z fails the check:

.. list-table::
   :header-rows: 1

   * - output
     - instances
   * - ``tready`` of ``s_axis_rsp``
     - each VC
   * - ``tvalid`` of ``m_axis_req``
     - each VC
   * - ``ready`` of ``s_bc_rsp`` and ``valid`` of ``m_bc_req``
     - one each
   * - ``pready`` and ``pslverr`` of ``apb_rsp``
     - one each
   * - ``irq``
     - one
   * - ``tx_en`` and ``rx_en``
     - each lane
   * - ``tx_data``, while ``tx_en`` is high
     - each lane

The data fields of the AXI4-Stream, broadcast and APB ports are not checked, because they
have a meaning only with their valid or ready. After 200 cycles an APB read of CONFIG
must complete with the build's value and no ``pslverr``. The same build is then run with
``+NO_RESET``, where reset never falls, and the target fails unless that run reports
unknown outputs, which shows that the check can fail.

Results
~~~~~~~

The present netlists were written by ``make synth SYN_CORES=1`` from the RTL of
``bb579bc`` (167,971 cells and 57 macros in the large build, 49,409 and 23 in the small
one). ``make gls-small JOBS=1`` and ``make gls-large JOBS=3`` on them passed all four
parts, on a machine shared with block layouts (``gls-large`` took 14 minutes).
``traffic_short`` seed 19 ran 5,502 cycles in the small build and 6,092 in the large one,
with every packet and broadcast delivered and checked, and the reset check from X found
no unknown output in 2,002 cycles in either build, while the run without reset found 20.
On the RTL of ``45ae453`` the same runs gave the same figures. The rest of this section describes the
earlier run on the RTL of ``98edef6``, whose times and memory figures were not measured
again.

``make synth SYN_CORES=1`` wrote both netlists on commit ``6559e58`` (RTL of ``98edef6``)
in 12 minutes 8 seconds on one core, with the same cell, macro and slack figures as the
earlier runs on that RTL (:doc:`implementation`). We then ran ``make gls JOBS=1`` as one
command on commit ``4202070`` (``taskset -c 3``, one core of a shared machine). That
commit changes only ``syn/gls.mk``, so that a nonzero exit of the model or of ``vvp``, or a
``FAIL`` line in the test log, fails the target. Before it the exit status was not read,
and a run that printed ``PASS`` and then stopped with an error would have passed. It ran ``gls-test-large``, ``gls-x-large``, ``gls-test-small``
and ``gls-x-small`` in that order, passed all four and took 29 minutes 8 seconds. Its
processes held at most 6.4 GB together (sampled every 2 s), while gcc compiled beside
Verilator on the large build, and the largest single process was Verilator at 5.4 GB
(``/usr/bin/time -v``).

In both builds ``traffic_short`` seed 19 brought the link up 1,272 cycles after reset and
delivered every packet and broadcast in both directions, checked by the reference model,
the wire monitors and the sink checks:

.. list-table::
   :header-rows: 1

   * - figure
     - small
     - large
   * - standard cells and macros in each netlist codec
     - 47,847 and 23
     - 166,911 and 57
   * - cycles simulated
     - 5,466
     - 6,143
   * - packets delivered, both directions
     - 269 on 2 VCs
     - 1,562 on 8 VCs
   * - broadcasts delivered, both directions
     - 137
     - 165
   * - Yosys, cells to their Liberty functions, flattened (s)
     - 21
     - 59
   * - Verilator front end, CPU (s)
     - 153
     - 382
   * - C++ compile at ``-O0`` and link, one job (s)
     - 220
     - 456
   * - test run on the model (s)
     - 3.5
     - 15
   * - ``gls-test-<build>``, wall clock
     - 6 minutes 48 seconds
     - 15 minutes 30 seconds
   * - ``gls-x-<build>``, wall clock (Icarus build and both runs)
     - 1 minute 55 seconds
     - 4 minutes 54 seconds
   * - largest process
     - 1.6 GB (Verilator)
     - 5.4 GB (Verilator, 6.4 GB with gcc beside it)

The same parts, run one at a time on commit ``637558a`` with the same netlists, gave the
same cycle, packet and broadcast counts, and the test targets took 6 minutes 55 seconds and
17 minutes 59 seconds.

Verilator stays in memory while it runs the C++ compile, so the large build needs about
6.5 GB in all.

We changed three options of ``syn/gls.mk``, none of which changes what the test checks.
C++ at ``-O0`` was chosen because the test runs for seconds, and we did not time a build
at ``-O1`` against it. The first pass on the small build (C++ at ``-O0``, the rest as before)
passed with the same log in 21 minutes on a core that it shared with the unit synthesis
and the SDC check. Its Verilator front end took 517 s of CPU, and the gate stage alone 576
of the 813 s of its stages. Without gate-wire elimination (``-fno-gate``) the front end
took 167 s of CPU and the log was again the same. The first try on the large build then
reached gcc with all generated files in one unit, beside the 5.3 GB of Verilator, and we
stopped it at 7.8 GB in all, before gcc finished. Compiled one file at a time
(``--output-groups 0``), it passed as above. The earlier try on the netlist of
``bd72daa`` ran with gate-wire elimination and C++ at ``-O1``. It spent 43 minutes in the
front end and was stopped in the C++ compile.

.. list-table::
   :header-rows: 1

   * - check
     - build
     - result
   * - ``traffic_short`` seed 19 on the netlist (``gls-test-small``)
     - small
     - pass, 5,466 cycles, every packet and broadcast delivered and checked
   * - ``traffic_short`` seed 19 on the netlist (``gls-test-large``)
     - large
     - pass, 6,143 cycles, every packet and broadcast delivered and checked
   * - reset from X (``gls-x-small``)
     - small
     - pass, 2,002 cycles checked, no X or Z on any listed output (``tready`` and
       ``tvalid`` of 2 VCs, broadcast ``ready`` and ``valid``, ``pready``, ``pslverr``,
       ``irq``, and ``tx_en``, ``rx_en`` and ``tx_data`` of 1 lane)
   * - reset from X (``gls-x-large``)
     - large
     - pass, 2,002 cycles checked, no X or Z on the same outputs of 8 VCs and 4 lanes
   * - reset from X without reset (``+NO_RESET``)
     - small and large
     - fails as it must: ``tready`` and ``tvalid`` are X from the first checked edge,
       and the run stops at the twentieth report

We also ran the RTL testbenches of ``make tbs`` (commit ``c69338c``) with the same test,
seed and random reset values. In both builds the link-up time, the wire and arbiter
summaries and the cycle count (5,466 small, 6,143 large) are the same as those of the
netlist run. The large build's runs both show one FCT frame resent on each wire, four
aborts and no NACK.
