// 8b/10b decoder for one symbol with code and disparity checks.
module sdl_dec8b10b
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
(
    input  logic [SYMBOL_W-1:0] code,      // bit 0 (a) was received first
    input  logic                rd_in,     // 1 for positive running disparity
    output logic [         7:0] data,
    output logic                k,
    output logic                code_err,  // not a code at either disparity
    output logic                disp_err,  // a code only at the other disparity
    output logic                rd_out
);

  localparam int unsigned XS = 32;
  localparam int unsigned YS = 8;
  localparam int unsigned ONES_W = $clog2(SYMBOL_W + 1);

  // Every sub-block is compared against the table at both disparities in parallel, so the
  // depth is a compare and an OR tree rather than a decode followed by a re-encode.
  logic [SYMBOL_W-1:0] form;  // a in the most significant bit
  logic [5:0] six;
  logic [3:0] four;

  always_comb begin
    for (int i = 0; i < SYMBOL_W; i++) begin
      form[i] = code[SYMBOL_W-1-i];
    end
  end

  assign six  = form[9:4];
  assign four = form[3:0];

  // 6B SUB-BLOCK
  logic [XS-1:0] six_hit_minus;
  logic [XS-1:0] six_hit_plus;
  logic [XS-1:0] six_hit;
  logic k28_minus;
  logic k28_plus;
  logic [4:0] x;
  logic [2:0] six_ones;
  logic six_rd_minus;  // disparity after the 6b block, for rd_in low
  logic six_rd_plus;

  always_comb begin
    for (int i = 0; i < XS; i++) begin
      six_hit_minus[i] = six == six_minus(5'(i));
      six_hit_plus[i]  = six == (six_flips(5'(i)) ? ~six_minus(5'(i)) : six_minus(5'(i)));
    end
    six_hit = six_hit_minus | six_hit_plus;
    k28_minus = six == SIX_K28;
    k28_plus = six == ~SIX_K28;

    x = 5'd0;
    for (int i = 0; i < XS; i++) begin
      if (six_hit[i]) begin
        x = x | 5'(i);
      end
    end
    if (k28_minus || k28_plus) begin
      x = 5'd28;
    end
  end

  assign six_ones = 3'($countones(six));
  assign six_rd_minus = six_ones > 3'd3;
  assign six_rd_plus = six_ones >= 3'd3;

  // 4B SUB-BLOCK
  logic [YS-1:0] four_hit_minus;
  logic [YS-1:0] four_hit_plus;
  logic [YS-1:0] k28_hit_minus;
  logic [YS-1:0] k28_hit_plus;
  logic a7_minus;
  logic a7_plus;
  logic alt_x_minus;  // x that takes the alternate D.x.7 after a negative 6b block
  logic alt_x_plus;
  logic kx7_minus;
  logic kx7_plus;
  logic [2:0] y_data;
  logic [2:0] y_k28;

  always_comb begin
    for (int i = 0; i < YS; i++) begin
      four_hit_minus[i] = four == four_minus(3'(i));
      four_hit_plus[i]  = four == (four_flips(3'(i)) ? ~four_minus(3'(i)) : four_minus(3'(i)));
      k28_hit_minus[i]  = four == k28_four_minus(3'(i));
      k28_hit_plus[i]   = four == ~k28_four_minus(3'(i));
    end
    a7_minus = four == FOUR_A7;
    a7_plus = four == ~FOUR_A7;
    alt_x_minus = six_hit[17] || six_hit[18] || six_hit[20];
    alt_x_plus = six_hit[11] || six_hit[13] || six_hit[14];
    kx7_minus = (six_hit_minus[23] || six_hit_minus[27] || six_hit_minus[29] ||
                 six_hit_minus[30]) && four == FOUR_KX7;
    kx7_plus = (six_hit_plus[23] || six_hit_plus[27] || six_hit_plus[29] ||
                six_hit_plus[30]) && four == ~FOUR_KX7;

    y_data = 3'd0;
    y_k28 = 3'd0;
    for (int i = 0; i < YS; i++) begin
      if (four_hit_minus[i] || four_hit_plus[i]) begin
        y_data = y_data | 3'(i);
      end
      if ((k28_minus && k28_hit_minus[i]) || (k28_plus && k28_hit_plus[i])) begin
        y_k28 = y_k28 | 3'(i);
      end
    end
    if (a7_minus || a7_plus) begin
      y_data = 3'd7;
    end
  end

  // VALIDITY AT EACH DISPARITY
  logic four_ok_after_minus;  // D 4b block valid after a negative 6b block
  logic four_ok_after_plus;
  logic d_ok_minus;
  logic d_ok_plus;
  logic k_ok_minus;
  logic k_ok_plus;
  logic ok_minus;
  logic ok_plus;

  assign four_ok_after_minus = (|four_hit_minus[YS-2:0]) ||
      (four_hit_minus[YS-1] && !alt_x_minus) || (a7_minus && alt_x_minus);
  assign four_ok_after_plus = (|four_hit_plus[YS-2:0]) ||
      (four_hit_plus[YS-1] && !alt_x_plus) || (a7_plus && alt_x_plus);

  assign d_ok_minus = (|six_hit_minus) && (six_rd_minus ? four_ok_after_plus : four_ok_after_minus);
  assign d_ok_plus = (|six_hit_plus) && (six_rd_plus ? four_ok_after_plus : four_ok_after_minus);
  assign k_ok_minus = (k28_minus && (|k28_hit_minus)) || kx7_minus;
  assign k_ok_plus = (k28_plus && (|k28_hit_plus)) || kx7_plus;
  assign ok_minus = d_ok_minus || k_ok_minus;
  assign ok_plus = d_ok_plus || k_ok_plus;

  assign k = k28_minus || k28_plus || kx7_minus || kx7_plus;
  assign data = {(k28_minus || k28_plus) ? y_k28 : y_data, x};
  assign code_err = !ok_minus && !ok_plus;
  assign disp_err = !code_err && (rd_in ? !ok_plus : !ok_minus);

  // RUNNING DISPARITY
  logic [ONES_W-1:0] ones;

  assign ones   = ONES_W'($countones(code));
  assign rd_out = (32'(ones) > SYMBOL_W / 2) ? 1'b1 : (32'(ones) < SYMBOL_W / 2) ? 1'b0 : rd_in;

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  always_comb begin
    if (!$isunknown(code)) begin
      a_one_x :
      assert ($onehot0(six_hit) || k28_minus || k28_plus)
      else $error("sdl_dec8b10b: 6b block matches two characters");

      a_one_y :
      assert ($onehot0(four_hit_minus | four_hit_plus))
      else $error("sdl_dec8b10b: 4b block matches two characters");
    end
  end
`endif
`endif

endmodule
