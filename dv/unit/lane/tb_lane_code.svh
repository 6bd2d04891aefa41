// Reference 8b/10b code from the standard 5b/6b and 3b/4b tables.
class tb_lane_code;

  // CODE TABLES
  // A symbol is held in line order, bit 9 is 'a' and goes first on the line.
  // 5b/6b in abcdei order, indexed by EDCBA, for running disparity negative and positive
  static const
  bit [5:0]
  SIX_NEG[32] = '{
      6'b100111,
      6'b011101,
      6'b101101,
      6'b110001,
      6'b110101,
      6'b101001,
      6'b011001,
      6'b111000,
      6'b111001,
      6'b100101,
      6'b010101,
      6'b110100,
      6'b001101,
      6'b101100,
      6'b011100,
      6'b010111,
      6'b011011,
      6'b100011,
      6'b010011,
      6'b110010,
      6'b001011,
      6'b101010,
      6'b011010,
      6'b111010,
      6'b110011,
      6'b100110,
      6'b010110,
      6'b110110,
      6'b001110,
      6'b101110,
      6'b011110,
      6'b101011
  };
  static const
  bit [5:0]
  SIX_POS[32] = '{
      6'b011000,
      6'b100010,
      6'b010010,
      6'b110001,
      6'b001010,
      6'b101001,
      6'b011001,
      6'b000111,
      6'b000110,
      6'b100101,
      6'b010101,
      6'b110100,
      6'b001101,
      6'b101100,
      6'b011100,
      6'b101000,
      6'b100100,
      6'b100011,
      6'b010011,
      6'b110010,
      6'b001011,
      6'b101010,
      6'b011010,
      6'b000101,
      6'b001100,
      6'b100110,
      6'b010110,
      6'b001001,
      6'b001110,
      6'b010001,
      6'b100001,
      6'b010100
  };

  // 3b/4b in fghj order, indexed by HGF, chosen by the disparity after the 6b block;
  // entry 7 is the primary D.x.P7 form
  static const
  bit [3:0]
  FOUR_NEG[8] = '{4'b1011, 4'b1001, 4'b0101, 4'b1100, 4'b1101, 4'b1010, 4'b0110, 4'b1110};
  static const
  bit [3:0]
  FOUR_POS[8] = '{4'b0100, 4'b1001, 4'b0101, 4'b0011, 4'b0010, 4'b1010, 4'b0110, 4'b0001};
  static const
  bit [3:0]
  K28_FOUR_NEG[8] = '{4'b1011, 4'b0110, 4'b1010, 4'b1100, 4'b1101, 4'b0101, 4'b1001, 4'b0111};

  // DECODE TABLES
  static bit valid[2][1024];
  static bit [8:0] value[2][1024];  // {k, character}
  static bit built;

  static function int ones(bit [9:0] symbol);
    return $countones(symbol);
  endfunction

  static function bit k_legal(bit [7:0] char_value);
    return char_value[4:0] == 5'd28 || char_value == 8'hF7 || char_value == 8'hFB ||
        char_value == 8'hFD || char_value == 8'hFE;
  endfunction

  // rd is 1 for positive running disparity
  static function bit [9:0] encode(bit [7:0] char_value, bit k, ref bit rd);
    bit [4:0] x;
    bit [2:0] y;
    bit [5:0] six;
    bit [3:0] four;
    bit rd6;
    x = char_value[4:0];
    y = char_value[7:5];

    if (k && x == 5'd28) six = rd ? 6'b110000 : 6'b001111;
    else six = rd ? SIX_POS[x] : SIX_NEG[x];
    rd6 = ($countones(six) == 3) ? rd : ($countones(six) > 3);

    if (k && x == 5'd28) begin
      four = rd6 ? FOUR_POS[y] : K28_FOUR_NEG[y];
      if (y == 3'd7) four = rd6 ? 4'b1000 : 4'b0111;
    end else if (k) begin
      four = rd6 ? 4'b1000 : 4'b0111;
    end else if (y == 3'd7 && ((!rd6 && (x == 17 || x == 18 || x == 20)) ||
                               (rd6 && (x == 11 || x == 13 || x == 14)))) begin
      four = rd6 ? 4'b1000 : 4'b0111;
    end else begin
      four = rd6 ? FOUR_POS[y] : FOUR_NEG[y];
    end
    rd = ($countones(four) == 2) ? rd6 : ($countones(four) > 2);
    return {six, four};
  endfunction

  // Fill the decode tables from the encoder and check that no two characters share a
  // symbol at one disparity. Returns the number of collisions.
  static function int build();
    int collisions;
    bit rd;
    bit [9:0] symbol;
    collisions = 0;
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 512; c++) begin
        if (c >= 256 && !k_legal(c[7:0])) continue;
        rd = d[0];
        symbol = encode(c[7:0], c[8], rd);
        if (valid[d][symbol]) collisions++;
        valid[d][symbol] = 1'b1;
        value[d][symbol] = c[8:0];
      end
    end
    built = 1'b1;
    return collisions;
  endfunction

  // Decode at running disparity rd and update rd by the symbol's own balance.
  static function void decode(bit [9:0] symbol, ref bit rd, output bit [7:0] char_value,
                              output bit k, output bit code_err, output bit disp_err);
    int n;
    if (!built) void'(build());
    code_err = 1'b0;
    disp_err = 1'b0;
    if (valid[rd][symbol]) begin
      {k, char_value} = value[rd][symbol];
    end else if (valid[!rd][symbol]) begin
      {k, char_value} = value[!rd][symbol];
      disp_err = 1'b1;
    end else begin
      {k, char_value} = 9'h0;
      code_err = 1'b1;
    end
    n = $countones(symbol);
    if (n > 5) rd = 1'b1;
    else if (n < 5) rd = 1'b0;
  endfunction

  // line order (bit 9 first) to PHY order (bit 0 first) and back
  static function bit [9:0] to_phy(bit [9:0] symbol);
    bit [9:0] r;
    for (int i = 0; i < 10; i++) r[i] = symbol[9-i];
    return r;
  endfunction

endclass
