// Receive side of the data link layer.
module sdl_rrx
  import sdl_pkg::*;
  import sdl_rrx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  sdl_word_t     [  DP-1:0] rx_words,
    input  logic          [  DP-1:0] rx_valid,
    input  logic          [  DP-1:0] rx_err,
    input  logic                     link_up,
    input  logic                     dll_reset,
    input  logic                     link_restart,
    output logic                     frame_accepted,
    output sdl_ack_t                 ack_rx,
    output sdl_nack_t                nack_rx,
    output logic                     full_rx,
    output sdl_ack_req_t             ack_req,
    input  sdl_ack_sent_t            ack_sent,
    output sdl_word_t     [  DP-1:0] rxd_words,
    output logic          [  DP-1:0] rxd_valid,
    output logic          [VC_W-1:0] rxd_vc,
    output sdl_bc_req_t              bc_rx,
    input  logic                     bc_exit,
    output sdl_fct_t                 fct_rx,
    output sdl_rrx_ev_t              ev
);

  // STAGE 1: WORD IDENTIFICATION
  sdl_rrx_act_t [DP-1:0] act;
  logic                  act_restart;

  sdl_rrx_ident #(
      .CFG(CFG)
  ) u_ident (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_words    (rx_words),
      .rx_valid    (rx_valid),
      .rx_err      (rx_err),
      .link_up     (link_up),
      .dll_reset   (dll_reset),
      .link_restart(link_restart),
      .act         (act),
      .act_restart (act_restart),
      .ack_rx      (ack_rx),
      .nack_rx     (nack_rx),
      .full_rx     (full_rx)
  );

  // STAGE 2: FRAME CHECKS AND SEQUENCE
  sdl_rrx_end_t [DP-1:0] out_end;
  sdl_rrx_end_t [DP-1:0] bc_end;
  logic         [DP-1:0] accept_data;
  logic         [DP-1:0] accept_bc;

  sdl_rrx_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .dll_reset(dll_reset),
      .act      (act),
      .out_end  (out_end),
      .bc_end   (bc_end)
  );

  sdl_rrx_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .dll_reset     (dll_reset),
      .act           (act),
      .act_restart   (act_restart),
      .out_end       (out_end),
      .bc_end        (bc_end),
      .full_rx       (full_rx),
      .bc_exit       (bc_exit),
      .ack_sent      (ack_sent),
      .accept_data   (accept_data),
      .accept_bc     (accept_bc),
      .frame_accepted(frame_accepted),
      .fct_rx        (fct_rx),
      .ack_req       (ack_req),
      .ev            (ev)
  );

  // STAGE 2: HOLDING BUFFERS
  sdl_rrx_hold #(
      .CFG(CFG)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .dll_reset(dll_reset),
      .act      (act),
      .accept   (accept_data),
      .rxd_words(rxd_words),
      .rxd_valid(rxd_valid),
      .rxd_vc   (rxd_vc)
  );

  sdl_rrx_bc_hold #(
      .CFG(CFG)
  ) u_bc_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .dll_reset(dll_reset),
      .act      (act),
      .accept   (accept_bc),
      .bc_rx    (bc_rx)
  );

endmodule
