// Receive deskew on ALIGN columns and destriping in lane order.
module sdl_mlane_rx
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned DP = CFG.dp_words
) (
    input  logic               clk,
    input  logic               rst_n,
    input  sdl_word_t [NL-1:0] lane_rx_word,
    input  logic      [NL-1:0] lane_rx_valid,
    input  logic      [NL-1:0] lane_rx_err,
    input  logic      [NL-1:0] lane_active,
    output sdl_word_t [DP-1:0] rx_words,
    output logic      [DP-1:0] rx_valid,
    output logic      [DP-1:0] rx_err,
    output logic      [NL-1:0] rx_mask,
    output logic               far_mask_valid,
    output logic      [NL-1:0] far_mask,
    output logic               ev_stripe_err,
    output logic               ev_align_err
);

  // PARAMETERS
  localparam int unsigned MAX_SKEW_WORDS = DESKEW_WORDS / 2;
  localparam int unsigned HOLD_LIMIT = 2 * MAX_SKEW_WORDS + 4;  // cycles an ALIGN word waits
  localparam int unsigned HOLD_W = $clog2(HOLD_LIMIT + 1);
  localparam int unsigned OUT_WORDS = 2 * (NL + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_WORDS + 1);
  localparam int unsigned OUT_SLOTS = NL + 1;  // one per lane, then one stripe error
  localparam int unsigned SLOT_POS_W = $clog2(OUT_SLOTS + 1);
  localparam int unsigned LANE_SEL_W = (NL > 1) ? $clog2(NL) : 1;
  localparam logic [HOLD_W-1:0] HOLD_MAX = HOLD_W'(HOLD_LIMIT);
  localparam int unsigned LEVEL_W = $clog2(DESKEW_WORDS + 2);
  localparam int unsigned STALL_LEVEL = DESKEW_WORDS - 2;  // words behind a silent lane

  // DESKEW ENTRY
  // Words are classified on the way in, so the column decision only reads flags.
  typedef struct packed {
    logic      align_good;  // ALIGN with a good CRC-8 and no code error
    logic      align_type;  // ALIGN control word, good or not
    logic      hold;        // may be a damaged ALIGN: ALIGN type character or an error
    logic      align_like;  // ALIGN type character, or a damaged control word
    logic      drop;        // lane fill, removed
    logic      err;         // code error or damaged control word
    sdl_word_t word;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // An ALIGN with an empty mask is never sent, so one that passes its CRC-8 is a damaged
  // word and is classed like an ALIGN with a bad CRC-8.
  function automatic entry_t classify(input sdl_word_t word, input logic code_err);
    entry_t entry;
    logic comma_first;
    logic known;
    logic align_char;
    sdl_cw_e kind;
    /* verilator lint_off UNUSEDSIGNAL */
    sdl_align_param_t param;
    /* verilator lint_on UNUSEDSIGNAL */
    comma_first = word.k[0] && word.data[7:0] == K28_7;
    known = is_cw(word);
    kind = cw_of(word.data);
    param = sdl_align_param_t'(cw_param(word.data));
    align_char = !word.k[1] && word.data[15:8] == CW_CHAR_ALIGN;
    entry.word = word;
    entry.align_type = known && kind == CW_ALIGN;
    entry.align_good = entry.align_type && !code_err && cw_crc8_ok(word.data) && param.mask != '0;
    entry.err = code_err || (comma_first && !known);
    entry.hold = align_char || entry.err;
    entry.align_like = align_char || (comma_first && entry.err);
    entry.drop = !entry.err && known &&
        (kind == CW_IDLE || kind == CW_CC || kind == CW_INIT1 || kind == CW_INIT2 ||
         kind == CW_INIT3 || kind == CW_STANDBY || kind == CW_LOS);
    return entry;
  endfunction

  // LANE FIFOS
  entry_t [NL-1:0] head;
  logic [NL-1:0] head_valid;
  logic [NL-1:0] pop;
  logic [NL-1:0] overflow;
  logic [NL-1:0][LEVEL_W-1:0] level;
  logic [NL-1:0] backed_up;

  for (genvar l = 0; l < NL; l++) begin : g_lane
    entry_t push_entry;
    assign push_entry = classify(lane_rx_word[l], lane_rx_err[l]);

    sdl_mlane_deskew #(
        .DEPTH(DESKEW_WORDS),
        .WIDTH(ENTRY_W)
    ) u_deskew (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (!lane_active[l]),
        .push      (lane_rx_valid[l]),
        .push_data (push_entry),
        .pop       (pop[l]),
        .head_valid(head_valid[l]),
        .head_data (head[l]),
        .level     (level[l]),
        .overflow  (overflow[l])
    );
    assign backed_up[l] = int'(level[l]) >= STALL_LEVEL;
  end

  // ALIGN COLUMN CHECK
  // The reference is the lowest receive lane holding a good ALIGN, or failing that the
  // lowest other lane holding one that names it, taking first a lane whose own column is
  // already complete. The column is complete when every lane the reference mask names
  // holds a good ALIGN with the same mask and abort flag.
  // At link-up the far end sends one abort ALIGN per lane that joins, a few columns apart.
  // With skew, a late lane can still hold the ALIGN of a smaller mask while the others
  // hold the next one, and the older column must go first or it blocks the newer one.
  logic [NL-1:0] reading;  // lanes of the receive mask that deliver
  logic [NL-1:0] stalled;  // Active but silent while other lanes back up
  logic [NL-1:0] stall;
  logic [NL-1:0] good;
  logic [NL-1:0] waiting;  // outside the receive mask, holding an ALIGN that names it
  logic [NL-1:0] wait_complete;  // waiting, and its own column is complete
  logic [NL-1:0] hold_read;
  logic [NL-1:0] like_read;
  logic [NL-1:0] align_read;
  logic [NL-1:0] early;  // its possible ALIGN went out in the last data column
  logic [NL-1:0] late;  // had an error word in the last bad column
  logic [NL-1:0] match;
  logic [NL-1:0] named_ok;
  logic [NL-1:0] joinable;
  logic [NL-1:0] ref_mask;
  logic [LANE_SEL_W-1:0] ref_lane;
  logic [LANE_SEL_W-1:0] ref_read_lane;
  logic [LANE_SEL_W-1:0] ref_wait_lane;
  // The CRC field has already been checked when the word was written.
  /* verilator lint_off UNUSEDSIGNAL */
  sdl_align_param_t ref_param;
  sdl_align_param_t [NL-1:0] lane_param;
  /* verilator lint_on UNUSEDSIGNAL */
  logic any_ref;
  logic mask_outside;
  logic complete;
  logic can_wait;
  logic all_hold;
  logic align_column;
  logic partial;
  logic release_now;
  logic rest_ready;
  logic all_ready;
  logic space;
  logic [OUT_COUNT_W-1:0] out_count;

  always_comb begin
    reading = rx_mask & lane_active & ~stalled;
    ref_read_lane = '0;
    ref_wait_lane = '0;
    for (int l = NL - 1; l >= 0; l--) begin
      lane_param[l] = sdl_align_param_t'(cw_param(head[l].word.data));
      good[l] = head_valid[l] && head[l].align_good && lane_active[l];
      waiting[l] = good[l] && !reading[l] && lane_param[l].mask[l];
      hold_read[l] = reading[l] && head_valid[l] && head[l].hold;
      like_read[l] = reading[l] && head_valid[l] && head[l].align_like;
      align_read[l] = reading[l] && head_valid[l] && head[l].align_type;
      if (good[l] && reading[l]) begin
        ref_read_lane = LANE_SEL_W'(l);
      end
      if (waiting[l]) begin
        ref_wait_lane = LANE_SEL_W'(l);
      end
    end
    for (int c = NL - 1; c >= 0; c--) begin
      wait_complete[c] = waiting[c] &&
          (MAX_LANES'(lane_param[c].mask) & ~MAX_LANES'((1 << NL) - 1)) == '0;
      for (int l = 0; l < NL; l++) begin
        if (lane_param[c].mask[l] && !(good[l] && lane_param[l].mask == lane_param[c].mask &&
                                       lane_param[l].abort_frame == lane_param[c].abort_frame)) begin
          wait_complete[c] = 1'b0;
        end
      end
    end
    for (int c = NL - 1; c >= 0; c--) begin
      if (wait_complete[c]) begin
        ref_wait_lane = LANE_SEL_W'(c);
      end
    end
    ref_lane = ((good & reading) != '0) ? ref_read_lane : ref_wait_lane;
    any_ref = ((good & reading) != '0) || (waiting != '0);
    ref_param = lane_param[ref_lane];
    ref_mask = ref_param.mask[NL-1:0];
    mask_outside = (MAX_LANES'(ref_param.mask) & ~MAX_LANES'((1 << NL) - 1)) != '0;
    for (int l = 0; l < NL; l++) begin
      match[l] = good[l] && lane_param[l].mask == ref_param.mask &&
          lane_param[l].abort_frame == ref_param.abort_frame;
      named_ok[l] = !ref_mask[l] || match[l];
      joinable[l] = named_ok[l] || (lane_active[l] && !reading[l]);
    end
    complete = any_ref && !mask_outside && (&named_ok);
    can_wait = any_ref && !mask_outside && (&joinable);
    all_hold = (reading != '0) && ((reading & ~hold_read) == '0);
    align_column = all_hold && (align_read != '0);
    partial = ((reading & good) != '0) && !all_hold;
    rest_ready = ((reading & ~hold_read & ~head_valid) == '0);
    release_now = partial && rest_ready && (((reading & ~hold_read & ~early) == '0) ||
                                            ((reading & hold_read & ~late) == '0));
    all_ready = ((reading & ~head_valid) == '0);
    space = int'(out_count) + OUT_SLOTS <= OUT_WORDS;
    stall = '0;
    if (!align_column && !partial && (reading & backed_up) != '0) begin
      stall = reading & ~head_valid;
    end
  end

  // COLUMN ACTIONS
  // consume: complete ALIGN column, adopt its mask and realign
  // wait: receive lanes hold an ALIGN column that names a lane still on its way
  // bad: receive lanes hold an ALIGN column that is not good, drop it and keep alignment
  // slip: some receive lanes hold a good ALIGN, the others move up to it
  // release: the slip took too long, drop the held words
  // data: ordinary column
  logic [HOLD_W-1:0] group_timer;
  logic [NL-1:0][HOLD_W-1:0] lane_timer;
  logic do_consume;
  logic do_wait;
  logic do_bad;
  logic do_slip;
  logic do_release;
  logic do_data;
  logic group_waiting;

  // A lane whose possible ALIGN went out as an error in the last data column, while other
  // lanes held data, is early and its ALIGN was damaged. Slipping it would move it further
  // ahead, so when only such lanes lack the ALIGN the column is released at once, which
  // brings the other lanes level with it. Likewise a lane that had an error word in the
  // last bad column and now holds the only ALIGN is late, and releasing its ALIGN brings
  // it level with the others. Both need a head on every reading lane, because a lane that
  // is only slower to deliver must not be taken for one that is out of step.
  always_comb begin
    do_consume = complete && space;
    do_wait = !complete && align_column && can_wait && group_timer < HOLD_MAX;
    do_bad = !complete && align_column && !do_wait && space;
    do_slip = !complete && partial && !release_now && group_timer < HOLD_MAX && rest_ready && space;
    do_release = !complete && partial && (group_timer >= HOLD_MAX || release_now) && space;
    do_data = !complete && !align_column && !partial && (reading != '0) && all_ready && space;
    group_waiting = !complete && (align_column || partial);
  end

  // POPS
  // Lanes outside the receive mask drain freely, but keep a good ALIGN that names them at
  // the head for a while, because it may belong to a column that adds them. When the
  // receive lanes hold an ALIGN column that names such a lane and the lane holds a
  // different ALIGN, that one is a late copy of an earlier column and goes at once. A
  // lane that the column does not name keeps its ALIGN, which can be the next column
  // arriving early.
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      pop[l] = 1'b0;
      if (!reading[l]) begin
        pop[l] = head_valid[l] && (!waiting[l] || lane_timer[l] >= HOLD_MAX ||
                                   (align_column && ref_mask[l] && !match[l]));
      end
      if (do_consume) begin
        pop[l] = head_valid[l] && (ref_mask[l] || hold_read[l] || (waiting[l] && match[l]));
      end else if (do_bad || do_data) begin
        pop[l] = pop[l] || reading[l];
      end else if (do_slip) begin
        pop[l] = pop[l] || (reading[l] && !hold_read[l]);
      end else if (do_release) begin
        pop[l] = pop[l] || hold_read[l];
      end
    end
  end

  // DESTRIPE
  sdl_word_t [OUT_SLOTS-1:0] slot_word;
  logic [OUT_SLOTS-1:0] slot_err;
  logic [OUT_SLOTS-1:0] slot_keep;
  logic [OUT_SLOTS-1:0][SLOT_POS_W-1:0] slot_pos;
  logic [SLOT_POS_W-1:0] new_count;
  logic overflow_pending;
  logic emit_overflow;
  logic lane_missing;

  always_comb begin
    slot_word = '0;
    slot_err = '0;
    slot_keep = '0;
    // A column with a lane that does not deliver becomes one error word, so the lanes
    // that do deliver can catch up at a column a cycle.
    lane_missing = (rx_mask & ~reading) != '0;
    if (do_data && lane_missing) begin
      slot_err[0]  = 1'b1;
      slot_keep[0] = 1'b1;
    end else if (do_data) begin
      for (int l = 0; l < NL; l++) begin
        slot_word[l] = head[l].word;
        if (rx_mask[l]) begin
          slot_err[l]  = head[l].err || head[l].align_type;
          slot_keep[l] = slot_err[l] || !head[l].drop;
        end
      end
    end else if (do_consume) begin
      slot_word[0] = head[ref_lane].word;
      slot_keep[0] = ref_param.abort_frame;
    end else if (do_bad || do_slip || do_release) begin
      slot_err[0]  = 1'b1;
      slot_keep[0] = 1'b1;
    end
    emit_overflow = overflow_pending && space;
    slot_err[NL] = 1'b1;
    slot_keep[NL] = emit_overflow;

    new_count = '0;
    for (int s = 0; s < OUT_SLOTS; s++) begin
      slot_pos[s] = new_count;
      new_count   = new_count + SLOT_POS_W'(slot_keep[s]);
    end
  end

  // OUTPUT QUEUE
  sdl_word_t [OUT_WORDS-1:0] out_word;
  logic [OUT_WORDS-1:0] out_err;
  sdl_word_t [OUT_WORDS-1:0] out_word_next;
  logic [OUT_WORDS-1:0] out_err_next;
  logic [OUT_COUNT_W-1:0] drain;
  logic [OUT_COUNT_W-1:0] base;

  always_comb begin
    drain = (int'(out_count) < DP) ? out_count : OUT_COUNT_W'(DP);
    base = out_count - drain;
    out_word_next = out_word;
    out_err_next = out_err;
    for (int i = 0; i < OUT_WORDS; i++) begin
      if (i < int'(base)) begin
        for (int d = 0; d <= DP; d++) begin
          if (int'(drain) == d && i + d < OUT_WORDS) begin
            out_word_next[i] = out_word[i+d];
            out_err_next[i]  = out_err[i+d];
          end
        end
      end else begin
        for (int s = 0; s < OUT_SLOTS; s++) begin
          if (slot_keep[s] && int'(slot_pos[s]) + int'(base) == i) begin
            out_word_next[i] = slot_word[s];
            out_err_next[i]  = slot_err[s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word  <= '0;
      out_err   <= '0;
      out_count <= '0;
    end else begin
      out_word  <= out_word_next;
      out_err   <= out_err_next;
      out_count <= base + OUT_COUNT_W'(new_count);
    end
  end

  for (genvar i = 0; i < DP; i++) begin : g_out
    assign rx_words[i] = out_word[i];
    assign rx_valid[i] = int'(out_count) > i;
    assign rx_err[i]   = out_err[i] && rx_valid[i];
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_mask          <= '0;
      stalled          <= '0;
      early            <= '0;
      late             <= '0;
      far_mask_valid   <= 1'b0;
      far_mask         <= '0;
      group_timer      <= '0;
      lane_timer       <= '0;
      overflow_pending <= 1'b0;
      ev_stripe_err    <= 1'b0;
      ev_align_err     <= 1'b0;
    end else begin
      far_mask_valid <= do_consume;
      if (do_consume) begin
        rx_mask  <= ref_mask;
        far_mask <= ref_mask;
      end

      if (do_data) begin
        early <= like_read & {NL{(reading & ~hold_read) != '0}};
      end else if (do_consume || do_bad || do_slip || do_release) begin
        early <= '0;
      end else begin
        early <= early & reading;
      end

      if (do_bad) begin
        late <= hold_read & ~align_read;
      end else if (do_consume || do_data || do_slip || do_release) begin
        late <= '0;
      end else begin
        late <= late & reading;
      end

      // A stalled lane gives error words until the next ALIGN column sets the mask.
      if (do_consume) begin
        stalled <= '0;
      end else begin
        stalled <= (stalled | stall) & lane_active;
      end

      if (group_waiting && !do_bad && !do_release) begin
        group_timer <= (group_timer < HOLD_MAX) ? group_timer + 1'b1 : group_timer;
      end else begin
        group_timer <= '0;
      end

      for (int l = 0; l < NL; l++) begin
        if (waiting[l] && !pop[l]) begin
          lane_timer[l] <= lane_timer[l] + 1'b1;
        end else begin
          lane_timer[l] <= '0;
        end
      end

      if ((overflow & rx_mask) != '0) begin
        overflow_pending <= 1'b1;
      end else if (emit_overflow) begin
        overflow_pending <= 1'b0;
      end

      ev_stripe_err <= do_bad || do_slip || do_release || emit_overflow ||
          (do_data && lane_missing) || (stall != '0);
      ev_align_err <= do_bad || do_release;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // The linter takes disable iff for a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(out_count) <= OUT_WORDS)
  else $error("sdl_mlane_rx: output queue overflow");

  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {do_consume, do_wait, do_bad, do_slip, do_release, do_data}
  ))
  else $error("sdl_mlane_rx: more than one column action");

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0)
  else $error("sdl_mlane_rx: pop without a head word");

  a_valid_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) ((rx_valid + 1'b1) & rx_valid) == '0)
  else $error("sdl_mlane_rx: rx_valid not contiguous");

  a_mask_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) far_mask_valid |-> far_mask != '0)
  else $error("sdl_mlane_rx: empty receive mask adopted");

  a_lane_timer :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_timer[0] <= HOLD_MAX))
  else $error("sdl_mlane_rx: lane hold beyond its limit");
  /* verilator lint_on SYNCASYNCNET */
`endif
`endif

endmodule
