Virtual channel buffers
=======================

``sdl_vcb`` holds one TX buffer and one RX buffer per VC, the FCT generator and the two
broadcast ports. On the transmit side it turns AXI4-Stream packets into N-char words and
shows the head words of one VC at a time to ``sdl_rtx``. On the receive side it takes the
committed words of good data frames from ``sdl_rrx`` and turns them back into packets. Each
buffer writes and reads DP words per cycle.

The unit is built from these modules:

- ``sdl_vcb`` wires the others together and selects the head words shown to ``sdl_rtx``.
- ``sdl_vcb_tx`` is one TX buffer: the beat-to-word encoder, the take, commit and rollback
  pointers, and the peer reset discard.
- ``sdl_vcb_rx`` is one RX buffer: the overflow check and the word-to-beat decoder.
- ``sdl_vcb_store`` is the word store inside both: a staging ring, a RAM and a prefetch
  ring. The RAM is ``sdl_ram_1r1w`` in the TX buffers of the large build and
  ``sdl_ram_1rw`` everywhere else.
- ``sdl_vcb_fct`` is the FCT generator.
- ``sdl_vcb_bc`` holds the transmit broadcast register and the receive broadcast FIFO.

Ports
-----

NV is ``CFG.num_vcs`` and DP is ``CFG.dp_words``. All ports are on ``clk``.

========================  ======  =========================  ===============================================
Port                      Dir     Type                       Meaning
========================  ======  =========================  ===============================================
``port_rst_n``            in      1 bit                      reset of the ready registers, released first
``s_axis_req[v]``         in      ``axis_req_t``             packets to send on VC v
``s_axis_rsp[v]``         out     ``axis_rsp_t``             ``tready``, registered
``m_axis_req[v]``         out     ``axis_req_t``             packets received on VC v, registered
``m_axis_rsp[v]``         in      ``axis_rsp_t``             ``tready`` of the sink
``s_bc_req``              in      ``sdl_bc_req_t``           broadcast to send (``delayed`` ignored)
``s_bc_rsp``              out     ``sdl_bc_rsp_t``           ``ready``, registered
``m_bc_req``              out     ``sdl_bc_req_t``           broadcast received, registered
``m_bc_rsp``              in      ``sdl_bc_rsp_t``           ``ready`` of the sink
``txb_vc``                in      3 bits                     VC whose head words are shown
``txb_take``              in      2 bits                     words taken from the head this cycle, 0 to DP
``txb_words``             out     DP x ``sdl_word_t``        head words of ``txb_vc``
``txb_avail``             out     DP bits                    head words present, contiguous from word 0
``txb_commit``            in      ``sdl_vc_words_t``         free the oldest taken words of a VC
``txb_rollback_valid``    in      1 bit                      taken words not committed go back to the head
``txb_rollback_vc``       in      3 bits                     VC of the rollback
``txb_words_ready``       out     NV x 12 bits               registered: words stored and not yet taken
``fct_req``               out     ``sdl_fct_t``              registered: FCT to send
``fct_take``              in      1 bit                      ``fct_req`` accepted
``bc_req``                out     ``sdl_bc_req_t``           registered: broadcast to send
``bc_take``               in      1 bit                      ``bc_req`` accepted
``bc_room``               in      1 bit                      the B window has room in the next cycle
``bc_waiting``            out     1 bit                      registered: a broadcast was refused at the port
``rxd_words``             in      DP x ``sdl_word_t``        committed payload words of one VC
``rxd_valid``             in      DP bits                    words present, contiguous from word 0
``rxd_vc``                in      3 bits                     VC of ``rxd_words``
``bc_rx``                 in      ``sdl_bc_req_t``           good broadcast received, one cycle
``bc_exit``               out     1 bit                      registered pulse: a broadcast left the FIFO
``link_up``               in      1 bit                      link is up
``dll_reset``             in      1 bit                      pulse, peer reset of the data link layer
``ev``                    out     ``sdl_vcb_ev_t``           registered event pulses
========================  ======  =========================  ===============================================

``txb_words`` and ``txb_avail`` are selected from registers by ``txb_vc`` in the same
cycle. The type parameters ``axis_req_t`` and ``axis_rsp_t`` must have ``tdata`` of
exactly 32·DP bits and ``tkeep`` of 4·DP bits, which is checked at elaboration.

Packets and words
-----------------

Byte i of a beat is ``tdata[8i+7:8i]`` with ``tkeep[i]``. Word j of a beat carries bytes
4j to 4j+3, and character c of a word is ``data[8c+7:8c]`` with K flag ``k[c]``, so beat
bytes keep their order on the line. Every packet starts on a word boundary. A packet of n
bytes becomes floor(n/4) data words followed by one end word, which holds the remaining
n mod 4 bytes, then EOP (K29.7), or EEP (K30.7) when the source set ``tuser`` on the
``tlast`` beat, and FILL (K27.7) in the characters after it. A packet whose length is a
multiple of 4, including an empty one, therefore ends with the word EOP FILL FILL FILL.

Data characters always have K clear, and the end word is the first word of a packet with
a K flag set. The receive side does not rely on anything else.

Transmit buffer
---------------

AXI4-Stream input
~~~~~~~~~~~~~~~~~

A beat is taken when ``tvalid`` and ``tready`` are both high. Only a ``tlast`` beat may
carry fewer than 4·DP bytes, and its ``tkeep`` must be contiguous from byte 0 and may be
zero. ``tkeep`` of other beats is not used. ``tuser`` counts only on the ``tlast`` beat. A
beat becomes DP words, or, for a ``tlast`` beat with n bytes, floor(n/4) + 1 words, so a
full ``tlast`` beat adds DP + 1 words.

Words go into staging registers and from there, in whole entries, into the VC's RAM.
Only full entries are written, so the RAM needs no write mask. A partial entry stays in
the staging registers until it fills and can be read from there. The RAM takes one of two
forms.

- Two ports (TX buffers with DP = 2). An entry is DP words and the staging registers hold
  2·DP words. The write port takes an entry in every cycle in which staging holds one, and
  the prefetch reads on the other port.
- One port (every RX buffer, and the TX buffers with DP = 1, where an entry of one word
  would not fill the store's rings). An entry is 2·DP words and the staging registers
  hold 4·DP words. The port serves one write or one read per cycle. A read goes first
  unless the staging registers could not take another beat, so both sides keep up with DP
  words per cycle.

The staging registers and the prefetch are rings indexed by the low bits of the word
address, so a word has the same slot number in both and each prefetch slot is loaded
from one RAM word or one staging word. Words that are still in staging when they are
fetched are copied into the prefetch in the cycle of the fetch. A RAM read lands in the
next cycle. Only the DP head words of the prefetch are read through a multiplexer.

The buffer keeps at most ``tx_vc_words`` words accepted and not committed. ``tready`` is
a register. It is high in a cycle when, after the previous cycle, there is room for one
more beat of DP + 1 words in both the staging registers and the buffer, so a stream of
full beats stops one or two words short of the size. ``tready`` is low while ``rst_n`` is
low and high from the first cycle after the release (see `Reset`_).

Words to the frame builder
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each VC fetches its next words into its own prefetch of 4·DP words, so the VC selected by
``txb_vc`` shows up to DP head words at once, also right after ``txb_vc`` changes.

- ``txb_avail`` is contiguous from word 0 and ``txb_words[j]`` is valid where
  ``txb_avail[j]`` is set. A VC that is not built shows no words.
- ``txb_take`` in cycle t removes that many head words, and the next head words are shown
  in cycle t + 1. ``txb_take`` must not exceed the words shown.
- A word accepted on the AXI4-Stream port in cycle t is shown in cycle t + 2 at the
  earliest, once the words before it have been taken.
- At full rate a VC takes DP words per cycle from the port and gives DP words per cycle
  to the frame builder.
- ``txb_words_ready[v]`` is the number of words accepted and not yet taken, registered,
  so it counts a beat from the cycle after it is accepted. Every word it counts can be
  taken without waiting for the source.

Taken words stay in the buffer until they are committed. ``txb_commit`` frees the
``words`` taken words of its VC, which must be every word taken before the cycle of the
commit and not yet committed. A take in the cycle of the commit belongs to the next
commit. A rollback moves the take point of its VC back to the commit point, so every taken
word that is not committed is shown again from the head. A take from the VC being rolled
back in the same cycle is not allowed. A rollback in cycle t empties the prefetch of its
VC, which shows no words in cycle t + 1. The words come back in cycle t + 2 when the
commit point is still in staging and in cycle t + 3 when it is in the RAM.

Receive buffer
--------------

Words in
~~~~~~~~

``rxd_words`` are stored in the RX buffer of ``rxd_vc`` with no backpressure. The buffer
holds ``rx_vc_words`` words in its RAM, in the same staging, RAM and prefetch structure as
the transmit side. A word counts as used from the cycle after it arrives until it is moved
into the prefetch. The FCT generator grants credit for all ``rx_vc_words`` words.

Beats out
~~~~~~~~~

A beat is formed from up to DP head words of the prefetch and ends after the first word
with a K flag, so a packet never shares a beat with the next one. A beat without an end
word is sent only when it is full.

- ``tkeep`` is set for each character that is neither a K character nor after one in its
  word, and ``tdata`` is zero where ``tkeep`` is clear.
- ``tlast`` is set on the beat with the end word. ``tuser`` is set there when the first K
  character of the end word is not EOP.
- An end word with no data bytes gives a beat of its own when it is the first word of a
  beat, with ``tkeep`` zero, ``tlast`` set and ``tuser`` as above.
- ``m_axis_req`` is a register and holds a beat unchanged until it is taken.
- A word that arrives on ``rxd`` in cycle t is in a beat with ``tvalid`` in cycle t + 3 at
  the earliest, once its beat is complete and the beats before it have been taken.

Credit violation
~~~~~~~~~~~~~~~~

A far end that keeps to its credit never sends a word that finds the RX buffer full. When
such a word arrives, we act as follows.

- A packet in progress is ended with an EEP word (EEP FILL FILL FILL), and the rest of its
  words are dropped up to and including its own end word. The EEP word is held in a
  register of its own until the sink frees a word, and it is stored ahead of any later
  word. While it is held it counts as one used word.
- A packet that has not started yet is dropped in full.
- ``ev.ev_rx_overflow[v]`` pulses for one cycle, one cycle after each packet starts being
  cut or dropped.

Words dropped here still use up the far end's credit in the count of the FCT generator.

Flow control tokens
-------------------

For each RX VC the generator keeps the credit announced and not yet used, which FCTs add to
and every word on ``rxd`` of that VC takes from, down to zero. The room of a VC is

   room = ``rx_vc_words`` − used − credit announced and not yet used

and a VC with room of at least 16 words can announce min(31, room / 16) units of 16 words
(a shift, not a divide).

- One request is offered at a time on ``fct_req`` and held unchanged until ``fct_take``.
  Its multiplier comes from the VC's room two cycles before the request appears, which can
  only be smaller than its room at the take.
- VCs are served round robin, starting after the VC served last. The VC of the request on
  offer and the VC taken in the previous cycle are skipped.
- While ``link_up`` is low no request is offered, and a request on offer is withdrawn.
- With every RX buffer empty and all credit announced, the far end holds exactly
  ``rx_vc_words`` words of credit per VC (512 in the large build, 256 in the small build),
  because both sizes are multiples of 16.

Broadcasts
----------

The transmit port is one register, and a broadcast held in it counts against the B window
of ``sdl_rtx``. ``s_bc_rsp.ready`` is a register. It is high in a cycle when, after the
previous cycle, the register is empty and ``bc_room`` was set, that is fewer than 4
broadcasts are taken by ``sdl_rtx`` and unacknowledged. The port therefore takes at most
one broadcast every two cycles, and a broadcast in the register never waits for an ACK. It
is taken in the cycle after it is accepted, unless the link is down or a NACK, mask change
or DLL reset is acted on in that cycle. ``bc_req`` shows the broadcast with ``delayed``
clear until ``bc_take``.

We refuse rather than hold a broadcast behind a full window, because the hold would last
until the far end's ACK, about one round trip. A far end that is slow to acknowledge,
over a long cable or with a stalled broadcast sink, therefore holds ``ready`` low here.
``bc_waiting`` is set in the cycle after a broadcast was offered and refused. ``sdl_rtx``
sends FULL while it is set and the window is full, so a lost ACK for space B is asked for
again also while data frames keep the main stream busy.

A broadcast accepted while the link is down stays in the register until the link is up.

Received broadcasts wait in a FIFO of ``BC_FIFO_DEPTH`` + 1 = 5 entries. ``m_bc_req``
shows the oldest one and keeps it until ``m_bc_rsp.ready``. ``bc_exit`` pulses in the cycle
after a broadcast leaves, and ``sdl_rrx`` acknowledges it to the far end only then, so a
far end that keeps to its B window of 4 never overfills the FIFO. The fifth entry is for a
broadcast kept across a peer reset.

Peer reset
----------

``dll_reset`` acts at the end of its cycle, after a commit, the words on ``rxd`` and a
broadcast leaving in the same cycle. A take or rollback in that cycle has no further
effect, an ``fct_take`` adds no credit, a ``bc_rx`` is dropped with the queued broadcasts
and a ``bc_take`` empties the transmit register as usual.

- Each TX VC moves its take point back to its commit point. If the last committed word
  is not an end word, the far end has a partly sent packet, so the words from the commit
  point up to and including the next end word are dropped, also those that the source has
  not yet sent. Each VC keeps a flag for this, set from the K flags of the last word taken
  when a commit arrives, and set at reset. Until the drop is over the VC shows no words and
  ``txb_words_ready`` is zero.
- Each RX VC with a packet in progress appends an EEP word, so the packet is delivered
  with ``tlast`` and ``tuser``. When the buffer is full, the EEP word is held as for a
  credit violation. A packet being dropped after a credit violation stops being dropped.
- The FCT generator sets the announced credit of every VC to zero, withdraws its request
  and offers none in the next cycle. After that it announces the free space of every VC
  again.
- The transmit broadcast register is kept.
- The broadcast shown on ``m_bc_req`` stays until the sink takes it, but no ``bc_exit`` is
  sent for it. Every other queued broadcast, and one arriving in the same cycle, is dropped,
  and ``ev.bc_lost`` reports how many with ``ev.ev_bc_lost_valid`` in the next cycle.

Reset
-----

All control state is reset by ``rst_n``. RAM, staging, prefetch and broadcast payloads
are not, and no word is read before it has been written. While ``rst_n`` is low every
``tready`` and ``s_bc_rsp.ready`` are low and ``m_axis_req``, ``m_bc_req``, ``fct_req``
and ``bc_req`` are not valid.

The ``tready`` registers and the ``s_bc_rsp.ready`` register are reset by ``port_rst_n``
instead, which ``sdl_codec`` releases one ``clk`` edge before ``rst_n``. They load their
empty-buffer value, which is high, at the edge that releases ``rst_n``, so a beat or a
broadcast offered in the first cycle after the release is accepted in that cycle. The
first FCT request follows ``link_up``.

Events
------

==========================  ===================================================================
Field                       Cause
==========================  ===================================================================
``ev_rx_overflow[v]``       a packet of VC v starts being cut or dropped for a credit violation
``ev_bc_lost_valid``        broadcasts were dropped by a peer reset
``bc_lost``                 how many, valid with ``ev_bc_lost_valid``
==========================  ===================================================================

Sizes
-----

=================================  ===================  ===================
Item                               large build          small build
=================================  ===================  ===================
TX buffer RAM per VC               128 x 72 bits,       64 x 72 bits
                                   two ports
RX buffer RAM per VC               128 x 144 bits       128 x 72 bits
staging registers, TX buffer       4 words              4 words
staging registers, RX buffer       8 words              4 words
prefetch per buffer                8 words              4 words
TX words held, accepted and not    256                  128
committed, at most
RX credit announced, at most       512                  256
receive broadcast FIFO             5 entries            5 entries
=================================  ===================  ===================

Assertions
----------

Each module ends with concurrent assertions, off in synthesis. They check that the
AXI4-Stream ports and broadcast ports hold a waiting transfer stable, that ``tkeep`` is
contiguous and full before ``tlast``, that takes stay within the words shown and commits
within the words taken, that no take meets a rollback of its VC, that staging, prefetch,
buffer and FIFO bounds hold, that a commit covers exactly the words taken, that a held EEP
word never meets an open packet, that no ready signal is high while its buffer is in
reset, that a broadcast is accepted only into an empty transmit register and never in the
cycle after ``bc_room`` was low, that the FCT request is stable and never announces more
than the buffer, and that VC numbers on the inputs are built.
