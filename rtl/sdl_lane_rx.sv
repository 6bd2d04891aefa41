// Lane receive front end on rx_clk: polarity, comma alignment, decode and word assembly.
module sdl_lane_rx
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
(
    input  logic                           rx_clk,
    input  logic                           rx_rst_n,
    input  logic                           enable,       // synchronized to rx_clk
    input  logic                           invert,       // synchronized to rx_clk
    input  logic               [PHY_W-1:0] phy_rx_data,
    output logic                           wr_valid,
    output sdl_lane_rx_entry_t             wr_entry
);

  localparam int unsigned HIST_W = 2 * PHY_W;
  localparam int unsigned OFFSET_W = $clog2(PHY_W);
  localparam int unsigned HIST_IDX_W = $clog2(HIST_W);
  localparam int unsigned CAND_W = $clog2(REALIGN_COMMAS);

  // INPUT REGISTERS
  logic [PHY_W-1:0] in_q;
  logic [PHY_W-1:0] in_prev;
  logic [PHY_W-1:0] in_prev2;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      in_q     <= '0;
      in_prev  <= '0;
      in_prev2 <= '0;
    end else begin
      in_q     <= phy_rx_data ^ {PHY_W{invert}};
      in_prev  <= in_q;
      in_prev2 <= in_prev;
    end
  end

  // COMMA SEARCH
  // The window holds the last two cycles, older bits low, so a symbol may start at any of
  // the PHY_W offsets and still leave a whole 20-bit pair above it.
  logic [HIST_W-1:0] hist;
  logic [PHY_W-1:0] comma_at;
  logic hit_any;
  logic [OFFSET_W-1:0] hit_offset;

  assign hist = {in_q, in_prev};

  always_comb begin
    for (int o = 0; o < PHY_W; o++) begin
      comma_at[o] = (hist[o+:SYMBOL_W] == K28_7_SYMBOL) || (hist[o+:SYMBOL_W] == ~K28_7_SYMBOL);
    end
  end

  always_comb begin
    hit_any = |comma_at;
    hit_offset = '0;
    for (int o = PHY_W - 1; o >= 0; o--) begin
      if (comma_at[o]) begin
        hit_offset = OFFSET_W'(o);
      end
    end
  end

  // ALIGNMENT
  // Lock on the first comma. Once locked, move only after REALIGN_COMMAS commas at one new
  // position with no comma at the locked position between them, so a false comma made by
  // a bit error is ignored. half_q is high when the window holds characters 2 and 3.
  logic locked_q;
  logic [OFFSET_W-1:0] offset_q;
  logic half_q;
  logic [OFFSET_W-1:0] cand_offset_q;
  logic cand_half_q;
  logic [CAND_W-1:0] cand_count_q;
  logic adopted_q;
  logic expected;
  logic cand_match;
  logic adopt;

  assign expected = locked_q && comma_at[offset_q] && !half_q;
  assign cand_match = (cand_count_q != '0) && (cand_offset_q == hit_offset) && !cand_half_q;
  assign adopt = enable && hit_any && !expected &&
      (!locked_q || (cand_match && cand_count_q == CAND_W'(REALIGN_COMMAS - 1)));

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      locked_q      <= 1'b0;
      offset_q      <= '0;
      half_q        <= 1'b0;
      cand_offset_q <= '0;
      cand_half_q   <= 1'b0;
      cand_count_q  <= '0;
      adopted_q     <= 1'b0;
    end else begin
      half_q      <= ~half_q;
      cand_half_q <= ~cand_half_q;
      adopted_q   <= adopt;
      if (!enable) begin
        locked_q     <= 1'b0;
        cand_count_q <= '0;
      end else if (adopt) begin
        locked_q     <= 1'b1;
        offset_q     <= hit_offset;
        half_q       <= 1'b1;
        cand_count_q <= '0;
      end else if (expected) begin
        cand_count_q <= '0;
      end else if (hit_any && locked_q) begin
        if (cand_match) begin
          cand_count_q <= cand_count_q + 1'b1;
        end else begin
          cand_offset_q <= hit_offset;
          cand_half_q   <= 1'b1;
          cand_count_q  <= CAND_W'(1);
        end
      end
    end
  end

  // DISPARITY SEED
  // The decoder starts a new alignment with the disparity after the comma word's type
  // character. The comma form gives the disparity before it, and the type character
  // changes it only if unbalanced. This is taken a cycle after the alignment moved, from
  // the window as it was, to keep the comma search short.
  logic [HIST_W-1:0] hist_last;
  logic [SYMBOL_W-1:0] type_symbol;
  logic [$clog2(SYMBOL_W+1)-1:0] type_ones;
  logic seed;

  assign hist_last = {in_prev, in_prev2};
  assign type_symbol = hist_last[(HIST_IDX_W'(offset_q)+HIST_IDX_W'(SYMBOL_W))+:SYMBOL_W];
  assign type_ones = $countones(type_symbol);
  assign seed = (32'(type_ones) > SYMBOL_W / 2) ? 1'b1 :
      (32'(type_ones) < SYMBOL_W / 2) ? 1'b0 : hist_last[HIST_IDX_W'(offset_q)];

  // ALIGNED PAIR
  logic [PHY_W-1:0] pair_q;
  logic pair_valid_q;
  logic pair_half_q;
  logic pair_new_q;  // first pair after a new alignment
  logic pair_seed_q;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      pair_q       <= '0;
      pair_valid_q <= 1'b0;
      pair_half_q  <= 1'b0;
      pair_new_q   <= 1'b0;
      pair_seed_q  <= 1'b0;
    end else begin
      pair_q       <= hist[HIST_IDX_W'(offset_q)+:PHY_W];
      pair_valid_q <= enable && locked_q;
      pair_half_q  <= half_q;
      pair_new_q   <= adopted_q;
      pair_seed_q  <= seed;
    end
  end

  // DECODE
  logic rd_q;
  logic rd_first;
  logic rd_mid;
  logic rd_last;
  logic [7:0] char_first;
  logic [7:0] char_second;
  logic k_first;
  logic k_second;
  logic code_err_first;
  logic code_err_second;
  logic disp_err_first;
  logic disp_err_second;
  logic [7:0] inv_char;
  logic inv_k;
  logic inv_code_err;
  logic inv_disp_err_unused;
  logic inv_rd_unused;
  logic [SYMBOL_W-1:0] inv_symbol;

  assign rd_first = pair_new_q ? pair_seed_q : rd_q;

  sdl_dec8b10b u_dec_first (
      .code    (pair_q[SYMBOL_W-1:0]),
      .rd_in   (rd_first),
      .data    (char_first),
      .k       (k_first),
      .code_err(code_err_first),
      .disp_err(disp_err_first),
      .rd_out  (rd_mid)
  );

  sdl_dec8b10b u_dec_second (
      .code    (pair_q[PHY_W-1:SYMBOL_W]),
      .rd_in   (rd_mid),
      .data    (char_second),
      .k       (k_second),
      .code_err(code_err_second),
      .disp_err(disp_err_second),
      .rd_out  (rd_last)
  );

  // A type character read with every bit complemented, for receive polarity detection.
  assign inv_symbol = ~pair_q[PHY_W-1:SYMBOL_W];

  sdl_dec8b10b u_dec_inverted (
      .code    (inv_symbol),
      .rd_in   (1'b0),
      .data    (inv_char),
      .k       (inv_k),
      .code_err(inv_code_err),
      .disp_err(inv_disp_err_unused),
      .rd_out  (inv_rd_unused)
  );

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      rd_q <= 1'b0;
    end else if (pair_valid_q) begin
      rd_q <= rd_last;
    end
  end

  // WORD ASSEMBLY
  // Characters 0 and 1 wait here for characters 2 and 3. A word is written only when both
  // halves were taken at the same alignment.
  logic [15:0] low_data_q;
  logic [1:0] low_k_q;
  logic low_code_err_q;
  logic low_disp_err_q;
  logic low_inv_q;
  logic low_ok_q;
  logic comma_first;
  logic inv_type;

  assign comma_first = k_first && (char_first == K28_7) && !code_err_first;
  assign inv_type = !inv_k && !inv_code_err &&
      (inv_char == CW_CHAR_INIT1 || inv_char == CW_CHAR_INIT2);

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      low_data_q     <= '0;
      low_k_q        <= '0;
      low_code_err_q <= 1'b0;
      low_disp_err_q <= 1'b0;
      low_inv_q      <= 1'b0;
      low_ok_q       <= 1'b0;
    end else if (!pair_valid_q || pair_new_q) begin
      low_ok_q <= 1'b0;
    end else if (!pair_half_q) begin
      low_data_q     <= {char_second, char_first};
      low_k_q        <= {k_second, k_first};
      low_code_err_q <= code_err_first || code_err_second;
      low_disp_err_q <= disp_err_first || disp_err_second;
      low_inv_q      <= comma_first && inv_type;
      low_ok_q       <= 1'b1;
    end
  end

  always_comb begin
    wr_valid = pair_valid_q && pair_half_q && !pair_new_q && low_ok_q;
    wr_entry.word.data = {char_second, char_first, low_data_q};
    wr_entry.word.k = {k_second, k_first, low_k_q};
    wr_entry.code_err = low_code_err_q || code_err_first || code_err_second;
    wr_entry.disp_err = low_disp_err_q || disp_err_first || disp_err_second;
    wr_entry.inv_init = low_inv_q;
    wr_entry.cc = (wr_entry.word == cw_word(CW_CC, 16'h0000)) && !wr_entry.code_err &&
        !wr_entry.disp_err;
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_offset_range :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) 32'(offset_q) < PHY_W)
  else $error("sdl_lane_rx: alignment offset out of range");

  a_candidate_count :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) 32'(cand_count_q) < REALIGN_COMMAS)
  else $error("sdl_lane_rx: candidate count past the realignment threshold");

  a_word_rate :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) wr_valid |=> !wr_valid)
  else $error("sdl_lane_rx: two words in a row");

  a_write_needs_lock :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) wr_valid |-> $past(locked_q))
  else $error("sdl_lane_rx: word written without alignment");
`endif
`endif

endmodule
