// Multi-lane layer: striping, deskew and link state.
module sdl_mlane
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned DP = CFG.dp_words
) (
    input logic clk,
    input logic rst_n,

    // LANES
    output logic                    tx_strobe,
    output sdl_word_t      [NL-1:0] lane_tx_word,
    output logic                    dll_fresh,
    input  sdl_word_t      [NL-1:0] lane_rx_word,
    input  logic           [NL-1:0] lane_rx_valid,
    input  logic           [NL-1:0] lane_rx_err,
    input  sdl_lane_stat_t [NL-1:0] lane_stat,

    // TRANSMIT STREAM
    input  sdl_word_t [        DP-1:0] tx_words,
    input  logic      [        DP-1:0] tx_valid,
    input  logic      [        DP-1:0] tx_frame_end,   // words counted when placed on the lanes
    output logic                       tx_ready,
    output logic                       mask_change,
    output logic      [EV_COUNT_W-1:0] frame_end_sent,

    // RECEIVE STREAM
    output sdl_word_t [DP-1:0] rx_words,
    output logic      [DP-1:0] rx_valid,
    output logic      [DP-1:0] rx_err,

    // LINK
    input  logic           frame_accepted,
    output logic           link_up,
    output logic           dll_reset,
    output logic           dll_reset_next,
    output logic           link_restart,
    output sdl_link_stat_t stat
);

  // CONFIGURATION CHECK
  // The receive side delivers at most DP words a cycle, and lanes bring one word in two.
  if (NL < 1 || NL > MAX_LANES || DP < 1 || DP > MAX_DP || NL > 2 * DP) begin : g_bad_cfg
    $error("sdl_mlane: unsupported lane count %0d for %0d datapath words", NL, DP);
  end

  // LINK STATE
  logic [NL-1:0] lane_active;
  logic [NL-1:0] tx_mask;
  logic [NL-1:0] tx_mask_next;
  logic          mask_update;
  logic [NL-1:0] rx_mask;
  logic          far_mask_valid;
  logic [NL-1:0] far_mask;
  logic          ev_peer_reset;
  logic          ev_stripe_err;
  logic          ev_align_err;

  for (genvar l = 0; l < NL; l++) begin : g_active
    assign lane_active[l] = lane_stat[l].state == LS_ACTIVE;
  end

  sdl_mlane_link #(
      .CFG(CFG)
  ) u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_stat     (lane_stat),
      .far_mask_valid(far_mask_valid),
      .far_mask      (far_mask),
      .frame_accepted(frame_accepted),
      .tx_mask       (tx_mask),
      .tx_mask_next  (tx_mask_next),
      .mask_update   (mask_update),
      .mask_change   (mask_change),
      .link_up       (link_up),
      .dll_fresh     (dll_fresh),
      .dll_reset     (dll_reset),
      .dll_reset_next(dll_reset_next),
      .link_restart  (link_restart),
      .ev_peer_reset (ev_peer_reset)
  );

  // TRANSMIT
  sdl_mlane_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_words      (tx_words),
      .tx_valid      (tx_valid),
      .tx_frame_end  (tx_frame_end),
      .tx_ready      (tx_ready),
      .lane_active   (lane_active),
      .tx_mask       (tx_mask),
      .tx_mask_next  (tx_mask_next),
      .mask_update   (mask_update),
      .tx_strobe     (tx_strobe),
      .lane_tx_word  (lane_tx_word),
      .frame_end_sent(frame_end_sent)
  );

  // RECEIVE
  sdl_mlane_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_rx_word  (lane_rx_word),
      .lane_rx_valid (lane_rx_valid),
      .lane_rx_err   (lane_rx_err),
      .lane_active   (lane_active),
      .rx_words      (rx_words),
      .rx_valid      (rx_valid),
      .rx_err        (rx_err),
      .rx_mask       (rx_mask),
      .far_mask_valid(far_mask_valid),
      .far_mask      (far_mask),
      .ev_stripe_err (ev_stripe_err),
      .ev_align_err  (ev_align_err)
  );

  // STATUS
  always_comb begin
    stat               = '0;
    stat.link_up       = link_up;
    stat.dll_fresh     = dll_fresh;
    stat.tx_mask       = MAX_LANES'(tx_mask);
    stat.rx_mask       = MAX_LANES'(rx_mask);
    stat.ev_peer_reset = ev_peer_reset;
    stat.ev_stripe_err = ev_stripe_err;
    stat.ev_align_err  = ev_align_err;
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) mask_change |-> !tx_ready)
  else $error("sdl_mlane: tx_ready high with mask_change");

  a_mask_names_active :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_mask & ~$past(lane_active)) == '0)
  else $error("sdl_mlane: transmit mask names a lane that was not Active");

  a_rx_valid_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) ((rx_valid + 1'b1) & rx_valid) == '0)
  else $error("sdl_mlane: rx_valid not contiguous");

  a_dll_reset_with_link :
  assert property (@(posedge clk) disable iff (!rst_n) dll_reset |-> link_up)
  else $error("sdl_mlane: dll_reset while the link is down");
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
