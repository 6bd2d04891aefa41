// Link bring-up, traffic, reset and reconnect tests, included in sdl_tb_top.
task automatic test_bringup(input bit with_traffic);
  wait_link_up(50_000, "reset");
  for (int e = 0; e < ENDS; e++) begin
    check_link_up(e);
    for (int l = 0; l < NL; l++) check_lane_state(e, l, LS_ACTIVE, cable_invert[1-e][l]);
  end
  if (with_traffic) begin
    set_traffic(1, 64, 30, 80);
    cycles(5_000);
  end
  drain(100_000);
endtask

// End B is disabled and end A set to AutoStart. A must stay silent until B starts.
task automatic test_autostart();
  int unsigned init_words;
  fork
    for (int l = 0; l < NL; l++) set_lane_start(1, l, 0, 0);
    for (int l = 0; l < NL; l++) set_lane_start(0, l, 0, 1);
  join
  cycles(20_000);
  init_words = init_words_a[0];
  for (int l = 0; l < NL; l++) begin
    check_lane_state(0, l, LS_WAIT, 0);
    check_lane_state(1, l, LS_DISABLED, 0);
  end
  repeat (5_000) begin
    @(posedge clk_a);
    if (tx_en_a != '0) begin
      tb_error("end a transmits while waiting in AutoStart");
      break;
    end
  end
  if (init_words_a[0] != init_words) begin
    tb_error($sformatf(
             "end a in AutoStart sent %0d INIT words with the far end disabled",
             init_words_a[0] - init_words
             ));
  end
  if (lane_active_a != '0 || lane_active_b != '0) tb_error("a lane is Active with end b disabled");
  for (int l = 0; l < NL; l++) set_lane_start(1, l, 1, 0);
  wait_link_up(50_000, "end b started");
  set_traffic(1, 64, 30, 80);
  cycles(5_000);
  drain(100_000);
endtask

// Short enough for a gate-level netlist: link-up read back from the registers, packets on
// every VC and broadcasts in both directions, each counted at the far end.
task automatic test_traffic_short();
  wait_link_up(50_000, "reset");
  for (int e = 0; e < ENDS; e++) begin
    check_link_up(e);
    for (int l = 0; l < NL; l++) check_lane_state(e, l, LS_ACTIVE, 0);
  end
  set_traffic(1, 64, 30, 80);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 90;
  bc_gap[1] = 90;
  cycles(3_000);
  drain(50_000);

  for (int v = 0; v < NV; v++) begin
    if (u_score_ab.streams[v].delivered_count == 0 || u_score_ba.streams[v].delivered_count == 0) begin
      tb_error($sformatf(
               "vc%0d delivered %0d packets a to b and %0d b to a",
               v,
               u_score_ab.streams[v].delivered_count,
               u_score_ba.streams[v].delivered_count
               ));
    end
  end
  if (u_score_ab.bc_stream.delivered_count == 0 || u_score_ba.bc_stream.delivered_count == 0) begin
    tb_error("no broadcast delivered in a direction");
  end
endtask

task automatic test_traffic(input int unsigned run_cycles, input int unsigned max_bytes);
  wait_link_up(50_000, "reset");
  set_traffic(1, max_bytes, 20, 60);

  // VC0 has the highest priority by default, so it is kept light to leave room for the
  // others; the drain at the end runs every VC at full rate.
  source_gap[0][0] = 90;
  source_gap[1][0] = 90;
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 99;
  bc_gap[1] = 99;
  bc_ready[0] = 70;
  bc_ready[1] = 70;
  cycles(run_cycles);
  drain(200_000);
endtask

// Single bit flips during traffic, one at a time on a random lane and bit, alternating
// between the directions and far enough apart for each to have its own retry episode.
// Retry must deliver everything.
task automatic test_flips(input int unsigned count, input int unsigned spacing);
  sdl_tb_rand rng = new(seed, 32'hF119);
  int unsigned flips[ENDS];
  int unsigned episodes[ENDS];
  int unsigned lane;
  wait_link_up(50_000, "reset");
  set_traffic(1, 200, 20, 70);
  source_gap[0][0] = 80;
  source_gap[1][0] = 80;
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 98;
  bc_gap[1] = 98;
  for (int k = 0; k < count; k++) begin
    cycles(spacing);
    lane = rng.below(NL);
    cable_flip_requests[k%2][lane]++;
  end
  cycles(spacing);
  drain(200_000);
  for (int d = 0; d < ENDS; d++) begin
    flips[d] = 0;
    for (int l = 0; l < NL; l++) flips[d] += cable_flips[d][l];
  end
  episodes[0] = u_link_a.polarity_flips;
  episodes[1] = u_link_b.polarity_flips;
  for (int d = 0; d < ENDS; d++) begin
    tb_note(
        $sformatf(
        "%s: %0d bit flips, %0d retry episodes", d == 0 ? "a_to_b" : "b_to_a", flips[d], episodes[d]
        ));
    if (flips[d] != count / 2)
      tb_error($sformatf("%0d flips placed, expected %0d", flips[d], count / 2));
    if (episodes[d] != flips[d]) begin
      tb_error($sformatf(
               "%s: %0d single bit errors gave %0d retry episodes",
               d == 0 ? "a_to_b" : "b_to_a",
               flips[d],
               episodes[d]
               ));
    end
  end
endtask

// The A to B cable is pulled in mid-traffic with the recovered clock stopping, and
// plugged back in. The link comes back without a peer reset, so nothing may be lost.
task automatic test_reconnect();
  int unsigned delivered_before[ENDS];
  wait_link_up(50_000, "reset");
  set_traffic(1, 200, 20, 60);
  source_gap[0][0] = 80;
  source_gap[1][0] = 80;
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 98;
  bc_gap[1] = 98;
  cycles(8_000);
  for (int l = 0; l < NL; l++) begin
    cable_stop_clock[0][l] = 1;
    cable_connected[0][l]  = 0;
  end
  cycles(3_000);
  for (int l = 0; l < NL; l++) cable_connected[0][l] = 1;
  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  wait_link_up(100_000, "reconnect");
  cycles(10_000);
  drain(200_000);
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10) begin
    tb_error("traffic did not resume after the reconnect");
  end
endtask

// One packet at a time on every VC of both ends, each length and kind of end, and each
// must arrive before the next is sent.
task automatic send_one_packet(input int unsigned length, input int unsigned kind,
                               input bit all_ports);
  int unsigned waited = 0;
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < NV; v++) begin
      if (!all_ports && (e != 0 || v != 0)) continue;
      source_min_bytes[e][v] = length;
      source_max_bytes[e][v] = length;
      source_gap[e][v] = 0;
      source_tuser[e][v] = kind == 1 ? 100 : 0;
      source_empty_last[e][v] = kind == 2 ? 100 : 0;
      source_enable[e][v] = 1;
    end
  end
  do @(posedge clk_a); while (!source_busy[0][0]);
  for (int e = 0; e < ENDS; e++) for (int v = 0; v < NV; v++) source_enable[e][v] = 0;
  while (sources_busy() || u_score_ab.outstanding() != 0 || u_score_ba.outstanding() != 0) begin
    @(posedge clk_a);
    if (++waited == 5_000) begin
      tb_error($sformatf(
               "%0d-byte packet (end kind %0d%s) not delivered in 5000 cycles",
               length,
               kind,
               all_ports ? ", every port" : ", a vc0 only"
               ));
      return;
    end
  end
endtask

task automatic test_packet_ends();
  int unsigned lengths[] = '{1, 2, 3, 4, 5, 7, 8, 9, 12, 63, 64, 65, 255, 256, 257, 600};
  wait_link_up(50_000, "reset");
  for (int e = 0; e < ENDS; e++) for (int v = 0; v < NV; v++) sink_ready[e][v] = 70;
  for (int all_ports = 0; all_ports < 2; all_ports++) begin
    foreach (lengths[i]) begin
      for (int kind = 0; kind < 3; kind++) begin
        if (kind == 2 && lengths[i] % (4 * DP) != 0) continue;
        send_one_packet(lengths[i], kind, all_ports[0]);
        cycles(50);
      end
    end
  end
  drain(20_000);
endtask

task automatic test_broadcast();
  wait_link_up(50_000, "reset");
  set_traffic(1, 128, 50, 70);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 10;
  bc_gap[1] = 10;
  bc_ready[0] = 3;
  bc_ready[1] = 3;
  cycles(20_000);
  bc_ready[0] = 100;
  bc_ready[1] = 100;
  drain(200_000);
  if (u_score_ab.bc_stream.delivered_count < 20 || u_score_ba.bc_stream.delivered_count < 20) begin
    tb_error("fewer than 20 broadcasts delivered in a direction");
  end
endtask

task automatic test_core_reset(input int unsigned which);
  int unsigned delivered_before[ENDS];
  wait_link_up(50_000, "reset");
  set_traffic(1, 200, 20, 60);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 90;
  bc_gap[1] = 90;
  bc_ready[0] = 60;
  bc_ready[1] = 60;
  cycles(8_000);
  reset_core(which, 40);
  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  wait_link_up(100_000, "core reset");
  cycles(10_000);
  drain(200_000);
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10) begin
    tb_error("traffic did not resume after the core reset");
  end
endtask

task automatic test_rx_reset();
  int unsigned delivered_before[ENDS];
  wait_link_up(50_000, "reset");
  set_traffic(1, 200, 20, 60);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 90;
  bc_gap[1] = 90;
  bc_ready[0] = 60;
  bc_ready[1] = 60;
  cycles(8_000);
  #(CLOCK_PERIOD_PS * 0.45);
  rx_rst_n_b[0] = 1'b0;
  cycles(30);
  @(posedge rx_clk_b[0]);
  rx_rst_n_b[0] <= 1'b1;
  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  cycles(10_000);
  drain(200_000);
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10) begin
    tb_error("traffic did not resume after the receive reset");
  end
endtask

// Sources hold beats and an APB read is placed so that its setup phase is sampled at
// the first clock edge after the reset input rises.
task automatic release_with_access(input int unsigned which);
  logic [31:0] value;
  if (which == 0) begin
    @(posedge clk_a);
    rst_n_a <= 1'b1;
    u_apb_a.read(REG_CONFIG, value);
    check_config("end a", value);
  end else begin
    @(posedge clk_b);
    rst_n_b <= 1'b1;
    u_apb_b.read(REG_CONFIG, value);
    check_config("end b", value);
  end
endtask

task automatic test_reset_access();
  set_traffic(1, 64, 0, 80);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 0;
  bc_gap[1] = 0;
  bc_ready[0] = 80;
  bc_ready[1] = 80;
  clocks_running = 1;
  cycles(30);
  rx_rst_n_a <= '1;
  rx_rst_n_b <= '1;
  fork
    release_with_access(0);
    release_with_access(1);
  join
  wait_link_up(50_000, "reset");
  cycles(3_000);
  #(CLOCK_PERIOD_PS * 0.3);
  rst_n_a = 1'b0;
  u_link_a.expect_restart();
  u_link_b.expect_restart();
  fork
    watch_far_end(0);
  join_none
  cycles(25);
  release_with_access(0);
  wait_link_up(100_000, "core reset");
  cycles(3_000);
  drain(200_000);
endtask

// Without a single fault the multi-lane layer makes no error word of its own, so its
// counters stay at zero at both ends, from power-up and again at the end that is reset.
task automatic expect_no_stripe_errors(input int unsigned which, input string what);
  logic [11:0] addresses[3] = '{STRIPE_ERR, ALIGN_ERR, CODE_ERR};
  string names[3] = '{"STRIPE_ERR", "ALIGN_ERR", "CODE_ERR"};
  logic [31:0] value;
  for (int i = 0; i < 3; i++) begin
    read_register(which, addresses[i], value);
    if (value != 0)
      tb_error($sformatf("%s, end %s: %s reads %0d", what, which == 0 ? "a" : "b", names[i], value
               ));
  end
endtask

task automatic test_clean_counters();
  wait_link_up(50_000, "reset");
  set_traffic(1, 300, 20, 70);
  bc_enable[0] = 1;
  bc_enable[1] = 1;
  bc_gap[0] = 95;
  bc_gap[1] = 95;
  cycles(10_000);
  for (int e = 0; e < ENDS; e++) expect_no_stripe_errors(e, "after power-up");
  if (u_link_a.polarity_flips != 0 || u_link_b.polarity_flips != 0)
    tb_error($sformatf(
             "retry episodes on a clean link: a %0d, b %0d",
             u_link_a.polarity_flips,
             u_link_b.polarity_flips
             ));
  reset_core(0, 40);
  wait_link_up(100_000, "core reset");
  cycles(10_000);
  drain(200_000);
  expect_no_stripe_errors(0, "after a core reset of end a");
  if (mlane_reset_checks == 0) tb_error("the multi-lane layer was never checked in reset");
endtask

task automatic run_link_test(output bit found);
  found = 1;
  case (test_name)
    "bringup": begin
      power_up(20);
      test_bringup(1);
    end
    "bringup_invert": begin
      cable_invert[0][0] = 1;
      power_up(20);
      test_bringup(1);
    end
    "autostart": begin
      power_up(20);
      test_autostart();
    end
    "traffic": begin
      power_up(20);
      test_traffic(40_000, 300);
    end
    "traffic_short": begin
      power_up(20);
      test_traffic_short();
    end
    "traffic_100m": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_traffic(40_000, 600);
    end
    "reconnect": begin
      power_up(20);
      test_reconnect();
    end
    "packet_ends": begin
      power_up(20);
      test_packet_ends();
    end
    "flips": begin
      power_up(20);
      test_flips(24, 2_500);
    end
    "broadcast": begin
      power_up(20);
      test_broadcast();
    end
    "ppm_plus": begin
      ppm[1] = 100.0;
      power_up(20);
      test_traffic(60_000, 300);
    end
    "ppm_minus": begin
      ppm[1] = -100.0;
      power_up(20);
      test_traffic(60_000, 300);
    end
    "ppm_wide": begin
      ppm[0] = -100.0;
      ppm[1] = 100.0;
      power_up(20);
      test_traffic(60_000, 300);
    end
    "core_reset_a": begin
      power_up(20);
      test_core_reset(0);
    end
    "core_reset_b": begin
      power_up(20);
      test_core_reset(1);
    end
    "rx_reset": begin
      power_up(20);
      test_rx_reset();
    end
    "reset_access": test_reset_access();
    "clean_counters": begin
      mlane_reset_check = 1;
      power_up(20);
      test_clean_counters();
    end
    default: found = 0;
  endcase
endtask
