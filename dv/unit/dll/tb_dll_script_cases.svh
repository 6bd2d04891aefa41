  // SCRIPTED CASES
  // End B's receiver takes a word script that plays a far end nesting more than sdl_rtx
  // does. Expected values follow the specification, Frames and Retry. End A stays on the
  // link but sends only idle frames, and its stream is not seen by B during the script.

  typedef struct {
    sdl_word_t word;
    bit err;
  } script_entry_t;

  script_entry_t script_queue[$];

  // B's receive events and deliveries while the script runs
  int unsigned script_episodes;
  int unsigned script_seq_err;
  int unsigned script_frame_err;
  int unsigned script_crc_err;
  int unsigned script_code_err;
  int unsigned script_frame_ok;
  logic [VC_W+WORD_W-1:0] script_rxd[$];
  sdl_bc_req_t script_bc[$];
  sdl_fct_t script_fct[$];
  logic [15:0] script_nacks[$];  // parameter fields of the NACK words B sends
  logic [SEQ_W-1:0] script_b_last_d;  // last D number B sent

  always @(posedge clk) begin
    sdl_cw_e cw;
    if (rst_n && script_on) begin
      script_episodes += int'(rrx_ev_b.ev_episode);
      script_seq_err += int'(rrx_ev_b.ev_seq_err);
      script_frame_err += int'(rrx_ev_b.ev_frame_err);
      script_crc_err += int'(rrx_ev_b.ev_crc_err);
      script_code_err += int'(rrx_ev_b.ev_code_err);
      script_frame_ok += int'(rrx_ev_b.ev_frame_ok);
      for (int j = 0; j < DP; j++) begin
        if (rxd_valid_b[j]) script_rxd.push_back({rxd_vc_b, rxd_words_b[j]});
      end
      if (bc_rx_b.valid) script_bc.push_back(bc_rx_b);
      if (fct_rx_b.valid) script_fct.push_back(fct_rx_b);
      for (int j = 0; j < DP; j++) begin
        if (tx_ready_b && tx_valid_b[j] && is_cw(tx_words_b[j])) begin
          cw = cw_of(tx_words_b[j].data);
          if (cw == CW_NACK) script_nacks.push_back(tx_words_b[j].data[31:16]);
          if (cw == CW_SDF || cw == CW_SFCT) script_b_last_d = tx_words_b[j].data[16+:SEQ_W];
        end
      end
    end
  end

  // WORD BUILDERS
  // Control words are put together here from the table characters, with the CRCs of the
  // testbench package.
  function automatic sdl_word_t script_cw(input logic [7:0] type_char, input logic [15:0] param);
    sdl_word_t w;
    w.k = 4'b0001;
    w.data = {param, type_char, K28_7};
    return w;
  endfunction

  function automatic sdl_word_t script_cw_crc8(input logic [7:0] type_char,
                                               input logic [7:0] param_low);
    return script_cw(type_char, {ref_crc8({param_low, type_char}), param_low});
  endfunction

  function automatic void script_push(input sdl_word_t w, input bit err = 1'b0);
    script_entry_t e;
    e.word = w;
    e.err  = err;
    script_queue.push_back(e);
  endfunction

  function automatic sdl_word_t script_payload(input int unsigned vc, input int unsigned index);
    return payload_word(7, vc, index);
  endfunction

  // Payload words first to first + count - 1 of a VC, without the start word or END.
  function automatic logic [15:0] script_data_words(input logic [15:0] crc, input int unsigned vc,
                                                    input int unsigned first,
                                                    input int unsigned count);
    logic [15:0] c;
    sdl_word_t w;
    c = crc;
    for (int i = 0; i < int'(count); i++) begin
      w = script_payload(vc, first + i);
      c = ref_crc16(c, w, 36);
      script_push(w);
    end
    return c;
  endfunction

  function automatic logic [15:0] sdf_param(input int unsigned seq, input bit pol,
                                            input int unsigned vc);
    return {5'd0, VC_W'(vc), pol, SEQ_W'(seq)};
  endfunction

  function automatic logic [15:0] sfct_param(input int unsigned seq, input bit pol,
                                             input int unsigned vc, input int unsigned mult);
    return {MULT_W'(mult), VC_W'(vc), pol, SEQ_W'(seq)};
  endfunction

  function automatic logic [15:0] script_start(input logic [7:0] type_char,
                                               input logic [15:0] param);
    script_push(script_cw(type_char, param));
    return ref_crc16(16'hFFFF, {20'h0, param}, 16);
  endfunction

  function automatic void script_end(input logic [15:0] crc);
    script_push(script_cw(CW_CHAR_END, crc));
  endfunction

  function automatic void script_data_frame(input int unsigned seq, input bit pol,
                                            input int unsigned vc, input int unsigned first,
                                            input int unsigned count);
    logic [15:0] crc;
    crc = script_start(CW_CHAR_SDF, sdf_param(seq, pol, vc));
    crc = script_data_words(crc, vc, first, count);
    script_end(crc);
  endfunction

  function automatic sdl_bc_req_t script_bc_item(input int unsigned seq);
    sdl_bc_req_t b;
    b = '0;
    b.valid = 1'b1;
    b.channel = CHANNEL_W'(seq * 37 + 5);
    b.data = {32'h5C21_0000 + 32'(seq), 32'hB0AD_0000 + 32'(seq)};
    return b;
  endfunction

  function automatic void script_bc_frame(input int unsigned seq, input bit pol);
    sdl_bc_req_t b;
    logic [15:0] param;
    logic [15:0] crc;
    sdl_word_t w;
    b = script_bc_item(seq);
    param = {1'b0, b.channel, pol, SEQ_W'(seq)};
    crc = script_start(CW_CHAR_SBF, param);
    for (int i = 0; i < 2; i++) begin
      w.k = 4'h0;
      w.data = b.data[32*i+:32];
      crc = ref_crc16(crc, w, 36);
      script_push(w);
    end
    script_end(crc);
  endfunction

  function automatic void script_idle_frame(input int unsigned last_d, input bit pol,
                                            input int unsigned last_b);
    script_end(script_start(CW_CHAR_SIF, {1'b0, SEQ_W'(last_b), pol, SEQ_W'(last_d)}));
  endfunction

  function automatic void script_align_abort();
    script_push(script_cw_crc8(CW_CHAR_ALIGN, {3'b000, 1'b1, 4'((1 << CFG.num_lanes) - 1)}));
  endfunction

  function automatic void script_idle_word();
    script_push(script_cw(CW_CHAR_IDLE, 16'h0));
  endfunction

  function automatic void script_ack_d(input logic [SEQ_W-1:0] seq);
    script_push(script_cw_crc8(CW_CHAR_ACK, {1'b0, seq}));
  endfunction

  // DRIVER
  // Up to DP words of the script per cycle, word 0 first.
  task automatic script_beat();
    sdl_word_t [DP-1:0] words;
    logic [DP-1:0] valid;
    logic [DP-1:0] err;
    script_entry_t e;
    words = '0;
    valid = '0;
    err   = '0;
    for (int j = 0; j < DP; j++) begin
      if (script_queue.size() > 0) begin
        e = script_queue.pop_front();
        words[j] = e.word;
        valid[j] = 1'b1;
        err[j] = e.err;
      end
    end
    script_words <= words;
    script_valid <= valid;
    script_err   <= err;
    @(posedge clk);
  endtask

  task automatic script_flush();
    while (script_queue.size() > 0) script_beat();
    script_beat();
  endtask

  // Hold the open frame with IDLE and ACK words until B has sent its NACK, then for the
  // channel delay, as a far end does until the NACK reaches it.
  task automatic script_wait_nack();
    int unsigned waited;
    waited = 0;
    script_flush();
    while (script_nacks.size() == 0 && waited < 200) begin
      if (waited == 1) script_ack_d(script_b_last_d);
      else script_idle_word();
      script_beat();
      waited++;
    end
    if (script_nacks.size() == 0) tb_error("no NACK from B after the error word");
    for (int i = 0; i < int'(chan_knobs_ab.delay); i++) begin
      script_idle_word();
      script_beat();
    end
  endtask

  // START AND CHECKS
  // No numbered frame from A: no data, no broadcasts and no FCTs, so B still expects D and
  // B number 0 with polarity 0 when the script starts with an abort ALIGN column.
  task automatic script_start_case();
    for (int v = 0; v < int'(NV); v++) begin
      knobs_a.words[v] = 16'd0;
      knobs_b.words[v] = 16'd0;
    end
    knobs_a.bc_count = 16'd0;
    knobs_b.bc_count = 16'd0;
    knobs_a.fct_pct = 8'd0;
    script_on = 1'b0;
    start();
    wait_cycles(300);
    script_queue.delete();
    script_rxd.delete();
    script_bc.delete();
    script_fct.delete();
    script_nacks.delete();
    script_episodes  = 0;
    script_seq_err   = 0;
    script_frame_err = 0;
    script_crc_err   = 0;
    script_code_err  = 0;
    script_frame_ok  = 0;
    script_b_last_d  = '1;
    script_words <= '0;
    script_valid <= '0;
    script_err <= '0;
    script_on <= 1'b1;
    @(posedge clk);
    script_align_abort();
  endtask

  // Let the last frames drain, then compare B's events and deliveries with the expected.
  task automatic script_check(input string what, input int unsigned frames_ok,
                              input logic [VC_W+WORD_W-1:0] words[$], input sdl_bc_req_t bcs[$],
                              input sdl_fct_t fcts[$]);
    script_flush();
    wait_cycles(200);
    if (script_episodes != 1 || script_seq_err != 0)
      tb_error($sformatf(
               "%s: %0d retry episodes and %0d sequence errors at B, expected 1 and 0",
               what,
               script_episodes,
               script_seq_err
               ));
    if (script_frame_err != 0 || script_crc_err != 0 || script_code_err != 1)
      tb_error($sformatf(
               "%s: %0d framing, %0d CRC and %0d code errors at B, expected 0, 0 and 1",
               what,
               script_frame_err,
               script_crc_err,
               script_code_err
               ));
    if (script_frame_ok != frames_ok)
      tb_error($sformatf(
               "%s: %0d frames accepted at B, expected %0d", what, script_frame_ok, frames_ok));
    if (script_nacks.size() == 0 || script_nacks[0][7] != 1'b1 || script_nacks[0][6:0] != 7'd0)
      tb_error($sformatf(
               "%s: first NACK from B %h, expected polarity 1 and last D number 0",
               what,
               (script_nacks.size() > 0) ? script_nacks[0] : 16'hxxxx
               ));

    if (script_rxd.size() != words.size())
      tb_error($sformatf(
               "%s: %0d payload words delivered at B, expected %0d",
               what,
               script_rxd.size(),
               words.size()
               ));
    for (int i = 0; i < words.size() && i < script_rxd.size(); i++) begin
      if (script_rxd[i] != words[i])
        tb_error($sformatf(
                 "%s: payload word %0d delivered as VC %0d %h, expected VC %0d %h",
                 what,
                 i,
                 script_rxd[i][WORD_W+:VC_W],
                 script_rxd[i][WORD_W-1:0],
                 words[i][WORD_W+:VC_W],
                 words[i][WORD_W-1:0]
                 ));
    end
    if (script_bc.size() != bcs.size())
      tb_error($sformatf(
               "%s: %0d broadcasts delivered at B, expected %0d", what, script_bc.size(), bcs.size()
               ));
    for (int i = 0; i < bcs.size() && i < script_bc.size(); i++) begin
      if (script_bc[i].channel != bcs[i].channel || script_bc[i].data != bcs[i].data)
        tb_error($sformatf(
                 "%s: broadcast %0d delivered as channel %0d %h, expected %0d %h",
                 what,
                 i,
                 script_bc[i].channel,
                 script_bc[i].data,
                 bcs[i].channel,
                 bcs[i].data
                 ));
    end
    if (script_fct.size() != fcts.size())
      tb_error($sformatf(
               "%s: %0d FCTs delivered at B, expected %0d", what, script_fct.size(), fcts.size()));
    for (int i = 0; i < fcts.size() && i < script_fct.size(); i++) begin
      if (script_fct[i].vc != fcts[i].vc || script_fct[i].mult != fcts[i].mult)
        tb_error($sformatf(
                 "%s: FCT %0d delivered as VC %0d x%0d, expected VC %0d x%0d",
                 what,
                 i,
                 script_fct[i].vc,
                 script_fct[i].mult,
                 fcts[i].vc,
                 fcts[i].mult
                 ));
    end
    $display("  %s: episodes %0d, sequence errors %0d, frames accepted %0d, NACK words %0d", what,
             script_episodes, script_seq_err, script_frame_ok, script_nacks.size());
    script_on <= 1'b0;
    @(posedge clk);
  endtask

  function automatic void script_expect_words(ref logic [VC_W+WORD_W-1:0] words[$],
                                              input int unsigned vc, input int unsigned first,
                                              input int unsigned count);
    for (int i = 0; i < int'(count); i++)
    words.push_back({VC_W'(vc), script_payload(vc, first + i)});
  endfunction

  // NEW BROADCAST NESTED IN AN OLD FCT FRAME
  // An error word just before an FCT frame starts B's episode. The far end holds the FCT open
  // after its SFCT until B's NACK arrives, then nests a broadcast of the new polarity in it,
  // closes the FCT with END, and sends the abort ALIGN and its resend, which starts with the
  // FCT. FCT frames are never aborted and a broadcast may be nested in one, so the one error
  // must give exactly one episode and every frame must be delivered once and in order.
  task automatic case_nest_fct_retry();
    logic [15:0] crc;
    logic [VC_W+WORD_W-1:0] words[$];
    sdl_bc_req_t bcs[$];
    sdl_fct_t fcts[$];
    sdl_fct_t f;
    script_start_case();

    script_data_frame(0, 1'b0, 0, 0, 3);
    script_bc_frame(0, 1'b0);
    script_push(script_cw(CW_CHAR_IDLE, 16'h0), 1'b1);
    crc = script_start(CW_CHAR_SFCT, sfct_param(1, 1'b0, 0, 1));
    script_wait_nack();
    script_bc_frame(1, 1'b1);
    script_idle_word();
    script_end(crc);
    script_align_abort();
    script_end(script_start(CW_CHAR_SFCT, sfct_param(1, 1'b1, 0, 1)));
    script_data_frame(2, 1'b1, 0, 3, 4);
    script_idle_frame(2, 1'b1, 1);

    script_expect_words(words, 0, 0, 7);
    bcs.push_back(script_bc_item(0));
    bcs.push_back(script_bc_item(1));
    f = '0;
    f.valid = 1'b1;
    f.vc = '0;
    f.mult = MULT_W'(1);
    fcts.push_back(f);
    script_check("new broadcast nested in an old FCT frame", 5, words, bcs, fcts);
  endtask

  // NEW BROADCAST NESTED IN AN OLD DATA FRAME
  // As above with a data frame of the old polarity open when the broadcast arrives. A NACK
  // aborts a data frame in progress, so the far end ends it with the abort ALIGN instead of
  // END and sends it again whole in the resend.
  task automatic case_nest_data_retry();
    logic [VC_W+WORD_W-1:0] words[$];
    logic [15:0] crc;
    sdl_bc_req_t bcs[$];
    sdl_fct_t fcts[$];
    int unsigned vc;
    vc = (NV > 1) ? 1 : 0;
    script_start_case();

    script_data_frame(0, 1'b0, 0, 0, 3);
    script_bc_frame(0, 1'b0);
    script_push(script_cw(CW_CHAR_IDLE, 16'h0), 1'b1);
    crc = script_start(CW_CHAR_SDF, sdf_param(1, 1'b0, vc));
    crc = script_data_words(crc, vc, (vc == 0) ? 3 : 0, 2);
    script_wait_nack();
    script_bc_frame(1, 1'b1);
    script_idle_word();
    script_align_abort();
    script_data_frame(1, 1'b1, vc, (vc == 0) ? 3 : 0, 5);
    script_data_frame(2, 1'b1, 0, (vc == 0) ? 8 : 3, 4);
    script_idle_frame(2, 1'b1, 1);

    script_expect_words(words, 0, 0, 3);
    script_expect_words(words, vc, (vc == 0) ? 3 : 0, 5);
    script_expect_words(words, 0, (vc == 0) ? 8 : 3, 4);
    bcs.push_back(script_bc_item(0));
    bcs.push_back(script_bc_item(1));
    script_check("new broadcast nested in an old data frame", 5, words, bcs, fcts);
  endtask

  // OLD DATA FRAME CLOSED AFTER THE NEW BROADCAST
  // As nest_data_retry, but the far end keeps the data frame open across the NACK, sends one
  // more payload word after the broadcast and closes the frame with END before the abort
  // ALIGN. The stale polarity rule of the specification (Frames) drops that END without an
  // error, and the frame comes again whole in the resend.
  task automatic case_nest_data_end_retry();
    logic [VC_W+WORD_W-1:0] words[$];
    logic [15:0] crc;
    sdl_bc_req_t bcs[$];
    sdl_fct_t fcts[$];
    int unsigned vc;
    int unsigned first;
    vc = (NV > 1) ? 1 : 0;
    first = (vc == 0) ? 3 : 0;
    script_start_case();

    script_data_frame(0, 1'b0, 0, 0, 3);
    script_bc_frame(0, 1'b0);
    script_push(script_cw(CW_CHAR_IDLE, 16'h0), 1'b1);
    crc = script_start(CW_CHAR_SDF, sdf_param(1, 1'b0, vc));
    crc = script_data_words(crc, vc, first, 2);
    script_wait_nack();
    script_bc_frame(1, 1'b1);
    crc = script_data_words(crc, vc, first + 2, 1);
    script_end(crc);
    script_align_abort();
    script_data_frame(1, 1'b1, vc, first, 3);
    script_data_frame(2, 1'b1, 0, first + 3, 4);
    script_idle_frame(2, 1'b1, 1);

    script_expect_words(words, 0, 0, 3);
    script_expect_words(words, vc, first, 3);
    script_expect_words(words, 0, first + 3, 4);
    bcs.push_back(script_bc_item(0));
    bcs.push_back(script_bc_item(1));
    script_check("old data frame closed after a new broadcast", 5, words, bcs, fcts);
  endtask

  // LOST START WORD OF AN OLD FCT FRAME
  // As nest_fct_retry, but the SFCT itself arrives as the error word, so B sees no frame open
  // when the broadcast of the new polarity ends the episode. The FCT's END then closes a
  // frame whose start word was that error, and the specification (Frames) drops it without
  // an error, so B sends NACK words of the new polarity only.
  task automatic case_nest_fct_lost_start();
    logic [15:0] param;
    logic [15:0] crc;
    logic [VC_W+WORD_W-1:0] words[$];
    sdl_bc_req_t bcs[$];
    sdl_fct_t fcts[$];
    sdl_fct_t f;
    script_start_case();

    script_data_frame(0, 1'b0, 0, 0, 3);
    script_bc_frame(0, 1'b0);
    param = sfct_param(1, 1'b0, 0, 1);
    crc = ref_crc16(16'hFFFF, {20'h0, param}, 16);
    script_push(script_cw(CW_CHAR_SFCT, param), 1'b1);
    script_wait_nack();
    script_bc_frame(1, 1'b1);
    script_idle_word();
    script_end(crc);
    script_align_abort();
    script_end(script_start(CW_CHAR_SFCT, sfct_param(1, 1'b1, 0, 1)));
    script_data_frame(2, 1'b1, 0, 3, 4);
    script_idle_frame(2, 1'b1, 1);

    script_expect_words(words, 0, 0, 7);
    bcs.push_back(script_bc_item(0));
    bcs.push_back(script_bc_item(1));
    f = '0;
    f.valid = 1'b1;
    f.vc = '0;
    f.mult = MULT_W'(1);
    fcts.push_back(f);
    script_check("lost start word of an old FCT frame", 5, words, bcs, fcts);
    foreach (script_nacks[i]) begin
      if (script_nacks[i][7] != 1'b1)
        tb_error($sformatf("lost start word: NACK word %0d from B %h, expected polarity 1", i,
                           script_nacks[i]));
    end
  endtask
