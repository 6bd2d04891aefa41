  // CASES

  task automatic endless_traffic();
    for (int v = 0; v < int'(NV); v++) begin
      knobs_a.words[v] = 16'hFFFF;
      knobs_b.words[v] = 16'hFFFF;
    end
    knobs_a.bc_count = 16'hFFFF;
    knobs_b.bc_count = 16'hFFFF;
  endtask

  function automatic fault_t fault_burst(input frame_kind_e kind, input int unsigned position,
                                         input fault_action_e action, input int unsigned length);
    fault_t f;
    f = fault_at(kind, position, action, cycle);
    f.length = 8'(length);
    return f;
  endfunction

  function automatic fault_t fault_after_resend(input frame_kind_e kind, input int unsigned position,
                                                input fault_action_e action);
    fault_t f;
    f = fault_at(kind, position, action, cycle);
    f.after_resend = 1'b1;
    return f;
  endfunction

  task automatic case_clean();
    knobs_a.bc_count = 16'd60;
    knobs_b.bc_count = 16'd60;
    knobs_a.bc_pct = 8'd10;
    knobs_b.bc_pct = 8'd10;
    knobs_a.undelayed = 1'b1;
    knobs_b.undelayed = 1'b1;
    start();
    finish();
    if (total(delivered_ab) == 0 || total(delivered_ba) == 0) tb_error("no traffic delivered");
  endtask

  // Every word position of a full data frame, one fault each, alternating flips and error words.
  task automatic case_positions_data();
    endless_traffic();
    knobs_a.len_random = 1'b0;
    knobs_b.len_random = 1'b0;
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    knobs_a.bc_pct = 8'd2;
    knobs_b.bc_pct = 8'd2;
    start();
    wait_cycles(300);
    for (int p = 0; p <= MAX_FRAME_WORDS + 1; p++) begin
      inject((p % 4) < 2, fault_at(FK_DATA, (p > MAX_FRAME_WORDS) ? POS_END : p,
                                   (p % 2 == 0) ? FA_FLIP : FA_ERR, cycle), '0, 1,
             $sformatf("data frame word %0d", p));
    end
    stop_sources();
    finish();
  endtask

  task automatic case_positions_bc();
    int unsigned positions[4] = '{0, 1, 2, POS_END};
    endless_traffic();
    knobs_a.bc_pct = 8'd30;
    knobs_b.bc_pct = 8'd30;
    knobs_a.bc_sink_pct = 8'd80;
    knobs_b.bc_sink_pct = 8'd80;
    start();
    wait_cycles(300);
    for (int i = 0; i < 16; i++) begin
      inject(i < 8, fault_at(FK_BC, positions[i%4], (i % 8 < 4) ? FA_FLIP : FA_ERR, cycle), '0, 1,
             $sformatf("broadcast frame word %0d", positions[i%4]));
    end
    stop_sources();
    finish();
  endtask

  task automatic case_positions_fct();
    endless_traffic();
    start();
    wait_cycles(300);
    for (int i = 0; i < 8; i++) begin
      inject(i < 4, fault_at(FK_FCT, (i % 2 == 0) ? 0 : POS_END, (i % 4 < 2) ? FA_FLIP : FA_ERR, cycle),
             '0, 1, $sformatf("FCT frame %s", (i % 2 == 0) ? "SFCT" : "END"));
    end
    stop_sources();
    finish();
  endtask

  task automatic case_positions_idle();
    endless_traffic();
    knobs_a.source_pct = 8'd3;
    knobs_b.source_pct = 8'd3;
    knobs_a.bc_pct = 8'd1;
    knobs_b.bc_pct = 8'd1;
    start();
    wait_cycles(300);
    for (int i = 0; i < 8; i++) begin
      inject(i < 4, fault_at(FK_IDLE, (i % 2 == 0) ? 0 : POS_END, (i % 4 < 2) ? FA_FLIP : FA_ERR, cycle),
             '0, 1, $sformatf("idle frame %s", (i % 2 == 0) ? "SIF" : "END"));
    end
    stop_sources();
    finish();
  endtask

  // ACK, NACK and FULL corrupted. The long channel fills the retry buffer, so FULL is sent.
  task automatic case_control_words();
    endless_traffic();
    knobs_a.len_cap = 7'd16;
    knobs_b.len_cap = 7'd16;
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    chan_knobs_ab.delay = LARGE ? 16'd300 : 16'd100;
    chan_knobs_ba.delay = LARGE ? 16'd300 : 16'd100;
    start();
    wait_cycles(600);
    inject(1, fault_at(FK_ACK, 0, FA_FLIP, cycle), '0, 1, "ACK with a flipped bit");
    inject(0, fault_at(FK_ACK, 0, FA_ERR, cycle), '0, 1, "ACK as an error word");
    inject(1, fault_at(FK_FULL, 0, FA_FLIP, cycle), '0, 1, "FULL with a flipped bit");
    inject(0, fault_at(FK_FULL, 0, FA_ERR, cycle), '0, 1, "FULL as an error word");
    inject2(fault_at(FK_DATA, 6, FA_ERR, cycle), '0, fault_at(FK_NACK, 0, FA_FLIP, cycle), '0, 1, 1, 0,
            "NACK with a flipped bit");
    inject2(fault_at(FK_NACK, 0, FA_ERR, cycle), '0, fault_at(FK_DATA, 9, FA_FLIP, cycle), '0, 1, 1, 0,
            "NACK as an error word");
    stop_sources();
    finish();
  endtask

  // The NACK is lost, and the receiver repeats it on the next old-polarity frame.
  task automatic case_lost_nack();
    logic [31:0] nacks_before;
    fault_t drop;
    endless_traffic();
    chan_knobs_ab.delay = 16'd12;
    chan_knobs_ba.delay = 16'd12;
    start();
    wait_cycles(400);
    for (int round = 0; round < 4; round++) begin
      drop = fault_at(FK_NACK, 0, FA_DROP, cycle);
      drop.hits = 8'(1 + round % 2);
      nacks_before = (round < 2) ? nack_words_ba : nack_words_ab;
      if (round < 2) inject2(fault_at(FK_DATA, 5 + round, FA_ERR, cycle), '0, drop, '0, 1, 0, 0,
                             $sformatf("%0d NACK lost", drop.hits));
      else inject2(drop, '0, fault_at(FK_DATA, 5 + round, FA_ERR, cycle), '0, 0, 1, 0,
                   $sformatf("%0d NACK lost", drop.hits));
      if (((round < 2) ? nack_words_ba : nack_words_ab) - nacks_before < 32'(drop.hits) + 1)
        tb_error("NACK not repeated after it was lost");
    end
    stop_sources();
    finish();
  endtask

  // An error during the resend opens a second episode from the new acknowledgment point.
  task automatic case_second_error();
    endless_traffic();
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    knobs_a.bc_pct = 8'd10;
    knobs_b.bc_pct = 8'd10;
    chan_knobs_ab.delay = 16'd24;
    chan_knobs_ba.delay = 16'd24;
    start();
    wait_cycles(600);
    inject(1, fault_at(FK_DATA, 5, FA_ERR, cycle), fault_after_resend(FK_DATA, 2, FA_FLIP), 2,
           "data error, then a flip in a resent data frame");
    inject(1, fault_at(FK_DATA, 9, FA_FLIP, cycle), fault_after_resend(FK_START, 0, FA_ERR), 2,
           "data flip, then an error word on a resent start word");
    inject(0, fault_at(FK_DATA, 17, FA_ERR, cycle), fault_after_resend(FK_DATA, POS_END, FA_FLIP), 2,
           "data error, then a flip in a resent END");
    inject(0, fault_at(FK_FCT, 0, FA_FLIP, cycle), fault_after_resend(FK_ANY, 0, FA_ERR), 2,
           "FCT flip, then an error word in the resend");
    stop_sources();
    finish();
  endtask

  task automatic case_burst();
    endless_traffic();
    knobs_a.len_random = 1'b0;
    knobs_b.len_random = 1'b0;
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    start();
    wait_cycles(400);
    inject(1, fault_burst(FK_DATA, 20, FA_ERR, 8), '0, 1, "8 error words");
    inject(1, fault_burst(FK_DATA, 60, FA_FLIP, 10), '0, 1, "10 flipped words across two frames");
    inject(0, fault_burst(FK_DATA, 30, FA_DROP, 4), '0, 1, "4 words lost");
    // The burst must end before the resend can come back, or it also hits the resend.
    inject(0, fault_burst(FK_ANY, 0, FA_ERR, 12), '0, 1, "12 error words");
    stop_sources();
    finish();
  endtask

  // Broadcasts back to back with errors in them, and in the B resend burst.
  task automatic case_bc_burst();
    int unsigned positions[4] = '{0, 1, 2, POS_END};
    endless_traffic();
    knobs_a.bc_pct = 8'd100;
    knobs_b.bc_pct = 8'd100;
    knobs_a.bc_sink_pct = 8'd100;
    knobs_b.bc_sink_pct = 8'd100;
    chan_knobs_ab.delay = 16'd16;
    chan_knobs_ba.delay = 16'd16;
    start();
    wait_cycles(400);
    for (int i = 0; i < 8; i++) begin
      inject(i % 2 == 0, fault_at(FK_BC, positions[i%4], FA_FLIP, cycle), '0, 1,
             $sformatf("back-to-back broadcast word %0d", positions[i%4]));
    end
    for (int i = 0; i < 4; i++) begin
      inject(i % 2 == 0, fault_at(FK_DATA, 4 + i, FA_ERR, cycle),
             fault_after_resend(FK_BC, positions[i], FA_FLIP), 2,
             $sformatf("broadcast word %0d in the B resend burst", positions[i]));
    end
    stop_sources();
    finish();
  endtask

  // The broadcast sink at B stops: nothing is lost and no broadcast goes beyond the window.
  task automatic case_bc_stall();
    endless_traffic();
    knobs_a.bc_pct = 8'd60;
    knobs_b.bc_pct = 8'd60;
    knobs_b.bc_sink_stall = 1'b1;
    start();
    wait_cycles(4000);
    if (bc_held_max_b != B_WINDOW)
      tb_error($sformatf("stalled sink holds %0d broadcasts, expected the full window of %0d",
                         bc_held_max_b, B_WINDOW));
    if (bc_taken_ab > B_WINDOW) tb_error("end A took broadcasts beyond the window of the stalled sink");
    knobs_b.bc_sink_stall = 1'b0;
    wait_cycles(2000);
    stop_sources();
    finish();
  endtask

  // Model case RM-1: the last ACK is lost on an idle link, and FULL gets the frames released.
  task automatic case_trailing_ack();
    logic [31:0] full_before;
    fault_t drop;
    int unsigned waited;
    for (int v = 0; v < int'(NV); v++) begin
      knobs_a.words[v] = 16'd300;
      knobs_b.words[v] = 16'd0;
    end
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
    chan_knobs_ab.delay = 16'd20;
    chan_knobs_ba.delay = 16'd20;
    start();
    waited = 0;
    while ((total(written_a) < 300 * NV || total(committed_a) != total(written_a)) && waited < WATCHDOG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    full_before = full_words_ab;
    drop = fault_at(FK_ACK, 0, FA_DROP, cycle);
    drop.hits = 8'd0;
    drop.to_cycle = cycle + 200;
    inject(0, drop, '0, 0, "trailing ACKs lost");
    if (fired_ba[0] == 0) tb_error("no ACK was dropped");
    finish();
    if (full_words_ab == full_before) tb_error("no FULL sent after the trailing ACK was lost");
  endtask

  // Model case RM-2: one VC, bursts of words that are not multiples of 64, and no frame stalls.
  task automatic case_grant_length();
    knobs_a.words[0] = 16'd3000;
    knobs_b.words[0] = 16'd3000;
    for (int v = 1; v < int'(NV); v++) begin
      knobs_a.words[v] = '0;
      knobs_b.words[v] = '0;
    end
    knobs_a.chunk = 8'd100;
    knobs_b.chunk = 8'd100;
    knobs_a.len_random = 1'b0;
    knobs_b.len_random = 1'b0;
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    knobs_a.grant_pct = 8'd100;
    knobs_b.grant_pct = 8'd100;
    start();
    finish();
  endtask

  // Model case RM-3: maximum frames back to back at full rate, some with 1-word frames between.
  task automatic case_max_frames();
    for (int v = 0; v < int'(NV); v++) begin
      knobs_a.words[v] = LARGE ? 16'd1500 : 16'd4000;
      knobs_b.words[v] = LARGE ? 16'd1500 : 16'd4000;
    end
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    knobs_a.grant_pct = 8'd100;
    knobs_b.grant_pct = 8'd100;
    knobs_a.fct_pct = 8'd100;
    knobs_b.fct_pct = 8'd100;
    knobs_a.len_pattern = {7'd64, 7'd64, 7'd64, 7'd1, 7'd64, 7'd1, 7'd64, 7'd64};
    knobs_b.len_pattern = knobs_a.len_pattern;
    knobs_a.pattern_len = 4'd8;
    knobs_b.pattern_len = 4'd8;
    chan_knobs_ab.ready_pct = 8'd100;
    chan_knobs_ba.ready_pct = 8'd100;
    chan_knobs_ab.throttle_pct = '0;
    chan_knobs_ba.throttle_pct = '0;
    chan_knobs_ab.idle_pct = '0;
    chan_knobs_ba.idle_pct = '0;
    chan_knobs_ab.delay = 16'd4;
    chan_knobs_ba.delay = 16'd4;
    start();
    finish();
  endtask

  // Model case RM-4: a mask change in a first transmission, with the abort ALIGN corrupted or
  // lost together with the next start word. One episode, nothing spliced or delivered twice.
  task automatic case_abort_lost();
    endless_traffic();
    knobs_a.len_random = 1'b0;
    knobs_b.len_random = 1'b0;
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    chan_knobs_ab.delay = 16'd10;
    chan_knobs_ba.delay = 16'd10;
    start();
    wait_cycles(400);
    inject2(fault_at(FK_ALIGN, 0, FA_ERR, cycle), '0, '0, '0, 1, 0, 1, "abort ALIGN as an error word");
    inject2(fault_at(FK_ALIGN, 0, FA_DROP, cycle), fault_at(FK_START, 0, FA_DROP, cycle), '0, '0, 1, 0, 1,
            "abort ALIGN and the next start word lost");
    inject2('0, '0, fault_at(FK_ALIGN, 0, FA_DROP, cycle), fault_at(FK_START, 0, FA_DROP, cycle), 0, 1, 2,
            "abort ALIGN and the next start word lost, B to A");
    stop_sources();
    finish();
  endtask

  // Mask changes in the middle of frames: abort and rewind with the same polarity, no episode.
  task automatic case_mask_change();
    endless_traffic();
    knobs_a.bc_pct = 8'd20;
    knobs_b.bc_pct = 8'd20;
    chan_knobs_ab.delay = 16'd10;
    chan_knobs_ba.delay = 16'd10;
    start();
    wait_cycles(400);
    for (int i = 0; i < 8; i++) begin
      mask_change_mid_frame(i % 2 == 0);
      wait_cycles(300 + 50 * i);
    end
    for (int i = 0; i < 4; i++) begin
      if (i % 2 == 0) mask_change_a <= 1'b1;
      else mask_change_b <= 1'b1;
      @(posedge clk);
      mask_change_a <= 1'b0;
      mask_change_b <= 1'b0;
      wait_cycles(37 * i + 5);
    end
    stop_sources();
    finish();
    if (align_words_ab == 0 || align_words_ba == 0) tb_error("no abort ALIGN seen");
  endtask

  // Link down and up again with a DLL reset at both ends, in the middle of traffic.
  task automatic case_dll_reset();
    logic [31:0] before_ab;
    logic [31:0] before_ba;
    endless_traffic();
    knobs_a.bc_pct = 8'd20;
    knobs_b.bc_pct = 8'd20;
    chan_knobs_ab.delay = 16'd16;
    chan_knobs_ba.delay = 16'd16;
    start();
    for (int i = 0; i < 3; i++) begin
      wait_cycles(1500 + 700 * i);
      link_event(1'b0);
      wait_cycles(150);
      before_ab = total(delivered_ab);
      before_ba = total(delivered_ba);
      link_event(1'b1);
      wait_cycles(1000);
      if (total(delivered_ab) <= before_ab || total(delivered_ba) <= before_ba)
        tb_error("no traffic delivered after the DLL reset");
    end
    stop_sources();
    finish();
  endtask

  // Isolated errors on a link with no backpressure, timed against the retry budgets.
  task automatic case_retry_timing();
    endless_traffic();
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd5;
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
    chan_knobs_ab.ready_pct = 8'd100;
    chan_knobs_ba.ready_pct = 8'd100;
    chan_knobs_ab.throttle_pct = '0;
    chan_knobs_ba.throttle_pct = '0;
    chan_knobs_ab.idle_pct = '0;
    chan_knobs_ba.idle_pct = '0;
    chan_knobs_ab.delay = 16'd8;
    chan_knobs_ba.delay = 16'd8;
    start();
    wait_cycles(400);
    for (int i = 0; i < 10; i++) begin
      inject(1, fault_at(FK_DATA, 3 + 5 * i, (i % 2 == 0) ? FA_ERR : FA_FLIP, cycle), '0, 1,
             $sformatf("timed error %0d", i));
    end
    for (int i = 0; i < 4; i++) begin
      inject(0, fault_at(FK_ANY, 0, FA_ERR, cycle), '0, 1, $sformatf("timed error B to A %0d", i));
    end
    stop_sources();
    finish();
    if (nack_time.count == 0 || resend_time.count == 0) tb_error("no retry timing measured");
    if (nack_time.max > NACK_BUDGET)
      tb_error($sformatf("error word to NACK took up to %0d cycles, budget %0d", nack_time.max, NACK_BUDGET));
    if (resend_time.max > RESEND_BUDGET)
      tb_error($sformatf("NACK to resend took up to %0d cycles, budget %0d", resend_time.max, RESEND_BUDGET));
  endtask

  // A whole data frame lost on a quiet link: the idle frame that follows shows the gap.
  task automatic case_lost_frame();
    endless_traffic();
    knobs_a.source_pct = 8'd1;
    knobs_b.source_pct = 8'd1;
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
    knobs_a.len_pattern = {8{7'd8}};
    knobs_b.len_pattern = {8{7'd8}};
    knobs_a.pattern_len = 4'd8;
    knobs_b.pattern_len = 4'd8;
    start();
    wait_cycles(400);
    for (int i = 0; i < 6; i++) begin
      inject(i % 2 == 0, fault_burst(FK_DATA, 0, FA_DROP, 10), '0, 1, "data frame lost");
    end
    stop_sources();
    finish();
  endtask

  // Link outages without a peer reset. Each receiver counts one error and starts one episode,
  // and every frame that was unacknowledged at the outage is sent again.
  task automatic case_link_restart();
    int unsigned before_a;
    int unsigned before_b;
    endless_traffic();
    knobs_a.bc_pct = 8'd20;
    knobs_b.bc_pct = 8'd20;
    chan_knobs_ab.delay = 16'd16;
    chan_knobs_ba.delay = 16'd16;
    start();
    for (int i = 0; i < 3; i++) begin
      wait_cycles(1500 + 500 * i);
      before_a = episodes_rrx_a;
      before_b = episodes_rrx_b;
      link_event(1'b0);
      wait_cycles(100 + 40 * i);
      link_restart_event();
      wait_cycles(settle_cycles());
      if (episodes_rrx_a != before_a + 1 || episodes_rrx_b != before_b + 1)
        tb_error($sformatf(
                 "outage %0d: %0d episodes at A and %0d at B, expected one each",
                 i,
                 episodes_rrx_a - before_a,
                 episodes_rrx_b - before_b
                 ));
      expected_a++;
      expected_b++;
    end
    stop_sources();
    finish();
  endtask

  // Maximum frames both ways with no backpressure. Every beat taken is full on both transmit
  // streams, and the far end delivers the words as fast as their frames are sent.
  function automatic int unsigned words_left();
    int unsigned least;
    least = 32'hFFFF_FFFF;
    for (int v = 0; v < int'(NV); v++) begin
      if (32'(knobs_a.words[v]) - committed_a[v] < least) least = 32'(knobs_a.words[v]) - committed_a[v];
      if (32'(knobs_b.words[v]) - committed_b[v] < least) least = 32'(knobs_b.words[v]) - committed_b[v];
    end
    return least;
  endfunction

  task automatic case_line_rate();
    int unsigned lag_start;
    int unsigned lag_end;
    for (int v = 0; v < int'(NV); v++) begin
      knobs_a.words[v] = LARGE ? 16'd3000 : 16'd6000;
      knobs_b.words[v] = LARGE ? 16'd3000 : 16'd6000;
    end
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    knobs_a.grant_pct = 8'd100;
    knobs_b.grant_pct = 8'd100;
    knobs_a.fct_pct = 8'd100;
    knobs_b.fct_pct = 8'd100;
    knobs_a.len_random = 1'b0;
    knobs_b.len_random = 1'b0;
    chan_knobs_ab.ready_pct = 8'd100;
    chan_knobs_ba.ready_pct = 8'd100;
    chan_knobs_ab.throttle_pct = '0;
    chan_knobs_ba.throttle_pct = '0;
    chan_knobs_ab.idle_pct = '0;
    chan_knobs_ba.idle_pct = '0;
    chan_knobs_ab.delay = 16'd4;
    chan_knobs_ba.delay = 16'd4;
    start();
    wait_cycles(300);
    rate_clear <= 1'b1;
    @(posedge clk);
    rate_clear <= 1'b0;
    measure_rate <= 1'b1;
    lag_start = total(committed_a) - total(delivered_ab);
    while (words_left() > 3 * MAX_FRAME_WORDS) @(posedge clk);
    lag_end = total(committed_a) - total(delivered_ab);
    measure_rate <= 1'b0;
    @(posedge clk);
    $display(
        "  line rate: %0d cycles, %0d and %0d words sent (%0d%% and %0d%% of the beats), %0d and %0d beats with an empty slot, delivery lag %0d to %0d words",
        rate_cycles, words_a, words_b, 100 * words_a / (DP * rate_cycles),
        100 * words_b / (DP * rate_cycles), bubbles_a, bubbles_b, lag_start, lag_end);
    if (rate_cycles < 1000) tb_error($sformatf("measured only %0d cycles", rate_cycles));
    if (bubbles_a != 0 || bubbles_b != 0)
      tb_error($sformatf("beats with an empty slot: %0d at A and %0d at B", bubbles_a, bubbles_b));
    if (lag_end > lag_start + 2 * MAX_FRAME_WORDS)
      tb_error($sformatf("delivery fell behind from %0d to %0d words", lag_start, lag_end));
    finish();
  endtask

  task automatic run_case(input string name, output bit found);
    found = 1'b1;
    case (name)
      "clean": case_clean();
      "positions_data": case_positions_data();
      "positions_bc": case_positions_bc();
      "positions_fct": case_positions_fct();
      "positions_idle": case_positions_idle();
      "control_words": case_control_words();
      "lost_nack": case_lost_nack();
      "second_error": case_second_error();
      "burst": case_burst();
      "bc_burst": case_bc_burst();
      "bc_stall": case_bc_stall();
      "trailing_ack": case_trailing_ack();
      "grant_length": case_grant_length();
      "max_frames": case_max_frames();
      "abort_lost": case_abort_lost();
      "mask_change": case_mask_change();
      "dll_reset": case_dll_reset();
      "retry_timing": case_retry_timing();
      "lost_frame": case_lost_frame();
      "line_rate": case_line_rate();
      "link_restart": case_link_restart();
      "bc_nest_rx": case_bc_nest_rx();
      "unknown_cw": case_unknown_cw();
      "rollback_take": case_rollback_take();
      "nack_mask_change": case_nack_mask_change();
      "nest_fct_retry": case_nest_fct_retry();
      "nest_data_retry": case_nest_data_retry();
      "nest_data_end_retry": case_nest_data_end_retry();
      "nest_fct_lost_start": case_nest_fct_lost_start();
      default: found = 1'b0;
    endcase
  endtask

  // BROADCAST NESTED AT THE RECEIVER
  // A broadcast frame built by the channel, with a number that B already holds, follows the
  // start word of an FCT frame and of an idle frame on A's stream. Inside the FCT frame it is
  // dropped as a duplicate, with no error and no episode. Inside the idle frame the SBF is a
  // framing error that drops the idle frame, so its END then finds no frame open, a second
  // framing error in the same episode.
  task automatic case_bc_nest_rx();
    int unsigned errors_before;
    endless_traffic();
    knobs_a.source_pct = 8'd5;
    knobs_b.source_pct = 8'd5;
    knobs_a.bc_pct = 8'd5;
    knobs_b.bc_pct = 8'd5;
    start();
    wait_cycles(300);
    for (int i = 0; i < 4; i++) begin
      errors_before = frame_errors_b;
      inject(1, fault_at(FK_FCT, 0, FA_NEST_BC, cycle), '0, 0, "broadcast nested in an FCT frame");
      if (frame_errors_b != errors_before)
        tb_error($sformatf("broadcast nested in an FCT frame: %0d framing errors at B, expected none",
                           frame_errors_b - errors_before));
      errors_before = frame_errors_b;
      inject(1, fault_at(FK_IDLE, 0, FA_NEST_BC, cycle), '0, 1, "broadcast nested in an idle frame");
      if (frame_errors_b != errors_before + 2)
        tb_error($sformatf("broadcast nested in an idle frame: %0d framing errors at B, expected 2",
                           frame_errors_b - errors_before));
    end
    stop_sources();
    finish();
  endtask

  // UNKNOWN CONTROL WORDS
  // A K28.7 word with a type character outside the table, and one with a known type and a K
  // character in its parameter field, each in place of a payload word and of an ACK word on
  // A's stream. In the codec the multi-lane layer turns both into error words first, so only
  // this harness shows sdl_rrx taking them as framing errors, one episode each.
  task automatic case_unknown_cw();
    fault_action_e actions[2] = '{FA_UNKNOWN_CW, FA_K_IN_CW};
    int unsigned errors_before;
    endless_traffic();
    knobs_a.source_pct = 8'd100;
    knobs_b.source_pct = 8'd100;
    start();
    wait_cycles(300);
    for (int i = 0; i < 4; i++) begin
      errors_before = frame_errors_b;
      if (i % 2 == 0)
        inject(1, fault_at(FK_DATA, 3 + i, actions[i/2], cycle), '0, 1,
               $sformatf("%s in a data frame", actions[i/2].name()));
      else inject(1, fault_at(FK_ACK, 0, actions[i/2], cycle), '0, 1,
                  $sformatf("%s in place of an ACK", actions[i/2].name()));
      if (frame_errors_b != errors_before + 1)
        tb_error($sformatf("%s: %0d framing errors at B, expected 1", actions[i/2].name(),
                           frame_errors_b - errors_before));
    end
    stop_sources();
    finish();
  endtask

  // ROLLBACK IN THE CYCLE OF A NEW GRANT
  // Only VC0 of end A sends, in frames of 64 words on a short channel, so the frames ahead
  // of the one in progress are acknowledged and a mask change late in a frame rolls it back
  // with no resend to follow. The grant for VC0 is then offered in the rollback cycle and its
  // SDF can be loaded there. No payload word of VC0 may be taken in that cycle, which the VC
  // buffer model checks, and the scoreboard sees every word once and in order.
  task automatic case_rollback_take();
    int unsigned grants_before;
    int unsigned waited;
    for (int v = 0; v < int'(NV); v++) begin
      knobs_a.words[v] = (v == 0) ? 16'd8000 : 16'd0;
      knobs_b.words[v] = '0;
    end
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
    knobs_a.len_random = 1'b0;
    knobs_a.source_pct = 8'd100;
    knobs_a.grant_pct = 8'd100;
    chan_knobs_ab.delay = 16'd2;
    chan_knobs_ba.delay = 16'd2;
    chan_knobs_ab.ready_pct = 8'd100;
    chan_knobs_ba.ready_pct = 8'd100;
    chan_knobs_ab.throttle_pct = '0;
    chan_knobs_ba.throttle_pct = '0;
    chan_knobs_ab.idle_pct = '0;
    chan_knobs_ba.idle_pct = '0;
    start();
    wait_cycles(300);
    grants_before = rollback_grants_a;
    for (int i = 0; i < 16; i++) begin
      waited = 0;
      while (!(chan_ab.outer == FK_DATA && chan_ab.outer_count >= 44 + 4 * (i % 4)) &&
             waited < FAULT_WAIT_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= FAULT_WAIT_CYCLES) tb_error("no long data frame open for the mask change");
      mask_change_a <= 1'b1;
      @(posedge clk);
      mask_change_a <= 1'b0;
      wait_cycles(150);
    end
    stop_sources();
    finish();
    $display("  rollback cycles with an SDF of the rolled-back VC: %0d", rollback_grants_a - grants_before);
    if (rollback_grants_a == grants_before)
      tb_error("no SDF of the rolled-back VC was loaded in its rollback cycle");
  endtask

  // NACK REPEATS ACROSS A MASK CHANGE
  // An error word on A's stream starts an episode at B. On a long channel A goes on sending
  // short frames of the old polarity for a round trip, so B repeats its NACK at their ENDs.
  // B's transmit mask changes three or four cycles after its second NACK word of the episode
  // was taken, which drops the words loaded after that NACK but not the NACK itself. The NACK
  // words that reach A must still be at least 16 words apart. No drop fault is injected, so
  // the channel output shows every word that was placed on the lanes.
  task automatic case_nack_mask_change();
    int unsigned before_b;
    int unsigned waited;
    int unsigned nacks;
    endless_traffic();
    knobs_a.bc_count = '0;
    knobs_b.bc_count = '0;
    knobs_a.len_cap = 7'd4;
    knobs_a.len_random = 1'b0;
    knobs_a.source_pct = 8'd100;
    knobs_a.grant_pct = 8'd100;
    chan_knobs_ab.delay = 16'd60;
    chan_knobs_ba.delay = 16'd60;
    chan_knobs_ba.ready_pct = 8'd100;
    chan_knobs_ba.throttle_pct = '0;
    chan_knobs_ba.idle_pct = '0;
    chan_knobs_ba.mask_drop_cycles = 2'd3;
    start();
    wait_cycles(600);
    for (int i = 0; i < 6; i++) begin
      before_b = episodes_rrx_b;
      @(posedge clk);
      faults_ab <= {fault_t'(0), fault_t'(0), fault_t'(0), fault_at(FK_DATA, 2, FA_ERR, cycle)};
      arm_ab <= arm_ab + 1;
      nacks = 0;
      waited = 0;
      while (nacks < 2 && waited < FAULT_WAIT_CYCLES) begin
        @(posedge clk);
        waited++;
        if (tx_ready_b && has_word(tx_words_b, tx_valid_b, CW_NACK)) nacks++;
      end
      if (nacks < 2) tb_error($sformatf("round %0d: B repeated no NACK", i));
      wait_cycles(3 + i % 2);
      mask_change_b <= 1'b1;
      @(posedge clk);
      mask_change_b <= 1'b0;
      wait_cycles(settle_cycles());
      if (episodes_rrx_b != before_b + 1)
        tb_error($sformatf("round %0d: %0d retry episodes at B, expected 1", i, episodes_rrx_b - before_b));
      expected_b++;
      faults_ab <= '0;
    end
    stop_sources();
    finish();
    $display("  NACK repeats at A: %0d, %0d across an abort ALIGN, fewest words between two: %0d",
             nack_pairs_ba, nack_pairs_abort_ba, nack_least_ba);
    if (nack_pairs_abort_ba == 0) tb_error("no NACK repeat across a mask change reached A");
    if (nack_close_ba != 0)
      tb_error($sformatf("%0d NACK words closer than 16 words to the one before, fewest %0d words",
                         nack_close_ba, nack_least_ba));
    if (ack_close_ba != 0 || full_close_ba != 0)
      tb_error($sformatf("ACK or FULL words closer than their rule: %0d ACK, %0d FULL", ack_close_ba,
                         full_close_ba));
  endtask
