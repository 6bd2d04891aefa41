// Word channel from one end's sdl_rtx to the far end's sdl_rrx, with delay and injected faults.
module tb_dll_channel
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned NL = CFG.num_lanes
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] cycle,
    input chan_knobs_t knobs,
    input logic link_up,
    input logic mask_change,
    input logic dll_reset,
    input fault_t [MAX_FAULTS-1:0] faults,
    input logic [31:0] arm_id,

    input sdl_word_t [DP-1:0] tx_words,
    input logic [DP-1:0] tx_valid,
    output logic tx_ready,

    output sdl_word_t [DP-1:0] rx_words,
    output logic [DP-1:0] rx_valid,  // low in the cycle in which link_up falls
    output logic [DP-1:0] rx_err,
    output logic detect,  // rx_words holds the word at which the far end can see a fault

    output logic [MAX_FAULTS-1:0][15:0] fired,
    output logic [MAX_FAULTS-1:0] done,
    output logic [31:0] full_words,
    output logic [31:0] nack_words,
    output logic [31:0] ack_words,
    output logic [31:0] align_words,
    output logic [31:0] queued,
    output logic mid_frame  // a data frame with three or more payload words is open at the input
);

  typedef struct packed {
    sdl_word_t word;
    logic err;
    logic detect;
    logic [31:0] enq;
    logic [31:0] due;
  } entry_t;

  entry_t queue[$];
  logic [DP-1:0] rx_valid_q;
  logic [63:0] rng;
  bit trace = $test$plusargs("TRACE");
  logic ready_q;

  function automatic int unsigned draw(input int unsigned range);
    rng = mix64(rng);
    return (range == 0) ? 0 : int'(rng[31:0] % range);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return draw(100) < percent;
  endfunction

  assign tx_ready = ready_q & link_up & ~mask_change;
  assign rx_valid = rx_valid_q & {DP{link_up}};

  // STREAM STATE AT THE INPUT
  frame_kind_e outer;
  int unsigned outer_count;
  logic [15:0] outer_crc;
  logic bc_open;
  int unsigned bc_words;
  logic [15:0] bc_crc;
  logic detect_outer;
  logic detect_bc;
  logic [SEQ_W-1:0] last_sbf_seq;

  // FAULT STATE
  int unsigned active;
  int unsigned skip_left;
  int unsigned burst_left;
  fault_action_e burst_action;
  logic seen_align;
  logic seen_end;
  logic [31:0] armed_id;
  int unsigned fired_count[MAX_FAULTS];

  // OUTPUT CHECKS
  int unsigned gap;
  logic held;
  sdl_word_t [DP-1:0] held_words;
  logic [DP-1:0] held_valid;

  function automatic logic is_control(input sdl_word_t w);
    return w.k == 4'b0001 && w.data[7:0] == K28_7;
  endfunction

  function automatic sdl_word_t align_column_word();
    sdl_word_t w;
    logic [7:0] param_low;
    param_low = {3'b000, 1'b1, 4'((1 << NL) - 1)};
    w.k = 4'b0001;
    w.data = {ref_crc8({param_low, CW_CHAR_ALIGN}), param_low, CW_CHAR_ALIGN, K28_7};
    return w;
  endfunction

  function automatic void reset_stream();
    outer = FK_NONE;
    outer_count = 0;
    bc_open = 1'b0;
    bc_words = 0;
    detect_outer = 1'b0;
    detect_bc = 1'b0;
  endfunction

  function automatic void advance();
    active++;
    skip_left  = (active < MAX_FAULTS) ? int'(faults[active].skip) : 0;
    seen_align = 1'b0;
    seen_end   = 1'b0;
  endfunction

  // Classify one transmit stream word and check the framing and CRCs that sdl_rtx built.
  task automatic classify(input sdl_word_t w, output frame_kind_e kind, output logic [7:0] pos);
    sdl_cw_e cw;
    logic [15:0] param;
    kind  = FK_NONE;
    pos   = 8'd0;
    param = w.data[31:16];
    if (is_control(w)) begin
      if (!cw_known(w.data[15:8])) begin
        tb_error($sformatf("unknown control word %h in the transmit stream", w.data));
        return;
      end
      cw = cw_of(w.data);
      case (cw)
        CW_SDF, CW_SFCT, CW_SIF: begin
          if (outer != FK_NONE) tb_error($sformatf("start word %h inside an open frame", w.data));
          if (bc_open) tb_error($sformatf("start word %h inside a broadcast frame", w.data));
          outer = (cw == CW_SDF) ? FK_DATA : (cw == CW_SFCT) ? FK_FCT : FK_IDLE;
          outer_count = 0;
          outer_crc = ref_crc16(16'hFFFF, {20'h0, param}, 16);
          detect_outer = 1'b0;
          kind = outer;
        end
        CW_SBF: begin
          if (bc_open) tb_error("SBF inside an open broadcast frame");
          if (outer == FK_FCT || outer == FK_IDLE) tb_error("SBF inside an FCT or idle frame");
          bc_open = 1'b1;
          bc_words = 0;
          bc_crc = ref_crc16(16'hFFFF, {20'h0, param}, 16);
          last_sbf_seq = param[SEQ_W-1:0];
          detect_bc = 1'b0;
          kind = FK_BC;
        end
        CW_END: begin
          pos = POS_END;
          if (bc_open) begin
            if (bc_words != 2)
              tb_error($sformatf("broadcast frame with %0d payload words", bc_words));
            if (param != bc_crc)
              tb_error("broadcast END with a wrong CRC-16 in the transmit stream");
            bc_open = 1'b0;
            kind = FK_BC;
          end else if (outer != FK_NONE) begin
            if (outer == FK_DATA && (outer_count < 1 || outer_count > MAX_FRAME_WORDS))
              tb_error($sformatf("data frame with %0d payload words", outer_count));
            if (param != outer_crc) tb_error("END with a wrong CRC-16 in the transmit stream");
            kind  = outer;
            outer = FK_NONE;
          end else begin
            tb_error("END with no frame open in the transmit stream");
          end
        end
        CW_ACK, CW_NACK, CW_FULL, CW_ALIGN: begin
          if (ref_crc8(w.data[23:8]) != w.data[31:24])
            tb_error($sformatf("bad CRC-8 in control word %h of the transmit stream", w.data));
          kind = (cw == CW_ACK) ? FK_ACK : (cw == CW_NACK) ? FK_NACK : (cw == CW_FULL) ? FK_FULL : FK_ALIGN;
          if (cw == CW_ALIGN && w.data[20]) reset_stream();
        end
        CW_IDLE: ;
        default: tb_error($sformatf("lane control word %h in the transmit stream", w.data));
      endcase
    end else if (bc_open) begin
      bc_words++;
      if (bc_words > 2) tb_error("third payload word in a broadcast frame");
      bc_crc = ref_crc16(bc_crc, w, 36);
      kind = FK_BC;
      pos = 8'(bc_words);
    end else if (outer == FK_DATA) begin
      outer_count++;
      outer_crc = ref_crc16(outer_crc, w, 36);
      kind = FK_DATA;
      pos = 8'(outer_count);
    end else begin
      tb_error($sformatf("data word %h outside a data or broadcast frame", w.data));
    end
  endtask

  function automatic bit fault_matches(input fault_t f, input frame_kind_e kind,
                                       input logic [7:0] pos);
    if (!f.valid || kind == FK_NONE) return 0;
    if (cycle < f.from_cycle) return 0;
    if (f.to_cycle != 0 && cycle >= f.to_cycle) return 0;
    if (f.after_resend && !seen_end) return 0;
    if (f.kind == FK_ANY) return 1;
    if (f.kind == FK_START) return pos == 8'd0 && kind inside {FK_DATA, FK_BC, FK_FCT, FK_IDLE};
    if (f.kind != kind) return 0;
    if (kind inside {FK_ACK, FK_NACK, FK_FULL, FK_ALIGN}) return 1;
    return f.position == pos;
  endfunction

  // NESTED BROADCAST
  // A broadcast frame with the polarity of the start word in front of it and a number four
  // behind the last SBF sent. With at most four broadcasts unacknowledged, that number is
  // always a duplicate at the far end, so the frame is dropped there unless its place in
  // the stream is an error.
  function automatic void push_nested_bc(input logic pol, input entry_t start);
    entry_t e;
    logic [15:0] param;
    logic [15:0] crc;
    sdl_word_t w;
    e = start;
    e.err = 1'b0;
    e.detect = 1'b0;
    param = {1'b0, 7'h0, pol, SEQ_W'(last_sbf_seq - SEQ_W'(4))};
    crc = ref_crc16(16'hFFFF, {20'h0, param}, 16);
    e.word = cw_word(CW_SBF, param);
    queue.push_back(e);
    for (int i = 0; i < 2; i++) begin
      w.k = 4'h0;
      w.data = 32'hB0C0_5E00 + 32'(i);
      crc = ref_crc16(crc, w, 36);
      e.word = w;
      queue.push_back(e);
    end
    e.word = cw_word(CW_END, crc);
    queue.push_back(e);
  endfunction

  // One word into the channel, through the fault matcher.
  task automatic push_word(input sdl_word_t word_in);
    sdl_word_t w;
    frame_kind_e kind;
    logic [7:0] pos;
    logic hit;
    fault_action_e action;
    entry_t e;
    int unsigned bit_index;

    w = word_in;
    classify(w, kind, pos);
    if (kind == FK_FULL) full_words <= full_words + 1;
    if (kind == FK_NACK) nack_words <= nack_words + 1;
    if (kind == FK_ACK) ack_words <= ack_words + 1;
    if (kind == FK_ALIGN) align_words <= align_words + 1;

    // ALIGN without abort stays in the multi-lane layer
    if (kind == FK_ALIGN && !w.data[20]) return;
    if (kind == FK_ALIGN) w = align_column_word();

    hit = 1'b0;
    action = FA_FLIP;
    if (burst_left > 0) begin
      hit = 1'b1;
      action = burst_action;
      burst_left--;
    end else if (active < MAX_FAULTS && fault_matches(faults[active], kind, pos)) begin
      if (skip_left > 0) begin
        skip_left--;
      end else begin
        hit = 1'b1;
        action = faults[active].action;
        fired_count[active]++;
        burst_left   = int'(faults[active].length) - 1;
        burst_action = action;
        if (faults[active].hits != 0 && fired_count[active] == int'(faults[active].hits)) advance();
      end
    end

    if (kind == FK_ALIGN) seen_align = 1'b1;
    if (seen_align && pos == POS_END) seen_end = 1'b1;

    e.word = w;
    e.err = 1'b0;
    e.detect = 1'b0;
    e.enq = cycle;
    e.due = cycle + 32'(knobs.delay);

    // detection point of a flipped word is the END of its own frame
    if (pos == POS_END && kind == FK_BC && detect_bc) begin
      e.detect  = 1'b1;
      detect_bc = 1'b0;
    end else if (pos == POS_END && kind != FK_BC && detect_outer) begin
      e.detect = 1'b1;
      detect_outer = 1'b0;
    end

    if (trace)
      $display(
          "%m %0d: %h %h kind %s pos %0d%s",
          cycle,
          w.k,
          w.data,
          kind.name(),
          pos,
          hit ? $sformatf(
              " fault %s", action.name()
          ) : ""
      );

    if (hit) begin
      case (action)
        FA_FLIP: begin
          bit_index = is_control(w) ? 16 + draw(16) : draw(32);
          e.word.data[bit_index] = ~e.word.data[bit_index];
          if (pos == POS_END || kind inside {FK_ACK, FK_NACK, FK_FULL, FK_ALIGN}) e.detect = 1'b1;
          else if (kind == FK_BC) detect_bc = 1'b1;
          else if (kind != FK_NONE) detect_outer = 1'b1;
        end
        FA_ERR: begin
          e.err = 1'b1;
          e.detect = 1'b1;
        end
        FA_NEST_BC: begin
          queue.push_back(e);
          push_nested_bc(w.data[23], e);
          return;
        end
        // D21.0 has non-zero disparity and is not in the control-word table
        FA_UNKNOWN_CW: begin
          e.word.k = 4'b0001;
          e.word.data = {16'h5A3C, 8'h15, K28_7};
          e.detect = 1'b1;
        end
        FA_K_IN_CW: begin
          e.word.k = 4'b1001;
          e.word.data = {K_FILL, 8'h3C, CW_CHAR_ACK, K28_7};
          e.detect = 1'b1;
        end
        default: return;
      endcase
    end
    queue.push_back(e);
  endtask

  always @(posedge clk or negedge rst_n) begin
    entry_t e;
    sdl_word_t [DP-1:0] words_out;
    logic [DP-1:0] valid_out;
    logic [DP-1:0] err_out;
    logic detect_out;
    int unsigned n;

    if (!rst_n) begin
      queue.delete();
      rng = mix64({32'hc4a77e1, knobs.seed});
      ready_q <= 1'b0;
      last_sbf_seq = '1;
      rx_words <= '0;
      rx_valid_q <= '0;
      rx_err <= '0;
      detect <= 1'b0;
      full_words <= '0;
      nack_words <= '0;
      ack_words <= '0;
      align_words <= '0;
      reset_stream();
      active = 0;
      skip_left = int'(faults[0].skip);
      burst_left = 0;
      seen_align = 1'b0;
      seen_end = 1'b0;
      armed_id = arm_id;
      for (int i = 0; i < MAX_FAULTS; i++) fired_count[i] = 0;
      gap  = 0;
      held = 1'b0;
    end else begin
      // NEW FAULT SET
      if (arm_id != armed_id) begin
        armed_id = arm_id;
        active = 0;
        skip_left = int'(faults[0].skip);
        burst_left = 0;
        seen_align = 1'b0;
        seen_end = 1'b0;
        for (int i = 0; i < MAX_FAULTS; i++) fired_count[i] = 0;
      end
      while (active < MAX_FAULTS && (!faults[active].valid ||
             (faults[active].hits == 0 && faults[active].to_cycle != 0 &&
              cycle >= faults[active].to_cycle))) begin
        advance();
      end

      // OUTPUT BEAT CHECKS
      if (held && tx_valid != held_valid) tb_error("offered beat changed before it was taken");
      for (int j = 0; j < DP; j++) begin
        if (held && held_valid[j] && tx_words[j] != held_words[j])
          tb_error("offered word changed before it was taken");
      end
      for (int j = 1; j < DP; j++) begin
        if (tx_valid[j] && !tx_valid[j-1]) tb_error("tx_valid not contiguous");
      end
      held = tx_valid[0] && !tx_ready && !mask_change && !dll_reset;
      held_words = tx_words;
      held_valid = tx_valid;

      // STALL INSIDE A DATA FRAME
      if (tx_ready && !tx_valid[0] && outer == FK_DATA) begin
        gap++;
        if (gap == STALL_LIMIT) tb_error("data frame stalls on the transmit stream");
      end else begin
        gap = 0;
      end

      // INPUT
      if (!link_up) begin
        queue.delete();
        reset_stream();
      end else if (mask_change) begin
        // The multi-lane layer drops the beats not yet on the lanes and sends an abort ALIGN.
        while (queue.size() > 0 && queue[$].enq + 32'(knobs.mask_drop_cycles) >= cycle &&
               knobs.mask_drop_cycles != 0) begin
          void'(queue.pop_back());
        end
        reset_stream();
        push_word(align_column_word());
      end else if (tx_ready && tx_valid[0]) begin
        for (int j = 0; j < DP; j++) begin
          if (tx_valid[j]) push_word(tx_words[j]);
        end
      end

      // OUTPUT
      words_out = '0;
      valid_out = '0;
      err_out = '0;
      detect_out = 1'b0;
      n = 0;
      if (link_up && !chance(knobs.throttle_pct)) begin
        if (queue.size() > 0 && queue[0].due <= cycle && chance(knobs.idle_pct)) begin
          words_out[0] = cw_word(CW_IDLE, 16'h0);
          valid_out[0] = 1'b1;
          n = 1;
        end
        while (n < DP && queue.size() > 0 && queue[0].due <= cycle) begin
          e = queue.pop_front();
          words_out[n] = e.word;
          valid_out[n] = 1'b1;
          err_out[n] = e.err;
          detect_out |= e.detect;
          n++;
        end
      end
      rx_words <= words_out;
      rx_valid_q <= valid_out;
      rx_err <= err_out;
      detect <= detect_out;
      ready_q <= chance(knobs.ready_pct);
    end
  end

  always_comb begin
    for (int i = 0; i < MAX_FAULTS; i++) begin
      fired[i] = 16'(fired_count[i]);
      done[i]  = (i < int'(active));
    end
    queued = 32'(queue.size());
    mid_frame = (outer == FK_DATA) && (outer_count >= 3);
  end

endmodule
