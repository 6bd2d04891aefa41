// Far-end transmitter with its own receiver model for the expected word flags.
class tb_lane_far_tx;

  typedef struct {
    sdl_pkg::sdl_word_t word;
    bit code_err;
    bit disp_err;
    bit is_cc;
  } expect_t;

  bit rd;  // encoder running disparity
  bit model_rd;  // receiver's running disparity
  bit bits[$];  // line bits not yet sent, first bit first
  bit invert;
  sdl_pkg::sdl_word_t queue[$];  // words to send ahead of the fill word
  sdl_pkg::sdl_word_t fill;
  bit fill_count;  // send counting data words instead of the fill word
  int unsigned comma_period;  // with fill_count, an IDLE word every this many words
  int unsigned count;
  int unsigned cc_period;  // 0 for no CC words
  int unsigned since_cc;
  expect_t sent[$];  // every word sent, as the receiver should see it
  bit [9:0] replace[4];  // symbol to send instead, per character of the next word
  bit replace_valid[4];
  int unsigned words_sent;

  function new();
    rd = 1'b0;
    model_rd = 1'b0;
    invert = 1'b0;
    fill = sdl_pkg::cw_word(sdl_pkg::CW_IDLE, 16'h0);
    fill_count = 1'b0;
    comma_period = 0;
    count = 0;
    cc_period = 0;
    since_cc = 0;
    words_sent = 0;
    foreach (replace_valid[i]) replace_valid[i] = 1'b0;
  endfunction

  // Counting data word n. Over 256 words every D character appears in every position,
  // and every fifth word carries EOP, EEP or FILL in one character. Any three
  // characters still identify the word.
  static function sdl_pkg::sdl_word_t count_word(int unsigned n);
    sdl_pkg::sdl_word_t w;
    bit [7:0] kchar;
    w.k = 4'b0000;
    w.data = {n[7:0] + n[15:8], ~n[7:0], n[15:8] ^ n[7:0], n[7:0]};
    if (n % 5 == 4) begin
      case ((n / 5) % 3)
        0: kchar = sdl_pkg::K_EOP;
        1: kchar = sdl_pkg::K_EEP;
        default: kchar = sdl_pkg::K_FILL;
      endcase
      w.data[8*((n/15)%4)+:8] = kchar;
      w.k[(n/15)%4] = 1'b1;
    end
    return w;
  endfunction

  function void skip_bits(int unsigned n);
    // alternating bits never form a comma
    for (int i = 0; i < n; i++) bits.push_back(i[0]);
  endfunction

  function void send_word(sdl_pkg::sdl_word_t w);
    bit [9:0] symbol;
    bit [7:0] c;
    bit k, ce, de;
    expect_t e;
    e.word = w;
    e.code_err = 1'b0;
    e.disp_err = 1'b0;
    for (int i = 0; i < 4; i++) begin
      symbol = tb_lane_code::encode(w.data[8*i+:8], w.k[i], rd);
      if (replace_valid[i]) begin
        symbol = replace[i];
        replace_valid[i] = 1'b0;
      end
      tb_lane_code::decode(symbol, model_rd, c, k, ce, de);
      e.code_err |= ce;
      e.disp_err |= de;
      // a flip can make another valid character, which the receiver must then deliver
      e.word.data[8*i+:8] = c;
      e.word.k[i] = k;
      for (int b = 9; b >= 0; b--) bits.push_back(symbol[b] ^ invert);
    end
    e.is_cc = !e.code_err && !e.disp_err && e.word == sdl_pkg::cw_word(sdl_pkg::CW_CC, 16'h0);
    sent.push_back(e);
    words_sent++;
  endfunction

  function sdl_pkg::sdl_word_t next_word();
    if (cc_period != 0 && since_cc + 1 >= cc_period) begin
      since_cc = 0;
      return sdl_pkg::cw_word(sdl_pkg::CW_CC, 16'h0);
    end
    since_cc++;
    if (queue.size() != 0) return queue.pop_front();
    if (fill_count) begin
      count++;
      if (comma_period != 0 && count % comma_period == 0) return fill;
      return count_word(count);
    end
    return fill;
  endfunction

  // the next cycle of phy_rx_data, bit 0 first
  function bit [19:0] next_cycle();
    bit [19:0] data;
    while (bits.size() < 20) send_word(next_word());
    for (int i = 0; i < 20; i++) data[i] = bits.pop_front();
    return data;
  endfunction

endclass
