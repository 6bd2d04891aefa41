// Unit testbench of the sdl_mlane receive side with lane slips and damaged ALIGN words.
module tb_sdl_mlane_rx;
  timeunit 1ps; timeprecision 1fs;
  import sdl_pkg::*;

  localparam sdl_cfg_t CFG = SDL_CFG_LARGE;
  localparam int unsigned NL = CFG.num_lanes;
  localparam int unsigned DP = CFG.dp_words;
  localparam int unsigned COLUMNS = 200;
  localparam int unsigned ALIGN_EVERY = 40;  // columns 0, 40, 80, 120 and 160 are ALIGN
  localparam logic [7:0] DATA_MARK = 8'h5A;  // character 1 of every data word
  localparam int unsigned MAX_REPORTS = 60;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1600 clk = ~clk;

  sdl_word_t [NL-1:0] lane_rx_word = '0;
  logic [NL-1:0] lane_rx_valid = '0;
  logic [NL-1:0] lane_rx_err = '0;
  logic [NL-1:0] lane_active = '1;
  sdl_word_t [DP-1:0] rx_words;
  logic [DP-1:0] rx_valid;
  logic [DP-1:0] rx_err;
  logic [NL-1:0] rx_mask;
  logic far_mask_valid;
  logic [NL-1:0] far_mask;
  logic ev_stripe_err;
  logic ev_align_err;

  sdl_mlane_rx #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_rx_word  (lane_rx_word),
      .lane_rx_valid (lane_rx_valid),
      .lane_rx_err   (lane_rx_err),
      .lane_active   (lane_active),
      .rx_words      (rx_words),
      .rx_valid      (rx_valid),
      .rx_err        (rx_err),
      .rx_mask       (rx_mask),
      .far_mask_valid(far_mask_valid),
      .far_mask      (far_mask),
      .ev_stripe_err (ev_stripe_err),
      .ev_align_err  (ev_align_err)
  );

  `include "tb_lane_check.svh"

  // STIMULUS
  // Each lane sends one entry every second cycle. The column of an entry is kept with it,
  // so faults can be placed by column after the stream is built.
  typedef struct {
    sdl_word_t word;
    bit err;
  } entry_t;

  entry_t lane_queue[NL][$];
  int unsigned lane_delay[NL];  // cycles of skew

  function automatic sdl_word_t data_word(int unsigned column, int unsigned lane);
    sdl_word_t w;
    w.k = 4'b0000;
    w.data = {column[15:0], DATA_MARK, lane[7:0]};
    return w;
  endfunction

  function automatic sdl_word_t align_word();
    sdl_align_param_t p;
    p = '0;
    p.mask = '1;
    return cw_word_crc8(CW_ALIGN, p[7:0]);
  endfunction

  function automatic bit is_align_column(int unsigned column);
    return column % ALIGN_EVERY == 0;
  endfunction

  function automatic void build_stream();
    for (int l = 0; l < NL; l++) begin
      lane_queue[l].delete();
      for (int unsigned c = 0; c < COLUMNS; c++) begin
        entry_t e;
        e.word = is_align_column(c) ? align_word() : data_word(c, l);
        e.err  = 1'b0;
        lane_queue[l].push_back(e);
      end
    end
  endfunction

  // A deleted word puts the lane one word early, an extra word one word late.
  function automatic void drop_word(int unsigned lane, int unsigned column);
    lane_queue[lane].delete(column);
  endfunction

  function automatic void extra_word(int unsigned lane, int unsigned column);
    entry_t e;
    e.word = data_word(0, 255);
    e.err  = 1'b1;
    lane_queue[lane].insert(column, e);
  endfunction

  // Damage the entry at a queue position, optionally in its type character.
  function automatic void damage(int unsigned lane, int unsigned position, bit type_char);
    lane_queue[lane][position].err = 1'b1;
    if (type_char) lane_queue[lane][position].word.data[15:8] ^= 8'h21;
  endfunction

  function automatic void place_word(int unsigned lane, int unsigned position, sdl_word_t w);
    lane_queue[lane][position].word = w;
  endfunction

  longint unsigned cycle = 0;
  longint unsigned start_cycle = 0;
  bit streaming = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int l = 0; l < NL; l++) begin
      lane_rx_valid[l] <= 1'b0;
      if (streaming && cycle >= start_cycle + lane_delay[l] &&
          (cycle - start_cycle - lane_delay[l]) % 2 == 0 && lane_queue[l].size() != 0) begin
        entry_t e;
        e = lane_queue[l].pop_front();
        lane_rx_word[l]  <= e.word;
        lane_rx_err[l]   <= e.err;
        lane_rx_valid[l] <= 1'b1;
      end
    end
  end

  // OUTPUT CHECK
  // A good data word names its column and lane, which give its place in the stream. A word
  // whose place is not after the previous word's belongs to a misaligned column.
  int last_place;
  int unsigned disorder_last_column;
  int unsigned disorder_count;
  int unsigned good_after[int unsigned];  // good words per column
  int unsigned error_words;

  function automatic int place_of(int unsigned column, int unsigned lane);
    return int'(column) * NL + int'(lane);
  endfunction

  function automatic void clear_check();
    last_place = -1;
    disorder_last_column = 0;
    disorder_count = 0;
    good_after.delete();
    error_words = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int j = 0; j < DP; j++) begin
        if (rx_valid[j] && rx_err[j]) begin
          error_words++;
        end else if (rx_valid[j] && !rx_words[j].k[0] && rx_words[j].data[15:8] == DATA_MARK &&
                     rx_words[j].data[7:0] < NL) begin
          int unsigned column;
          int unsigned lane;
          int place;
          column = rx_words[j].data[31:16];
          lane   = rx_words[j].data[7:0];
          place  = place_of(column, lane);
          if (place <= last_place) begin
            disorder_count++;
            if (column > disorder_last_column) disorder_last_column = column;
          end
          last_place = place;
          if (!good_after.exists(column)) good_after[column] = 0;
          good_after[column]++;
        end
      end
    end
  end

  // SCENARIOS
  task automatic restart();
    streaming = 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    clear_check();
  endtask

  task automatic begin_scenario(string name);
    test_name = name;
    restart();
    build_stream();
  endtask

  task automatic stream_and_drain();
    start_cycle = cycle;
    streaming   = 1'b1;
    repeat (2 * COLUMNS + 100) @(posedge clk);
    streaming = 1'b0;
    repeat (20) @(posedge clk);
  endtask

  // After the column that realigns, every data column must arrive whole and in order.
  task automatic expect_aligned_after(int unsigned realign_column, int skip_column = -1);
    int unsigned missing = 0;
    check(disorder_count == 0 || disorder_last_column < realign_column, $sformatf(
          "misaligned column %0d seen, alignment expected from ALIGN column %0d",
          disorder_last_column,
          realign_column
          ));
    for (int unsigned c = realign_column + 1; c < COLUMNS; c++) begin
      if (is_align_column(c) || int'(c) == skip_column) continue;
      if (!good_after.exists(c) || good_after[c] != NL) missing++;
    end
    check(missing == 0, $sformatf(
          "%0d data columns after column %0d not delivered whole", missing, realign_column));
  endtask

  // every word in order, none in error, every lane in the receive mask
  task automatic expect_clean_stream();
    check(disorder_count == 0, $sformatf("%0d words out of order", disorder_count));
    check(error_words == 0, $sformatf("%0d error words", error_words));
    check(rx_mask == '1, $sformatf("receive mask %b", rx_mask));
  endtask

  // a stream with faults that must move no lane
  task automatic expect_unmoved(int skip_column);
    stream_and_drain();
    check(disorder_count == 0, $sformatf("%0d words out of order", disorder_count));
    expect_aligned_after(0, skip_column);
  endtask

  task automatic scenario_clean();
    begin_scenario("clean stream");
    stream_and_drain();
    expect_clean_stream();
    expect_aligned_after(0);
  endtask

  task automatic scenario_slip(bit early, bit damaged_align, bit type_char);
    int unsigned lane = 2;
    string kind = early ? "early" : "late";
    string damage_kind = "";
    if (damaged_align) begin
      damage_kind = type_char ? ", its ALIGN type character damaged" : ", its ALIGN damaged";
    end
    begin_scenario({kind, " lane", damage_kind});
    // the damage goes on the lane's ALIGN of column 80, found before the slip moves it
    if (damaged_align) damage(lane, 80, type_char);
    if (early) drop_word(lane, 70);
    else extra_word(lane, 70);
    stream_and_drain();
    check(disorder_count != 0, "the slip left no trace in the output");
    check(error_words != 0, "no error word for the slip");
    expect_aligned_after(80);
  endtask

  task automatic scenario_late_with_damaged_word();
    int unsigned lane = 2;
    begin_scenario("late lane, damaged word just ahead of its ALIGN");
    damage(lane, 79, 1'b0);
    extra_word(lane, 70);
    stream_and_drain();
    expect_aligned_after(80);
  endtask

  // Single faults near an ALIGN column must not move any lane, also on the slowest lane.
  task automatic scenario_single_faults();
    int unsigned lane = 2;
    begin_scenario("damaged ALIGN type character ahead of a second ALIGN column");
    for (int l = 0; l < NL; l++) place_word(l, 81, align_word());
    damage(lane, 80, 1'b1);
    expect_unmoved(81);

    begin_scenario("damaged control word ahead of an ALIGN column");
    place_word(lane, 79, cw_word_crc8(CW_ACK, 8'h05));
    damage(lane, 79, 1'b1);
    expect_unmoved(79);
  endtask

  // A late lane whose word two ahead of its ALIGN is a damaged control word looks like an
  // early lane with a damaged ALIGN. The column is released, and the lane is aligned again
  // only at the next ALIGN column.
  task automatic scenario_late_with_damaged_control();
    int unsigned lane = 2;
    begin_scenario("late lane, damaged control word before its ALIGN");
    place_word(lane, 78, cw_word_crc8(CW_ACK, 8'h05));
    damage(lane, 78, 1'b0);
    extra_word(lane, 70);
    stream_and_drain();
    expect_aligned_after(120);
  endtask

  // LINK-UP
  // Each lane that joins the far transmit mask brings an abort ALIGN with the grown mask,
  // two columns after the last one. Far lanes not yet Active send INIT3 instead. With skew,
  // a late lane still holds the ALIGN of a smaller mask when the others hold the next one.
  localparam int unsigned LINKUP_LAST = 4;  // column of the ALIGN with the full mask

  logic [NL-1:0] adopted[$];

  always @(posedge clk) begin
    if (rst_n && far_mask_valid) adopted.push_back(far_mask);
  end

  function automatic sdl_word_t abort_align(logic [NL-1:0] mask);
    sdl_align_param_t p;
    p = '0;
    p.mask = MAX_LANES'(mask);
    p.abort_frame = 1'b1;
    return cw_word_crc8(CW_ALIGN, p[7:0]);
  endfunction

  function automatic void build_linkup_stream(logic [NL-1:0] first, logic [NL-1:0] second);
    logic [NL-1:0] masks[3];
    masks = '{first, second, '1};
    build_stream();
    for (int l = 0; l < NL; l++) begin
      for (int unsigned c = 0; c <= LINKUP_LAST; c++) begin
        if (c % 2 == 1) place_word(l, c, cw_word(CW_IDLE, 16'h0000));
        else if (masks[c/2][l]) place_word(l, c, abort_align(masks[c/2]));
        else place_word(l, c, cw_word(CW_INIT3, 16'h0000));
      end
    end
  endfunction

  task automatic scenario_linkup(logic [NL-1:0] first, logic [NL-1:0] second,
                                 int unsigned delays[NL]);
    int unsigned saved[NL];
    test_name = $sformatf(
        "link-up with masks %b, %b, %b, lane delays %0d %0d %0d %0d cycles",
        first,
        second,
        NL'('1),
        delays[0],
        delays[1],
        delays[2],
        delays[3]
    );
    saved = lane_delay;
    lane_delay = delays;
    restart();
    adopted.delete();
    build_linkup_stream(first, second);
    stream_and_drain();
    lane_delay = saved;
    expect_clean_stream();
    check(adopted.size() >= 3 && adopted[0] == first && adopted[1] == second && adopted[2] == '1,
          $sformatf("masks adopted %p", adopted));
    expect_aligned_after(LINKUP_LAST);
  endtask

  task automatic scenarios_linkup();
    int unsigned late_high [NL] = '{0, 5, 11, 16};
    int unsigned late_low  [NL] = '{16, 11, 5, 0};
    int unsigned small_skew[NL] = '{0, 2, 4, 6};
    scenario_linkup(4'b1000, 4'b1001, late_high);
    scenario_linkup(4'b1000, 4'b1001, small_skew);
    scenario_linkup(4'b0001, 4'b0011, late_low);
    scenario_linkup(4'b0110, 4'b0111, late_high);
    scenario_linkup(4'b1000, 4'b1101, late_high);
  endtask

  // MAIN
  // Every scenario runs with the lanes in two phases and again with skew of up to three
  // words, the damaged lane being the slowest.
  initial begin
    int unsigned skews[2][NL] = '{'{0, 1, 0, 1}, '{0, 3, 6, 1}};
    foreach (skews[k]) begin
      for (int l = 0; l < NL; l++) lane_delay[l] = skews[k][l];
      scenario_clean();
      for (int early = 0; early < 2; early++) begin
        scenario_slip(early[0], 1'b0, 1'b0);
        scenario_slip(early[0], 1'b1, 1'b0);
        scenario_slip(early[0], 1'b1, 1'b1);
      end
      scenario_late_with_damaged_word();
      scenario_late_with_damaged_control();
      scenario_single_faults();
    end
    scenarios_linkup();
    scenario_two_lane_stall();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(3200 * 200_000);
    check(1'b0, "watchdog expired");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // TWO LANES STALL IN ONE CYCLE
  // Lanes 1 and 2 stop after the same column while lanes 0 and 3 go on. Both are found
  // silent in one cycle, which is two stripe errors. The event output is one bit, so
  // STRIPE_ERR grows by one for that cycle.
  int unsigned double_stalls;
  int unsigned double_stall_events;
  logic double_stall_q;

  always @(posedge clk) begin
    double_stall_q <= 1'b0;
    if (rst_n && streaming) begin
      double_stall_q <= $countones(dut.stall) >= 2;
      if ($countones(dut.stall) >= 2) double_stalls++;
      if (double_stall_q && ev_stripe_err) double_stall_events++;
    end
  end

  task automatic scenario_two_lane_stall();
    localparam int unsigned STOP_COLUMN = 60;
    for (int l = 0; l < NL; l++) lane_delay[l] = 0;
    begin_scenario("two lanes stall in one cycle");
    for (int l = 1; l <= 2; l++) begin
      while (lane_queue[l].size() > STOP_COLUMN) void'(lane_queue[l].pop_back());
    end
    double_stalls = 0;
    double_stall_events = 0;
    stream_and_drain();
    check(double_stalls == 1, $sformatf(
          "%0d cycles with two lanes found silent, expected 1", double_stalls));
    check(double_stall_events == double_stalls, $sformatf(
          "stripe error event in %0d of the %0d cycles after two lanes stalled",
          double_stall_events,
          double_stalls
          ));
  endtask

endmodule
