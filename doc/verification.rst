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

Not yet covered
~~~~~~~~~~~~~~~

- Error injection beyond single flips: bursts, flips aimed at a given word, lost
  NACKs, a second error during a resend and the design review cases.
- The large build (4 lanes, 64-bit datapath, 8 VCs) has no test list of its own and is
  not part of ``make test``. The small list runs on it with ``BUILD_SMALL=0``. Lane skew,
  the loss of one lane of several and Standby have no tests yet.
- The arbiter's choice of each frame, the slot table and the bandwidth credit limits. The
  model predicts packet streams, not frame order.
- The four requirement targets are not measured.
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

Registers, counters, interrupts and resets
------------------------------------------

These tests drive the APB port of each codec and compare what the registers show with a
register model and with the monitors on the line. They are in ``dv/tests/mgmt_tests.svh``
and run in both builds.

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
the wait states of each access. Outside reset every access of these tests must complete in
its first access cycle.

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
     - at least the data and FCT frames on our own stream whose number was already sent,
       and at most 63 more per abort ALIGN column on that stream. A resend is counted
       when its start word is loaded, and a mask change drops loaded words before they
       reach the lanes.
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

Each check was made to fail once with a deliberately wrong expectation in a scratch copy
of the tests. The exception is the check that no FRAMES_LOST interrupt follows a peer
reset that flushed nothing, because every peer reset in these tests flushes frames.

The list also runs ``registers`` with ``+verilator+rand+reset+2``, so that every register
without a reset starts from a random value.

Not covered
~~~~~~~~~~~

- CREDIT_VIOLATION and the CREDIT_VIOL counters, because a codec never breaks the credit
  rule and the testbench has no misbehaving far end.
- Counter saturation at ``0xFFFFFFFF``, and an event meeting a clearing write or a write
  of one to IRQ_STATUS in the same cycle.
- ``PPROT``, which the register block does not check.
- The write of a slot mask to the current slot and its effect on grants, which belong to
  the scheduler tests.
- An AXI4-Stream transfer in the first cycle after a receive reset is not checked on its
  own. Receive resets do not touch the ports, and the scoreboard checks the traffic.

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
