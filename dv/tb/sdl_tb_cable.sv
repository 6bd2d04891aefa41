// PHY pair and cable for one lane in one direction, with delay, bit errors and signal loss.
module sdl_tb_cable #(
    parameter int unsigned SALT = 0
) (
    // transmitting codec
    input logic tx_clk,
    input logic [19:0] tx_data,
    input logic tx_en,
    // receiving codec
    output logic rx_clk,
    output logic [19:0] rx_data,
    output logic rx_los,
    input logic rx_en,
    // settings, read while running
    input int unsigned seed,
    input int unsigned delay_cycles,  // transmit clock cycles on the cable
    input real clock_phase,  // recovered clock lag in ps, under one period
    input int unsigned bit_offset,  // 0 to 19, receive word alignment
    input bit connected,
    input bit invert,
    input bit honour_rx_en,  // PHY receiver off gives loss of signal
    input bit stop_clock,  // recovered clock stops while the signal is lost
    input int unsigned flip_one_in,  // random single bit flip per cycle, 0 for none
    input int unsigned flip_requests,  // each increase flips one random bit
    // lane clock, read at the first transmit clock edge
    input bit own_clock,  // lane clock of its own instead of the sender's clock
    input real lane_ppm,  // frequency offset of the lane clock from nominal
    // counters
    output int unsigned flips_done,
    output longint unsigned cycles_out,
    output int unsigned cc_deleted,
    output int unsigned cc_repeated,
    output real lane_period  // mean recovered clock period in ps
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  localparam int unsigned PHY_BITS = 20;
  localparam real NOMINAL_PERIOD_PS = 3200.0;
  localparam int SLIP_BEATS = 2;  // fill error that moves one CC word
  localparam int unsigned MIN_FILL = 4;  // beats kept in the buffer with a lane clock of its own

  typedef struct packed {
    logic en;
    logic [PHY_BITS-1:0] data;
  } line_t;

  // FAULT CONTROLS
  // Written by the testbench through hierarchical references, so the port list stays fixed.
  bit stuck = 0;  // rx_data held at stuck_value with the clock running and no LOS
  logic [PHY_BITS-1:0] stuck_value = '0;
  logic [7:0] replace_type = '0;  // type character of the control words to rewrite
  logic [15:0] replace_param = '0;  // parameter field put in their place
  int unsigned replace_requests = 0;  // each increase rewrites one more matching word
  int unsigned replaced = 0;

  // DELAY LINE
  line_t line[$];
  line_t line_out = '0;
  logic signal = 1'b0;
  bit started = 0;
  bit own_clock_mode = 0;
  realtime start_time = 0.0;
  longint unsigned beats_in = 0;
  sdl_tb_rand rng;
  logic [PHY_BITS-1:0] scheduled_flips[longint unsigned];

  initial begin
    flips_done = 0;
    cycles_out = 0;
    cc_deleted = 0;
    cc_repeated = 0;
    lane_period = 0.0;
    rx_data = '0;
    rx_los = 1'b1;
  end

  always @(posedge tx_clk) begin
    if (!started) begin
      started = 1;
      own_clock_mode = own_clock;
      start_time = $realtime;
      rng = new(seed, 32'h0CAB_1E00 + SALT);
      repeat (delay_cycles) line.push_back('0);
    end
    beats_in++;
    if (own_clock_mode) begin
      retime_write('{en: tx_en === 1'b1, data: rewrite(tx_en === 1'b1, tx_data)});
    end else begin
      line.push_back('{en: tx_en === 1'b1, data: rewrite(tx_en === 1'b1, tx_data)});
      while (line.size() > delay_cycles) line_out = line.pop_front();
      signal <= line_out.en && connected;
    end
  end

  // RECOVERED CLOCK
  // By default the recovered clock is the sender's clock delayed by the phase. A lane clock
  // of its own starts one phase after the first transmit edge and runs free.
  logic clock_raw = 1'b0;
  logic lane_clock = 1'b0;
  logic clock_recovered;

  always @(tx_clk) clock_raw <= #(clock_phase) tx_clk;

  initial begin
    real half_period;
    wait (started);
    if (own_clock_mode) begin
      half_period = NOMINAL_PERIOD_PS / 2.0 * (1.0 - lane_ppm * 1.0e-6);
      #(clock_phase);
      forever begin
        lane_clock = 1'b1;
        #(half_period);
        lane_clock = 1'b0;
        #(half_period);
      end
    end
  end

  assign clock_recovered = own_clock_mode ? lane_clock : clock_raw;
  assign rx_clk = clock_recovered && !(stop_clock && rx_los);

  longint unsigned clock_edges = 0;
  realtime first_edge = 0.0;

  always @(posedge clock_recovered) begin
    clock_edges++;
    if (clock_edges == 1) first_edge = $realtime;
    else lane_period = ($realtime - first_edge) / real'(clock_edges - 1);
  end

  // RECEIVER
  logic [PHY_BITS-1:0] previous_bits = '0;
  logic [PHY_BITS-1:0] noise;
  logic [PHY_BITS-1:0] flip_mask;
  logic [2*PHY_BITS-1:0] joined;
  bit receiving;
  int unsigned flip_requests_done = 0;
  line_t lane_out = '0;
  logic lane_signal = 1'b0;
  line_t beat;

  always @(posedge clock_recovered) begin
    if (started) begin
      if (own_clock_mode) retime_read();
      beat = own_clock_mode ? lane_out : line_out;
      receiving = (own_clock_mode ? lane_signal : signal) && (rx_en === 1'b1 || !honour_rx_en);
      rx_los <= !receiving;
      noise = PHY_BITS'(rng.next());
      flip_mask = '0;
      if (scheduled_flips.exists(cycles_out)) begin
        flip_mask = scheduled_flips[cycles_out];
        scheduled_flips.delete(cycles_out);
      end
      if (flip_one_in != 0 && rng.below(flip_one_in) == 0) flip_mask[rng.below(PHY_BITS)] ^= 1'b1;
      if (flip_requests != flip_requests_done) begin
        flip_requests_done = flip_requests;
        flip_mask[rng.below(PHY_BITS)] ^= 1'b1;
      end
      if (receiving && stuck) begin
        rx_data <= stuck_value;
      end else if (receiving) begin
        joined = {beat.data, previous_bits};
        rx_data <= (PHY_BITS'(joined >> (PHY_BITS - bit_offset))) ^ (invert ? '1 : '0) ^ flip_mask;
        if (flip_mask != 0) flips_done <= flips_done + $countones(flip_mask);
      end else begin
        rx_data <= noise;
      end
      previous_bits = beat.data;
      cycles_out <= cycles_out + 1;
    end
  end

  // LINE CODE
  // Returns the symbol in PHY order below the running disparity that follows it.
  function automatic logic [10:0] encode_char(input sdl_tb_char_t c, input bit positive);
    logic [9:0] code;
    logic [7:0] value;
    int balance;
    bit positive_after;
    if (c.k) begin
      code = '0;
      for (int i = 0; i < 12; i++) begin
        logic [9:0] candidate;
        candidate = encode_control(i, value);
        if (value == c.value) code = positive ? ~candidate : candidate;
      end
    end else begin
      code = encode_data(c.value, positive);
    end
    balance = ones_minus_zeros(code, 10);
    positive_after = positive;
    if (balance > 0) positive_after = 1;
    else if (balance < 0) positive_after = 0;
    return {positive_after, reverse10(code)};
  endfunction

  // WORD REWRITE
  // The transmit symbols are decoded on the way in. Once a parameter field has been
  // replaced, every later symbol is encoded again at the cable's own running disparity,
  // because the crafted characters can leave it different from the transmitter's.
  sdl_tb_line_code tx_code;
  bit tx_aligned = 0;
  bit tx_second_half = 0;
  bit replace_pending = 0;
  bit reencode = 0;
  bit reencode_positive = 0;

  initial tx_code = new();

  function automatic logic [PHY_BITS-1:0] rewrite(input bit enabled,
                                                  input logic [PHY_BITS-1:0] data);
    sdl_tb_char_t first;
    sdl_tb_char_t second;
    bit first_bad;
    bit second_bad;
    bit positive_before;
    logic [9:0] first_code;
    logic [9:0] second_code;
    if (!enabled) begin
      tx_code.lose_disparity();
      tx_aligned = 0;
      return data;
    end

    positive_before = tx_code.disparity_positive;
    first = tx_code.decode(data[9:0], first_bad);
    second = tx_code.decode(data[19:10], second_bad);
    if (first.valid && first.k && first.value == sdl_pkg::K28_7) begin
      tx_aligned = 1;
      tx_second_half = 0;
    end
    if (!tx_aligned) return data;

    // match on characters 0 and 1, replace characters 2 and 3
    if (!tx_second_half) begin
      if (replaced < replace_requests && first.valid && first.k &&
          first.value == sdl_pkg::K28_7 && second.valid && !second.k &&
          second.value == replace_type) begin
        replace_pending = 1;
      end
    end else if (replace_pending) begin
      replace_pending = 0;
      replaced++;
      if (!reencode) reencode_positive = positive_before;
      reencode = 1;
      first = '{valid: 1'b1, k: 1'b0, value: replace_param[7:0]};
      second = '{valid: 1'b1, k: 1'b0, value: replace_param[15:8]};
    end
    tx_second_half = !tx_second_half;

    if (!reencode || first_bad || second_bad || !first.valid || !second.valid) return data;

    // Encoded one after the other, because each call moves the running disparity.
    {reencode_positive, first_code}  = encode_char(first, reencode_positive);
    {reencode_positive, second_code} = encode_char(second, reencode_positive);
    return {second_code, first_code};
  endfunction

  // ELASTIC BUFFER
  // With a lane clock of its own the cable works as a retiming repeater. Beats enter on the
  // sender's clock and leave on the lane clock, and the fill is held near the set delay by
  // deleting or repeating a whole CC word (both beats) as it passes. A deleted or repeated
  // CC word flips the running disparity, so from the first change on every symbol is
  // encoded again at the cable's own disparity. Beats without tx_en carry no signal and are
  // deleted or repeated one at a time.
  sdl_tb_line_code lane_code;
  bit lane_aligned = 0;
  bit lane_second_half = 0;
  bit lane_reencode = 0;
  bit lane_positive = 0;
  bit cc_held = 0;
  line_t cc_beat;
  sdl_tb_char_t cc_chars[2];
  bit cc_clean = 0;
  bit cc_positive_before = 0;
  int unsigned blank_deleted = 0;
  int unsigned blank_repeated = 0;
  int unsigned underflows = 0;

  initial lane_code = new();

  function automatic int unsigned target_fill();
    return delay_cycles > MIN_FILL ? delay_cycles : MIN_FILL;
  endfunction

  // Fill after the beats of this transmit cycle would be pushed, against the fill the
  // buffer settles at.
  function automatic int fill_error(input int unsigned pending);
    return int'(line.size()) + int'(pending) - int'(target_fill()) - 1;
  endfunction

  function automatic void push_chars(input line_t raw, input sdl_tb_char_t first,
                                     input sdl_tb_char_t second, input bit clean);
    logic [9:0] first_code;
    logic [9:0] second_code;
    if (!lane_reencode || !clean) begin
      line.push_back(raw);
      return;
    end
    {lane_positive, first_code}  = encode_char(first, lane_positive);
    {lane_positive, second_code} = encode_char(second, lane_positive);
    line.push_back('{en: 1'b1, data: {second_code, first_code}});
  endfunction

  function automatic void start_reencode();
    if (!lane_reencode) lane_positive = cc_positive_before;
    lane_reencode = 1;
  endfunction

  function automatic void retime_write(input line_t raw);
    sdl_tb_char_t first;
    sdl_tb_char_t second;
    bit first_bad;
    bit second_bad;
    bit positive_before;
    bit clean;
    int error;

    // no signal
    if (!raw.en) begin
      lane_code.lose_disparity();
      lane_aligned = 0;
      if (cc_held) begin
        cc_held = 0;
        push_chars(cc_beat, cc_chars[0], cc_chars[1], cc_clean);
      end
      error = fill_error(1);
      if (error > SLIP_BEATS) begin
        blank_deleted++;
        return;
      end
      line.push_back(raw);
      if (error < -SLIP_BEATS) begin
        line.push_back(raw);
        blank_repeated++;
      end
      return;
    end

    positive_before = lane_code.disparity_positive;
    first = lane_code.decode(raw.data[9:0], first_bad);
    second = lane_code.decode(raw.data[19:10], second_bad);
    clean = first.valid && second.valid && !first_bad && !second_bad;
    if (first.valid && first.k && first.value == sdl_pkg::K28_7) begin
      lane_aligned = 1;
      lane_second_half = 0;
    end

    // second half of a CC word
    if (cc_held) begin
      cc_held = 0;
      if (lane_second_half && clean && !first.k && !second.k && first.value == 8'h00 &&
          second.value == 8'h00) begin
        lane_second_half = 0;
        error = fill_error(2);
        if (error > SLIP_BEATS) begin
          start_reencode();
          cc_deleted++;
          return;
        end
        if (error < -SLIP_BEATS) begin
          start_reencode();
          cc_repeated++;
          push_chars(cc_beat, cc_chars[0], cc_chars[1], cc_clean);
          push_chars(raw, first, second, clean);
        end
        push_chars(cc_beat, cc_chars[0], cc_chars[1], cc_clean);
        push_chars(raw, first, second, clean);
        return;
      end
      push_chars(cc_beat, cc_chars[0], cc_chars[1], cc_clean);
    end
    if (!lane_aligned) begin
      line.push_back(raw);
      return;
    end

    // first half of a CC word, held until its parameters are seen
    if (!lane_second_half && clean && first.k && first.value == sdl_pkg::K28_7 && !second.k &&
        second.value == sdl_pkg::cw_char(
            sdl_pkg::CW_CC
        )) begin
      cc_held = 1;
      cc_beat = raw;
      cc_chars[0] = first;
      cc_chars[1] = second;
      cc_clean = clean;
      cc_positive_before = positive_before;
      lane_second_half = 1;
      return;
    end

    lane_second_half = !lane_second_half;
    push_chars(raw, first, second, clean);
  endfunction

  // An empty buffer gives a beat without signal and is reported, because the lane would
  // lose data. Every beat that leaves is decoded again, and a symbol that is not valid code
  // at the running disparity is a fault of the retiming itself.
  sdl_tb_line_code out_code;
  int unsigned out_code_errors = 0;

  initial out_code = new();

  function automatic void retime_read();
    sdl_tb_char_t first;
    sdl_tb_char_t second;
    bit first_bad;
    bit second_bad;
    if (line.size() == 0) begin
      if (++underflows <= 5) tb_error($sformatf("cable salt %0d: elastic buffer ran dry", SALT));
      lane_out = '0;
    end else begin
      lane_out = line.pop_front();
    end
    lane_signal = lane_out.en && connected;

    if (!lane_out.en) begin
      out_code.lose_disparity();
      return;
    end
    first  = out_code.decode(lane_out.data[9:0], first_bad);
    second = out_code.decode(lane_out.data[19:10], second_bad);
    if (!first.valid || !second.valid || first_bad || second_bad) begin
      if (++out_code_errors <= 5)
        tb_error($sformatf(
                 "cable salt %0d: retimed beat %05x is not valid code (%0d deleted, %0d repeated)",
                 SALT,
                 lane_out.data,
                 cc_deleted,
                 cc_repeated
                 ));
    end
  endfunction

  // ERROR HOOKS
  // Positions count receive cycles from now and bits in line order within a cycle.
  task automatic flip_bits(input int unsigned cycles_ahead, input logic [PHY_BITS-1:0] mask);
    longint unsigned at = cycles_out + longint'(cycles_ahead);
    if (scheduled_flips.exists(at)) scheduled_flips[at] |= mask;
    else scheduled_flips[at] = mask;
  endtask

  task automatic flip_burst(input int unsigned cycles_ahead, input int unsigned first_bit,
                            input int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      logic [PHY_BITS-1:0] mask = '0;
      mask[(first_bit+i)%PHY_BITS] = 1'b1;
      flip_bits(cycles_ahead + (first_bit + i) / PHY_BITS, mask);
    end
  endtask

  task automatic flip_random(input int unsigned cycles_ahead);
    logic [PHY_BITS-1:0] mask = '0;
    mask[rng.below(PHY_BITS)] = 1'b1;
    flip_bits(cycles_ahead, mask);
  endtask

endmodule
