Interface
=========

The codec is ``sdl_codec``. Its configuration struct ``CFG`` sets lanes (NL), datapath
words (DP), VCs (NV) and buffer sizes, and its type parameters are the request and
response structs of its ports. The build tops fix both. ``sdl_codec_large`` sets
``SDL_CFG_LARGE`` (NL 4, DP 2, NV 8) and ``sdl_axis64_req_t``, and ``sdl_codec_small`` sets
``SDL_CFG_SMALL`` (NL 1, DP 1, NV 2) and ``sdl_axis32_req_t``. The other five structs are
the same in both builds, and the buffer sizes are given in :doc:`specification`, section
Builds. Every port is on ``clk`` except where the table says otherwise. The width of a
struct port is that of its packed struct, with the fields in the order of the parameter
table, first field most significant.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Fields
   * - ``CFG``
     - ``SDL_CFG_LARGE``
     - ``num_lanes``, ``dp_words``, ``num_vcs``, ``retry_words``, ``rx_vc_words``,
       ``tx_vc_words``, ``seq_w``, ``d_window``, ``desc_entries``, ``b_window``
   * - ``axis_req_t``
     - ``sdl_axis64_req_t``
     - ``tvalid``, ``tdata[32*DP-1:0]``, ``tkeep[4*DP-1:0]``, ``tlast``, ``tuser``
   * - ``axis_rsp_t``
     - ``sdl_axis_rsp_t``
     - ``tready``
   * - ``apb_req_t``
     - ``sdl_apb_req_t``
     - ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
   * - ``apb_rsp_t``
     - ``sdl_apb_rsp_t``
     - ``pready``, ``prdata[31:0]``, ``pslverr``
   * - ``bc_req_t``
     - ``sdl_bc_req_t``
     - ``valid``, ``delayed``, ``channel[6:0]``, ``data[63:0]``
   * - ``bc_rsp_t``
     - ``sdl_bc_rsp_t``
     - ``ready``

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - core clock, 312.5 MHz
   * - ``rst_n``
     - in
     - 1
     - core reset, active low, asserted asynchronously
   * - ``tx_data[l]``
     - out
     - NL x 20
     - two 10-bit symbols per cycle to the PHY, ``[9:0]`` first, bit 0 of a symbol first
   * - ``tx_en[l]``
     - out
     - NL
     - PHY transmitter enable
   * - ``rx_clk[l]``
     - in
     - NL
     - recovered receive clock of lane ``l``, 312.5 MHz +/-100 ppm
   * - ``rx_rst_n[l]``
     - in
     - NL
     - receive reset of lane ``l``, active low, asserted asynchronously and held low for
       the least time given in :doc:`specification`, section Clocks and resets
   * - ``rx_data[l]``
     - in
     - NL x 20
     - two received symbols per ``rx_clk[l]`` cycle, any bit alignment
   * - ``rx_en[l]``
     - out
     - NL
     - PHY receiver enable
   * - ``rx_los[l]``
     - in
     - NL
     - loss of signal from the PHY, asynchronous
   * - ``s_axis_req[v]``, ``s_axis_rsp[v]``
     - in, out
     - NV x 75 (large) or NV x 39 (small), NV x 1
     - AXI4-Stream slave per VC, packets to send
   * - ``m_axis_req[v]``, ``m_axis_rsp[v]``
     - out, in
     - NV x 75 (large) or NV x 39 (small), NV x 1
     - AXI4-Stream master per VC, packets received
   * - ``s_bc_req``, ``s_bc_rsp``
     - in, out
     - 73, 1
     - broadcast to send (``delayed`` ignored)
   * - ``m_bc_req``, ``m_bc_rsp``
     - out, in
     - 73, 1
     - broadcast received, ``delayed`` set when it was resent or waited for a retry
   * - ``apb_req``, ``apb_rsp``
     - in, out
     - 54, 34
     - APB4 register port
   * - ``slot_tick``
     - in
     - 1
     - advances the time slot when the slot source is external, one pulse per slot
   * - ``irq``
     - out
     - 1
     - interrupt, high while an enabled status bit is set

AXI4-Stream ports
-----------------

A transfer happens on a cycle where ``tvalid`` and ``tready`` are both high. ``tdata``
byte 0 is the first byte of a beat. ``tkeep`` is contiguous from byte 0, and only a
``tlast`` beat may carry fewer bytes than the full beat. A ``tlast`` beat may have
``tkeep`` zero, which ends the packet at the previous beat's boundary. ``tuser`` on a
``tlast`` beat marks an errored end, which is sent as EEP and delivered with ``tuser``
set on the far end's ``tlast`` beat. ``tuser`` is ignored on other beats.

On the receive side a packet always starts a new beat, ``tkeep`` follows the same rules,
and a packet cut by a peer reset or by a credit violation ends with ``tlast`` and
``tuser``. The source must hold a beat stable while ``tvalid`` is high and ``tready`` is
low, and the codec does the same on its master ports.

Broadcast ports
---------------

A broadcast is 8 bytes and a 7-bit channel, transferred when ``valid`` and ``ready`` are
both high. Broadcasts are delivered in order, and the source must hold an offered
broadcast stable until it is taken.

``s_bc_rsp.ready`` is a register and does not depend on ``valid``. It is low in the cycle
after a transfer, and it is high only while fewer than 4 broadcasts of this port (the B
window) are accepted and not yet acknowledged by the far end, counting one still waiting
inside the codec. A broadcast is acknowledged only after it has left the far end's
``m_bc`` port, so a slow sink there holds back this port, and between peer resets at most
4 accepted broadcasts are not yet delivered at the far end. The port refuses rather than
hold a broadcast behind a full window, so an accepted broadcast never waits for the
acknowledgment of an earlier one. This keeps it within the broadcast target (see
:doc:`specification`, "Targets") while the link is up, also during a retry.

PHY interface
-------------

The PHY serializes ``tx_data`` and deserializes into ``rx_data`` at 6.25 Gbaud. The codec
finds symbol and word alignment itself from K28.7, so ``rx_data`` may arrive at any bit
offset. ``rx_los`` is synchronized inside the codec. A lane whose ``rx_clk`` stops is
treated as having lost its signal.

APB port
--------

The register port is an APB4 slave (see :doc:`registers` for its timing and map). Its
response keeps to the following rules in every cycle, also while ``rst_n`` is low, so that
an interconnect can OR the read data and error flags of its slaves.

- ``prdata`` is zero in every cycle except the last access cycle of a read, which is the
  cycle with ``psel``, ``penable`` and ``pready`` high and ``pwrite`` low. It is zero in
  the setup phase, in the wait state after reset (``pready`` low), in both phases of a
  write and between transfers. A read of an unmapped or unaligned address returns zero.
- ``pslverr`` is low in every cycle except the last access cycle of a transfer, the cycle
  with ``psel``, ``penable`` and ``pready`` high.

Reset behaviour at the ports
----------------------------

While ``rst_n`` is low, ``tready`` of every slave port, ``s_bc_rsp.ready`` and
``pready`` are low, and ``tvalid`` of every master port, ``m_bc_req.valid``, ``tx_en``,
``rx_en`` and ``irq`` are low. The core leaves reset at the third ``clk`` edge after
``rst_n`` rises: two edges of the reset synchronizer and one more register, which releases
the ready registers of the packet and broadcast ports one edge ahead of the rest.

- ``tready`` of every slave port and ``s_bc_rsp.ready`` are high from the first cycle
  after the core leaves reset, so a beat or a broadcast offered in that cycle is accepted
  in it.
- ``pready`` is low in the first cycle after the core leaves reset. An APB transfer whose
  setup phase falls in reset completes in the second cycle, and one whose setup phase is
  the first cycle completes without a wait state (see :doc:`registers`).

A lane's receive reset affects only that lane (see :doc:`specification`, "Clocks and
resets"). It stops neither the packet and broadcast ports nor the APB port.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Requests
     - Outcome
   * - transmit word stream
     - NACK, ACK, FULL, broadcast words, data, FCT and idle frames
     - NACK first, then ACK and FULL, then broadcast words, then D frames (resends
       before new frames). Broadcasts never wait for a data frame to end.
   * - frame start
     - several VCs ready
     - highest priority, then larger bandwidth credit, then lower VC number
   * - frame start
     - FCT waiting and a data frame ready
     - see :doc:`rtx`
   * - a register
     - APB write and a hardware update in the same cycle
     - see :doc:`registers`
   * - slot change
     - a first transmission of a VC not allowed in the new slot
     - the frame ends at once with END, unsent words stay in the TX buffer

.. include:: registers.rst
