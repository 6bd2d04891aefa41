// Multi-lane tests: skew, lane loss, degradation, rejoin and Standby, included in sdl_tb_top.

// REGISTERS
localparam logic [11:0] REG_LANE_CODE_ERR = 12'h108;
localparam logic [11:0] REG_LANE_DISP_ERR = 12'h10C;
localparam logic [11:0] REG_STRIPE_ERR = 12'h210;
localparam logic [11:0] REG_ALIGN_ERR = 12'h214;
localparam logic [11:0] REG_RETRY_RX = 12'h224;
localparam logic [11:0] REG_PEER_RESET = 12'h234;
localparam int unsigned TX_MASK_LSB = 8;
localparam int unsigned RX_MASK_LSB = 12;

// LINE CONSTANTS
localparam logic [7:0] ALIGN_TYPE = 8'hC2;  // D2.6
localparam logic [NL-1:0] ALL_LANES = '1;
localparam int unsigned LATENCY_TARGET = 48;  // core cycles
localparam real LINE_BYTES_PER_CYCLE = 8.0;  // four lanes of one word every two cycles
localparam real CORE_GHZ = 0.3125;

typedef enum int unsigned {
  FAULT_LOS,
  FAULT_DISCONNECT,
  FAULT_RX_RESET,
  FAULT_STUCK
} lane_fault_e;

// SETTINGS FROM PLUSARGS
function automatic int unsigned plusarg_or(input string name, input int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic lane_fault_e fault_plusarg();
  string text;
  if (!$value$plusargs("FAULT=%s", text)) return FAULT_LOS;
  tb_note($sformatf("fault kind %s", text));
  case (text)
    "los": return FAULT_LOS;
    "disconnect": return FAULT_DISCONNECT;
    "rx_reset": return FAULT_RX_RESET;
    "stuck": return FAULT_STUCK;
    default: tb_error($sformatf("unknown +FAULT=%s", text));
  endcase
  return FAULT_LOS;
endfunction

function automatic string direction_name(input int unsigned direction);
  return direction == 0 ? "a_to_b" : "b_to_a";
endfunction

function automatic int unsigned delivered(input int unsigned direction);
  return direction == 0 ? u_score_ab.delivered() : u_score_ba.delivered();
endfunction

// TRAFFIC
// Long packets on every VC keep most data frames at 64 words. VC0 has the highest priority
// and stays light.
task automatic lane_traffic();
  set_traffic(1, 600, 5, 90);
  source_gap[0][0] = 80;
  source_gap[1][0] = 80;
  for (int e = 0; e < ENDS; e++) begin
    bc_enable[e] = 1;
    bc_gap[e] = 95;
    bc_ready[e] = 80;
  end
endtask

// LINK WATCH
// While set, both ends must keep a lane in their transmit mask, and the lanes named in
// lanes_kept must stay Active on the wire in both directions.
bit link_watch_on = 0;
logic [NL-1:0] lanes_kept = '0;
int unsigned link_watch_faults = 0;

initial begin
  forever begin
    @(posedge clk_a);
    if (link_watch_on && link_watch_faults < 5) begin
      if ((u_link_a.align_columns > 0 && u_link_a.align_mask[NL-1:0] == 0) ||
          (u_link_b.align_columns > 0 && u_link_b.align_mask[NL-1:0] == 0)) begin
        link_watch_faults++;
        tb_error("an end sent an ALIGN column with an empty mask, the link went down");
      end
      if ((lane_active_a & lanes_kept) != lanes_kept ||
          (lane_active_b & lanes_kept) != lanes_kept) begin
        link_watch_faults++;
        tb_error($sformatf(
                 "lanes left Active: a %b, b %b, expected %b kept",
                 lane_active_a,
                 lane_active_b,
                 lanes_kept
                 ));
      end
    end
  end
end

// Both ends must show the link up with the given transmit and receive masks.
task automatic wait_masks(input logic [NL-1:0] expected, input int unsigned limit,
                          input string what);
  logic [31:0] status_a;
  logic [31:0] status_b;
  longint unsigned start = cycle_count;
  forever begin
    fork
      read_register(0, REG_LINK_STATUS, status_a);
      read_register(1, REG_LINK_STATUS, status_b);
    join
    if (status_a[0] && status_b[0] && status_a[TX_MASK_LSB+:NL] == expected &&
        status_b[TX_MASK_LSB+:NL] == expected && status_a[RX_MASK_LSB+:NL] == expected &&
        status_b[RX_MASK_LSB+:NL] == expected) begin
      tb_note($sformatf(
              "masks %b at both ends %0d cycles after %s", expected, cycle_count - start, what));
      return;
    end
    if (cycle_count - start > longint'(limit)) begin
      tb_error($sformatf(
               "%s: LINK_STATUS a %08x, b %08x after %0d cycles, expected masks %b",
               what,
               status_a,
               status_b,
               limit,
               expected
               ));
      return;
    end
    cycles(40);
  end
endtask

// Error counters of one end's receiver, printed when an episode count is wrong.
task automatic report_counters(input int unsigned which);
  string names[7] = '{
      "CRC_ERR",
      "SEQ_ERR",
      "FRAME_ERR",
      "CODE_ERR",
      "STRIPE_ERR",
      "ALIGN_ERR",
      "RETRY_RX"
  };
  logic [11:0] addresses[7] = '{
      12'h200,
      12'h204,
      12'h208,
      12'h20C,
      REG_STRIPE_ERR,
      REG_ALIGN_ERR,
      REG_RETRY_RX
  };
  string text = "";
  int unsigned value;
  for (int i = 0; i < 7; i++) begin
    read_counter(which, addresses[i], value);
    text = {text, $sformatf(" %s %0d", names[i], value)};
  end
  tb_note($sformatf("end %s counters:%s", which == 0 ? "a" : "b", text));
endtask

task automatic check_episodes(input int unsigned baseline[ENDS], input int unsigned expected[ENDS],
                              input bit at_most, input string what);
  string bound = at_most ? "at most " : "";
  for (int d = 0; d < ENDS; d++) begin
    int unsigned seen = episodes(d) - baseline[d];
    tb_note($sformatf("%s: %s %0d retry episodes", what, direction_name(d), seen));
    if (at_most ? seen > expected[d] : seen != expected[d]) begin
      tb_error($sformatf(
               "%s: %s had %0d retry episodes, expected %s%0d",
               what,
               direction_name(
                   d
               ),
               seen,
               bound,
               expected[d]
               ));
      report_counters(1 - d);
    end
  end
endtask

task automatic snapshot_episodes(output int unsigned counts[ENDS]);
  for (int d = 0; d < ENDS; d++) counts[d] = episodes(d);
endtask

// Traffic must keep flowing both ways over the given number of cycles.
task automatic check_progress(input int unsigned run_cycles, input string what);
  int unsigned baseline[ENDS];
  for (int d = 0; d < ENDS; d++) baseline[d] = delivered(d);
  cycles(run_cycles);
  for (int d = 0; d < ENDS; d++) begin
    if (delivered(d) < baseline[d] + 10) begin
      tb_error($sformatf(
               "%s: %s delivered %0d items in %0d cycles",
               what,
               direction_name(
                   d
               ),
               delivered(
                   d
               ) - baseline[d],
               run_cycles
               ));
    end
  end
endtask

task automatic read_counter(input int unsigned which, input logic [11:0] address,
                            output int unsigned value);
  logic [31:0] data;
  read_register(which, address, data);
  value = data;
endtask

// LANE_CODE_ERR and LANE_DISP_ERR summed over the lanes of a mask.
task automatic read_code_errors(input int unsigned which, input logic [NL-1:0] lanes,
                                output int unsigned total);
  int unsigned value;
  total = 0;
  for (int l = 0; l < NL; l++) begin
    if (lanes[l]) begin
      read_counter(which, REG_LANE_CODE_ERR + 12'(l) * REG_LANE_STRIDE, value);
      total += value;
      read_counter(which, REG_LANE_DISP_ERR + 12'(l) * REG_LANE_STRIDE, value);
      total += value;
    end
  end
endtask

// FAULTS
// The direction is the cable, 0 for A to B. A receive reset is applied at the receiving end.
task automatic lane_fault(input lane_fault_e kind, input int unsigned direction,
                          input int unsigned lane, input bit on);
  string action;
  case (kind)
    FAULT_LOS: cable_connected[direction][lane] = !on;
    FAULT_DISCONNECT: begin
      cable_stop_clock[direction][lane] = on;
      cable_connected[direction][lane]  = !on;
    end
    FAULT_RX_RESET: begin
      if (direction == 0) rx_rst_n_b[lane] = !on;
      else rx_rst_n_a[lane] = !on;
    end
    FAULT_STUCK: cable_stuck[direction][lane] = on;
    default: ;
  endcase
  if (on) action = "fault on";
  else action = "fault removed from";
  tb_note($sformatf("%s %s lane %0d: %s", action, direction_name(direction), lane, kind.name()));
endtask

// Waits until the sending end has a data frame open with 8 to 23 payload words on the wire,
// then for the cable delay, so the fault meets the frame at the receiver.
task automatic wait_mid_frame(input int unsigned direction, input int unsigned lane);
  int unsigned waited = 0;
  int unsigned words;
  forever begin
    if (direction == 0) begin
      @(posedge clk_a);
      words = u_link_a.open_words;
      if (int'(u_link_a.open_kind) == 1 && words >= 8 && words < 24) break;
    end else begin
      @(posedge clk_b);
      words = u_link_b.open_words;
      if (int'(u_link_b.open_kind) == 1 && words >= 8 && words < 24) break;
    end
    if (++waited == 50_000) begin
      tb_error("no data frame in progress to break");
      return;
    end
  end
  tb_note($sformatf("%s data frame open with %0d payload words", direction_name(direction), words));
  cycles(cable_delay[direction][lane]);
  #(CLOCK_PERIOD_PS * 0.4);
endtask

// The end that loses a lane drops it from its transmit mask at once, so the ALIGN column
// without the lane is on its wire ahead of its NACK. Times count the receiver's cycles from
// the call, and zero means not seen within the limit.
task automatic watch_align_nack(input int unsigned receiver, input int unsigned lane,
                                input int unsigned limit, output int unsigned align_at,
                                output int unsigned nack_at);
  align_at = 0;
  nack_at  = 0;
  for (int unsigned waited = 1; waited <= limit && (align_at == 0 || nack_at == 0); waited++) begin
    if (receiver == 0) @(posedge clk_a);
    else @(posedge clk_b);
    for (int l = 0; l < NL; l++) begin
      logic valid = receiver == 0 ? word_valid_a[l] : word_valid_b[l];
      logic error = receiver == 0 ? word_err_a[l] : word_err_b[l];
      sdl_word_t w = receiver == 0 ? word_a[l] : word_b[l];
      if (valid === 1'b1 && !error && is_cw(w)) begin
        if (cw_of(w.data) == CW_ALIGN && !w.data[16+lane] && align_at == 0) align_at = waited;
        if (cw_of(w.data) == CW_NACK && nack_at == 0) nack_at = waited;
      end
    end
  end
endtask

// TESTS
task automatic test_traffic_mixed();
  int unsigned ready[8] = '{100, 5, 100, 60, 30, 100, 80, 20};
  int unsigned gap[8] = '{90, 0, 0, 20, 10, 50, 0, 40};
  int unsigned min_bytes[8] = '{1, 1, 512, 1, 1, 1, 200, 64};
  int unsigned max_bytes[8] = '{64, 300, 2000, 16, 600, 4, 256, 1024};
  int unsigned baseline[ENDS][NV];
  wait_link_up(50_000, "reset");
  set_traffic(1, 64, 0, 100);
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < NV; v++) begin
      int unsigned profile = (v + 3 * e) % 8;
      if (v == 0) profile = 0;
      sink_ready[e][v] = ready[profile];
      source_gap[e][v] = gap[profile];
      source_min_bytes[e][v] = min_bytes[profile];
      source_max_bytes[e][v] = max_bytes[profile];
    end
    bc_enable[e] = 1;
    bc_gap[e] = 90;
    bc_ready[e] = 20;
  end
  for (int v = 0; v < NV; v++) begin
    baseline[0][v] = u_score_ab.streams[v].delivered_count;
    baseline[1][v] = u_score_ba.streams[v].delivered_count;
  end
  cycles(50_000);
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < NV; v++) sink_ready[e][v] = 100;
    bc_ready[e] = 100;
  end
  drain(200_000);
  for (int v = 0; v < NV; v++) begin
    int unsigned count_ab = u_score_ab.streams[v].delivered_count - baseline[0][v];
    int unsigned count_ba = u_score_ba.streams[v].delivered_count - baseline[1][v];
    tb_note($sformatf("vc%0d delivered a_to_b %0d, b_to_a %0d", v, count_ab, count_ba));
    if (count_ab < 10 || count_ba < 10)
      tb_error($sformatf("vc%0d delivered fewer than 10 packets in a direction", v));
  end
  if (u_score_ab.bc_stream.delivered_count < 20 || u_score_ba.bc_stream.delivered_count < 20)
    tb_error("fewer than 20 broadcasts delivered in a direction");
endtask

// Lane l of the A to B cable is delayed by a share of the skew that grows with l, and the
// B to A cable the other way round, so both the lowest and the highest lane arrive last.
task automatic test_skew(input int unsigned skew_words);
  int unsigned none[ENDS] = '{0, 0};
  int unsigned baseline[ENDS];
  int unsigned stripe_errors[ENDS];
  for (int d = 0; d < ENDS; d++) begin
    for (int l = 0; l < NL; l++) begin
      int unsigned position = d == 0 ? l : NL - 1 - l;
      cable_delay[d][l] = 40;
      if (NL > 1) cable_delay[d][l] += (2 * skew_words * position + (NL - 1) / 2) / (NL - 1);
    end
  end
  tb_note($sformatf(
          "skew %0d words, A to B lane delays %0d to %0d cycles",
          skew_words,
          cable_delay[0][0],
          cable_delay[0][NL-1]
          ));
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  snapshot_episodes(baseline);
  lanes_kept = ALL_LANES;
  link_watch_on = 1;
  lane_traffic();
  check_progress(20_000, "skewed lanes");
  link_watch_on = 0;
  drain(200_000);
  check_episodes(baseline, none, 0, "skew");
  read_counter(0, REG_STRIPE_ERR, stripe_errors[0]);
  read_counter(1, REG_STRIPE_ERR, stripe_errors[1]);
  tb_note($sformatf("STRIPE_ERR a %0d, b %0d", stripe_errors[0], stripe_errors[1]));
endtask

// A lane dies in one direction in mid-frame and comes back later. The receiving end drops
// it at once, so its ALIGN reaches the far end ahead of its NACK: one retry episode in the
// broken direction, none in the other, and none when the lane rejoins.
task automatic test_lane_loss(input lane_fault_e kind, input int unsigned direction,
                              input int unsigned lane);
  int unsigned baseline[ENDS];
  int unsigned expected[ENDS];
  int unsigned none[ENDS] = '{0, 0};
  logic [NL-1:0] remaining = ALL_LANES & ~(NL'(1) << lane);
  int unsigned align_at;
  int unsigned nack_at;
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  lane_traffic();
  cycles(5_000);

  snapshot_episodes(baseline);
  wait_mid_frame(direction, lane);
  lane_fault(kind, direction, lane, 1);
  lanes_kept = remaining;
  link_watch_on = 1;
  watch_align_nack(1 - direction, lane, 2_000, align_at, nack_at);
  tb_note($sformatf(
          "receiving end: ALIGN without lane %0d after %0d cycles, NACK after %0d",
          lane,
          align_at,
          nack_at
          ));

  // A receive reset shows as no signal only after the lane's no-signal count, so the
  // order is printed but not required for it.
  if (kind != FAULT_RX_RESET && (align_at == 0 || nack_at == 0 || nack_at < align_at))
    tb_error("the receiving end did not send its new mask ahead of its NACK");
  cycles(3_000);
  wait_masks(remaining, 3_000, "lane loss");
  expected[direction]   = 1;
  expected[1-direction] = 0;
  check_episodes(baseline, expected, 0, "lane loss");
  check_progress(3_000, "after the lane loss");

  lane_fault(kind, direction, lane, 0);
  snapshot_episodes(baseline);
  wait_masks(ALL_LANES, 60_000, "fault removed");
  lanes_kept = ALL_LANES;
  check_progress(3_000, "after the rejoin");
  link_watch_on = 0;
  drain(200_000);
  check_episodes(baseline, none, 0, "rejoin");
endtask

// ROLLBACK AT A MASK CHANGE
// A mask change that drops a first transmission rolls its words back in the next cycle.
// End A's rollbacks are watched on the ports between sdl_rtx and the VC buffers, as the
// unit documents name them. A case is a rollback whose VC has its next frame's SDF loaded
// (grant_take) in the rollback cycle or in the seven after it. A take from the VC being
// rolled back in the rollback cycle, which the VC buffer does not allow, is an error.
localparam int unsigned ROLLBACK_WINDOW = 8;
int unsigned rollback_cases[MAX_VCS];
int unsigned rollback_count = 0;
int unsigned rollback_takes = 0;
int unsigned rollback_age = ROLLBACK_WINDOW;
int unsigned rollback_vc = 0;

initial foreach (rollback_cases[v]) rollback_cases[v] = 0;

`ifndef SDL_GLS_TOP
always @(posedge clk_a) begin
  if (rst_n_a !== 1'b1) begin
    rollback_age = ROLLBACK_WINDOW;
  end else begin
    if (u_codec_a.u_rtx.txb_rollback_valid === 1'b1) begin
      rollback_count++;
      rollback_age = 0;
      rollback_vc  = u_codec_a.u_rtx.txb_rollback_vc;
      if (u_codec_a.u_rtx.txb_take != 0 && u_codec_a.u_rtx.txb_vc == 3'(rollback_vc)) begin
        rollback_takes++;
        if (rollback_takes <= 5)
          tb_error($sformatf(
                   "end a: %0d words taken from vc%0d in the cycle of its rollback",
                   u_codec_a.u_rtx.txb_take,
                   rollback_vc
                   ));
      end
    end
    if (rollback_age < ROLLBACK_WINDOW) begin
      if (u_codec_a.u_rtx.grant_take === 1'b1 && u_codec_a.u_rtx.grant.vc == 3'(rollback_vc)) begin
        rollback_cases[rollback_vc]++;
        rollback_age = ROLLBACK_WINDOW;
      end else begin
        rollback_age++;
      end
    end
  end
end
`endif

// Only VC0 of end A sends, saturated with 600-byte packets, so its frames have 64 words, and
// end B sends no data over the short cable, so the frames ahead of the one in progress are
// acknowledged. A lane from B to A fails, by loss of signal or by constant zeros with its
// clock running, at a delay swept after a VC0 SDF on A's wire, so A's mask change meets VC0
// frames at every offset, late ones with nothing to resend. The lane rejoins before the next
// round. The scoreboard checks that every word arrives once and in order, and the test
// requires rollbacks that met the next VC0 SDF.
task automatic wait_vc0_start();
  int unsigned waited = 0;
  longint unsigned seen = u_arbiter_a.last_start;
  while (u_arbiter_a.last_start == seen || u_arbiter_a.last_start_vc != 0) begin
    cycles(1);
    if (++waited == 50_000) begin
      tb_error("no vc0 frame started on the wire of end a");
      return;
    end
  end
endtask

task automatic test_rollback_take(input int unsigned rounds);
  sdl_tb_rand rng = new(seed, 32'hB0C7);
  int unsigned lane;
  int unsigned delay;
  lane_fault_e kind;
  logic [NL-1:0] remaining;
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  source_enable[0][0] = 1;
  source_min_bytes[0][0] = 600;
  source_max_bytes[0][0] = 600;
  source_gap[0][0] = 0;
  source_tuser[0][0] = 10;
  source_empty_last[0][0] = 20;
  sink_ready[1][0] = 100;
  cycles(3_000);

  for (int round = 0; round < rounds; round++) begin
    lane = rng.below(NL);
    kind = round % 2 == 0 ? FAULT_LOS : FAULT_STUCK;
    delay = (3 * round + rng.below(3)) % (MAX_FRAME_CYCLES + 8);
    remaining = ALL_LANES & ~(NL'(1) << lane);
    wait_vc0_start();
    cycles(delay);
    #(CLOCK_PERIOD_PS * 0.4);
    lane_fault(kind, 1, lane, 1);
    wait_masks(remaining, 5_000, $sformatf("round %0d, lane %0d failed", round, lane));
    lane_fault(kind, 1, lane, 0);
    wait_masks(ALL_LANES, 60_000, $sformatf("round %0d, lane %0d restored", round, lane));
    tb_note($sformatf(
            "round %0d, delay %0d: %0d rollbacks, %0d met the next vc0 SDF, %0d takes on a rollback",
            round,
            delay,
            rollback_count,
            rollback_cases[0],
            rollback_takes
            ));
  end
  begin
    int unsigned delivered_before = delivered(0);
    cycles(3_000);
    if (delivered(0) < delivered_before + 10)
      tb_error($sformatf(
               "a_to_b delivered %0d items after the last rejoin", delivered(0) - delivered_before
               ));
  end
  tb_note($sformatf(
          "%0d rollbacks, met the next SDF of their VC: vc0 %0d, vc1 %0d, takes on a rollback %0d",
          rollback_count,
          rollback_cases[0],
          rollback_cases[1],
          rollback_takes
          ));
  if (rollback_cases[0] == 0) tb_error("no rollback of vc0 met the next vc0 SDF");
  drain(200_000);
endtask

// NACK REPEATS ACROSS A MASK CHANGE
// End A's receiver is put in a retry episode, and every NACK that A sends is rewritten on
// the cable into a NACK of B's own polarity, which B ignores. B therefore goes on with
// old-polarity frames, and A repeats its NACK at each of their ENDs. A lane from A to B
// then loses its signal at B, B drops it and sends lane layer words on it, and A's
// transmit mask changes while B's stream still reaches A on the other lanes. The wire monitor checks the spacing
// of A's NACK words across the change, and the test requires NACK repeats close around a
// mask change.
task automatic test_nack_mask_change(input int unsigned rounds);
  sdl_tb_rand rng = new(seed, 32'hAC16);
  bit placed;
  logic [7:0] low;
  int unsigned lane;
  int unsigned nacks_before;
  int unsigned across_before;
  logic [NL-1:0] remaining;
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  set_retry_bucket();
  retry_traffic(64, 60, 100);
  cycles(3_000);

  for (int round = 0; round < rounds; round++) begin
    lane = rng.below(NL);
    remaining = ALL_LANES & ~(NL'(1) << lane);
    nacks_before = u_link_a.nack_words;
    across_before = u_link_a.nack_across_mask;

    // NACKs of A lost on the cable
    low = {u_link_b.last_polarity, 7'(rng.below(128))};
    for (int l = 0; l < NL; l++) begin
      cable_replace_type[0][l] = CW_CHAR_NACK;
      cable_replace_param[0][l] = {word_crc8({low, CW_CHAR_NACK}), low};
      cable_replace_requests[0][l] = cable_replaced[0][l] + 1_000_000;
    end
    aim_flip(1, AIM_DATA_WORD, 1 + rng.below(8), rng.below(4), rng.below(10), 1, 0, 0, placed);
    cycles(100 + rng.below(4 * MAX_FRAME_CYCLES));
    #(CLOCK_PERIOD_PS * 0.4);
    lane_fault(FAULT_LOS, 0, lane, 1);
    cycles(600);

    // the next NACK reaches B and ends the episode
    for (int l = 0; l < NL; l++) cable_replace_requests[0][l] = 0;
    cycles(2);
    for (int l = 0; l < NL; l++) begin
      cable_replace_requests[0][l] = cable_replaced[0][l];
      cable_replace_type[0][l] = '0;
    end
    wait_masks(remaining, 5_000, $sformatf("round %0d, lane %0d lost", round, lane));
    lane_fault(FAULT_LOS, 0, lane, 0);
    wait_masks(ALL_LANES, 60_000, $sformatf("round %0d, lane %0d restored", round, lane));
    tb_note($sformatf(
            "round %0d: %0d NACK words from end a, %0d repeats across a mask change",
            round,
            u_link_a.nack_words - nacks_before,
            u_link_a.nack_across_mask - across_before
            ));
  end
  check_progress(3_000, "after the last rejoin");
  tb_note($sformatf("end a: %s", u_link_a.nack_summary()));
  if (u_link_a.nack_across_mask == 0) tb_error("no NACK repeat met a mask change");
  if (u_link_a.nack_spacing_faults != 0)
    tb_error($sformatf("%0d NACK words of end a too close", u_link_a.nack_spacing_faults));
  drain(200_000);
endtask

// Lanes are pulled in both directions one after another down to a single lane, then all
// are plugged back in. Each loss may cost one episode per direction, a rejoin none.
task automatic test_degrade();
  sdl_tb_rand rng = new(seed, 32'hDE96);
  int unsigned order[NL];
  int unsigned baseline[ENDS];
  int unsigned one[ENDS] = '{1, 1};
  int unsigned none[ENDS] = '{0, 0};
  logic [NL-1:0] alive = ALL_LANES;
  foreach (order[l]) order[l] = l;
  for (int l = NL - 1; l > 0; l--) begin
    int unsigned pick = rng.below(l + 1);
    int unsigned held = order[l];
    order[l] = order[pick];
    order[pick] = held;
  end
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  lane_traffic();
  cycles(5_000);
  link_watch_on = 1;

  for (int k = 0; k < NL - 1; k++) begin
    snapshot_episodes(baseline);
    wait_mid_frame(0, order[k]);
    lane_fault(FAULT_DISCONNECT, 0, order[k], 1);
    lane_fault(FAULT_DISCONNECT, 1, order[k], 1);
    alive &= ~(NL'(1) << order[k]);
    lanes_kept = alive;
    cycles(3_000);
    wait_masks(alive, 3_000, $sformatf("lane %0d pulled", order[k]));
    check_episodes(baseline, one, 1, $sformatf("lane %0d pulled", order[k]));
    check_progress(4_000, $sformatf("on lanes %b", alive));
  end

  snapshot_episodes(baseline);
  for (int k = 0; k < NL - 1; k++) begin
    lane_fault(FAULT_DISCONNECT, 0, order[k], 0);
    lane_fault(FAULT_DISCONNECT, 1, order[k], 0);
  end
  wait_masks(ALL_LANES, 60_000, "lanes plugged back");
  lanes_kept = ALL_LANES;
  check_progress(3_000, "after the rejoin");
  link_watch_on = 0;
  drain(200_000);
  check_episodes(baseline, none, 0, "rejoin");
endtask

// End A takes one lane to Standby under traffic and later restarts it.
task automatic test_standby(input int unsigned lane);
  int unsigned baseline[ENDS];
  int unsigned one[ENDS] = '{1, 1};
  int unsigned none[ENDS] = '{0, 0};
  logic [NL-1:0] remaining = ALL_LANES & ~(NL'(1) << lane);
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  lane_traffic();
  cycles(5_000);

  snapshot_episodes(baseline);
  set_lane_start(0, lane, 0, 0);
  lanes_kept = remaining;
  link_watch_on = 1;
  cycles(2_000);
  check_lane_state(0, lane, LS_DISABLED, 0);
  wait_masks(remaining, 3_000, "Standby");
  check_episodes(baseline, one, 1, "Standby");
  check_progress(5_000, "with a lane in Standby");
  check_lane_state(0, lane, LS_DISABLED, 0);

  snapshot_episodes(baseline);
  set_lane_start(0, lane, 1, 0);
  wait_masks(ALL_LANES, 60_000, "restart");
  lanes_kept = ALL_LANES;
  check_lane_state(0, lane, LS_ACTIVE, 0);
  check_progress(3_000, "after the restart");
  link_watch_on = 0;
  drain(200_000);
  check_episodes(baseline, none, 0, "restart");
endtask

// Lanes held off at both ends from reset join a link that already carries traffic. The
// abort flag on the ALIGN column closes the frame cut by the mask change, so there must be
// no retry episode at all.
task automatic test_lane_rejoin(input logic [NL-1:0] lanes_off);
  int unsigned baseline[ENDS] = '{0, 0};
  int unsigned none[ENDS] = '{0, 0};
  power_up(20);
  fork
    for (int l = 0; l < NL; l++) if (lanes_off[l]) set_lane_start(0, l, 0, 0);
    for (int l = 0; l < NL; l++) if (lanes_off[l]) set_lane_start(1, l, 0, 0);
  join
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES & ~lanes_off, 20_000, "reset");
  lanes_kept = ALL_LANES & ~lanes_off;
  link_watch_on = 1;
  lane_traffic();
  cycles(5_000);
  fork
    for (int l = 0; l < NL; l++) if (lanes_off[l]) set_lane_start(0, l, 1, 0);
    for (int l = 0; l < NL; l++) if (lanes_off[l]) set_lane_start(1, l, 1, 0);
  join
  wait_masks(ALL_LANES, 60_000, "lanes started");
  lanes_kept = ALL_LANES;
  check_progress(5_000, "after the rejoin");
  link_watch_on = 0;
  drain(200_000);
  check_episodes(baseline, none, 0, "lane rejoin");
endtask

// The next ALIGN column from A is rewritten on the given lanes into an ALIGN with an empty
// mask and a good CRC-8. B must not adopt it: one stripe error, one retry episode, and
// every lane stays in both masks.
task automatic test_align_empty(input logic [NL-1:0] lanes);
  int unsigned baseline[ENDS];
  int unsigned expected[ENDS] = '{1, 0};
  int unsigned stripe_before;
  int unsigned code_before;
  int unsigned code_after;
  int unsigned stripe_after;
  int unsigned waited = 0;
  logic [7:0] param_low = 8'h00;  // mask 0, abort flag clear
  logic [15:0] param = {word_crc8({param_low, ALIGN_TYPE}), param_low};
  if (cw_char(CW_ALIGN) != ALIGN_TYPE)
    tb_error($sformatf("ALIGN type character %02x, specified %02x", cw_char(CW_ALIGN), ALIGN_TYPE));
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  lane_traffic();
  cycles(5_000);
  read_counter(1, REG_STRIPE_ERR, stripe_before);
  read_code_errors(1, lanes, code_before);
  snapshot_episodes(baseline);
  lanes_kept = ALL_LANES;
  link_watch_on = 1;

  @(posedge clk_a);
  for (int l = 0; l < NL; l++) begin
    if (lanes[l]) begin
      cable_replace_type[0][l]  = ALIGN_TYPE;
      cable_replace_param[0][l] = param;
      cable_replace_requests[0][l]++;
    end
  end
  forever begin
    bit done = 1;
    cycles(1);
    for (int l = 0; l < NL; l++)
    if (lanes[l] && cable_replaced[0][l] != cable_replace_requests[0][l]) done = 0;
    if (done) break;
    if (++waited == 5_000) begin
      tb_error("no ALIGN column to rewrite within 5000 cycles");
      break;
    end
  end
  tb_note($sformatf("ALIGN rewritten to p %04x on lanes %b", param, lanes));

  cycles(3_000);
  check_episodes(baseline, expected, 0, "empty ALIGN mask");
  wait_masks(ALL_LANES, 0, "empty ALIGN mask");
  read_counter(1, REG_STRIPE_ERR, stripe_after);
  tb_note($sformatf("end b STRIPE_ERR %0d before, %0d after", stripe_before, stripe_after));
  if (stripe_after == stripe_before) tb_error("the empty ALIGN mask raised no stripe error at b");

  // The rewritten lanes carry valid code, so a code or disparity error here is a fault of
  // the cable's rewrite rather than of the design.
  read_code_errors(1, lanes, code_after);
  if (code_after != code_before)
    tb_error($sformatf(
             "the rewritten lanes gave %0d code or disparity errors at b", code_after - code_before
             ));
  check_progress(3_000, "after the empty ALIGN mask");
  link_watch_on = 0;
  drain(50_000);
endtask

// Second review case: B expects a later D frame when A is core-reset. A's link comes up on
// B's first non-INIT word, but the A to B cable drops before any non-INIT word of A reaches
// B, so B's link never comes up. At the next link-up both ends must reset their data link
// layer and traffic must resume.
task automatic test_dll_fresh();
  int unsigned frames_a;
  int unsigned frames_b;
  int unsigned delivered_before[ENDS];
  longint unsigned cut_at[NL];
  bit reached = 0;
  int unsigned peer_resets_before;
  int unsigned peer_resets_after;
  wait_link_up(50_000, "reset");
  set_traffic(1, 200, 20, 80);
  cycles(6_000);
  drain(100_000);
  if (u_link_a.data_new == 0) tb_error("end a sent no data frame before the reset");
  read_counter(1, REG_PEER_RESET, peer_resets_before);

  for (int attempt = 0; attempt < 4 && !reached; attempt++) begin
    bit any_cut = 0;
    int unsigned waited = 0;
    reset_core(0, 40);
    while (lane_active_b != '0) begin
      cycles(1);
      if (++waited == 20_000) begin
        tb_error("end b lanes stayed Active after the reset of end a");
        return;
      end
    end
    frames_a = u_link_a.frames_ended;
    frames_b = u_link_b.frames_ended;

    // Each lane is cut just before its first non-INIT word from A leaves the cable. A lane
    // still in its handshake is cut together with the first one.
    foreach (cut_at[l]) cut_at[l] = 0;
    waited = 0;
    while (1) begin
      bit all_cut = 1;
      @(negedge clk_a);
      for (int l = 0; l < NL; l++) begin
        if (cut_at[l] == 0 && link_words_a[l])
          cut_at[l] = cycle_count + longint'(cable_delay[0][l]) - 3;
        if (cable_connected[0][l] && ((cut_at[l] != 0 && cycle_count >= cut_at[l]) ||
                                      (any_cut && cut_at[l] == 0))) begin
          cable_connected[0][l] = 0;
        end
        if (!cable_connected[0][l]) any_cut = 1;
        else all_cut = 0;
      end
      if (all_cut) break;
      if (++waited == 60_000) begin
        tb_error("end a lanes never reached Active after the reset");
        return;
      end
    end
    cycles(2_000);
    reached = u_link_a.frames_ended != frames_a && u_link_b.frames_ended == frames_b;
    tb_note($sformatf(
            "attempt %0d: frames after the reset, a %0d, b %0d",
            attempt,
            u_link_a.frames_ended - frames_a,
            u_link_b.frames_ended - frames_b
            ));
    u_link_a.expect_restart();
    u_link_b.expect_restart();
    for (int l = 0; l < NL; l++) cable_connected[0][l] = 1;
    wait_link_up(100_000, "reconnect");
    wait_masks(ALL_LANES, 30_000, "reconnect");
  end
  if (!reached) tb_error("the link never came up at end a alone");
  read_counter(1, REG_PEER_RESET, peer_resets_after);
  tb_note($sformatf("end b PEER_RESET %0d before, %0d after", peer_resets_before, peer_resets_after
          ));
  if (peer_resets_after == peer_resets_before)
    tb_error("end b counted no peer reset at the link-up after the reset of end a");

  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  set_traffic(1, 200, 20, 80);
  cycles(10_000);
  drain(200_000);
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10)
    tb_error("traffic did not resume after the second link-up");
endtask

// First cycles at which B's wire shows a link word, closes a frame, and has every lane down
// again after a link word.
function automatic void track_far_link(input int unsigned frames_b, inout longint unsigned b_up,
                                       inout longint unsigned b_end, inout longint unsigned b_down);
  if (b_up == 0 && u_link_b.lane_down != ALL_LANES) b_up = cycle_count;
  if (b_end == 0 && u_link_b.frames_ended != frames_b) b_end = cycle_count;
  if (b_up != 0 && b_down == 0 && u_link_b.lane_down == ALL_LANES) b_down = cycle_count;
endfunction

// OUTAGE AFTER A FRESH LINK
// Second review case with the far end's link up. Both forms start with a core reset of A,
// after which B's receivers are held at error words from A's first non-INIT word until A has
// closed a frame. Released lanes bring B's link up, and both directions of the cable drop a
// searched number of cycles later. A counted attempt leaves A with nothing accepted from B,
// so its DLL-fresh flag must still be set, and the next link-up must reset both data link
// layers with nothing lost.
localparam int unsigned FRESH_OUTAGE_CYCLES = 2_000;
localparam int unsigned FRESH_TRACK_CYCLES = 300;
localparam int unsigned DLL_FRESH_BIT = 1;

// B's wire around its first link word after the release
typedef enum logic [2:0] {
  FIRST_NONE,
  FIRST_DATA,
  FIRST_FCT,
  FIRST_IDLE,
  FIRST_OTHER
} first_frame_e;

typedef struct packed {
  longint unsigned released;
  longint unsigned dropped;
  longint unsigned a_end;
  longint unsigned b_up;
  longint unsigned b_end;
  longint unsigned b_down;
  logic [MAX_LANES-1:0] mask_up;  // B's ALIGN mask at its first link word
  logic [MAX_LANES-1:0] mask_end;  // and at its first END
  first_frame_e first_frame;
} fresh_outage_t;

function automatic int fresh_since(input longint unsigned at, input longint unsigned from);
  return at == 0 ? -1 : int'(at - from);
endfunction

task automatic fresh_outage_hold(output int unsigned frames_a, output int unsigned frames_b,
                                 inout fresh_outage_t seen, output bit held);
  longint unsigned stuck_at[NL];
  int unsigned waited = 0;
  bit all_stuck = 0;
  held = 0;

  reset_core(0, 300);
  if (u_link_b.lane_down != ALL_LANES) tb_error("end b lanes still up when end a left reset");
  frames_a = u_link_a.frames_ended;
  frames_b = u_link_b.frames_ended;

  // hold B at error words
  // Each lane is stuck just before A's first non-INIT word on it leaves the cable, so B
  // has gone Active on A's INIT3 words but sees no link word from A.
  foreach (stuck_at[l]) stuck_at[l] = 0;
  while (!all_stuck && u_link_a.frames_ended == frames_a) begin
    @(negedge clk_a);
    track_far_link(frames_b, seen.b_up, seen.b_end, seen.b_down);
    all_stuck = 1;
    for (int l = 0; l < NL; l++) begin
      if (stuck_at[l] == 0 && link_words_a[l])
        stuck_at[l] = cycle_count + longint'(cable_delay[0][l]) - 3;
      if (stuck_at[l] != 0 && cycle_count >= stuck_at[l]) cable_stuck[0][l] = 1;
      if (!cable_stuck[0][l]) all_stuck = 0;
    end
    if (++waited == 60_000) begin
      tb_error("end a lanes never reached Active after the reset");
      return;
    end
  end

  // first frame from A
  waited = 0;
  while (u_link_a.frames_ended == frames_a && waited < 5_000) begin
    @(negedge clk_a);
    track_far_link(frames_b, seen.b_up, seen.b_end, seen.b_down);
    waited++;
  end
  seen.a_end = cycle_count;
  held = 1;
endtask

// Releases the lanes of the mask, drops the whole cable after the given width and follows
// B's wire for a while longer.
task automatic fresh_outage_drop(input logic [NL-1:0] lanes, input int width,
                                 input int unsigned frames_b, inout fresh_outage_t seen);
  int unsigned data_before = u_link_b.data_new;
  int unsigned fct_before = u_link_b.fct_new;
  int unsigned idle_before = u_link_b.idle_frames;

  for (int l = 0; l < NL; l++) if (lanes[l]) cable_stuck[0][l] = 0;
  seen.released = cycle_count;
  for (int c = 0; c < width + int'(FRESH_TRACK_CYCLES); c++) begin
    if (c == width) begin
      seen.dropped = cycle_count;
      for (int l = 0; l < NL; l++) begin
        cable_stuck[0][l] = 0;
        cable_connected[0][l] = 0;
        cable_connected[1][l] = 0;
      end
    end
    @(negedge clk_a);
    track_far_link(frames_b, seen.b_up, seen.b_end, seen.b_down);
    if (seen.b_up == cycle_count) seen.mask_up = u_link_b.align_mask;
    if (seen.b_end == cycle_count) begin
      seen.mask_end = u_link_b.align_mask;
      seen.first_frame = u_link_b.data_new != data_before ? FIRST_DATA :
          u_link_b.fct_new != fct_before ? FIRST_FCT :
          u_link_b.idle_frames != idle_before ? FIRST_IDLE : FIRST_OTHER;
    end
  end
endtask

function automatic void fresh_outage_note(input int attempt, input int width,
                                          input int unsigned frames_a, input fresh_outage_t seen);
  int up = fresh_since(seen.b_up, seen.released);
  int closed = fresh_since(seen.b_end, seen.released);
  int down = fresh_since(seen.b_down, seen.released);
  tb_note($sformatf(
          {
            "attempt %0d width %0d: a %0d frames, b link word %0d (mask %b), END %0d (mask %b, ",
            "first frame %s), down %0d after release"
          },
          attempt,
          width,
          u_link_a.frames_ended - frames_a,
          up,
          seen.mask_up[NL-1:0],
          closed,
          seen.mask_end[NL-1:0],
          seen.first_frame.name(),
          down
          ));
endfunction

// After the outage, the flags and PEER_RESET are checked on a counted attempt. At the next
// link-up both data link layers restart exactly when A's flag is still set.
task automatic fresh_outage_restore(input bit reached, input int unsigned b_peer_before,
                                    inout int unsigned b_peer_cut, inout int unsigned a_peer_cut);
  logic [31:0] status;
  bit fresh_a;

  cycles(FRESH_OUTAGE_CYCLES);
  read_register(0, REG_LINK_STATUS, status);
  fresh_a = status[DLL_FRESH_BIT];
  if (reached) begin
    if (!fresh_a) tb_error("end a cleared its DLL-fresh flag with no frame from end b");
    read_register(1, REG_LINK_STATUS, status);
    if (status[DLL_FRESH_BIT]) tb_error("end b DLL-fresh flag set, but end b was not reset");
    read_counter(1, REG_PEER_RESET, b_peer_cut);
    if (b_peer_cut != b_peer_before + 1)
      tb_error($sformatf(
               "end b counted %0d peer resets at its link-up after the reset, expected 1",
               b_peer_cut - b_peer_before
               ));
    read_counter(0, REG_PEER_RESET, a_peer_cut);
  end

  if (fresh_a) begin
    u_link_a.expect_restart();
    u_link_b.expect_restart();
  end
  for (int l = 0; l < NL; l++) begin
    cable_connected[0][l] = 1;
    cable_connected[1][l] = 1;
  end
  wait_link_up(100_000, "reconnect");
  wait_masks(ALL_LANES, 30_000, "reconnect");
endtask

task automatic fresh_outage_recovery(input int unsigned b_peer_cut, input int unsigned a_peer_cut);
  int unsigned peer_after;
  logic [31:0] status;
  int unsigned baseline[ENDS];
  int unsigned none[ENDS] = '{0, 0};
  int unsigned delivered_before[ENDS];

  read_counter(1, REG_PEER_RESET, peer_after);
  if (peer_after != b_peer_cut + 1)
    tb_error($sformatf(
             "end b counted %0d peer resets at the link-up after the outage, expected 1",
             peer_after - b_peer_cut
             ));
  read_counter(0, REG_PEER_RESET, peer_after);
  if (peer_after != a_peer_cut)
    tb_error("end a counted a peer reset at the link-up after the outage, but b was not fresh");
  snapshot_episodes(baseline);
  delivered_before[0] = u_score_ab.delivered();
  delivered_before[1] = u_score_ba.delivered();
  cycles(10_000);
  drain(200_000);
  check_episodes(baseline, none, 0, "after the outage");
  read_register(0, REG_LINK_STATUS, status);
  if (status[DLL_FRESH_BIT]) tb_error("end a DLL-fresh flag still set after traffic resumed");
  if (u_score_ab.delivered() < delivered_before[0] + 10 ||
      u_score_ba.delivered() < delivered_before[1] + 10)
    tb_error("traffic did not resume after the outage");
endtask

// Lane 0 alone is released, so B's link comes up on it alone. The attempt counts when the
// drop takes B's lanes down after B's first link word and before its first END.
task automatic test_dll_fresh_outage();
  localparam int unsigned ATTEMPTS = 12;
  int lo = 0;
  int hi = 63;
  bit reached = 0;
  int unsigned b_peer_cut = 0;
  int unsigned a_peer_cut = 0;

  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  set_traffic(1, 200, 20, 80);
  cycles(4_000);

  for (int attempt = 0; attempt < ATTEMPTS && !reached; attempt++) begin
    int width = (lo + hi) / 2;
    int unsigned b_peer_before;
    int unsigned frames_a;
    int unsigned frames_b;
    fresh_outage_t seen = '0;
    bit held;

    read_counter(1, REG_PEER_RESET, b_peer_before);
    fresh_outage_hold(frames_a, frames_b, seen, held);
    if (!held) return;
    fresh_outage_drop(NL'(1), width, frames_b, seen);
    fresh_outage_note(attempt, width, frames_a, seen);

    // classify
    if (u_link_a.frames_ended == frames_a || (seen.b_end != 0 && seen.b_end <= seen.a_end)) begin
      tb_note("end a closed no frame ahead of end b, so the attempt is not counted");
    end else if (seen.b_up != 0 && seen.b_down != 0 &&
                 (seen.b_end == 0 || seen.b_end > seen.b_down)) begin
      reached = 1;
    end else if (seen.b_end != 0) begin
      hi = width - 1;
    end else begin
      lo = width + 1;
    end
    if (!reached && lo > hi) begin
      lo = hi > 1 ? hi - 1 : 0;
      hi = lo + 3;
    end

    fresh_outage_restore(reached, b_peer_before, b_peer_cut, a_peer_cut);
  end
  if (!reached) begin
    tb_error("the cable never dropped between end b's first link word and its first END");
    return;
  end
  fresh_outage_recovery(b_peer_cut, a_peer_cut);
endtask

// Every lane is released at once, so B's link comes up on all of them. The search first
// looks for the form of dll_fresh_outage, B's lanes down after its first link word and before
// its first END. That needs B's first link word a column or more ahead of the END, and an
// idle frame sent at link-up can put both in one column. The later attempts also count a drop
// that finds B's first END still in the cable, which the cable model discards, because A has
// then accepted nothing from B either. Every counted attempt needs every lane in B's mask at
// its first link word.
task automatic test_dll_fresh_outage_full_mask();
  localparam int unsigned ATTEMPTS = 12;
  localparam int unsigned WIRE_ATTEMPTS = 8;  // attempts that count B's lanes down only
  localparam int unsigned END_MARGIN = 3;  // cycles from the wire monitor to the cable
  int lo = 0;
  int hi = 63;
  bit reached = 0;
  int unsigned b_peer_cut = 0;
  int unsigned a_peer_cut = 0;
  int unsigned full_attempts = 0;
  int unsigned shortest_delay = cable_delay[1][0];

  for (int l = 1; l < NL; l++)
    if (cable_delay[1][l] < shortest_delay) shortest_delay = cable_delay[1][l];
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  set_traffic(1, 200, 20, 80);
  cycles(4_000);

  for (int attempt = 0; attempt < ATTEMPTS && !reached; attempt++) begin
    int width = (lo + hi) / 2;
    int unsigned b_peer_before;
    int unsigned frames_a;
    int unsigned frames_b;
    fresh_outage_t seen = '0;
    bit held;
    bit lanes_down_first;
    bit end_cut;

    read_counter(1, REG_PEER_RESET, b_peer_before);
    fresh_outage_hold(frames_a, frames_b, seen, held);
    if (!held) return;
    fresh_outage_drop(ALL_LANES, width, frames_b, seen);
    fresh_outage_note(attempt, width, frames_a, seen);

    // classify
    lanes_down_first = seen.b_down != 0 && (seen.b_end == 0 || seen.b_end > seen.b_down);
    end_cut = seen.b_end != 0 &&
        seen.b_end + longint'(shortest_delay) > seen.dropped + longint'(END_MARGIN);
    if (seen.b_up != 0 && seen.mask_up[NL-1:0] == ALL_LANES) full_attempts++;
    if (u_link_a.frames_ended == frames_a || (seen.b_end != 0 && seen.b_end <= seen.a_end)) begin
      tb_note("end a closed no frame ahead of end b, so the attempt is not counted");
    end else if (seen.b_up == 0) begin
      lo = width + 1;
    end else if (seen.mask_up[NL-1:0] != ALL_LANES) begin
      tb_note("end b sent its first link word before every lane was in its mask");
    end else if (lanes_down_first) begin
      tb_note("the drop took end b's lanes down before its first END");
      reached = 1;
    end else if (end_cut && attempt >= WIRE_ATTEMPTS) begin
      tb_note($sformatf(
              "end b's first END left %0d cycles after release, the cable dropped at %0d and lost it",
              fresh_since(
                  seen.b_end, seen.released
              ),
              fresh_since(
                  seen.dropped, seen.released
              )
              ));
      reached = 1;
    end else begin
      hi = width - 1;
    end
    if (!reached && lo > hi) begin
      lo = hi > 1 ? hi - 1 : 0;
      hi = lo + 3;
    end

    fresh_outage_restore(reached, b_peer_before, b_peer_cut, a_peer_cut);
  end
  if (!reached) begin
    if (full_attempts == 0) tb_error("end b never sent a link word with every lane in its mask");
    else tb_error("the cable never dropped after end b's first link word with end a still fresh");
    return;
  end
  fresh_outage_recovery(b_peer_cut, a_peer_cut);
endtask

// Second review case: one lane receives all zeros with its clock running and no LOS. Its
// error bucket must take it out, the link must go on without it, and it must rejoin once
// the fault is gone.
task automatic test_stuck_lane(input int unsigned direction, input int unsigned lane);
  int unsigned overflow_before;
  int unsigned overflow_after;
  int unsigned baseline[ENDS];
  int unsigned receiver = 1 - direction;
  logic [11:0] overflow_register = REG_LANE_BUCKET_OVF + 12'(lane) * REG_LANE_STRIDE;
  logic [NL-1:0] remaining = ALL_LANES & ~(NL'(1) << lane);
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  lane_traffic();
  cycles(5_000);
  read_counter(receiver, overflow_register, overflow_before);
  snapshot_episodes(baseline);

  lane_fault(FAULT_STUCK, direction, lane, 1);
  lanes_kept = remaining;
  link_watch_on = 1;
  cycles(1_000);
  wait_masks(remaining, 3_000, "stuck data");
  read_counter(receiver, overflow_register, overflow_after);
  if (overflow_after == overflow_before)
    tb_error($sformatf("LANE_BUCKET_OVF(%0d) at the receiving end did not count", lane));
  check_progress(5_000, "with a stuck lane");
  for (int d = 0; d < ENDS; d++)
    tb_note($sformatf(
            "stuck lane: %s %0d retry episodes", direction_name(d), episodes(d) - baseline[d]));

  lane_fault(FAULT_STUCK, direction, lane, 0);
  wait_masks(ALL_LANES, 60_000, "fault removed");
  lanes_kept = ALL_LANES;
  check_progress(3_000, "after the rejoin");
  link_watch_on = 0;
  drain(200_000);
endtask

// Single-beat packets, one at a time in either direction on an idle link, with every cable
// delay at zero. The figure is port to port minus the configured cable delay.
task automatic test_latency(input int unsigned count);
  sdl_tb_rand rng = new(seed, 32'h1A7E);
  int unsigned sent[ENDS] = '{0, 0};
  real worst[ENDS];
  for (int d = 0; d < ENDS; d++) begin
    for (int l = 0; l < NL; l++) cable_delay[d][l] = 0;
  end
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  for (int e = 0; e < ENDS; e++) begin
    for (int v = 0; v < NV; v++) begin
      sink_ready[e][v] = 100;
      source_gap[e][v] = 0;
      source_tuser[e][v] = 0;
      source_empty_last[e][v] = 0;
    end
  end
  cycles(2_000);
  u_probe_ab.latency_clear();
  u_probe_ba.latency_clear();
  u_probe_ab.latency_enable = 1;
  u_probe_ba.latency_enable = 1;

  for (int k = 0; k < 2 * count; k++) begin
    int unsigned e = k % 2;
    int unsigned v = rng.below(NV);
    int unsigned waited = 0;
    source_min_bytes[e][v] = rng.range(1, 4 * DP);
    source_max_bytes[e][v] = source_min_bytes[e][v];
    source_enable[e][v] = 1;
    do @(posedge clk_a); while (!source_busy[e][v]);
    source_enable[e][v] = 0;
    sent[e]++;
    while (sources_busy() || u_score_ab.outstanding() != 0 || u_score_ba.outstanding() != 0) begin
      @(posedge clk_a);
      if (++waited == 2_000) begin
        tb_error($sformatf("single-beat packet on vc%0d not delivered in 2000 cycles", v));
        break;
      end
    end
    cycles(rng.range(20, 400));
  end
  u_probe_ab.latency_enable = 0;
  u_probe_ba.latency_enable = 0;

  worst[0] = u_probe_ab.latency_max - real'(cable_delay[0][0]);
  worst[1] = u_probe_ba.latency_max - real'(cable_delay[1][0]);
  $display(
      "latency a_to_b: %0d packets, max %.1f, mean %.1f core cycles (cable delay %0d subtracted)",
      u_probe_ab.latency_samples, worst[0],
      u_probe_ab.latency_sum / real'(u_probe_ab.latency_samples) - real'(cable_delay[0][0]),
      cable_delay[0][0]);
  $display(
      "latency b_to_a: %0d packets, max %.1f, mean %.1f core cycles (cable delay %0d subtracted)",
      u_probe_ba.latency_samples, worst[1],
      u_probe_ba.latency_sum / real'(u_probe_ba.latency_samples) - real'(cable_delay[1][0]),
      cable_delay[1][0]);
  if (u_probe_ab.latency_samples != sent[0] || u_probe_ba.latency_samples != sent[1]) begin
    tb_error($sformatf(
             "latency samples %0d and %0d for %0d and %0d packets",
             u_probe_ab.latency_samples,
             u_probe_ba.latency_samples,
             sent[0],
             sent[1]
             ));
  end
  for (int d = 0; d < ENDS; d++) begin
    if (worst[d] > real'(LATENCY_TARGET))
      tb_error($sformatf(
               "%s latency %.1f cycles, target %0d", direction_name(d), worst[d], LATENCY_TARGET));
  end
  drain(20_000);
endtask

// Payload delivered at the far port over a window, with the sources already saturated.
task automatic measure_throughput(input int unsigned direction, input int unsigned window,
                                  input string what);
  longint unsigned bytes_before;
  longint unsigned bytes;
  real per_cycle;
  bytes_before = direction == 0 ? u_probe_ab.bytes_total : u_probe_ba.bytes_total;
  cycles(window);
  bytes = (direction == 0 ? u_probe_ab.bytes_total : u_probe_ba.bytes_total) - bytes_before;
  per_cycle = real'(bytes) / real'(window);
  $display("throughput %s %s: %0d bytes in %0d cycles, %.2f bytes per cycle, %.2f Gb/s",
           direction_name(direction), what, bytes, window, per_cycle, per_cycle * 8.0 * CORE_GHZ);
  if (bytes == 0 || per_cycle > LINE_BYTES_PER_CYCLE * real'(NL) / 4.0 * 1.001)
    tb_error($sformatf("throughput %s %s out of range", direction_name(direction), what));
endtask

task automatic saturate(input int unsigned direction, input int unsigned first_vc,
                        input int unsigned last_vc);
  for (int v = first_vc; v <= int'(last_vc); v++) begin
    source_enable[direction][v] = 1;
    source_min_bytes[direction][v] = 256;
    source_max_bytes[direction][v] = 2048;
    source_gap[direction][v] = 0;
    source_tuser[direction][v] = 0;
    source_empty_last[direction][v] = 0;
  end
  for (int v = 0; v < NV; v++) sink_ready[1-direction][v] = 100;
endtask

task automatic test_throughput();
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  saturate(0, 0, NV - 1);
  saturate(1, 0, NV - 1);
  cycles(5_000);
  fork
    measure_throughput(0, 20_000, $sformatf("all %0d VCs, both ways saturated", NV));
    measure_throughput(1, 20_000, $sformatf("all %0d VCs, both ways saturated", NV));
  join
  drain(200_000);
endtask

// One VC alone is bound by the credit that returns over the long cable.
task automatic test_throughput_100m();
  set_cables(CABLE_100M_CYCLES);
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  saturate(0, NV - 1, NV - 1);
  cycles(5_000);
  measure_throughput(0, 20_000, $sformatf("vc%0d alone, 100 m cable", NV - 1));
  saturate(0, 0, NV - 1);
  cycles(5_000);
  measure_throughput(0, 20_000, $sformatf("all %0d VCs, 100 m cable", NV));
  drain(200_000);
endtask

// LANE CLOCKS
// Each cable can retime its lane to a clock of its own. In the large build every cable is
// at least 80 ppm from its sender's clock, which keeps the run short, and the lanes of each
// direction sit on both sides of the receiving core clock. The A to B cables run slower
// than their sender and the B to A cables faster, so both delete and repeat CC words.
localparam logic [7:0] CC_TYPE = 8'hBF;  // D31.5
localparam real PPM_CORE_A = 60.0;
localparam real PPM_CORE_B = -60.0;
localparam real PERIOD_TOLERANCE_PS = 0.005;
localparam real SLIP_TOLERANCE_BEATS = 4.0;
localparam real SLIP_FOR_TWO_CHANGES = 7.0;  // beats of drift that move two CC words

function automatic real large_lane_ppm(input int unsigned d, input int unsigned l);
  real table_ab[4] = '{-40.0, -100.0, -20.0, -75.0};
  real table_ba[4] = '{75.0, 20.0, 100.0, 40.0};
  return d == 0 ? table_ab[l%4] : table_ba[l%4];
endfunction

function automatic int plusarg_signed(input string name, input int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic real nominal_period(input real offset_ppm);
  return CLOCK_PERIOD_PS * (1.0 - offset_ppm * 1.0e-6);
endfunction

// Core offsets and one lane clock per cable. The small build's single lane runs at
// +LANE_PPM from A to B and at the opposite offset from B to A.
task automatic set_lane_clocks();
  int small_ppm = plusarg_signed("LANE_PPM", -100);
  if (cw_char(CW_CC) != CC_TYPE)
    tb_error($sformatf("CC type character %02x, specified %02x", cw_char(CW_CC), CC_TYPE));
  ppm[0] = real'(plusarg_signed("PPM_A", int'(PPM_CORE_A)));
  ppm[1] = real'(plusarg_signed("PPM_B", int'(PPM_CORE_B)));
  for (int d = 0; d < ENDS; d++) begin
    for (int l = 0; l < NL; l++) begin
      cable_own_clock[d][l] = 1;
      if (NL == 1) cable_lane_ppm[d][l] = d == 0 ? real'(small_ppm) : -real'(small_ppm);
      else cable_lane_ppm[d][l] = large_lane_ppm(d, l);
      tb_note($sformatf(
              "%s lane %0d clock at %0.1f ppm: %0.1f ppm from the sender, %0.1f ppm from the receiver",
              direction_name(
                  d
              ),
              l,
              cable_lane_ppm[d][l],
              cable_lane_ppm[d][l] - ppm[d],
              cable_lane_ppm[d][l] - ppm[1-d]
              ));
    end
  end
endtask

// Beats that the lane clock has taken beyond those the sender gave, from the offsets alone.
function automatic real expected_slip(input int unsigned d, input int unsigned l,
                                      input realtime elapsed);
  return elapsed / nominal_period(cable_lane_ppm[d][l]) - elapsed / nominal_period(ppm[d]);
endfunction

function automatic real slowest_drift_ppm();
  real slowest = 1.0e6;
  for (int d = 0; d < ENDS; d++) begin
    for (int l = 0; l < NL; l++) begin
      real drift = cable_lane_ppm[d][l] - ppm[d];
      if (drift < 0.0) drift = -drift;
      if (drift < slowest) slowest = drift;
    end
  end
  return slowest;
endfunction

// The measured lane period must match its offset. A faster lane clock must have been
// made up by repeated CC words and a slower one by deleted CC words, as many as the drift
// since the cable started, within the buffer's slack. Beats without signal count too.
task automatic check_lane_clocks(input int unsigned min_changes);
  for (int d = 0; d < ENDS; d++) begin
    for (int l = 0; l < NL; l++) begin
      realtime elapsed;
      real slip;
      real made_up;
      real expected_period = nominal_period(cable_lane_ppm[d][l]);
      int unsigned deleted = cable_cc_deleted[d][l];
      int unsigned repeated = cable_cc_repeated[d][l];
      int unsigned wrong_kind;
      int unsigned changes;
      int blank;
      elapsed = $realtime - cable_start_time[d][l];
      blank = int'(cable_blank_repeated[d][l]) - int'(cable_blank_deleted[d][l]);
      slip = expected_slip(d, l, elapsed);
      made_up = 2.0 * (real'(repeated) - real'(deleted)) + real'(blank);
      changes = slip > 0.0 ? repeated : deleted;
      wrong_kind = slip > 0.0 ? deleted : repeated;
      tb_note($sformatf(
              "%s lane %0d: period %0.4f ps, CC words deleted %0d, repeated %0d, blank beats %0d, drift %0.2f beats",
              direction_name(
                  d
              ),
              l,
              cable_lane_period[d][l],
              deleted,
              repeated,
              blank,
              slip
              ));
      if (cable_lane_period[d][l] < expected_period - PERIOD_TOLERANCE_PS ||
          cable_lane_period[d][l] > expected_period + PERIOD_TOLERANCE_PS) begin
        tb_error($sformatf(
                 "%s lane %0d: lane clock period %0.4f ps, expected %0.4f ps at %0.1f ppm",
                 direction_name(
                     d
                 ),
                 l,
                 cable_lane_period[d][l],
                 expected_period,
                 cable_lane_ppm[d][l]
                 ));
      end
      if (made_up < slip - SLIP_TOLERANCE_BEATS || made_up > slip + SLIP_TOLERANCE_BEATS) begin
        tb_error($sformatf(
                 "%s lane %0d: the cable made up %0.0f beats against a drift of %0.2f",
                 direction_name(
                     d
                 ),
                 l,
                 made_up,
                 slip
                 ));
      end
      if (wrong_kind != 0) begin
        tb_error($sformatf(
                 "%s lane %0d: %0d CC words moved against the drift of %0.2f beats",
                 direction_name(
                     d
                 ),
                 l,
                 wrong_kind,
                 slip
                 ));
      end
      if (changes < min_changes) begin
        tb_error($sformatf(
                 "%s lane %0d: %0d CC words %s, expected at least %0d",
                 direction_name(
                     d
                 ),
                 l,
                 changes,
                 slip > 0.0 ? "repeated" : "deleted",
                 min_changes
                 ));
      end
    end
  end
endtask

// Traffic on every VC and broadcasts, with each sink ready 60 to 95 percent of the time.
task automatic ppm_traffic();
  lane_traffic();
  for (int e = 0; e < ENDS; e++)
    for (int v = 0; v < NV; v++) sink_ready[e][v] = 60 + 5 * ((v + e) % 8);
endtask

// Every lane on its own clock under traffic, long enough for every cable to move at least
// two CC words. Nothing may be lost, no retry episode and no lane drop.
task automatic test_lane_ppm();
  int unsigned baseline[ENDS];
  int unsigned none[ENDS] = '{0, 0};
  int unsigned run_cycles;
  set_lane_clocks();
  run_cycles =
      plusarg_or("RUN_CYCLES", int'(SLIP_FOR_TWO_CHANGES / (slowest_drift_ppm() * 1.0e-6)));
  tb_note($sformatf("traffic for %0d cycles", run_cycles));
  power_up(20);
  wait_link_up(50_000, "reset");
  wait_masks(ALL_LANES, 20_000, "reset");
  snapshot_episodes(baseline);
  lanes_kept = ALL_LANES;
  link_watch_on = 1;
  ppm_traffic();
  check_progress(run_cycles, "lanes on their own clocks");
  link_watch_on = 0;
  drain(200_000);
  check_episodes(baseline, none, 0, "lane clocks");
  check_no_lane_drop();
  check_lane_clocks(2);
endtask

// A lane dies mid-frame by loss of signal with every lane on its own clock, and rejoins.
task automatic test_lane_ppm_loss(input int unsigned direction, input int unsigned lane);
  set_lane_clocks();
  test_lane_loss(FAULT_LOS, direction, lane);
  check_lane_clocks(0);
endtask

// A lane's cable is cut in one direction when the sending end first puts the chosen INIT
// word on it, so the lane fails in the middle of its handshake. The link must come up on
// the other lanes (with one lane, stay down), carry traffic, and take the lane in once the
// cable is back, without a retry episode.
task automatic test_init_cut(input lane_fault_e kind, input int unsigned direction,
                             input int unsigned lane, input sdl_cw_e init_word,
                             input int unsigned cut_cycles);
  int unsigned none[ENDS] = '{0, 0};
  int unsigned baseline[ENDS];
  logic [NL-1:0] remaining = ALL_LANES & ~(NL'(1) << lane);
  int unsigned waited = 0;
  int unsigned frames_before[ENDS];
  power_up(20);
  snapshot_episodes(baseline);
  forever begin
    logic valid;
    sdl_word_t w;
    if (direction == 0) @(posedge clk_a);
    else @(posedge clk_b);
    valid = direction == 0 ? word_valid_a[lane] : word_valid_b[lane];
    w = direction == 0 ? word_a[lane] : word_b[lane];
    if (valid === 1'b1 && is_cw(w) && cw_of(w.data) == init_word) break;
    if (++waited == 50_000) begin
      tb_error($sformatf(
               "no %s word on %s lane %0d", init_word.name(), direction_name(direction), lane));
      return;
    end
  end
  lane_fault(kind, direction, lane, 1);
  tb_note($sformatf("cut at the first %s word", init_word.name()));

  if (remaining == 0) begin
    frames_before[0] = u_link_a.frames_ended;
    frames_before[1] = u_link_b.frames_ended;
    cycles(cut_cycles);
    if (u_link_a.frames_ended != frames_before[0] || u_link_b.frames_ended != frames_before[1])
      tb_error("the link carried frames with its only lane cut");
    lane_fault(kind, direction, lane, 0);
    wait_link_up(100_000, "reconnect");
    wait_masks(ALL_LANES, 20_000, "reconnect");
    lanes_kept = ALL_LANES;
    link_watch_on = 1;
    lane_traffic();
    check_progress(5_000, "after the reconnect");
  end else begin
    wait_link_up(50_000, "reset");
    wait_masks(remaining, 20_000, "cut during the handshake");
    lanes_kept = remaining;
    link_watch_on = 1;
    lane_traffic();
    check_progress(cut_cycles, "with a lane cut");
    wait_masks(remaining, 0, "the end of the cut");
    lane_fault(kind, direction, lane, 0);
    wait_masks(ALL_LANES, 60_000, "reconnect");
    lanes_kept = ALL_LANES;
    check_progress(3_000, "after the rejoin");
  end
  link_watch_on = 0;
  drain(200_000);
  check_episodes(baseline, none, 0, "lane cut during the handshake");
endtask

task automatic run_lane_test(output bit found);
  found = 1;
  case (test_name)
    "traffic_mixed": begin
      power_up(20);
      test_traffic_mixed();
    end
    "skew": test_skew(plusarg_or("SKEW", 8));
    "lane_loss": begin
      lane_fault_e kind;
      kind = fault_plusarg();
      test_lane_loss(kind, plusarg_or("DIRECTION", 0), plusarg_or("LANE", 0) % NL);
    end
    "degrade": test_degrade();
    "lane_loss_take": begin
      set_cables(plusarg_or("CABLE", 2));
      test_rollback_take(plusarg_or("ROUNDS", 48));
    end
    "nack_mask_change": test_nack_mask_change(plusarg_or("ROUNDS", 40));
    "standby": test_standby(plusarg_or("LANE", 1) % NL);
    "lane_rejoin": test_lane_rejoin(NL'(plusarg_or("LANES_OFF", 1 << (NL - 1))));
    "align_empty": test_align_empty(NL'(plusarg_or("ALIGN_LANES", (1 << NL) - 1)));
    "dll_fresh": begin
      power_up(20);
      test_dll_fresh();
    end
    "dll_fresh_outage": begin
      set_cables(8);
      power_up(20);
      test_dll_fresh_outage();
    end
    "dll_fresh_outage_full_mask": begin
      set_cables(8);
      power_up(20);
      test_dll_fresh_outage_full_mask();
    end
    "stuck_lane": test_stuck_lane(plusarg_or("DIRECTION", 0), plusarg_or("LANE", 0) % NL);
    "latency": test_latency(plusarg_or("PACKETS", 100));
    "throughput": test_throughput();
    "throughput_100m": test_throughput_100m();
    "lane_ppm": test_lane_ppm();
    "init_cut": begin
      sdl_cw_e init_words[3] = '{CW_INIT1, CW_INIT2, CW_INIT3};
      test_init_cut(fault_plusarg(), plusarg_or("DIRECTION", 0), plusarg_or("LANE", 2) % NL,
                    init_words[(plusarg_or("INIT", 1)+2)%3], plusarg_or("CUT_CYCLES", 20_000));
    end
    "lane_ppm_loss": test_lane_ppm_loss(plusarg_or("DIRECTION", 0), plusarg_or("LANE", 1) % NL);
    default: found = 0;
  endcase
endtask
