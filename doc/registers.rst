Registers
---------

The register block (``sdl_mgmt``) is an APB4 slave with a 12-bit byte address and 32-bit
data. Every register is one aligned 32-bit word. The C header ``sw/sdl_lnk_regs.h`` carries
the same offsets and field masks.

Access
~~~~~~

- A transfer completes in its first access cycle (zero wait states). ``PREADY`` is low
  while ``rst_n`` is asserted and in the first cycle after reset ends, so a transfer whose
  setup phase falls inside reset completes one cycle after reset, with the data of the
  reset state.
- Read data and ``PSLVERR`` are sampled in the setup phase (or, after reset, in the wait
  cycle), so a read returns the register as it was in that cycle. Reads have no side
  effects.
- ``PSLVERR`` is asserted in the access phase for an unmapped address and for an address
  that is not word aligned. Such a write has no effect. The registers of lanes and VCs that
  the build does not have are unmapped (the small build has lane 0 and VCs 0 and 1 only).
- A write takes effect at the end of its access phase. ``PSTRB`` selects the bytes written
  in read-write registers and the bytes of ``IRQ_STATUS`` that a write of ones clears.
  Bits that a table marks as reserved read as zero and ignore writes.
- A write to a read-only register is ignored and completes without an error.
- ``PPROT`` is ignored, and every register is open to every master. The codec holds no
  secure or privileged state, so we leave access control to the interconnect, which must
  filter transfers where a system needs it.

Counters are 32 bits wide, read-only and saturating at ``0xFFFFFFFF``. A write of any value,
with any ``PSTRB``, clears a counter.

Where two requests meet on one register, the outcome is as follows. An event means its
pulse at the ``sdl_mgmt`` input.

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - an event and the access cycle of a write that clears its counter
     - The event is kept. The counter reads back as the event's increment, 1 for a single
       event.
   * - an event and the setup cycle of a read of its counter
     - The read returns the count without that event. The event is counted from the next
       cycle.
   * - an event and the access cycle of a write of one to its ``IRQ_STATUS`` bit
     - The bit stays set.
   * - a write to ``SLOT_MASK`` and a slot change
     - From the third cycle after the write's access cycle, the mask in force is the new
       entry whenever its slot is current, also when the slot changed in between.
   * - a write to ``BW_LIMIT`` and a bandwidth credit update
     - The update uses the limits that hold in the cycle after its ``frame_done`` (see
       :doc:`mac`).

Address map
~~~~~~~~~~~

==============  ==================  ==============================================
Offset          Register            Contents
==============  ==================  ==============================================
0x000           CONFIG              build configuration
0x004           IRQ_STATUS          interrupt status, write one to clear
0x008           IRQ_ENABLE          interrupt enable
0x00C           LINK_STATUS         link state and lane masks
0x010           BUCKET              error bucket settings for every lane
0x014           INIT_TIMEOUT        lane initialization timeout
0x018           SLOT_CTRL           slot source
0x01C           SLOT_PERIOD         internal slot timer period
0x020           SLOT_STATUS         current slot
0x100 + 0x20 l  LANE_CTRL(l)        lane start controls
0x104 + 0x20 l  LANE_STATUS(l)      lane state
0x108 + 0x20 l  LANE_CODE_ERR(l)    counter
0x10C + 0x20 l  LANE_DISP_ERR(l)    counter
0x110 + 0x20 l  LANE_BUCKET_OVF(l)  counter
0x114 + 0x20 l  LANE_LOS(l)         counter
0x200 to 0x240  link counters       see `Link counters`_
0x280 + 4 v     CREDIT_VIOL(v)      counter
0x300 + 0x10 v  QOS_CTRL(v)         priority and reservation
0x304 + 0x10 v  BW_LIMIT(v)         bandwidth credit limits
0x308 + 0x10 v  UNDER_TIME(v)       under-use time
0x30C + 0x10 v  VC_CREDIT(v)        far-end credit
0x400 + 4 s     SLOT_MASK(s)        slot table, 64 entries
==============  ==================  ==============================================

Here l is the lane (0 to lanes - 1), v the VC (0 to VCs - 1) and s the slot (0 to 63).
Every other address is unmapped.

Global registers
~~~~~~~~~~~~~~~~

CONFIG (0x000, read-only)

=========  ======  ======  ============  ======================================
Field      Bits    Access  Reset         Meaning
=========  ======  ======  ============  ======================================
LANES      3:0     RO      build         number of lanes (4 large, 1 small)
DP_WORDS   7:4     RO      build         datapath words per cycle (2 or 1)
VCS        11:8    RO      build         number of VCs (8 or 2)
=========  ======  ======  ============  ======================================

IRQ_STATUS (0x004, write one to clear)

A bit is set when its event occurs and stays set until software writes one to it.

================  ======  ======  =====  ===================================================
Field             Bits    Access  Reset  Set by
================  ======  ======  =====  ===================================================
LINK_UP           0       W1C     0      the link came up (``link_up`` rose)
LINK_DOWN         1       W1C     0      the link went down (``link_up`` fell)
PEER_RESET        2       W1C     0      a peer reset was seen at link-up
RETRY             3       W1C     0      a retry episode started at either side
LANE_FAULT        4       W1C     0      a lane bucket overflow or loss of signal
CREDIT_VIOLATION  5       W1C     0      a received packet lost words to a full RX buffer
FRAMES_LOST       6       W1C     0      data or broadcast frames were flushed by a peer reset
OVERUSE           23:16   W1C     0      bit v: VC v reached its bandwidth credit minimum
UNDERUSE          31:24   W1C     0      bit v: VC v stayed at its maximum past UNDER_TIME
================  ======  ======  =====  ===================================================

Bits 15:7 are reserved, and OVERUSE and UNDERUSE have only as many bits as the build has
VCs. Both ends send the DLL-fresh flag at the first link-up after power-up, so PEER_RESET
is set at both ends then, and the PEER_RESET counter reads 1.

IRQ_ENABLE (0x008)

======  ======  ======  =====  =====================================================
Field   Bits    Access  Reset  Meaning
======  ======  ======  =====  =====================================================
ENABLE  31:0    RW      0      enable for the IRQ_STATUS bit at the same position
======  ======  ======  =====  =====================================================

Only the bits defined in IRQ_STATUS can be set. The ``irq`` output is a level, the OR of
the enabled status bits, and follows IRQ_STATUS and IRQ_ENABLE one cycle later.

LINK_STATUS (0x00C, read-only)

=========  ======  ======  =====  ===================================================
Field      Bits    Access  Reset  Meaning
=========  ======  ======  =====  ===================================================
LINK_UP    0       RO      0      at least one lane is in the transmit mask
DLL_FRESH  1       RO      1      our data link layer has not exchanged a frame since reset
TX_MASK    11:8    RO      0      lanes in the transmit mask
RX_MASK    15:12   RO      0      lanes in the receive mask
=========  ======  ======  =====  ===================================================

BUCKET (0x010)

The settings apply to every lane.

=======  ======  ======  =====  =====================================================
Field    Bits    Access  Reset  Meaning
=======  ======  ======  =====  =====================================================
INC      3:0     RW      4      added to the bucket for each new receive error
LIMIT    15:8    RW      31     the lane disconnects when the bucket exceeds this level
LEAK     27:16   RW      1024   good words received per leak of one
=======  ======  ======  =====  =====================================================

INIT_TIMEOUT (0x014)

=======  ======  ======  =====  =====================================================
Field    Bits    Access  Reset  Meaning
=======  ======  ======  =====  =====================================================
CYCLES   15:0    RW      8192   cycles allowed from Started to Connected
=======  ======  ======  =====  =====================================================

SLOT_CTRL (0x018)

=========  ======  ======  =====  ===================================================
Field      Bits    Access  Reset  Meaning
=========  ======  ======  =====  ===================================================
EXTERNAL   0       RW      0      1: the slot advances on each rising edge of
                                  ``slot_tick``. 0: it advances on the internal timer.
=========  ======  ======  =====  ===================================================

SLOT_PERIOD (0x01C)

=======  ======  ======  =====  =====================================================
Field    Bits    Access  Reset  Meaning
=======  ======  ======  =====  =====================================================
CYCLES   19:0    RW      31250  core cycles per slot on the internal timer (100 us).
                                Zero stops the timer.
=======  ======  ======  =====  =====================================================

A new period applies to the slot that is running. When the timer has already passed the new
period, the slot changes in the third cycle after the write's access cycle, and SLOT_STATUS
and the cut of a frame in progress change with it. Periods of 1 and 2 cycles are not
supported, because the grant is low in the cycle of a slot change and in the cycle after,
so no data frame would start.

SLOT_STATUS (0x020, read-only)

=======  ======  ======  =====  =====================================================
Field    Bits    Access  Reset  Meaning
=======  ======  ======  =====  =====================================================
SLOT     5:0     RO      0      current slot
=======  ======  ======  =====  =====================================================

Lane registers
~~~~~~~~~~~~~~

LANE_CTRL(l) (0x100 + 0x20 l)

===========  ======  ======  =====  ===================================================
Field        Bits    Access  Reset  Meaning
===========  ======  ======  =====  ===================================================
LANE_START   0       RW      1      start the lane and keep it running
AUTO_START   1       RW      0      start the lane when the far end starts it
===========  ======  ======  =====  ===================================================

With both bits clear an Active lane goes to PrepareStandby.

LANE_STATUS(l) (0x104 + 0x20 l, read-only)

==============  ======  ======  =====  ===================================================
Field           Bits    Access  Reset  Meaning
==============  ======  ======  =====  ===================================================
STATE           3:0     RO      0      initialization state, encoded as below
RX_INVERTED     4       RO      0      receive polarity is inverted
FAR_ACTIVE      5       RO      0      Active, and a non-INIT word has been received
FAR_DLL_FRESH   6       RO      0      DLL-fresh flag of the last INIT3 received
BUCKET          15:8    RO      0      error bucket level
==============  ======  ======  =====  ===================================================

STATE values: 0 ColdReset, 1 ClearLine, 2 Disabled, 3 Wait, 4 Started, 5 InvertRxPolarity,
6 Connecting, 7 Connected, 8 Active, 9 PrepareStandby, 10 LossOfSignal.

Lane counters (read-only, cleared by a write)

=============================  ===============  ===========================================
Register                       Offset           Counts
=============================  ===============  ===========================================
LANE_CODE_ERR(l)               0x108 + 0x20 l   words received with a code error
LANE_DISP_ERR(l)               0x10C + 0x20 l   words received with a disparity error
LANE_BUCKET_OVF(l)             0x110 + 0x20 l   error bucket overflows
LANE_LOS(l)                    0x114 + 0x20 l   losses of signal
=============================  ===============  ===========================================

Every counter has one field, COUNT in bits 31:0, reset 0.

Link counters
~~~~~~~~~~~~~

All link counters are read-only, cleared by a write, and have one field, COUNT in bits 31:0,
reset 0. Every event adds one, also when several events of one kind fall in the same cycle.
In the large build a receive beat of two words can end two frames or hold two error words,
and a lane column can carry the END words of two resent frames. FRAMES_LOST and BC_LOST add
the number of frames reported with the event.

======  ================  ===========================================================
Offset  Register          Counts
======  ================  ===========================================================
0x200   CRC_ERR           received frames with a CRC-16 error at their END, and ACK,
                          NACK and FULL words with a bad CRC-8
0x204   SEQ_ERR           received frames with a sequence error
0x208   FRAME_ERR         framing errors (END without a frame, start inside a frame,
                          SBF inside an idle or broadcast frame, frame too long)
0x20C   CODE_ERR          error words reaching the data link layer, stripe errors
                          included, and one for each link-up without a peer reset
0x210   STRIPE_ERR        cycles in which the multi-lane layer raised a stripe error
0x214   ALIGN_ERR         ALIGN columns rejected by the multi-lane layer
0x218   NACK_TX           NACK words loaded for sending, also one that a transmit
                          mask change then drops before it reaches the lanes
0x21C   NACK_RX           good NACK words received
0x220   RETRY_TX          resends started by our transmitter
0x224   RETRY_RX          retry episodes started by our receiver
0x228   FRAMES_RESENT     END words of data and FCT frames placed on the lanes again
0x22C   FULL_TX           FULL words loaded for sending, also one that a transmit
                          mask change then drops before it reaches the lanes
0x230   FULL_RX           good FULL words received
0x234   PEER_RESET        peer resets seen at link-up
0x238   FRAMES_LOST       unacknowledged frames flushed by a peer reset
0x23C   BC_LOST           broadcasts discarded by a peer reset
0x240   FRAMES_OK         data, FCT and broadcast frames accepted by the receiver
0x280   CREDIT_VIOL(v)    at 0x280 + 4 v, received packets on VC v that lost words to a
                          full RX buffer
======  ================  ===========================================================

A frame is accepted when its END has a good CRC and its number is the next one expected in
its space. Idle frames and duplicates are not counted in FRAMES_OK.

FRAMES_RESENT is defined by what leaves on the lanes. It counts every END word of a data or
FCT frame that is placed on the lanes after an END of the same D number has already been
placed on them, once per such END. An END is placed on the lanes when the lanes take the
column that holds it. Its number is compared with the last number that closed a frame on
the lanes for the first time, and it counts when it lies within the 64 numbers up to and
including that one. This gives the following cases:

- A resend cut short by a NACK or by a change of the transmit mask before its END is not
  counted.
- A frame whose first END was dropped at a mask change is not counted when its copy from the
  retry buffer ends, because the lanes carry that END for the first time. This happens at
  link-up in the large build, while the lanes join the transmit mask one by one.
- A data frame cut by an abort is rolled back and never reached its END, so the frame that
  later takes its number is new.
- Broadcast and idle frames are never counted.

A peer reset starts the numbering again from 0.

STRIPE_ERR counts cycles, not errors. Two stripe errors in one cycle, for example two lanes
of the mask that stop delivering at the same time, or a deskew overflow and a bad ALIGN
column together, add one.

CREDIT_VIOL(v) counts packets, not frames. A word that arrives for VC v when its RX buffer
has no room breaks the credit rule. The packet it belongs to loses that word and every
later word up to its end, and it ends with EEP if part of it was already stored. Such a
packet counts once, however many frames carry it, and a frame that carries words of several
such packets counts each of them. Two packets that start losing words in the same cycle
count once.

QoS registers
~~~~~~~~~~~~~

QOS_CTRL(v) (0x300 + 0x10 v)

============  ======  ======  =============  ==============================================
Field         Bits    Access  Reset          Meaning
============  ======  ======  =============  ==============================================
PRIORITY      2:0     RW      7 for VC0,     priority level, 7 is the highest
                              0 for others
RESERVATION   15:8    RW      256 / VCs      reserved bandwidth in 1/256 of the link
                              (32 large,
                              128 small)
============  ======  ======  =============  ==============================================

BW_LIMIT(v) (0x304 + 0x10 v)

=======  ======  ======  ======  ====================================================
Field    Bits    Access  Reset   Meaning
=======  ======  ======  ======  ====================================================
MAX      15:0    RW      0x7FFF  bandwidth credit maximum, two's complement
MIN      31:16   RW      0x8000  bandwidth credit minimum, two's complement
=======  ======  ======  ======  ====================================================

MIN must be below MAX. The counter is clamped to the new limits at its next update.

UNDER_TIME(v) (0x308 + 0x10 v)

=======  ======  ======  ======  ====================================================
Field    Bits    Access  Reset   Meaning
=======  ======  ======  ======  ====================================================
CYCLES   15:0    RW      0xFFFF  cycles at the maximum before under-use is flagged.
                                 Zero turns the under-use check off.
=======  ======  ======  ======  ====================================================

VC_CREDIT(v) (0x30C + 0x10 v, read-only)

=======  ======  ======  =====  =====================================================
Field    Bits    Access  Reset  Meaning
=======  ======  ======  =====  =====================================================
WORDS    11:0    RO      0      words that the far end can still accept on VC v
=======  ======  ======  =====  =====================================================

Slot table
~~~~~~~~~~

SLOT_MASK(s) (0x400 + 4 s)

=======  ========  ======  ========  ===================================================
Field    Bits      Access  Reset     Meaning
=======  ========  ======  ========  ===================================================
VCS      VCs-1:0   RW      all ones  bit v set: VC v may start data frames in slot s
=======  ========  ======  ========  ===================================================

A write reaches the medium access controller on ``slot_wr`` in the cycle after its access
phase. A read returns the entry of the table in the medium access controller, through a read port that the register block
addresses in the setup phase, and it sees every earlier write, also one whose access phase
ends right before the read's setup phase. A write to the entry of the current slot changes
the grants offered from then on. It ends a frame in progress only
while a slot cut is still held in the frame builder (see :doc:`rtx`, "Slot cut").
