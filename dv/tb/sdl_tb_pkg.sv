// Testbench types, error reporting, random numbers, packet streams and line coding.
package sdl_tb_pkg;

  // ERROR REPORTING
  int unsigned error_count = 0;

  localparam int unsigned PRINTED_ERRORS = 50;

  function automatic void tb_error(input string message);
    error_count++;
    if (error_count <= PRINTED_ERRORS) $display("[%0d ns] ERROR: %s", $time / 1000, message);
    if (error_count == PRINTED_ERRORS) $display("further errors are counted, not printed");
  endfunction

  function automatic void tb_note(input string message);
    $display("[%0d ns] %s", $time / 1000, message);
  endfunction

  // RANDOM NUMBERS
  // Each model owns a generator seeded from the test seed and its own salt, so a run
  // repeats exactly whatever the process scheduling order is.
  class sdl_tb_rand;
    local longint unsigned state;

    function new(input int unsigned seed, input int unsigned salt);
      state = {seed, salt} ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(input int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % longint'(limit));
    endfunction

    function int unsigned range(input int unsigned low, input int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit percent(input int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  // AIMED ERRORS
  // Word kinds that a test can aim a flip at. The payload kinds take a word number from 1.
  typedef enum int {
    AIM_NONE,
    AIM_SDF,
    AIM_DATA_WORD,
    AIM_DATA_END,
    AIM_SBF,
    AIM_BC_WORD,
    AIM_BC_END,
    AIM_SFCT,
    AIM_FCT_END,
    AIM_SIF,
    AIM_IDLE_END,
    AIM_ACK,
    AIM_NACK,
    AIM_FULL,
    AIM_CC,
    AIM_ALIGN,
    AIM_IDLE
  } sdl_tb_aim_e;

  // PACKETS
  class sdl_tb_packet;
    byte unsigned data[$];
    bit errored;  // tuser on the tlast beat
    bit complete;  // tlast seen
    bit partial;  // source port reset in mid-packet
    bit cut;  // own port reset in mid-packet, no tlast
    bit loss_allowed;
    int unsigned id;  // position in its stream from 1, 0 for a delivered packet
    time first_time;

    function string describe();
      string text;
      text = $sformatf("%0d bytes", data.size());
      if (id != 0) text = $sformatf("#%0d %s", id, text);
      if (errored) text = {text, " errored"};
      if (partial) text = {text, " partial"};
      if (cut) text = {text, " cut"};
      if (data.size() > 0) begin
        text = {text, " ["};
        for (int i = 0; i < data.size() && i < 8; i++) text = {text, $sformatf(" %02x", data[i])};
        text = {text, data.size() > 8 ? " ...]" : " ]"};
      end
      return text;
    endfunction
  endclass

  function automatic bit is_prefix(input sdl_tb_packet short_one, input sdl_tb_packet long_one);
    if (short_one.data.size() > long_one.data.size()) return 0;
    foreach (short_one.data[i]) if (short_one.data[i] != long_one.data[i]) return 0;
    return 1;
  endfunction

  function automatic bit same_bytes(input sdl_tb_packet a, input sdl_tb_packet b);
    return a.data.size() == b.data.size() && is_prefix(a, b);
  endfunction

  // EXPECTED PACKET STREAM OF ONE VC IN ONE DIRECTION
  // Packets enter at their first accepted beat, so a loss window opened by a reset also
  // covers a packet that is still being accepted.
  class sdl_tb_stream;
    string name;
    sdl_tb_packet expected[$];
    int unsigned sent_count;
    int unsigned delivered_count;
    int unsigned truncated_count;
    int unsigned lost_count;

    function new(input string stream_name);
      name = stream_name;
    endfunction

    function void push(input sdl_tb_packet packet);
      sent_count++;
      packet.id = sent_count;
      expected.push_back(packet);
    endfunction

    function void allow_loss();
      foreach (expected[i]) expected[i].loss_allowed = 1;
    endfunction

    // Compare one delivered packet with the head of the stream. A head that may be lost
    // is skipped when it does not explain the delivered packet.
    function void check(input sdl_tb_packet seen);
      sdl_tb_packet head;
      forever begin
        if (expected.size() == 0) begin
          tb_error($sformatf("%s: unexpected packet %s", name, seen.describe()));
          return;
        end
        head = expected[0];
        if (head.complete && !head.partial && !seen.cut && head.errored == seen.errored &&
            same_bytes(
                seen, head
            )) begin
          void'(expected.pop_front());
          delivered_count++;
          return;
        end
        if (head.loss_allowed && (seen.cut || seen.errored) && is_prefix(seen, head)) begin
          void'(expected.pop_front());
          truncated_count++;
          tb_note($sformatf(
                  "%s: packet #%0d truncated by reset to %0d bytes", name, head.id, seen.data.size()
                  ));
          return;
        end
        if (head.loss_allowed) begin
          void'(expected.pop_front());
          lost_count++;
          tb_note($sformatf("%s: packet #%0d lost in reset window", name, head.id));
          continue;
        end
        // resynchronize on a later packet so that one loss is reported once
        for (int i = 1; i < expected.size() && i < 64; i++) begin
          if (expected[i].complete && expected[i].errored == seen.errored && !seen.cut &&
              same_bytes(
                  seen, expected[i]
              )) begin
            tb_error($sformatf("%s: %0d packets missing before %s", name, i, seen.describe()));
            repeat (i + 1) void'(expected.pop_front());
            delivered_count++;
            return;
          end
        end
        tb_error($sformatf("%s: expected %s, seen %s", name, head.describe(), seen.describe()));
        void'(expected.pop_front());
        return;
      end
    endfunction

    function int unsigned required_count();
      int unsigned count = 0;
      foreach (expected[i]) if (!expected[i].loss_allowed) count++;
      return count;
    endfunction

    function void finish();
      while (expected.size() > 0) begin
        if (expected[0].loss_allowed) lost_count++;
        else tb_error($sformatf("%s: never delivered %s", name, expected[0].describe()));
        void'(expected.pop_front());
      end
      $display("%s: sent %0d delivered %0d truncated %0d lost %0d", name, sent_count,
               delivered_count, truncated_count, lost_count);
    endfunction
  endclass

  // BROADCASTS
  class sdl_tb_broadcast;
    logic [6:0] channel;
    logic [63:0] data;
    bit delayed;
    bit loss_allowed;
    int unsigned id;

    function string describe();
      return $sformatf("#%0d channel %0d data %016x", id, channel, data);
    endfunction
  endclass

  class sdl_tb_bc_stream;
    string name;
    sdl_tb_broadcast expected[$];
    int unsigned sent_count;
    int unsigned delivered_count;
    int unsigned delayed_count;
    int unsigned lost_count;

    function new(input string stream_name);
      name = stream_name;
    endfunction

    function void push(input sdl_tb_broadcast item);
      sent_count++;
      item.id = sent_count;
      expected.push_back(item);
    endfunction

    function void allow_loss();
      foreach (expected[i]) expected[i].loss_allowed = 1;
    endfunction

    function void check(input sdl_tb_broadcast seen);
      forever begin
        if (expected.size() == 0) begin
          tb_error($sformatf("%s: unexpected broadcast %s", name, seen.describe()));
          return;
        end
        if (expected[0].channel == seen.channel && expected[0].data == seen.data) begin
          void'(expected.pop_front());
          delivered_count++;
          if (seen.delayed) delayed_count++;
          return;
        end
        if (expected[0].loss_allowed) begin
          void'(expected.pop_front());
          lost_count++;
          continue;
        end
        tb_error($sformatf(
                 "%s: expected broadcast %s, seen %s", name, expected[0].describe(), seen.describe()
                 ));
        void'(expected.pop_front());
        return;
      end
    endfunction

    function int unsigned required_count();
      int unsigned count = 0;
      foreach (expected[i]) if (!expected[i].loss_allowed) count++;
      return count;
    endfunction

    function void finish();
      while (expected.size() > 0) begin
        if (expected[0].loss_allowed) lost_count++;
        else tb_error($sformatf("%s: never delivered broadcast %s", name, expected[0].describe()));
        void'(expected.pop_front());
      end
      $display("%s: sent %0d delivered %0d delayed %0d lost %0d", name, sent_count,
               delivered_count, delayed_count, lost_count);
    endfunction
  endclass

  // 8B/10B LINE CODE
  // Codes are held with the first bit on the line (a) in bit 9, as the code tables are
  // usually printed. On the PHY interface bit 0 of a symbol goes first, so symbols are
  // bit-reversed on the way in.
  typedef struct packed {
    logic valid;
    logic k;
    logic [7:0] value;
  } sdl_tb_char_t;

  function automatic logic [9:0] reverse10(input logic [9:0] symbol);
    logic [9:0] result;
    for (int i = 0; i < 10; i++) result[i] = symbol[9-i];
    return result;
  endfunction

  function automatic int ones_minus_zeros(input logic [9:0] code, input int width);
    int total = 0;
    for (int i = 0; i < width; i++) total += code[i] ? 1 : -1;
    return total;
  endfunction

  function automatic logic [5:0] code6_negative(input int x);
    case (x)
      0: return 6'b100111;
      1: return 6'b011101;
      2: return 6'b101101;
      3: return 6'b110001;
      4: return 6'b110101;
      5: return 6'b101001;
      6: return 6'b011001;
      7: return 6'b111000;
      8: return 6'b111001;
      9: return 6'b100101;
      10: return 6'b010101;
      11: return 6'b110100;
      12: return 6'b001101;
      13: return 6'b101100;
      14: return 6'b011100;
      15: return 6'b010111;
      16: return 6'b011011;
      17: return 6'b100011;
      18: return 6'b010011;
      19: return 6'b110010;
      20: return 6'b001011;
      21: return 6'b101010;
      22: return 6'b011010;
      23: return 6'b111010;
      24: return 6'b110011;
      25: return 6'b100110;
      26: return 6'b010110;
      27: return 6'b110110;
      28: return 6'b001110;
      29: return 6'b101110;
      30: return 6'b011110;
      default: return 6'b101011;
    endcase
  endfunction

  function automatic logic [3:0] code4(input int y, input bit positive);
    case (y)
      0: return positive ? 4'b0100 : 4'b1011;
      1: return 4'b1001;
      2: return 4'b0101;
      3: return positive ? 4'b0011 : 4'b1100;
      4: return positive ? 4'b0010 : 4'b1101;
      5: return 4'b1010;
      6: return 4'b0110;
      default: return positive ? 4'b0001 : 4'b1110;
    endcase
  endfunction

  // D character at the given running disparity, returned in line order (a in bit 9)
  function automatic logic [9:0] encode_data(input logic [7:0] value, input bit positive);
    int x;
    int y;
    logic [5:0] six;
    logic [3:0] four;
    bit middle_positive;
    x   = int'(value[4:0]);
    y   = int'(value[7:5]);
    six = code6_negative(x);
    if (positive) begin
      if (x == 7) six = 6'b000111;
      else if (ones_minus_zeros({4'b0, six}, 6) != 0) six = ~six;
    end
    middle_positive = positive;
    if (ones_minus_zeros({4'b0, six}, 6) != 0) middle_positive = !positive;
    if (y == 7 && ((!middle_positive && (x == 17 || x == 18 || x == 20)) ||
                   (middle_positive && (x == 11 || x == 13 || x == 14)))) begin
      four = middle_positive ? 4'b1000 : 4'b0111;
    end else begin
      four = code4(y, middle_positive);
    end
    return {six, four};
  endfunction

  // the twelve K characters at negative running disparity; the positive forms are inverted
  function automatic logic [9:0] encode_control(input int index, output logic [7:0] value);
    case (index)
      0: begin
        value = 8'h1C;
        return 10'b001111_0100;
      end
      1: begin
        value = 8'h3C;
        return 10'b001111_1001;
      end
      2: begin
        value = 8'h5C;
        return 10'b001111_0101;
      end
      3: begin
        value = 8'h7C;
        return 10'b001111_0011;
      end
      4: begin
        value = 8'h9C;
        return 10'b001111_0010;
      end
      5: begin
        value = 8'hBC;
        return 10'b001111_1010;
      end
      6: begin
        value = 8'hDC;
        return 10'b001111_0110;
      end
      7: begin
        value = 8'hFC;
        return 10'b001111_1000;
      end
      8: begin
        value = 8'hF7;
        return 10'b111010_1000;
      end
      9: begin
        value = 8'hFB;
        return 10'b110110_1000;
      end
      10: begin
        value = 8'hFD;
        return 10'b101110_1000;
      end
      default: begin
        value = 8'hFE;
        return 10'b011110_1000;
      end
    endcase
  endfunction

  // Any character at the given running disparity, in line order, below the disparity after it.
  // An unknown K value gives zero code.
  function automatic logic [10:0] encode_symbol(input sdl_tb_char_t c, input bit positive);
    logic [9:0] code;
    logic [7:0] value;
    int balance;
    bit positive_after;
    code = '0;
    if (c.k) begin
      for (int i = 0; i < 12; i++) begin
        logic [9:0] candidate;
        candidate = encode_control(i, value);
        if (value == c.value) code = positive ? ~candidate : candidate;
      end
    end else begin
      code = encode_data(c.value, positive);
    end
    balance = ones_minus_zeros(code, 10);
    positive_after = balance > 0 ? 1'b1 : balance < 0 ? 1'b0 : positive;
    return {positive_after, code};
  endfunction

  class sdl_tb_line_code;
    sdl_tb_char_t table_negative[1024];
    sdl_tb_char_t table_positive[1024];

    function new();
      logic [9:0] code;
      logic [7:0] value;
      foreach (table_negative[i]) begin
        table_negative[i] = '0;
        table_positive[i] = '0;
      end
      for (int v = 0; v < 256; v++) begin
        code = encode_data(8'(v), 0);
        table_negative[code] = '{valid: 1'b1, k: 1'b0, value: 8'(v)};
        code = encode_data(8'(v), 1);
        table_positive[code] = '{valid: 1'b1, k: 1'b0, value: 8'(v)};
      end
      for (int i = 0; i < 12; i++) begin
        code = encode_control(i, value);
        table_negative[code] = '{valid: 1'b1, k: 1'b1, value: value};
        table_positive[~code] = '{valid: 1'b1, k: 1'b1, value: value};
      end
    endfunction

    // RUNNING DISPARITY
    bit disparity_known = 0;
    bit disparity_positive = 0;

    function void lose_disparity();
      disparity_known = 0;
    endfunction

    // Decode one symbol as it appears on the PHY bus. A symbol that is valid only at the
    // other running disparity is a disparity error, and the disparity is taken from it.
    function sdl_tb_char_t decode(input logic [9:0] symbol, output bit disparity_error);
      logic [9:0] code;
      sdl_tb_char_t negative_form;
      sdl_tb_char_t positive_form;
      sdl_tb_char_t result;
      int balance;
      code = reverse10(symbol);
      negative_form = table_negative[code];
      positive_form = table_positive[code];
      disparity_error = 0;
      if (!disparity_known) begin
        result = negative_form.valid ? negative_form : positive_form;
      end else if (disparity_positive) begin
        result = positive_form;
        if (!positive_form.valid && negative_form.valid) begin
          disparity_error = 1;
          result = negative_form;
        end
      end else begin
        result = negative_form;
        if (!negative_form.valid && positive_form.valid) begin
          disparity_error = 1;
          result = positive_form;
        end
      end
      balance = ones_minus_zeros(code, 10);
      if (result.valid) begin
        if (balance > 0) disparity_positive = 1;
        else if (balance < 0) disparity_positive = 0;
        else if (!disparity_known) disparity_positive = !negative_form.valid;
        disparity_known = 1;
      end
      return result;
    endfunction
  endclass

  // CRC
  function automatic logic [15:0] frame_crc_bits(input logic [15:0] crc, input logic [35:0] bits,
                                                 input int count);
    logic [15:0] state;
    logic feedback;
    state = crc;
    for (int i = count - 1; i >= 0; i--) begin
      feedback = state[15] ^ bits[i];
      state = {state[14:0], 1'b0};
      if (feedback) state = state ^ 16'h1021;
    end
    return state;
  endfunction

  function automatic logic [7:0] word_crc8(input logic [15:0] bits);
    logic [7:0] state;
    logic feedback;
    state = 8'hFF;
    for (int i = 15; i >= 0; i--) begin
      feedback = state[7] ^ bits[i];
      state = {state[6:0], 1'b0};
      if (feedback) state = state ^ 8'h07;
    end
    return state;
  endfunction

endpackage
