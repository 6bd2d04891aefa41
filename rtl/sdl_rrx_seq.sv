// Sequence and polarity checks, retry episodes, and ACK and NACK requests.
module sdl_rrx_seq
  import sdl_pkg::*;
  import sdl_rrx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned SEQ_W = CFG.seq_w,
    localparam int unsigned DUP_RANGE = 2 ** (CFG.seq_w - 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   dll_reset,
    input  sdl_rrx_act_t  [DP-1:0] act,
    input  logic                   act_restart,
    input  sdl_rrx_end_t  [DP-1:0] out_end,
    input  sdl_rrx_end_t  [DP-1:0] bc_end,
    input  logic                   full_rx,
    input  logic                   bc_exit,
    input  sdl_ack_sent_t          ack_sent,
    output logic          [DP-1:0] accept_data,     // same cycle as the END
    output logic          [DP-1:0] accept_bc,
    output logic                   frame_accepted,
    output sdl_fct_t               fct_rx,
    output sdl_ack_req_t           ack_req,
    output sdl_rrx_ev_t            ev
);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [EV_COUNT_W-1:0] count_t;

  // The space index is the space bit of an ACK word.
  localparam int unsigned SPACE_D = 0;
  localparam int unsigned SPACE_B = 1;
  localparam seq_t SEQ_LAST_INIT = '1;  // last accepted number before the first frame

  // RECEIVE STATE
  typedef struct packed {
    logic pol;
    logic episode;
    seq_t [1:0] last;  // last accepted number per space
    seq_t exit_b;  // broadcasts that left the receive FIFO
    seq_t [1:0] acked;  // number last acknowledged per space
    logic [1:0] forced;  // FULL seen, ACK the space even with nothing new
    logic nack;
    logic [1:0] stale;  // polarities that mark the open outer frame as stale
  } state_t;

  localparam state_t STATE_INIT = '{
      pol: 1'b0,
      episode: 1'b0,
      last: {SEQ_LAST_INIT, SEQ_LAST_INIT},
      exit_b: SEQ_LAST_INIT,
      acked: {SEQ_LAST_INIT, SEQ_LAST_INIT},
      forced: 2'b00,
      nack: 1'b0,
      stale: 2'b00
  };

  localparam sdl_ack_req_t ACK_REQ_INIT = '{
      default: '0,
      d_seq: SEQ_LAST_INIT,
      b_seq: SEQ_LAST_INIT,
      nack_last_d: SEQ_LAST_INIT
  };

  // END VERDICT
  typedef enum logic [2:0] {
    END_NONE,
    END_CRC_ERR,
    END_REPEAT,   // old polarity during an episode
    END_POL_ERR,  // old polarity with no episode
    END_STALE,    // outer frame started before the far end turned
    END_CURRENT
  } end_verdict_e;

  function automatic end_verdict_e end_verdict(input logic checked, input logic crc_ok,
                                               input logic frame_pol, input logic pol,
                                               input logic episode);
    if (!checked) begin
      return END_NONE;
    end
    if (!crc_ok) begin
      return END_CRC_ERR;
    end
    if (frame_pol != pol) begin
      return episode ? END_REPEAT : END_POL_ERR;
    end
    return END_CURRENT;
  endfunction

  // The distance is how far the received number lies behind the expected one, modulo the
  // number space.
  function automatic sdl_rrx_seq_e seq_check(input seq_t seq, input seq_t last);
    seq_t distance;
    distance = last + 1'b1 - seq;
    if (distance == '0) begin
      return SEQ_ACCEPT;
    end
    if (32'(distance) <= DUP_RANGE) begin
      return SEQ_DUPLICATE;
    end
    return SEQ_ERROR;
  endfunction

  state_t       state_q;
  state_t       state_d;

  // EVENTS OF THE BEAT
  // Errors and accepted frames are counted, because a two-word beat can hold two of a kind.
  logic         episode_start;
  logic         episode_end;
  logic         repeat_wanted;
  logic         word_err;
  logic         end_err;
  logic         orphan_err;
  logic         orphan_drop;
  count_t       episodes;
  count_t       crc_errors;
  count_t       seq_errors;
  count_t       frame_errors;
  count_t       code_errors;
  count_t       accepts;
  logic         accepted;
  sdl_fct_t     fct_d;
  sdl_rrx_ev_t  ev_d;
  sdl_ack_req_t ack_req_d;

  // BEAT IN WORD ORDER
  always_comb begin
    sdl_rrx_end_t    frame_end;
    end_verdict_e    verdict;
    // Only some fields of each parameter struct are read here.
    // verilator lint_off UNUSEDSIGNAL
    sdl_sdf_param_t  start;
    sdl_sfct_param_t sfct;
    sdl_sif_param_t  sif;
    // verilator lint_on UNUSEDSIGNAL
    state_d = state_q;
    episode_start = 1'b0;
    episode_end = 1'b0;
    repeat_wanted = 1'b0;
    word_err = 1'b0;
    end_err = 1'b0;
    orphan_err = 1'b0;
    orphan_drop = 1'b0;
    episodes = '0;
    crc_errors = '0;
    seq_errors = '0;
    frame_errors = '0;
    code_errors = '0;
    accepts = '0;
    accept_data = '0;
    accept_bc = '0;
    fct_d = '0;

    // A link that came up again without a peer reset counts as one error.
    if (act_restart) begin
      code_errors = code_errors + 1'b1;
      if (!state_d.episode) begin
        state_d.pol     = !state_d.pol;
        state_d.episode = 1'b1;
        episode_start   = 1'b1;
        episodes        = episodes + 1'b1;
      end else begin
        repeat_wanted = 1'b1;
      end
    end

    for (int j = 0; j < DP; j++) begin
      // An END with no frame open while a stale polarity is held closes a stale frame whose
      // start word arrived as an error word, which was counted then, so the END is dropped.
      orphan_err   = act[j].out_orphan && state_d.stale == '0;
      orphan_drop  = orphan_drop || (act[j].out_orphan && state_d.stale != '0);
      word_err     = act[j].err_code || act[j].err_frame || orphan_err || act[j].err_crc8;
      end_err      = 1'b0;
      code_errors  = code_errors + count_t'(act[j].err_code);
      frame_errors = frame_errors + count_t'(act[j].err_frame || orphan_err);
      crc_errors   = crc_errors + count_t'(act[j].err_crc8);
      if (act[j].out_open || act[j].out_orphan) begin
        state_d.stale = '0;
      end

      // ENDs of both spaces, at most one per word
      for (int s = 0; s < 2; s++) begin
        frame_end = s == SPACE_B ? bc_end[j] : out_end[j];
        start = sdl_sdf_param_t'(frame_end.param);
        sfct = sdl_sfct_param_t'(frame_end.param);
        sif = sdl_sif_param_t'(frame_end.param);
        // The polarity bit sits at the same place in every start word parameter field.
        verdict = end_verdict(
          frame_end.valid && !frame_end.bad,
          frame_end.crc_ok,
          start.pol,
          state_d.pol,
          state_d.episode
        );

        // A broadcast nested in a data or FCT frame can end the episode while that frame is
        // open. The frame is then dropped at its END if it carries a polarity from before the
        // end, because it was started before the far end turned and is sent again.
        if (s == SPACE_D && state_d.stale[start.pol]
            && (verdict == END_POL_ERR || verdict == END_CURRENT)) begin
          verdict = END_STALE;
        end
        if (s == SPACE_D && frame_end.valid) begin
          state_d.stale = '0;
        end

        unique case (verdict)
          END_CRC_ERR: begin
            crc_errors = crc_errors + 1'b1;
            end_err = 1'b1;
          end
          END_REPEAT: begin
            repeat_wanted = 1'b1;
          end
          END_POL_ERR: begin
            seq_errors = seq_errors + 1'b1;
            end_err = 1'b1;
          end
          END_CURRENT: begin
            if (s == SPACE_B && state_d.episode) begin
              state_d.stale[!state_d.pol] = 1'b1;
            end
            episode_end = episode_end || state_d.episode;
            state_d.episode = 1'b0;
            if (frame_end.kind == FRAME_IDLE) begin
              // a trailing frame was lost if the sender's last numbers differ from ours
              if (sif.last_d != state_d.last[SPACE_D] || sif.last_b != state_d.last[SPACE_B]) begin
                seq_errors = seq_errors + 1'b1;
                end_err = 1'b1;
              end
            end else begin
              unique case (seq_check(
                  start.seq, state_d.last[s]
              ))
                SEQ_ACCEPT: begin
                  state_d.last[s] = state_d.last[s] + 1'b1;
                  accepts = accepts + 1'b1;
                  if (s == SPACE_B) begin
                    accept_bc[j] = 1'b1;
                  end else if (frame_end.kind == FRAME_DATA) begin
                    accept_data[j] = 1'b1;
                  end else begin
                    fct_d.valid = 1'b1;
                    fct_d.vc    = sfct.vc;
                    fct_d.mult  = sfct.mult;
                  end
                end
                SEQ_ERROR: begin
                  seq_errors = seq_errors + 1'b1;
                  end_err = 1'b1;
                end
                default: ;
              endcase
            end
          end
          default: ;
        endcase
      end

      // one error, one episode
      if ((word_err || end_err) && !state_d.episode) begin
        state_d.pol     = !state_d.pol;
        state_d.episode = 1'b1;
        episode_start   = 1'b1;
        episodes        = episodes + 1'b1;
      end
    end
    accepted = accepts != '0;

    // ACK AND NACK REQUESTS
    // ack_sent refers to the request shown in the same cycle, so the number shown then is the
    // one acknowledged. The transmit side keeps ACK words and NACK repeats 16 words apart.
    state_d.exit_b = state_q.exit_b + seq_t'(bc_exit);
    for (int s = 0; s < 2; s++) begin
      logic sent;
      seq_t shown;
      sent = s == SPACE_B ? ack_sent.ack_b : ack_sent.ack_d;
      shown = s == SPACE_B ? ack_req.b_seq : ack_req.d_seq;
      state_d.acked[s] = sent ? shown : state_q.acked[s];
      state_d.forced[s] = full_rx || (state_q.forced[s] && !sent);
    end

    state_d.nack = state_q.nack && !ack_sent.nack;
    if (episode_end) begin
      state_d.nack = 1'b0;
    end
    if (episode_start || (repeat_wanted && state_d.episode)) begin
      state_d.nack = 1'b1;
    end

    // A broadcast is acknowledged once it has left the receive FIFO, so space B shows the
    // exit count rather than the last accepted number.
    ack_req_d.d_pending = state_d.last[SPACE_D] != state_d.acked[SPACE_D]
        || state_d.forced[SPACE_D];
    ack_req_d.d_seq = state_d.last[SPACE_D];
    ack_req_d.b_pending = state_d.exit_b != state_d.acked[SPACE_B] || state_d.forced[SPACE_B];
    ack_req_d.b_seq = state_d.exit_b;
    ack_req_d.nack_pending = state_d.nack;
    ack_req_d.nack_pol = state_d.pol;
    ack_req_d.nack_last_d = state_d.last[SPACE_D];

    ev_d.ev_crc_err = crc_errors;
    ev_d.ev_seq_err = seq_errors;
    ev_d.ev_frame_err = frame_errors;
    ev_d.ev_code_err = code_errors;
    ev_d.ev_nack_tx = ack_sent.nack;
    ev_d.ev_episode = episodes;
    ev_d.ev_full_rx = full_rx;
    ev_d.ev_frame_ok = accepts;
  end

  // REGISTERS
  // A data link reset puts every register back to its reset value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_INIT;
      frame_accepted <= 1'b0;
      fct_rx <= '0;
      ack_req <= ACK_REQ_INIT;
      ev <= '0;
    end else begin
      state_q <= dll_reset ? STATE_INIT : state_d;
      frame_accepted <= accepted && !dll_reset;
      fct_rx <= dll_reset ? '0 : fct_d;
      ack_req <= dll_reset ? ACK_REQ_INIT : ack_req_d;
      ev <= dll_reset ? '0 : ev_d;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_one_episode_per_error_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      episode_start |-> !state_q.episode || episode_end)
  else $error("sdl_rrx_seq: new episode while one was under way");

  a_episode_flips_polarity :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      episode_start && !episode_end |-> state_d.pol != state_q.pol)
  else $error("sdl_rrx_seq: episode started without a polarity flip");

  a_nack_on_episode :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      ev.ev_episode != '0 |-> ack_req.nack_pending)
  else $error("sdl_rrx_seq: episode without a NACK request");

  a_no_accept_in_episode :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q.episode && !episode_end |-> !accepted)
  else $error("sdl_rrx_seq: frame accepted during an episode");

  a_stale_on_episode_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_d.stale & ~state_q.stale) != '0 |-> episode_end)
  else $error("sdl_rrx_seq: stale polarity without an episode ending");

  a_orphan_drop_after_episode :
  assert property (@(posedge clk) disable iff (!rst_n)
      orphan_drop |-> state_q.stale != '0 || episode_end)
  else $error("sdl_rrx_seq: END with no frame open dropped before any episode ended");

  a_ack_d_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ack_sent.ack_d |-> ack_req.d_pending)
  else $error("sdl_rrx_seq: ACK D sent with none requested");

  a_ack_b_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ack_sent.ack_b |-> ack_req.b_pending)
  else $error("sdl_rrx_seq: ACK B sent with none requested");

  a_exits_follow_accepts :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      bc_exit |-> state_q.exit_b != state_q.last[SPACE_B])
  else $error("sdl_rrx_seq: broadcast exit without an accepted broadcast");

  // Each word ends at most one frame and carries at most one error of a kind, and a restart
  // adds one code error and one episode.
  a_accepts_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(accepts) <= DP)
  else $error("sdl_rrx_seq: more accepted frames than words in the beat");

  a_errors_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(crc_errors) <= DP && 32'(seq_errors) <= DP && 32'(frame_errors) <= DP
      && 32'(code_errors) <= DP + 1)
  else $error("sdl_rrx_seq: more errors of one kind than words in the beat");

  a_episodes_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(episodes) <= DP + 1 && episode_start == (episodes != '0))
  else $error("sdl_rrx_seq: episode count does not match the episode starts");

  for (genvar j = 0; j < DP; j++) begin : g_checks
    a_one_end_per_word :
    assert property (@(posedge clk) disable iff (!rst_n) !(out_end[j].valid && bc_end[j].valid))
    else $error("sdl_rrx_seq: two ENDs in one word");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
