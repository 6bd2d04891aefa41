// One serial lane: encoder, receive front end, elastic buffer and initialization.
module sdl_lane
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
#(
    parameter sdl_cfg_t    CFG        = SDL_CFG_LARGE,
    parameter int unsigned LANE_INDEX = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       rx_clk,
    input  logic                       rx_rst_n,
    output logic           [PHY_W-1:0] phy_tx_data,
    output logic                       phy_tx_en,
    input  logic           [PHY_W-1:0] phy_rx_data,
    output logic                       phy_rx_en,
    input  logic                       phy_rx_los,
    input  sdl_lane_ctrl_t             ctrl,
    input  logic                       tx_strobe,
    input  sdl_word_t                  tx_word,
    input  logic                       dll_fresh,
    output sdl_word_t                  rx_word,
    output logic                       rx_valid,
    output logic                       rx_err,
    output sdl_lane_stat_t             stat
);

  if (LANE_INDEX >= CFG.num_lanes) begin : g_bad_lane
    $error("sdl_lane: LANE_INDEX beyond CFG.num_lanes");
  end

  // STATE MACHINE
  sdl_lane_state_e state;
  logic rx_enable;
  logic rx_inverted;
  logic active_next;
  logic los;
  logic eb_seen;
  logic eb_valid;
  logic eb_deliver;
  logic eb_err;
  sdl_lane_rx_entry_t eb_entry;
  logic tx_load;

  sdl_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_los_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (phy_rx_los),
      .q    (los)
  );

  sdl_lane_fsm u_fsm (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl              (ctrl),
      .los               (los),
      .word_seen         (eb_seen),
      .word_valid        (eb_valid),
      .word_entry        (eb_entry),
      .tx_load           (tx_load),
      .state             (state),
      .rx_enable         (rx_enable),
      .rx_inverted       (rx_inverted),
      .active_next       (active_next),
      .far_active        (stat.far_active),
      .far_dll_fresh     (stat.far_dll_fresh),
      .bucket            (stat.bucket),
      .ev_code_err       (stat.ev_code_err),
      .ev_disp_err       (stat.ev_disp_err),
      .ev_bucket_overflow(stat.ev_bucket_overflow),
      .ev_los            (stat.ev_los)
  );

  assign stat.state = state;
  assign stat.rx_inverted = rx_inverted;
  assign phy_rx_en = rx_enable;

  // TRANSMIT
  sdl_lane_tx #(
      .LANE_INDEX(LANE_INDEX)
  ) u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .state      (state),
      .tx_strobe  (tx_strobe),
      .tx_word    (tx_word),
      .dll_fresh  (dll_fresh),
      .word_load  (tx_load),
      .phy_tx_data(phy_tx_data),
      .phy_tx_en  (phy_tx_en)
  );

  // RECEIVE FRONT END
  logic [1:0] rx_ctrl_core;
  logic [1:0] rx_ctrl_rx;
  logic rx_enable_rx;
  logic rx_invert_rx;
  logic wr_valid;
  sdl_lane_rx_entry_t wr_entry;

  assign rx_ctrl_core = {rx_enable, rx_inverted};
  assign rx_enable_rx = rx_ctrl_rx[1];
  assign rx_invert_rx = rx_ctrl_rx[0];

  sdl_sync #(
      .WIDTH(2)
  ) u_rx_ctrl_sync (
      .clk  (rx_clk),
      .rst_n(rx_rst_n),
      .d    (rx_ctrl_core),
      .q    (rx_ctrl_rx)
  );

  sdl_lane_rx u_rx (
      .rx_clk     (rx_clk),
      .rx_rst_n   (rx_rst_n),
      .enable     (rx_enable_rx),
      .invert     (rx_invert_rx),
      .phy_rx_data(phy_rx_data),
      .wr_valid   (wr_valid),
      .wr_entry   (wr_entry)
  );

  // ELASTIC BUFFER
  // The receive reset reaches the read side through a synchronizer on clk, so the read side
  // is cleared and released at clk edges only. An asynchronous clear there would leave the
  // clk registers that load from it, which rst_n alone resets, with a mix of old and new bits.
  // Delivery follows the state of the cycle in which the word is shown.
  logic rx_rst_n_core;
  logic eb_rd_rst_n;

  sdl_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rx_rst_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_rst_n),
      .q    (rx_rst_n_core)
  );

  sdl_reset_sync u_eb_reset_sync (
      .clk       (clk),
      .rst_n     (rx_rst_n_core),
      .rst_n_sync(eb_rd_rst_n)
  );

  sdl_lane_eb u_eb (
      .wr_clk    (rx_clk),
      .wr_rst_n  (rx_rst_n),
      .wr_valid  (wr_valid),
      .wr_entry  (wr_entry),
      .rd_clk    (clk),
      .rd_rst_n  (eb_rd_rst_n),
      .deliver   (active_next),
      .rd_seen   (eb_seen),
      .rd_valid  (eb_valid),
      .rd_deliver(eb_deliver),
      .rd_err    (eb_err),
      .rd_entry  (eb_entry)
  );

  assign rx_word  = eb_entry.word;
  assign rx_valid = eb_deliver;
  assign rx_err   = eb_err;

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_rx_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> state == LS_ACTIVE)
  else $error("sdl_lane: word delivered outside Active");

  a_rx_one_in_two :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |=> !rx_valid)
  else $error("sdl_lane: two words in a row");

  a_rx_enable_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {LS_COLD_RESET, LS_CLEAR_LINE, LS_DISABLED} |-> !phy_rx_en)
  else $error("sdl_lane: receiver enabled in a disabled state");

  a_tx_off :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      state, 3
  ) inside {LS_COLD_RESET, LS_CLEAR_LINE, LS_DISABLED, LS_WAIT} && $past(
      state, 2
  ) inside {LS_COLD_RESET, LS_CLEAR_LINE, LS_DISABLED, LS_WAIT} && $past(
      state, 1
  ) inside {LS_COLD_RESET, LS_CLEAR_LINE, LS_DISABLED, LS_WAIT} |-> !phy_tx_en)
  else $error("sdl_lane: transmitter on in a state that disables it");

  // A receive reset must last until the read side is cleared, or the write side restarts
  // against a read pointer that is about to jump.
  a_rx_reset_reaches_read :
  assert property (@(posedge rx_clk) disable iff (!rst_n) $rose(rx_rst_n) |-> !eb_rd_rst_n)
  else $error("sdl_lane: receive reset released before the read side was cleared");
`endif
`endif

endmodule
