// Lane transmitter: word selection and 8b/10b encoding, two characters per cycle.
module sdl_lane_tx
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
#(
    parameter int unsigned LANE_INDEX = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  sdl_lane_state_e             state,
    input  logic                        tx_strobe,
    input  sdl_word_t                   tx_word,
    input  logic                        dll_fresh,
    output logic                        word_load,    // a word was taken this cycle
    output logic            [PHY_W-1:0] phy_tx_data,
    output logic                        phy_tx_en
);

  // WORD SELECTION
  sdl_init_param_t init_param;
  sdl_word_t next_word;
  logic next_en;

  always_comb begin
    init_param = '0;
    init_param.lane = LANE_W'(LANE_INDEX);
    init_param.dll_fresh = (state == LS_CONNECTED) && dll_fresh;
    next_en = 1'b1;
    case (state)
      LS_STARTED, LS_INVERT_RX_POLARITY: next_word = cw_word(CW_INIT1, 16'(init_param));
      LS_CONNECTING: next_word = cw_word(CW_INIT2, 16'(init_param));
      LS_CONNECTED: next_word = cw_word(CW_INIT3, 16'(init_param));
      LS_ACTIVE: next_word = tx_strobe ? tx_word : cw_word(CW_IDLE, 16'h0000);
      LS_PREPARE_STANDBY: next_word = cw_word(CW_STANDBY, 16'h0000);
      LS_LOSS_OF_SIGNAL: next_word = cw_word(CW_LOS, 16'h0000);
      default: begin
        next_word = cw_word(CW_IDLE, 16'h0000);
        next_en   = 1'b0;
      end
    endcase
  end

  // WORD REGISTER
  // Words start on tx_strobe, so every lane sends the same word slot in the same cycle.
  // Without a strobe the lane keeps its own two-cycle rhythm.
  sdl_word_t word_q;
  logic en_q;
  logic half_q;  // characters 2 and 3 are encoded this cycle

  assign word_load = tx_strobe || half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      en_q   <= 1'b0;
      half_q <= 1'b1;
    end else if (word_load) begin
      word_q <= next_word;
      en_q   <= next_en;
      half_q <= 1'b0;
    end else begin
      half_q <= 1'b1;
    end
  end

  // ENCODE
  logic [7:0] char_first;
  logic [7:0] char_second;
  logic k_first;
  logic k_second;
  logic rd_q;
  logic rd_mid;
  logic rd_last;
  logic [SYMBOL_W-1:0] code_first;
  logic [SYMBOL_W-1:0] code_second;

  assign char_first = half_q ? word_q.data[23:16] : word_q.data[7:0];
  assign char_second = half_q ? word_q.data[31:24] : word_q.data[15:8];
  assign k_first = half_q ? word_q.k[2] : word_q.k[0];
  assign k_second = half_q ? word_q.k[3] : word_q.k[1];

  sdl_enc8b10b u_enc_first (
      .data  (char_first),
      .k     (k_first),
      .rd_in (rd_q),
      .code  (code_first),
      .rd_out(rd_mid)
  );

  sdl_enc8b10b u_enc_second (
      .data  (char_second),
      .k     (k_second),
      .rd_in (rd_mid),
      .code  (code_second),
      .rd_out(rd_last)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q        <= 1'b0;
      phy_tx_data <= '0;
      phy_tx_en   <= 1'b0;
    end else begin
      phy_tx_en <= en_q;
      if (en_q) begin
        rd_q        <= rd_last;
        phy_tx_data <= {code_second, code_first};
      end else begin
        phy_tx_data <= '0;
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_strobe_rhythm :
  assert property (@(posedge clk) disable iff (!rst_n) tx_strobe |=> !tx_strobe)
  else $error("sdl_lane_tx: tx_strobe in two cycles in a row");

  a_active_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_load && state == LS_ACTIVE |-> tx_strobe)
  else $error("sdl_lane_tx: Active word slot without tx_strobe");

  for (genvar c = 0; c < 4; c++) begin : g_k_legal
    a_k_char_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        word_load && next_en && next_word.k[c] |->
        next_word.data[8*c+:5] == 5'd28 ||
        next_word.data[8*c+:8] inside {8'hF7, 8'hFB, 8'hFD, 8'hFE})
    else $error("sdl_lane_tx: K character outside the code table");
  end

  a_en_on_word_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(phy_tx_en) |-> $past(!half_q))
  else $error("sdl_lane_tx: transmitter switched inside a word");
`endif
`endif

endmodule
