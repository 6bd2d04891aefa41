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
    // counters
    output int unsigned flips_done,
    output longint unsigned cycles_out
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  localparam int unsigned PHY_BITS = 20;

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
  sdl_tb_rand rng;
  logic [PHY_BITS-1:0] scheduled_flips[longint unsigned];

  initial begin
    flips_done = 0;
    cycles_out = 0;
    rx_data = '0;
    rx_los = 1'b1;
  end

  always @(posedge tx_clk) begin
    if (!started) begin
      started = 1;
      rng = new(seed, 32'h0CAB_1E00 + SALT);
      repeat (delay_cycles) line.push_back('0);
    end
    line.push_back('{en: tx_en === 1'b1, data: rewrite(tx_en === 1'b1, tx_data)});
    while (line.size() > delay_cycles) line_out = line.pop_front();
    signal <= line_out.en && connected;
  end

  // RECOVERED CLOCK
  logic clock_raw = 1'b0;
  always @(tx_clk) clock_raw <= #(clock_phase) tx_clk;
  assign rx_clk = clock_raw && !(stop_clock && rx_los);

  // RECEIVER
  logic [PHY_BITS-1:0] previous_bits = '0;
  logic [PHY_BITS-1:0] noise;
  logic [PHY_BITS-1:0] flip_mask;
  logic [2*PHY_BITS-1:0] joined;
  bit receiving;
  int unsigned flip_requests_done = 0;

  always @(posedge clock_raw) begin
    if (started) begin
      receiving = signal && (rx_en === 1'b1 || !honour_rx_en);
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
        joined = {line_out.data, previous_bits};
        rx_data <= (PHY_BITS'(joined >> (PHY_BITS - bit_offset))) ^ (invert ? '1 : '0) ^ flip_mask;
        if (flip_mask != 0) flips_done <= flips_done + $countones(flip_mask);
      end else begin
        rx_data <= noise;
      end
      previous_bits = line_out.data;
      cycles_out <= cycles_out + 1;
    end
  end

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

  function automatic logic [9:0] encode_char(input sdl_tb_char_t c);
    logic [9:0] code;
    logic [7:0] value;
    int balance;
    if (c.k) begin
      code = '0;
      for (int i = 0; i < 12; i++) begin
        logic [9:0] candidate;
        candidate = encode_control(i, value);
        if (value == c.value) code = reencode_positive ? ~candidate : candidate;
      end
    end else begin
      code = encode_data(c.value, reencode_positive);
    end
    balance = ones_minus_zeros(code, 10);
    if (balance > 0) reencode_positive = 1;
    else if (balance < 0) reencode_positive = 0;
    return reverse10(code);
  endfunction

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
    first_code  = encode_char(first);
    second_code = encode_char(second);
    return {second_code, first_code};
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
