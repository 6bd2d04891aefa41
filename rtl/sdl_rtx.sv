// Data link layer, transmit side.
module sdl_rtx
  import sdl_pkg::*;
  import sdl_rtx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned NV = CFG.num_vcs,
    localparam int unsigned SEQ_W = CFG.seq_w
) (
    input logic clk,
    input logic rst_n,

    // multi-lane
    output sdl_word_t [        DP-1:0] tx_words,
    output logic      [        DP-1:0] tx_valid,
    output logic      [        DP-1:0] tx_frame_end,    // END word of a D or FCT frame
    input  logic                       tx_ready,
    input  logic                       mask_change,
    input  logic      [EV_COUNT_W-1:0] frame_end_sent,  // such ENDs placed on the lanes
    input  logic                       link_up,
    input  logic                       dll_reset_next,  // D input of the multi-lane dll_reset

    // mac
    input  sdl_grant_t                  grant,
    output logic                        grant_take,
    output sdl_vc_words_t               refund,
    output sdl_vc_words_t               frame_done,
    output logic          [  LEN_W+4:0] retry_free_words,
    input  logic                        slot_cut,
    input  logic          [MAX_VCS-1:0] slot_mask,

    // vcb transmit buffers
    output logic          [VC_W-1:0] txb_vc,
    output logic          [     1:0] txb_take,
    input  sdl_word_t     [  DP-1:0] txb_words,
    input  logic          [  DP-1:0] txb_avail,
    output sdl_vc_words_t            txb_commit,
    output logic                     txb_rollback_valid,
    output logic          [VC_W-1:0] txb_rollback_vc,

    // vcb flow control tokens and broadcasts
    input  sdl_fct_t    fct_req,
    output logic        fct_take,
    input  sdl_bc_req_t bc_req,
    output logic        bc_take,
    output logic        bc_room,
    input  logic        bc_waiting,

    // rrx
    input  sdl_ack_t      ack_rx,
    input  sdl_nack_t     nack_rx,
    input  logic          full_rx,
    input  sdl_ack_req_t  ack_req,
    output sdl_ack_sent_t ack_sent,
    output sdl_rtx_ev_t   ev
);

  localparam int unsigned ENTRIES = CFG.retry_words / CFG.dp_words;
  localparam int unsigned PTR_W = $clog2(ENTRIES) + 1;
  localparam int unsigned RQ_PTR_W = $clog2(4 * DP) + 1;
  localparam int unsigned BQ_PTR_W = 4;

  // A FULL word needs no action here, because the receive side answers it with ACKs.
  logic unused_full_rx;
  assign unused_full_rx = full_rx;

  // DLL RESET
  // The unit keeps its own copy of the multi-lane layer's dll_reset register, loaded from the
  // same D input. Its fanout reaches grant_take, so a path from the register in sdl_mlane
  // would cross three units on its way into sdl_mac.
  logic dll_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dll_reset <= 1'b0;
    end else begin
      dll_reset <= dll_reset_next;
    end
  end

  // SCHEDULER TO RETRY BUFFERS
  logic                           pol;
  logic                           episode;
  logic                           abort;
  logic                           nack_act;
  logic            [   SEQ_W-1:0] d_next;
  logic            [   PTR_W-1:0] head;
  logic            [   SEQ_W-1:0] acked;
  logic            [   PTR_W-1:0] tail;

  sdl_rtx_alloc_t                 alloc;
  sdl_rtx_write_t                 wr;

  logic                           rs_active;
  sdl_rtx_resend_t                rs_frame;
  logic                           rs_frame_pop;
  sdl_word_t       [      DP-1:0] rs_words;
  logic            [RQ_PTR_W-1:0] rs_count;
  logic            [         1:0] rs_pop;

  sdl_word_t       [      DP-1:0] bw_words;
  logic            [BQ_PTR_W-1:0] bw_count;
  logic            [         1:0] bw_phase;
  logic            [         1:0] bw_pop;
  logic            [   SEQ_W-1:0] b_last_taken;
  logic                           b_busy;
  logic                           b_wait_full;
  logic            [   SEQ_W-1:0] b_outstanding;

  // SCHEDULER TO BEAT ASSEMBLY
  sdl_word_t       [      DP-1:0] main_words;
  logic            [      DP-1:0] main_valid;
  logic            [      DP-1:0] main_frame_end;
  logic                           align_pending;
  logic                           full_cond;
  logic                           bcast_nest_ok;
  logic                           load;
  logic            [         1:0] main_count;
  logic                           full_sent;

  // SCHEDULER
  sdl_rtx_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .mask_change       (mask_change),
      .dll_reset         (dll_reset),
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
      .nack_valid        (nack_rx.valid),
      .nack_pol          (nack_rx.pol),
      .main_words        (main_words),
      .main_valid        (main_valid),
      .main_frame_end    (main_frame_end),
      .align_pending     (align_pending),
      .full_cond         (full_cond),
      .bcast_nest_ok     (bcast_nest_ok),
      .load              (load),
      .main_count        (main_count),
      .full_sent         (full_sent),
      .pol               (pol),
      .episode           (episode),
      .abort             (abort),
      .nack_act          (nack_act),
      .d_next            (d_next),
      .head              (head),
      .acked             (acked),
      .tail              (tail),
      .alloc             (alloc),
      .wr                (wr),
      .rs_active         (rs_active),
      .rs_frame          (rs_frame),
      .rs_frame_pop      (rs_frame_pop),
      .rs_words          (rs_words),
      .rs_count          (rs_count),
      .rs_pop            (rs_pop),
      .bw_phase          (bw_phase),
      .bw_pop            (bw_pop),
      .b_last_taken      (b_last_taken),
      .b_busy            (b_busy),
      .b_wait_full       (b_wait_full),
      .b_outstanding     (b_outstanding),
      .frame_end_sent    (frame_end_sent),
      .ev                (ev)
  );

  // BEAT ASSEMBLY AND OUTPUT STAGE
  sdl_rtx_beat #(
      .CFG(CFG)
  ) u_beat (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_words      (tx_words),
      .tx_valid      (tx_valid),
      .tx_frame_end  (tx_frame_end),
      .tx_ready      (tx_ready),
      .mask_change   (mask_change),
      .link_up       (link_up),
      .dll_reset     (dll_reset),
      .ack_req       (ack_req),
      .ack_sent      (ack_sent),
      .abort         (abort),
      .align_pending (align_pending),
      .full_cond     (full_cond),
      .bcast_nest_ok (bcast_nest_ok),
      .main_words    (main_words),
      .main_valid    (main_valid),
      .main_frame_end(main_frame_end),
      .load          (load),
      .main_count    (main_count),
      .full_sent     (full_sent),
      .bw_words      (bw_words),
      .bw_count      (bw_count),
      .bw_phase      (bw_phase),
      .bw_pop        (bw_pop)
  );

  // DATA AND FCT RETRY
  sdl_rtx_retry #(
      .CFG(CFG)
  ) u_retry (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (dll_reset),
      .rewind      (abort && !dll_reset),
      .nack_valid  (nack_act),
      .nack_last_d (nack_rx.last_d),
      .ack_rx      (ack_rx),
      .d_next      (d_next),
      .head        (head),
      .acked       (acked),
      .tail        (tail),
      .alloc       (alloc),
      .wr          (wr),
      .wr_words    (txb_words),
      .rs_active   (rs_active),
      .rs_frame    (rs_frame),
      .rs_frame_pop(rs_frame_pop),
      .rs_words    (rs_words),
      .rs_count    (rs_count),
      .rs_pop      (rs_pop)
  );

  // BROADCASTS ON THE LINE
  // A broadcast counts as sent once the multi-lane layer has taken its SBF. A beat holds at
  // most one SBF.
  logic             sbf_taken;
  logic [SEQ_W-1:0] sbf_seq;
  logic [      1:0] sbf_count;

  always_comb begin
    // Only the number of the parameter field is read here.
    // verilator lint_off UNUSEDSIGNAL
    sdl_sbf_param_t sbf;
    // verilator lint_on UNUSEDSIGNAL
    sbf_taken = 1'b0;
    sbf_seq   = '0;
    sbf_count = '0;
    for (int j = 0; j < DP; j++) begin
      sbf = sdl_sbf_param_t'(cw_param(tx_words[j].data));
      if (tx_ready && tx_valid[j] && is_cw(tx_words[j]) && cw_of(tx_words[j].data) == CW_SBF) begin
        sbf_taken = 1'b1;
        sbf_seq   = SEQ_W'(sbf.seq);
        sbf_count = sbf_count + 2'd1;
      end
    end
  end

  // BROADCAST RETRY
  sdl_rtx_bcast #(
      .CFG(CFG)
  ) u_bcast (
      .clk          (clk),
      .rst_n        (rst_n),
      .bc_req       (bc_req),
      .bc_take      (bc_take),
      .room_next    (bc_room),
      .port_waiting (bc_waiting),
      .enable       (link_up && !abort && !dll_reset),
      .pol          (pol),
      .episode      (episode),
      .rewind       (abort && !dll_reset),
      .episode_start(nack_act),
      .drop_open    (mask_change),
      .flush        (dll_reset),
      .ack_rx       (ack_rx),
      .sent_valid   (sbf_taken),
      .sent_seq     (sbf_seq),
      .bw_words     (bw_words),
      .bw_count     (bw_count),
      .bw_phase     (bw_phase),
      .bw_pop       (bw_pop),
      .last_taken   (b_last_taken),
      .busy         (b_busy),
      .wait_full    (b_wait_full),
      .outstanding  (b_outstanding)
  );

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
      (DP == 1 || DP == 2) && NV >= 1 && NV <= MAX_VCS && NL >= 1 && NL <= MAX_LANES
      && ENTRIES == 2 ** $clog2(
      ENTRIES
  ) && SEQ_W >= 2 && SEQ_W <= sdl_pkg::SEQ_W && CFG.d_window < CFG.desc_entries &&
      CFG.desc_entries <= 2 ** (SEQ_W - 1) && CFG.desc_entries == 2 ** $clog2(
      CFG.desc_entries
  ) && CFG.b_window == 2 ** $clog2(
      CFG.b_window
  ))
  else $error("sdl_rtx: unsupported configuration");

  a_grant_vc :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> 32'(grant.vc) < NV)
  else $error("sdl_rtx: grant for a VC outside the build");

  a_one_sbf_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) sbf_count <= 2'd1)
  else $error("sdl_rtx: two broadcast start words in one beat");

  a_one_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_take && fct_take))
  else $error("sdl_rtx: two frames started in one beat");
`endif
`endif

endmodule
