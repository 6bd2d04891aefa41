// Word identification: sorts each received word into frame actions and picks out ACK, NACK and FULL.
module sdl_rrx_ident
  import sdl_pkg::*;
  import sdl_rrx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  sdl_word_t    [DP-1:0] rx_words,
    input  logic         [DP-1:0] rx_valid,
    input  logic         [DP-1:0] rx_err,
    input  logic                  link_up,
    input  logic                  dll_reset,
    input  logic                  link_restart,
    output sdl_rrx_act_t [DP-1:0] act,
    output logic                  act_restart,
    output sdl_ack_t              ack_rx,
    output sdl_nack_t             nack_rx,
    output logic                  full_rx
);

  localparam int unsigned BC_COUNT_W = $clog2(BC_WORDS + 1);

  // FRAME STATE
  sdl_rrx_frame_e                   outer_q;
  sdl_rrx_frame_e                   outer_d;
  logic            [     LEN_W-1:0] count_q;
  logic            [     LEN_W-1:0] count_d;
  logic                             bc_open_q;
  logic                             bc_open_d;
  logic            [BC_COUNT_W-1:0] bc_count_q;
  logic            [BC_COUNT_W-1:0] bc_count_d;
  logic                             link_up_q;
  logic                             close_all;

  sdl_rrx_act_t    [        DP-1:0] act_d;
  sdl_ack_t                         ack_d;
  sdl_nack_t                        nack_d;
  logic                             full_d;

  sdl_word_t                        word;
  logic            [          15:0] param;
  logic                             comma;
  // Only some fields of each parameter struct are read here.
  // verilator lint_off UNUSEDSIGNAL
  sdl_ack_param_t                   ack_param;
  sdl_nack_param_t                  nack_param;
  // verilator lint_on UNUSEDSIGNAL

  // A restart, a reset of the layer or a link going down closes every open frame before the
  // words of the beat, which belong to the new link.
  assign close_all = link_restart || dll_reset || (link_up_q && !link_up);

  // CLASSIFY
  always_comb begin
    outer_d    = outer_q;
    count_d    = count_q;
    bc_open_d  = bc_open_q;
    bc_count_d = bc_count_q;
    ack_d      = '0;
    nack_d     = '0;
    full_d     = 1'b0;
    word       = '0;
    param      = '0;
    comma      = 1'b0;
    ack_param  = '0;
    nack_param = '0;

    if (close_all) begin
      outer_d   = FRAME_NONE;
      bc_open_d = 1'b0;
    end

    for (int j = 0; j < DP; j++) begin
      act_d[j]          = '0;
      act_d[j].word     = rx_words[j];
      word              = rx_words[j];
      param             = cw_param(word.data);
      comma             = word.k[0] && word.data[7:0] == K28_7;
      ack_param         = sdl_ack_param_t'(param);
      nack_param        = sdl_nack_param_t'(param);

      // The CRC is linear, so each word's own term is computed here and the frame checker
      // only folds it into the running value, which keeps its END check short.
      act_d[j].crc_part = comma ? crc16_bits16(CRC16_INIT, param) : crc16_word('0, word);

      if (rx_valid[j]) begin
        act_d[j].valid = 1'b1;

        if (rx_err[j]) begin
          act_d[j].err_code = 1'b1;
          act_d[j].out_bad  = outer_d != FRAME_NONE;
          act_d[j].bc_bad   = bc_open_d;

        end else if (comma && (word.k[3:1] != 3'b000 || !cw_known(word.data[15:8]))) begin
          act_d[j].err_frame = 1'b1;
          act_d[j].out_bad   = outer_d != FRAME_NONE;
          act_d[j].bc_bad    = bc_open_d;

        end else if (comma) begin
          unique case (cw_of(
              word.data
          ))

            // outer frame start
            CW_SDF, CW_SFCT, CW_SIF: begin
              act_d[j].err_frame = outer_d != FRAME_NONE || bc_open_d;
              act_d[j].out_open  = 1'b1;
              unique case (cw_of(
                  word.data
              ))
                CW_SDF:  act_d[j].out_kind = FRAME_DATA;
                CW_SFCT: act_d[j].out_kind = FRAME_FCT;
                default: act_d[j].out_kind = FRAME_IDLE;
              endcase
              outer_d   = act_d[j].out_kind;
              count_d   = '0;
              bc_open_d = 1'b0;
            end

            // broadcast start, nested or not
            CW_SBF: begin
              act_d[j].err_frame = bc_open_d || outer_d == FRAME_IDLE;
              act_d[j].bc_open   = 1'b1;
              if (outer_d == FRAME_IDLE) begin
                outer_d = FRAME_NONE;
              end
              bc_open_d  = 1'b1;
              bc_count_d = '0;
            end

            // END closes the innermost open frame
            CW_END: begin
              if (bc_open_d) begin
                act_d[j].bc_end    = bc_count_d == BC_COUNT_W'(BC_WORDS);
                act_d[j].err_frame = bc_count_d != BC_COUNT_W'(BC_WORDS);
                bc_open_d          = 1'b0;
              end else if (outer_d != FRAME_NONE) begin
                act_d[j].out_end = 1'b1;
                outer_d          = FRAME_NONE;
              end else begin
                act_d[j].out_orphan = 1'b1;
              end
            end

            CW_ALIGN: begin
              if (param[ABORT_BIT]) begin
                outer_d   = FRAME_NONE;
                bc_open_d = 1'b0;
              end
            end

            // link control words, acted on only with a good CRC-8
            CW_ACK, CW_NACK, CW_FULL: begin
              if (!cw_crc8_ok(word.data)) begin
                act_d[j].err_crc8 = 1'b1;
              end else if (cw_of(word.data) == CW_ACK) begin
                ack_d.valid = 1'b1;
                ack_d.space = ack_param.space;
                ack_d.seq   = ack_param.seq;
              end else if (cw_of(word.data) == CW_NACK) begin
                nack_d.valid  = 1'b1;
                nack_d.pol    = nack_param.pol;
                nack_d.last_d = nack_param.last_d;
              end else begin
                full_d = 1'b1;
              end
            end

            // IDLE, and lane words that never reach this layer
            default: ;
          endcase

        end else begin
          // data word
          if (bc_open_d) begin
            if (bc_count_d < BC_COUNT_W'(BC_WORDS)) begin
              act_d[j].bc_pay   = 1'b1;
              act_d[j].bc_index = bc_count_d[0];
              bc_count_d        = bc_count_d + 1'b1;
            end else begin
              act_d[j].err_frame = 1'b1;
              act_d[j].bc_bad    = 1'b1;
            end
          end else if (outer_d == FRAME_DATA && count_d < LEN_W'(MAX_FRAME_WORDS)) begin
            act_d[j].out_pay = 1'b1;
            count_d          = count_d + 1'b1;
          end else begin
            act_d[j].err_frame = 1'b1;
            act_d[j].out_bad   = outer_d != FRAME_NONE;
          end
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outer_q     <= FRAME_NONE;
      count_q     <= '0;
      bc_open_q   <= 1'b0;
      bc_count_q  <= '0;
      link_up_q   <= 1'b0;
      act         <= '0;
      act_restart <= 1'b0;
      ack_rx      <= '0;
      nack_rx     <= '0;
      full_rx     <= 1'b0;
    end else begin
      outer_q     <= outer_d;
      count_q     <= count_d;
      bc_open_q   <= bc_open_d;
      bc_count_q  <= bc_count_d;
      link_up_q   <= link_up;
      act         <= act_d;
      act_restart <= link_restart;
      ack_rx      <= ack_d;
      nack_rx     <= nack_d;
      full_rx     <= full_d;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= LEN_W'(MAX_FRAME_WORDS))
  else $error("sdl_rrx_ident: data frame count past the maximum");

  a_bc_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) bc_count_q <= BC_COUNT_W'(BC_WORDS))
  else $error("sdl_rrx_ident: broadcast count past its length");

  a_count_only_in_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      outer_q != FRAME_DATA |-> count_q == '0 || outer_q == FRAME_NONE)
  else $error("sdl_rrx_ident: payload counted outside a data frame");

  a_rx_valid_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_valid & (rx_valid + 1'b1)) == '0)
  else $error("sdl_rrx_ident: rx_valid not contiguous from word 0");

  for (genvar j = 0; j < DP; j++) begin : g_act_checks
    a_one_frame_action :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {
          act[j].out_open,
          act[j].out_pay,
          act[j].out_end,
          act[j].out_orphan,
          act[j].bc_open,
          act[j].bc_pay,
          act[j].bc_end
        }
    ))
    else $error("sdl_rrx_ident: word %0d has more than one frame action", j);

    a_action_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        !act[j].valid |-> !(act[j].out_open || act[j].out_pay || act[j].out_end ||
                           act[j].out_orphan || act[j].bc_open || act[j].bc_pay ||
                           act[j].bc_end))
    else $error("sdl_rrx_ident: action on an empty word slot %0d", j);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
