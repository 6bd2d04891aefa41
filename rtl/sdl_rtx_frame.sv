// Transmit frame scheduler: frame choice, start and END words, CRC and numbering.
module sdl_rtx_frame
  import sdl_pkg::*;
  import sdl_rtx_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned SEQ_W = CFG.seq_w,
    localparam int unsigned ENTRIES = CFG.retry_words / CFG.dp_words,
    localparam int unsigned ADDR_W = $clog2(ENTRIES),
    localparam int unsigned PTR_W = ADDR_W + 1,
    localparam int unsigned RQ_PTR_W = $clog2(4 * DP) + 1
) (
    input logic clk,
    input logic rst_n,

    // multi-lane layer
    input logic mask_change,
    input logic dll_reset,

    // medium access controller
    input  sdl_grant_t                  grant,
    output logic                        grant_take,
    output sdl_vc_words_t               refund,
    output sdl_vc_words_t               frame_done,
    output logic          [  LEN_W+4:0] retry_free_words,
    input  logic                        slot_cut,
    input  logic          [MAX_VCS-1:0] slot_mask,

    // transmit VC buffers
    output logic          [VC_W-1:0] txb_vc,
    output logic          [     1:0] txb_take,
    input  sdl_word_t     [  DP-1:0] txb_words,
    input  logic          [  DP-1:0] txb_avail,
    output sdl_vc_words_t            txb_commit,
    output logic                     txb_rollback_valid,
    output logic          [VC_W-1:0] txb_rollback_vc,
    input  sdl_fct_t                 fct_req,
    output logic                     fct_take,

    // receive side
    input logic nack_valid,
    input logic nack_pol,

    // beat assembly
    output sdl_word_t [DP-1:0] main_words,
    output logic      [DP-1:0] main_valid,
    output logic      [DP-1:0] main_frame_end,  // END word of a D or FCT frame
    output logic               align_pending,
    output logic               full_cond,
    output logic               bcast_nest_ok,
    input  logic               load,
    input  logic      [   1:0] main_count,
    input  logic               full_sent,

    // retry control
    output logic             pol,
    output logic             episode,
    output logic             abort,     // NACK of the other polarity or mask change
    output logic             nack_act,
    output logic [SEQ_W-1:0] d_next,
    output logic [PTR_W-1:0] head,
    input  logic [SEQ_W-1:0] acked,
    input  logic [PTR_W-1:0] tail,

    // allocation and payload to the retry buffer
    output sdl_rtx_alloc_t alloc,
    output sdl_rtx_write_t wr,

    // resend stream
    input  logic                           rs_active,
    input  sdl_rtx_resend_t                rs_frame,
    output logic                           rs_frame_pop,
    input  sdl_word_t       [      DP-1:0] rs_words,
    input  logic            [RQ_PTR_W-1:0] rs_count,
    output logic            [         1:0] rs_pop,

    // broadcast stream
    input logic [      1:0] bw_phase,
    input logic [      1:0] bw_pop,
    input logic [SEQ_W-1:0] b_last_taken,
    input logic             b_busy,
    input logic             b_wait_full,
    input logic [SEQ_W-1:0] b_outstanding,

    // marked END words that the multi-lane layer placed on the lanes
    input logic [EV_COUNT_W-1:0] frame_end_sent,

    output sdl_rtx_ev_t ev
);

  localparam int unsigned FREE_W = LEN_W + 5;
  localparam int unsigned DP_SHIFT = $clog2(DP);
  localparam int unsigned IDX_W = DP > 1 ? $clog2(DP) : 1;
  localparam sdl_align_param_t ALIGN_ABORT = '{crc: '0, zero: '0, abort_frame: 1'b1, mask: '0};

  // FRAME STATE
  typedef enum logic [1:0] {
    PH_NONE,
    PH_PAYLOAD,
    PH_END
  } phase_e;

  typedef enum logic [1:0] {
    FK_ALIGN,
    FK_SIF,
    FK_FCT,
    FK_DATA
  } kind_e;

  typedef struct packed {
    phase_e phase;
    kind_e kind;
    logic resend;
    logic cut;
    logic [VC_W-1:0] vc;
    logic [SEQ_W-1:0] seq;
    logic [LEN_W-1:0] len;
    logic [LEN_W-1:0] sent;
    logic [PTR_W-1:0] base;
    logic [15:0] crc;
  } frame_t;

  frame_t             cur;  // frame whose start word has gone out
  logic               cut_pending;

  // WINDOW AND SPACE
  logic   [SEQ_W-1:0] d_outstanding;
  logic               d_full;
  logic   [  PTR_W:0] free_entries;
  logic   [  PTR_W:0] grant_entries;
  logic               grant_fits;

  assign d_outstanding = d_next - acked - SEQ_W'(1);
  // The window never holds more than its limit, so full is an equality with acked plus the
  // limit plus one (a flip of the top bit in both builds), which keeps the subtraction off
  // the frame choice.
  assign d_full = d_next == acked + SEQ_W'(CFG.d_window + 1);
  // Free space is a register, with the allocation of this cycle already taken off and the
  // release seen one cycle late, so the fit check is short and errs on the safe side.
  logic [PTR_W-1:0] held_now;
  logic [PTR_W-1:0] held_rolled;
  logic [  PTR_W:0] free_now;
  logic [  PTR_W:0] free_next;
  assign held_now = head - tail;
  assign held_rolled = cur.base - tail;
  assign free_now = (PTR_W + 1)'(ENTRIES) - (PTR_W + 1)'(held_now);
  assign grant_entries = (PTR_W + 1)'((32'(grant.len) + DP - 1) >> DP_SHIFT);
  assign grant_fits = grant_entries <= free_entries;

  // ABORT
  assign nack_act = nack_valid && nack_pol != pol;
  assign abort = nack_act || mask_change;

  // CANDIDATE FRAME
  // The start word of the next frame, chosen in order: ALIGN after an abort, resends, FCT,
  // new data and idle.
  logic      cand_valid;
  frame_t    cand;
  sdl_word_t cand_word;
  logic      cand_fct_new;
  logic      cand_data_new;

  always_comb begin
    sdl_sdf_param_t  sdf;
    sdl_sfct_param_t sfct;
    sdl_sif_param_t  sif;
    cand_valid = 1'b0;
    cand = '0;
    cand_word = '0;
    cand_fct_new = 1'b0;
    cand_data_new = 1'b0;
    sdf = '0;
    sfct = '0;
    sif = '0;
    cand.phase = PH_END;
    cand.base = head;
    cand.seq = d_next;
    if (align_pending) begin
      cand_valid = 1'b1;
      cand.kind  = FK_ALIGN;
      cand.phase = PH_NONE;
      cand_word  = cw_word_crc8(CW_ALIGN, ALIGN_ABORT[7:0]);
    end else if (rs_active) begin
      cand_valid = rs_frame.valid;
      cand.resend = 1'b1;
      cand.vc = rs_frame.vc;
      cand.seq = SEQ_W'(rs_frame.seq);
      if (rs_frame.fct) begin
        cand.kind = FK_FCT;
        sfct = '{mult: rs_frame.mult, vc: rs_frame.vc, pol: pol, seq: rs_frame.seq};
        cand.crc = crc16_bits16(CRC16_INIT, sfct);
        cand_word = cw_word(CW_SFCT, sfct);
      end else begin
        cand.kind = FK_DATA;
        cand.phase = PH_PAYLOAD;
        cand.len = rs_frame.len;
        sdf = '{zero: '0, vc: rs_frame.vc, pol: pol, seq: rs_frame.seq};
        cand.crc = crc16_bits16(CRC16_INIT, sdf);
        cand_word = cw_word(CW_SDF, sdf);
      end
    end else if (fct_req.valid && !d_full) begin
      cand_valid = 1'b1;
      cand_fct_new = 1'b1;
      cand.kind = FK_FCT;
      cand.vc = fct_req.vc;
      sfct = '{mult: fct_req.mult, vc: fct_req.vc, pol: pol, seq: d_next};
      cand.crc = crc16_bits16(CRC16_INIT, sfct);
      cand_word = cw_word(CW_SFCT, sfct);
    end else if (grant.valid && grant.len != '0 && !d_full && grant_fits) begin
      cand_valid = 1'b1;
      cand_data_new = 1'b1;
      cand.kind = FK_DATA;
      cand.phase = PH_PAYLOAD;
      cand.vc = grant.vc;
      cand.len = grant.len;
      sdf = '{zero: '0, vc: grant.vc, pol: pol, seq: d_next};
      cand.crc = crc16_bits16(CRC16_INIT, sdf);
      cand_word = cw_word(CW_SDF, sdf);
    end else if (!b_busy) begin
      cand_valid = 1'b1;
      cand.kind = FK_SIF;
      sif = '{zero: 1'b0, last_b: b_last_taken, pol: pol, last_d: d_next - SEQ_W'(1)};
      cand.crc = crc16_bits16(CRC16_INIT, sif);
      cand_word = cw_word(CW_SIF, sif);
    end
  end

  // SLOT CUT
  logic   cut_now;
  frame_t cur_eff;

  always_comb begin
    cut_now = cut_pending && cur.phase == PH_PAYLOAD && cur.kind == FK_DATA && !cur.resend
        && cur.sent != '0 && !slot_mask[cur.vc];
    cur_eff = cur;
    if (cut_now) begin
      cur_eff.cut   = 1'b1;
      cur_eff.phase = PH_END;
    end
  end

  // MAIN WORDS
  // Up to DP words of the current frame and at most one new start word, as if every slot
  // were free. The beat assembly takes a prefix of them.
  logic   [DP-1:0] main_start;
  logic   [DP-1:0] main_end;
  logic   [DP-1:0] main_take;  // payload word from the VC buffer
  logic   [DP-1:0] main_resend;  // payload word from the resend queue
  frame_t          main_state                                         [DP+1];

  always_comb begin
    frame_t state;
    logic stop;
    logic start_used;
    logic source_ok;
    sdl_word_t source_word;
    int unsigned source_index;
    state = cur_eff;
    stop = 1'b0;
    start_used = 1'b0;
    source_index = 0;
    main_state[0] = cur_eff;
    for (int k = 0; k < DP; k++) begin
      main_words[k] = '0;
      main_valid[k] = 1'b0;
      main_start[k] = 1'b0;
      main_end[k] = 1'b0;
      main_take[k] = 1'b0;
      main_resend[k] = 1'b0;
      main_frame_end[k] = 1'b0;
      if (state.resend) begin
        source_ok   = 32'(rs_count) > source_index;
        source_word = rs_words[source_index[IDX_W-1:0]];
      end else begin
        // Nothing is taken from the VC buffers in the rollback cycle, because the buffer
        // drops a take of the VC it rolls back. Only a frame whose SDF is loaded in that
        // cycle can be held, and its first word goes out a cycle later.
        source_ok = !txb_rollback_valid && txb_vc == state.vc && txb_avail[source_index[IDX_W-1:0]];
        source_word = txb_words[source_index[IDX_W-1:0]];
      end
      if (!stop) begin
        unique case (state.phase)
          PH_NONE: begin
            if (cand_valid && !start_used) begin
              main_words[k] = cand_word;
              main_valid[k] = 1'b1;
              main_start[k] = 1'b1;
              state = cand;
              start_used = 1'b1;
            end else begin
              stop = 1'b1;
            end
          end
          PH_PAYLOAD: begin
            if (source_ok) begin
              main_words[k] = source_word;
              main_valid[k] = 1'b1;
              main_take[k] = !state.resend;
              main_resend[k] = state.resend;
              state.crc = crc16_word(state.crc, source_word);
              state.sent = state.sent + LEN_W'(1);
              source_index = source_index + 1;
              if (state.sent == state.len) begin
                state.phase = PH_END;
              end
            end else begin
              stop = 1'b1;
            end
          end
          PH_END: begin
            main_words[k] = cw_word(CW_END, state.crc);
            main_valid[k] = 1'b1;
            main_end[k] = 1'b1;
            main_frame_end[k] = state.kind != FK_SIF;
            state.phase = PH_NONE;
          end
        endcase
      end
      main_state[k+1] = state;
    end
  end

  // FULL CONDITION
  logic main_idle;
  logic idle_unacked;
  logic space_wait;

  assign main_idle = (cur.phase == PH_NONE || cur.kind == FK_SIF) && !align_pending && !rs_active
      && !fct_req.valid && !grant.valid;

  // FULL also goes out while we idle with frames unacknowledged, so a lost trailing ACK is
  // answered again and the frames are released.
  assign idle_unacked = main_idle && !b_busy && (d_outstanding != '0 || b_outstanding != '0);

  // sdl_mac shortens a grant to the free space and offers none when nothing is free, so VC
  // data that waits for space shows here only as an idle main stream with little space left.
  // Broadcasts may still be going out then, and they bring no ACK for space D.
  assign space_wait = main_idle && (32'(free_entries) << DP_SHIFT) < MAX_FRAME_WORDS
      && d_outstanding != '0;

  assign full_cond = (grant.valid && (d_full || !grant_fits)) || (fct_req.valid && d_full)
      || b_wait_full || idle_unacked || space_wait;

  // No broadcast frame starts inside an FCT or idle frame.
  assign bcast_nest_ok = !(cur.phase == PH_END && (cur.kind == FK_SIF || cur.kind == FK_FCT));

  // CONSEQUENCES OF THE BEAT
  frame_t cur_next;
  logic start_taken;
  logic end_taken;
  frame_t end_state;
  logic [1:0] take_count;
  logic [1:0] resend_count;

  always_comb begin
    cur_next = main_state[0];
    start_taken = 1'b0;
    end_taken = 1'b0;
    end_state = cur_eff;
    take_count = '0;
    resend_count = '0;
    for (int k = 0; k < DP; k++) begin
      if (k < int'(main_count)) begin
        cur_next = main_state[k+1];
        start_taken = start_taken || main_start[k];
        if (main_end[k]) begin
          end_taken = 1'b1;
          end_state = main_state[k];
        end
        take_count   = take_count + 2'(main_take[k]);
        resend_count = resend_count + 2'(main_resend[k]);
      end
    end
  end

  logic end_data_new;
  assign end_data_new = end_taken && end_state.kind == FK_DATA && !end_state.resend;

  // the END word carries its CRC already, and the base is not needed after the start
  logic unused_end_fields;
  assign unused_end_fields = ^{end_state.phase, end_state.base, end_state.crc};

  // handshakes, sampled with their requests in the same cycle
  assign grant_take = load && start_taken && cand_data_new;
  assign fct_take = load && start_taken && cand_fct_new;
  assign txb_take = load ? take_count : 2'd0;
  assign rs_frame_pop = load && start_taken && cand.resend;
  assign rs_pop = load ? resend_count : 2'd0;

  // retry buffer writes
  assign alloc.valid = grant_take || fct_take;
  assign alloc.fct = cand_fct_new;
  assign alloc.vc = cand.vc;
  assign alloc.mult = fct_req.mult;
  assign alloc.seq = d_next;
  assign wr.count = txb_take;
  assign wr.last = load && end_data_new;
  assign wr.seq = end_state.seq;
  assign wr.len = end_state.sent;

  logic rollback_now;
  assign rollback_now = (abort || dll_reset) && cur.kind == FK_DATA && !cur.resend
      && cur.phase != PH_NONE;
  assign wr.rollback = rollback_now;

  // VC BUFFER POINTER
  // The VC shown by the buffer follows the frame taking words, and otherwise the offered
  // grant, so a new frame can take its first word in the beat of its SDF.
  logic [VC_W-1:0] txb_vc_next;
  frame_t after;
  assign after = load ? cur_next : cur;
  assign txb_vc_next = after.kind == FK_DATA && !after.resend && after.phase == PH_PAYLOAD
      ? after.vc : grant.vc;

  logic unused_after_fields;
  assign unused_after_fields = ^{after.cut, after.seq, after.len, after.sent, after.base,
      after.crc};

  always_comb begin
    if (dll_reset) begin
      free_next = (PTR_W + 1)'(ENTRIES);
    end else if (abort && rollback_now) begin
      free_next = (PTR_W + 1)'(ENTRIES) - (PTR_W + 1)'(held_rolled);
    end else if (grant_take) begin
      free_next = free_now - grant_entries;
    end else begin
      free_next = free_now;
    end
  end

  // SEQUENTIAL, FRAME AND NUMBERING
  logic episode_done;
  assign episode_done = !rs_active && !align_pending && !nack_act;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur <= '0;
      align_pending <= 1'b0;
      cut_pending <= 1'b0;
      pol <= 1'b0;
      episode <= 1'b0;
      d_next <= '0;
      head <= '0;
      txb_vc <= '0;
      txb_commit <= '0;
      frame_done <= '0;
      refund <= '0;
      txb_rollback_valid <= 1'b0;
      txb_rollback_vc <= '0;
      retry_free_words <= '0;
      free_entries <= '0;
    end else begin
      txb_commit <= '0;
      frame_done <= '0;
      refund <= '0;
      txb_rollback_valid <= 1'b0;
      txb_vc <= txb_vc_next;
      free_entries <= free_next;
      retry_free_words <= FREE_W'(32'(free_next) << DP_SHIFT);

      // A peer reset restarts the VC buffers and zeroes credit by itself.
      if (rollback_now && !dll_reset) begin
        txb_rollback_valid <= 1'b1;
        txb_rollback_vc <= cur.vc;
        refund <= '{valid: 1'b1, vc: cur.vc, words: cur.len};
      end

      if (dll_reset) begin
        cur <= '0;
        align_pending <= 1'b0;
        cut_pending <= 1'b0;
        pol <= 1'b0;
        episode <= 1'b0;
        d_next <= '0;
        head <= '0;
      end else if (abort) begin
        if (rollback_now) begin
          d_next <= cur.seq;
          head   <= cur.base;
        end
        // FCT and idle frames are never cut short by a NACK, only data frames.
        if (mask_change || cur.kind == FK_DATA) begin
          cur <= '0;
        end
        if (nack_act) begin
          pol <= nack_pol;
          align_pending <= 1'b1;
          episode <= 1'b1;
        end
        cut_pending <= cut_pending || slot_cut;
      end else begin
        if (episode && episode_done) begin
          episode <= 1'b0;
        end
        if (slot_cut) begin
          cut_pending <= 1'b1;
        end else if (load && (cut_now || !(cur.kind == FK_DATA && !cur.resend
            && cur.phase == PH_PAYLOAD))) begin
          cut_pending <= 1'b0;
        end
        if (load) begin
          cur <= cur_next;
          if (start_taken && cand.kind == FK_ALIGN) begin
            align_pending <= 1'b0;
          end
          if (alloc.valid) begin
            d_next <= d_next + SEQ_W'(1);
          end
          if (grant_take) begin
            head <= head + PTR_W'(grant_entries);
          end
          if (end_data_new) begin
            txb_commit <= '{valid: 1'b1, vc: end_state.vc, words: end_state.sent};
            frame_done <= '{valid: 1'b1, vc: end_state.vc, words: end_state.sent};
            if (end_state.cut) begin
              refund <= '{valid: 1'b1, vc: end_state.vc, words: end_state.len - end_state.sent};
            end
          end
        end
      end
    end
  end

  // FRAMES RESENT ON THE LANES
  logic                  end_marked;
  logic [EV_COUNT_W-1:0] frames_resent;

  assign end_marked = load && end_taken && end_state.kind != FK_SIF;

  sdl_rtx_resent #(
      .CFG(CFG)
  ) u_resent (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (end_marked),
      .push_seq    (end_state.seq),
      .end_sent    (frame_end_sent),
      .drop        (mask_change),
      .restart     (dll_reset),
      .resent_count(frames_resent)
  );

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev <= '0;
    end else begin
      ev.ev_nack_rx <= nack_valid;
      ev.ev_episode <= nack_act && !dll_reset;
      ev.ev_frame_resent <= frames_resent;
      ev.ev_full_tx <= full_sent;
      ev.ev_lost_valid <= dll_reset;
      ev.lost_frames <= dll_reset ? d_outstanding + b_outstanding : '0;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> grant.valid)
  else $error("sdl_rtx_frame: grant taken while not offered");

  a_fct_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fct_take |-> fct_req.valid)
  else $error("sdl_rtx_frame: FCT taken while not requested");

  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_take != '0 |-> txb_avail[IDX_W'(txb_take-2'd1)])
  else $error("sdl_rtx_frame: words taken beyond those available");

  a_d_window :
  assert property (@(posedge clk) disable iff (!rst_n) d_outstanding <= SEQ_W'(CFG.d_window))
  else $error("sdl_rtx_frame: D window exceeded");

  a_alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> grant_fits && !d_full)
  else $error("sdl_rtx_frame: frame started without space or window");

  a_payload_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur.kind == FK_DATA && cur.phase != PH_NONE |-> cur.sent <= cur.len && cur.len != '0)
  else $error("sdl_rtx_frame: payload count beyond the frame length");

  a_no_bcast_in_sif :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur.kind != FK_DATA && cur.phase == PH_END && bw_phase == 2'd0 |-> bw_pop == '0)
  else $error("sdl_rtx_frame: broadcast frame started inside an FCT or idle frame");

  // Two ENDs are always separated by a start word, and a beat holds one start word.
  a_one_end_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(main_end) <= 1)
  else $error("sdl_rtx_frame: two END words in one main beat");

  a_frame_end_marked :
  assert property (@(posedge clk) disable iff (!rst_n) (main_frame_end & ~main_end) == '0)
  else $error("sdl_rtx_frame: END mark on a word that is not an END");

  a_no_take_on_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) txb_rollback_valid |-> txb_take == '0)
  else $error("sdl_rtx_frame: words taken from a VC buffer in the cycle of a rollback");

  a_sif_after_bcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && start_taken && cand.kind == FK_SIF |-> !b_busy)
  else $error("sdl_rtx_frame: idle frame started with a broadcast still to send");

`endif
`endif

endmodule
