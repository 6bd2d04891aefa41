// Scheduler tests: shares, priority, slots and slot cuts, included in sdl_tb_top.

// QOS REGISTERS
localparam logic [11:0] REG_IRQ_ENABLE = 12'h008;
localparam logic [11:0] REG_SLOT_CTRL = 12'h018;
localparam logic [11:0] REG_SLOT_PERIOD = 12'h01C;
localparam logic [11:0] REG_SLOT_STATUS = 12'h020;
localparam logic [11:0] REG_QOS_CTRL = 12'h300;  // VCs follow at a stride of 0x10
localparam logic [11:0] REG_BW_LIMIT = 12'h304;
localparam logic [11:0] REG_UNDER_TIME = 12'h308;
localparam logic [11:0] REG_SLOT_MASK = 12'h400;  // slots follow at a stride of 4
localparam int unsigned OVERUSE_BIT = 16;
localparam int unsigned UNDERUSE_BIT = 24;

// One maximum frame time plus 16 cycles, from the requirements' slot target.
localparam int unsigned SLOT_START_LIMIT = (BUILD_SMALL ? 132 : 33) + 16;
localparam int unsigned FRAME_CYCLES = BUILD_SMALL ? 132 : 33;

task automatic qos_write(input int unsigned which, input logic [11:0] address,
                         input logic [31:0] value);
  if (which == 0) u_apb_a.write(address, value);
  else u_apb_b.write(address, value);
endtask

task automatic set_qos(input int unsigned which, input int unsigned vc,
                       input int unsigned priority_level, input int unsigned reservation);
  qos_write(which, REG_QOS_CTRL + 12'(16 * vc), {16'd0, 8'(reservation), 5'd0, 3'(priority_level)});
endtask

task automatic set_bw_limits(input int unsigned which, input int unsigned vc, input int maximum,
                             input int minimum);
  qos_write(which, REG_BW_LIMIT + 12'(16 * vc), {16'(minimum), 16'(maximum)});
endtask

// Long packets with no gaps keep a TX buffer full, and a sink that is always ready keeps
// the far end's credit coming back.
task automatic saturate_vc(input int unsigned which, input int unsigned vc, input int unsigned gap);
  source_enable[which][vc] = 1;
  source_min_bytes[which][vc] = 256;
  source_max_bytes[which][vc] = 1024;
  source_gap[which][vc] = gap;
  source_tuser[which][vc] = 0;
  source_empty_last[which][vc] = 0;
  sink_ready[1-which][vc] = 100;
endtask

// A tick is high for one cycle of clk_a.
task automatic tick_a();
  @(posedge clk_a);
  slot_tick_a <= 1'b1;
  @(posedge clk_a);
  slot_tick_a <= 1'b0;
endtask

bit ticking = 0;

task automatic tick_every(input int unsigned spacing);
  ticking = 1;
  fork
    while (ticking) begin
      cycles(spacing - 2);
      tick_a();
    end
  join_none
endtask

task automatic wait_frames(input int unsigned count, input int unsigned limit);
  int unsigned target = u_arbiter_a.frames.size() + count;
  int unsigned waited = 0;
  while (u_arbiter_a.frames.size() < target) begin
    cycles(1);
    if (++waited == limit) begin
      tb_error($sformatf("%0d new data frames not seen in %0d cycles", count, limit));
      return;
    end
  end
endtask

task automatic report_arbiters();
  tb_note(u_arbiter_a.summary());
  tb_note(u_arbiter_b.summary());
  if (u_arbiter_a.checked == 0) tb_error("arbiter a checked no frame");
endtask

// SHARES
// Every VC at one priority and saturated. Over 10,000 new data frames each VC's share of
// the payload words must be within 2 % of its reservation, relative.
task automatic test_share(input bit external_slots, input bit random_reservation = 0);
  sdl_tb_rand rng = new(seed, 32'hC0A5);
  int unsigned reservation[MAX_VCS];
  longint unsigned words[MAX_VCS];
  longint unsigned frame_count[MAX_VCS];
  longint unsigned total = 0;
  int unsigned first;
  real share;
  real target;
  if (NV == 8) reservation = '{64, 48, 40, 32, 24, 20, 16, 12};
  else reservation = '{160, 96, 0, 0, 0, 0, 0, 0};
  // Two VCs split the link at a reservation drawn from the seed.
  if (random_reservation && NV == 2) begin
    reservation[0] = 48 + rng.below(161);
    reservation[1] = 256 - reservation[0];
  end
  wait_link_up(50_000, "reset");
  for (int v = 0; v < NV; v++) set_qos(0, v, 0, reservation[v]);
  if (external_slots) begin
    qos_write(0, REG_SLOT_CTRL, 32'd1);
    tick_every(499);
  end else begin
    qos_write(0, REG_SLOT_PERIOD, 32'd997);
    u_arbiter_a.slot_tolerance = 3;
  end
  for (int v = 0; v < NV; v++) saturate_vc(0, v, 0);
  wait_frames(300, 100_000);

  first = u_arbiter_a.frames.size();
  wait_frames(10_000, 2_000_000);
  foreach (words[v]) begin
    words[v] = 0;
    frame_count[v] = 0;
  end
  for (int i = first; i < first + 10_000; i++) begin
    words[u_arbiter_a.frames[i].vc] += u_arbiter_a.frames[i].words;
    frame_count[u_arbiter_a.frames[i].vc]++;
    total += u_arbiter_a.frames[i].words;
  end
  for (int v = 0; v < NV; v++) begin
    share  = real'(words[v]) / real'(total);
    target = real'(reservation[v]) / 256.0;
    tb_note($sformatf(
            "share vc%0d: %0d frames, %0d words, %.4f of the link against %.4f, error %.2f %%",
            v,
            frame_count[v],
            words[v],
            share,
            target,
            100.0 * (share - target) / target
            ));
    if (share < 0.98 * target || share > 1.02 * target)
      tb_error($sformatf("vc%0d share %.4f is not within 2 %% of %.4f", v, share, target));
  end
  tb_note($sformatf(
          "share: %0d payload words in 10000 frames over %0d cycles",
          total,
          u_arbiter_a.frames[first+9_999].finish - u_arbiter_a.frames[first].start
          ));
  ticking = 0;
  report_arbiters();
  drain(200_000);
endtask

// One VC alone over the 100 m cable is bound by its far RX buffer, because credit returns
// only a round trip after it is spent. The rate is recorded, not judged.
task automatic test_single_100m();
  longint unsigned first_words;
  longint unsigned first_cycle;
  real words_per_cycle;
  wait_link_up(50_000, "reset");
  saturate_vc(0, 1, 0);
  cycles(3_000);
  first_words = u_arbiter_a.sent[1];
  first_cycle = u_arbiter_a.cycle;
  cycles(20_000);
  words_per_cycle = real'(u_arbiter_a.sent[1] - first_words) /
      real'(u_arbiter_a.cycle - first_cycle);
  tb_note($sformatf(
          "vc1 alone over %0d cycles of cable: %.3f payload words a cycle, %.2f Gb/s",
          CABLE_100M_CYCLES,
          words_per_cycle,
          words_per_cycle * 32.0 * 0.3125
          ));
  if (u_arbiter_a.sent[1] == first_words) tb_error("vc1 sent nothing");
  report_arbiters();
  drain(200_000);
endtask

// SLOT STARTS
// Slot s allows only the slot VC when s is odd and every other VC when s is even. Every
// VC of end A is saturated, end B saturates every VC towards A so that A owes FCTs on all
// of its RX VCs, and A always has a broadcast waiting. Each boundary into an odd slot is
// a case: the offset of the boundary into the frame on the PHY, and the cycles from the
// boundary to the slot VC's SDF on the PHY.
localparam int unsigned SLOT_VC = NV > 2 ? 3 : 1;
// Offsets are counted in words of the frame on the PHY: two words a cycle in the large
// build, one word every two cycles in the small one.
localparam int unsigned OFFSET_STEP = BUILD_SMALL ? 2 : 1;
localparam int unsigned OFFSET_BINS = FRAME_CYCLES / OFFSET_STEP;

int unsigned offset_cases[OFFSET_BINS];
int unsigned offset_latency[OFFSET_BINS];
int unsigned slot_latency_max = 0;
int unsigned slot_fct_max = 0;
int unsigned slot_cases = 0;

task automatic setup_slot_table();
  logic [MAX_VCS-1:0] all;
  all = MAX_VCS'((1 << NV) - 1);
  for (int s = 0; s < SLOTS; s++) begin
    qos_write(0, REG_SLOT_MASK + 12'(4 * s),
              32'(s % 2 == 1 ? all & (1 << SLOT_VC) : all & ~(1 << SLOT_VC)));
  end
  for (int v = 0; v < NV; v++) begin
    saturate_vc(0, v, 0);
    saturate_vc(1, v, 0);
    set_qos(0, v, 0, 256 / NV);
    set_qos(1, v, 0, 256 / NV);
  end
  bc_enable[0] = 1;
  bc_gap[0] = 0;
  bc_ready[1] = 100;
  foreach (offset_cases[i]) begin
    offset_cases[i]   = 0;
    offset_latency[i] = 0;
  end
endtask

// Scores the boundary at cycle boundary into an odd slot, once the slot VC has started.
// The earliest boundary that the model allows is used, so a latency is never understated.
task automatic score_slot_case(input longint unsigned boundary);
  int found = -1;
  int start_index = -1;
  int offset;
  int unsigned latency;
  int unsigned fcts = 0;
  int unsigned waited = 0;
  while (start_index < 0) begin
    for (int i = u_arbiter_a.frames.size() - 1; i >= 0; i--) begin
      if (u_arbiter_a.frames[i].start < boundary) break;
      if (u_arbiter_a.frames[i].vc == SLOT_VC) start_index = i;
    end
    if (start_index < 0 && u_arbiter_a.last_start > boundary &&
        u_arbiter_a.last_start_vc == SLOT_VC && u_arbiter_a.data_open)
      break;
    if (++waited == 4 * SLOT_START_LIMIT) begin
      tb_error($sformatf(
               "slot vc%0d did not start within %0d cycles of the boundary at %0d",
               SLOT_VC,
               waited,
               boundary
               ));
      return;
    end
    cycles(1);
  end
  if (start_index >= 0)
    latency = u_arbiter_a.frames[start_index].start - u_arbiter_a.PHY_TO_MODEL - boundary;
  else latency = u_arbiter_a.last_start - u_arbiter_a.PHY_TO_MODEL - boundary;
  foreach (u_arbiter_a.fct_starts[i])
    if (u_arbiter_a.fct_starts[i] > boundary && u_arbiter_a.fct_starts[i] < boundary + latency + 3)
      fcts++;

  // the frame that was on the PHY at the boundary
  for (int i = u_arbiter_a.frames.size() - 1; i >= 0; i--) begin
    if (u_arbiter_a.frames[i].start - u_arbiter_a.PHY_TO_MODEL <= boundary) begin
      if (u_arbiter_a.frames[i].finish - u_arbiter_a.PHY_TO_MODEL > boundary) found = i;
      break;
    end
  end
  slot_cases++;
  if ($test$plusargs("QOS_TRACE")) begin
    if (found >= 0)
      tb_note($sformatf(
              "boundary %0d: vc%0d frame on the PHY from %0d to %0d, %0d words, slot vc starts %0d later",
              boundary,
              u_arbiter_a.frames[found].vc,
              u_arbiter_a.frames[found].start - u_arbiter_a.PHY_TO_MODEL,
              u_arbiter_a.frames[found].finish - u_arbiter_a.PHY_TO_MODEL,
              u_arbiter_a.frames[found].words,
              latency
              ));
    else
      tb_note($sformatf("boundary %0d: between frames, slot vc starts %0d later", boundary, latency
              ));
  end
  if (latency > slot_latency_max) slot_latency_max = latency;
  if (fcts > slot_fct_max) slot_fct_max = fcts;
  if (latency > SLOT_START_LIMIT) begin
    tb_error($sformatf(
             "slot vc%0d started %0d cycles after the boundary at %0d, limit %0d",
             SLOT_VC,
             latency,
             boundary,
             SLOT_START_LIMIT
             ));
  end
  if (found >= 0 && u_arbiter_a.frames[found].vc != SLOT_VC) begin
    offset = (int'(boundary) - int'(u_arbiter_a.frames[found].start - u_arbiter_a.PHY_TO_MODEL)) /
        OFFSET_STEP;
    if (offset >= 0 && offset < OFFSET_BINS) begin
      offset_cases[offset]++;
      if (latency > offset_latency[offset]) offset_latency[offset] = latency;
    end
  end
endtask

// Every VC is allowed again before the drain, or VCs left out of the last slot never empty.
task automatic open_all_slots();
  for (int s = 0; s < SLOTS; s++) qos_write(0, REG_SLOT_MASK + 12'(4 * s), 32'((1 << NV) - 1));
endtask

function automatic bit offsets_covered();
  foreach (offset_cases[i]) if (offset_cases[i] == 0) return 0;
  return 1;
endfunction

task automatic report_offsets();
  string line = "";
  int unsigned missing = 0;
  foreach (offset_cases[i]) begin
    line = {line, $sformatf(" %0d:%0d/%0d", i, offset_cases[i], offset_latency[i])};
    if (offset_cases[i] == 0) missing++;
  end
  tb_note($sformatf(
          "slot boundary offset in %s:cases/max latency%s", BUILD_SMALL ? "words" : "cycles", line
          ));
  tb_note($sformatf(
          "slot vc%0d: %0d boundaries, latency at most %0d cycles (limit %0d), at most %0d FCTs in front",
          SLOT_VC,
          slot_cases,
          slot_latency_max,
          SLOT_START_LIMIT,
          slot_fct_max
          ));
  if (missing != 0) tb_error($sformatf("%0d boundary offsets into a frame never reached", missing));
endtask

// slot_tick, placed at a sweep of delays after a frame start seen on the line. Delays past
// one frame time reach the first words of the next frame.
// Nested broadcasts make a small-build frame last up to a quarter longer on the PHY.
localparam int unsigned SWEEP_CYCLES = BUILD_SMALL ? FRAME_CYCLES * 3 / 2 : FRAME_CYCLES + 24;
localparam int unsigned SWEEP_STEPS = SWEEP_CYCLES / OFFSET_STEP;

task automatic test_slot_tick();
  longint unsigned seen;
  longint unsigned boundary;
  wait_link_up(50_000, "reset");
  setup_slot_table();
  qos_write(0, REG_SLOT_CTRL, 32'd1);
  cycles(3_000);
  // Each pass of the sweep starts one cycle later, so offsets that the pipeline skips on
  // one pass are met on another.
  for (int attempt = 0; attempt < 6 * SWEEP_STEPS; attempt++) begin
    if (attempt >= SWEEP_STEPS && offsets_covered()) break;

    // into an odd slot at a swept delay after a frame of another VC starts
    seen = u_arbiter_a.last_start;
    while (u_arbiter_a.last_start == seen || u_arbiter_a.last_start_vc == SLOT_VC) cycles(1);
    cycles((OFFSET_STEP * attempt + attempt / SWEEP_STEPS) % SWEEP_CYCLES);
    tick_a();
    cycles(4);
    boundary = u_arbiter_a.boundaries[$];
    if (u_arbiter_a.boundary_slot[$] % 2 != 1) tb_error("slot tick did not lead into an odd slot");
    score_slot_case(boundary);

    // back to an even slot, and time for full frames to return
    cycles(FRAME_CYCLES);
    tick_a();
    cycles(2 * FRAME_CYCLES);
  end
  report_offsets();
  report_arbiters();
  open_all_slots();
  drain(200_000);
endtask

// internal timer, with the even slots one cycle longer every round
task automatic test_slot_timer();
  longint unsigned boundary;
  int unsigned period;
  int expected;
  int unsigned checked = 0;
  logic [31:0] value;
  period = BUILD_SMALL ? 311 : 90;
  wait_link_up(50_000, "reset");
  setup_slot_table();
  u_arbiter_a.slot_tolerance = 3;
  qos_write(0, REG_SLOT_PERIOD, 32'(period));
  cycles(3_000);
  // Nested broadcasts and FCTs move the frames at random, so the timer sweep may need
  // several passes to meet every offset.
  for (int round = 0; round < 6 * SWEEP_STEPS; round++) begin
    if (round >= SWEEP_STEPS && offsets_covered()) break;

    // wait for the next boundary into an odd slot
    while (u_arbiter_a.boundaries.size() == 0 || u_arbiter_a.boundary_slot[$] % 2 == 0 ||
           u_arbiter_a.boundaries[$] + 1 < u_arbiter_a.cycle) begin
      cycles(1);
    end
    boundary = u_arbiter_a.boundaries[$] - u_arbiter_a.slot_tolerance;
    score_slot_case(boundary);

    // SLOT_STATUS against the model, away from boundaries
    if (round % 8 == 0) begin
      read_register(0, REG_SLOT_STATUS, value);
      expected = u_arbiter_a.slot_of(u_arbiter_a.cycle - 3);
      if (expected >= 0) begin
        checked++;
        if (value[5:0] != 6'(expected))
          tb_error($sformatf("SLOT_STATUS reads %0d, expected slot %0d", value[5:0], expected));
      end
    end

    // The odd slot keeps the base period and the even slot after it grows by one cycle a
    // round, so the next boundary moves through the frames of the even slot. Each pass of
    // the sweep adds one more cycle, so offsets skipped on one pass are met on another.
    qos_write(0, REG_SLOT_PERIOD, 32'(period));
    while (u_arbiter_a.boundary_slot[$] % 2 == 1) cycles(1);
    qos_write(0, REG_SLOT_PERIOD,
              32'(period + (OFFSET_STEP * round + round / SWEEP_STEPS) % SWEEP_CYCLES));

  end
  tb_note($sformatf("SLOT_STATUS checked %0d times", checked));
  if (checked == 0) tb_error("SLOT_STATUS was never read away from a boundary");
  report_offsets();
  report_arbiters();
  open_all_slots();
  drain(200_000);
endtask

// STRICT PRIORITY
// Higher levels carry light traffic, so lower levels get the rest; the model checks that
// no frame goes to a VC while one at a higher level is surely eligible. Slots that each
// leave one VC out change the set of eligible VCs as well.
task automatic test_priority(input bit external_slots);
  int unsigned level[MAX_VCS];
  int unsigned gap[MAX_VCS];
  logic [MAX_VCS-1:0] all;
  all = MAX_VCS'((1 << NV) - 1);
  if (NV == 8) begin
    level = '{7, 6, 6, 4, 4, 2, 0, 0};
    gap   = '{97, 92, 92, 88, 88, 75, 0, 0};
  end else begin
    level = '{5, 2, 0, 0, 0, 0, 0, 0};
    gap   = '{80, 0, 0, 0, 0, 0, 0, 0};
  end
  wait_link_up(50_000, "reset");
  for (int v = 0; v < NV; v++) begin
    set_qos(0, v, level[v], 256 / NV);
    saturate_vc(0, v, gap[v]);
  end
  for (int s = 0; s < SLOTS; s++)
    qos_write(0, REG_SLOT_MASK + 12'(4 * s), 32'(s % 4 == 3 ? all & ~(1 << (s / 4) % NV) : all));
  if (external_slots) begin
    qos_write(0, REG_SLOT_CTRL, 32'd1);
    tick_every(257);
  end else begin
    qos_write(0, REG_SLOT_PERIOD, 32'd613);
    u_arbiter_a.slot_tolerance = 3;
  end
  cycles(BUILD_SMALL ? 120_000 : 60_000);
  ticking = 0;
  for (int v = 0; v < NV; v++)
    tb_note($sformatf(
            "vc%0d level %0d: %0d frames, %0d words",
            v,
            level[v],
            u_arbiter_a.frames_per_vc[v],
            u_arbiter_a.sent[v]
            ));
  if (u_arbiter_a.frames_per_vc[NV-1] == 0) tb_error("the lowest level never sent a frame");
  report_arbiters();
  open_all_slots();
  drain(200_000);
endtask

// SATURATED TOP LEVEL
// Every VC of end A is fed with 600-byte packets and the far end drains at once. The VC at
// the top level is left out of every slot until its TX buffer is full, and then every slot
// is opened. In the large build its source runs a little slower than the link, so the words
// ready fall from a full buffer through every count down to a few. In the small build the
// source outruns the link and the 128-word buffer stays full. A frame is judged when the top VC was
// allowed in every slot and had at least one word ready in every state cycle that may have
// decided it (at most 17 cycles before its SDF is decoded, from the model's pipeline figures
// and window): it must go to the top VC. With at least 64 words ready it must also carry 64
// words. In the small build the top VC has just under 64 words ready right after each of its
// own frames, so a winner judged only at 64 words would skip the frames that an arbiter
// counting its taken words twice gives away. Credit is ample, because the far end returns it
// at once and its buffer is twice the TX buffer, and every judged frame checks this against
// the far credit that end A had surely received.
localparam int unsigned TOP_VC = NV > 2 ? 3 : 1;
localparam int unsigned TOP_ROUNDS = 8;
localparam int unsigned TOP_MIN_CHECKED = 40;
localparam int unsigned TOP_GAP = BUILD_SMALL ? 0 : 25;  // source idle percent of the top VC
localparam int unsigned TOP_RUN_CYCLES = BUILD_SMALL ? 4_000 : 1_500;
localparam int unsigned TOP_HISTORY = 512;  // depth of the model's accepted_at history
localparam int unsigned TOP_STATE_EARLY = 24;  // state cycles of the model's widest window, with margin

bit top_scanning = 0;
int unsigned top_checked = 0;
int unsigned top_full_checked = 0;  // judged frames with a full frame ready
int unsigned top_lost = 0;
int unsigned top_short = 0;
int unsigned top_low_credit = 0;
int unsigned top_lost_to[MAX_VCS];

function automatic bit top_allowed_throughout(input longint unsigned start);
  for (longint unsigned t = start - TOP_STATE_EARLY; t <= start; t++)
  if (!u_arbiter_a.slot_allows(TOP_VC, t, 1)) return 0;
  return 1;
endfunction

// Frames on end A's wire, judged as they close. Words ready in a state cycle are at least
// the words accepted before the earliest one less every top VC word of earlier frames, and
// credit is at least the far credit acknowledged by then less the same words.
task automatic top_scan();
  int unsigned next = u_arbiter_a.frames.size();
  longint unsigned top_sent = u_arbiter_a.sent[TOP_VC];
  longint ready_low;
  longint credit_low;
  longint unsigned start;
  int unsigned vc;
  int unsigned words;
  while (top_scanning) begin
    cycles(1);
    while (next < u_arbiter_a.frames.size()) begin
      start = u_arbiter_a.frames[next].start;
      vc = u_arbiter_a.frames[next].vc;
      words = u_arbiter_a.frames[next].words;
      next++;
      if (u_arbiter_a.cycle - start + TOP_STATE_EARLY + 2 < TOP_HISTORY && top_allowed_throughout(
              start
          )) begin
        ready_low = longint'(u_arbiter_a.accepted_at[(start-TOP_STATE_EARLY-2)%TOP_HISTORY][TOP_VC]) -
            longint'(top_sent);
        credit_low = u_arbiter_a.acked_words(TOP_VC, start - TOP_STATE_EARLY) - longint'(top_sent);
        if (ready_low >= 1) begin
          top_checked++;
          if (ready_low >= longint'(MAX_FRAME_WORDS)) top_full_checked++;
          if (credit_low < longint'(MAX_FRAME_WORDS)) begin
            top_low_credit++;
            if (top_low_credit <= 5)
              tb_error($sformatf(
                       "frame from cycle %0d: vc%0d credit is only known to be %0d words, below one frame",
                       start,
                       TOP_VC,
                       credit_low
                       ));
          end
          if (vc != TOP_VC) begin
            top_lost++;
            top_lost_to[vc]++;
            if (top_lost <= 5)
              tb_error($sformatf(
                       "frame from cycle %0d went to vc%0d (%0d words) while vc%0d had %0d words ready",
                       start,
                       vc,
                       words,
                       TOP_VC,
                       ready_low
                       ));
          end else if (ready_low >= longint'(MAX_FRAME_WORDS) && words != MAX_FRAME_WORDS) begin
            top_short++;
            if (top_short <= 5)
              tb_error($sformatf(
                       "frame from cycle %0d of vc%0d has %0d words with %0d ready, expected %0d",
                       start,
                       TOP_VC,
                       words,
                       ready_low,
                       MAX_FRAME_WORDS
                       ));
          end
        end
      end
      if (vc == TOP_VC) top_sent += words;
    end
  end
endtask

task automatic test_top_priority();
  int unsigned level[MAX_VCS];
  logic [MAX_VCS-1:0] all;
  all = MAX_VCS'((1 << NV) - 1);
  if (NV == 8) level = '{1, 0, 2, 5, 1, 0, 2, 1};
  else level = '{5, 7, 0, 0, 0, 0, 0, 0};
  foreach (top_lost_to[v]) top_lost_to[v] = 0;
  wait_link_up(50_000, "reset");
  for (int v = 0; v < NV; v++) begin
    set_qos(0, v, level[v], 256 / NV);
    source_enable[0][v] = 1;
    source_min_bytes[0][v] = 600;
    source_max_bytes[0][v] = 600;
    source_gap[0][v] = v == TOP_VC ? TOP_GAP : 0;
    source_tuser[0][v] = 0;
    source_empty_last[0][v] = 0;
    sink_ready[1][v] = 100;
  end
  cycles(3_000);
  top_scanning = 1;
  fork
    top_scan();
  join_none

  for (int round = 0; round < TOP_ROUNDS; round++) begin
    for (int s = 0; s < SLOTS; s++)
    qos_write(0, REG_SLOT_MASK + 12'(4 * s), 32'(all & ~(1 << TOP_VC)));
    cycles(3 * FRAME_CYCLES);
    open_all_slots();
    cycles(TOP_RUN_CYCLES);
    tb_note($sformatf(
            "round %0d: %0d frames judged (%0d with a full frame ready), %0d lost, %0d short",
            round,
            top_checked,
            top_full_checked,
            top_lost,
            top_short
            ));
  end
  top_scanning = 0;
  cycles(2);

  for (int v = 0; v < NV; v++)
    if (top_lost_to[v] != 0)
      tb_note($sformatf("vc%0d took %0d of the judged frames", v, top_lost_to[v]));
  tb_note($sformatf(
          "top level vc%0d: %0d frames judged, %0d of them with a full frame ready, %0d went to other VCs, %0d shorter than %0d words",
          TOP_VC,
          top_checked,
          top_full_checked,
          top_lost,
          top_short,
          MAX_FRAME_WORDS
          ));
  if (top_checked < TOP_MIN_CHECKED)
    tb_error($sformatf("only %0d frames judged, at least %0d needed", top_checked, TOP_MIN_CHECKED
             ));
  if (top_full_checked < TOP_MIN_CHECKED)
    tb_error($sformatf(
             "only %0d frames judged with a full frame ready, at least %0d needed",
             top_full_checked,
             TOP_MIN_CHECKED
             ));
  if (top_low_credit != 0)
    tb_error($sformatf("%0d judged frames without a full frame of credit", top_low_credit));
  if (top_lost != 0 || top_short != 0)
    tb_error($sformatf("%0d frames lost and %0d cut short of %0d", top_lost, top_short, top_checked
             ));
  report_arbiters();
  drain(200_000);
endtask

// OVER-USE AND UNDER-USE
// A VC at a higher level with a small reservation reaches its minimum, and idle VCs reach
// their maximum. IRQ_STATUS is compared with the model's counters, and irq with the
// enabled bits.
localparam int unsigned HOG_VC = NV > 2 ? 2 : 0;
localparam int unsigned IDLE_VC = NV > 2 ? 5 : 1;

task automatic check_flags(input longint unsigned cleared, input logic [31:0] enable,
                           output logic [31:0] status);
  longint unsigned now;
  int expected;
  now = u_arbiter_a.cycle + 1;
  read_register(0, REG_IRQ_STATUS, status);
  tb_note($sformatf("IRQ_STATUS %08x", status));
  for (int v = 0; v < NV; v++) begin
    for (int kind = 0; kind < 2; kind++) begin
      expected = u_arbiter_a.flag_expected(kind[0], v, cleared, now);
      if (expected != 2 && status[(kind==1?UNDERUSE_BIT : OVERUSE_BIT)+v] != expected[0]) begin
        tb_error($sformatf(
                 "IRQ_STATUS %08x: %s bit of vc%0d is %b, the model expects %0d",
                 status,
                 kind == 1 ? "UNDERUSE" : "OVERUSE",
                 v,
                 status[(kind==1?UNDERUSE_BIT : OVERUSE_BIT)+v],
                 expected
                 ));
      end
    end
  end
  cycles(2);
  if (irq_a !== |(status & enable))
    tb_error($sformatf("irq %b with IRQ_STATUS %08x and IRQ_ENABLE %08x", irq_a, status, enable));
endtask

task automatic test_flags();
  int unsigned reservation[MAX_VCS];
  logic [31:0] enable;
  logic [31:0] status;
  longint unsigned cleared = 0;
  if (NV == 8) reservation = '{32, 32, 16, 32, 32, 64, 24, 24};
  else reservation = '{16, 240, 0, 0, 0, 0, 0, 0};
  wait_link_up(50_000, "reset");
  for (int v = 0; v < NV; v++) set_qos(0, v, v == HOG_VC ? 6 : 0, reservation[v]);
  set_bw_limits(0, HOG_VC, 32767, -8000);
  set_bw_limits(0, IDLE_VC, 6000, -32768);
  qos_write(0, REG_UNDER_TIME + 12'(16 * IDLE_VC), 32'd400);
  if (NV == 8) begin
    // at the maximum with the under-use check off, and at the maximum for less than 0xFFFF
    set_bw_limits(0, 6, 6000, -32768);
    qos_write(0, REG_UNDER_TIME + 12'(16 * 6), 32'd0);
  end
  enable = (1 << (OVERUSE_BIT + HOG_VC)) | (1 << (UNDERUSE_BIT + IDLE_VC));
  qos_write(0, REG_IRQ_STATUS, 32'hFFFF_FFFF);
  cleared = u_arbiter_a.cycle;
  qos_write(0, REG_IRQ_ENABLE, enable);
  tick_every(1_000);
  qos_write(0, REG_SLOT_CTRL, 32'd1);
  saturate_vc(0, HOG_VC, 0);
  for (int v = 0; v < NV; v++) begin
    if (v == HOG_VC || v == IDLE_VC || v >= 5) continue;
    saturate_vc(0, v, 60);
  end

  // both flags raised
  cycles(8_000);
  check_flags(cleared, enable, status);
  if (!status[OVERUSE_BIT+HOG_VC] || !status[UNDERUSE_BIT+IDLE_VC])
    tb_error($sformatf("IRQ_STATUS %08x lacks the over-use or under-use flag", status));

  // cleared, and raised again only by a new event
  qos_write(0, REG_IRQ_STATUS, enable);
  cleared = u_arbiter_a.cycle;
  cycles(3_000);
  check_flags(cleared, enable, status);

  // the idle VC sends, leaves its maximum and returns to it while the hog goes on lightly
  saturate_vc(0, HOG_VC, 80);
  saturate_vc(0, IDLE_VC, 0);
  cycles(3_000);
  source_enable[0][IDLE_VC] = 0;
  cycles(4_000);
  check_flags(cleared, enable, status);
  if (!status[UNDERUSE_BIT+IDLE_VC])
    tb_error($sformatf("IRQ_STATUS %08x: no new under-use after the VC left its maximum", status));

  qos_write(0, REG_IRQ_STATUS, 32'hFFFF_FFFF);
  cleared = u_arbiter_a.cycle;
  qos_write(0, REG_IRQ_ENABLE, 32'd0);
  cycles(4);
  if (irq_a !== 1'b0) tb_error("irq stays high with IRQ_ENABLE clear");
  ticking = 0;
  report_arbiters();
  drain(200_000);
endtask

task automatic run_qos_test(output bit found);
  found = 1;
  case (test_name)
    "qos_share": begin
      power_up(20);
      test_share(0);
    end
    "qos_share_random": begin
      power_up(20);
      test_share(0, 1);
    end
    "qos_top_priority": begin
      power_up(20);
      test_top_priority();
    end
    "qos_share_100m": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_share(1);
    end
    "qos_single_100m": begin
      set_cables(CABLE_100M_CYCLES);
      power_up(20);
      test_single_100m();
    end
    "qos_slot_tick": begin
      power_up(20);
      test_slot_tick();
    end
    "qos_slot_timer": begin
      power_up(20);
      test_slot_timer();
    end
    "qos_priority": begin
      power_up(20);
      test_priority(0);
    end
    "qos_priority_tick": begin
      power_up(20);
      test_priority(1);
    end
    "qos_flags": begin
      power_up(20);
      test_flags();
    end
    default: found = 0;
  endcase
endtask
