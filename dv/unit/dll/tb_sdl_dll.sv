// Unit testbench of the data link layer: two sdl_rtx and sdl_rrx pairs back to back.
module tb_sdl_dll;
  timeunit 1ns; timeprecision 1ps;
  import sdl_pkg::*;
  import tb_dll_pkg::*;

  parameter bit LARGE = 1'b0;

  localparam sdl_cfg_t CFG = LARGE ? SDL_CFG_LARGE : SDL_CFG_SMALL;
  localparam int unsigned DP = CFG.dp_words;
  localparam int unsigned NV = CFG.num_vcs;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned FAULT_WAIT_CYCLES = 30_000;
  localparam int unsigned NACK_BUDGET = 3;  // error word at sdl_rrx to NACK on tx_words
  localparam int unsigned RESEND_BUDGET = 3;  // nack_rx at sdl_rtx to the resend on tx_words

  // CLOCK, RESET AND LINK
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [31:0] cycle = '0;
  logic link_up = 1'b0;
  logic dll_reset = 1'b0;
  logic dll_reset_next = 1'b0;
  logic link_restart = 1'b0;
  logic mask_change_a = 1'b0;
  logic mask_change_b = 1'b0;

  always #1.6 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // As in the multi-lane layer, dll_reset is the register of dll_reset_next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dll_reset <= 1'b0;
    else dll_reset <= dll_reset_next;
  end

  // KNOBS AND FAULTS
  end_knobs_t knobs_a;
  end_knobs_t knobs_b;
  chan_knobs_t chan_knobs_ab;
  chan_knobs_t chan_knobs_ba;
  fault_t [MAX_FAULTS-1:0] faults_ab = '0;
  fault_t [MAX_FAULTS-1:0] faults_ba = '0;
  logic [31:0] arm_ab = '0;
  logic [31:0] arm_ba = '0;

  // END A
  sdl_word_t [DP-1:0] tx_words_a;
  logic [DP-1:0] tx_valid_a;
  logic tx_ready_a;
  sdl_word_t [DP-1:0] rx_words_a;
  logic [DP-1:0] rx_valid_a;
  logic [DP-1:0] rx_err_a;
  logic [MAX_VCS-1:0][31:0] written_a;
  logic [MAX_VCS-1:0][31:0] committed_a;
  logic [31:0] frames_open_a;
  logic [31:0] frames_started_a;
  logic [LEN_W+4:0] retry_free_a;
  sdl_bc_req_t bc_req_a;
  logic bc_take_a;
  sdl_fct_t fct_req_a;
  logic fct_take_a;
  sdl_word_t [DP-1:0] rxd_words_a;
  logic [DP-1:0] rxd_valid_a;
  logic [VC_W-1:0] rxd_vc_a;
  sdl_bc_req_t bc_rx_a;
  sdl_fct_t fct_rx_a;
  sdl_nack_t nack_rx_a;
  logic [31:0] bc_held_max_a;
  sdl_rtx_ev_t rtx_ev_a;
  sdl_rrx_ev_t rrx_ev_a;

  // END B
  sdl_word_t [DP-1:0] tx_words_b;
  logic [DP-1:0] tx_valid_b;
  logic tx_ready_b;
  sdl_word_t [DP-1:0] rx_words_b;
  logic [DP-1:0] rx_valid_b;
  logic [DP-1:0] rx_err_b;
  logic [MAX_VCS-1:0][31:0] written_b;
  logic [MAX_VCS-1:0][31:0] committed_b;
  logic [31:0] frames_open_b;
  logic [31:0] frames_started_b;
  logic [LEN_W+4:0] retry_free_b;
  sdl_bc_req_t bc_req_b;
  logic bc_take_b;
  sdl_fct_t fct_req_b;
  logic fct_take_b;
  sdl_word_t [DP-1:0] rxd_words_b;
  logic [DP-1:0] rxd_valid_b;
  logic [VC_W-1:0] rxd_vc_b;
  sdl_bc_req_t bc_rx_b;
  sdl_fct_t fct_rx_b;
  sdl_nack_t nack_rx_b;
  logic [31:0] bc_held_max_b;
  sdl_rtx_ev_t rtx_ev_b;
  sdl_rrx_ev_t rrx_ev_b;

  // SCRIPTED FAR END
  // While script_on is set, end B's receiver takes script words in place of channel A to B.
  logic script_on = 1'b0;
  sdl_word_t [DP-1:0] script_words = '0;
  logic [DP-1:0] script_valid = '0;
  logic [DP-1:0] script_err = '0;

  tb_dll_end #(
      .CFG(CFG),
      .END_ID(0)
  ) end_a (
      .clk(clk),
      .rst_n(rst_n),
      .knobs(knobs_a),
      .link_up(link_up),
      .dll_reset(dll_reset),
      .dll_reset_next(dll_reset_next),
      .link_restart(link_restart),
      .mask_change(mask_change_a),
      .tx_words(tx_words_a),
      .tx_valid(tx_valid_a),
      .tx_ready(tx_ready_a),
      .rx_words(rx_words_a),
      .rx_valid(rx_valid_a),
      .rx_err(rx_err_a),
      .written(written_a),
      .committed(committed_a),
      .frames_open(frames_open_a),
      .frames_started(frames_started_a),
      .retry_free_words(retry_free_a),
      .bc_req(bc_req_a),
      .bc_take(bc_take_a),
      .fct_req(fct_req_a),
      .fct_take(fct_take_a),
      .rxd_words(rxd_words_a),
      .rxd_valid(rxd_valid_a),
      .rxd_vc(rxd_vc_a),
      .bc_rx(bc_rx_a),
      .fct_rx(fct_rx_a),
      .nack_rx(nack_rx_a),
      .bc_held_max(bc_held_max_a),
      .rtx_ev(rtx_ev_a),
      .rrx_ev(rrx_ev_a)
  );

  tb_dll_end #(
      .CFG(CFG),
      .END_ID(1)
  ) end_b (
      .clk(clk),
      .rst_n(rst_n),
      .knobs(knobs_b),
      .link_up(link_up),
      .dll_reset(dll_reset),
      .dll_reset_next(dll_reset_next),
      .link_restart(link_restart),
      .mask_change(mask_change_b),
      .tx_words(tx_words_b),
      .tx_valid(tx_valid_b),
      .tx_ready(tx_ready_b),
      .rx_words(script_on ? script_words : rx_words_b),
      .rx_valid(script_on ? script_valid : rx_valid_b),
      .rx_err(script_on ? script_err : rx_err_b),
      .written(written_b),
      .committed(committed_b),
      .frames_open(frames_open_b),
      .frames_started(frames_started_b),
      .retry_free_words(retry_free_b),
      .bc_req(bc_req_b),
      .bc_take(bc_take_b),
      .fct_req(fct_req_b),
      .fct_take(fct_take_b),
      .rxd_words(rxd_words_b),
      .rxd_valid(rxd_valid_b),
      .rxd_vc(rxd_vc_b),
      .bc_rx(bc_rx_b),
      .fct_rx(fct_rx_b),
      .nack_rx(nack_rx_b),
      .bc_held_max(bc_held_max_b),
      .rtx_ev(rtx_ev_b),
      .rrx_ev(rrx_ev_b)
  );

  // CHANNELS
  logic detect_ab;
  logic detect_ba;
  logic [MAX_FAULTS-1:0][15:0] fired_ab;
  logic [MAX_FAULTS-1:0][15:0] fired_ba;
  logic [MAX_FAULTS-1:0] done_ab;
  logic [MAX_FAULTS-1:0] done_ba;
  logic [31:0] full_words_ab;
  logic [31:0] full_words_ba;
  logic [31:0] nack_words_ab;
  logic [31:0] nack_words_ba;
  logic [31:0] ack_words_ab;
  logic [31:0] ack_words_ba;
  logic [31:0] align_words_ab;
  logic [31:0] align_words_ba;
  logic [31:0] queued_ab;
  logic [31:0] queued_ba;
  logic mid_frame_ab;
  logic mid_frame_ba;

  tb_dll_channel #(
      .CFG(CFG)
  ) chan_ab (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .knobs(chan_knobs_ab),
      .link_up(link_up),
      .mask_change(mask_change_a),
      .dll_reset(dll_reset),
      .faults(faults_ab),
      .arm_id(arm_ab),
      .tx_words(tx_words_a),
      .tx_valid(tx_valid_a),
      .tx_ready(tx_ready_a),
      .rx_words(rx_words_b),
      .rx_valid(rx_valid_b),
      .rx_err(rx_err_b),
      .detect(detect_ab),
      .fired(fired_ab),
      .done(done_ab),
      .full_words(full_words_ab),
      .nack_words(nack_words_ab),
      .ack_words(ack_words_ab),
      .align_words(align_words_ab),
      .queued(queued_ab),
      .mid_frame(mid_frame_ab)
  );

  tb_dll_channel #(
      .CFG(CFG)
  ) chan_ba (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .knobs(chan_knobs_ba),
      .link_up(link_up),
      .mask_change(mask_change_b),
      .dll_reset(dll_reset),
      .faults(faults_ba),
      .arm_id(arm_ba),
      .tx_words(tx_words_b),
      .tx_valid(tx_valid_b),
      .tx_ready(tx_ready_b),
      .rx_words(rx_words_a),
      .rx_valid(rx_valid_a),
      .rx_err(rx_err_a),
      .detect(detect_ba),
      .fired(fired_ba),
      .done(done_ba),
      .full_words(full_words_ba),
      .nack_words(nack_words_ba),
      .ack_words(ack_words_ba),
      .align_words(align_words_ba),
      .queued(queued_ba),
      .mid_frame(mid_frame_ba)
  );

  // SPACING ON THE LANES
  int unsigned nack_pairs_ab;
  int unsigned nack_pairs_ba;
  int unsigned nack_pairs_abort_ab;
  int unsigned nack_pairs_abort_ba;
  int unsigned nack_close_ab;
  int unsigned nack_close_ba;
  int unsigned nack_least_ab;
  int unsigned nack_least_ba;
  int unsigned ack_pairs_ab;
  int unsigned ack_pairs_ba;
  int unsigned ack_close_ab;
  int unsigned ack_close_ba;
  int unsigned full_pairs_ab;
  int unsigned full_pairs_ba;
  int unsigned full_close_ab;
  int unsigned full_close_ba;

  tb_dll_spacing #(
      .CFG(CFG)
  ) spacing_ab (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .words(rx_words_b),
      .valid(rx_valid_b),
      .nack_pairs(nack_pairs_ab),
      .nack_pairs_abort(nack_pairs_abort_ab),
      .nack_close(nack_close_ab),
      .nack_least(nack_least_ab),
      .ack_pairs(ack_pairs_ab),
      .ack_close(ack_close_ab),
      .full_pairs(full_pairs_ab),
      .full_close(full_close_ab)
  );

  tb_dll_spacing #(
      .CFG(CFG)
  ) spacing_ba (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .words(rx_words_a),
      .valid(rx_valid_a),
      .nack_pairs(nack_pairs_ba),
      .nack_pairs_abort(nack_pairs_abort_ba),
      .nack_close(nack_close_ba),
      .nack_least(nack_least_ba),
      .ack_pairs(ack_pairs_ba),
      .ack_close(ack_close_ba),
      .full_pairs(full_pairs_ba),
      .full_close(full_close_ba)
  );

  // ROLLBACK CYCLES
  // Cycles in which end A loads the SDF of a grant for the VC that it rolls back, the case in
  // which a payload word of that VC could be taken in the same beat.
  int unsigned rollback_grants_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rollback_grants_a <= 0;
    else if (end_a.txb_rollback_valid && end_a.grant_take && end_a.grant.vc == end_a.txb_rollback_vc)
      rollback_grants_a <= rollback_grants_a + 1;
  end

  // SCOREBOARDS
  logic [MAX_VCS-1:0][31:0] delivered_ab;
  logic [MAX_VCS-1:0][31:0] delivered_ba;
  logic [31:0] bc_delivered_ab;
  logic [31:0] bc_delivered_ba;
  logic [31:0] bc_taken_ab;
  logic [31:0] bc_taken_ba;
  logic [31:0] fct_pending_ab;
  logic [31:0] fct_pending_ba;
  logic [31:0] lost_words_ab;
  logic [31:0] lost_words_ba;
  logic [31:0] lost_bc_ab;
  logic [31:0] lost_bc_ba;

  tb_dll_scoreboard #(
      .CFG(CFG),
      .NEAR_ID(0)
  ) score_ab (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .near_knobs(knobs_a),
      .near_committed(committed_a),
      .near_bc_req(bc_req_a),
      .near_bc_take(bc_take_a),
      .near_fct_req(fct_req_a),
      .near_fct_take(fct_take_a),
      .rxd_words(rxd_words_b),
      .rxd_valid(script_on ? '0 : rxd_valid_b),
      .rxd_vc(rxd_vc_b),
      .bc_rx(script_on ? sdl_bc_req_t'('0) : bc_rx_b),
      .fct_rx(script_on ? sdl_fct_t'('0) : fct_rx_b),
      .delivered(delivered_ab),
      .bc_delivered(bc_delivered_ab),
      .bc_taken(bc_taken_ab),
      .fct_pending(fct_pending_ab),
      .lost_words(lost_words_ab),
      .lost_bc(lost_bc_ab)
  );

  tb_dll_scoreboard #(
      .CFG(CFG),
      .NEAR_ID(1)
  ) score_ba (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .near_knobs(knobs_b),
      .near_committed(committed_b),
      .near_bc_req(bc_req_b),
      .near_bc_take(bc_take_b),
      .near_fct_req(fct_req_b),
      .near_fct_take(fct_take_b),
      .rxd_words(rxd_words_a),
      .rxd_valid(rxd_valid_a),
      .rxd_vc(rxd_vc_a),
      .bc_rx(bc_rx_a),
      .fct_rx(fct_rx_a),
      .delivered(delivered_ba),
      .bc_delivered(bc_delivered_ba),
      .bc_taken(bc_taken_ba),
      .fct_pending(fct_pending_ba),
      .lost_words(lost_words_ba),
      .lost_bc(lost_bc_ba)
  );

  // EPISODES AND WINDOWS
  logic [31:0] bc_base_ab;
  logic [31:0] bc_base_ba;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_base_ab <= '0;
      bc_base_ba <= '0;
    end else if (dll_reset) begin
      bc_base_ab <= bc_taken_ab;
      bc_base_ba <= bc_taken_ba;
    end
  end

  int unsigned episodes_rrx_a;
  int unsigned episodes_rrx_b;
  int unsigned episodes_rtx_a;
  int unsigned episodes_rtx_b;
  int unsigned exits_a;
  int unsigned exits_b;
  int unsigned frame_errors_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      episodes_rrx_a <= 0;
      episodes_rrx_b <= 0;
      episodes_rtx_a <= 0;
      episodes_rtx_b <= 0;
      exits_a <= 0;
      exits_b <= 0;
      frame_errors_b <= 0;
    end else begin
      if (rrx_ev_a.ev_episode) episodes_rrx_a <= episodes_rrx_a + 1;
      if (rrx_ev_b.ev_episode) episodes_rrx_b <= episodes_rrx_b + 1;
      if (rtx_ev_a.ev_episode) episodes_rtx_a <= episodes_rtx_a + 1;
      if (rtx_ev_b.ev_episode) episodes_rtx_b <= episodes_rtx_b + 1;
      if (end_a.bc_exit) exits_a <= exits_a + 1;
      if (end_b.bc_exit) exits_b <= exits_b + 1;
      frame_errors_b <= frame_errors_b + 32'(rrx_ev_b.ev_frame_err);
      if (dll_reset) begin
        exits_a <= 0;
        exits_b <= 0;
      end
      // A broadcast is acknowledged only after it leaves the far FIFO, so the near end can
      // hold no more than the B window beyond the far end's exits.
      if (!dll_reset && bc_taken_ab - bc_base_ab > exits_b + B_WINDOW)
        tb_error("end A took more broadcasts than the B window allows");
      if (!dll_reset && bc_taken_ba - bc_base_ba > exits_a + B_WINDOW)
        tb_error("end B took more broadcasts than the B window allows");
    end
  end

  // DELAYED FLAG
  int unsigned bc_first_a;
  int unsigned bc_first_b;
  int unsigned bc_resent_a;
  int unsigned bc_resent_b;

  tb_dll_bc_check #(
      .CFG(CFG),
      .END_ID(0)
  ) bc_check_a (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .bc_take(bc_take_a),
      .episodes(episodes_rtx_a),
      .tx_words(tx_words_a),
      .tx_valid(tx_valid_a),
      .tx_ready(tx_ready_a),
      .first_copies(bc_first_a),
      .resent_copies(bc_resent_a)
  );

  tb_dll_bc_check #(
      .CFG(CFG),
      .END_ID(1)
  ) bc_check_b (
      .clk(clk),
      .rst_n(rst_n),
      .dll_reset(dll_reset),
      .bc_take(bc_take_b),
      .episodes(episodes_rtx_b),
      .tx_words(tx_words_b),
      .tx_valid(tx_valid_b),
      .tx_ready(tx_ready_b),
      .first_copies(bc_first_b),
      .resent_copies(bc_resent_b)
  );

  // LINE RATE
  // Beats taken with fewer than DP words, counted only while measure_rate is set.
  logic measure_rate = 1'b0;
  logic rate_clear = 1'b0;
  int unsigned rate_cycles;
  int unsigned bubbles_a;
  int unsigned bubbles_b;
  int unsigned words_a;
  int unsigned words_b;

  always @(posedge clk) begin
    if (rate_clear) begin
      rate_cycles <= 0;
      bubbles_a <= 0;
      bubbles_b <= 0;
      words_a <= 0;
      words_b <= 0;
    end else if (measure_rate) begin
      rate_cycles <= rate_cycles + 1;
      if (tx_ready_a && tx_valid_a != '1) bubbles_a <= bubbles_a + 1;
      if (tx_ready_b && tx_valid_b != '1) bubbles_b <= bubbles_b + 1;
      if (tx_ready_a) words_a <= words_a + $countones(tx_valid_a);
      if (tx_ready_b) words_b <= words_b + $countones(tx_valid_b);
    end
  end

  // EVENT TRACE
  always @(posedge clk) begin
    if (rst_n && $test$plusargs("TRACE")) begin
      if (rrx_ev_a != '0) $display("rrx A %0d: %p", cycle, rrx_ev_a);
      if (rrx_ev_b != '0) $display("rrx B %0d: %p", cycle, rrx_ev_b);
      if (rtx_ev_a != '0) $display("rtx A %0d: %p", cycle, rtx_ev_a);
      if (rtx_ev_b != '0) $display("rtx B %0d: %p", cycle, rtx_ev_b);
    end
  end

  // RETRY TIMING
  // NACK at the transmitter to the ALIGN word of the resend, and error word at the receiver
  // to the NACK word on the same end's transmit stream.
  typedef struct {
    int unsigned count;
    int unsigned min;
    int unsigned max;
  } timing_t;

  timing_t resend_time;
  timing_t nack_time;

  function automatic void timing_add(ref timing_t t, input int unsigned value);
    if (t.count == 0 || value < t.min) t.min = value;
    if (t.count == 0 || value > t.max) t.max = value;
    t.count++;
  endfunction

  function automatic bit has_word(input sdl_word_t [DP-1:0] words, input logic [DP-1:0] valid,
                                  input sdl_cw_e cw);
    for (int j = 0; j < DP; j++) begin
      if (valid[j] && is_cw(words[j]) && cw_of(words[j].data) == cw) return 1;
    end
    return 0;
  endfunction

  logic pol_a;
  logic pol_b;
  logic [31:0] nack_at_a;
  logic [31:0] nack_at_b;
  logic wait_align_a;
  logic wait_align_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_a = 1'b0;
      pol_b = 1'b0;
      wait_align_a = 1'b0;
      wait_align_b = 1'b0;
    end else begin
      if (wait_align_a && has_word(tx_words_a, tx_valid_a, CW_ALIGN)) begin
        timing_add(resend_time, cycle - nack_at_a);
        wait_align_a = 1'b0;
      end
      if (wait_align_b && has_word(tx_words_b, tx_valid_b, CW_ALIGN)) begin
        timing_add(resend_time, cycle - nack_at_b);
        wait_align_b = 1'b0;
      end
      if (nack_rx_a.valid && nack_rx_a.pol != pol_a) begin
        pol_a = ~pol_a;
        nack_at_a = cycle;
        wait_align_a = 1'b1;
      end
      if (nack_rx_b.valid && nack_rx_b.pol != pol_b) begin
        pol_b = ~pol_b;
        nack_at_b = cycle;
        wait_align_b = 1'b1;
      end
      if (dll_reset || mask_change_a) wait_align_a = 1'b0;
      if (dll_reset || mask_change_b) wait_align_b = 1'b0;
      if (dll_reset) begin
        pol_a = 1'b0;
        pol_b = 1'b0;
      end
    end
  end

  // A detection is timed only when it starts an episode, which the event shows two cycles later.
  logic [31:0] detect_at_a;
  logic [31:0] detect_at_b;
  logic track_a;
  logic track_b;
  logic [31:0] nack_out_a;
  logic [31:0] nack_out_b;
  logic nack_seen_a;
  logic nack_seen_b;
  logic episode_seen_a;
  logic episode_seen_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_a = 1'b0;
      track_b = 1'b0;
    end else begin
      if (track_b) begin
        if (!nack_seen_b && has_word(tx_words_b, tx_valid_b, CW_NACK)) begin
          nack_seen_b = 1'b1;
          nack_out_b  = cycle;
        end
        if (rrx_ev_b.ev_episode) episode_seen_b = 1'b1;
        if (episode_seen_b && nack_seen_b) begin
          timing_add(nack_time, nack_out_b - detect_at_b);
          track_b = 1'b0;
        end else if (cycle - detect_at_b > 40) begin
          track_b = 1'b0;
        end
      end
      if (track_a) begin
        if (!nack_seen_a && has_word(tx_words_a, tx_valid_a, CW_NACK)) begin
          nack_seen_a = 1'b1;
          nack_out_a  = cycle;
        end
        if (rrx_ev_a.ev_episode) episode_seen_a = 1'b1;
        if (episode_seen_a && nack_seen_a) begin
          timing_add(nack_time, nack_out_a - detect_at_a);
          track_a = 1'b0;
        end else if (cycle - detect_at_a > 40) begin
          track_a = 1'b0;
        end
      end
      if (detect_ab && !track_b) begin
        track_b = 1'b1;
        detect_at_b = cycle;
        nack_seen_b = 1'b0;
        episode_seen_b = 1'b0;
      end
      if (detect_ba && !track_a) begin
        track_a = 1'b1;
        detect_at_a = cycle;
        nack_seen_a = 1'b0;
        episode_seen_a = 1'b0;
      end
    end
  end

  // CASE CONTROL
  int unsigned expected_a;  // episodes at end A's receiver
  int unsigned expected_b;
  int unsigned case_start;
  int unsigned seed;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic end_knobs_t default_end(input int unsigned id);
    end_knobs_t k;
    k = '0;
    k.seed = 32'(seed * 7919 + id);
    for (int v = 0; v < int'(NV); v++) k.words[v] = LARGE ? 16'd1200 : 16'd2000;
    k.bc_count = 16'd40;
    k.source_pct = 8'd60;
    k.bc_pct = 8'd5;
    k.bc_sink_pct = 8'd50;
    k.fct_pct = 8'd50;
    k.grant_pct = 8'd80;
    k.len_cap = 7'd64;
    k.len_random = 1'b1;
    return k;
  endfunction

  function automatic chan_knobs_t default_chan(input int unsigned id);
    chan_knobs_t k;
    k.seed = 32'(seed * 104729 + id);
    k.delay = 16'd6;
    k.ready_pct = 8'd85;
    k.throttle_pct = 8'd5;
    k.idle_pct = 8'd5;
    k.mask_drop_cycles = 2'd1;
    return k;
  endfunction

  task automatic setup(input string name, input int unsigned case_seed);
    case_name = name;
    errors = 0;
    seed = case_seed;
    knobs_a = default_end(0);
    knobs_b = default_end(1);
    chan_knobs_ab = default_chan(0);
    chan_knobs_ba = default_chan(1);
    faults_ab = '0;
    faults_ba = '0;
    expected_a = 0;
    expected_b = 0;
    resend_time = '{0, 0, 0};
    nack_time = '{0, 0, 0};
  endtask

  // Reset, then bring the link up as the multi-lane layer does: link_up, mask_change and dll_reset.
  task automatic start();
    rst_n = 1'b0;
    link_up = 1'b0;
    dll_reset_next = 1'b0;
    mask_change_a = 1'b0;
    mask_change_b = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (6) @(posedge clk);
    link_event(1'b1);
    case_start = cycle;
  endtask

  // A link-up with a DLL reset shows dll_reset_next in the cycle before.
  task automatic link_event(input bit up);
    if (up) begin
      dll_reset_next <= 1'b1;
      @(posedge clk);
      dll_reset_next <= 1'b0;
    end
    link_up <= up;
    mask_change_a <= 1'b1;
    mask_change_b <= 1'b1;
    @(posedge clk);
    mask_change_a <= 1'b0;
    mask_change_b <= 1'b0;
  endtask

  // The link comes back without a peer reset, as after a cable outage.
  task automatic link_restart_event();
    link_up <= 1'b1;
    mask_change_a <= 1'b1;
    mask_change_b <= 1'b1;
    link_restart <= 1'b1;
    @(posedge clk);
    mask_change_a <= 1'b0;
    mask_change_b <= 1'b0;
    link_restart <= 1'b0;
  endtask

  task automatic stop_sources();
    knobs_a.words = '0;
    knobs_b.words = '0;
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
  endtask

  function automatic bit drained();
    for (int v = 0; v < int'(NV); v++) begin
      if (written_a[v] < 32'(knobs_a.words[v]) || delivered_ab[v] != written_a[v]) return 0;
      if (written_b[v] < 32'(knobs_b.words[v]) || delivered_ba[v] != written_b[v]) return 0;
    end
    if (bc_req_a.valid || bc_req_b.valid) return 0;
    if (bc_taken_ab < 32'(knobs_a.bc_count) || bc_taken_ba < 32'(knobs_b.bc_count)) return 0;
    if (bc_delivered_ab != bc_taken_ab || bc_delivered_ba != bc_taken_ba) return 0;
    if (fct_pending_ab != 0 || fct_pending_ba != 0) return 0;
    if (frames_open_a != 0 || frames_open_b != 0) return 0;
    if (int'(retry_free_a) != CFG.retry_words || int'(retry_free_b) != CFG.retry_words) return 0;
    return 1;
  endfunction

  function automatic logic [31:0] total(input logic [MAX_VCS-1:0][31:0] counts);
    logic [31:0] sum;
    sum = '0;
    for (int v = 0; v < int'(NV); v++) sum += counts[v];
    return sum;
  endfunction

  function automatic string status();
    string s;
    s = $sformatf(
        "A->B delivered %0d of %0d words, bc %0d of %0d; B->A %0d of %0d, bc %0d of %0d; ",
        total(
            delivered_ab
        ),
        total(
            written_a
        ),
        bc_delivered_ab,
        bc_taken_ab,
        total(
            delivered_ba
        ),
        total(
            written_b
        ),
        bc_delivered_ba,
        bc_taken_ba
    );
    s = {
      s,
      $sformatf(
          "retry free %0d and %0d of %0d, frames open %0d and %0d, queued %0d and %0d",
          retry_free_a,
          retry_free_b,
          CFG.retry_words,
          frames_open_a,
          frames_open_b,
          queued_ab,
          queued_ba
      )
    };
    return s;
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Arm faults on both channels, optionally change a transmit mask in the middle of a data
  // frame, wait until each fault has hit, let the retry settle and count the episodes.
  task automatic inject2(input fault_t ab0, input fault_t ab1, input fault_t ba0, input fault_t ba1,
                         input int unsigned expect_b, input int unsigned expect_a,
                         input int unsigned mask_at, input string what);
    int unsigned before_a;
    int unsigned before_b;
    int unsigned waited;
    logic [MAX_FAULTS-1:0] want_ab;
    logic [MAX_FAULTS-1:0] want_ba;
    int unsigned got_a;
    int unsigned got_b;

    before_a = episodes_rrx_a;
    before_b = episodes_rrx_b;
    want_ab  = {2'b00, ab1.valid, ab0.valid};
    want_ba  = {2'b00, ba1.valid, ba0.valid};
    @(posedge clk);
    faults_ab <= {fault_t'(0), fault_t'(0), ab1, ab0};
    faults_ba <= {fault_t'(0), fault_t'(0), ba1, ba0};
    arm_ab <= arm_ab + 1;
    arm_ba <= arm_ba + 1;
    wait_cycles(2);
    if (mask_at == 1) mask_change_mid_frame(1'b1);
    if (mask_at == 2) mask_change_mid_frame(1'b0);
    waited = 0;
    while (((done_ab & want_ab) != want_ab || (done_ba & want_ba) != want_ba) &&
           waited < FAULT_WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if ((done_ab & want_ab) != want_ab || (done_ba & want_ba) != want_ba)
      tb_error($sformatf("%s: fault never hit the stream", what));
    wait_cycles(settle_cycles());
    got_a = episodes_rrx_a - before_a;
    got_b = episodes_rrx_b - before_b;
    if (got_b != expect_b || got_a != expect_a)
      tb_error($sformatf(
               "%s: retry episodes %0d at B and %0d at A, expected %0d and %0d",
               what,
               got_b,
               got_a,
               expect_b,
               expect_a
               ));
    expected_a += expect_a;
    expected_b += expect_b;
    faults_ab <= '0;
    faults_ba <= '0;
    @(posedge clk);
  endtask

  task automatic inject(input bit to_b, input fault_t first, input fault_t second,
                        input int unsigned expect_episodes, input string what);
    if (to_b) inject2(first, second, '0, '0, expect_episodes, 0, 0, what);
    else inject2('0, '0, first, second, 0, expect_episodes, 0, what);
  endtask

  function automatic int unsigned settle_cycles();
    int unsigned longest;
    longest = (chan_knobs_ab.delay > chan_knobs_ba.delay) ? chan_knobs_ab.delay : chan_knobs_ba.delay;
    return 4 * longest + (LARGE ? 900 : 700);
  endfunction

  function automatic fault_t no_fault();
    return '0;
  endfunction

  // Run until everything is delivered and released, then check the counts of the case.
  task automatic finish(input int unsigned settle = 300);
    int unsigned limit;
    limit = cycle + WATCHDOG_CYCLES;
    while (!drained() && cycle < limit) @(posedge clk);
    if (!drained()) tb_error($sformatf("watchdog after %0d cycles: %s", WATCHDOG_CYCLES, status()));
    wait_cycles(settle);
    if (!drained()) tb_error($sformatf("traffic after the drain: %s", status()));
    if (episodes_rrx_b != expected_b)
      tb_error($sformatf("%0d retry episodes at B, expected %0d", episodes_rrx_b, expected_b));
    if (episodes_rrx_a != expected_a)
      tb_error($sformatf("%0d retry episodes at A, expected %0d", episodes_rrx_a, expected_a));
    if (episodes_rtx_a != episodes_rrx_b)
      tb_error(
          $sformatf(
          "%0d resend episodes at A for %0d receive episodes at B", episodes_rtx_a, episodes_rrx_b
          ));
    if (episodes_rtx_b != episodes_rrx_a)
      tb_error(
          $sformatf(
          "%0d resend episodes at B for %0d receive episodes at A", episodes_rtx_b, episodes_rrx_a
          ));
    $display(
        "  %s: %0d cycles, frames %0d and %0d, episodes A %0d B %0d, lost words %0d and %0d, lost broadcasts %0d and %0d",
        case_name, cycle - case_start, frames_started_a, frames_started_b, episodes_rrx_a,
        episodes_rrx_b, lost_words_ab, lost_words_ba, lost_bc_ab, lost_bc_ba);
    $display(
        "  control words: FULL %0d and %0d, NACK %0d and %0d; broadcast copies first %0d and %0d, resent %0d and %0d",
        full_words_ab, full_words_ba, nack_words_ab, nack_words_ba, bc_first_a, bc_first_b,
        bc_resent_a, bc_resent_b);
    if (resend_time.count != 0 || nack_time.count != 0)
      $display(
          "  timing: nack_rx to ALIGN on tx_words %0d samples, %0d to %0d cycles (budget %0d); error word at rrx to NACK on tx_words %0d samples, %0d to %0d cycles (budget %0d)",
          resend_time.count,
          resend_time.min,
          resend_time.max,
          RESEND_BUDGET,
          nack_time.count,
          nack_time.min,
          nack_time.max,
          NACK_BUDGET
      );
  endtask

  // Wait for a data frame in the middle of its payload on one stream, then pulse mask_change.
  task automatic mask_change_mid_frame(input bit at_a);
    int unsigned waited;
    waited = 0;
    while (!(at_a ? mid_frame_ab : mid_frame_ba) && waited < FAULT_WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= FAULT_WAIT_CYCLES) tb_error("no data frame open for the mask change");
    if (at_a) mask_change_a <= 1'b1;
    else mask_change_b <= 1'b1;
    @(posedge clk);
    mask_change_a <= 1'b0;
    mask_change_b <= 1'b0;
  endtask

  `include "tb_dll_cases.svh"
  `include "tb_dll_script_cases.svh"

  // RUN
  task automatic run_one(input string name, input int unsigned case_seed);
    bit found;
    setup(name, case_seed);
    run_case(name, found);
    if (!found) begin
      $display("FAIL %s seed %0d: no such case", name, case_seed);
      failed++;
    end else if (errors == 0) begin
      $display("PASS %s seed %0d", name, case_seed);
      passed++;
    end else begin
      $display("FAIL %s seed %0d: %0d errors", name, case_seed, errors);
      failed++;
    end
  endtask

  initial begin
    string name;
    string list;
    int unsigned case_seed;
    int fd;
    int got;

    $display("data link layer unit testbench, %s build", LARGE ? "large" : "small");
    if ($value$plusargs("TEST=%s", name)) begin
      if (!$value$plusargs("SEED=%d", case_seed)) case_seed = 1;
      run_one(name, case_seed);
    end else begin
      if (!$value$plusargs("LIST=%s", list)) list = "dv/unit/dll/dll.list";
      fd = $fopen(list, "r");
      if (fd == 0) begin
        $display("FAIL cannot open case list %s", list);
        failed++;
      end else begin
        while (!$feof(
            fd
        )) begin
          got = $fscanf(fd, "%s %d\n", name, case_seed);
          if (got == 2) run_one(name, case_seed);
          else if (got > 0) begin
            $display("FAIL unparsed line in %s", list);
            failed++;
          end
        end
        $fclose(fd);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
