// Proof harness for delivery in sdl_rrx: a sender model on a lossy, corrupting line.
module sdl_fv_rrx
  import sdl_pkg::*;
  import sdl_rrx_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 3,
    parameter int unsigned D_WINDOW = 3,
    parameter bit WRAP_COVERS = 1'b0,  // cover a wrap of the numbers instead
    parameter bit EXTENDED = 1'b0,  // received control words, broadcasts and link_up
    localparam sdl_cfg_t CFG = '{
        num_lanes: 1,
        dp_words: 1,
        num_vcs: 2,
        retry_words: 4,
        rx_vc_words: 256,
        tx_vc_words: 128,
        seq_w: SEQ_BITS,
        d_window: D_WINDOW,
        desc_entries: 2 ** (SEQ_BITS - 1),
        b_window: 2 ** (SEQ_BITS - 1)
    },
    localparam int unsigned INDEX_W = 6  // frames numbered without wrap
) (
    input logic       clk,
    input logic       rst_n,
    input logic       dll_reset,
    input logic [3:0] fct_pattern,         // frame i is an FCT frame when bit i mod 4 is set
    input logic [3:0] long_pattern,        // data frame i has 2 words when bit i mod 4 is set
    input logic       send_request,
    input logic       new_frame_request,
    input logic       idle_frame_request,
    input logic       corrupt,             // the word arrives as an error word
    input logic       lose,                // the word never arrives, without EXTENDED only
    input logic       bad_crc,             // an END arrives with a wrong CRC
    input logic       link_restart,
    input logic       rewind_request,      // resend from the oldest frame held, as at a mask change
    input logic       hold_request,        // the open D frame stays open across a NACK
    input logic       ack_send_request,
    input logic       nack_send_request,
    input logic       ack_deliver,
    input logic       nack_deliver,
    input logic       control_request,     // a received ACK, NACK or FULL word takes the line
    input logic [1:0] control_kind,
    input logic [7:0] control_param,
    input logic [7:0] control_crc,
    input logic       broadcast_request,
    input logic       ack_b_send_request,
    input logic       ack_b_deliver,
    input logic       bc_exit_request,
    input logic       link_up
);

  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [INDEX_W-1:0] index_t;

  // FRAME PATTERN
  // The kind and length of frame i follow i mod 4, in a pattern chosen freely at every reset.
  // Every payload word and FCT is stamped with the frame index and an epoch bit, which
  // changes at each DLL reset, so a word of the old link cannot pass for one of the new.
  logic [3:0] fct_pattern_q;
  logic [3:0] long_pattern_q;
  logic       epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n || dll_reset) begin
      fct_pattern_q  <= fct_pattern;
      long_pattern_q <= long_pattern;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (dll_reset) begin
      epoch_q <= !epoch_q;
    end
  end

  // SENDER
  // Go-back-N. Frame i carries number i modulo the number space, and a data frame carries its
  // payload words stamped with i and their position. After a NACK of the other polarity the
  // sender sends the abort ALIGN word and resends from the frame after the NACK's number. A
  // rewind, as at a mask change, resends from the oldest frame held with the same polarity,
  // so the receiver sees frames it already has. A DLL reset starts again from frame 0.
  logic          s_pol_q;
  index_t        s_base_q;  // oldest frame not acknowledged
  index_t        s_next_q;  // next new frame
  index_t        s_cursor_q;  // frame being sent or sent next
  logic          s_in_frame_q;
  logic   [ 1:0] s_position_q;
  logic          s_idle_open_q;
  logic          s_align_due_q;
  logic          s_held_q;  // open across a NACK, the resend follows its END
  logic          s_frame_pol_q;  // polarity of the open D frame
  logic   [15:0] s_crc_q;
  index_t        b_base_q;  // oldest broadcast not acknowledged
  index_t        b_next_q;
  index_t        b_cursor_q;
  logic          b_open_q;
  logic   [ 1:0] b_position_q;
  logic   [15:0] b_crc_q;

  function automatic logic is_fct(input index_t index);
    return fct_pattern_q[index[1:0]];
  endfunction

  function automatic logic [1:0] frame_len(input index_t index);
    return is_fct(index) ? 2'd0 : 2'd1 + 2'(long_pattern_q[index[1:0]]);
  endfunction

  function automatic logic [31:0] stamp(input index_t index, input logic position);
    return 32'({epoch_q, index, position});
  endfunction

  function automatic seq_t number_of(input index_t index);
    return index[SEQ_BITS-1:0];
  endfunction

  function automatic logic [31:0] bc_stamp(input index_t index, input logic position);
    return 32'({2'b11, epoch_q, index, position});
  endfunction

  typedef enum logic [3:0] {
    SEND_NONE,
    SEND_ALIGN,
    SEND_START,
    SEND_PAYLOAD,
    SEND_END,
    SEND_IDLE,
    SEND_BC_START,
    SEND_BC_PAYLOAD,
    SEND_BC_END
  } send_e;

  logic             nack_flips;
  send_e            send_kind;
  logic             send_new;
  sdl_word_t        word;
  logic      [15:0] start_param;
  logic      [15:0] bc_param;
  logic             send_bc_new;
  logic             bc_room;
  logic             control_now;
  logic             sent;

  always_comb begin
    sdl_sdf_param_t  sdf;
    sdl_sfct_param_t sfct;
    sdl_sif_param_t  sif;
    sdl_sbf_param_t  sbf;
    sdf = '{zero: '0, vc: '0, pol: s_pol_q, seq: SEQ_W'(number_of(s_cursor_q))};
    sfct = '{
        mult: MULT_W'(s_cursor_q),
        vc: VC_W'({epoch_q, s_cursor_q[INDEX_W-1:MULT_W]}),
        pol: s_pol_q,
        seq: SEQ_W'(number_of(s_cursor_q))
    };
    sif = '{
        zero: 1'b0,
        last_b: SEQ_W'(number_of(b_next_q - index_t'(1))),
        pol: s_pol_q,
        last_d: SEQ_W'(number_of(s_next_q - index_t'(1)))
    };
    sbf = '{
        delayed: b_cursor_q[0],
        channel: CHANNEL_W'({epoch_q, b_cursor_q}),
        pol: s_pol_q,
        seq: SEQ_W'(number_of(b_cursor_q))
    };
    bc_param = sbf;
    send_kind = SEND_NONE;
    send_new = 1'b0;
    send_bc_new = 1'b0;
    word = '0;
    start_param = is_fct(s_cursor_q) ? 16'(sfct) : 16'(sdf);
    if (s_align_due_q) begin
      send_kind = SEND_ALIGN;
      word = cw_word(CW_ALIGN, 16'(1 << ABORT_BIT));
    end else if (b_open_q && b_position_q == 2'd2) begin
      send_kind = SEND_BC_END;
      word = cw_word(CW_END, bad_crc ? ~b_crc_q : b_crc_q);
    end else if (b_open_q) begin
      send_kind = SEND_BC_PAYLOAD;
      word = '{k: '0, data: bc_stamp(b_cursor_q, b_position_q[0])};
    end else if (EXTENDED && broadcast_request && bc_room && (b_cursor_q != b_next_q
        || b_next_q - b_base_q < index_t'(CFG.b_window))) begin
      send_kind = SEND_BC_START;
      send_bc_new = b_cursor_q == b_next_q;
      word = cw_word(CW_SBF, bc_param);
    end else if (s_in_frame_q && s_position_q != frame_len(s_cursor_q)) begin
      send_kind = SEND_PAYLOAD;
      word = '{k: '0, data: stamp(s_cursor_q, s_position_q[0])};
    end else if (s_in_frame_q || s_idle_open_q) begin
      send_kind = SEND_END;
      word = cw_word(CW_END, bad_crc ? ~s_crc_q : s_crc_q);
    end else if (s_cursor_q != s_next_q) begin
      send_kind = SEND_START;
      word = cw_word(is_fct(s_cursor_q) ? CW_SFCT : CW_SDF, start_param);
    end else if (new_frame_request && s_next_q - s_base_q < index_t'(CFG.d_window)) begin
      send_kind = SEND_START;
      send_new = 1'b1;
      word = cw_word(is_fct(s_cursor_q) ? CW_SFCT : CW_SDF, start_param);
    end else if (idle_frame_request && b_cursor_q == b_next_q) begin
      send_kind = SEND_IDLE;
      start_param = sif;
      word = cw_word(CW_SIF, sif);
    end
  end

  // A broadcast may open between frames or inside a data or FCT frame, never inside an idle frame.
  assign bc_room = !s_idle_open_q;

  assign control_now = EXTENDED && control_request;

  // An FCT frame is never aborted, so it can stay open across a NACK and hold broadcasts of
  // the new polarity. A data frame may be held the same way, which the receiver allows.
  logic frame_holds;
  assign frame_holds = EXTENDED && hold_request && s_in_frame_q && !b_open_q;
  assign sent = send_request && send_kind != SEND_NONE && !control_now && !nack_flips
      && !rewind_request && !dll_reset;

  // RECEIVED CONTROL WORDS
  // An ACK, NACK or FULL of the other direction may take the place of any word, with a free
  // parameter and a free CRC-8. The harness checks the CRC-8 with its own copy of the rule.
  function automatic logic [7:0] crc8_reference(input logic [15:0] value);
    logic [7:0] remainder;
    remainder = 8'hFF;
    for (int i = 15; i >= 0; i--) begin
      remainder = {remainder[6:0], 1'b0} ^ ((remainder[7] ^ value[i]) ? 8'h07 : 8'h00);
    end
    return remainder;
  endfunction

  sdl_cw_e         control_type;
  logic      [7:0] control_low;  // parameter bits 7 to 0
  sdl_word_t       control_word;
  logic            control_crc_ok;

  always_comb begin
    unique case (control_kind)
      2'd1: control_type = CW_NACK;
      2'd2: control_type = CW_FULL;
      default: control_type = CW_ACK;
    endcase
  end

  // numbers above the harness width are zero, as on the line
  assign control_low = control_type == CW_FULL ? 8'h00
      : {control_param[7], 7'(control_param[SEQ_BITS-1:0])};
  assign control_word = cw_word(control_type, {control_crc, control_low});
  assign control_crc_ok = control_crc == crc8_reference({control_low, cw_char(control_type)});

  // LINE
  sdl_word_t [0:0] rx_words;
  logic      [0:0] rx_valid;
  logic      [0:0] rx_err;
  logic            link_up_line;

  assign rx_words[0] = control_now ? control_word : word;
  // With broadcasts the line loses no word and shows faults as error words only. An SBF and an
  // SDF with equal parameter fields start the same CRC-16, so a silently lost SBF, or lost
  // broadcast words, would let the payload of one frame pass as the other's. A real line
  // reports a lost word as an error word.
  assign rx_valid[0] = (sent || control_now) && (EXTENDED || !lose);
  assign rx_err[0] = corrupt;
  assign link_up_line = EXTENDED ? link_up : 1'b1;

  // UNIT UNDER TEST
  logic                     frame_accepted;
  sdl_ack_t                 ack_rx;
  sdl_nack_t                nack_rx;
  logic                     full_rx;
  sdl_ack_req_t             ack_req;
  sdl_ack_sent_t            ack_sent;
  sdl_word_t     [     0:0] rxd_words;
  logic          [     0:0] rxd_valid;
  logic          [VC_W-1:0] rxd_vc;
  sdl_bc_req_t              bc_rx;
  sdl_fct_t                 fct_rx;
  sdl_rrx_ev_t              ev;

  logic                     unused_outputs;
  logic                     bc_exit;

  assign unused_outputs = ^{frame_accepted, ack_rx, nack_rx, full_rx, bc_rx, ev};

  assign ack_sent = '{
          ack_d: ack_send_request && ack_req.d_pending,
          ack_b: EXTENDED && ack_b_send_request && ack_req.b_pending,
          nack: nack_send_request && ack_req.nack_pending
      };

  sdl_rrx #(
      .CFG(CFG)
  ) u_rrx (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_words      (rx_words),
      .rx_valid      (rx_valid),
      .rx_err        (rx_err),
      .link_up       (link_up_line),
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
      .ev            (ev)
  );

  // REVERSE CHANNEL
  // The ACK and NACK words sent back wait in one slot each. A word not delivered before the
  // next one of its kind is lost.
  logic ack_flight_q;
  seq_t ack_flight_seq_q;
  logic nack_flight_q;
  logic nack_flight_pol_q;
  seq_t nack_flight_last_q;
  logic ack_b_flight_q;
  seq_t ack_b_flight_seq_q;
  logic ack_arrives;
  logic nack_arrives;
  logic ack_b_arrives;

  assign ack_arrives   = ack_flight_q && ack_deliver;
  assign nack_arrives  = nack_flight_q && nack_deliver;
  assign ack_b_arrives = ack_b_flight_q && ack_b_deliver;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_flight_q <= 1'b0;
      ack_flight_seq_q <= '0;
      nack_flight_q <= 1'b0;
      nack_flight_pol_q <= 1'b0;
      nack_flight_last_q <= '0;
      ack_b_flight_q <= 1'b0;
      ack_b_flight_seq_q <= '0;
    end else if (dll_reset) begin
      ack_flight_q   <= 1'b0;
      nack_flight_q  <= 1'b0;
      ack_b_flight_q <= 1'b0;
    end else begin
      if (ack_sent.ack_b) begin
        ack_b_flight_q <= 1'b1;
        ack_b_flight_seq_q <= seq_t'(ack_req.b_seq);
      end else if (ack_b_arrives) begin
        ack_b_flight_q <= 1'b0;
      end
      if (ack_sent.ack_d) begin
        ack_flight_q <= 1'b1;
        ack_flight_seq_q <= seq_t'(ack_req.d_seq);
      end else if (ack_arrives) begin
        ack_flight_q <= 1'b0;
      end
      if (ack_sent.nack) begin
        nack_flight_q <= 1'b1;
        nack_flight_pol_q <= ack_req.nack_pol;
        nack_flight_last_q <= seq_t'(ack_req.nack_last_d);
      end else if (nack_arrives) begin
        nack_flight_q <= 1'b0;
      end
    end
  end

  // cumulative release, a NACK's number winning over an ACK of the same cycle when later
  seq_t   base_number_before;
  seq_t   ack_distance;
  seq_t   nack_distance;
  index_t held;
  index_t base_next;

  assign base_number_before = number_of(s_base_q - index_t'(1));
  assign ack_distance = ack_flight_seq_q - base_number_before;
  assign nack_distance = nack_flight_last_q - base_number_before;
  assign held = s_next_q - s_base_q;
  assign nack_flips = nack_arrives && nack_flight_pol_q != s_pol_q && !dll_reset;

  // broadcasts are released by ACKs of space B only
  seq_t   b_number_before;
  seq_t   ack_b_distance;
  index_t b_held;
  index_t b_base_next;

  assign b_number_before = number_of(b_base_q - index_t'(1));
  assign ack_b_distance = ack_b_flight_seq_q - b_number_before;
  assign b_held = b_next_q - b_base_q;
  assign b_base_next = ack_b_arrives && ack_b_distance != '0 && index_t'(ack_b_distance) <= b_held
      ? b_base_q + index_t'(ack_b_distance) : b_base_q;

  always_comb begin
    base_next = s_base_q;
    if (ack_arrives && ack_distance != '0 && index_t'(ack_distance) <= held) begin
      base_next = s_base_q + index_t'(ack_distance);
    end
    if (nack_flips && nack_distance != '0 && index_t'(nack_distance) <= held
        && (!ack_arrives || nack_distance > ack_distance || index_t'(ack_distance) > held)) begin
      base_next = s_base_q + index_t'(nack_distance);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_pol_q <= 1'b0;
      s_base_q <= '0;
      s_next_q <= '0;
      s_cursor_q <= '0;
      s_in_frame_q <= 1'b0;
      s_position_q <= '0;
      s_idle_open_q <= 1'b0;
      s_align_due_q <= 1'b0;
      s_held_q <= 1'b0;
      s_frame_pol_q <= 1'b0;
      s_crc_q <= '0;
    end else if (dll_reset) begin
      s_pol_q <= 1'b0;
      s_base_q <= '0;
      s_next_q <= '0;
      s_cursor_q <= '0;
      s_in_frame_q <= 1'b0;
      s_idle_open_q <= 1'b0;
      s_align_due_q <= 1'b0;
      s_held_q <= 1'b0;
    end else if (nack_flips) begin
      s_base_q <= base_next;
      s_pol_q  <= nack_flight_pol_q;
      if (frame_holds) begin
        s_held_q <= 1'b1;
      end else begin
        s_cursor_q <= base_next;
        s_in_frame_q <= 1'b0;
        s_idle_open_q <= 1'b0;
        s_align_due_q <= 1'b1;
        s_held_q <= 1'b0;
      end
    end else if (rewind_request) begin
      s_base_q <= base_next;
      s_cursor_q <= base_next;
      s_in_frame_q <= 1'b0;
      s_idle_open_q <= 1'b0;
      s_align_due_q <= 1'b1;
      s_held_q <= 1'b0;
    end else begin
      s_base_q <= base_next;
      // frames released meanwhile are skipped once the frame on its way has ended
      if (!s_in_frame_q && base_next - s_cursor_q <= held) begin
        s_cursor_q <= base_next;
      end
      if (sent) begin
        unique case (send_kind)
          SEND_ALIGN: s_align_due_q <= 1'b0;
          SEND_START: begin
            s_in_frame_q <= 1'b1;
            s_frame_pol_q <= s_pol_q;
            s_position_q <= '0;
            s_crc_q <= crc16_bits16(CRC16_INIT, start_param);
            if (send_new) begin
              s_next_q <= s_next_q + index_t'(1);
            end
          end
          SEND_PAYLOAD: begin
            s_position_q <= s_position_q + 2'd1;
            s_crc_q <= crc16_word(s_crc_q, word);
          end
          SEND_END: begin
            s_idle_open_q <= 1'b0;
            if (s_in_frame_q) begin
              s_in_frame_q <= 1'b0;
              s_cursor_q   <= s_cursor_q + index_t'(1);
            end
            if (s_held_q) begin
              s_held_q <= 1'b0;
              s_cursor_q <= base_next;
              s_align_due_q <= 1'b1;
            end
          end
          SEND_IDLE: begin
            s_idle_open_q <= 1'b1;
            s_crc_q <= crc16_bits16(CRC16_INIT, start_param);
          end
          default: ;
        endcase
      end
    end
  end

  // A NACK of the other polarity or a rewind resends every broadcast not acknowledged. Without
  // broadcasts the numbers are constants, so the CI proofs keep their size.
  if (EXTENDED) begin : g_broadcast_sender
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_base_q <= '0;
        b_next_q <= '0;
        b_cursor_q <= '0;
        b_open_q <= 1'b0;
        b_position_q <= '0;
        b_crc_q <= '0;
      end else if (dll_reset) begin
        b_base_q   <= '0;
        b_next_q   <= '0;
        b_cursor_q <= '0;
        b_open_q   <= 1'b0;
      end else if (nack_flips || rewind_request) begin
        b_base_q   <= b_base_next;
        b_cursor_q <= b_base_next;
        b_open_q   <= 1'b0;
      end else begin
        b_base_q <= b_base_next;
        if (!b_open_q && !(sent && send_kind == SEND_BC_START)
            && b_base_next - b_cursor_q <= b_held) begin
          b_cursor_q <= b_base_next;
        end
        if (sent) begin
          unique case (send_kind)
            SEND_BC_START: begin
              b_open_q <= 1'b1;
              b_position_q <= '0;
              b_crc_q <= crc16_bits16(CRC16_INIT, bc_param);
              if (send_bc_new) begin
                b_next_q <= b_next_q + index_t'(1);
              end
            end
            SEND_BC_PAYLOAD: begin
              b_position_q <= b_position_q + 2'd1;
              b_crc_q <= crc16_word(b_crc_q, word);
            end
            SEND_BC_END: begin
              b_open_q   <= 1'b0;
              b_cursor_q <= b_cursor_q + index_t'(1);
            end
            default: ;
          endcase
        end
      end
    end
  end else begin : g_no_broadcast_sender
    assign b_base_q = '0;
    assign b_next_q = '0;
    assign b_cursor_q = '0;
    assign b_open_q = 1'b0;
    assign b_position_q = '0;
    assign b_crc_q = '0;
  end

  // DELIVERY CHECK
  // Data words and FCTs each leave in frame order from frame 0 of the link, each frame
  // whole and once.
  function automatic index_t next_of_kind(input index_t index, input logic fct);
    index_t next;
    next = index;
    for (int k = 3; k >= 0; k--) begin
      if (is_fct(index + index_t'(k)) == fct) begin
        next = index + index_t'(k);
      end
    end
    return next;
  endfunction

  index_t d_index_q;  // no data frame before this one is still due
  logic   d_position_q;
  index_t d_expected;
  logic   delivery_ok;
  index_t f_index_q;  // no FCT frame before this one is still due
  index_t f_expected;
  logic   fct_ok;

  assign d_expected = next_of_kind(d_index_q, 1'b0);
  assign delivery_ok = fct_pattern_q != '1 && rxd_vc == '0
      && rxd_words[0] == sdl_word_t'({4'b0000, stamp(
      d_expected, d_position_q
  )});
  assign f_expected = next_of_kind(f_index_q, 1'b1);
  assign fct_ok = fct_pattern_q != '0 && fct_rx.mult == MULT_W'(f_expected)
      && fct_rx.vc == VC_W'({epoch_q, f_expected[INDEX_W-1:MULT_W]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_index_q <= '0;
      d_position_q <= 1'b0;
      f_index_q <= '0;
    end else if (dll_reset) begin
      d_index_q <= '0;
      d_position_q <= 1'b0;
      f_index_q <= '0;
    end else begin
      if (rxd_valid[0]) begin
        if (32'(d_position_q) + 1 == 32'(frame_len(d_expected))) begin
          d_index_q <= d_expected + index_t'(1);
          d_position_q <= 1'b0;
        end else begin
          d_position_q <= 1'b1;
        end
      end
      if (fct_rx.valid) begin
        f_index_q <= f_expected + index_t'(1);
      end
    end
  end

  // BROADCAST DELIVERY
  // Broadcasts leave in the order of their numbers, from broadcast 0 of the link, each once.
  // The receive FIFO of the port is a count, and an exit comes only while it holds one. The
  // B number offered for an ACK is the number of the last broadcast that left the FIFO.
  index_t        b_index_q;
  index_t        b_exits_q;
  logic          b_ack_ok;
  logic   [63:0] bc_expected_data;
  logic          bc_ok;
  logic   [ 2:0] bc_fifo_q;

  assign bc_expected_data[31:0] = bc_stamp(b_index_q, 1'b0);
  assign bc_expected_data[63:32] = bc_stamp(b_index_q, 1'b1);
  assign bc_ok = bc_rx.channel == CHANNEL_W'({epoch_q, b_index_q}) && bc_rx.delayed == b_index_q[0]
      && bc_rx.data == bc_expected_data;
  assign b_ack_ok = ack_req.b_seq == SEQ_W'(number_of(b_exits_q - index_t'(1)));
  assign bc_exit = EXTENDED && bc_exit_request && bc_fifo_q != '0 && !dll_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_index_q <= '0;
      b_exits_q <= '0;
      bc_fifo_q <= '0;
    end else if (dll_reset) begin
      b_index_q <= '0;
      b_exits_q <= '0;
      bc_fifo_q <= '0;
    end else begin
      if (bc_rx.valid) begin
        b_index_q <= b_index_q + index_t'(1);
      end
      if (bc_exit) begin
        b_exits_q <= b_exits_q + index_t'(1);
      end
      bc_fifo_q <= bc_fifo_q + 3'(bc_rx.valid) - 3'(bc_exit);
    end
  end

  // CONTROL WORDS PASSED ON
  // A good ACK, NACK or FULL comes out one cycle after it arrived, and a bad CRC-8 is an error.
  // A good FULL makes both ACKs due from two cycles on, until an ACK of that space is sent.
  logic      control_seen;
  logic      control_good;
  sdl_ack_t  ack_expected_q;
  sdl_nack_t nack_expected_q;
  logic      full_expected_q;
  logic      crc8_error_q1;
  logic      crc8_error_q2;
  logic      full_owed_d_q;
  logic      full_owed_b_q;

  assign control_seen = control_now && rx_valid[0] && !rx_err[0];
  assign control_good = control_seen && control_crc_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_expected_q  <= '0;
      nack_expected_q <= '0;
      full_expected_q <= 1'b0;
      crc8_error_q1   <= 1'b0;
      crc8_error_q2   <= 1'b0;
      full_owed_d_q   <= 1'b0;
      full_owed_b_q   <= 1'b0;
    end else begin
      ack_expected_q <= '{
          valid: control_good && control_type == CW_ACK,
          space: control_low[7],
          seq: control_low[SEQ_W-1:0]
      };
      nack_expected_q <= '{
          valid: control_good && control_type == CW_NACK,
          pol: control_low[7],
          last_d: control_low[SEQ_W-1:0]
      };
      full_expected_q <= control_good && control_type == CW_FULL;
      crc8_error_q1 <= control_seen && !control_crc_ok;
      crc8_error_q2 <= crc8_error_q1 && !dll_reset;
      if (full_expected_q && !dll_reset) begin
        full_owed_d_q <= 1'b1;
        full_owed_b_q <= 1'b1;
      end else begin
        if (dll_reset || ack_sent.ack_d) begin
          full_owed_d_q <= 1'b0;
        end
        if (dll_reset || ack_sent.ack_b) begin
          full_owed_b_q <= 1'b0;
        end
      end
    end
  end

  logic ack_rx_ok;
  logic nack_rx_ok;
  logic full_ok;

  assign ack_rx_ok = ack_rx.valid == ack_expected_q.valid
      && (!ack_rx.valid || ack_rx == ack_expected_q);
  assign nack_rx_ok = nack_rx.valid == nack_expected_q.valid
      && (!nack_rx.valid || nack_rx == nack_expected_q);
  assign full_ok = (!full_owed_d_q || ack_req.d_pending) && (!full_owed_b_q || ack_req.b_pending);

  // LINK DOWN
  // A fall of link_up closes the open frames without an error. An END that follows before any
  // start word therefore finds no frame open, and nothing is accepted. It is a framing error,
  // unless a stale polarity is held, which drops it without one.
  logic link_up_q;
  logic link_fall;
  logic start_on_line;
  logic end_on_line;
  logic cut_q;
  logic cut_end;
  logic cut_end_q1;
  logic cut_end_q2;
  logic cut_stale_q2;  // a stale polarity was held at that END
  logic fall_quiet_q1;
  logic fall_quiet_q2;
  logic cut_ok;
  logic fall_quiet_ok;

  assign link_fall = link_up_q && !link_up_line;
  assign start_on_line = sent && rx_valid[0] && !rx_err[0]
      && (send_kind inside {SEND_START, SEND_IDLE, SEND_BC_START});
  assign end_on_line = sent && rx_valid[0] && !rx_err[0]
      && (send_kind inside {SEND_END, SEND_BC_END});
  assign cut_end = end_on_line && (cut_q || link_fall);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      cut_q <= 1'b0;
      cut_end_q1 <= 1'b0;
      cut_end_q2 <= 1'b0;
      cut_stale_q2 <= 1'b0;
      fall_quiet_q1 <= 1'b0;
      fall_quiet_q2 <= 1'b0;
    end else begin
      link_up_q <= link_up_line;
      cut_q <= (cut_q || link_fall) && !start_on_line;
      cut_end_q1 <= cut_end;
      cut_end_q2 <= cut_end_q1 && !dll_reset;
      cut_stale_q2 <= u_rrx.u_seq.state_q.stale != '0;
      fall_quiet_q1 <= link_fall && !rx_valid[0] && !link_restart && !dll_reset;
      fall_quiet_q2 <= fall_quiet_q1 && !dll_reset;
    end
  end

  assign cut_ok = (ev.ev_frame_err != '0) != cut_stale_q2 && ev.ev_frame_ok == '0;
  assign fall_quiet_ok = ev.ev_crc_err == '0 && ev.ev_seq_err == '0 && ev.ev_frame_err == '0
      && ev.ev_code_err == '0 && ev.ev_episode == '0;

  // NACK TIME
  // An error word that finds no retry episode under way asks for a NACK two cycles after it
  // reached sdl_rrx, so the transmit side can load it in the third.
  logic error_word_q1;
  logic error_word_q2;
  logic quiet_q1;  // no episode under way when the error word reached the sequence check
  logic episode_now;

  assign episode_now = u_rrx.u_seq.state_q.episode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_word_q1 <= 1'b0;
      error_word_q2 <= 1'b0;
      quiet_q1 <= 1'b0;
    end else begin
      error_word_q1 <= rx_valid[0] && rx_err[0];
      error_word_q2 <= error_word_q1 && !dll_reset;
      quiet_q1 <= !episode_now;
    end
  end

  logic nack_check;
  logic crc8_nack_check;
  assign nack_check = error_word_q2 && quiet_q1;
  assign crc8_nack_check = crc8_error_q2 && quiet_q1;

  // CASES REACHED
  logic nack_seen_q;
  logic reset_seen_q;
  logic fall_seen_q;
  logic nested_control_q;  // the open data frame has a control word nested
  logic nested_bc_q;  // the open data or FCT frame has a broadcast nested
  logic nested_control_end_q1;
  logic nested_control_end_q2;
  logic nested_bc_end_q1;
  logic nested_bc_end_q2;
  logic nested_fct_bc_end_q1;
  logic nested_fct_bc_end_q2;
  logic data_open;
  logic data_end_on_line;
  logic fct_end_on_line;

  assign data_open = s_in_frame_q && !is_fct(s_cursor_q);
  assign data_end_on_line = end_on_line && send_kind == SEND_END && data_open;
  assign fct_end_on_line = end_on_line && send_kind == SEND_END && s_in_frame_q && !data_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nack_seen_q <= 1'b0;
      reset_seen_q <= 1'b0;
      fall_seen_q <= 1'b0;
      nested_control_q <= 1'b0;
      nested_bc_q <= 1'b0;
      nested_control_end_q1 <= 1'b0;
      nested_control_end_q2 <= 1'b0;
      nested_bc_end_q1 <= 1'b0;
      nested_bc_end_q2 <= 1'b0;
      nested_fct_bc_end_q1 <= 1'b0;
      nested_fct_bc_end_q2 <= 1'b0;
    end else begin
      if (nack_flips) begin
        nack_seen_q <= 1'b1;
      end
      if (dll_reset) begin
        reset_seen_q <= 1'b1;
      end
      if (link_fall) begin
        fall_seen_q <= 1'b1;
      end
      if (sent && send_kind == SEND_START) begin
        nested_control_q <= 1'b0;
        nested_bc_q <= 1'b0;
      end else begin
        if (data_open && control_good) begin
          nested_control_q <= 1'b1;
        end
        if (s_in_frame_q && sent && send_kind == SEND_BC_START) begin
          nested_bc_q <= 1'b1;
        end
      end
      nested_control_end_q1 <= data_end_on_line && nested_control_q;
      nested_control_end_q2 <= nested_control_end_q1;
      nested_bc_end_q1 <= data_end_on_line && nested_bc_q;
      nested_bc_end_q2 <= nested_bc_end_q1;
      nested_fct_bc_end_q1 <= fct_end_on_line && nested_bc_q;
      nested_fct_bc_end_q2 <= nested_fct_bc_end_q1;
    end
  end

  // HELD FRAME
  // A clean END of a frame held across a NACK counts no error and starts no episode. The
  // frame may hold a broadcast of the new polarity that ended the episode before its END.
  logic held_end;
  logic held_end_q1;
  logic held_end_q2;
  logic held_pol_q1;  // polarity of the held frame at its END
  logic held_old_q2;  // the END found no episode and the other polarity
  logic held_ok;

  assign held_end = end_on_line && send_kind == SEND_END && s_held_q && !bad_crc
      && u_rrx.u_ident.outer_q != FRAME_NONE && !u_rrx.u_ident.bc_open_q && !link_restart
      && !link_fall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_end_q1 <= 1'b0;
      held_end_q2 <= 1'b0;
      held_pol_q1 <= 1'b0;
      held_old_q2 <= 1'b0;
    end else begin
      held_end_q1 <= held_end;
      held_end_q2 <= held_end_q1 && !dll_reset && !link_restart;
      held_pol_q1 <= s_frame_pol_q;
      held_old_q2 <= !episode_now && u_rrx.u_seq.state_q.pol != held_pol_q1;
    end
  end

  assign held_ok = ev.ev_seq_err == '0 && ev.ev_episode == '0 && ev.ev_frame_err == '0
      && ev.ev_crc_err == '0;

`ifdef FORMAL
  // PROPERTIES FOR THE PROOF
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_delivery : assert (!rxd_valid[0] || delivery_ok);
      p_fct : assert (!fct_rx.valid || fct_ok);
      p_nack_time : assert (!nack_check || ack_req.nack_pending);
      if (EXTENDED) begin
        p_ack_rx : assert (ack_rx_ok);
        p_nack_rx : assert (nack_rx_ok);
        p_full_rx : assert (full_rx == full_expected_q);
        p_full_ack : assert (full_ok);
        p_crc8_nack : assert (!crc8_nack_check || ack_req.nack_pending);
        p_broadcast : assert (!bc_rx.valid || bc_ok);
        p_b_ack : assert (b_ack_ok);
        p_cut_end : assert (!cut_end_q2 || cut_ok);
        p_fall_quiet : assert (!fall_quiet_q2 || fall_quiet_ok);
        p_held_end : assert (!held_end_q2 || held_ok);
      end
    end
  end

  // A frame numbered again after the wrap
  logic wrapped_data;
  logic wrapped_fct;
  assign wrapped_data = rxd_valid[0] && 32'(d_expected) >= 2 ** SEQ_BITS;
  assign wrapped_fct  = fct_rx.valid && 32'(f_expected) >= 2 ** SEQ_BITS;

  if (EXTENDED) begin : g_extended_covers
    always_ff @(posedge clk) begin
      c_ack_rx : cover (rst_n && ack_rx.valid);
      c_nack_rx : cover (rst_n && nack_rx.valid);
      c_full_rx : cover (rst_n && full_rx);
      c_full_ack_d : cover (rst_n && full_owed_d_q && ack_sent.ack_d);
      c_full_ack_b : cover (rst_n && full_owed_b_q && ack_sent.ack_b);
      c_crc8_nack : cover (rst_n && crc8_nack_check);
      c_control_nested : cover (rst_n && nested_control_end_q2 && ev.ev_frame_ok != '0);
      c_broadcast : cover (rst_n && bc_rx.valid);
      c_broadcast_nested : cover (rst_n && nested_bc_end_q2 && ev.ev_frame_ok != '0);
      c_broadcast_in_fct : cover (rst_n && nested_fct_bc_end_q2 && fct_rx.valid);
      c_broadcast_after_nack : cover (rst_n && bc_rx.valid && nack_seen_q);
      c_broadcast_released : cover (rst_n && b_base_next != b_base_q);
      c_b_ack_after_exit : cover (rst_n && ack_sent.ack_b && b_exits_q != '0);
      c_cut_end : cover (rst_n && cut_end_q2);
      c_fall_quiet : cover (rst_n && fall_quiet_q2);
      c_held_old_end : cover (rst_n && held_end_q2 && held_old_q2);
      c_delivery_after_fall : cover (rst_n && rxd_valid[0] && fall_seen_q);
    end
  end else if (WRAP_COVERS) begin : g_wrap_covers
    always_ff @(posedge clk) begin
      c_wrap : cover (rst_n && (wrapped_data || wrapped_fct));
    end
  end else begin : g_covers
    always_ff @(posedge clk) begin
      c_delivery : cover (rst_n && rxd_valid[0] && d_position_q);
      c_nack_time : cover (rst_n && nack_check);
      c_delivery_after_nack : cover (rst_n && rxd_valid[0] && nack_seen_q);
      c_fct : cover (rst_n && fct_rx.valid);
      c_delivery_after_fct : cover (rst_n && rxd_valid[0] && d_expected != d_index_q);
      c_delivery_after_reset : cover (rst_n && rxd_valid[0] && reset_seen_q);
    end
  end
`else
  // SIMULATION TWINS
  a_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_valid[0] |-> delivery_ok);

  a_fct :
  assert property (@(posedge clk) disable iff (!rst_n) fct_rx.valid |-> fct_ok);

  a_nack_time :
  assert property (@(posedge clk) disable iff (!rst_n) nack_check |-> ack_req.nack_pending);

  if (EXTENDED) begin : g_extended_twins
    a_ack_rx :
    assert property (@(posedge clk) disable iff (!rst_n) ack_rx_ok);

    a_nack_rx :
    assert property (@(posedge clk) disable iff (!rst_n) nack_rx_ok);

    a_full_rx :
    assert property (@(posedge clk) disable iff (!rst_n) full_rx == full_expected_q);

    a_full_ack :
    assert property (@(posedge clk) disable iff (!rst_n) full_ok);

    a_crc8_nack :
    assert property (@(posedge clk) disable iff (!rst_n) crc8_nack_check |-> ack_req.nack_pending);

    a_broadcast :
    assert property (@(posedge clk) disable iff (!rst_n) bc_rx.valid |-> bc_ok);

    a_b_ack :
    assert property (@(posedge clk) disable iff (!rst_n) b_ack_ok);

    a_cut_end :
    assert property (@(posedge clk) disable iff (!rst_n) cut_end_q2 |-> cut_ok);

    a_fall_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) fall_quiet_q2 |-> fall_quiet_ok);

    a_held_end :
    assert property (@(posedge clk) disable iff (!rst_n) held_end_q2 |-> held_ok);
  end
`endif

endmodule
