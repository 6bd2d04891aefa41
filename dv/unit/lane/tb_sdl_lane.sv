// Unit testbench of sdl_lane against a far-end model with its own 8b/10b code.
module tb_sdl_lane;
  timeunit 1ps; timeprecision 1fs;
  import sdl_pkg::*;
  import tb_lane_pkg::*;

  localparam sdl_cfg_t CFG = SDL_CFG_SMALL;
  localparam int unsigned LANE_INDEX = 0;
  localparam real CLK_HALF = 1600.0;  // ps, 312.5 MHz
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned CLEAR_LINE_CYCLES = 1024;
  localparam int unsigned BURST_WORDS = 32;
  localparam int unsigned MAX_REPORTS = 60;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic rx_clk = 1'b0;
  real  rx_half = CLK_HALF;
  bit   rx_clk_run = 1'b1;
  logic rst_n = 1'b0;
  logic rx_rst_n = 1'b0;

  always #(CLK_HALF) clk = ~clk;

  always begin
    #(rx_half);
    if (rx_clk_run) rx_clk = ~rx_clk;
  end

  // DUT
  logic [19:0] phy_tx_data;
  logic phy_tx_en;
  logic [19:0] phy_rx_data = '0;
  logic phy_rx_en;
  logic phy_rx_los = 1'b1;
  sdl_lane_ctrl_t ctrl;
  logic tx_strobe = 1'b0;
  sdl_word_t tx_word = '0;
  logic dll_fresh = 1'b1;
  sdl_word_t rx_word;
  logic rx_valid;
  logic rx_err;
  sdl_lane_stat_t stat;

  sdl_lane #(
      .CFG(CFG),
      .LANE_INDEX(LANE_INDEX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_clk(rx_clk),
      .rx_rst_n(rx_rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_tx_en(phy_tx_en),
      .phy_rx_data(phy_rx_data),
      .phy_rx_en(phy_rx_en),
      .phy_rx_los(phy_rx_los),
      .ctrl(ctrl),
      .tx_strobe(tx_strobe),
      .tx_word(tx_word),
      .dll_fresh(dll_fresh),
      .rx_word(rx_word),
      .rx_valid(rx_valid),
      .rx_err(rx_err),
      .stat(stat)
  );

  `include "tb_lane_check.svh"

  // FAR END
  tb_lane_far_tx far_tx = new();
  tb_lane_far_rx far_rx = new();
  tb_lane_bucket bucket = new();
  bit far_on = 1'b0;

  // A stuck PHY sends one constant pattern with rx_clk running and rx_los low.
  bit far_stuck = 1'b0;
  logic [19:0] stuck_data = '0;

  always @(posedge rx_clk) begin
    if (far_stuck) phy_rx_data <= stuck_data;
    else if (far_on) phy_rx_data <= far_tx.next_cycle();
    else phy_rx_data <= '0;
  end

  function automatic sdl_word_t init_word(sdl_cw_e cw, bit fresh);
    sdl_init_param_t p;
    p = '0;
    p.lane = LANE_INDEX[LANE_W-1:0];
    if (cw == CW_INIT3) p.dll_fresh = fresh;
    return cw_word(cw, p);
  endfunction

  function automatic bit is_word(sdl_word_t w, sdl_cw_e cw);
    return is_cw(w) && cw_of(w.data) == cw;
  endfunction

  // Responder: a far lane that answers the handshake, then sends its fill words.
  typedef enum int {
    R_OFF,
    R_INIT1,
    R_INIT2,
    R_INIT3,
    R_ACTIVE
  } responder_e;
  responder_e responder = R_OFF;
  bit far_fresh = 1'b1;
  sdl_word_t active_fill;
  int run_a = 0;
  int run_b = 0;

  function automatic void far_set(responder_e r);
    responder = r;
    run_a = 0;
    run_b = 0;
    case (r)
      R_OFF: begin
        far_on = 1'b0;
        phy_rx_los = 1'b1;
      end
      R_INIT1: far_tx.fill = init_word(CW_INIT1, 1'b0);
      R_INIT2: far_tx.fill = init_word(CW_INIT2, 1'b0);
      R_INIT3: far_tx.fill = init_word(CW_INIT3, far_fresh);
      default: far_tx.fill = active_fill;
    endcase
    if (r != R_OFF) begin
      far_tx.fill_count = 1'b0;
      far_on = 1'b1;
      phy_rx_los = 1'b0;
    end
  endfunction

  // words received from the lane by the far end
  int unsigned far_rx_init1 = 0;
  int unsigned far_rx_los = 0;
  int unsigned far_rx_standby = 0;
  int unsigned far_rx_words = 0;

  function automatic void responder_word(sdl_word_t w);
    bit init1 = is_word(w, CW_INIT1);
    bit init2 = is_word(w, CW_INIT2);
    bit init3 = is_word(w, CW_INIT3);
    case (responder)
      R_INIT1: begin
        run_a = (init1 || init2) ? run_a + 1 : 0;
        if (run_a >= 3) far_set(R_INIT2);
      end
      R_INIT2: begin
        run_a = (init2 || init3) ? run_a + 1 : 0;
        if (run_a >= 3) far_set(R_INIT3);
      end
      R_INIT3: begin
        // stay until the lane shows it is Active, as the far lane's Active needs
        run_a = init3 ? run_a + 1 : 0;
        if (run_a >= 3) run_b = 1;
        if (run_b != 0 && !init1 && !init2 && !init3) far_set(R_ACTIVE);
      end
      default: ;
    endcase
  endfunction

  // CHARACTER COVERAGE
  // Index 0 to 255 are D characters, 256 and up the K characters of the table below.
  typedef bit [3:0][259:0] seen_t;
  seen_t tx_seen = '0;
  seen_t rx_seen = '0;

  function automatic void cover_word(ref seen_t seen, input sdl_word_t w);
    for (int i = 0; i < 4; i++) begin
      if (!w.k[i]) seen[i][w.data[8*i+:8]] = 1'b1;
      else if (i == 0 && w.data[7:0] == K28_7) seen[i][256] = 1'b1;
      else if (w.data[8*i+:8] == K_EOP) seen[i][257] = 1'b1;
      else if (w.data[8*i+:8] == K_EEP) seen[i][258] = 1'b1;
      else if (w.data[8*i+:8] == K_FILL) seen[i][259] = 1'b1;
    end
  endfunction

  // K28.7 only as character 0, the packet markers in every position
  function automatic int missing(seen_t seen);
    int n = 0;
    for (int i = 0; i < 4; i++) begin
      for (int c = 0; c < 260; c++) begin
        if (c == 256 && i != 0) continue;
        if (!seen[i][c]) begin
          n++;
          if (n <= 8) $display("not covered: character %0d, index %0d", i, c);
        end
      end
    end
    return n;
  endfunction

  // TRANSMIT SIDE CHECK
  // Each slot's word follows from the state in the slot's cycle. Characters 0 and 1 are
  // expected two cycles after the slot, characters 2 and 3 one cycle later.
  longint unsigned cycle = 0;
  typedef struct {
    bit en;
    bit half;
  } tx_slot_t;
  tx_slot_t tx_sched[longint unsigned];
  sdl_word_t tx_expect[$];
  int unsigned tx_pattern = 0;
  int unsigned tx_words_checked = 0;
  int unsigned tx_count_checked = 0;

  function automatic sdl_word_t tx_pattern_word(int unsigned n);
    sdl_word_t w;
    bit [7:0] b;
    sdl_cw_e kinds[5] = '{CW_SDF, CW_END, CW_ACK, CW_IDLE, CW_ALIGN};
    // the offset moves every 256 words, so the values hidden by control words rotate
    b = n[7:0] + n[15:8];
    if (n % 16 == 15) return cw_word(kinds[(n/16)%5], {b, ~b});
    w.k = 4'b0000;
    w.data = {~b, b + 8'd17, b ^ 8'h5A, b};
    if (n % 5 == 2) begin
      w.data[8*((n/5)%4)+:8] = (n % 3 == 0) ? K_EOP : (n % 3 == 1) ? K_EEP : K_FILL;
      w.k[(n/5)%4] = 1'b1;
    end
    return w;
  endfunction

  function automatic bit slot_word(sdl_lane_state_e s, sdl_word_t active_word, bit fresh,
                                   output sdl_word_t w);
    case (s)
      LS_STARTED, LS_INVERT_RX_POLARITY: w = init_word(CW_INIT1, 1'b0);
      LS_CONNECTING: w = init_word(CW_INIT2, 1'b0);
      LS_CONNECTED: w = init_word(CW_INIT3, fresh);
      LS_ACTIVE: w = active_word;
      LS_PREPARE_STANDBY: w = cw_word(CW_STANDBY, 16'h0);
      LS_LOSS_OF_SIGNAL: w = cw_word(CW_LOS, 16'h0);
      default: begin
        w = '0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    sdl_word_t w;
    bit en;
    bit err;
    cycle <= cycle + 1;

    // strobe every second cycle, next word ready with it
    tx_strobe <= ~tx_strobe;
    if (!tx_strobe) begin
      tx_word <= tx_pattern_word(tx_pattern);
      tx_pattern <= tx_pattern + 1;
    end

    if (!rst_n) begin
      tx_sched.delete();
      tx_expect.delete();
      far_rx.reset();
    end else begin
      if (tx_strobe) begin
        en = slot_word(stat.state, tx_word, dll_fresh, w);
        tx_sched[cycle+2] = '{en: en, half: 1'b0};
        tx_sched[cycle+3] = '{en: en, half: 1'b1};
        if (en) tx_expect.push_back(w);
      end

      if (tx_sched.exists(cycle)) begin
        check(phy_tx_en == tx_sched[cycle].en, "phy_tx_en does not follow the slot state");
        if (phy_tx_en && tx_sched[cycle].en)
          check(far_rx.phase == tx_sched[cycle].half, "characters out of word phase");
        tx_sched.delete(cycle);
      end
      if (!phy_tx_en) check(phy_tx_data == '0, "phy_tx_data not zero while off");

      if (far_rx.take(phy_tx_data, phy_tx_en, err)) begin
        w = far_rx.received.pop_front();
        far_rx_words++;
        check(!err, $sformatf("code or disparity error in transmitted word %h", w));
        if (tx_expect.size() != 0) begin
          check(w == tx_expect[0], $sformatf("transmitted %h, expected %h", w, tx_expect[0]));
          if (w == tx_expect[0] && !err) cover_word(tx_seen, w);
          if (tx_expect[0].k == 4'b0000 || !is_cw(tx_expect[0])) tx_count_checked++;
          void'(tx_expect.pop_front());
        end else begin
          check(1'b0, $sformatf("word %h transmitted without a slot", w));
        end
        tx_words_checked++;
        if (is_word(w, CW_INIT1)) far_rx_init1++;
        if (is_word(w, CW_LOS)) far_rx_los++;
        if (is_word(w, CW_STANDBY)) far_rx_standby++;
        responder_word(w);
      end
    end
  end

  // RECEIVE SIDE CHECK
  bit armed = 1'b0;
  bit debug = 1'b0;
  bit syncing = 1'b0;
  int unsigned sync_skipped = 0;
  int unsigned rx_checked = 0;
  int unsigned rx_code_seen = 0;
  int unsigned rx_disp_seen = 0;
  longint unsigned last_valid_cycle = 0;
  bit expect_code_ev = 1'b0;
  bit expect_disp_ev = 1'b0;
  bit bucket_due = 1'b0;
  int unsigned bucket_checked = 0;
  int overflow_cycle = -1;
  longint unsigned words_in_active = 0;
  bit ev_overflow_seen = 1'b0;
  bit ev_los_seen = 1'b0;

  task automatic arm();
    far_tx.sent.delete();
    syncing = 1'b1;
    sync_skipped = 0;
    armed = 1'b1;
  endtask

  function automatic void drop_cc();
    while (far_tx.sent.size() != 0 && far_tx.sent[0].is_cc) void'(far_tx.sent.pop_front());
  endfunction

  always @(posedge clk) begin
    tb_lane_far_tx::expect_t e;
    if (!armed) far_tx.sent.delete();
    if (stat.ev_bucket_overflow) ev_overflow_seen = 1'b1;
    if (stat.ev_los) ev_los_seen = 1'b1;

    // event pulses in the cycle after the word
    if (rst_n) begin
      check(stat.ev_code_err == expect_code_ev, "ev_code_err does not follow the word");
      check(stat.ev_disp_err == expect_disp_ev, "ev_disp_err does not follow the word");
    end
    expect_code_ev = 1'b0;
    expect_disp_ev = 1'b0;

    // bucket level from the cycle after the word
    if (bucket_due) begin
      check(int'(stat.bucket) == bucket.level, $sformatf(
            "bucket %0d, model %0d", stat.bucket, bucket.level));
      bucket_checked++;
      bucket_due = 1'b0;
    end
    if (stat.state != LS_ACTIVE) begin
      bucket.clear();
      words_in_active = 0;
    end

    if (rst_n && rx_valid) begin
      if (debug)
        $display(
            "%0t rx %h err %0b sync %0b state %s sent0 %h n %0d",
            $time,
            rx_word,
            rx_err,
            syncing,
            stat.state.name(),
            far_tx.sent.size() ? far_tx.sent[0].word : '0,
            far_tx.sent.size()
        );
      check(stat.state == LS_ACTIVE, "rx_valid outside Active");
      check(cycle >= last_valid_cycle + 2, "rx_valid in two cycles in a row");
      last_valid_cycle = cycle;
      words_in_active++;
      if (stat.state == LS_ACTIVE) begin
        bucket.word(rx_err, int'(ctrl.bucket_inc), int'(ctrl.bucket_leak));
        bucket_due = 1'b1;
        if (bucket.level > int'(ctrl.bucket_limit) && overflow_cycle < 0)
          overflow_cycle = int'(cycle);
      end

      // Words in flight when the check was armed, or garbage while the lane realigns,
      // are passed over until a delivered data word is found among the sent ones.
      if (armed && syncing) begin
        int found;
        found = -1;
        if (!rx_err && !is_cw(rx_word)) begin
          foreach (far_tx.sent[i]) begin
            if (far_tx.sent[i].word == rx_word && !far_tx.sent[i].code_err &&
                !far_tx.sent[i].disp_err) begin
              found = i;
              break;
            end
          end
        end
        if (found >= 0) begin
          repeat (found + 1) void'(far_tx.sent.pop_front());
          syncing = 1'b0;
        end else begin
          sync_skipped++;
        end
      end else if (armed) begin
        drop_cc();
        if (far_tx.sent.size() == 0) begin
          check(1'b0, $sformatf("word %h delivered that was never sent", rx_word));
        end else begin
          e = far_tx.sent.pop_front();
          check(rx_err == (e.code_err || e.disp_err), $sformatf(
                "rx_err %0b, expected code %0b disparity %0b for %h",
                rx_err,
                e.code_err,
                e.disp_err,
                e.word
                ));
          if (!rx_err && !e.code_err && !e.disp_err) begin
            check(rx_word == e.word, $sformatf("received %h, sent %h", rx_word, e.word));
            if (rx_word == e.word) cover_word(rx_seen, rx_word);
          end
          expect_code_ev = e.code_err;
          expect_disp_ev = e.disp_err;
          if (e.code_err) rx_code_seen++;
          if (e.disp_err) rx_disp_seen++;
          rx_checked++;
        end
      end else begin
        expect_code_ev = stat.ev_code_err;
        expect_disp_ev = stat.ev_disp_err;
      end
    end
  end

  // Without an armed check the event pulses are not predicted, so they are taken as seen.
  always @(negedge clk) begin
    if (!armed || syncing) begin
      expect_code_ev = stat.ev_code_err;
      expect_disp_ev = stat.ev_disp_err;
    end
  end

  // STATE MACHINE CHECK
  sdl_lane_state_e last_state = LS_COLD_RESET;
  sdl_lane_state_e active_exit = LS_COLD_RESET;
  longint unsigned active_exit_cycle = 0;
  longint unsigned state_cycles = 0;
  int unsigned transitions = 0;

  function automatic bit legal(sdl_lane_state_e from, sdl_lane_state_e to);
    case (from)
      LS_COLD_RESET: return to == LS_CLEAR_LINE;
      LS_CLEAR_LINE: return to == LS_DISABLED;
      LS_DISABLED: return to == LS_WAIT;
      LS_WAIT: return to == LS_DISABLED || to == LS_STARTED;
      LS_STARTED: return to == LS_CLEAR_LINE || to == LS_CONNECTING || to == LS_INVERT_RX_POLARITY;
      LS_INVERT_RX_POLARITY: return to == LS_CLEAR_LINE || to == LS_CONNECTING;
      LS_CONNECTING: return to == LS_CLEAR_LINE || to == LS_CONNECTED;
      LS_CONNECTED: return to == LS_CLEAR_LINE || to == LS_ACTIVE;
      LS_ACTIVE: return to == LS_LOSS_OF_SIGNAL || to == LS_CLEAR_LINE || to == LS_PREPARE_STANDBY;
      LS_PREPARE_STANDBY: return to == LS_DISABLED;
      LS_LOSS_OF_SIGNAL: return to == LS_CLEAR_LINE;
      default: return 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      last_state   <= LS_COLD_RESET;
      state_cycles <= 0;
    end else if (stat.state != last_state) begin
      if (last_state == LS_ACTIVE) begin
        active_exit = stat.state;
        active_exit_cycle = cycle;
      end
      check(legal(last_state, stat.state), $sformatf(
            "illegal transition %s -> %s", last_state.name(), stat.state.name()));
      if (last_state == LS_CLEAR_LINE)
        check(state_cycles == CLEAR_LINE_CYCLES, $sformatf(
              "ClearLine lasted %0d cycles", state_cycles));
      if (last_state == LS_COLD_RESET)
        check(state_cycles == 1, $sformatf("ColdReset lasted %0d cycles", state_cycles));
      transitions++;
      last_state   <= stat.state;
      state_cycles <= 1;
    end else begin
      state_cycles <= state_cycles + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && stat.state != LS_ACTIVE && last_state != LS_ACTIVE)
      check(!stat.far_active, "far_active set outside Active");
    check(
        phy_rx_en == (stat.state inside {LS_WAIT, LS_STARTED, LS_INVERT_RX_POLARITY,
                                           LS_CONNECTING, LS_CONNECTED, LS_ACTIVE,
                                           LS_PREPARE_STANDBY, LS_LOSS_OF_SIGNAL}),
        "phy_rx_en does not follow the state");
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      check(1'b0, "watchdog expired");
      finish_run();
    end
  end

  // READ SIDE RESET
  // The reset input of the elastic buffer's read side may change only at a clk edge.
  // Edges are counted here, ahead of the logic that they clock.
  longint unsigned clk_edges = 0;
  realtime clk_edge_time = 0.0;
  longint unsigned read_reset_fall_edge = 0;
  longint unsigned read_reset_rise_edge = 0;
  int unsigned read_reset_falls = 0;
  int unsigned read_reset_rises = 0;

  // first elastic buffer write and first delivery after a receive reset
  bit watch_restart = 1'b0;
  longint unsigned restart_write_edge = 0;
  longint unsigned restart_valid_edge = 0;
  bit restart_write_seen = 1'b0;
  bit restart_valid_seen = 1'b0;

  always @(posedge clk) begin
    clk_edges++;
    clk_edge_time = $realtime;
    // The receive clock runs in phase with clk while these are watched, so a write
    // sampled here is made at this edge, and rx_valid sampled here was set at the last one.
    if (watch_restart && !restart_write_seen && dut.u_eb.wr_fire) begin
      restart_write_seen = 1'b1;
      restart_write_edge = clk_edges;
    end
    if (watch_restart && restart_write_seen && !restart_valid_seen && rx_valid) begin
      restart_valid_seen = 1'b1;
      restart_valid_edge = clk_edges - 1;
    end
  end

  always @(dut.u_eb.rd_rst_n) begin
    if (rst_n) begin
      check($realtime == clk_edge_time, $sformatf(
            "read side reset of the elastic buffer changed to %0b between clk edges",
            dut.u_eb.rd_rst_n
            ));
      if (dut.u_eb.rd_rst_n) begin
        read_reset_rises++;
        read_reset_rise_edge = clk_edges;
      end else begin
        read_reset_falls++;
        read_reset_fall_edge = clk_edges;
      end
    end
  end

  // HELPERS
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_state(sdl_lane_state_e s, int limit, string what);
    int n = 0;
    while (stat.state != s && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(stat.state == s, $sformatf(
          "%s: state %s after %0d cycles, expected %s", what, stat.state.name(), n, s.name()));
  endtask

  task automatic bring_up(string what);
    if (stat.state == LS_ACTIVE && responder == R_ACTIVE) return;
    far_set(R_INIT1);
    wait_state(LS_ACTIVE, 40000, what);
    cycles(40);
    check(stat.far_active, {what, ": far_active not set"});
  endtask

  // The far end restarts its handshake, which the lane takes as a far restart. The
  // bucket is cleared on the way, so tests with a raised limit start clean again.
  task automatic restart_link(string what);
    armed = 1'b0;
    far_set(R_INIT1);
    wait_state(LS_CLEAR_LINE, 400, {what, ": ClearLine on far INIT1"});
    wait_state(LS_ACTIVE, 40000, what);
    cycles(40);
  endtask

  task automatic rx_words(int n);
    int unsigned start = rx_checked;
    int limit = 4 * n + 400;
    while (rx_checked < start + n && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    check(rx_checked >= start + n, $sformatf("only %0d of %0d words checked", rx_checked - start, n
          ));
  endtask

  task automatic wait_sync(string what);
    int limit = 2000;
    while (syncing && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    check(!syncing, {what, ": received words never matched the sent ones"});
  endtask

  task automatic finish_run();
    check(missing(tx_seen) == 0, $sformatf(
          "%0d characters never checked on transmit", missing(tx_seen)));
    check(missing(rx_seen) == 0, $sformatf(
          "%0d characters never checked on receive", missing(rx_seen)));
    $display("tx words %0d, rx words %0d, bucket checks %0d, transitions %0d", tx_words_checked,
             rx_checked, bucket_checked, transitions);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    rx_rst_n <= 1'b0;
    cycles(8);
    check(stat.state == LS_COLD_RESET, "not in ColdReset during reset");
    check(!phy_tx_en && !phy_rx_en && !rx_valid, "outputs active during reset");
    rst_n <= 1'b1;
    @(posedge rx_clk);
    rx_rst_n <= 1'b1;
  endtask

  // corrupt the next word that the far end encodes
  task automatic corrupt_next(int char_index, bit [9:0] symbol);
    far_tx.replace[char_index] = symbol;
    far_tx.replace_valid[char_index] = 1'b1;
  endtask

  // Flip one bit of a character of the next counting word. The symbol is worked out
  // ahead from the far end's disparity, because the word is not encoded yet.
  task automatic flip_next(int char_index, int bit_index);
    bit rd = far_tx.rd;
    bit [9:0] symbol;
    sdl_word_t w;
    w = tb_lane_far_tx::count_word(far_tx.count + 1);
    for (int i = 0; i < char_index; i++) void'(tb_lane_code::encode(w.data[8*i+:8], w.k[i], rd));
    symbol = tb_lane_code::encode(w.data[8*char_index+:8], w.k[char_index], rd);
    symbol[bit_index] = ~symbol[bit_index];
    corrupt_next(char_index, symbol);
  endtask

  // Runs of two of a word, each broken by another word, which must not advance the
  // handshake.
  task automatic send_runs_of_two(sdl_word_t word, sdl_word_t breaker, int runs);
    for (int i = 0; i < runs; i++) begin
      far_tx.queue.push_back(word);
      far_tx.queue.push_back(word);
      far_tx.queue.push_back(breaker);
    end
    while (far_tx.queue.size() != 0) @(posedge clk);
  endtask

  // TESTS
  task automatic t_codec();
    bit [9:0] neg[16] = '{
        10'b1101100110,
        10'b0111001011,
        10'b1011011001,
        10'b0110111001,
        10'b1110001110,
        10'b1000111101,
        10'b1010111010,
        10'b1011010110,
        10'b1101011010,
        10'b1101101001,
        10'b0111100101,
        10'b0101110011,
        10'b0110110110,
        10'b1011100011,
        10'b1101010101,
        10'b1110010011
    };
    bit rd;
    bit [9:0] symbol;
    bit [7:0] c;
    bit k, ce, de;
    int round_trip_bad = 0;
    test_name = "codec";
    check(tb_lane_code::build() == 0, "two characters share a symbol");
    // type characters against the RD- forms listed with the generated table
    for (int i = 0; i < 16; i++) begin
      rd = 1'b0;
      symbol = tb_lane_code::encode(cw_char(sdl_cw_e'(i)), 1'b0, rd);
      check(symbol == neg[i], $sformatf(
            "type character %h encodes as %b", cw_char(sdl_cw_e'(i)), symbol));
    end
    rd = 1'b0;
    check(tb_lane_code::encode(K28_7, 1'b1, rd) == 10'b0011111000, "K28.7 RD- form");
    rd = 1'b1;
    check(tb_lane_code::encode(K28_7, 1'b1, rd) == 10'b1100000111, "K28.7 RD+ form");
    for (int d = 0; d < 2; d++) begin
      for (int c9 = 0; c9 < 512; c9++) begin
        bit r2;
        if (c9 >= 256 && !tb_lane_code::k_legal(c9[7:0])) continue;
        rd = d[0];
        symbol = tb_lane_code::encode(c9[7:0], c9[8], rd);
        r2 = d[0];
        tb_lane_code::decode(symbol, r2, c, k, ce, de);
        if ({k, c} != c9[8:0] || ce || de || r2 != rd) round_trip_bad++;
        // the symbol is balanced or has exactly one more of the disparity's sign
        if (!($countones(
                symbol
            ) == 5 || (d == 0 && $countones(
                symbol
            ) == 6) || (d == 1 && $countones(
                symbol
            ) == 4)))
          round_trip_bad++;
      end
    end
    check(round_trip_bad == 0, $sformatf("%0d characters fail encode and decode", round_trip_bad));
  endtask

  task automatic t_reset_and_handshake();
    test_name = "reset and handshake";
    ctrl.lane_start = 1'b1;
    ctrl.auto_start = 1'b0;
    ctrl.bucket_inc = 4'd4;
    ctrl.bucket_leak = 12'd1024;
    ctrl.bucket_limit = 8'd31;
    ctrl.init_timeout = 16'd8192;
    far_set(R_OFF);
    reset_all();
    // one cycle in ColdReset, 1024 in ClearLine, one each in Disabled and Wait
    begin
      int unsigned in_state[sdl_lane_state_e];
      int n = 0;
      while (stat.state != LS_STARTED && n < 1100) begin
        @(posedge clk);
        if (in_state.exists(stat.state)) in_state[stat.state]++;
        else in_state[stat.state] = 1;
        n++;
      end
      check(stat.state == LS_STARTED, "Started not reached after reset");
      check(in_state.exists(LS_CLEAR_LINE) && in_state[LS_CLEAR_LINE] == CLEAR_LINE_CYCLES,
            "ClearLine after reset not 1024 cycles");
      check(in_state.exists(LS_DISABLED) && in_state[LS_DISABLED] == 1,
            "Disabled after reset not one cycle");
      check(in_state.exists(LS_WAIT) && in_state[LS_WAIT] == 1, "Wait after reset not one cycle");
    end

    // two INIT1 words in a row do not advance Started
    far_tx.fill = cw_word(CW_IDLE, 16'h0);
    far_on = 1'b1;
    phy_rx_los = 1'b0;
    responder = R_OFF;
    send_runs_of_two(init_word(CW_INIT1, 1'b0), cw_word(CW_IDLE, 16'h0), 60);
    check(stat.state == LS_STARTED, $sformatf(
          "left Started on runs of two INIT1 (%s)", stat.state.name()));
    // two INIT2 words in Connecting do not advance it
    repeat (3) far_tx.queue.push_back(init_word(CW_INIT1, 1'b0));
    send_runs_of_two(init_word(CW_INIT2, 1'b0), init_word(CW_INIT1, 1'b0), 40);
    check(stat.state == LS_CONNECTING, $sformatf(
          "runs of two INIT2: state %s, expected Connecting", stat.state.name()));
    // two INIT3 words in Connected do not advance it
    repeat (3) far_tx.queue.push_back(init_word(CW_INIT2, 1'b0));
    send_runs_of_two(init_word(CW_INIT3, 1'b1), init_word(CW_INIT2, 1'b0), 40);
    check(stat.state == LS_CONNECTED, $sformatf(
          "runs of two INIT3: state %s, expected Connected", stat.state.name()));
    far_fresh = 1'b1;
    far_set(R_INIT3);
    wait_state(LS_ACTIVE, 4000, "handshake to Active");
    check(stat.far_dll_fresh == 1'b1, "far_dll_fresh does not show the far INIT3 flag");
    check(!stat.rx_inverted, "rx_inverted set with a straight far end");
    cycles(40);
    check(stat.far_active, "far_active not set after the far end's IDLE words");
  endtask

  task automatic t_transmit();
    int unsigned start = tx_count_checked;
    test_name = "transmit";
    cycles(2 * 2 * 600);
    check(tx_count_checked >= start + 512, $sformatf(
          "only %0d data words checked on transmit", tx_count_checked - start));
    check(stat.state == LS_ACTIVE, "left Active during the transmit check");
  endtask

  task automatic t_receive();
    test_name = "receive";
    far_tx.fill_count = 1'b1;
    far_tx.comma_period = 0;
    arm();
    wait_sync("receive");
    rx_words(700);
    check(stat.state == LS_ACTIVE, "left Active during the receive check");
  endtask

  task automatic t_error_flags();
    int unsigned code_start = rx_code_seen;
    int unsigned disp_start = rx_disp_seen;
    test_name = "error flags";
    ctrl.bucket_limit = 8'd255;
    for (int i = 0; i < 300; i++) begin
      rx_words(4);
      flip_next($urandom_range(3, 0), $urandom_range(9, 0));
    end
    rx_words(20);
    check(rx_code_seen > code_start, "no code error was produced");
    check(rx_disp_seen > disp_start, "no disparity error was produced");
    check(stat.state == LS_ACTIVE, "left Active during the error flag check");
    $display("error flags: %0d code and %0d disparity errors predicted and seen",
             rx_code_seen - code_start, rx_disp_seen - disp_start);
  endtask

  task automatic t_realign();
    test_name = "comma alignment";
    ctrl.bucket_limit = 8'd255;
    // a leak setting of 1 leaks on every good word
    ctrl.bucket_leak = 12'd1;
    far_tx.comma_period = 4;
    for (int offset = 1; offset <= 20; offset++) begin
      far_tx.skip_bits(1);
      arm();
      wait_sync($sformatf("offset %0d", offset % 20));
      rx_words(50);
    end
    check(stat.state == LS_ACTIVE, "left Active while realigning");
    far_tx.comma_period = 0;
    rx_words(50);
    ctrl.bucket_leak = 12'd1024;
  endtask

  // Wait for the lane to leave Active and check that the bucket model overflowed just
  // before, that the exit went to LossOfSignal with its pulse, and that 32 LOS follow.
  task automatic expect_overflow(string what, int limit, int unsigned los0);
    int n = 0;
    while (stat.state == LS_ACTIVE && n < limit) begin
      @(posedge clk);
      n++;
    end
    cycles(2);
    check(active_exit == LS_LOSS_OF_SIGNAL, $sformatf(
          "%s: Active left for %s, expected LossOfSignal", what, active_exit.name()));
    check(overflow_cycle >= 0, {what, ": the bucket model did not overflow"});
    if (overflow_cycle >= 0)
      check(active_exit_cycle - longint'(overflow_cycle) <= 4, $sformatf(
            "%s: left Active %0d cycles after the overflowing word",
            what,
            active_exit_cycle - longint'(overflow_cycle)
            ));
    cycles(2);
    check(ev_overflow_seen, {what, ": ev_bucket_overflow not seen"});
    armed = 1'b0;
    wait_state(LS_CLEAR_LINE, 400, {what, ": LossOfSignal to ClearLine"});
    cycles(8);
    check(far_rx_los - los0 == BURST_WORDS, $sformatf(
          "%s: %0d LOS words sent, expected %0d", what, far_rx_los - los0, BURST_WORDS));
  endtask

  task automatic t_bucket_isolated();
    int unsigned level_seen = 0;
    int unsigned los0 = far_rx_los;
    test_name = "bucket isolated errors";
    ctrl.bucket_inc = 4'd4;
    ctrl.bucket_leak = 12'd16;
    ctrl.bucket_limit = 8'd31;
    far_tx.comma_period = 0;
    overflow_cycle = -1;
    ev_overflow_seen = 1'b0;
    active_exit = LS_COLD_RESET;
    // an error every 10 words adds 4 and leaks less than 1, so the level climbs
    for (int i = 0; i < 40 && stat.state == LS_ACTIVE; i++) begin
      int unsigned start = rx_checked;
      while (rx_checked < start + 10 && stat.state == LS_ACTIVE) @(posedge clk);
      corrupt_next(2, 10'b1110111011);
      if (int'(stat.bucket) > level_seen) level_seen = int'(stat.bucket);
    end
    expect_overflow("isolated errors", 400, los0);
    check(level_seen > 20, $sformatf("bucket level stayed at %0d", level_seen));
  endtask

  task automatic t_bucket_run();
    int run_words = 0;
    int unsigned los0;
    test_name = "bucket error run";
    far_set(R_OFF);
    wait_state(LS_STARTED, 4000, "Started after bucket overflow");
    bring_up("bring-up after bucket overflow");
    far_tx.fill_count = 1'b1;
    arm();
    wait_sync("before error run");
    rx_words(40);
    overflow_cycle = -1;
    ev_overflow_seen = 1'b0;
    active_exit = LS_COLD_RESET;
    // an unbroken run of error words adds on its first word and on every eighth
    los0 = far_rx_los;
    while (stat.state == LS_ACTIVE && run_words < 100) begin
      int unsigned start = rx_checked;
      corrupt_next(2, 10'b1110111011);
      while (rx_checked == start && stat.state == LS_ACTIVE) @(posedge clk);
      run_words++;
    end
    expect_overflow("error run", 100, los0);
    $display("error run: the lane left Active after about %0d error words", run_words);
  endtask

  // A clocked receiver that sees only zeros delivers nothing but error words, and the run
  // rule alone must overflow the bucket.
  task automatic t_bucket_stuck();
    int unsigned los0;
    test_name = "bucket stuck receiver";
    bring_up("bring-up before the stuck receiver");
    armed = 1'b0;
    overflow_cycle = -1;
    ev_overflow_seen = 1'b0;
    active_exit = LS_COLD_RESET;
    los0 = far_rx_los;
    stuck_data = '0;
    far_stuck = 1'b1;
    expect_overflow("stuck receiver", 2000, los0);
    far_stuck = 1'b0;
  endtask

  // The far end is held at INIT1, so the lane waits in Connecting.
  task automatic hold_in_connecting(string started_what, string connecting_what,
                                    output longint unsigned started_cycle);
    far_set(R_INIT1);
    responder = R_ACTIVE;
    wait_state(LS_STARTED, 1100, started_what);
    started_cycle = cycle;
    wait_state(LS_CONNECTING, 4000, connecting_what);
  endtask

  // constant data until the initialization timeout, counted from the entry to Started
  task automatic stuck_until_timeout(logic [19:0] data, int unsigned timeout,
                                     longint unsigned started_cycle, string what, string lasted);
    stuck_data = data;
    far_stuck  = 1'b1;
    phy_rx_los = 1'b0;
    wait_state(LS_CLEAR_LINE, timeout + 10, what);
    check(cycle - started_cycle == longint'(timeout) + 1, $sformatf(
          "%s lasted %0d cycles, init_timeout %0d", lasted, cycle - started_cycle, timeout));
    far_stuck = 1'b0;
  endtask

  // Constant data in the handshake. Started ignores the no-signal count, and a lane that
  // has locked turns zeros into error words, so the count never runs out in the later
  // states either. Only the initialization timeout ends the handshake.
  task automatic t_constant_handshake();
    longint unsigned started_cycle;
    int unsigned timeout = 600;
    test_name = "constant data in the handshake";
    ctrl.init_timeout = 16'(timeout);

    // zeros in Started
    far_set(R_OFF);
    wait_state(LS_CLEAR_LINE, 4000, "ClearLine before constant zeros in Started");
    wait_state(LS_STARTED, 1100, "Started for constant zeros");
    stuck_until_timeout('0, timeout, cycle, "constant zeros in Started",
                        "Started with constant zeros");

    // zeros in Connecting
    hold_in_connecting("Started for constant zeros in Connecting", "Connecting for constant zeros",
                       started_cycle);
    stuck_until_timeout('0, timeout, started_cycle, "constant zeros in Connecting",
                        "handshake with constant zeros in Connecting");

    // a comma pattern in Connecting
    hold_in_connecting("Started for the comma pattern", "Connecting for the comma pattern",
                       started_cycle);
    stuck_until_timeout({10'b1010101010, sdl_lane_pkg::K28_7_SYMBOL}, timeout, started_cycle,
                        "comma pattern in Connecting", "handshake with a constant comma pattern");
    ctrl.init_timeout = 16'd8192;
    far_set(R_OFF);
    wait_state(LS_CLEAR_LINE, 4000, "ClearLine after the constant data tests");
  endtask

  task automatic t_los();
    int unsigned los0;
    test_name = "loss of signal";
    bring_up("bring-up before loss of signal");
    los0 = far_rx_los;
    ev_los_seen = 1'b0;
    phy_rx_los = 1'b1;
    wait_state(LS_LOSS_OF_SIGNAL, 20, "phy_rx_los in Active");
    cycles(2);
    check(ev_los_seen, "ev_los not seen");
    wait_state(LS_CLEAR_LINE, 400, "LossOfSignal to ClearLine");
    cycles(8);
    check(far_rx_los - los0 == BURST_WORDS, $sformatf(
          "%0d LOS words sent, expected %0d", far_rx_los - los0, BURST_WORDS));
    phy_rx_los = 1'b0;
    wait_state(LS_STARTED, 1100, "Started after ClearLine");

    // no words for 64 cycles also counts as no signal
    test_name = "no signal";
    bring_up("bring-up before rx_clk stops");
    ev_los_seen = 1'b0;
    rx_clk_run  = 1'b0;
    wait_state(LS_LOSS_OF_SIGNAL, 100, "rx_clk stopped in Active");
    cycles(2);
    check(ev_los_seen, "ev_los not seen with rx_clk stopped");
    rx_clk_run = 1'b1;
    wait_state(LS_CLEAR_LINE, 400, "no signal to ClearLine");
  endtask

  task automatic t_standby();
    int unsigned sb0;
    test_name = "standby";
    bring_up("bring-up before standby");
    sb0 = far_rx_standby;
    ctrl.lane_start = 1'b0;
    wait_state(LS_PREPARE_STANDBY, 10, "PrepareStandby");
    wait_state(LS_DISABLED, 400, "Disabled after standby");
    cycles(20);
    check(far_rx_standby - sb0 == BURST_WORDS, $sformatf(
          "%0d STANDBY words sent, expected %0d", far_rx_standby - sb0, BURST_WORDS));
    check(!phy_tx_en, "transmitter on in Disabled");
    cycles(200);
    check(stat.state == LS_DISABLED, "left Disabled without lane_start or auto_start");

    // far end standby: eight STANDBY words take the lane to ClearLine
    test_name = "far standby";
    ctrl.lane_start = 1'b1;
    bring_up("bring-up before far standby");
    for (int i = 0; i < 8; i++) far_tx.queue.push_back(cw_word(CW_STANDBY, 16'h0));
    wait_state(LS_CLEAR_LINE, 200, "eight STANDBY words in Active");
    // seven are not enough
    bring_up("bring-up after far standby");
    for (int i = 0; i < 7; i++) far_tx.queue.push_back(cw_word(CW_STANDBY, 16'h0));
    cycles(100);
    check(stat.state == LS_ACTIVE, "seven STANDBY words left Active");
    for (int i = 0; i < 8; i++) far_tx.queue.push_back(cw_word(CW_LOS, 16'h0));
    wait_state(LS_CLEAR_LINE, 200, "eight LOS words in Active");
    bring_up("bring-up after far LOS words");
  endtask

  task automatic t_autostart();
    test_name = "autostart";
    ctrl.lane_start = 1'b0;
    ctrl.auto_start = 1'b0;
    wait_state(LS_DISABLED, 400, "Disabled before AutoStart");
    far_set(R_OFF);
    cycles(100);
    ctrl.auto_start = 1'b1;
    wait_state(LS_WAIT, 10, "Wait with AutoStart");
    cycles(3000);
    check(stat.state == LS_WAIT, "AutoStart left Wait without a signal");
    check(!phy_tx_en, "transmitter on in Wait");
    far_set(R_INIT1);
    wait_state(LS_STARTED, 400, "Started on a signal with AutoStart");
    wait_state(LS_ACTIVE, 4000, "Active with AutoStart");
    cycles(100);
    check(stat.state == LS_ACTIVE, "AutoStart lane left Active");
    ctrl.auto_start = 1'b0;
    wait_state(LS_PREPARE_STANDBY, 10, "PrepareStandby when AutoStart clears");
    wait_state(LS_DISABLED, 400, "Disabled after AutoStart clears");
    ctrl.lane_start = 1'b1;
    wait_state(LS_STARTED, 10, "Started with lane_start");
  endtask

  task automatic t_polarity();
    test_name = "inverted polarity";
    far_set(R_OFF);
    wait_state(LS_CLEAR_LINE, 40000, "ClearLine before polarity test");
    far_tx.invert = 1'b1;
    bring_up("bring-up with inverted far end");
    check(stat.rx_inverted, "rx_inverted not set");
    far_tx.fill_count = 1'b1;
    arm();
    wait_sync("inverted receive");
    rx_words(300);
    armed = 1'b0;

    // straight again: the lane sees inverted INIT1 and toggles back
    far_set(R_OFF);
    wait_state(LS_CLEAR_LINE, 40000, "ClearLine after inverted run");
    far_tx.invert = 1'b0;
    bring_up("bring-up with straight far end");
    check(!stat.rx_inverted, "rx_inverted not cleared on the second inversion");
  endtask

  // Initial lock, not a move: the lane is taken through ClearLine, which releases the
  // lock, and the far end comes back one bit later each time.
  task automatic t_lock_offsets();
    test_name = "lock at every offset";
    far_tx.comma_period = 0;
    for (int offset = 1; offset <= 20; offset++) begin
      far_set(R_OFF);
      wait_state(LS_STARTED, 4000, $sformatf("Started before offset %0d", offset % 20));
      far_tx.skip_bits(1);
      // both values of our DLL-fresh flag go out in INIT3
      dll_fresh <= offset[0];
      bring_up($sformatf("bring-up at offset %0d", offset % 20));
      far_tx.fill_count = 1'b1;
      arm();
      wait_sync($sformatf("lock at offset %0d", offset % 20));
      rx_words(40);
      armed = 1'b0;
    end
  endtask

  // The handshake timer leaves Started init_timeout + 1 cycles after entering it.
  task automatic t_timeout();
    int n = 0;
    test_name = "handshake timeout";
    ctrl.init_timeout = 16'd300;
    far_set(R_OFF);
    wait_state(LS_CLEAR_LINE, 4000, "ClearLine before the timeout test");
    wait_state(LS_STARTED, 1100, "Started for the timeout test");
    while (stat.state == LS_STARTED && n < 1000) begin
      @(posedge clk);
      n++;
    end
    check(stat.state == LS_CLEAR_LINE, $sformatf("Started left for %s", stat.state.name()));
    check(n == 301, $sformatf("Started lasted %0d cycles with init_timeout 300", n));
    ctrl.init_timeout = 16'd8192;
  endtask

  // The receive reset alone stops the words, so the lane sees no signal and starts over.
  // It is held for 200 cycles, because a reset shorter than the 64-cycle no-signal count
  // and the relock may pass without a state change.
  task automatic t_rx_reset();
    test_name = "receive reset";
    bring_up("bring-up before receive reset");
    ev_los_seen = 1'b0;
    active_exit = LS_COLD_RESET;
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    repeat (200) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    cycles(2);
    check(active_exit == LS_LOSS_OF_SIGNAL, $sformatf(
          "receive reset: Active left for %s", active_exit.name()));
    check(ev_los_seen, "ev_los not seen after the receive reset");
    // the far lane would see the LOS words and restart its handshake
    far_set(R_INIT1);
    wait_state(LS_ACTIVE, 40000, "Active again after the receive reset");
    far_tx.fill_count = 1'b1;
    arm();
    wait_sync("after receive reset");
    rx_words(100);
    armed = 1'b0;
  endtask

  // The receive reset falls between clk edges, at a different phase each time. The read
  // side must be cleared at the second or third clk edge after the fall and released at the
  // fourth or fifth after the release. A long reset takes the lane through LossOfSignal and
  // a new handshake. A short one leaves it Active, and the first word written after the
  // release must then be delivered within the buffer latency of 3 to 5 clk cycles and be
  // a word the far end sent, with every later word in order.
  task automatic t_rx_reset_phases();
    real phase[6] = '{0.11, 0.29, 0.5, 0.64, 0.83, 0.97};
    int unsigned hold[6] = '{200, 4, 200, 10, 200, 6};
    test_name = "receive reset between clk edges";
    rx_half = CLK_HALF;
    far_tx.cc_period = 0;
    far_tx.comma_period = 6;
    for (int i = 0; i < 6; i++) begin
      longint unsigned fall_edge;
      longint unsigned release_edge;
      int unsigned falls;
      int unsigned rises;
      bit long_reset;
      long_reset = hold[i] > 64;
      if (stat.state != LS_ACTIVE) begin
        far_set(R_INIT1);
        wait_state(LS_ACTIVE, 40000, $sformatf("Active before receive reset %0d", i));
      end
      far_tx.fill_count = 1'b1;
      arm();
      wait_sync($sformatf("before receive reset %0d", i));
      rx_words(40);
      active_exit = LS_COLD_RESET;
      ev_los_seen = 1'b0;
      falls = read_reset_falls;
      rises = read_reset_rises;

      @(posedge clk);
      #(phase[i] * 2.0 * CLK_HALF);
      fall_edge = clk_edges;
      rx_rst_n  = 1'b0;
      repeat (hold[i]) @(posedge rx_clk);
      syncing = 1'b1;
      sync_skipped = 0;
      restart_write_seen = 1'b0;
      restart_valid_seen = 1'b0;
      watch_restart = !long_reset;
      rx_rst_n <= 1'b1;
      #1;
      release_edge = clk_edges;
      cycles(8);

      check(read_reset_falls == falls + 1 && read_reset_rises == rises + 1, $sformatf(
            "receive reset %0d: read side reset fell %0d and rose %0d times",
            i,
            read_reset_falls - falls,
            read_reset_rises - rises
            ));
      check(read_reset_fall_edge - fall_edge inside {2, 3}, $sformatf(
            "receive reset %0d: read side cleared %0d clk edges after the fall",
            i,
            read_reset_fall_edge - fall_edge
            ));
      check(read_reset_rise_edge - release_edge inside {4, 5}, $sformatf(
            "receive reset %0d: read side released %0d clk edges after the release",
            i,
            read_reset_rise_edge - release_edge
            ));

      if (long_reset) begin
        check(active_exit == LS_LOSS_OF_SIGNAL, $sformatf(
              "receive reset %0d: Active left for %s", i, active_exit.name()));
        check(ev_los_seen, $sformatf("receive reset %0d: ev_los not seen", i));
        armed = 1'b0;
        far_set(R_INIT1);
        wait_state(LS_ACTIVE, 40000, $sformatf("Active again after receive reset %0d", i));
        far_tx.fill_count = 1'b1;
        arm();
      end
      wait_sync($sformatf("after receive reset %0d", i));
      if (!long_reset) begin
        check(stat.state == LS_ACTIVE && active_exit == LS_COLD_RESET, $sformatf(
              "receive reset %0d of %0d cycles: lane left Active for %s",
              i,
              hold[i],
              active_exit.name()
              ));
        check(sync_skipped == 0, $sformatf(
              "receive reset %0d: %0d words delivered after the release were never sent",
              i,
              sync_skipped
              ));
        check(restart_write_seen && restart_valid_seen, $sformatf(
              "receive reset %0d: no word written and delivered after the release", i));
        check(restart_valid_edge - restart_write_edge inside {[3 : 5]}, $sformatf(
              "receive reset %0d: first word after the release delivered %0d clk edges after its write",
              i,
              restart_valid_edge - restart_write_edge
              ));
      end
      watch_restart = 1'b0;
      rx_words(100);
    end
    armed = 1'b0;
    far_tx.comma_period = 0;
  endtask

  task automatic t_ppm(int ppm, int n);
    test_name = $sformatf("elastic buffer %0d ppm", ppm);
    rx_half = CLK_HALF * (1.0 - real'(ppm) * 1.0e-6);
    far_tx.cc_period = 500;
    far_tx.fill_count = 1'b1;
    far_tx.comma_period = 0;
    cycles(100);
    arm();
    wait_sync("elastic buffer");
    rx_words(n);
    check(stat.state == LS_ACTIVE, "left Active during the elastic buffer run");
    armed = 1'b0;
  endtask

  // MAIN
  initial begin
    int unsigned seed = 1;
    if ($value$plusargs("SEED=%d", seed)) $display("seed %0d", seed);
    if ($test$plusargs("DEBUG")) debug = 1'b1;
    void'($urandom(seed));
    active_fill = cw_word(CW_IDLE, 16'h0);

    t_codec();
    t_reset_and_handshake();
    t_transmit();
    t_receive();
    t_error_flags();
    t_realign();
    restart_link("restart before the bucket test");
    ctrl.bucket_limit = 8'd31;
    far_tx.fill_count = 1'b1;
    arm();
    wait_sync("before isolated errors");
    t_bucket_isolated();
    t_bucket_run();
    t_bucket_stuck();
    t_los();
    t_standby();
    t_autostart();
    bring_up("bring-up after autostart");
    t_polarity();
    t_lock_offsets();
    t_timeout();
    t_constant_handshake();
    t_rx_reset();
    t_rx_reset_phases();
    bring_up("bring-up before elastic buffer");
    t_ppm(100, 60000);
    t_ppm(-100, 60000);
    finish_run();
  end

endmodule
