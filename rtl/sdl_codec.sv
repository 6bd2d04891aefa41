// Sadalsuud-LNK link codec top: lanes, multi-lane layer, data link layer, MAC, VC buffers and registers.
module sdl_codec
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    parameter type axis_req_t = sdl_axis64_req_t,
    parameter type axis_rsp_t = sdl_axis_rsp_t,
    parameter type apb_req_t = sdl_apb_req_t,
    parameter type apb_rsp_t = sdl_apb_rsp_t,
    parameter type bc_req_t = sdl_bc_req_t,
    parameter type bc_rsp_t = sdl_bc_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // PHY
    output logic      [CFG.num_lanes-1:0][PHY_W-1:0] tx_data,
    output logic      [CFG.num_lanes-1:0]            tx_en,
    input  logic      [CFG.num_lanes-1:0]            rx_clk,
    input  logic      [CFG.num_lanes-1:0]            rx_rst_n,
    input  logic      [CFG.num_lanes-1:0][PHY_W-1:0] rx_data,
    output logic      [CFG.num_lanes-1:0]            rx_en,
    input  logic      [CFG.num_lanes-1:0]            rx_los,
    // VC ports
    input  axis_req_t [  CFG.num_vcs-1:0]            s_axis_req,
    output axis_rsp_t [  CFG.num_vcs-1:0]            s_axis_rsp,
    output axis_req_t [  CFG.num_vcs-1:0]            m_axis_req,
    input  axis_rsp_t [  CFG.num_vcs-1:0]            m_axis_rsp,
    // broadcast ports
    input  bc_req_t                                  s_bc_req,
    output bc_rsp_t                                  s_bc_rsp,
    output bc_req_t                                  m_bc_req,
    input  bc_rsp_t                                  m_bc_rsp,
    // registers
    input  apb_req_t                                 apb_req,
    output apb_rsp_t                                 apb_rsp,
    input  logic                                     slot_tick,
    output logic                                     irq
);

  localparam int unsigned NL = CFG.num_lanes;
  localparam int unsigned DP = CFG.dp_words;
  localparam int unsigned NV = CFG.num_vcs;
  localparam int unsigned RETRY_FREE_W = LEN_W + 5;

  // RESETS
  // The ready registers of the packet and broadcast ports are released by the synchronizer
  // and the rest of the core one edge later, so those ports accept in the first core cycle.
  logic port_rst_n;
  logic core_rst_n;
  logic [NL-1:0] lane_rx_rst_n;

  sdl_reset_sync u_core_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(port_rst_n)
  );

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      core_rst_n <= 1'b0;
    end else begin
      core_rst_n <= 1'b1;
    end
  end

  // A lane's receive domain is also held while the core is in reset, so both sides of
  // its elastic buffer start together.
  for (genvar lane = 0; lane < NL; lane++) begin : g_rx_reset
    logic rx_domain_rst_n;

    assign rx_domain_rst_n = rx_rst_n[lane] & rst_n;

    sdl_reset_sync u_rx_reset (
        .clk       (rx_clk[lane]),
        .rst_n     (rx_domain_rst_n),
        .rst_n_sync(lane_rx_rst_n[lane])
    );
  end

  // CONTROL AND STATUS
  sdl_lane_ctrl_t [NL-1:0] lane_ctrl;
  sdl_lane_stat_t [NL-1:0] lane_stat;
  sdl_link_stat_t link_stat;
  sdl_rtx_ev_t rtx_ev;
  sdl_rrx_ev_t rrx_ev;
  sdl_mac_ctrl_t mac_ctrl;
  sdl_mac_stat_t mac_stat;
  sdl_slot_wr_t slot_wr;
  logic slot_read;
  logic [SLOT_W-1:0] slot_read_index;
  logic [MAX_VCS-1:0] slot_read_mask;
  sdl_vcb_ev_t vcb_ev;
  logic [NV-1:0][CREDIT_W-1:0] credit;

  // LANES
  logic tx_strobe;
  logic dll_fresh;
  sdl_word_t [NL-1:0] lane_tx_word;
  sdl_word_t [NL-1:0] lane_rx_word;
  logic [NL-1:0] lane_rx_valid;
  logic [NL-1:0] lane_rx_err;

  for (genvar lane = 0; lane < NL; lane++) begin : g_lane
    sdl_lane #(
        .CFG       (CFG),
        .LANE_INDEX(lane)
    ) u_lane (
        .clk        (clk),
        .rst_n      (core_rst_n),
        .rx_clk     (rx_clk[lane]),
        .rx_rst_n   (lane_rx_rst_n[lane]),
        .phy_tx_data(tx_data[lane]),
        .phy_tx_en  (tx_en[lane]),
        .phy_rx_data(rx_data[lane]),
        .phy_rx_en  (rx_en[lane]),
        .phy_rx_los (rx_los[lane]),
        .ctrl       (lane_ctrl[lane]),
        .tx_strobe  (tx_strobe),
        .tx_word    (lane_tx_word[lane]),
        .dll_fresh  (dll_fresh),
        .rx_word    (lane_rx_word[lane]),
        .rx_valid   (lane_rx_valid[lane]),
        .rx_err     (lane_rx_err[lane]),
        .stat       (lane_stat[lane])
    );
  end

  // MULTI-LANE LAYER
  sdl_word_t [DP-1:0] link_tx_words;
  logic [DP-1:0] link_tx_valid;
  logic [DP-1:0] link_tx_frame_end;
  logic link_tx_ready;
  logic [EV_COUNT_W-1:0] frame_end_sent;
  logic mask_change;
  sdl_word_t [DP-1:0] link_rx_words;
  logic [DP-1:0] link_rx_valid;
  logic [DP-1:0] link_rx_err;
  logic frame_accepted;
  logic link_up;
  logic dll_reset;
  logic dll_reset_next;
  logic link_restart;

  sdl_mlane #(
      .CFG(CFG)
  ) u_mlane (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .tx_strobe     (tx_strobe),
      .lane_tx_word  (lane_tx_word),
      .dll_fresh     (dll_fresh),
      .lane_rx_word  (lane_rx_word),
      .lane_rx_valid (lane_rx_valid),
      .lane_rx_err   (lane_rx_err),
      .lane_stat     (lane_stat),
      .tx_words      (link_tx_words),
      .tx_valid      (link_tx_valid),
      .tx_frame_end  (link_tx_frame_end),
      .tx_ready      (link_tx_ready),
      .mask_change   (mask_change),
      .frame_end_sent(frame_end_sent),
      .rx_words      (link_rx_words),
      .rx_valid      (link_rx_valid),
      .rx_err        (link_rx_err),
      .frame_accepted(frame_accepted),
      .link_up       (link_up),
      .dll_reset     (dll_reset),
      .dll_reset_next(dll_reset_next),
      .link_restart  (link_restart),
      .stat          (link_stat)
  );

  // DATA LINK LAYER
  sdl_grant_t grant;
  logic grant_take;
  sdl_vc_words_t refund;
  sdl_vc_words_t frame_done;
  logic [RETRY_FREE_W-1:0] retry_free_words;
  logic slot_cut;
  logic [MAX_VCS-1:0] slot_mask;
  logic [VC_W-1:0] txb_vc;
  logic [1:0] txb_take;
  sdl_word_t [DP-1:0] txb_words;
  logic [DP-1:0] txb_avail;
  sdl_vc_words_t txb_commit;
  logic txb_rollback_valid;
  logic [VC_W-1:0] txb_rollback_vc;
  logic [NV-1:0][CREDIT_W-1:0] txb_words_ready;
  sdl_fct_t fct_req;
  logic fct_take;
  sdl_bc_req_t bc_req;
  logic bc_take;
  logic bc_room;
  logic bc_waiting;
  sdl_ack_t ack_rx;
  sdl_nack_t nack_rx;
  logic full_rx;
  sdl_ack_req_t ack_req;
  sdl_ack_sent_t ack_sent;
  sdl_word_t [DP-1:0] rxd_words;
  logic [DP-1:0] rxd_valid;
  logic [VC_W-1:0] rxd_vc;
  sdl_bc_req_t bc_rx;
  logic bc_exit;
  sdl_fct_t fct_rx;

  sdl_rtx #(
      .CFG(CFG)
  ) u_rtx (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .tx_words          (link_tx_words),
      .tx_valid          (link_tx_valid),
      .tx_frame_end      (link_tx_frame_end),
      .tx_ready          (link_tx_ready),
      .mask_change       (mask_change),
      .frame_end_sent    (frame_end_sent),
      .link_up           (link_up),
      .dll_reset_next    (dll_reset_next),
      .grant             (grant),
      .grant_take        (grant_take),
      .refund            (refund),
      .frame_done        (frame_done),
      .retry_free_words  (retry_free_words),
      .slot_cut          (slot_cut),
      .slot_mask         (slot_mask),
      .txb_vc            (txb_vc),
      .txb_take          (txb_take),
      .txb_words         (txb_words),
      .txb_avail         (txb_avail),
      .txb_commit        (txb_commit),
      .txb_rollback_valid(txb_rollback_valid),
      .txb_rollback_vc   (txb_rollback_vc),
      .fct_req           (fct_req),
      .fct_take          (fct_take),
      .bc_req            (bc_req),
      .bc_take           (bc_take),
      .bc_room           (bc_room),
      .bc_waiting        (bc_waiting),
      .ack_rx            (ack_rx),
      .nack_rx           (nack_rx),
      .full_rx           (full_rx),
      .ack_req           (ack_req),
      .ack_sent          (ack_sent),
      .ev                (rtx_ev)
  );

  sdl_rrx #(
      .CFG(CFG)
  ) u_rrx (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .rx_words      (link_rx_words),
      .rx_valid      (link_rx_valid),
      .rx_err        (link_rx_err),
      .link_up       (link_up),
      .dll_reset     (dll_reset),
      .link_restart  (link_restart),
      .frame_accepted(frame_accepted),
      .ack_rx        (ack_rx),
      .nack_rx       (nack_rx),
      .full_rx       (full_rx),
      .ack_req       (ack_req),
      .ack_sent      (ack_sent),
      .rxd_words     (rxd_words),
      .rxd_valid     (rxd_valid),
      .rxd_vc        (rxd_vc),
      .bc_rx         (bc_rx),
      .bc_exit       (bc_exit),
      .fct_rx        (fct_rx),
      .ev            (rrx_ev)
  );

  // MEDIUM ACCESS CONTROL
  sdl_mac #(
      .CFG(CFG)
  ) u_mac (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .fct_rx          (fct_rx),
      .txb_words_ready (txb_words_ready),
      .txb_take        (txb_take),
      .txb_vc          (txb_vc),
      .retry_free_words(retry_free_words),
      .grant           (grant),
      .grant_take      (grant_take),
      .refund          (refund),
      .frame_done      (frame_done),
      .dll_reset       (dll_reset),
      .link_up         (link_up),
      .slot_tick       (slot_tick),
      .slot_cut        (slot_cut),
      .slot_mask       (slot_mask),
      .ctrl            (mac_ctrl),
      .slot_wr         (slot_wr),
      .slot_read       (slot_read),
      .slot_read_index (slot_read_index),
      .slot_read_mask  (slot_read_mask),
      .credit          (credit),
      .stat            (mac_stat)
  );

  // VC BUFFERS
  sdl_bc_req_t s_bc;
  sdl_bc_rsp_t s_bc_ready;
  sdl_bc_req_t m_bc;
  sdl_bc_rsp_t m_bc_ready;

  // The delayed flag has no meaning on the transmit port.
  logic unused_s_bc_delayed;

  assign unused_s_bc_delayed = s_bc_req.delayed;
  assign s_bc.valid = s_bc_req.valid;
  assign s_bc.delayed = 1'b0;
  assign s_bc.channel = s_bc_req.channel;
  assign s_bc.data = s_bc_req.data;
  assign s_bc_rsp.ready = s_bc_ready.ready;

  assign m_bc_req.valid = m_bc.valid;
  assign m_bc_req.delayed = m_bc.delayed;
  assign m_bc_req.channel = m_bc.channel;
  assign m_bc_req.data = m_bc.data;
  assign m_bc_ready.ready = m_bc_rsp.ready;

  sdl_vcb #(
      .CFG       (CFG),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_vcb (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .port_rst_n        (port_rst_n),
      .s_axis_req        (s_axis_req),
      .s_axis_rsp        (s_axis_rsp),
      .m_axis_req        (m_axis_req),
      .m_axis_rsp        (m_axis_rsp),
      .s_bc_req          (s_bc),
      .s_bc_rsp          (s_bc_ready),
      .m_bc_req          (m_bc),
      .m_bc_rsp          (m_bc_ready),
      .txb_vc            (txb_vc),
      .txb_take          (txb_take),
      .txb_words         (txb_words),
      .txb_avail         (txb_avail),
      .txb_commit        (txb_commit),
      .txb_rollback_valid(txb_rollback_valid),
      .txb_rollback_vc   (txb_rollback_vc),
      .txb_words_ready   (txb_words_ready),
      .fct_req           (fct_req),
      .fct_take          (fct_take),
      .bc_req            (bc_req),
      .bc_take           (bc_take),
      .bc_room           (bc_room),
      .bc_waiting        (bc_waiting),
      .rxd_words         (rxd_words),
      .rxd_valid         (rxd_valid),
      .rxd_vc            (rxd_vc),
      .bc_rx             (bc_rx),
      .bc_exit           (bc_exit),
      .link_up           (link_up),
      .dll_reset         (dll_reset),
      .ev                (vcb_ev)
  );

  // MANAGEMENT
  sdl_mgmt #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_mgmt (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .lane_ctrl      (lane_ctrl),
      .mac_ctrl       (mac_ctrl),
      .slot_wr        (slot_wr),
      .slot_read      (slot_read),
      .slot_read_index(slot_read_index),
      .slot_read_mask (slot_read_mask),
      .lane_stat      (lane_stat),
      .link_stat      (link_stat),
      .rtx_ev         (rtx_ev),
      .rrx_ev         (rrx_ev),
      .mac_stat       (mac_stat),
      .vcb_ev         (vcb_ev),
      .credit         (credit),
      .irq            (irq)
  );

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // CONFIGURATION CHECKS
  initial begin
    assert (NL >= 1 && NL <= MAX_LANES)
    else $fatal(1, "sdl_codec: num_lanes out of range");
    assert (DP == 1 || DP == 2)
    else $fatal(1, "sdl_codec: dp_words must be 1 or 2");
    assert (NV >= 1 && NV <= MAX_VCS)
    else $fatal(1, "sdl_codec: num_vcs out of range");
    assert ($bits(s_axis_req[0].tdata) == 32 * DP)
    else $fatal(1, "sdl_codec: tdata width must be 32 x dp_words");
  end

  // No port accepts while the core is in reset.
  a_bc_idle_in_reset :
  assert property (@(posedge clk) !core_rst_n |-> !s_bc_rsp.ready)
  else $error("sdl_codec: broadcast port ready during reset");

  for (genvar v = 0; v < NV; v++) begin : g_reset_check
    a_axis_idle_in_reset :
    assert property (@(posedge clk) !core_rst_n |-> !s_axis_rsp[v].tready)
    else $error("sdl_codec: VC %0d ready during reset", v);
  end

  a_apb_idle_in_reset :
  assert property (@(posedge clk) !core_rst_n |-> !apb_rsp.pready)
  else $error("sdl_codec: APB ready during reset");

  // The transmit side acts on its own copy of the DLL reset register.
  a_rtx_dll_reset :
  assert property (@(posedge clk) u_rtx.dll_reset == dll_reset)
  else $error("sdl_codec: DLL reset copy in sdl_rtx differs from sdl_mlane");
`endif
`endif

endmodule
