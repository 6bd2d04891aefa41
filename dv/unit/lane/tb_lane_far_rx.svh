// Far-end receiver that decodes phy_tx_data and rebuilds the lane's words.
class tb_lane_far_rx;

  bit                       rd;
  bit                       phase;  // 1 when the next cycle holds characters 2 and 3
  bit                 [7:0] chars                                                    [4];
  bit                       kflags                                                   [4];
  bit                       word_err;
  int unsigned              symbol_errors;
  int unsigned              words;
  sdl_pkg::sdl_word_t       received                                                 [$];

  function new();
    reset();
  endfunction

  function void reset();
    rd = 1'b0;
    phase = 1'b0;
    word_err = 1'b0;
    symbol_errors = 0;
    words = 0;
    received.delete();
  endfunction

  // Returns 1 when the cycle ends a word; err reports a code or disparity error in it.
  function bit take(bit [19:0] data, bit en, output bit err);
    bit [7:0] c;
    bit k, ce, de;
    err = 1'b0;
    if (!en) begin
      phase = 1'b0;
      return 1'b0;
    end
    for (int s = 0; s < 2; s++) begin
      tb_lane_code::decode(tb_lane_code::to_phy(data[10*s+:10]), rd, c, k, ce, de);
      if (ce || de) begin
        word_err = 1'b1;
        symbol_errors++;
      end
      chars[2*phase+s]  = c;
      kflags[2*phase+s] = k;
    end
    if (!phase) begin
      phase = 1'b1;
      return 1'b0;
    end
    phase = 1'b0;
    begin
      sdl_pkg::sdl_word_t w;
      for (int i = 0; i < 4; i++) begin
        w.data[8*i+:8] = chars[i];
        w.k[i] = kflags[i];
      end
      received.push_back(w);
    end
    err = word_err;
    word_err = 1'b0;
    words++;
    return 1'b1;
  endfunction

endclass
