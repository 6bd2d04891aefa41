// 8b/10b encoder for one character with running disparity.
module sdl_enc8b10b
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
(
    input  logic [         7:0] data,
    input  logic                k,
    input  logic                rd_in,  // 1 for positive running disparity
    output logic [SYMBOL_W-1:0] code,   // bit 0 (a) is sent first
    output logic                rd_out
);

  logic [4:0] x;
  logic [2:0] y;
  logic [5:0] six_m;
  logic [5:0] six;
  logic [3:0] four_m;
  logic [3:0] four;
  logic [SYMBOL_W-1:0] k_minus;
  logic [SYMBOL_W-1:0] form;  // a in the most significant bit
  logic rd_mid;
  logic use_a7;

  assign x = data[4:0];
  assign y = data[7:5];

  // CHARACTER FORM
  // K characters are sent as their negative form or its complement.
  always_comb begin
    six_m = six_minus(x);
    six = (rd_in && six_flips(x)) ? ~six_m : six_m;
    rd_mid = ($countones(six_m) != 3) ? ~rd_in : rd_in;

    use_a7 = (y == 3'd7) &&
        ((!rd_mid && (x == 5'd17 || x == 5'd18 || x == 5'd20)) ||
         (rd_mid && (x == 5'd11 || x == 5'd13 || x == 5'd14)));
    four_m = use_a7 ? FOUR_A7 : four_minus(y);
    four = (rd_mid && four_flips(y)) ? ~four_m : four_m;

    if (x == 5'd28) begin
      k_minus = {SIX_K28, k28_four_minus(y)};
    end else begin
      k_minus = {six_m, FOUR_KX7};
    end

    if (k) begin
      form   = rd_in ? ~k_minus : k_minus;
      rd_out = ($countones(k_minus) == SYMBOL_W / 2) ? rd_in : ~rd_in;
    end else begin
      form   = {six, four};
      rd_out = ($countones(four_m) != 2) ? ~rd_mid : rd_mid;
    end
  end

  // LINE ORDER
  always_comb begin
    for (int i = 0; i < SYMBOL_W; i++) begin
      code[i] = form[SYMBOL_W-1-i];
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  // Every symbol is balanced or off by two, in the direction that restores disparity.
  // Only the twelve K characters have codes, so other K inputs are not checked.
  function automatic logic known_k(input logic [7:0] value);
    return value[4:0] == 5'd28 || (value[7:5] == 3'd7 && value[4:0] inside {5'd23, 5'd27, 5'd29, 5'd30});
  endfunction

  always_comb begin
    if (!$isunknown({data, k, rd_in}) && (!k || known_k(data))) begin
      a_symbol_disparity :
      assert ($countones(
          code
      ) == SYMBOL_W / 2 || ($countones(
          code
      ) == SYMBOL_W / 2 + 1 && !rd_in && rd_out) || ($countones(
          code
      ) == SYMBOL_W / 2 - 1 && rd_in && !rd_out))
      else $error("sdl_enc8b10b: symbol breaks running disparity");
    end
  end
`endif
`endif

endmodule
