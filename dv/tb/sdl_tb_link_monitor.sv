// Passive frame decoder of one codec's transmit word stream, with frame checks and counters.
module sdl_tb_link_monitor #(
    parameter int unsigned NL = 1,
    parameter string NAME = "link"
) (
    input logic clk,
    input logic [NL-1:0] word_valid,
    input sdl_pkg::sdl_word_t [NL-1:0] word,
    input logic [NL-1:0] word_err,
    input logic [NL-1:0] tx_en,
    input bit check_enable
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;
  import sdl_tb_pkg::*;

  localparam int unsigned SEQ_MOD = 128;

  // COUNTERS
  int unsigned frames_ended = 0;  // frames closed by a good END
  time last_frame_time = 0;
  int unsigned data_new = 0;
  int unsigned data_resent = 0;
  int unsigned fct_new = 0;
  int unsigned fct_resent = 0;
  int unsigned bc_new = 0;
  int unsigned bc_resent = 0;
  int unsigned bc_delayed = 0;
  int unsigned idle_frames = 0;
  int unsigned ack_words = 0;
  int unsigned nack_words = 0;
  int unsigned full_words = 0;
  int unsigned align_columns = 0;
  int unsigned aborts = 0;
  int unsigned cc_words = 0;
  int unsigned polarity_flips = 0;
  int unsigned sequence_jumps = 0;
  int unsigned frame_faults = 0;
  longint unsigned sent_words[MAX_VCS];  // payload words of first transmissions
  longint unsigned credit_words[MAX_VCS];  // credit granted by first FCT transmissions
  longint unsigned credit_at_d[SEQ_MOD][MAX_VCS];  // credit_words after each new D number
  longint unsigned sent_bytes[MAX_VCS];  // data characters of first transmissions
  longint unsigned sent_ends[MAX_VCS];  // EOP and EEP markers of first transmissions
  int unsigned packet_words[MAX_VCS];  // words of the open packet in first transmissions
  logic [MAX_LANES-1:0] align_mask = '0;

  // FRAME STATE
  typedef enum logic [1:0] {
    OPEN_NONE,
    OPEN_DATA,
    OPEN_FCT,
    OPEN_IDLE
  } open_e;

  open_e open_kind = OPEN_NONE;
  logic [15:0] open_param = '0;
  logic [15:0] open_crc = '0;
  int unsigned open_words = 0;
  bit bc_open = 0;
  logic [15:0] bc_param = '0;
  logic [15:0] bc_crc = '0;
  int unsigned bc_words = 0;
  logic [SEQ_W-1:0] last_d = '1;
  logic [SEQ_W-1:0] last_b = '1;
  bit polarity_seen = 0;
  logic last_polarity = 1'b0;
  int unsigned idle_in_frame = 0;  // consecutive IDLE words inside an open data frame
  bit open_resent = 0;
  bit bc_open_resent = 0;
  int unsigned open_bytes = 0;
  int unsigned open_ends = 0;
  int unsigned open_tail_words = 0;  // payload words after the last packet end

  // EDGE TIMES
  // A word is seen here one edge after the lane monitor took its second half, which was
  // two edges after the first half.
  time edge_before = 0;
  time edge_before_two = 0;

  // ACKNOWLEDGMENTS SENT
  logic [SEQ_W-1:0] acked_d = '1;
  logic [SEQ_W-1:0] acked_b = '1;
  logic [SEQ_W-1:0] nack_last_d = '1;
  logic nack_polarity = 1'b0;

  // BROADCAST FIRST TRANSMISSIONS
  time bc_first_times[$];  // edge that took the first half of each new SBF

  // ABORTS
  int unsigned abort_payload_words[$];  // payload words of the data frame each abort cut
  time abort_times[$];

  // AIMED ERRORS
  // A test arms one target. The word that matches it is reported on aim_hit for one cycle,
  // registered, on the lanes that carry it.
  sdl_tb_aim_e aim_kind = AIM_NONE;
  int unsigned aim_index = 0;  // payload word from 1, for the payload kinds
  bit aim_all_lanes = 0;  // column words on every lane
  bit aim_resend_only = 0;  // only inside a resent frame
  bit aim_between_frames = 0;  // only with no frame open
  bit aim_b_after_valid = 0;  // broadcasts only with a number after aim_b_after
  logic [SEQ_W-1:0] aim_b_after = '0;
  logic [SEQ_W-1:0] hit_last_b = '0;  // last broadcast closed before the last hit
  logic [NL-1:0] aim_hit = '0;
  int unsigned aim_hits = 0;
  bit open_aimed = 0;
  bit hit_in_data_frame = 0;  // the last hit was in a data frame and not in a broadcast
  bit sdf_aimed = 0;

  // last data frame that held an aimed word, recorded at its END
  int unsigned aimed_frames = 0;
  int unsigned aimed_words = 0;
  logic [VC_W-1:0] aimed_vc = '0;
  bit aimed_new = 0;
  time aimed_end_time = 0;  // edge that took the second half of its END
  logic [15:0] aimed_end_param = '0;  // CRC field of that END
  longint unsigned aimed_bytes = 0;  // first transmission bytes of its VC up to its end
  longint unsigned aimed_ends = 0;
  int unsigned aimed_packet_words = 0;  // words of its VC's open packet after its END

  function automatic void aim(input sdl_tb_aim_e kind, input int unsigned index,
                              input bit all_lanes, input bit resend_only);
    aim_kind = kind;
    aim_index = index;
    aim_all_lanes = all_lanes;
    aim_resend_only = resend_only;
    aim_b_after_valid = 0;
    aim_between_frames = 0;
  endfunction

  // Limits a control word target to words outside every frame. Call after aim().
  function automatic void aim_outside_frames();
    aim_between_frames = 1;
  endfunction

  // Arms the target of the last hit again, for a hit that the testbench could not use.
  sdl_tb_aim_e hit_kind = AIM_NONE;

  function automatic void rearm();
    aim_kind = hit_kind;
  endfunction

  // Limits a broadcast target to numbers the far end had not accepted before an earlier hit,
  // because a resent broadcast that the far end already holds is dropped as a duplicate.
  function automatic void aim_broadcasts_after(input logic [SEQ_W-1:0] number);
    aim_b_after_valid = 1;
    aim_b_after = number;
  endfunction

  function automatic bit b_number_allowed(input logic [SEQ_W-1:0] number);
    logic [SEQ_W-1:0] distance;
    if (!aim_b_after_valid) return 1;
    distance = SEQ_W'(number - aim_b_after);
    return distance != 0 && int'(distance) < DUP_RANGE;
  endfunction

  function automatic bit aim_armed();
    return aim_kind != AIM_NONE;
  endfunction

  function automatic bit aim_matches(input sdl_word_t w);
    logic [15:0] p;
    bit resent;
    if (aim_kind == AIM_NONE) return 0;
    if (aim_between_frames && (open_kind != OPEN_NONE || bc_open)) return 0;
    p = cw_param(w.data);
    if (is_cw(w)) begin
      case (cw_of(
          w.data
      ))
        CW_SDF: return aim_kind == AIM_SDF && (!aim_resend_only || classify(p[6:0], last_d) == 1);
        CW_SFCT: return aim_kind == AIM_SFCT && (!aim_resend_only || classify(p[6:0], last_d) == 1);
        CW_SBF:
        return aim_kind == AIM_SBF && (!aim_resend_only || classify(
            p[6:0], last_b
        ) == 1) && b_number_allowed(
            p[6:0]
        );
        CW_SIF: return aim_kind == AIM_SIF;
        CW_END: begin
          if (bc_open)
            return aim_kind == AIM_BC_END && (!aim_resend_only || bc_open_resent) &&
                b_number_allowed(
                bc_param[6:0]
            );
          resent = open_resent;
          if (aim_resend_only && !resent) return 0;
          case (open_kind)
            OPEN_DATA: return aim_kind == AIM_DATA_END;
            OPEN_FCT:  return aim_kind == AIM_FCT_END;
            OPEN_IDLE: return aim_kind == AIM_IDLE_END;
            default:   return 0;
          endcase
        end
        CW_ACK: return aim_kind == AIM_ACK;
        CW_NACK: return aim_kind == AIM_NACK;
        CW_FULL: return aim_kind == AIM_FULL;
        CW_CC: return aim_kind == AIM_CC;
        CW_ALIGN: return aim_kind == AIM_ALIGN;
        CW_IDLE: return aim_kind == AIM_IDLE;
        default: return 0;
      endcase
    end
    if (w.k[0] && w.data[7:0] == K28_7) return 0;
    if (bc_open) begin
      return aim_kind == AIM_BC_WORD && bc_words + 1 == aim_index &&
          (!aim_resend_only || bc_open_resent) && b_number_allowed(bc_param[6:0]);
    end
    return aim_kind == AIM_DATA_WORD && open_kind == OPEN_DATA && open_words + 1 == aim_index &&
        (!aim_resend_only || open_resent);
  endfunction

  // A data frame's length is fixed at its start from words already buffered, so a long run
  // of IDLE words inside it means the transmitter has stalled.
  localparam int unsigned STALL_WORDS = 2000;

  initial begin
    foreach (credit_at_d[n, v]) credit_at_d[n][v] = 0;
    foreach (sent_words[v]) begin
      sent_words[v] = 0;
      credit_words[v] = 0;
      sent_bytes[v] = 0;
      sent_ends[v] = 0;
      packet_words[v] = 0;
    end
  end

  function automatic void fault(input string message);
    frame_faults++;
    if (check_enable) tb_error($sformatf("%s: %s", NAME, message));
  endfunction

  // After a core reset of either end both sequence spaces and all credit start over. The
  // point is taken from this end's own stream, at the first frame numbered 0 with polarity
  // 0 in a space (or an idle frame naming 127 for both) once every lane has left Active,
  // because the end that was not reset keeps its old numbers until its link goes down.
  bit restart_pending_d = 0;
  bit restart_pending_b = 0;
  bit restart_armed = 0;
  logic [NL-1:0] lane_down = '0;
  int unsigned restarts = 0;

  function automatic void expect_restart();
    restart_pending_d = 1;
    restart_pending_b = 1;
    restart_armed = 0;
  endfunction

  function automatic bit restart_pending();
    return restart_pending_d || restart_pending_b;
  endfunction

  function automatic void restart_d();
    restart_pending_d = 0;
    restarts++;
    last_d = '1;
    polarity_seen = 0;
    foreach (credit_at_d[n, v]) credit_at_d[n][v] = 0;
    foreach (sent_words[v]) begin
      sent_words[v] = 0;
      credit_words[v] = 0;
      sent_bytes[v] = 0;
      sent_ends[v] = 0;
      packet_words[v] = 0;
    end
  endfunction

  function automatic void restart_b();
    restart_pending_b = 0;
    last_b = '1;
  endfunction

  bit retry_trace = 0;

  initial retry_trace = $test$plusargs("RETRY_TRACE");

  function automatic void trace(input string message);
    if (retry_trace) $display("[%0d ns] %s: %s", $time / 1000, NAME, message);
  endfunction

  function automatic void note_polarity(input logic polarity);
    if (polarity_seen && polarity != last_polarity) begin
      polarity_flips++;
      trace($sformatf("polarity %0d", polarity));
    end
    polarity_seen = 1;
    last_polarity = polarity;
  endfunction

  // 0 new, 1 resend within the duplicate range, 2 anything else
  function automatic int classify(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] last);
    logic [SEQ_W-1:0] behind;
    if (seq == SEQ_W'(last + 1)) return 0;
    behind = SEQ_W'(last - seq);
    if (int'(behind) < DUP_RANGE) return 1;
    return 2;
  endfunction

  function automatic void close_data_frame(input logic [15:0] crc_seen);
    int kind;
    logic [SEQ_W-1:0] seq;
    logic [VC_W-1:0] vc;
    logic [MULT_W-1:0] mult;
    if (crc_seen != open_crc) begin
      fault($sformatf(
            "END CRC %04x, expected %04x (start p %04x, %0d words)",
            crc_seen,
            open_crc,
            open_param,
            open_words
            ));
      open_kind = OPEN_NONE;
      return;
    end
    frames_ended++;
    last_frame_time = $time;
    seq = open_param[SEQ_W-1:0];
    vc = open_param[10:8];
    if (open_kind == OPEN_IDLE && restart_armed) begin
      if (restart_pending_d && open_param == 16'h7F7F) restart_d();
      if (restart_pending_b && open_param == 16'h7F7F) restart_b();
    end else if (restart_armed && restart_pending_d && seq == 0 && !open_param[7]) begin
      restart_d();
    end
    case (open_kind)
      OPEN_DATA: begin
        note_polarity(open_param[7]);
        if (open_words == 0 || open_words > MAX_FRAME_WORDS) begin
          fault($sformatf("data frame of %0d payload words", open_words));
        end
        if (open_param[15:11] != 0)
          fault($sformatf("SDF p %04x has nonzero spare bits", open_param));
        kind = classify(seq, last_d);
        trace($sformatf("data END %0d, %s", seq, kind == 0 ? "new" : kind == 1 ? "again" : "jump"));
        if (kind == 0) begin
          last_d = seq;
          data_new++;
          sent_words[vc] += longint'(open_words);
          sent_bytes[vc] += longint'(open_bytes);
          sent_ends[vc] += longint'(open_ends);
          if (open_ends != 0) packet_words[vc] = open_tail_words;
          else packet_words[vc] += open_tail_words;
        end else if (kind == 1) begin
          data_resent++;
        end else begin
          sequence_jumps++;
          last_d = seq;
        end
        if (open_aimed) begin
          aimed_frames++;
          aimed_words = open_words;
          aimed_vc = vc;
          aimed_new = kind == 0;
          aimed_end_time = edge_before;
          aimed_end_param = crc_seen;
          aimed_bytes = sent_bytes[vc];
          aimed_ends = sent_ends[vc];
          aimed_packet_words = packet_words[vc];
        end
      end
      OPEN_FCT: begin
        note_polarity(open_param[7]);
        mult = open_param[15:11];
        if (open_words != 0) fault("FCT frame with payload");
        if (mult == 0) fault("FCT with multiplier 0");
        kind = classify(seq, last_d);
        trace($sformatf("FCT END %0d, %s", seq, kind == 0 ? "new" : kind == 1 ? "again" : "jump"));
        if (kind == 0) begin
          last_d = seq;
          fct_new++;
          credit_words[vc] += FCT_UNIT_WORDS * mult;
        end else if (kind == 1) begin
          fct_resent++;
        end else begin
          sequence_jumps++;
          last_d = seq;
        end
      end
      OPEN_IDLE: begin
        note_polarity(open_param[7]);
        idle_frames++;
        if (open_words != 0) fault("idle frame with payload");
        if (open_param[SEQ_W-1:0] != last_d || open_param[14:8] != last_b) begin
          if (check_enable && sequence_jumps == 0) begin
            fault($sformatf(
                  "SIF names last D %0d and B %0d, monitor saw %0d and %0d",
                  open_param[SEQ_W-1:0],
                  open_param[14:8],
                  last_d,
                  last_b
                  ));
          end
        end
      end
      default: ;
    endcase
    if (open_kind inside {OPEN_DATA, OPEN_FCT} && kind != 1)
      foreach (credit_words[v]) credit_at_d[seq][v] = credit_words[v];
    open_kind = OPEN_NONE;
  endfunction

  function automatic void close_bc_frame(input logic [15:0] crc_seen);
    int kind;
    logic [SEQ_W-1:0] seq;
    bc_open = 0;
    if (crc_seen != bc_crc) begin
      fault($sformatf("broadcast END CRC %04x, expected %04x", crc_seen, bc_crc));
      return;
    end
    if (bc_words != BC_BYTES / 4) fault($sformatf("broadcast frame of %0d words", bc_words));
    frames_ended++;
    last_frame_time = $time;
    note_polarity(bc_param[7]);
    if (bc_param[15]) bc_delayed++;
    seq = bc_param[SEQ_W-1:0];
    if (restart_armed && restart_pending_b && seq == 0 && !bc_param[7]) restart_b();
    kind = classify(seq, last_b);
    if (kind == 0) begin
      last_b = seq;
      bc_new++;
    end else if (kind == 1) begin
      bc_resent++;
    end else begin
      sequence_jumps++;
      last_b = seq;
    end
  endfunction

  function automatic void link_word(input sdl_word_t w);
    logic [15:0] p;
    p = cw_param(w.data);
    if (w.k[0] && w.data[7:0] == K28_7) begin
      if (!cw_known(w.data[15:8]) || w.k[3:1] != 0) begin
        fault($sformatf("malformed control word %x", w));
        return;
      end
      case (cw_of(
          w.data
      ))
        CW_SDF, CW_SFCT, CW_SIF: begin
          if (open_kind != OPEN_NONE) begin
            fault($sformatf(
                  "start word %x inside an open frame (start p %04x, %0d payload words)",
                  w.data,
                  open_param,
                  open_words
                  ));
          end
          if (bc_open) fault("start word inside a broadcast frame");
          open_kind = cw_of(w.data) == CW_SDF ? OPEN_DATA :
              cw_of(w.data) == CW_SFCT ? OPEN_FCT : OPEN_IDLE;
          open_param = p;
          open_crc = frame_crc_bits(16'hFFFF, 36'(p), 16);
          open_words = 0;
          open_bytes = 0;
          open_ends = 0;
          open_tail_words = 0;
          open_aimed = sdf_aimed && open_kind == OPEN_DATA;
          sdf_aimed = 0;
          open_resent = open_kind != OPEN_IDLE && classify(p[SEQ_W-1:0], last_d) == 1;
        end
        CW_SBF: begin
          if (bc_open) fault("SBF inside a broadcast frame");
          if (open_kind == OPEN_IDLE) fault("broadcast nested in an idle frame");
          if (open_kind == OPEN_FCT) fault("broadcast nested in an FCT frame");
          bc_open = 1;
          bc_param = p;
          bc_crc = frame_crc_bits(16'hFFFF, 36'(p), 16);
          bc_words = 0;
          bc_open_resent = classify(p[SEQ_W-1:0], last_b) == 1;
          if (classify(p[SEQ_W-1:0], last_b) == 0) bc_first_times.push_back(edge_before_two);
        end
        CW_END: begin
          if (bc_open) close_bc_frame(p);
          else if (open_kind != OPEN_NONE) close_data_frame(p);
          else fault("END with no frame open");
        end
        CW_ACK: begin
          ack_words++;
          if (!cw_crc8_ok_tb(w)) fault($sformatf("ACK CRC-8 wrong %x", w.data));
          else if (p[7]) acked_b = p[SEQ_W-1:0];
          else acked_d = p[SEQ_W-1:0];
        end
        CW_NACK: begin
          nack_words++;
          if (!cw_crc8_ok_tb(w)) begin
            fault($sformatf("NACK CRC-8 wrong %x", w.data));
          end else begin
            nack_last_d   = p[SEQ_W-1:0];
            nack_polarity = p[7];
            trace($sformatf("NACK polarity %0d last D %0d", p[7], p[SEQ_W-1:0]));
          end
        end
        CW_FULL: begin
          full_words++;
          if (!cw_crc8_ok_tb(w)) fault($sformatf("FULL CRC-8 wrong %x", w.data));
          if (p[7:0] != 0) fault("FULL with nonzero parameter");
        end
        default: ;
      endcase
    end else begin
      if (bc_open) begin
        bc_crc = frame_crc_bits(bc_crc, {w.k, w.data}, 36);
        bc_words++;
      end else if (open_kind == OPEN_DATA) begin
        open_crc = frame_crc_bits(open_crc, {w.k, w.data}, 36);
        open_words++;
        open_tail_words++;
        for (int i = 0; i < 4; i++) begin
          if (!w.k[i]) begin
            open_bytes++;
          end else if (w.data[8*i+:8] == K_EOP || w.data[8*i+:8] == K_EEP) begin
            open_ends++;
            open_tail_words = 0;
          end
        end
      end else if (open_kind != OPEN_NONE) begin
        open_words++;
        open_crc = frame_crc_bits(open_crc, {w.k, w.data}, 36);
      end else begin
        fault($sformatf("data word %x outside a frame", w));
      end
    end
  endfunction

  function automatic bit is_cw_kind(input sdl_word_t w, input sdl_cw_e kind);
    return is_cw(w) && cw_of(w.data) == kind;
  endfunction

  function automatic bit cw_crc8_ok_tb(input sdl_word_t w);
    return word_crc8(w.data[23:8]) == w.data[31:24];
  endfunction

  function automatic string summary();
    return $sformatf(
        {
          "frames %0d, data %0d new %0d resent, fct %0d new %0d resent, ",
          "broadcast %0d new %0d resent %0d delayed, idle %0d, ack %0d, nack %0d, ",
          "full %0d, align %0d, abort %0d, polarity flips %0d, sequence jumps %0d, ",
          "lanes stopped in a frame %0d"
        },
        frames_ended,
        data_new,
        data_resent,
        fct_new,
        fct_resent,
        bc_new,
        bc_resent,
        bc_delayed,
        idle_frames,
        ack_words,
        nack_words,
        full_words,
        align_columns,
        aborts,
        polarity_flips,
        sequence_jumps,
        lane_losses
    );
  endfunction

  // LANE LOSS
  // Lanes that carried link words in the last column and stop while a frame is open are
  // counted. The abort ALIGN in their place closes the frame.
  logic [NL-1:0] carrying = '0;  // lanes with a link word in the last column
  int unsigned lane_losses = 0;

  function automatic bit lane_layer_word(input sdl_word_t w);
    if (!is_cw(w)) return 0;
    case (cw_of(
        w.data
    ))
      CW_INIT1, CW_INIT2, CW_INIT3, CW_LOS, CW_STANDBY: return 1;
      default: return 0;
    endcase
  endfunction

  // NACK SPACING
  // Words are counted on the lanes of the current transmit mask as they leave the codec,
  // lane layer words left out. Two NACK words must have at least NACK_SPACING words between
  // them. The count starts over when every lane has left the link or the transmitter stops.
  localparam int unsigned NACK_SPACING = 16;
  localparam int unsigned NEAR_MASK_WORDS = 2 * NACK_SPACING;
  longint unsigned stream_words = 0;
  bit nack_seen = 0;
  longint unsigned last_nack_word = 0;
  bit mask_change_near = 0;  // a mask change close after the last NACK word
  int unsigned nack_repeats = 0;  // NACK words with an earlier one to measure from
  longint unsigned nack_spacing_min = '1;
  int unsigned nack_spacing_faults = 0;
  int unsigned nack_across_mask = 0;  // NACK pairs with a mask change close after the first

  function automatic void stream_word(input int unsigned lane, input sdl_word_t w, input logic err);
    longint unsigned between;
    bit new_mask;
    if (align_mask[NL-1:0] != '0 && !align_mask[lane]) return;
    stream_words++;
    if (err || !is_cw(w)) return;
    new_mask = is_cw_kind(w, CW_ALIGN) && align_columns > 0 && w.data[16+:NL] != align_mask[NL-1:0];
    if (new_mask && nack_seen && stream_words - last_nack_word <= NEAR_MASK_WORDS)
      mask_change_near = 1;
    if (!is_cw_kind(w, CW_NACK)) return;
    if (nack_seen) begin
      between = stream_words - last_nack_word - 1;
      nack_repeats++;
      if (between < nack_spacing_min) nack_spacing_min = between;
      if (mask_change_near) nack_across_mask++;
      if (between < NACK_SPACING) begin
        nack_spacing_faults++;
        fault($sformatf(
              "NACK word %0d words after the previous one%s, at least %0d required",
              between,
              mask_change_near ? string'(" across a mask change") : string'(""),
              NACK_SPACING
              ));
      end
    end
    nack_seen = 1;
    last_nack_word = stream_words;
    mask_change_near = 0;
  endfunction

  function automatic string nack_summary();
    return $sformatf(
        "%0d NACK repeats, at least %0d words apart, %0d across a mask change, %0d too close",
        nack_repeats,
        nack_repeats == 0 ? 0 : nack_spacing_min,
        nack_across_mask,
        nack_spacing_faults
    );
  endfunction

  // COLUMNS
  always @(posedge clk) begin
    bit align_seen;
    bit abort_seen;
    logic [NL-1:0] hit;
    logic [NL-1:0] column;
    logic [NL-1:0] stopped;
    align_seen = 0;
    abort_seen = 0;
    hit = '0;

    column = '0;
    for (int l = 0; l < NL; l++) begin
      if (word_valid[l] === 1'b1 && (word_err[l] || !lane_layer_word(word[l]))) column[l] = 1'b1;
    end
    for (int l = 0; l < NL; l++) begin
      if (tx_en[l] !== 1'b1) column[l] = 1'b0;
    end
    if (word_valid != '0 || tx_en == '0) begin
      stopped = carrying & ~column & align_mask[NL-1:0];
      // The multi-lane layer replaces the column of a lane that stops by the abort ALIGN,
      // so the open frames are closed by its abort flag.
      if (stopped != '0 && (open_kind != OPEN_NONE || bc_open)) begin
        lane_losses++;
        trace($sformatf("lanes %b stopped with a frame open", stopped));
      end
      carrying = column;
    end

    for (int l = 0; l < NL; l++) begin
      if (word_valid[l] === 1'b1) begin
        if (tx_en[l] === 1'b1 && (word_err[l] || !lane_layer_word(word[l])))
          stream_word(l, word[l], word_err[l]);
        if (!word_err[l] && aim_matches(word[l]) && (hit == '0 || aim_all_lanes)) begin
          hit[l] = 1'b1;
          if (is_cw_kind(word[l], CW_SDF)) sdf_aimed = 1;
          else if (open_kind == OPEN_DATA && !bc_open) open_aimed = 1;
          hit_in_data_frame = is_cw_kind(word[l], CW_SDF) || (open_kind == OPEN_DATA && !bc_open);
        end
        if (word_err[l]) begin
          open_kind = OPEN_NONE;
          bc_open   = 0;
          continue;
        end
        if (is_cw(word[l])) begin
          case (cw_of(
              word[l].data
          ))
            CW_IDLE: begin
              if (open_kind == OPEN_DATA && ++idle_in_frame == STALL_WORDS) begin
                fault($sformatf(
                      "data frame (start p %04x) stalled after %0d payload words",
                      open_param,
                      open_words
                      ));
              end
              continue;
            end
            CW_INIT1, CW_INIT2, CW_INIT3, CW_LOS, CW_STANDBY: begin
              lane_down[l] = 1'b1;
              continue;
            end
            CW_CC: begin
              cc_words++;
              continue;
            end
            CW_ALIGN: begin
              if (!cw_crc8_ok_tb(word[l])) fault($sformatf("ALIGN CRC-8 wrong %x", word[l].data));
              if (!align_seen) align_columns++;
              align_seen = 1;
              align_mask = word[l].data[16+:MAX_LANES];
              if (word[l].data[20]) abort_seen = 1;
              continue;
            end
            default: ;
          endcase
        end
        idle_in_frame = 0;
        lane_down[l]  = 1'b0;
        link_word(word[l]);
      end
    end
    if (abort_seen) begin
      aborts++;
      trace($sformatf(
            "abort, %s frame open (p %04x, %0d payload words)",
            open_kind.name(),
            open_param,
            open_kind == OPEN_DATA ? open_words : 0
            ));
      abort_payload_words.push_back(open_kind == OPEN_DATA ? open_words : 0);
      abort_times.push_back(edge_before);
      open_kind = OPEN_NONE;
      bc_open   = 0;
    end

    if (hit != '0) begin
      trace($sformatf("aimed %s hit on lanes %b", aim_kind.name(), hit));
      aim_hits++;
      hit_last_b = last_b;
      hit_kind   = aim_kind;
      aim_kind   = AIM_NONE;
    end
    aim_hit <= hit;

    for (int l = 0; l < NL; l++) if (tx_en[l] !== 1'b1) lane_down[l] = 1'b1;
    if (lane_down == '1) begin
      restart_armed = 1;
      nack_seen = 0;
    end

    // a transmitter that stops leaves its open frames unfinished
    if (tx_en == '0) begin
      nack_seen = 0;
      open_kind = OPEN_NONE;
      bc_open   = 0;
    end

    edge_before_two = edge_before;
    edge_before = $time;
  end

endmodule
