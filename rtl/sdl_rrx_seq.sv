// Sequence and polarity checks, retry episodes, and ACK and NACK requests.
module sdl_rrx_seq
  import sdl_pkg::*;
  import sdl_rrx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words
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

  localparam logic [SEQ_W-1:0] SEQ_LAST_INIT = '1;  // last accepted number before the first frame

  typedef logic [SEQ_W-1:0] seq_t;

  // The distance is how far the received number lies behind the expected one, modulo 128.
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

  // STATE
  logic            pol_q;
  logic            pol_d;
  logic            episode_q;
  logic            episode_d;
  seq_t            last_d_q;
  seq_t            last_d_d;
  seq_t            last_b_q;
  seq_t            last_b_d;
  seq_t            exit_b_q;
  seq_t            exit_b_d;
  seq_t            acked_d_q;
  seq_t            acked_d_d;
  seq_t            acked_b_q;
  seq_t            acked_b_d;
  logic            force_d_q;
  logic            force_d_d;
  logic            force_b_q;
  logic            force_b_d;
  logic            nack_q;
  logic            nack_d;

  // EVENTS OF THE BEAT
  logic            episode_start;
  logic            episode_end;
  logic            repeat_wanted;
  logic            word_err;
  logic            end_err;
  logic            crc_err;
  logic            seq_err;
  logic            frame_err;
  logic            code_err;
  logic            accepted;
  sdl_fct_t        fct_d;
  sdl_rrx_ev_t     ev_d;
  sdl_ack_req_t    ack_req_d;

  // Only some fields of each parameter struct are read here.
  // verilator lint_off UNUSEDSIGNAL
  sdl_sdf_param_t  sdf;
  sdl_sfct_param_t sfct;
  sdl_sif_param_t  sif;
  sdl_sbf_param_t  sbf;
  // verilator lint_on UNUSEDSIGNAL
  sdl_rrx_seq_e    check;

  // BEAT IN WORD ORDER
  always_comb begin
    pol_d         = pol_q;
    episode_d     = episode_q;
    last_d_d      = last_d_q;
    last_b_d      = last_b_q;
    episode_start = 1'b0;
    episode_end   = 1'b0;
    repeat_wanted = 1'b0;
    word_err      = 1'b0;
    end_err       = 1'b0;
    crc_err       = 1'b0;
    seq_err       = 1'b0;
    frame_err     = 1'b0;
    code_err      = 1'b0;
    accepted      = 1'b0;
    accept_data   = '0;
    accept_bc     = '0;
    fct_d         = '0;
    sdf           = '0;
    sfct          = '0;
    sif           = '0;
    sbf           = '0;
    check         = SEQ_ERROR;

    // A link that came up again without a peer reset counts as one error.
    if (act_restart) begin
      code_err = 1'b1;
      if (!episode_d) begin
        pol_d         = !pol_d;
        episode_d     = 1'b1;
        episode_start = 1'b1;
      end else begin
        repeat_wanted = 1'b1;
      end
    end

    for (int j = 0; j < DP; j++) begin
      word_err  = act[j].err_code || act[j].err_frame || act[j].err_crc8;
      end_err   = 1'b0;
      code_err  = code_err || act[j].err_code;
      frame_err = frame_err || act[j].err_frame;
      crc_err   = crc_err || act[j].err_crc8;

      // broadcast END
      if (bc_end[j].valid && !bc_end[j].bad) begin
        sbf = sdl_sbf_param_t'(bc_end[j].param);
        if (!bc_end[j].crc_ok) begin
          crc_err = 1'b1;
          end_err = 1'b1;
        end else if (sbf.pol != pol_d && episode_d) begin
          repeat_wanted = 1'b1;
        end else if (sbf.pol != pol_d) begin
          seq_err = 1'b1;
          end_err = 1'b1;
        end else begin
          episode_end = episode_end || episode_d;
          episode_d   = 1'b0;
          check       = seq_check(sbf.seq, last_b_d);
          if (check == SEQ_ACCEPT) begin
            last_b_d     = last_b_d + 1'b1;
            accept_bc[j] = 1'b1;
            accepted     = 1'b1;
          end else if (check == SEQ_ERROR) begin
            seq_err = 1'b1;
            end_err = 1'b1;
          end
        end
      end

      // data, FCT and idle frame END
      if (out_end[j].valid && !out_end[j].bad) begin
        sdf  = sdl_sdf_param_t'(out_end[j].param);
        sfct = sdl_sfct_param_t'(out_end[j].param);
        sif  = sdl_sif_param_t'(out_end[j].param);
        if (!out_end[j].crc_ok) begin
          crc_err = 1'b1;
          end_err = 1'b1;
        end else if (sdf.pol != pol_d && episode_d) begin
          repeat_wanted = 1'b1;
        end else if (sdf.pol != pol_d) begin
          seq_err = 1'b1;
          end_err = 1'b1;
        end else begin
          episode_end = episode_end || episode_d;
          episode_d   = 1'b0;
          if (out_end[j].kind == FRAME_IDLE) begin
            // a trailing frame was lost if the sender's last numbers differ from ours
            if (sif.last_d != last_d_d || sif.last_b != last_b_d) begin
              seq_err = 1'b1;
              end_err = 1'b1;
            end
          end else begin
            check = seq_check(sdf.seq, last_d_d);
            if (check == SEQ_ACCEPT) begin
              last_d_d = last_d_d + 1'b1;
              accepted = 1'b1;
              if (out_end[j].kind == FRAME_DATA) begin
                accept_data[j] = 1'b1;
              end else begin
                fct_d.valid = 1'b1;
                fct_d.vc    = sfct.vc;
                fct_d.mult  = sfct.mult;
              end
            end else if (check == SEQ_ERROR) begin
              seq_err = 1'b1;
              end_err = 1'b1;
            end
          end
        end
      end

      // one error, one episode
      if ((word_err || end_err) && !episode_d) begin
        pol_d         = !pol_d;
        episode_d     = 1'b1;
        episode_start = 1'b1;
      end
    end
  end

  // ACK AND NACK REQUESTS
  // ack_sent refers to the request shown in the same cycle, so the number shown then is the
  // one acknowledged. The transmit side keeps ACK words and NACK repeats 16 words apart.
  always_comb begin
    exit_b_d = exit_b_q + seq_t'(bc_exit);
    acked_d_d = ack_sent.ack_d ? ack_req.d_seq : acked_d_q;
    acked_b_d = ack_sent.ack_b ? ack_req.b_seq : acked_b_q;
    force_d_d = full_rx || (force_d_q && !ack_sent.ack_d);
    force_b_d = full_rx || (force_b_q && !ack_sent.ack_b);

    nack_d = nack_q && !ack_sent.nack;
    if (episode_end) begin
      nack_d = 1'b0;
    end
    if (episode_start || (repeat_wanted && episode_d)) begin
      nack_d = 1'b1;
    end

    ack_req_d.d_pending    = last_d_d != acked_d_d || force_d_d;
    ack_req_d.d_seq        = last_d_d;
    ack_req_d.b_pending    = exit_b_d != acked_b_d || force_b_d;
    ack_req_d.b_seq        = exit_b_d;
    ack_req_d.nack_pending = nack_d;
    ack_req_d.nack_pol     = pol_d;
    ack_req_d.nack_last_d  = last_d_d;

    ev_d.ev_crc_err        = crc_err;
    ev_d.ev_seq_err        = seq_err;
    ev_d.ev_frame_err      = frame_err;
    ev_d.ev_code_err       = code_err;
    ev_d.ev_nack_tx        = ack_sent.nack;
    ev_d.ev_episode        = episode_start;
    ev_d.ev_full_rx        = full_rx;
    ev_d.ev_frame_ok       = accepted;
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_q <= 1'b0;
      episode_q <= 1'b0;
      last_d_q <= SEQ_LAST_INIT;
      last_b_q <= SEQ_LAST_INIT;
      exit_b_q <= SEQ_LAST_INIT;
      acked_d_q <= SEQ_LAST_INIT;
      acked_b_q <= SEQ_LAST_INIT;
      force_d_q <= 1'b0;
      force_b_q <= 1'b0;
      nack_q <= 1'b0;
      frame_accepted <= 1'b0;
      fct_rx <= '0;
      ack_req <= '{
          default: '0,
          d_seq: SEQ_LAST_INIT,
          b_seq: SEQ_LAST_INIT,
          nack_last_d: SEQ_LAST_INIT
      };
      ev <= '0;
    end else if (dll_reset) begin
      pol_q <= 1'b0;
      episode_q <= 1'b0;
      last_d_q <= SEQ_LAST_INIT;
      last_b_q <= SEQ_LAST_INIT;
      exit_b_q <= SEQ_LAST_INIT;
      acked_d_q <= SEQ_LAST_INIT;
      acked_b_q <= SEQ_LAST_INIT;
      force_d_q <= 1'b0;
      force_b_q <= 1'b0;
      nack_q <= 1'b0;
      frame_accepted <= 1'b0;
      fct_rx <= '0;
      ack_req <= '{
          default: '0,
          d_seq: SEQ_LAST_INIT,
          b_seq: SEQ_LAST_INIT,
          nack_last_d: SEQ_LAST_INIT
      };
      ev <= '0;
    end else begin
      pol_q          <= pol_d;
      episode_q      <= episode_d;
      last_d_q       <= last_d_d;
      last_b_q       <= last_b_d;
      exit_b_q       <= exit_b_d;
      acked_d_q      <= acked_d_d;
      acked_b_q      <= acked_b_d;
      force_d_q      <= force_d_d;
      force_b_q      <= force_b_d;
      nack_q         <= nack_d;
      frame_accepted <= accepted;
      fct_rx         <= fct_d;
      ack_req        <= ack_req_d;
      ev             <= ev_d;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_one_episode_per_error_run :
  assert property (@(posedge clk) disable iff (!rst_n) episode_start |-> !episode_q || episode_end)
  else $error("sdl_rrx_seq: new episode while one was under way");

  a_episode_flips_polarity :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      episode_start && !episode_end |-> pol_d != pol_q)
  else $error("sdl_rrx_seq: episode started without a polarity flip");

  a_nack_on_episode :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      ev.ev_episode |-> ack_req.nack_pending)
  else $error("sdl_rrx_seq: episode without a NACK request");

  a_no_accept_in_episode :
  assert property (@(posedge clk) disable iff (!rst_n) episode_q && !episode_end |-> !accepted)
  else $error("sdl_rrx_seq: frame accepted during an episode");

  a_ack_d_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ack_sent.ack_d |-> ack_req.d_pending)
  else $error("sdl_rrx_seq: ACK D sent with none requested");

  a_ack_b_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ack_sent.ack_b |-> ack_req.b_pending)
  else $error("sdl_rrx_seq: ACK B sent with none requested");

  a_exits_follow_accepts :
  assert property (@(posedge clk) disable iff (!rst_n || dll_reset)
      bc_exit |-> exit_b_q != last_b_q)
  else $error("sdl_rrx_seq: broadcast exit without an accepted broadcast");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
