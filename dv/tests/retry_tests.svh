// Retry layer tests: aimed errors, lost NACK, resend, broadcast and retry timing, included in sdl_tb_top.

// COMMON
localparam int unsigned AIM_WAIT_CYCLES = 30_000;
localparam int unsigned MAX_FRAME_CYCLES = BUILD_SMALL ? 132 : 33;

int unsigned retry_flips[ENDS];
int unsigned retry_expected[ENDS];

function automatic int unsigned episodes(input int unsigned d);
  return d == 0 ? u_link_a.polarity_flips : u_link_b.polarity_flips;
endfunction

function automatic string direction(input int unsigned d);
  return d == 0 ? "a_to_b" : "b_to_a";
endfunction

function automatic string aim_name(input sdl_tb_aim_e kind, input int unsigned index);
  if (kind == AIM_DATA_WORD || kind == AIM_BC_WORD) return $sformatf("%s %0d", kind.name(), index);
  return kind.name();
endfunction

task automatic disarm(input int unsigned d);
  if (d == 0) u_link_a.aim(AIM_NONE, 0, 0, 0);
  else u_link_b.aim(AIM_NONE, 0, 0, 0);
endtask

// Arms the sending end of direction d and waits until the flip is scheduled.
task automatic aim_flip(input int unsigned d, input sdl_tb_aim_e kind, input int unsigned index,
                        input int unsigned character, input int unsigned bit_index,
                        input int unsigned length, input bit all_lanes, input bit resend_only,
                        output bit placed, input bit between_frames = 0);
  int unsigned flips_before = aimed_flips[d];
  int unsigned waited = 0;
  aim_character[d] = character;
  aim_bit[d] = bit_index;
  aim_length[d] = length;
  if (d == 0) u_link_a.aim(kind, index, all_lanes, resend_only);
  else u_link_b.aim(kind, index, all_lanes, resend_only);
  if (between_frames && d == 0) u_link_a.aim_outside_frames();
  if (between_frames && d == 1) u_link_b.aim_outside_frames();
  placed = 0;
  while (aimed_flips[d] == flips_before) begin
    @(posedge clk_a);
    if (++waited == AIM_WAIT_CYCLES) begin
      disarm(d);
      tb_error($sformatf(
               "%s: no %s word%s in %0d cycles",
               direction(
                   d
               ),
               aim_name(
                   kind, index
               ),
               resend_only ? string'(" of a resend") : string'(""),
               AIM_WAIT_CYCLES
               ));
      return;
    end
  end
  placed = 1;
  retry_flips[d]++;
endtask

// Waits until each direction has at least the expected number of new retry episodes, then
// for a quiet time, and checks that the counts are exact.
task automatic settle_episodes(input int unsigned before_ab, input int unsigned before_ba,
                               input int unsigned expect_ab, input int unsigned expect_ba,
                               input int unsigned quiet, input string what);
  int unsigned waited = 0;
  int unsigned seen_ab;
  int unsigned seen_ba;
  int unsigned limit = 8 * quiet;
  retry_expected[0] += expect_ab;
  retry_expected[1] += expect_ba;
  forever begin
    seen_ab = episodes(0) - before_ab;
    seen_ba = episodes(1) - before_ba;
    if ((seen_ab >= expect_ab && seen_ba >= expect_ba) || waited == limit) break;
    @(posedge clk_a);
    waited++;
  end
  cycles(quiet);
  seen_ab = episodes(0) - before_ab;
  seen_ba = episodes(1) - before_ba;
  if (seen_ab != expect_ab || seen_ba != expect_ba) begin
    tb_error($sformatf(
             "%s: retry episodes a_to_b %0d b_to_a %0d, expected %0d and %0d",
             what,
             seen_ab,
             seen_ba,
             expect_ab,
             expect_ba
             ));
  end
endtask

// One aimed error and its episode. A flip on direction d is answered by the far end's
// NACK, so the polarity of d's transmitter flips once.
task automatic one_aimed_error(input int unsigned d, input sdl_tb_aim_e kind,
                               input int unsigned index, input int unsigned character,
                               input int unsigned bit_index, input int unsigned length,
                               input bit all_lanes, input int unsigned quiet);
  int unsigned before_ab = episodes(0);
  int unsigned before_ba = episodes(1);
  bit placed;
  aim_flip(d, kind, index, character, bit_index, length, all_lanes, 0, placed);
  if (!placed) return;
  settle_episodes(before_ab, before_ba, d == 0, d == 1, quiet, $sformatf(
                  "%s %s character %0d bit %0d length %0d%s",
                  direction(
                      d
                  ),
                  aim_name(
                      kind, index
                  ),
                  character,
                  bit_index,
                  length,
                  all_lanes ? string'(" on every lane") : string'("")
                  ));
endtask

function automatic int unsigned settle_quiet();
  return 2 * (cable_delay[0][NL-1] + cable_delay[1][NL-1]) + 6 * MAX_FRAME_CYCLES + 400;
endfunction

// The tests place an error every thousand-odd cycles, faster than the bucket's reset
// settings allow (about eight isolated errors in a few thousand words take a lane down), so
// the bucket is set to leak every 16 good words. Lane drops are checked at the end.
localparam logic [11:0] REG_BUCKET = 12'h010;
localparam logic [11:0] REG_LANE_BUCKET_OVF = 12'h110;
localparam logic [11:0] REG_LANE_LOS = 12'h114;
localparam logic [31:0] RETRY_BUCKET = {4'd0, 12'd16, 8'd31, 4'd0, 4'd4};

task automatic set_retry_bucket();
  fork
    u_apb_a.write(REG_BUCKET, RETRY_BUCKET);
    u_apb_b.write(REG_BUCKET, RETRY_BUCKET);
  join
endtask

task automatic check_no_lane_drop();
  logic [31:0] value;
  for (int e = 0; e < ENDS; e++) begin
    for (int l = 0; l < NL; l++) begin
      read_register(e, REG_LANE_BUCKET_OVF + 12'(l) * REG_LANE_STRIDE, value);
      if (value != 0) begin
        tb_error($sformatf("end %s lane %0d: %0d bucket overflows", e == 0 ? "a" : "b", l, value));
      end
      read_register(e, REG_LANE_LOS + 12'(l) * REG_LANE_STRIDE, value);
      if (value != 0) begin
        tb_error($sformatf(
                 "end %s lane %0d: %0d losses of signal with the cables connected",
                 e == 0 ? "a" : "b",
                 l,
                 value
                 ));
      end
    end
  end
endtask

task automatic retry_traffic(input int unsigned max_bytes, input int unsigned gap,
                             input int unsigned bc_gap_percent);
  set_traffic(1, max_bytes, gap, 90);
  source_gap[0][0] = 50;
  source_gap[1][0] = 50;
  for (int e = 0; e < ENDS; e++) begin
    bc_enable[e] = bc_gap_percent < 100;
    bc_gap[e] = bc_gap_percent;
    bc_ready[e] = 90;
  end
endtask

// The flips counted by the receive-side checks must all have landed, and the episodes
// must match the errors.
task automatic retry_summary(input string what);
  int unsigned landed[ENDS];
  check_no_lane_drop();
  for (int d = 0; d < ENDS; d++) landed[d] = 0;
  for (int l = 0; l < NL; l++) begin
    landed[0] += flips_landed[0][l];
    landed[1] += flips_landed[1][l];
  end
  for (int d = 0; d < ENDS; d++) begin
    tb_note($sformatf(
            "%s %s: %0d aimed errors, %0d flips landed, %0d retry episodes, %0d expected",
            what,
            direction(
                d
            ),
            retry_flips[d],
            landed[d],
            episodes(
                d
            ),
            retry_expected[d]
            ));
    if (episodes(d) != retry_expected[d]) begin
      tb_error(
          $sformatf(
          "%s: %0d retry episodes for %0d expected", direction(d), episodes(d), retry_expected[d]));
    end
    if (landed[d] < aimed_flips[d]) begin
      tb_error($sformatf(
               "%s: %0d of %0d scheduled flips confirmed on the receive side",
               direction(
                   d
               ),
               landed[d],
               aimed_flips[d]
               ));
    end
  end
endtask

// POSITIONS IN A DATA FRAME
// Every word of a data frame, the start word and END in each character and the payload
// words with the character rotating, alternating between the directions.
task automatic test_data_positions();
  sdl_tb_rand  rng = new(seed, 32'hA1A0);
  int unsigned quiet;
  int unsigned n = 0;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(1000, 5, 97);
  quiet = settle_quiet();
  cycles(3_000);
  for (int c = 0; c < 4; c++) begin
    one_aimed_error(n++ % 2, AIM_SDF, 0, c, rng.below(10), 1, 0, quiet);
  end
  for (int w = 1; w <= MAX_FRAME_WORDS; w++) begin
    one_aimed_error(n++ % 2, AIM_DATA_WORD, w, w % 4, rng.below(10), 1, 0, quiet);
  end
  for (int c = 0; c < 4; c++) begin
    one_aimed_error(n++ % 2, AIM_DATA_END, 0, c, rng.below(10), 1, 0, quiet);
  end
  drain(200_000);
  retry_summary("data frame positions");
endtask

// Broadcast, FCT and idle frames, every character of every word, in both directions.
task automatic test_frame_positions(input sdl_tb_aim_e kinds[$], input int unsigned words[$],
                                    input string what);
  sdl_tb_rand  rng = new(seed, 32'hA1A1);
  int unsigned quiet;
  int unsigned n = 0;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  quiet = settle_quiet();
  cycles(2_000);
  foreach (kinds[k]) begin
    for (int c = 0; c < 4; c++) begin
      one_aimed_error(n++ % 2, kinds[k], words[k], c, rng.below(10), 1, 0, quiet);
    end
  end
  drain(200_000);
  retry_summary(what);
endtask

// Control words inside and between frames: ACK, FULL, CC and ALIGN, one lane and, for the
// column words, every lane. With one lane the stream has no gaps and so no IDLE fill words,
// which are aimed at only when there are several lanes.
task automatic test_control_words();
  sdl_tb_rand rng = new(seed, 32'hA1A2);
  sdl_tb_aim_e kinds[4] = '{AIM_ACK, AIM_FULL, AIM_CC, AIM_ALIGN};
  int unsigned quiet;
  int unsigned n = 0;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  quiet = settle_quiet();
  retry_traffic(64, 97, 99);
  cycles(2_000);
  foreach (kinds[k]) begin
    for (int c = 0; c < 4; c++) begin
      one_aimed_error(n++ % 2, kinds[k], 0, c, rng.below(10), 1, 0, quiet);
    end
  end
  if (NL > 1) begin
    for (int c = 0; c < 4; c++) begin
      one_aimed_error(n++ % 2, AIM_CC, 0, c, rng.below(10), 1, 1, quiet);
      one_aimed_error(n++ % 2, AIM_ALIGN, 0, c, rng.below(10), 1, 1, quiet);
      one_aimed_error(n++ % 2, AIM_IDLE, 0, c, rng.below(10), 1, 0, quiet);
    end
  end
  drain(200_000);
  retry_summary("control words");
endtask

// LOST NACK
// An error from A to B, then the NACK that B sends for it is damaged on its way back, once
// in each character and once with the repeat damaged too. The damaged NACK is itself an
// error at A, so each direction has one episode, and B must repeat its NACK.
task automatic test_lost_nack();
  sdl_tb_rand rng = new(seed, 32'hA1A3);
  int unsigned quiet;
  int unsigned before_ab;
  int unsigned before_ba;
  int unsigned nacks;
  bit placed;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(600, 10, 97);
  quiet = settle_quiet();
  cycles(3_000);
  for (int round = 0; round < 5; round++) begin
    before_ab = episodes(0);
    before_ba = episodes(1);
    nacks = u_link_b.nack_words;
    aim_flip(0, AIM_DATA_WORD, 1 + rng.below(8), rng.below(4), rng.below(10), 1, 0, 0, placed);
    if (!placed) continue;
    aim_flip(1, AIM_NACK, 0, round % 4, rng.below(10), 1, 0, 0, placed);
    if (!placed) continue;
    if (round == 4) begin
      aim_flip(1, AIM_NACK, 0, rng.below(4), rng.below(10), 1, 0, 0, placed);
      if (!placed) continue;
    end
    settle_episodes(before_ab, before_ba, 1, 1, quiet, $sformatf("lost NACK round %0d", round));
    if (u_link_b.nack_words - nacks < (round == 4 ? 3 : 2)) begin
      tb_error($sformatf(
               "lost NACK round %0d: end b sent %0d NACK words, so the NACK was not repeated",
               round,
               u_link_b.nack_words - nacks
               ));
    end
  end
  drain(200_000);
  retry_summary("lost NACK");
endtask

// SECOND ERROR DURING A RESEND
// An error, then a second one aimed into a word of a resent frame. The second starts a
// new episode from the new acknowledgment point. The 100 m cable keeps several frames
// unacknowledged, because a frame still being sent when the NACK arrives is rolled back
// and sent again as a first transmission, not resent.
task automatic test_second_error();
  sdl_tb_rand rng = new(seed, 32'hA1A4);
  sdl_tb_aim_e kinds[6] = '{
      AIM_SDF,
      AIM_DATA_WORD,
      AIM_DATA_END,
      AIM_DATA_WORD,
      AIM_SDF,
      AIM_DATA_END
  };
  int unsigned quiet;
  int unsigned before_ab;
  int unsigned before_ba;
  int unsigned d;
  int unsigned resent;
  bit placed;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(1000, 5, 97);
  quiet = settle_quiet();
  cycles(3_000);
  foreach (kinds[k]) begin
    d = k % 2;
    before_ab = episodes(0);
    before_ba = episodes(1);
    resent = d == 0 ? u_link_a.data_resent : u_link_b.data_resent;
    aim_flip(d, AIM_DATA_WORD, 1 + rng.below(16), rng.below(4), rng.below(10), 1, 0, 0, placed);
    if (!placed) continue;
    aim_flip(d, kinds[k], kinds[k] == AIM_DATA_WORD ? 1 + rng.below(4) : 0, rng.below(4), rng.below(
             10), 1, 0, 1, placed);
    settle_episodes(before_ab, before_ba, d == 0 ? 1 + placed : 0, d == 1 ? 1 + placed : 0, quiet,
                    $sformatf("second error in a resend at %s", kinds[k].name()));
  end
  drain(200_000);
  retry_summary("second error during a resend");
endtask

// BURSTS
// Bursts of adjacent line bits of several lengths, starting in payload words, start words
// and END words. Each burst is one error.
task automatic test_bursts();
  sdl_tb_rand rng = new(seed, 32'hA1A5);
  int unsigned lengths[] = '{2, 3, 4, 5, 7, 9, 12, 16, 20, 25, 32, 40};
  sdl_tb_aim_e kinds[3] = '{AIM_DATA_WORD, AIM_SDF, AIM_DATA_END};
  int unsigned quiet;
  int unsigned n = 0;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(1000, 5, 97);
  quiet = settle_quiet();
  cycles(3_000);
  foreach (lengths[i]) begin
    foreach (kinds[k]) begin
      one_aimed_error(n % 2, kinds[k], 2 + rng.below(60), rng.below(2), rng.below(10), lengths[i],
                      0, quiet);
      n++;
    end
  end
  drain(200_000);
  retry_summary("bursts");
endtask

// RANDOM FLIPS ON AN IDLE LINK
// No traffic, so the streams are idle frames, ACK, FULL, CC and ALIGN words. Single flips
// at random bits, one at a time, alternating between the directions.
task automatic test_idle_link_flips();
  int unsigned quiet;
  int unsigned before_ab;
  int unsigned before_ba;
  int unsigned flips_before;
  int unsigned d;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  quiet = settle_quiet();
  cycles(2_000);
  for (int k = 0; k < 24; k++) begin
    d = k % 2;
    before_ab = episodes(0);
    before_ba = episodes(1);
    flips_before = cable_flips[d][k%NL];
    cable_flip_requests[d][k%NL]++;
    cycles(4);
    if (cable_flips[d][k%NL] == flips_before) tb_error("random flip not placed");
    retry_flips[d]++;
    settle_episodes(before_ab, before_ba, d == 0, d == 1, quiet, $sformatf(
                    "random flip %0d on an idle link, %s lane %0d", k, direction(d), k % NL));
  end
  for (int d = 0; d < ENDS; d++) begin
    if (episodes(d) != retry_expected[d])
      tb_error($sformatf(
               "%s: %0d retry episodes for %0d random flips",
               direction(
                   d
               ),
               episodes(
                   d
               ),
               retry_expected[d]
               ));
  end
  check_no_lane_drop();
endtask

// ONE-WAY TIMES
// Measured on the last lane, which has the longest cable, from the transmit edge that takes
// a cycle to the receive edge at which the far codec samples its first bit.
time one_way[ENDS];

task automatic measure_one_way();
  one_way_probe[0] = 1;
  one_way_probe[1] = 1;
  cycles(2 * (cable_delay[0][NL-1] + cable_delay[1][NL-1]) + 20);
  one_way[0] = g_retry[NL-1].u_check_ab.one_way_time;
  one_way[1] = g_retry[NL-1].u_check_ba.one_way_time;
  if (one_way[0] == 0 || one_way[1] == 0) begin
    tb_error("one-way time not measured");
    return;
  end
  tb_note($sformatf(
          "one-way time a_to_b %0.1f cycles, b_to_a %0.1f cycles",
          real'(one_way[0]) / CLOCK_PERIOD_PS,
          real'(one_way[1]) / CLOCK_PERIOD_PS
          ));
endtask

// LINK ONE-WAY TIMES
// The retry target's round trip is the sum of the two one-way times from an sdl_rtx output
// to the far sdl_rrx input, taken from data and FCT start words matched by their
// parameters while traffic flows. The shortest time seen is used, which gives the smaller
// round trip.
time link_one_way[ENDS];

task automatic measure_link_one_way();
  u_link_probe_ab.restart_window();
  u_link_probe_ba.restart_window();
  cycles(2 * (cable_delay[0][NL-1] + cable_delay[1][NL-1]) + 2_000);
  link_one_way[0] = u_link_probe_ab.one_way_min;
  link_one_way[1] = u_link_probe_ba.one_way_min;
  if (u_link_probe_ab.matched == 0 || u_link_probe_ba.matched == 0) begin
    tb_error("link one-way time not measured");
    return;
  end
  tb_note($sformatf(
          "link one-way time a_to_b %0.1f cycles, b_to_a %0.1f cycles",
          real'(link_one_way[0]) / CLOCK_PERIOD_PS,
          real'(link_one_way[1]) / CLOCK_PERIOD_PS
          ));
endtask

// RETRY TARGET
// Positions after the frame's own words are ALIGN and CC words inside a maximum frame, in
// each character, on one lane and then on every lane (DR-1, DR-6).
function automatic sdl_tb_aim_e column_kind(input int unsigned p);
  return ((p - MAX_FRAME_WORDS - 2) / 4) % 2 == 0 ? AIM_ALIGN : AIM_CC;
endfunction

function automatic bit column_all_lanes(input int unsigned p);
  return p - MAX_FRAME_WORDS - 2 >= 8;
endfunction

function automatic string position_name(input int unsigned p);
  if (p == 0) return "start word";
  if (p <= MAX_FRAME_WORDS) return $sformatf("payload word %0d", p);
  if (p == MAX_FRAME_WORDS + 1) return "END";
  return $sformatf(
      "%s character %0d%s",
      column_kind(
          p
      ).name(),
      p % 4,
      column_all_lanes(
          p
      ) ? string'(" on every lane") : string'("")
  );
endfunction

// A single-bit error in every position of a maximum data frame from A to B, over the 100 m
// cable, and in column words placed inside such a frame. From the corrupted frame's END at
// B's sdl_rrx input (its END at A's sdl_rtx output plus the link one-way time) to the beat
// at B's VC port that completes its resent copy, against the round trip plus one maximum
// frame time plus 64 cycles. Only frames whose last word ends a beat at the
// VC port are measured, because a beat that the frame shares with the next frame of its VC
// leaves the port only when that frame arrives.
task automatic test_retry_target();
  sdl_tb_rand rng = new(seed, 32'hA1A6);
  int unsigned quiet;
  int unsigned frames_before;
  int unsigned waited;
  int unsigned measured = 0;
  int unsigned attempts;
  real latency;
  real limit;
  real worst = 0.0;
  real worst_column = 0.0;
  int unsigned worst_position = 0;
  bit placed;
  bit done;
  int unsigned positions = MAX_FRAME_WORDS + 2 + (NL > 1 ? 16 : 8);
  time end_sent;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  measure_one_way();

  // Packets of 1023 bytes take 256 words with their EOP, so maximum frames keep ending on
  // beat boundaries.
  set_traffic(1, 2000, 0, 100);
  for (int v = 0; v < NV; v++) begin
    source_min_bytes[0][v] = 1023;
    source_max_bytes[0][v] = 1023;
    source_enable[1][v] = v == 0;
  end
  source_gap[1][0] = 80;
  quiet = settle_quiet();
  cycles(2_000);
  measure_link_one_way();
  limit = real'(link_one_way[0] + link_one_way[1]) / CLOCK_PERIOD_PS + real'(MAX_FRAME_CYCLES) +
      64.0;
  for (int p = 0; p < positions; p++) begin
    done = 0;
    for (attempts = 0; attempts < 24 && !done; attempts++) begin
      frames_before = u_link_a.aimed_frames;
      if (p == 0) aim_flip(0, AIM_SDF, 0, p % 4, rng.below(10), 1, 0, 0, placed);
      else if (p <= MAX_FRAME_WORDS)
        aim_flip(0, AIM_DATA_WORD, p, p % 4, rng.below(10), 1, 0, 0, placed);
      else if (p == MAX_FRAME_WORDS + 1)
        aim_flip(0, AIM_DATA_END, 0, p % 4, rng.below(10), 1, 0, 0, placed);
      else aim_flip(0, column_kind(p), 0, p % 4, rng.below(10), 1, column_all_lanes(p), 0, placed);
      if (!placed) break;
      retry_expected[0]++;
      if (!u_link_a.hit_in_data_frame) begin
        cycles(quiet);
        continue;
      end
      waited = 0;
      while (u_link_a.aimed_frames == frames_before && waited < 2_000) begin
        @(posedge clk_a);
        waited++;
      end
      if (u_link_a.aimed_frames == frames_before) begin
        tb_error($sformatf("%s: the aimed frame never ended on the wire", position_name(p)));
        cycles(quiet);
        continue;
      end
      if (u_link_a.aimed_words != MAX_FRAME_WORDS || !u_link_a.aimed_new ||
          u_link_a.aimed_packet_words % DP != 0) begin
        tb_note($sformatf(
                "%s: frame of %0d words, %s, %0d words into its packet, not measured",
                position_name(
                    p
                ),
                u_link_a.aimed_words,
                u_link_a.aimed_new ? "new" : "resent",
                u_link_a.aimed_packet_words
                ));
        cycles(quiet);
        continue;
      end
      u_score_ab.watch_delivery(u_link_a.aimed_vc, u_link_a.aimed_bytes, u_link_a.aimed_ends);
      waited = 0;
      while (u_score_ab.watch_armed && waited < 20_000) begin
        @(posedge clk_a);
        waited++;
      end
      if (u_score_ab.watch_armed) begin
        tb_error($sformatf("%s: resent frame not delivered", position_name(p)));
        u_score_ab.watch_armed = 0;
      end else begin
        end_sent = u_link_probe_ab.end_time(u_link_a.aimed_end_param, u_link_a.aimed_end_time);
        if (end_sent == 0) tb_error($sformatf("%s: END not found at the sdl_rtx output", position_name(p)));
        latency = real'(u_score_ab.watch_time - end_sent - link_one_way[0]) / CLOCK_PERIOD_PS;
        tb_note($sformatf("%s: delivered %0.1f cycles after the END", position_name(p), latency));
        measured++;
        done = 1;
        if (p <= MAX_FRAME_WORDS + 1 && latency > worst) begin
          worst = latency;
          worst_position = p;
        end
        if (p > MAX_FRAME_WORDS + 1 && latency > worst_column) worst_column = latency;
        if (latency > limit) begin
          tb_error($sformatf(
                   "%s: corrupted frame delivered %0.1f cycles after its END, limit %0.1f",
                   position_name(
                       p
                   ),
                   latency,
                   limit
                   ));
        end
      end
      cycles(quiet);
    end
    if (!done) tb_error($sformatf("%s: no maximum frame measured", position_name(p)));
  end
  drain(200_000);
  retry_summary("retry target");
  $display(
      "RESULT retry: worst %0.1f cycles at the %s, %0d of %0d positions measured, limit %0.1f (round trip %0.1f + %0d + 64)",
      worst, position_name(worst_position), measured, positions, limit,
      real'(link_one_way[0] + link_one_way[1]) / CLOCK_PERIOD_PS, MAX_FRAME_CYCLES);
  $display("RESULT retry: worst %0.1f cycles for ALIGN and CC words in the frame", worst_column);
endtask

// BROADCAST LATENCY
// From acceptance at the port to the edge at which the PHY takes the first half of the
// broadcast's SBF. Accepted broadcasts and new SBFs are paired in order.
real bc_worst[ENDS];
int unsigned bc_measured[ENDS];

task automatic collect_bc_latency(input string phase, input real limit);
  real latency;
  for (int d = 0; d < ENDS; d++) begin
    while (bc_accept_times[d].size() > 0 &&
           (d == 0 ? u_link_a.bc_first_times.size() : u_link_b.bc_first_times.size()) > 0) begin
      if (d == 0) latency = real'(u_link_a.bc_first_times.pop_front() - bc_accept_times[d][0]);
      else latency = real'(u_link_b.bc_first_times.pop_front() - bc_accept_times[d][0]);
      void'(bc_accept_times[d].pop_front());
      latency = latency / CLOCK_PERIOD_PS;
      bc_measured[d]++;
      if (latency > bc_worst[d]) bc_worst[d] = latency;
      if (latency > limit || latency < 0.0) begin
        tb_error($sformatf(
                 "%s %s: broadcast on the wire %0.1f cycles after acceptance, limit %0.1f",
                 phase,
                 direction(
                     d
                 ),
                 latency,
                 limit
                 ));
      end
    end
  end
endtask

task automatic report_bc_latency(input string phase, input real limit);
  $display(
      "RESULT broadcast %s: worst %0.1f cycles a_to_b, %0.1f cycles b_to_a, %0d and %0d broadcasts, limit %0.1f",
      phase, bc_worst[0], bc_worst[1], bc_measured[0], bc_measured[1], limit);
  for (int d = 0; d < ENDS; d++) begin
    bc_worst[d] = 0.0;
    bc_measured[d] = 0;
  end
endtask

// Exactly one broadcast: the source sees its enable at one clock edge only.
task automatic offer_broadcast(input int unsigned e);
  int unsigned sent_before = bc_sent[e];
  int unsigned waited = 0;
  bc_gap[e] = 0;
  if (e == 0) @(negedge clk_a);
  else @(negedge clk_b);
  bc_enable[e] = 1;
  if (e == 0) @(negedge clk_a);
  else @(negedge clk_b);
  bc_enable[e] = 0;
  while (bc_sent[e] == sent_before && waited < 2_000) begin
    @(posedge clk_a);
    waited++;
  end
  if (bc_sent[e] == sent_before) tb_error($sformatf("%s: broadcast not accepted", direction(e)));
endtask

// Broadcasts one at a time, 120 to 300 cycles apart, which keeps fewer than four in the B
// window over the 100 m cable.
task automatic sparse_broadcasts(input int unsigned e, input int unsigned count);
  sdl_tb_rand rng = new(seed, 32'hA1AB + e);
  repeat (count) begin
    cycles(rng.range(120, 300));
    offer_broadcast(e);
  end
endtask

// The retry phase provokes a NACK and offers four broadcasts at A so that they are accepted
// about when the NACK reaches A, with the lead changing from round to round. Rounds count
// when the resend cut a maximum frame late (48 or more payload words) with four broadcasts
// unacknowledged. The B window never overflows here. A full window is the subject of
// bc_latency_window.
task automatic test_bc_latency();
  sdl_tb_rand rng = new(seed, 32'hA1A7);
  real limit = real'(MAX_FRAME_CYCLES) + 16.0;
  int unsigned quiet;
  int unsigned nacks;
  int unsigned aborts;
  int unsigned waited;
  int unsigned late_rounds = 0;
  int unsigned unacked;
  int unsigned lead;
  int unsigned word;
  bit placed;
  bit collecting;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  measure_one_way();
  for (int d = 0; d < ENDS; d++) begin
    bc_worst[d] = 0.0;
    bc_measured[d] = 0;
  end

  // normal traffic
  retry_traffic(1000, 10, 100);
  cycles(2_000);
  collecting = 1;
  fork
    sparse_broadcasts(0, 60);
    sparse_broadcasts(1, 60);
    while (collecting) begin
      cycles(100);
      collect_bc_latency("normal traffic", limit);
    end
    begin
      waited = 0;
      while (bc_measured[0] + bc_measured[1] < 120 && waited < 100_000) begin
        cycles(100);
        waited += 100;
      end
      collecting = 0;
    end
  join
  report_bc_latency("normal traffic", limit);

  // retry
  // VC0 is left off at A. At its top priority and saturated it runs at the far end's
  // credit, and its frames are then cut to the credit returned by each FCT.
  set_traffic(1, 2000, 0, 100);
  for (int v = 0; v < NV; v++) source_enable[1][v] = v == 0;
  source_enable[0][0] = 0;
  source_gap[1][0] = 80;
  quiet = settle_quiet();
  cycles(3_000);
  for (int round = 0; round < 40; round++) begin
    nacks  = u_link_b.nack_words;
    aborts = u_link_a.abort_payload_words.size();
    word   = 1 + rng.below(64);
    aim_flip(0, AIM_DATA_WORD, word, rng.below(4), rng.below(10), 1, 0, 0, placed);
    if (!placed) continue;
    retry_expected[0]++;
    waited = 0;
    while (u_link_b.nack_words == nacks && waited < 2_000) begin
      @(posedge clk_b);
      waited++;
    end
    lead   = rng.below(40);
    waited = int'(one_way[1] / CLOCK_PERIOD_PS);
    cycles(waited > lead ? waited - lead : 0);
    repeat (B_WINDOW) offer_broadcast(0);
    waited = 0;
    while (u_link_a.abort_payload_words.size() == aborts && waited < 2_000) begin
      @(posedge clk_a);
      waited++;
    end
    if (u_link_a.abort_payload_words.size() > aborts) begin
      unacked = 7'(u_link_a.last_b - u_link_b.acked_b);
      if (u_link_a.abort_payload_words[aborts] >= 48 && unacked >= B_WINDOW) late_rounds++;
      tb_note($sformatf(
              "round %0d: word %0d, lead %0d, abort after %0d words, %0d unacknowledged",
              round,
              word,
              lead,
              u_link_a.abort_payload_words[aborts],
              unacked
              ));
    end else begin
      tb_note($sformatf("round %0d: word %0d, lead %0d, no abort", round, word, lead));
    end
    cycles(quiet);
    collect_bc_latency("retry", limit);
  end
  drain(200_000);
  collect_bc_latency("retry", limit);
  report_bc_latency("retry", limit);
  tb_note($sformatf(
          "%0d rounds with the NACK late in a maximum frame and %0d broadcasts unacknowledged",
          late_rounds,
          B_WINDOW
          ));
  if (late_rounds == 0)
    tb_error("no round had the NACK late in a maximum frame with a full B window");
  retry_summary("broadcast latency");
endtask

// Broadcasts offered as fast as the port takes them over the 100 m cable. The transmit
// register takes a broadcast while the B window is full, and it then waits for an ACK, about
// one round trip. Every accepted broadcast is held to the target.
task automatic test_bc_latency_window();
  real limit = real'(MAX_FRAME_CYCLES) + 16.0;
  wait_link_up(50_000, "reset");
  for (int d = 0; d < ENDS; d++) begin
    bc_worst[d] = 0.0;
    bc_measured[d] = 0;
  end
  retry_traffic(1000, 10, 0);
  repeat (100) begin
    cycles(100);
    collect_bc_latency("full window", limit);
  end
  drain(200_000);
  collect_bc_latency("full window", limit);
  report_bc_latency("full window", limit);
endtask

// BROADCASTS BACK TO BACK
// Broadcasts offered as fast as the ports take them, errors in their words, and errors in
// the B resend burst that follows a data error. The second error is aimed at a resent
// broadcast that the far end had not accepted, because a damaged duplicate is dropped
// within the first episode and starts no second one.
task automatic test_bc_back_to_back();
  sdl_tb_rand rng = new(seed, 32'hA1A8);
  sdl_tb_aim_e kinds[4] = '{AIM_SBF, AIM_BC_WORD, AIM_BC_WORD, AIM_BC_END};
  int unsigned words[4] = '{0, 1, 2, 0};
  int unsigned quiet;
  int unsigned before_ab;
  int unsigned before_ba;
  int unsigned n = 0;
  int unsigned second_errors = 0;
  int unsigned k;
  int unsigned d;
  bit placed;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(300, 40, 0);
  quiet = settle_quiet();
  cycles(2_000);
  foreach (kinds[k]) begin
    for (int c = 0; c < 4; c++) begin
      one_aimed_error(n++ % 2, kinds[k], words[k], c, rng.below(10), 1, 0, quiet);
    end
  end
  for (int round = 0; round < 24 && second_errors < 8; round++) begin
    k = second_errors % 4;
    d = round % 2;
    before_ab = episodes(0);
    before_ba = episodes(1);
    aim_flip(d, AIM_DATA_WORD, 1 + rng.below(8), rng.below(4), rng.below(10), 1, 0, 0, placed);
    if (!placed) continue;
    arm_second_broadcast(d, kinds[k], words[k], rng.below(4), rng.below(10), placed);
    if (placed) second_errors++;
    settle_episodes(before_ab, before_ba, d == 0 ? 1 + placed : 0, d == 1 ? 1 + placed : 0, quiet,
                    $sformatf("error in a B resend at %s %0d", kinds[k].name(), words[k]));
  end
  if (second_errors < 8)
    tb_error($sformatf("only %0d errors placed in B resends, expected 8", second_errors));
  drain(200_000);
  if (u_score_ab.bc_stream.delivered_count < 200 || u_score_ba.bc_stream.delivered_count < 200)
    tb_error("fewer than 200 broadcasts delivered in a direction");
  retry_summary("broadcasts back to back");
endtask

task automatic arm_second_broadcast(input int unsigned d, input sdl_tb_aim_e kind,
                                    input int unsigned index, input int unsigned character,
                                    input int unsigned bit_index, output bit placed);
  int unsigned flips_before = aimed_flips[d];
  int unsigned waited = 0;
  aim_character[d] = character;
  aim_bit[d] = bit_index;
  aim_length[d] = 1;
  if (d == 0) begin
    u_link_a.aim(kind, index, 0, 1);
    u_link_a.aim_broadcasts_after(u_link_a.hit_last_b);
  end else begin
    u_link_b.aim(kind, index, 0, 1);
    u_link_b.aim_broadcasts_after(u_link_b.hit_last_b);
  end
  placed = 0;
  while (aimed_flips[d] == flips_before && waited < 5_000) begin
    @(posedge clk_a);
    waited++;
  end
  if (aimed_flips[d] == flips_before) begin
    disarm(d);
    tb_note($sformatf(
            "%s: no resent broadcast the far end lacked, second error not placed", direction(d)));
    return;
  end
  placed = 1;
  retry_flips[d]++;
endtask

// STALLED BROADCAST SINK
// B's broadcast sink stops while A offers broadcasts. A may run ahead of B's deliveries by
// at most the B window and its own port register, and its port must refuse the rest.
task automatic test_bc_stall();
  int unsigned refused = 0;
  int unsigned ahead;
  int unsigned worst_ahead = 0;
  wait_link_up(50_000, "reset");
  retry_traffic(300, 30, 60);
  cycles(2_000);
  bc_ready[1] = 0;
  bc_gap[0]   = 0;
  repeat (4_000) begin
    @(posedge clk_a);
    if (s_bc_req_a.valid === 1'b1 && s_bc_rsp_a.ready !== 1'b1) refused++;
    ahead = u_score_ab.bc_stream.sent_count - u_score_ab.bc_stream.delivered_count;
    if (ahead > worst_ahead) worst_ahead = ahead;
  end
  tb_note(
      $sformatf(
      "stalled sink: a refused broadcasts for %0d cycles, at most %0d ahead", refused, worst_ahead
      ));
  if (worst_ahead > B_WINDOW + 1)
    tb_error($sformatf(
             "a accepted %0d broadcasts beyond b's deliveries, limit %0d", worst_ahead, B_WINDOW + 1
             ));
  if (refused < 3_000) tb_error("a's broadcast port did not hold back while b's sink stalled");
  bc_ready[1] = 90;
  bc_gap[0]   = 60;
  cycles(2_000);
  drain(200_000);
  if (episodes(0) != 0 || episodes(1) != 0) tb_error("retry episode on an error-free link");
endtask

// PEER RESET WITH A STALLED BROADCAST SINK
// B's sink is stopped with four or more of A's broadcasts accepted, then A is reset. After
// the link is up again A offers new broadcasts while the sink is still stopped. Old queued
// entries are discarded at B, so the new ones fit, and no exit of an old entry may count as
// an acknowledgment of a new number, so A may not run ahead by more than its window.
task automatic test_bc_stall_peer_reset();
  int unsigned ahead;
  int unsigned sent_after;
  int unsigned worst_ahead = 0;
  wait_link_up(50_000, "reset");
  retry_traffic(300, 30, 99);
  cycles(2_000);
  bc_ready[1] = 0;
  bc_gap[0]   = 0;
  cycles(600);
  if (u_score_ab.bc_stream.sent_count - u_score_ab.bc_stream.delivered_count < B_WINDOW)
    tb_error("fewer than four broadcasts waiting at b before the reset");
  bc_enable[0] = 0;
  reset_core(0, 40);
  // The source keeps offering the broadcast it holds, and the port may take it in the
  // first cycle after the reset, so the count starts here and not at link-up.
  sent_after = u_score_ab.bc_stream.sent_count;
  wait_link_up(100_000, "core reset");
  bc_enable[0] = 1;
  repeat (3_000) begin
    @(posedge clk_a);
    ahead = u_score_ab.bc_stream.sent_count - sent_after;
    if (ahead > worst_ahead) worst_ahead = ahead;
  end
  tb_note($sformatf("%0d new broadcasts accepted at a with b's sink stopped", worst_ahead));
  if (worst_ahead > B_WINDOW)
    tb_error(
        $sformatf(
        "a accepted %0d new broadcasts into a stopped sink, limit %0d", worst_ahead, B_WINDOW));
  if (worst_ahead < B_WINDOW)
    tb_error($sformatf("a accepted only %0d new broadcasts after the reset", worst_ahead));
  bc_ready[1] = 90;
  bc_gap[0]   = 60;
  cycles(2_000);
  drain(200_000);
endtask

// IDLE LINK WITH BROADCASTS
// Broadcasts at random times on an otherwise idle link, so they meet idle frames in every
// phase. The link monitors fault a broadcast inside an idle or FCT frame, and an error-free
// link has no retry episode.
task automatic test_bc_idle();
  wait_link_up(50_000, "reset");
  for (int e = 0; e < ENDS; e++) begin
    bc_enable[e] = 1;
    bc_gap[e] = 98;
    bc_ready[e] = 100;
  end
  cycles(60_000);
  drain(50_000);
  tb_note($sformatf(
          "idle frames a %0d b %0d, broadcasts a %0d b %0d",
          u_link_a.idle_frames,
          u_link_b.idle_frames,
          u_link_a.bc_new,
          u_link_b.bc_new
          ));
  if (u_link_a.bc_new < 500 || u_link_b.bc_new < 500) tb_error("fewer than 500 broadcasts sent");
  if (episodes(0) != 0 || episodes(1) != 0) begin
    tb_error(
        $sformatf(
        "retry episodes on an error-free idle link: a_to_b %0d b_to_a %0d", episodes(0), episodes(1)
        ));
  end
endtask

// CORE RESET DURING A RETRY
// An error from A to B, and one end is reset as B's NACK goes out. Only the losses of a
// peer reset are allowed, the far end flags the peer reset, and the restarted link runs
// without a retry episode.
localparam logic [11:0] REG_IRQ_STATUS = 12'h004;
localparam int unsigned PEER_RESET_BIT = 2;

task automatic test_retry_reset(input int unsigned which);
  sdl_tb_rand rng = new(seed, 32'hA1A9);
  int unsigned nacks;
  int unsigned waited = 0;
  int unsigned flips_after[ENDS];
  int unsigned delivered_before[ENDS];
  logic [31:0] value;
  bit placed;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(600, 20, 90);
  cycles(6_000);
  if (which == 0) u_apb_b.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  else u_apb_a.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  nacks = u_link_b.nack_words;
  aim_flip(0, AIM_DATA_WORD, 1 + rng.below(32), rng.below(4), rng.below(10), 1, 0, 0, placed);
  while (u_link_b.nack_words == nacks && waited < 2_000) begin
    @(posedge clk_a);
    waited++;
  end
  if (u_link_b.nack_words == nacks) tb_error("end b sent no NACK for the aimed error");
  reset_core(which, 40);
  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  wait_link_up(100_000, "core reset");
  flips_after[0] = episodes(0);
  flips_after[1] = episodes(1);
  cycles(10_000);
  drain(200_000);
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10) begin
    tb_error("traffic did not resume after the core reset");
  end
  if (episodes(0) != flips_after[0] || episodes(1) != flips_after[1]) begin
    tb_error($sformatf(
             "retry episodes after the restart: a_to_b %0d b_to_a %0d",
             episodes(
                 0
             ) - flips_after[0],
             episodes(
                 1
             ) - flips_after[1]
             ));
  end
  read_register(1 - which, REG_IRQ_STATUS, value);
  if (!value[PEER_RESET_BIT])
    tb_error($sformatf("end %s: IRQ_STATUS %08x without PEER_RESET", which == 0 ? "b" : "a", value
             ));
endtask

// FULL RETRY BUFFER ACROSS A RECONNECT
// A sends frames of mixed lengths to B over the 100 m cable while the B to A cable is pulled,
// so the ACKs for about one round trip of frames are lost and A's retry buffer is close to
// full when the link comes back without a peer reset. Everything must arrive once, FULL must
// be on A's wire while A waits for space, and traffic must resume.
task automatic test_full_reconnect();
  int unsigned full_before;
  int unsigned resent_before;
  int unsigned delivered_before[ENDS];
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  set_traffic(1, 600, 0, 100);
  for (int v = 0; v < NV; v++) begin
    source_gap[1][v] = 90;
    source_max_bytes[1][v] = 64;
  end
  cycles(6_000);
  for (int l = 0; l < NL; l++) begin
    cable_stop_clock[1][l] = 1;
    cable_connected[1][l]  = 0;
  end
  full_before   = u_link_a.full_words;
  resent_before = u_link_a.data_resent;
  cycles(3_000);
  for (int l = 0; l < NL; l++) cable_connected[1][l] = 1;
  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  wait_link_up(100_000, "reconnect");
  cycles(10_000);
  drain(200_000);
  tb_note($sformatf(
          "after the reconnect a resent %0d data frames and sent %0d FULL words",
          u_link_a.data_resent - resent_before,
          u_link_a.full_words - full_before
          ));
  if (u_link_a.full_words == full_before) tb_error("no FULL on a's wire after the reconnect");
  if (u_link_a.data_resent == resent_before) tb_error("no data frame resent after the reconnect");
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10) begin
    tb_error("traffic did not resume after the reconnect");
  end
endtask

// RECEIVE COUNTERS
// Link counters of one end and its lane error counters summed over lanes, read over APB.
localparam int unsigned COUNT_KINDS = 11;
localparam logic [11:0] COUNT_REGISTERS[9] = '{
    CRC_ERR,
    SEQ_ERR,
    FRAME_ERR,
    CODE_ERR,
    STRIPE_ERR,
    NACK_TX,
    NACK_RX,
    RETRY_TX,
    RETRY_RX
};
localparam string COUNT_NAMES[COUNT_KINDS] = '{
    "CRC_ERR",
    "SEQ_ERR",
    "FRAME_ERR",
    "CODE_ERR",
    "STRIPE_ERR",
    "NACK_TX",
    "NACK_RX",
    "RETRY_TX",
    "RETRY_RX",
    "LANE_CODE_ERR",
    "LANE_DISP_ERR"
};
localparam int unsigned COUNT_SEQ = 1;  // indices into COUNT_NAMES
localparam int unsigned COUNT_FRAME = 2;
localparam int unsigned COUNT_CODE = 3;
localparam int unsigned COUNT_NACK_TX = 5;
localparam int unsigned COUNT_NACK_RX = 6;
localparam int unsigned COUNT_RETRY_TX = 7;
localparam int unsigned COUNT_RETRY_RX = 8;
localparam int unsigned COUNT_LANE_CODE = 9;
localparam int unsigned COUNT_LANE_DISP = 10;
localparam int AT_LEAST_ONE = -1;

typedef int unsigned counts_t[COUNT_KINDS];

task automatic read_counts(input int unsigned which, output counts_t counts);
  logic [31:0] value;
  foreach (COUNT_REGISTERS[i]) begin
    read_register(which, COUNT_REGISTERS[i], value);
    counts[i] = value;
  end
  counts[COUNT_LANE_CODE] = 0;
  counts[COUNT_LANE_DISP] = 0;
  for (int l = 0; l < NL; l++) begin
    read_register(which, lane_code_err(l), value);
    counts[COUNT_LANE_CODE] += value;
    read_register(which, lane_disp_err(l), value);
    counts[COUNT_LANE_DISP] += value;
  end
endtask

// Expected changes per counter, exact or AT_LEAST_ONE.
task automatic check_counts(input int unsigned which, input counts_t first, input counts_t last,
                            input int expected[COUNT_KINDS], input string what);
  int unsigned change;
  for (int i = 0; i < COUNT_KINDS; i++) begin
    change = last[i] - first[i];
    if (expected[i] == AT_LEAST_ONE ? change == 0 : change != expected[i]) begin
      tb_error($sformatf(
               "%s: end %s %s rose by %0d, expected %s",
               what,
               which == 0 ? "a" : "b",
               COUNT_NAMES[i],
               change,
               expected[i] == AT_LEAST_ONE ? "at least 1" : $sformatf(
                   "%0d", expected[i]
               )
               ));
    end
  end
endtask

// One error at the receiving end of direction d and nothing else: the given error counter
// rises by one, one episode starts there with at least one NACK, and the sending end starts
// one resend.
task automatic check_one_error(input int unsigned d, input int unsigned error_kind,
                               input counts_t receiver_before, input counts_t sender_before,
                               input string what);
  counts_t receiver_after;
  counts_t sender_after;
  int receiver_expected[COUNT_KINDS];
  int sender_expected[COUNT_KINDS];
  read_counts(1 - d, receiver_after);
  read_counts(d, sender_after);
  foreach (receiver_expected[i]) begin
    receiver_expected[i] = 0;
    sender_expected[i]   = 0;
  end
  receiver_expected[error_kind] = 1;
  receiver_expected[COUNT_NACK_TX] = AT_LEAST_ONE;
  receiver_expected[COUNT_RETRY_RX] = 1;
  sender_expected[COUNT_NACK_RX] = AT_LEAST_ONE;
  sender_expected[COUNT_RETRY_TX] = 1;
  check_counts(1 - d, receiver_before, receiver_after, receiver_expected, what);
  check_counts(d, sender_before, sender_after, sender_expected, what);
endtask

// UNKNOWN CONTROL WORDS
// A K28.7 word whose type character is a D character of non-zero disparity outside the
// control-word table, put in place of a payload word of a data frame and of an ACK word
// outside every frame. The multi-lane layer passes it on as an error word, so the data link
// layer counts a code error, and one episode follows. The second form keeps a known type
// character (ACK) and puts a K character (FILL) in character 3. The multi-lane layer does
// not class it as an error word, so the data link layer must count a framing error.
localparam logic [7:0] UNKNOWN_TYPE = 8'h15;  // D21.0

task automatic check_unknown_type();
  logic [9:0] negative_form = encode_data(UNKNOWN_TYPE, 0);
  logic [9:0] positive_form = encode_data(UNKNOWN_TYPE, 1);
  if (cw_known(UNKNOWN_TYPE)) tb_error("the unknown type character is in the control-word table");
  if (ones_minus_zeros(negative_form, 10) == 0 || ones_minus_zeros(positive_form, 10) == 0)
    tb_error("the unknown type character is balanced");
endtask

task automatic test_unknown_control_words(input bit k_flag);
  sdl_tb_rand rng = new(seed, 32'hA1AA);
  sdl_tb_char_t [3:0] word;
  counts_t receiver_before;
  counts_t sender_before;
  int unsigned quiet;
  int unsigned before_ab;
  int unsigned before_ba;
  int unsigned d;
  bit between;
  bit placed;
  string what;
  check_unknown_type();
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(600, 10, 100);
  quiet = settle_quiet();
  cycles(3_000);
  for (int round = 0; round < 4; round++) begin
    d = round % 2;
    between = round >= 2;
    // Under full traffic ACK words fall inside frames, so the link is made quiet first.
    if (round == 2) begin
      for (int e = 0; e < ENDS; e++) for (int v = 0; v < NV; v++) source_gap[e][v] = 95;
      cycles(2_000);
    end
    word[0] = sdl_tb_char_t'{valid: 1'b1, k: 1'b1, value: K28_7};
    word[1] = sdl_tb_char_t'{valid: 1'b1, k: 1'b0, value: k_flag ? CW_CHAR_ACK : UNKNOWN_TYPE};
    word[2] = sdl_tb_char_t'{valid: 1'b1, k: 1'b0, value: 8'(rng.below(256))};
    word[3] = sdl_tb_char_t'{
        valid: 1'b1,
        k: k_flag,
        value: k_flag ? K_FILL : 8'(rng.below(256))
    };
    what = $sformatf(
        "%s %s %s",
        direction(
            d
        ),
        k_flag ? string'("K character in character 3") : string'("unknown type character"),
        between ? string'("between frames") : string'("in a data frame")
    );
    read_counts(1 - d, receiver_before);
    read_counts(d, sender_before);
    before_ab = episodes(0);
    before_ba = episodes(1);
    aim_word[d] = word;
    aim_replace[d] = 1;
    if (between) aim_flip(d, AIM_ACK, 0, 0, 0, 1, 0, 0, placed, 1);
    else aim_flip(d, AIM_DATA_WORD, 1 + rng.below(8), 0, 0, 1, 0, 0, placed);
    aim_replace[d] = 0;
    if (!placed) continue;
    settle_episodes(before_ab, before_ba, d == 0, d == 1, quiet, what);
    check_one_error(d, COUNT_CODE, receiver_before, sender_before, what);
  end
  drain(200_000);
  tb_note($sformatf(
          "replacements not placed for a comma or unknown disparity: a_to_b %0d b_to_a %0d",
          replacements_skipped[0],
          replacements_skipped[1]
          ));
  retry_summary(k_flag ? "K characters in control words" : "unknown control words");
endtask

// OTHER POLARITY OUTSIDE AN EPISODE
// The sending end changes polarity only on a NACK, so with words delivered in order every
// frame of the old polarity reaches the far end before the first frame of the new one,
// which ends the episode. A good frame of the other polarity outside an episode therefore
// needs an error that the CRC-16 does not see, and the cable makes one by rewriting the
// polarity bit of an idle or FCT frame together with the CRC of its END. The far end takes
// it as a sequence error and starts one episode, and the dropped FCT is resent.
task automatic test_other_polarity();
  counts_t receiver_before;
  counts_t sender_before;
  int unsigned quiet;
  int unsigned before_ab;
  int unsigned before_ba;
  int unsigned waited;
  int unsigned d;
  logic [7:0] start_type;
  string what;
  wait_link_up(50_000, "reset");
  set_retry_bucket();
  retry_traffic(64, 95, 100);
  source_gap[0][0] = 95;
  source_gap[1][0] = 95;
  quiet = settle_quiet();
  cycles(3_000);
  for (int round = 0; round < 6; round++) begin
    d = round % 2;
    start_type = round % 4 >= 2 ? CW_CHAR_SFCT : CW_CHAR_SIF;
    what = $sformatf(
        "%s %s frame of the other polarity",
        direction(
            d
        ),
        start_type == CW_CHAR_SIF ? string'("idle") : string'("FCT")
    );
    read_counts(1 - d, receiver_before);
    read_counts(d, sender_before);
    before_ab = episodes(0);
    before_ba = episodes(1);
    arm_polarity_swap(d, start_type);
    waited = 0;
    while (!swap_done[d] && waited < AIM_WAIT_CYCLES) begin
      @(posedge clk_a);
      waited++;
    end
    if (!swap_done[d]) begin
      swap_armed[d] = 0;
      for (int l = 0; l < NL; l++) cable_replace_type[d][l] = '0;
      tb_error($sformatf("%s: not placed in %0d cycles", what, AIM_WAIT_CYCLES));
      continue;
    end
    retry_flips[d]++;
    settle_episodes(before_ab, before_ba, d == 0, d == 1, quiet, what);
    check_one_error(d, COUNT_SEQ, receiver_before, sender_before, what);
  end
  drain(200_000);
  retry_summary("other polarity outside an episode");
endtask

// DISPATCH
task automatic run_retry_test(output bit found);
  found = 1;
  for (int d = 0; d < ENDS; d++) begin
    retry_flips[d] = 0;
    retry_expected[d] = 0;
  end
  case (test_name)
    "retry_data_positions": begin
      power_up(20);
      test_data_positions();
    end
    "retry_bc_positions": begin
      power_up(20);
      set_traffic(1, 200, 40, 90);
      for (int e = 0; e < ENDS; e++) begin
        bc_enable[e] = 1;
        bc_gap[e] = 70;
        bc_ready[e] = 90;
      end
      test_frame_positions('{AIM_SBF, AIM_BC_WORD, AIM_BC_WORD, AIM_BC_END}, '{0, 1, 2, 0},
                           "broadcast frame positions");
    end
    "retry_fct_positions": begin
      power_up(20);
      set_traffic(1, 600, 20, 90);
      test_frame_positions('{AIM_SFCT, AIM_FCT_END}, '{0, 0}, "FCT frame positions");
    end
    "retry_idle_positions": begin
      power_up(20);
      set_traffic(1, 16, 99, 90);
      test_frame_positions('{AIM_SIF, AIM_IDLE_END}, '{0, 0}, "idle frame positions");
    end
    "retry_control_words": begin
      power_up(20);
      test_control_words();
    end
    "retry_lost_nack": begin
      power_up(20);
      test_lost_nack();
    end
    "retry_second_error": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_second_error();
    end
    "retry_bursts": begin
      power_up(20);
      test_bursts();
    end
    "retry_idle_link": begin
      power_up(20);
      test_idle_link_flips();
    end
    "retry_target": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_retry_target();
    end
    "bc_latency": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_bc_latency();
    end
    "bc_latency_window": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_bc_latency_window();
    end
    "bc_back_to_back": begin
      power_up(20);
      test_bc_back_to_back();
    end
    "bc_stall": begin
      power_up(20);
      test_bc_stall();
    end
    "bc_stall_peer_reset": begin
      power_up(20);
      test_bc_stall_peer_reset();
    end
    "bc_idle": begin
      power_up(20);
      test_bc_idle();
    end
    "retry_reset_a": begin
      power_up(20);
      test_retry_reset(0);
    end
    "retry_reset_b": begin
      power_up(20);
      test_retry_reset(1);
    end
    "retry_unknown_cw": begin
      power_up(20);
      test_unknown_control_words(0);
    end
    "retry_cw_k_flags": begin
      power_up(20);
      test_unknown_control_words(1);
    end
    "retry_other_polarity": begin
      power_up(20);
      test_other_polarity();
    end
    "retry_full_reconnect": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_full_reconnect();
    end
    default: found = 0;
  endcase
endtask
