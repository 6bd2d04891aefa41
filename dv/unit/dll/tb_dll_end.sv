// One end of the data link layer: sdl_rtx and sdl_rrx with models of their neighbours.
module tb_dll_end
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    parameter int unsigned END_ID = 0,
    localparam int unsigned DP = CFG.dp_words
) (
    input logic clk,
    input logic rst_n,
    input end_knobs_t knobs,
    input logic link_up,
    input logic dll_reset,
    input logic dll_reset_next,
    input logic link_restart,
    input logic mask_change,

    output sdl_word_t [DP-1:0] tx_words,
    output logic [DP-1:0] tx_valid,
    input logic tx_ready,
    input sdl_word_t [DP-1:0] rx_words,
    input logic [DP-1:0] rx_valid,
    input logic [DP-1:0] rx_err,

    output logic [MAX_VCS-1:0][31:0] written,
    output logic [MAX_VCS-1:0][31:0] committed,
    output logic [31:0] frames_open,
    output logic [31:0] frames_started,
    output logic [LEN_W+4:0] retry_free_words,
    output sdl_bc_req_t bc_req,
    output logic bc_take,
    output sdl_fct_t fct_req,
    output logic fct_take,
    output sdl_word_t [DP-1:0] rxd_words,
    output logic [DP-1:0] rxd_valid,
    output logic [VC_W-1:0] rxd_vc,
    output sdl_bc_req_t bc_rx,
    output sdl_fct_t fct_rx,
    output sdl_nack_t nack_rx,
    output logic [31:0] bc_held_max,
    output sdl_rtx_ev_t rtx_ev,
    output sdl_rrx_ev_t rrx_ev
);

  // LINKS BETWEEN THE UNITS AND MODELS
  sdl_grant_t grant;
  logic grant_take;
  sdl_vc_words_t refund;
  sdl_vc_words_t frame_done;
  logic [VC_W-1:0] txb_vc;
  logic [1:0] txb_take;
  sdl_word_t [DP-1:0] txb_words;
  logic [DP-1:0] txb_avail;
  sdl_vc_words_t txb_commit;
  logic txb_rollback_valid;
  logic [VC_W-1:0] txb_rollback_vc;
  sdl_ack_t ack_rx;
  logic full_rx;
  sdl_ack_req_t ack_req;
  sdl_ack_sent_t ack_sent;
  logic frame_accepted;
  logic bc_exit;
  logic [MAX_VCS-1:0][31:0] taken;
  logic [MAX_VCS-1:0][31:0] credit;
  logic [DP-1:0] tx_frame_end;
  logic [EV_COUNT_W-1:0] frame_end_sent;

  // The channel takes words at the handshake, so that is where a marked END is sent.
  always_comb begin
    frame_end_sent = '0;
    for (int j = 0; j < DP; j++) begin
      frame_end_sent += EV_COUNT_W'(tx_ready && tx_valid[j] && tx_frame_end[j]);
    end
  end

  // UNITS
  sdl_rtx #(
      .CFG(CFG)
  ) rtx (
      .clk(clk),
      .rst_n(rst_n),
      .tx_words(tx_words),
      .tx_valid(tx_valid),
      .tx_frame_end(tx_frame_end),
      .tx_ready(tx_ready),
      .mask_change(mask_change),
      .frame_end_sent(frame_end_sent),
      .link_up(link_up),
      .dll_reset_next(dll_reset_next),
      .grant(grant),
      .grant_take(grant_take),
      .refund(refund),
      .frame_done(frame_done),
      .retry_free_words(retry_free_words),
      .slot_cut(1'b0),
      .slot_mask({MAX_VCS{1'b1}}),
      .txb_vc(txb_vc),
      .txb_take(txb_take),
      .txb_words(txb_words),
      .txb_avail(txb_avail),
      .txb_commit(txb_commit),
      .txb_rollback_valid(txb_rollback_valid),
      .txb_rollback_vc(txb_rollback_vc),
      .fct_req(fct_req),
      .fct_take(fct_take),
      .bc_req(bc_req),
      .bc_take(bc_take),
      .bc_room(),
      .bc_waiting(1'b0),
      .ack_rx(ack_rx),
      .nack_rx(nack_rx),
      .full_rx(full_rx),
      .ack_req(ack_req),
      .ack_sent(ack_sent),
      .ev(rtx_ev)
  );

  sdl_rrx #(
      .CFG(CFG)
  ) rrx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_words(rx_words),
      .rx_valid(rx_valid),
      .rx_err(rx_err),
      .link_up(link_up),
      .dll_reset(dll_reset),
      .link_restart(link_restart),
      .frame_accepted(frame_accepted),
      .ack_rx(ack_rx),
      .nack_rx(nack_rx),
      .full_rx(full_rx),
      .ack_req(ack_req),
      .ack_sent(ack_sent),
      .rxd_words(rxd_words),
      .rxd_valid(rxd_valid),
      .rxd_vc(rxd_vc),
      .bc_rx(bc_rx),
      .bc_exit(bc_exit),
      .fct_rx(fct_rx),
      .ev(rrx_ev)
  );

  // MODELS
  tb_dll_txb #(
      .CFG(CFG),
      .END_ID(END_ID)
  ) txb (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .knobs(knobs),
      .txb_vc(txb_vc),
      .txb_take(txb_take),
      .txb_words(txb_words),
      .txb_avail(txb_avail),
      .txb_commit(txb_commit),
      .txb_rollback_valid(txb_rollback_valid),
      .txb_rollback_vc(txb_rollback_vc),
      .grant(grant),
      .grant_take(grant_take),
      .refund(refund),
      .frame_done(frame_done),
      .written(written),
      .taken(taken),
      .committed(committed),
      .frames_open(frames_open),
      .frames_started(frames_started)
  );

  tb_dll_grant #(
      .CFG(CFG)
  ) mac (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .link_up(link_up),
      .knobs(knobs),
      .written(written),
      .committed(committed),
      .retry_free_words(retry_free_words),
      .fct_rx(fct_rx),
      .grant(grant),
      .grant_take(grant_take),
      .refund(refund),
      .frame_done(frame_done),
      .credit(credit)
  );

  tb_dll_fct #(
      .CFG(CFG)
  ) fct (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .link_up(link_up),
      .knobs(knobs),
      .rxd_valid(rxd_valid),
      .rxd_vc(rxd_vc),
      .fct_req(fct_req),
      .fct_take(fct_take)
  );

  tb_dll_bc_source #(
      .END_ID(END_ID)
  ) bc_source (
      .clk(clk),
      .rst_n(rst_n),
      .knobs(knobs),
      .bc_req(bc_req),
      .bc_take(bc_take),
      .bc_taken()
  );

  tb_dll_bc_sink bc_sink (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .knobs(knobs),
      .bc_rx(bc_rx),
      .bc_exit(bc_exit),
      .held_max(bc_held_max)
  );

  // CHECKS
  a_rtx_dll_reset :
  assert property (@(posedge clk) rtx.dll_reset == dll_reset)
  else $error("tb_dll_end: DLL reset copy in sdl_rtx differs from the testbench's dll_reset");

endmodule
