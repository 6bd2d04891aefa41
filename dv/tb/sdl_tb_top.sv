// Two codecs back to back through cable models, with traffic, scoreboards and tests.
module sdl_tb_top #(
    parameter bit BUILD_SMALL = 1'b1
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;
  import sdl_tb_pkg::*;

  // BUILD
  localparam sdl_cfg_t CFG = BUILD_SMALL ? SDL_CFG_SMALL : SDL_CFG_LARGE;
  localparam int unsigned DP = CFG.dp_words;

  // Same fields as sdl_axis32_req_t and sdl_axis64_req_t, sized by the build.
  typedef struct packed {
    logic tvalid;
    logic [32*DP-1:0] tdata;
    logic [4*DP-1:0] tkeep;
    logic tlast;
    logic tuser;
  } axis_req_t;

  typedef sdl_axis_rsp_t axis_rsp_t;
  typedef sdl_apb_req_t apb_req_t;
  typedef sdl_apb_rsp_t apb_rsp_t;
  typedef sdl_bc_req_t bc_req_t;
  typedef sdl_bc_rsp_t bc_rsp_t;

  localparam int unsigned NL = CFG.num_lanes;
  localparam int unsigned NV = CFG.num_vcs;
  localparam int unsigned ENDS = 2;  // end A is index 0, end B is index 1
  localparam real CLOCK_PERIOD_PS = 3200.0;
  localparam int unsigned CABLE_100M_CYCLES = 156;

  // TEST SETTINGS
  string test_name = "bringup";
  int unsigned seed = 1;
  longint unsigned timeout_cycles = 2_000_000;
  real ppm[ENDS] = '{0.0, 0.0};
  real clock_start[ENDS] = '{200.0, 1300.0};

  // CLOCKS AND RESETS
  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  logic rst_n_a = 1'b1;
  logic rst_n_b = 1'b1;
  logic [NL-1:0] rx_rst_n_a = '1;
  logic [NL-1:0] rx_rst_n_b = '1;
  bit clocks_running = 0;

  // POWER-ON RESET
  // Resets fall at 1 ps, ahead of the first clock edge, so every asynchronous reset sees
  // an edge and the flops leave their random initial state as they would in silicon.
  // Assertions stay off until four clock edges have passed with reset held, because
  // reset nets that start low from a random initial value give no edge to react to.
  initial begin
    $assertoff;
    #1;
    rst_n_a = 1'b0;
    rst_n_b = 1'b0;
    rx_rst_n_a = '0;
    rx_rst_n_b = '0;
    wait (clocks_running);
    repeat (4) @(posedge clk_a);
    repeat (4) @(posedge clk_b);
    $asserton;
  end

  initial begin
    wait (clocks_running);
    #(clock_start[0]);
    forever #(CLOCK_PERIOD_PS / 2.0 * (1.0 - ppm[0] * 1.0e-6)) clk_a = ~clk_a;
  end

  initial begin
    wait (clocks_running);
    #(clock_start[1]);
    forever #(CLOCK_PERIOD_PS / 2.0 * (1.0 - ppm[1] * 1.0e-6)) clk_b = ~clk_b;
  end

  // CODEC PORTS
  // A gate-level run defines SDL_GLS_TOP as the build top of the netlist, whose ports are
  // the flattened vectors of the same names.
  logic [NL-1:0][19:0] tx_data_a, tx_data_b, rx_data_a, rx_data_b;
  logic [NL-1:0] tx_en_a, tx_en_b, rx_en_a, rx_en_b, rx_los_a, rx_los_b, rx_clk_a, rx_clk_b;
  axis_req_t [NV-1:0] s_axis_req_a, s_axis_req_b, m_axis_req_a, m_axis_req_b;
  axis_rsp_t [NV-1:0] s_axis_rsp_a, s_axis_rsp_b, m_axis_rsp_a, m_axis_rsp_b;
  bc_req_t s_bc_req_a, s_bc_req_b, m_bc_req_a, m_bc_req_b;
  bc_rsp_t s_bc_rsp_a, s_bc_rsp_b, m_bc_rsp_a, m_bc_rsp_b;
  apb_req_t apb_req_a, apb_req_b;
  apb_rsp_t apb_rsp_a, apb_rsp_b;
  logic slot_tick_a = 1'b0;
  logic slot_tick_b = 1'b0;
  logic irq_a, irq_b;

`ifdef SDL_GLS_TOP
  `SDL_GLS_TOP u_codec_a (
`else
  sdl_codec #(
      .CFG(CFG),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t)
  ) u_codec_a (
`endif
      .clk(clk_a),
      .rst_n(rst_n_a),
      .tx_data(tx_data_a),
      .tx_en(tx_en_a),
      .rx_clk(rx_clk_a),
      .rx_rst_n(rx_rst_n_a),
      .rx_data(rx_data_a),
      .rx_en(rx_en_a),
      .rx_los(rx_los_a),
      .s_axis_req(s_axis_req_a),
      .s_axis_rsp(s_axis_rsp_a),
      .m_axis_req(m_axis_req_a),
      .m_axis_rsp(m_axis_rsp_a),
      .s_bc_req(s_bc_req_a),
      .s_bc_rsp(s_bc_rsp_a),
      .m_bc_req(m_bc_req_a),
      .m_bc_rsp(m_bc_rsp_a),
      .apb_req(apb_req_a),
      .apb_rsp(apb_rsp_a),
      .slot_tick(slot_tick_a),
      .irq(irq_a)
  );

`ifdef SDL_GLS_TOP
  `SDL_GLS_TOP u_codec_b (
`else
  sdl_codec #(
      .CFG(CFG),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t)
  ) u_codec_b (
`endif
      .clk(clk_b),
      .rst_n(rst_n_b),
      .tx_data(tx_data_b),
      .tx_en(tx_en_b),
      .rx_clk(rx_clk_b),
      .rx_rst_n(rx_rst_n_b),
      .rx_data(rx_data_b),
      .rx_en(rx_en_b),
      .rx_los(rx_los_b),
      .s_axis_req(s_axis_req_b),
      .s_axis_rsp(s_axis_rsp_b),
      .m_axis_req(m_axis_req_b),
      .m_axis_rsp(m_axis_rsp_b),
      .s_bc_req(s_bc_req_b),
      .s_bc_rsp(s_bc_rsp_b),
      .m_bc_req(m_bc_req_b),
      .m_bc_rsp(m_bc_rsp_b),
      .apb_req(apb_req_b),
      .apb_rsp(apb_rsp_b),
      .slot_tick(slot_tick_b),
      .irq(irq_b)
  );

  // CABLES
  // Index 0 carries A to B, index 1 carries B to A. By default the receiver's recovered
  // clock is the sender's clock delayed, so a ppm offset between the two core clocks is the
  // offset that each elastic buffer sees. A cable with a lane clock of its own retimes the
  // lane to that clock instead.
  int unsigned cable_delay[ENDS][NL];
  real cable_phase[ENDS][NL];
  int unsigned cable_offset[ENDS][NL];
  bit cable_connected[ENDS][NL];
  bit cable_invert[ENDS][NL];
  bit cable_honour_rx_en[ENDS][NL];
  bit cable_stop_clock[ENDS][NL];
  int unsigned cable_flip_one_in[ENDS][NL];
  int unsigned cable_flip_requests[ENDS][NL];
  int unsigned cable_flips[ENDS][NL];
  longint unsigned cable_cycles[ENDS][NL];
  bit cable_own_clock[ENDS][NL];
  real cable_lane_ppm[ENDS][NL];
  int unsigned cable_cc_deleted[ENDS][NL];
  int unsigned cable_cc_repeated[ENDS][NL];
  real cable_lane_period[ENDS][NL];

  for (genvar l = 0; l < NL; l++) begin : g_lane
    sdl_tb_cable #(
        .SALT(16 * l)
    ) u_cable_ab (
        .tx_clk(clk_a),
        .tx_data(tx_data_a[l]),
        .tx_en(tx_en_a[l]),
        .rx_clk(rx_clk_b[l]),
        .rx_data(rx_data_b[l]),
        .rx_los(rx_los_b[l]),
        .rx_en(rx_en_b[l]),
        .seed(seed),
        .delay_cycles(cable_delay[0][l]),
        .clock_phase(cable_phase[0][l]),
        .bit_offset(cable_offset[0][l]),
        .connected(cable_connected[0][l]),
        .invert(cable_invert[0][l]),
        .honour_rx_en(cable_honour_rx_en[0][l]),
        .stop_clock(cable_stop_clock[0][l]),
        .flip_one_in(cable_flip_one_in[0][l]),
        .flip_requests(cable_flip_requests[0][l]),
        .own_clock(cable_own_clock[0][l]),
        .lane_ppm(cable_lane_ppm[0][l]),
        .flips_done(cable_flips[0][l]),
        .cycles_out(cable_cycles[0][l]),
        .cc_deleted(cable_cc_deleted[0][l]),
        .cc_repeated(cable_cc_repeated[0][l]),
        .lane_period(cable_lane_period[0][l])
    );

    sdl_tb_cable #(
        .SALT(16 * l + 1)
    ) u_cable_ba (
        .tx_clk(clk_b),
        .tx_data(tx_data_b[l]),
        .tx_en(tx_en_b[l]),
        .rx_clk(rx_clk_a[l]),
        .rx_data(rx_data_a[l]),
        .rx_los(rx_los_a[l]),
        .rx_en(rx_en_a[l]),
        .seed(seed),
        .delay_cycles(cable_delay[1][l]),
        .clock_phase(cable_phase[1][l]),
        .bit_offset(cable_offset[1][l]),
        .connected(cable_connected[1][l]),
        .invert(cable_invert[1][l]),
        .honour_rx_en(cable_honour_rx_en[1][l]),
        .stop_clock(cable_stop_clock[1][l]),
        .flip_one_in(cable_flip_one_in[1][l]),
        .flip_requests(cable_flip_requests[1][l]),
        .own_clock(cable_own_clock[1][l]),
        .lane_ppm(cable_lane_ppm[1][l]),
        .flips_done(cable_flips[1][l]),
        .cycles_out(cable_cycles[1][l]),
        .cc_deleted(cable_cc_deleted[1][l]),
        .cc_repeated(cable_cc_repeated[1][l]),
        .lane_period(cable_lane_period[1][l])
    );
  end

  // TRAFFIC
  bit source_enable[ENDS][NV];
  int unsigned source_min_bytes[ENDS][NV];
  int unsigned source_max_bytes[ENDS][NV];
  int unsigned source_gap[ENDS][NV];
  int unsigned source_tuser[ENDS][NV];
  int unsigned source_empty_last[ENDS][NV];
  int unsigned source_done[ENDS][NV];
  bit source_busy[ENDS][NV];
  int unsigned sink_ready[ENDS][NV];
  bit bc_enable[ENDS];
  int unsigned bc_gap[ENDS];
  int unsigned bc_sent[ENDS];
  int unsigned bc_ready[ENDS];

  for (genvar v = 0; v < NV; v++) begin : g_vc
    sdl_tb_axis_source #(
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t),
        .SALT(v)
    ) u_source_a (
        .clk(clk_a),
        .req(s_axis_req_a[v]),
        .rsp(s_axis_rsp_a[v]),
        .seed(seed),
        .enable(source_enable[0][v]),
        .min_bytes(source_min_bytes[0][v]),
        .max_bytes(source_max_bytes[0][v]),
        .gap_percent(source_gap[0][v]),
        .tuser_percent(source_tuser[0][v]),
        .empty_last_percent(source_empty_last[0][v]),
        .packets_done(source_done[0][v]),
        .busy(source_busy[0][v])
    );

    sdl_tb_axis_source #(
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t),
        .SALT(16 + v)
    ) u_source_b (
        .clk(clk_b),
        .req(s_axis_req_b[v]),
        .rsp(s_axis_rsp_b[v]),
        .seed(seed),
        .enable(source_enable[1][v]),
        .min_bytes(source_min_bytes[1][v]),
        .max_bytes(source_max_bytes[1][v]),
        .gap_percent(source_gap[1][v]),
        .tuser_percent(source_tuser[1][v]),
        .empty_last_percent(source_empty_last[1][v]),
        .packets_done(source_done[1][v]),
        .busy(source_busy[1][v])
    );

    sdl_tb_axis_sink #(
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t),
        .SALT(v),
        .NAME($sformatf("sink a vc%0d", v))
    ) u_sink_a (
        .clk(clk_a),
        .rst_n(rst_n_a),
        .req(m_axis_req_a[v]),
        .rsp(m_axis_rsp_a[v]),
        .seed(seed),
        .ready_percent(sink_ready[0][v])
    );

    sdl_tb_axis_sink #(
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t),
        .SALT(16 + v),
        .NAME($sformatf("sink b vc%0d", v))
    ) u_sink_b (
        .clk(clk_b),
        .rst_n(rst_n_b),
        .req(m_axis_req_b[v]),
        .rsp(m_axis_rsp_b[v]),
        .seed(seed),
        .ready_percent(sink_ready[1][v])
    );
  end

  sdl_tb_bc_source #(
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t),
      .SALT(0)
  ) u_bc_source_a (
      .clk(clk_a),
      .req(s_bc_req_a),
      .rsp(s_bc_rsp_a),
      .seed(seed),
      .enable(bc_enable[0]),
      .gap_percent(bc_gap[0]),
      .sent(bc_sent[0])
  );

  sdl_tb_bc_source #(
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t),
      .SALT(1)
  ) u_bc_source_b (
      .clk(clk_b),
      .req(s_bc_req_b),
      .rsp(s_bc_rsp_b),
      .seed(seed),
      .enable(bc_enable[1]),
      .gap_percent(bc_gap[1]),
      .sent(bc_sent[1])
  );

  sdl_tb_bc_sink #(
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t),
      .SALT(0),
      .NAME("broadcast sink a")
  ) u_bc_sink_a (
      .clk(clk_a),
      .rst_n(rst_n_a),
      .req(m_bc_req_a),
      .rsp(m_bc_rsp_a),
      .seed(seed),
      .ready_percent(bc_ready[0])
  );

  sdl_tb_bc_sink #(
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t),
      .SALT(1),
      .NAME("broadcast sink b")
  ) u_bc_sink_b (
      .clk(clk_b),
      .rst_n(rst_n_b),
      .req(m_bc_req_b),
      .rsp(m_bc_rsp_b),
      .seed(seed),
      .ready_percent(bc_ready[1])
  );

  sdl_tb_apb_master #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NAME("apb a")
  ) u_apb_a (
      .clk(clk_a),
      .req(apb_req_a),
      .rsp(apb_rsp_a)
  );

  sdl_tb_apb_master #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NAME("apb b")
  ) u_apb_b (
      .clk(clk_b),
      .req(apb_req_b),
      .rsp(apb_rsp_b)
  );

  // REFERENCE MODEL
  sdl_tb_scoreboard #(
      .NV(NV),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t),
      .NAME("a_to_b")
  ) u_score_ab (
      .src_clk(clk_a),
      .src_rst_n(rst_n_a),
      .s_axis_req(s_axis_req_a),
      .s_axis_rsp(s_axis_rsp_a),
      .s_bc_req(s_bc_req_a),
      .s_bc_rsp(s_bc_rsp_a),
      .dst_clk(clk_b),
      .dst_rst_n(rst_n_b),
      .m_axis_req(m_axis_req_b),
      .m_axis_rsp(m_axis_rsp_b),
      .m_bc_req(m_bc_req_b),
      .m_bc_rsp(m_bc_rsp_b)
  );

  sdl_tb_scoreboard #(
      .NV(NV),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .bc_req_t(bc_req_t),
      .bc_rsp_t(bc_rsp_t),
      .NAME("b_to_a")
  ) u_score_ba (
      .src_clk(clk_b),
      .src_rst_n(rst_n_b),
      .s_axis_req(s_axis_req_b),
      .s_axis_rsp(s_axis_rsp_b),
      .s_bc_req(s_bc_req_b),
      .s_bc_rsp(s_bc_rsp_b),
      .dst_clk(clk_a),
      .dst_rst_n(rst_n_a),
      .m_axis_req(m_axis_req_a),
      .m_axis_rsp(m_axis_rsp_a),
      .m_bc_req(m_bc_req_a),
      .m_bc_rsp(m_bc_rsp_a)
  );

  // WIRE MONITORS
  bit wire_checks = 1;
  logic [NL-1:0] word_valid_a, word_valid_b, word_err_a, word_err_b;
  sdl_word_t [NL-1:0] word_a, word_b;
  bit [NL-1:0] lane_active_a, lane_active_b;
  int unsigned code_errors_a[NL], code_errors_b[NL];
  int unsigned init_words_a[NL], init_words_b[NL];
  int unsigned lane_words_a[NL], lane_words_b[NL];

  for (genvar l = 0; l < NL; l++) begin : g_wire
    sdl_tb_lane_monitor #(
        .NAME($sformatf("wire a lane%0d", l))
    ) u_lane_a (
        .clk(clk_a),
        .tx_data(tx_data_a[l]),
        .tx_en(tx_en_a[l]),
        .check_enable(wire_checks),
        .word_valid(word_valid_a[l]),
        .word(word_a[l]),
        .word_err(word_err_a[l]),
        .lane_active(lane_active_a[l]),
        .code_errors(code_errors_a[l]),
        .init_words(init_words_a[l]),
        .lane_words(lane_words_a[l])
    );

    sdl_tb_lane_monitor #(
        .NAME($sformatf("wire b lane%0d", l))
    ) u_lane_b (
        .clk(clk_b),
        .tx_data(tx_data_b[l]),
        .tx_en(tx_en_b[l]),
        .check_enable(wire_checks),
        .word_valid(word_valid_b[l]),
        .word(word_b[l]),
        .word_err(word_err_b[l]),
        .lane_active(lane_active_b[l]),
        .code_errors(code_errors_b[l]),
        .init_words(init_words_b[l]),
        .lane_words(lane_words_b[l])
    );
  end

  sdl_tb_link_monitor #(
      .NL  (NL),
      .NAME("wire a")
  ) u_link_a (
      .clk(clk_a),
      .word_valid(word_valid_a),
      .word(word_a),
      .word_err(word_err_a),
      .tx_en(tx_en_a),
      .check_enable(wire_checks)
  );

  sdl_tb_link_monitor #(
      .NL  (NL),
      .NAME("wire b")
  ) u_link_b (
      .clk(clk_b),
      .word_valid(word_valid_b),
      .word(word_b),
      .word_err(word_err_b),
      .tx_en(tx_en_b),
      .check_enable(wire_checks)
  );

  // PORT CHECKS IN RESET
  // Sampled at clock edges while the reset input is low, so the asynchronous assertion
  // itself is not checked between edges.
  function automatic void check_reset_ports(input string end_name, input axis_rsp_t [NV-1:0] s_rsp,
                                            input axis_req_t [NV-1:0] m_req, input bc_rsp_t bc_rsp,
                                            input bc_req_t bc_req, input apb_rsp_t apb_rsp);
    for (int v = 0; v < NV; v++) begin
      if (s_rsp[v].tready !== 1'b0)
        tb_error($sformatf("%s: vc%0d tready %b in reset", end_name, v, s_rsp[v].tready));
      if (m_req[v].tvalid !== 1'b0)
        tb_error($sformatf("%s: vc%0d tvalid %b in reset", end_name, v, m_req[v].tvalid));
    end
    if (bc_rsp.ready !== 1'b0)
      tb_error($sformatf("%s: broadcast ready %b in reset", end_name, bc_rsp.ready));
    if (bc_req.valid !== 1'b0)
      tb_error($sformatf("%s: broadcast valid %b in reset", end_name, bc_req.valid));
    if (apb_rsp.pready !== 1'b0)
      tb_error($sformatf("%s: pready %b in reset", end_name, apb_rsp.pready));
  endfunction

  // Resets are low from time zero, so a register with an asynchronous reset takes its reset
  // value at the first clock edge. Checks start at the third edge.
  int unsigned reset_checks = 0;
  int unsigned edges_a = 0;
  int unsigned edges_b = 0;

  always @(posedge clk_a) begin
    if (edges_a < 2) edges_a++;
    else if (rst_n_a === 1'b0) begin
      check_reset_ports("end a", s_axis_rsp_a, m_axis_req_a, s_bc_rsp_a, m_bc_req_a, apb_rsp_a);
      reset_checks++;
    end
  end

  always @(posedge clk_b) begin
    if (edges_b < 2) edges_b++;
    else if (rst_n_b === 1'b0) begin
      check_reset_ports("end b", s_axis_rsp_b, m_axis_req_b, s_bc_rsp_b, m_bc_req_b, apb_rsp_b);
      reset_checks++;
    end
  end

  // RETRY TEST HOOKS
  // A flip is aimed by arming the link monitor of the sending end. The monitor marks the
  // target word one edge after the lane monitor delivered it, so at that edge the word's
  // two halves were taken from tx_data three and two edges earlier. The flip is scheduled on
  // the cable for the receive cycle that carries those bits, and the receive side checks
  // that exactly the chosen line bits arrived inverted.
  localparam int unsigned AIM_HISTORY = 3;
  localparam int unsigned AIM_SPAN = 4;

  int unsigned aim_character[ENDS];  // 0 to 3
  int unsigned aim_bit[ENDS];  // 0 to 9, line order within the symbol
  int unsigned aim_length[ENDS];  // adjacent line bits, 1 for a single flip
  int unsigned aimed_flips[ENDS];
  bit one_way_probe[ENDS];
  int unsigned flips_landed[ENDS][NL];
  int unsigned flips_missed[ENDS][NL];
  time bc_accept_times[ENDS][$];

  initial begin
    for (int d = 0; d < ENDS; d++) begin
      aim_character[d] = 0;
      aim_bit[d] = 0;
      aim_length[d] = 1;
      aimed_flips[d] = 0;
      one_way_probe[d] = 0;
    end
  end

  // character c is in the first or second symbol of cycle c / 2
  function automatic int unsigned aim_first_bit(input int unsigned d);
    return (aim_character[d] / 2) * 20 + (aim_character[d] % 2) * 10 + aim_bit[d];
  endfunction

  function automatic logic [AIM_SPAN*20-1:0] aim_mask(input int unsigned d);
    logic [AIM_SPAN*20-1:0] mask = '0;
    for (int unsigned i = 0; i < aim_length[d]; i++) begin
      if (aim_first_bit(d) + i < AIM_SPAN * 20) mask[aim_first_bit(d)+i] = 1'b1;
    end
    return mask;
  endfunction

  // WORD REPLACEMENT
  // A direction armed with a word puts it in place of the aimed word instead of flipping
  // bits. Character 2 is moved to the next value until the running disparity after the word
  // equals that after the word it replaces, so the symbols behind it stay valid code. The
  // flips are the difference of the two in line bits. A hit where the word would make a
  // comma anywhere but at its own K28.7 is not used, and the target is armed again.
  bit aim_replace[ENDS];
  sdl_tb_char_t [3:0] aim_word[ENDS];
  int unsigned replacements_skipped[ENDS];

  initial begin
    for (int d = 0; d < ENDS; d++) begin
      aim_replace[d] = 0;
      aim_word[d] = '0;
      replacements_skipped[d] = 0;
    end
  end

  // serial order, the first line bit in bit 0
  function automatic bit comma_at(input logic [79:0] serial, input int unsigned first);
    logic [6:0] window = serial[first+:7];
    return window == 7'b1111100 || window == 7'b0000011;
  endfunction

  // Flips that turn the sent word (first cycle in the low half) into the armed word, between
  // the previous and the next cycle. Zero with usable clear where that cannot be done.
  function automatic logic [39:0] replacement_flips(input int unsigned d,
                                                    input logic [19:0] previous,
                                                    input logic [39:0] sent,
                                                    input logic [19:0] next,
                                                    input bit positive_in,
                                                    input bit positive_out, output bit usable);
    sdl_tb_char_t [3:0] chars = aim_word[d];
    logic [39:0] line;
    logic [10:0] symbol;
    bit positive;
    usable = 0;
    for (int attempt = 0; attempt < 256; attempt++) begin
      positive = positive_in;
      for (int c = 0; c < 4; c++) begin
        symbol = encode_symbol(chars[c], positive);
        positive = symbol[10];
        line[10*c+:10] = reverse10(symbol[9:0]);
      end
      if (positive == positive_out) break;
      chars[2].value = chars[2].value + 8'd1;
    end
    if (positive != positive_out) return '0;
    for (int unsigned i = 14; i < 60; i++) begin
      if (i != 20 && comma_at({next, line, previous}, i)) return '0;
    end
    usable = 1;
    return line ^ sent;
  endfunction

  for (genvar l = 0; l < NL; l++) begin : g_retry
    logic [19:0] history_a[AIM_HISTORY];
    logic [19:0] history_b[AIM_HISTORY];
    time edges_a[AIM_HISTORY];
    time edges_b[AIM_HISTORY];
    logic [19:0] before_a;  // the cycle ahead of history_a[AIM_HISTORY-1]
    logic [19:0] before_b;
    bit positive_a[AIM_HISTORY];  // running disparity ahead of each history entry
    bit positive_b[AIM_HISTORY];
    bit known_a[AIM_HISTORY];
    bit known_b[AIM_HISTORY];
    sdl_tb_line_code code_a;
    sdl_tb_line_code code_b;

    initial begin
      code_a = new();
      code_b = new();
      for (int i = 0; i < AIM_HISTORY; i++) begin
        known_a[i] = 0;
        known_b[i] = 0;
      end
    end

    sdl_tb_flip_check #(
        .NAME($sformatf("flip check a_to_b lane%0d", l))
    ) u_check_ab (
        .rx_clk(rx_clk_b[l]),
        .rx_data(rx_data_b[l]),
        .cable_cycles(cable_cycles[0][l]),
        .bit_offset(cable_offset[0][l]),
        .invert(cable_invert[0][l]),
        .landed(flips_landed[0][l]),
        .missed(flips_missed[0][l])
    );

    sdl_tb_flip_check #(
        .NAME($sformatf("flip check b_to_a lane%0d", l))
    ) u_check_ba (
        .rx_clk(rx_clk_a[l]),
        .rx_data(rx_data_a[l]),
        .cable_cycles(cable_cycles[1][l]),
        .bit_offset(cable_offset[1][l]),
        .invert(cable_invert[1][l]),
        .landed(flips_landed[1][l]),
        .missed(flips_missed[1][l])
    );

    always @(posedge clk_a) begin
      longint unsigned now;
      int unsigned ahead;
      logic [39:0] flips;
      bit usable;
      bit unused_error;
      now = cable_cycles[0][l];
      if (u_link_a.aim_hit[l] === 1'b1 && aim_replace[0]) begin
        ahead = cable_delay[0][l] - AIM_HISTORY;
        flips = replacement_flips(0, before_a, {history_a[1], history_a[2]}, history_a[0],
                                  positive_a[2], positive_a[0], usable);
        if (usable && known_a[2]) begin
          for (int unsigned b = 0; b < 40; b++) begin
            if (flips[b]) g_lane[l].u_cable_ab.flip_burst(ahead, b + cable_offset[0][l], 1);
          end
          u_check_ab.expect_line(now + ahead, AIM_SPAN, {
                                 tx_data_a[l], history_a[0], history_a[1], history_a[2]},
                                 80'(flips), edges_a[2]);
          aimed_flips[0]++;
        end else begin
          replacements_skipped[0]++;
          u_link_a.rearm();
        end
      end else if (u_link_a.aim_hit[l] === 1'b1) begin
        ahead = cable_delay[0][l] - AIM_HISTORY;
        g_lane[l].u_cable_ab.flip_burst(ahead, aim_first_bit(0) + cable_offset[0][l],
                                        aim_length[0]);
        u_check_ab.expect_line(now + ahead, AIM_SPAN, {
                               tx_data_a[l], history_a[0], history_a[1], history_a[2]}, aim_mask(0),
                               edges_a[2]);
        aimed_flips[0]++;
      end
      if (one_way_probe[0] && l == NL - 1) begin
        one_way_probe[0] = 0;
        u_check_ab.expect_line(now + cable_delay[0][l], 1, 80'(tx_data_a[l]), '0, $time);
      end
      before_a = history_a[AIM_HISTORY-1];
      for (int i = AIM_HISTORY - 1; i > 0; i--) begin
        history_a[i]  = history_a[i-1];
        edges_a[i]    = edges_a[i-1];
        positive_a[i] = positive_a[i-1];
        known_a[i]    = known_a[i-1];
      end
      history_a[0]  = tx_data_a[l];
      edges_a[0]    = $time;
      positive_a[0] = code_a.disparity_positive;
      known_a[0]    = code_a.disparity_known;
      if (tx_en_a[l] === 1'b1) begin
        void'(code_a.decode(tx_data_a[l][9:0], unused_error));
        void'(code_a.decode(tx_data_a[l][19:10], unused_error));
      end else begin
        code_a.lose_disparity();
      end
    end

    always @(posedge clk_b) begin
      longint unsigned now;
      int unsigned ahead;
      logic [39:0] flips;
      bit usable;
      bit unused_error;
      now = cable_cycles[1][l];
      if (u_link_b.aim_hit[l] === 1'b1 && aim_replace[1]) begin
        ahead = cable_delay[1][l] - AIM_HISTORY;
        flips = replacement_flips(1, before_b, {history_b[1], history_b[2]}, history_b[0],
                                  positive_b[2], positive_b[0], usable);
        if (usable && known_b[2]) begin
          for (int unsigned b = 0; b < 40; b++) begin
            if (flips[b]) g_lane[l].u_cable_ba.flip_burst(ahead, b + cable_offset[1][l], 1);
          end
          u_check_ba.expect_line(now + ahead, AIM_SPAN, {
                                 tx_data_b[l], history_b[0], history_b[1], history_b[2]},
                                 80'(flips), edges_b[2]);
          aimed_flips[1]++;
        end else begin
          replacements_skipped[1]++;
          u_link_b.rearm();
        end
      end else if (u_link_b.aim_hit[l] === 1'b1) begin
        ahead = cable_delay[1][l] - AIM_HISTORY;
        g_lane[l].u_cable_ba.flip_burst(ahead, aim_first_bit(1) + cable_offset[1][l],
                                        aim_length[1]);
        u_check_ba.expect_line(now + ahead, AIM_SPAN, {
                               tx_data_b[l], history_b[0], history_b[1], history_b[2]}, aim_mask(1),
                               edges_b[2]);
        aimed_flips[1]++;
      end
      if (one_way_probe[1] && l == NL - 1) begin
        one_way_probe[1] = 0;
        u_check_ba.expect_line(now + cable_delay[1][l], 1, 80'(tx_data_b[l]), '0, $time);
      end
      before_b = history_b[AIM_HISTORY-1];
      for (int i = AIM_HISTORY - 1; i > 0; i--) begin
        history_b[i]  = history_b[i-1];
        edges_b[i]    = edges_b[i-1];
        positive_b[i] = positive_b[i-1];
        known_b[i]    = known_b[i-1];
      end
      history_b[0]  = tx_data_b[l];
      edges_b[0]    = $time;
      positive_b[0] = code_b.disparity_positive;
      known_b[0]    = code_b.disparity_known;
      if (tx_en_b[l] === 1'b1) begin
        void'(code_b.decode(tx_data_b[l][9:0], unused_error));
        void'(code_b.decode(tx_data_b[l][19:10], unused_error));
      end else begin
        code_b.lose_disparity();
      end
    end
  end

  always @(posedge clk_a) begin
    if (rst_n_a === 1'b1 && s_bc_req_a.valid === 1'b1 && s_bc_rsp_a.ready === 1'b1)
      bc_accept_times[0].push_back($time);
  end

  always @(posedge clk_b) begin
    if (rst_n_b === 1'b1 && s_bc_req_b.valid === 1'b1 && s_bc_rsp_b.ready === 1'b1)
      bc_accept_times[1].push_back($time);
  end

  // LINK ONE-WAY PROBES
  // A netlist keeps no internal names, so in a gate-level run the probes see an idle link.
`ifdef SDL_GLS_TOP
  `define SDL_TB_INSIDE(path) '0
`else
  `define SDL_TB_INSIDE(path) path
`endif

  sdl_tb_link_probe #(
      .DP(DP)
  ) u_link_probe_ab (
      .tx_clk  (clk_a),
      .tx_words(`SDL_TB_INSIDE(u_codec_a.link_tx_words)),
      .tx_valid(`SDL_TB_INSIDE(u_codec_a.link_tx_valid)),
      .tx_ready(`SDL_TB_INSIDE(u_codec_a.link_tx_ready)),
      .rx_clk  (clk_b),
      .rx_words(`SDL_TB_INSIDE(u_codec_b.link_rx_words)),
      .rx_valid(`SDL_TB_INSIDE(u_codec_b.link_rx_valid))
  );

  sdl_tb_link_probe #(
      .DP(DP)
  ) u_link_probe_ba (
      .tx_clk  (clk_b),
      .tx_words(`SDL_TB_INSIDE(u_codec_b.link_tx_words)),
      .tx_valid(`SDL_TB_INSIDE(u_codec_b.link_tx_valid)),
      .tx_ready(`SDL_TB_INSIDE(u_codec_b.link_tx_ready)),
      .rx_clk  (clk_a),
      .rx_words(`SDL_TB_INSIDE(u_codec_a.link_rx_words)),
      .rx_valid(`SDL_TB_INSIDE(u_codec_a.link_rx_valid))
  );

`undef SDL_TB_INSIDE

  // CREDIT INVARIANT
  // First transmissions of a VC, in payload words, never exceed the credit granted by the
  // far end's first FCT transmissions. The check pauses from a core reset until both word
  // streams have shown their restart point.
  bit credit_check = 1;
  int unsigned credit_faults = 0;

  always @(posedge clk_a) begin
    if (credit_check && !u_link_a.restart_pending() && !u_link_b.restart_pending()) begin
      for (int v = 0; v < NV; v++) begin
        if (u_link_a.sent_words[v] > u_link_b.credit_words[v] && credit_faults < 10) begin
          credit_faults++;
          tb_error($sformatf(
                   "a vc%0d sent %0d words against %0d words of credit",
                   v,
                   u_link_a.sent_words[v],
                   u_link_b.credit_words[v]
                   ));
        end
        if (u_link_b.sent_words[v] > u_link_a.credit_words[v] && credit_faults < 10) begin
          credit_faults++;
          tb_error($sformatf(
                   "b vc%0d sent %0d words against %0d words of credit",
                   v,
                   u_link_b.sent_words[v],
                   u_link_a.credit_words[v]
                   ));
        end
      end
    end
  end

  // LANE CLOCK PROBES
  // Copied from each cable's elastic buffer on the falling edge of its sending clock.
  realtime cable_start_time[ENDS][NL];
  int unsigned cable_blank_deleted[ENDS][NL];
  int unsigned cable_blank_repeated[ENDS][NL];

  for (genvar l = 0; l < NL; l++) begin : g_lane_clock
    always @(negedge clk_a) begin
      cable_start_time[0][l] = g_lane[l].u_cable_ab.start_time;
      cable_blank_deleted[0][l] = g_lane[l].u_cable_ab.blank_deleted;
      cable_blank_repeated[0][l] = g_lane[l].u_cable_ab.blank_repeated;
    end

    always @(negedge clk_b) begin
      cable_start_time[1][l] = g_lane[l].u_cable_ba.start_time;
      cable_blank_deleted[1][l] = g_lane[l].u_cable_ba.blank_deleted;
      cable_blank_repeated[1][l] = g_lane[l].u_cable_ba.blank_repeated;
    end
  end

  // LANE FAULTS AND PORT PROBES
  // The cable's fault controls are copied in on the falling edge of its transmit clock, so
  // every lane of one direction sees a request at the same rising edge.
  bit cable_stuck[ENDS][NL];
  logic [7:0] cable_replace_type[ENDS][NL];
  logic [15:0] cable_replace_param[ENDS][NL];
  int unsigned cable_replace_requests[ENDS][NL];
  int unsigned cable_replaced[ENDS][NL];

  initial begin
    for (int d = 0; d < ENDS; d++) begin
      for (int l = 0; l < NL; l++) begin
        cable_stuck[d][l] = 0;
        cable_replace_type[d][l] = '0;
        cable_replace_param[d][l] = '0;
        cable_replace_requests[d][l] = 0;
        cable_replaced[d][l] = 0;
      end
    end
  end

  for (genvar l = 0; l < NL; l++) begin : g_lane_faults
    always @(negedge clk_a) begin
      g_lane[l].u_cable_ab.stuck = cable_stuck[0][l];
      g_lane[l].u_cable_ab.replace_type = cable_replace_type[0][l];
      g_lane[l].u_cable_ab.replace_param = cable_replace_param[0][l];
      g_lane[l].u_cable_ab.replace_requests = cable_replace_requests[0][l];
      cable_replaced[0][l] = g_lane[l].u_cable_ab.replaced;
    end

    always @(negedge clk_b) begin
      g_lane[l].u_cable_ba.stuck = cable_stuck[1][l];
      g_lane[l].u_cable_ba.replace_type = cable_replace_type[1][l];
      g_lane[l].u_cable_ba.replace_param = cable_replace_param[1][l];
      g_lane[l].u_cable_ba.replace_requests = cable_replace_requests[1][l];
      cable_replaced[1][l] = g_lane[l].u_cable_ba.replaced;
    end
  end

  // Set while the last word decoded on a lane was neither an INIT word nor LOS or STANDBY,
  // which is what the far lane takes as proof that this lane is Active.
  logic [NL-1:0] link_words_a = '0;
  logic [NL-1:0] link_words_b = '0;

  function automatic bit is_lane_word(input sdl_word_t w);
    if (!is_cw(w)) return 0;
    return cw_of(w.data) inside {CW_INIT1, CW_INIT2, CW_INIT3, CW_LOS, CW_STANDBY};
  endfunction

  always @(posedge clk_a) begin
    for (int l = 0; l < NL; l++) begin
      if (tx_en_a[l] !== 1'b1) link_words_a[l] <= 1'b0;
      else if (word_valid_a[l] === 1'b1 && !word_err_a[l])
        link_words_a[l] <= !is_lane_word(word_a[l]);
    end
  end

  always @(posedge clk_b) begin
    for (int l = 0; l < NL; l++) begin
      if (tx_en_b[l] !== 1'b1) link_words_b[l] <= 1'b0;
      else if (word_valid_b[l] === 1'b1 && !word_err_b[l])
        link_words_b[l] <= !is_lane_word(word_b[l]);
    end
  end

  sdl_tb_port_probe #(
      .NV(NV),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .CLOCK_PERIOD_PS(CLOCK_PERIOD_PS),
      .NAME("a_to_b")
  ) u_probe_ab (
      .src_clk(clk_a),
      .s_axis_req(s_axis_req_a),
      .s_axis_rsp(s_axis_rsp_a),
      .dst_clk(clk_b),
      .m_axis_req(m_axis_req_b),
      .m_axis_rsp(m_axis_rsp_b)
  );

  sdl_tb_port_probe #(
      .NV(NV),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .CLOCK_PERIOD_PS(CLOCK_PERIOD_PS),
      .NAME("b_to_a")
  ) u_probe_ba (
      .src_clk(clk_b),
      .s_axis_req(s_axis_req_b),
      .s_axis_rsp(s_axis_rsp_b),
      .dst_clk(clk_a),
      .m_axis_req(m_axis_req_a),
      .m_axis_rsp(m_axis_rsp_a)
  );

  // MULTI-LANE LAYER IN RESET
  // The outputs of each codec's sdl_mlane instance, which carry no port of the codec, are
  // checked at the same edges as the ports, in the tests that set mlane_reset_check.
  // Instance and port names are those of the implementation and multi-lane chapters.
  bit mlane_reset_check = 0;
  int unsigned mlane_reset_checks = 0;

  function automatic void check_mlane_reset(
      input string end_name, input logic tx_ready, input logic [DP-1:0] rx_valid,
      input logic mask_change, input logic link_up, input logic dll_reset,
      input logic dll_reset_next, input logic link_restart, input sdl_word_t [NL-1:0] lane_tx_word,
      input sdl_link_stat_t stat);
    string seen = "";
    if (tx_ready !== 1'b0) seen = {seen, $sformatf(" tx_ready %b", tx_ready)};
    if (rx_valid !== '0) seen = {seen, $sformatf(" rx_valid %b", rx_valid)};
    if (mask_change !== 1'b0) seen = {seen, $sformatf(" mask_change %b", mask_change)};
    if (link_up !== 1'b0 || stat.link_up !== 1'b0) seen = {seen, " link_up"};
    if (dll_reset !== 1'b0) seen = {seen, $sformatf(" dll_reset %b", dll_reset)};
    if (dll_reset_next !== 1'b0) seen = {seen, $sformatf(" dll_reset_next %b", dll_reset_next)};
    if (link_restart !== 1'b0) seen = {seen, $sformatf(" link_restart %b", link_restart)};
    for (int l = 0; l < NL; l++) begin
      if (lane_tx_word[l] !== cw_word(CW_IDLE, 16'h0000))
        seen = {seen, $sformatf(" lane%0d word %h", l, lane_tx_word[l])};
    end
    if (stat.tx_mask !== '0 || stat.rx_mask !== '0)
      seen = {seen, $sformatf(" masks tx %b rx %b", stat.tx_mask, stat.rx_mask)};
    if (stat.dll_fresh !== 1'b1) seen = {seen, $sformatf(" dll_fresh %b", stat.dll_fresh)};
    if (stat.ev_peer_reset !== 1'b0 || stat.ev_stripe_err !== 1'b0 || stat.ev_align_err !== 1'b0)
      seen = {
        seen,
        $sformatf(
            " events peer %b stripe %b align %b",
            stat.ev_peer_reset,
            stat.ev_stripe_err,
            stat.ev_align_err
        )
      };
    if (seen != "") tb_error($sformatf("%s: multi-lane layer in reset:%s", end_name, seen));
  endfunction

`ifndef SDL_GLS_TOP
  always @(posedge clk_a) begin
    if (mlane_reset_check && edges_a >= 2 && rst_n_a === 1'b0) begin
      check_mlane_reset("end a", u_codec_a.u_mlane.tx_ready, u_codec_a.u_mlane.rx_valid,
                        u_codec_a.u_mlane.mask_change, u_codec_a.u_mlane.link_up,
                        u_codec_a.u_mlane.dll_reset, u_codec_a.u_mlane.dll_reset_next,
                        u_codec_a.u_mlane.link_restart,
                        u_codec_a.u_mlane.lane_tx_word, u_codec_a.u_mlane.stat);
      mlane_reset_checks++;
    end
  end

  always @(posedge clk_b) begin
    if (mlane_reset_check && edges_b >= 2 && rst_n_b === 1'b0) begin
      check_mlane_reset("end b", u_codec_b.u_mlane.tx_ready, u_codec_b.u_mlane.rx_valid,
                        u_codec_b.u_mlane.mask_change, u_codec_b.u_mlane.link_up,
                        u_codec_b.u_mlane.dll_reset, u_codec_b.u_mlane.dll_reset_next,
                        u_codec_b.u_mlane.link_restart,
                        u_codec_b.u_mlane.lane_tx_word, u_codec_b.u_mlane.stat);
      mlane_reset_checks++;
    end
  end
`endif

  final if (mlane_reset_check) $display("multi-lane reset checks %0d", mlane_reset_checks);

  // WATCHDOG
  longint unsigned cycle_count = 0;

  always @(posedge clk_a) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count == timeout_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", timeout_cycles));
      finish_test();
    end
  end

  // SCHEDULER MODELS
  // Each end's arbiter model takes the far end's FCT credit and sequence restarts from the
  // far wire monitor, and its own restart expectation from its own wire monitor.
  bit arbiter_checks[ENDS] = '{1, 1};
  longint unsigned far_credit_a[MAX_VCS];
  longint unsigned far_credit_b[MAX_VCS];
  longint unsigned far_credit_at_d_a[1<<SEQ_W][MAX_VCS];
  longint unsigned far_credit_at_d_b[1<<SEQ_W][MAX_VCS];
  int unsigned far_restarts_a, far_restarts_b;
  bit far_restart_pending_a, far_restart_pending_b;
  bit restart_pending_a, restart_pending_b;

  assign far_credit_a = u_link_b.credit_words;
  assign far_credit_b = u_link_a.credit_words;
  assign far_credit_at_d_a = u_link_b.credit_at_d;
  assign far_credit_at_d_b = u_link_a.credit_at_d;
  assign far_restarts_a = u_link_b.restarts;
  assign far_restarts_b = u_link_a.restarts;
  assign far_restart_pending_a = u_link_b.restart_pending_d;
  assign far_restart_pending_b = u_link_a.restart_pending_d;
  assign restart_pending_a = u_link_a.restart_pending_d;
  assign restart_pending_b = u_link_b.restart_pending_d;

  sdl_tb_arbiter_model #(
      .NL(NL),
      .NV(NV),
      .DP(DP),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .NAME("arbiter a")
  ) u_arbiter_a (
      .clk(clk_a),
      .rst_n(rst_n_a),
      .word_valid(word_valid_a),
      .word(word_a),
      .word_err(word_err_a),
      .tx_en(tx_en_a),
      .s_axis_req(s_axis_req_a),
      .s_axis_rsp(s_axis_rsp_a),
      .apb_req(apb_req_a),
      .apb_rsp(apb_rsp_a),
      .slot_tick(slot_tick_a),
      .far_credit(far_credit_a),
      .far_credit_at_d(far_credit_at_d_a),
      .far_restarts(far_restarts_a),
      .far_restart_pending(far_restart_pending_a),
      .restart_pending(restart_pending_a),
      .far_delay(cable_delay[1][0]),
      .check_enable(arbiter_checks[0])
  );

  sdl_tb_arbiter_model #(
      .NL(NL),
      .NV(NV),
      .DP(DP),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .NAME("arbiter b")
  ) u_arbiter_b (
      .clk(clk_b),
      .rst_n(rst_n_b),
      .word_valid(word_valid_b),
      .word(word_b),
      .word_err(word_err_b),
      .tx_en(tx_en_b),
      .s_axis_req(s_axis_req_b),
      .s_axis_rsp(s_axis_rsp_b),
      .apb_req(apb_req_b),
      .apb_rsp(apb_rsp_b),
      .slot_tick(slot_tick_b),
      .far_credit(far_credit_b),
      .far_credit_at_d(far_credit_at_d_b),
      .far_restarts(far_restarts_b),
      .far_restart_pending(far_restart_pending_b),
      .restart_pending(restart_pending_b),
      .far_delay(cable_delay[0][0]),
      .check_enable(arbiter_checks[1])
  );

  // TEST HELPERS
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk_a);
  endtask

  task automatic set_cables(input int unsigned delay);
    for (int d = 0; d < ENDS; d++) begin
      for (int l = 0; l < NL; l++) begin
        cable_delay[d][l] = delay + 2 * l;
        cable_phase[d][l] = 700.0 + 400.0 * real'(l) + 900.0 * real'(d);
        cable_offset[d][l] = (7 * l + 13 * d + seed) % 20;
        cable_connected[d][l] = 1;
        cable_invert[d][l] = 0;
        cable_honour_rx_en[d][l] = 1;
        cable_stop_clock[d][l] = 0;
        cable_flip_one_in[d][l] = 0;
        cable_flip_requests[d][l] = 0;
      end
    end
  endtask

  task automatic set_traffic(input bit on, input int unsigned max_bytes, input int unsigned gap,
                             input int unsigned ready);
    for (int e = 0; e < ENDS; e++) begin
      for (int v = 0; v < NV; v++) begin
        source_enable[e][v] = on;
        source_min_bytes[e][v] = 1;
        source_max_bytes[e][v] = max_bytes;
        source_gap[e][v] = gap;
        source_tuser[e][v] = 10;
        source_empty_last[e][v] = 20;
        sink_ready[e][v] = ready;
      end
    end
  endtask

  task automatic stop_sources();
    for (int e = 0; e < ENDS; e++) begin
      for (int v = 0; v < NV; v++) source_enable[e][v] = 0;
      bc_enable[e] = 0;
    end
  endtask

  function automatic bit sources_busy();
    for (int e = 0; e < ENDS; e++) for (int v = 0; v < NV; v++) if (source_busy[e][v]) return 1;
    return 0;
  endfunction

  // Link up is taken from the wire: both ends have closed a frame after the call.
  task automatic wait_link_up(input int unsigned limit, input string what);
    int unsigned frames_a = u_link_a.frames_ended;
    int unsigned frames_b = u_link_b.frames_ended;
    int unsigned waited = 0;
    while (u_link_a.frames_ended == frames_a || u_link_b.frames_ended == frames_b) begin
      @(posedge clk_a);
      if (++waited == limit) begin
        tb_error($sformatf("link not up %0d cycles after %s", limit, what));
        finish_test();
      end
    end
    tb_note($sformatf("link up %0d cycles after %s", waited, what));
  endtask

  task automatic drain(input int unsigned limit);
    int unsigned waited = 0;
    stop_sources();
    while (sources_busy() || u_score_ab.outstanding() != 0 || u_score_ba.outstanding() != 0) begin
      @(posedge clk_a);
      if (++waited == limit) begin
        tb_error($sformatf(
                 "traffic not drained after %0d cycles (%0d and %0d outstanding)",
                 limit,
                 u_score_ab.outstanding(),
                 u_score_ba.outstanding()
                 ));
        return;
      end
    end
    cycles(500);
  endtask

  task automatic power_up(input int unsigned reset_cycles);
    clocks_running = 1;
    cycles(reset_cycles);
    @(posedge clk_a);
    rx_rst_n_a <= '1;
    rst_n_a <= 1'b1;
    @(posedge clk_b);
    rx_rst_n_b <= '1;
    rst_n_b <= 1'b1;
  endtask

  // Both reset inputs go low at once, between clock edges, as an asynchronous reset would.
  task automatic reset_core(input int unsigned which, input int unsigned length);
    #(CLOCK_PERIOD_PS * 0.3);
    if (which == 0) rst_n_a = 1'b0;
    else rst_n_b = 1'b0;
    u_link_a.expect_restart();
    u_link_b.expect_restart();
    fork
      watch_far_end(which);
    join_none
    cycles(length);
    if (which == 0) begin
      @(posedge clk_a);
      rst_n_a <= 1'b1;
    end else begin
      @(posedge clk_b);
      rst_n_b <= 1'b1;
    end
  endtask

  // After a reset of one end, the other end may still start packets until its own lanes
  // leave Active, and those may be discarded by the peer reset.
  task automatic watch_far_end(input int unsigned reset_end);
    int unsigned waited = 0;
    forever begin
      @(posedge clk_a);
      if (reset_end == 0 && lane_active_b == '0) begin
        u_score_ba.allow_loss("end b left Active");
        return;
      end
      if (reset_end == 1 && lane_active_a == '0) begin
        u_score_ab.allow_loss("end a left Active");
        return;
      end
      if (++waited == 100_000) begin
        tb_error("far end lanes never left Active after a core reset");
        return;
      end
    end
  endtask

  // MANAGEMENT MONITORS
  import sdl_tb_reg_pkg::*;

  sdl_tb_reg_model reg_model[ENDS];

  initial begin
    reg_model[0] = new(NL, DP, NV);
    reg_model[1] = new(NL, DP, NV);
  end

  // Everything here is sampled on falling edges, so cycle n holds the values registered at
  // rising edge n without a race against the design.
  localparam int unsigned IRQ_HISTORY = 64;
  longint unsigned mgmt_cycle[ENDS] = '{0, 0};
  logic irq_history[ENDS][IRQ_HISTORY];
  longint unsigned apb_access_cycle[ENDS] = '{0, 0};  // access phase of the last completion
  int unsigned reset_output_faults = 0;

  function automatic void sample_management(input int unsigned which, input logic rst_n,
                                            input logic irq, input logic [NL-1:0] tx_en,
                                            input apb_req_t req, input apb_rsp_t rsp);
    mgmt_cycle[which]++;
    irq_history[which][mgmt_cycle[which]%IRQ_HISTORY] = irq;
    if (req.psel && req.penable && rsp.pready === 1'b1) apb_access_cycle[which] = mgmt_cycle[which];
    if (mgmt_cycle[which] > 3 && rst_n === 1'b0 && (irq !== 1'b0 || tx_en !== '0)) begin
      if (++reset_output_faults <= 10) begin
        tb_error($sformatf(
                 "end %s: irq %b tx_en %b while rst_n is low", which == 0 ? "a" : "b", irq, tx_en));
      end
    end
  endfunction

  always @(negedge clk_a) sample_management(0, rst_n_a, irq_a, tx_en_a, apb_req_a, apb_rsp_a);
  always @(negedge clk_b) sample_management(1, rst_n_b, irq_b, tx_en_b, apb_req_b, apb_rsp_b);

  sdl_tb_ack_monitor #(
      .NL(NL)
  ) u_ack_a (
      .clk(clk_a),
      .word_valid(word_valid_a),
      .word(word_a),
      .word_err(word_err_a)
  );

  sdl_tb_ack_monitor #(
      .NL(NL)
  ) u_ack_b (
      .clk(clk_b),
      .word_valid(word_valid_b),
      .word(word_b),
      .word_err(word_err_b)
  );

  // CREDIT BOOST
  // Turns the next FCT of one VC on lane 0 of one direction into an FCT of another VC with
  // a chosen multiplier, and puts the matching CRC into its END, so that the receiving end
  // gets credit that the sender never announced for that VC. The start word's parameters
  // are decoded from tx_data a quarter cycle after the edge, in time for the cable, which
  // takes the replacement at the next falling edge.
  bit boost_armed[ENDS] = '{0, 0};
  bit boost_done[ENDS] = '{0, 0};
  int unsigned boost_from_vc[ENDS];
  int unsigned boost_to_vc[ENDS];
  int unsigned boost_multiplier[ENDS];
  logic [15:0] boost_old_param[ENDS];
  logic [15:0] boost_new_param[ENDS];
  int unsigned boost_stage[ENDS] = '{0, 0};  // 0 watch, 1 start seen, 2 parameters, 3 END
  sdl_tb_line_code boost_code[ENDS];

  initial begin
    boost_code[0] = new();
    boost_code[1] = new();
  end

  task automatic arm_credit_boost(input int unsigned direction, input int unsigned from_vc,
                                  input int unsigned to_vc, input int unsigned multiplier);
    boost_from_vc[direction] = from_vc;
    boost_to_vc[direction] = to_vc;
    boost_multiplier[direction] = multiplier;
    boost_stage[direction] = 0;
    boost_done[direction] = 0;
    cable_replace_type[direction][0] = CW_CHAR_SFCT;
    cable_replace_requests[direction][0] = cable_replaced[direction][0] + 1;
    boost_armed[direction] = 1;
  endtask

  function automatic void boost_step(input int unsigned d, input logic enabled,
                                     input logic [19:0] data);
    sdl_tb_char_t first;
    sdl_tb_char_t second;
    bit first_bad;
    bit second_bad;
    logic [15:0] param;
    if (enabled !== 1'b1) begin
      boost_code[d].lose_disparity();
      return;
    end
    first  = boost_code[d].decode(data[9:0], first_bad);
    second = boost_code[d].decode(data[19:10], second_bad);
    if (!boost_armed[d]) return;
    case (boost_stage[d])
      0: begin
        if (first.valid && first.k && first.value == K28_7 && second.valid && !second.k &&
            second.value == CW_CHAR_SFCT)
          boost_stage[d] = 1;
      end
      1: begin
        // An FCT of another VC goes through unchanged, and the next SFCT is armed.
        param = {second.value, first.value};
        boost_old_param[d] = param;
        if (32'(param[10:8]) == boost_from_vc[d]) begin
          param[10:8] = 3'(boost_to_vc[d]);
          param[15:11] = 5'(boost_multiplier[d]);
          boost_stage[d] = 2;
        end else begin
          cable_replace_requests[d][0]++;
          boost_stage[d] = 0;
        end
        boost_new_param[d] = param;
        cable_replace_param[d][0] = param;
      end
      2: begin
        cable_replace_type[d][0] = CW_CHAR_END;
        cable_replace_param[d][0] = frame_crc_bits(16'hFFFF, 36'(boost_new_param[d]), 16);
        cable_replace_requests[d][0]++;
        boost_stage[d] = 3;
      end
      default: begin
        if (cable_replaced[d][0] == cable_replace_requests[d][0]) begin
          boost_armed[d] = 0;
          boost_done[d] = 1;
          cable_replace_type[d][0] = '0;
        end
      end
    endcase
  endfunction

  always @(posedge clk_a) begin
    #(CLOCK_PERIOD_PS * 0.25);
    boost_step(0, tx_en_a[0], tx_data_a[0]);
  end

  always @(posedge clk_b) begin
    #(CLOCK_PERIOD_PS * 0.25);
    boost_step(1, tx_en_b[0], tx_data_b[0]);
  end

  // POLARITY SWAP
  // Turns the next idle or FCT frame of one direction into a frame of the other polarity,
  // with the CRC of its END to match, so the far end receives a good frame that only the
  // polarity bit sets apart. The words are decoded from tx_data a quarter cycle after the
  // edge on every lane, and the cable of the lane that carries each word takes the
  // replacement at the next falling edge, as for the credit boost.
  bit swap_armed[ENDS] = '{0, 0};
  bit swap_done[ENDS] = '{0, 0};
  logic [7:0] swap_type[ENDS];  // type character of the start word
  int unsigned swap_stage[ENDS] = '{0, 0};  // 0 watch, 1 start word, 2 parameters, 3 END
  int unsigned swap_start_lane[ENDS];
  int unsigned swap_end_lane[ENDS];
  bit swap_end_armed[ENDS];
  logic [15:0] swap_param[ENDS];  // start word parameters as sent on the line
  sdl_tb_line_code swap_code[ENDS][NL];
  bit swap_second_half[ENDS][NL];

  initial begin
    for (int d = 0; d < ENDS; d++) begin
      for (int l = 0; l < NL; l++) begin
        swap_code[d][l] = new();
        swap_second_half[d][l] = 0;
      end
    end
  end

  task automatic arm_polarity_swap(input int unsigned direction, input logic [7:0] start_type);
    swap_type[direction] = start_type;
    swap_stage[direction] = 0;
    swap_end_armed[direction] = 0;
    swap_done[direction] = 0;
    swap_armed[direction] = 1;
  endtask

  function automatic void swap_end_param(input int unsigned d);
    cable_replace_param[d][swap_end_lane[d]] = frame_crc_bits(16'hFFFF, 36'(swap_param[d]), 16);
  endfunction

  function automatic void swap_step(input int unsigned d, input logic [NL-1:0] enabled,
                                    input logic [NL-1:0][19:0] data);
    sdl_tb_char_t first;
    sdl_tb_char_t second;
    bit first_bad;
    bit second_bad;
    bit parameters;
    for (int l = 0; l < NL; l++) begin
      if (enabled[l] !== 1'b1) begin
        swap_code[d][l].lose_disparity();
        swap_second_half[d][l] = 0;
        continue;
      end
      first = swap_code[d][l].decode(data[l][9:0], first_bad);
      second = swap_code[d][l].decode(data[l][19:10], second_bad);
      parameters = swap_second_half[d][l];
      swap_second_half[d][l] = first.valid && first.k && first.value == K28_7;
      if (!swap_armed[d]) continue;

      // start word, then its parameters on the same lane
      if (swap_stage[d] == 0 && swap_second_half[d][l] && second.valid && !second.k &&
          second.value == swap_type[d]) begin
        swap_stage[d] = 1;
        swap_start_lane[d] = l;
        cable_replace_type[d][l] = swap_type[d];
        cable_replace_requests[d][l] = cable_replaced[d][l] + 1;
      end else if (swap_stage[d] == 1 && parameters && l == swap_start_lane[d]) begin
        swap_param[d] = {second.value, first.value} ^ 16'h0080;
        cable_replace_param[d][l] = swap_param[d];
        swap_stage[d] = 2;
        if (swap_end_armed[d]) swap_end_param(d);
      end

      // The END can share a column with the start word on another lane, so it is armed as
      // soon as it shows and given its CRC once the parameters are known.
      if (swap_stage[d] >= 1 && !swap_end_armed[d] && swap_second_half[d][l] && second.valid &&
          !second.k && second.value == CW_CHAR_END && !(swap_stage[d] == 1 &&
          l == swap_start_lane[d])) begin
        swap_end_armed[d] = 1;
        swap_end_lane[d] = l;
        cable_replace_type[d][l] = CW_CHAR_END;
        // The start word's replacement may not show in cable_replaced yet.
        if (l == swap_start_lane[d]) cable_replace_requests[d][l]++;
        else cable_replace_requests[d][l] = cable_replaced[d][l] + 1;
        if (swap_stage[d] == 2) swap_end_param(d);
      end
    end

    if (swap_stage[d] == 2 && swap_end_armed[d]) swap_stage[d] = 3;
    if (swap_stage[d] == 3 &&
        cable_replaced[d][swap_end_lane[d]] == cable_replace_requests[d][swap_end_lane[d]] &&
        cable_replaced[d][swap_start_lane[d]] == cable_replace_requests[d][swap_start_lane[d]])
    begin
      swap_armed[d] = 0;
      swap_done[d] = 1;
      for (int l = 0; l < NL; l++) cable_replace_type[d][l] = '0;
    end
  endfunction

  always @(posedge clk_a) begin
    #(CLOCK_PERIOD_PS * 0.25);
    swap_step(0, tx_en_a, tx_data_a);
  end

  always @(posedge clk_b) begin
    #(CLOCK_PERIOD_PS * 0.25);
    swap_step(1, tx_en_b, tx_data_b);
  end

  // DATA FRAME STARTS
  // New or resent SDF words per VC on each transmit stream, with the register block's
  // cycle count of the last one.
  longint unsigned sdf_count[ENDS][MAX_VCS];
  longint unsigned sdf_cycle[ENDS][MAX_VCS];

  initial begin
    for (int e = 0; e < ENDS; e++) begin
      for (int v = 0; v < MAX_VCS; v++) begin
        sdf_count[e][v] = 0;
        sdf_cycle[e][v] = 0;
      end
    end
  end

  function automatic void note_sdf(input int unsigned which, input logic [NL-1:0] valid,
                                   input sdl_word_t [NL-1:0] words, input logic [NL-1:0] errors);
    for (int l = 0; l < NL; l++) begin
      if (valid[l] === 1'b1 && errors[l] !== 1'b1 && is_cw(words[l]) &&
          cw_of(words[l].data) == CW_SDF) begin
        sdf_count[which][words[l].data[26:24]]++;
        sdf_cycle[which][words[l].data[26:24]] = mgmt_cycle[which];
      end
    end
  endfunction

  always @(posedge clk_a) note_sdf(0, word_valid_a, word_a, word_err_a);
  always @(posedge clk_b) note_sdf(1, word_valid_b, word_b, word_err_b);

  // REGISTERS
  // Offsets and fields from the register map in the interface document.
  localparam logic [11:0] REG_CONFIG = 12'h000;
  localparam logic [11:0] REG_LINK_STATUS = 12'h00C;
  localparam logic [11:0] REG_LANE_CTRL = 12'h100;  // lane 0, lanes follow at a stride
  localparam logic [11:0] REG_LANE_STATUS = 12'h104;
  localparam logic [11:0] REG_LANE_STRIDE = 12'h020;
  localparam int unsigned LANE_START_BIT = 0;
  localparam int unsigned AUTO_START_BIT = 1;
  localparam int unsigned RX_INVERTED_BIT = 4;

  task automatic read_register(input int unsigned which, input logic [11:0] address,
                               output logic [31:0] value);
    if (which == 0) u_apb_a.read(address, value);
    else u_apb_b.read(address, value);
  endtask

  // CONFIG holds lanes, datapath words and VCs in bits 3:0, 7:4 and 11:8.
  function automatic void check_config(input string end_name, input logic [31:0] value);
    logic [31:0] expected = {20'd0, 4'(NV), 4'(DP), 4'(NL)};
    if (value !== expected) begin
      tb_error($sformatf("%s: CONFIG reads %08x, expected %08x", end_name, value, expected));
    end
  endfunction

  task automatic check_lane_state(input int unsigned which, input int unsigned lane,
                                  input sdl_lane_state_e state, input bit inverted);
    logic [31:0] value;
    read_register(which, REG_LANE_STATUS + 12'(lane) * REG_LANE_STRIDE, value);
    if (value[3:0] != state || value[RX_INVERTED_BIT] != inverted) begin
      tb_error($sformatf(
               "end %s lane %0d: LANE_STATUS %08x, expected state %0d inverted %b",
               which == 0 ? "a" : "b",
               lane,
               value,
               state,
               inverted
               ));
    end
  endtask

  // Lanes join the transmit mask one by one, so the mask is polled for a while.
  task automatic check_link_up(input int unsigned which);
    logic [31:0] value;
    for (int attempt = 0; attempt < 200; attempt++) begin
      read_register(which, REG_LINK_STATUS, value);
      if (value[0] === 1'b1 && value[8+:NL] == '1) return;
      cycles(100);
    end
    tb_error($sformatf(
             "end %s: LINK_STATUS %08x, expected the link up on every lane",
             which == 0 ? "a" : "b",
             value
             ));
  endtask

  task automatic set_lane_start(input int unsigned which, input int unsigned lane,
                                input bit lane_start, input bit auto_start);
    logic [31:0] value;
    logic [11:0] address;
    address = REG_LANE_CTRL + 12'(lane) * REG_LANE_STRIDE;
    if (which == 0) u_apb_a.read(address, value);
    else u_apb_b.read(address, value);
    value[LANE_START_BIT] = lane_start;
    value[AUTO_START_BIT] = auto_start;
    if (which == 0) u_apb_a.write(address, value);
    else u_apb_b.write(address, value);
  endtask

  // TESTS
  // Each group of tests sits in its own file and claims the names it knows.
  `include "link_tests.svh"
  `include "retry_tests.svh"
  `include "lane_tests.svh"
  `include "qos_tests.svh"
  `include "mgmt_tests.svh"

  task automatic run_test();
    bit found;
    run_link_test(found);
    if (!found) run_retry_test(found);
    if (!found) run_lane_test(found);
    if (!found) run_qos_test(found);
    if (!found) run_mgmt_test(found);
    if (!found) tb_error($sformatf("unknown test %s", test_name));
  endtask

  // COVER POINTS
  sdl_tb_cover #(
      .NL  (NL),
      .NV  (NV),
      .NAME("cover a_to_b")
  ) u_cover_a_to_b (
      .clk(clk_a),
      .near_rst_n(rst_n_a),
      .far_rst_n(rst_n_b),
      .word_valid(word_valid_a),
      .word(word_a),
      .word_err(word_err_a),
      .open_kind(u_link_a.open_kind),
      .open_param(u_link_a.open_param),
      .open_resent(u_link_a.open_resent),
      .data_new(u_link_a.data_new),
      .data_resent(u_link_a.data_resent),
      .nack_words(u_link_a.nack_words),
      .nack_polarity(u_link_a.nack_polarity),
      .full_words(u_link_a.full_words),
      .polarity_flips(u_link_a.polarity_flips),
      .frames_ended(u_link_a.frames_ended),
      .lane_losses(u_link_a.lane_losses),
      .aborts(u_link_a.aborts),
      .align_mask(u_link_a.align_mask),
      .lane_down(u_link_a.lane_down),
      .aim_kind(u_link_a.aim_kind),
      .aim_index(u_link_a.aim_index),
      .aim_resend_only(u_link_a.aim_resend_only),
      .aim_hit(u_link_a.aim_hit),
      .aimed_frames(u_link_a.aimed_frames),
      .aimed_words(u_link_a.aimed_words),
      .sent_words(u_link_a.sent_words),
      .far_frames_ended(u_link_b.frames_ended),
      .far_lane_down(u_link_b.lane_down),
      .far_credit_words(u_link_b.credit_words),
      .near_bc_valid(s_bc_req_a.valid),
      .near_bc_ready(s_bc_rsp_a.ready),
      .far_bc_valid(m_bc_req_b.valid),
      .far_bc_ready(m_bc_rsp_b.ready),
      .far_rx_clk(rx_clk_b),
      .far_rx_data(rx_data_b),
      .far_rx_los(rx_los_b),
      .far_rx_en(rx_en_b),
      .slot(u_arbiter_a.slot),
      .slot_table(u_arbiter_a.slot_table)
  );

  sdl_tb_cover #(
      .NL  (NL),
      .NV  (NV),
      .NAME("cover b_to_a")
  ) u_cover_b_to_a (
      .clk(clk_b),
      .near_rst_n(rst_n_b),
      .far_rst_n(rst_n_a),
      .word_valid(word_valid_b),
      .word(word_b),
      .word_err(word_err_b),
      .open_kind(u_link_b.open_kind),
      .open_param(u_link_b.open_param),
      .open_resent(u_link_b.open_resent),
      .data_new(u_link_b.data_new),
      .data_resent(u_link_b.data_resent),
      .nack_words(u_link_b.nack_words),
      .nack_polarity(u_link_b.nack_polarity),
      .full_words(u_link_b.full_words),
      .polarity_flips(u_link_b.polarity_flips),
      .frames_ended(u_link_b.frames_ended),
      .lane_losses(u_link_b.lane_losses),
      .aborts(u_link_b.aborts),
      .align_mask(u_link_b.align_mask),
      .lane_down(u_link_b.lane_down),
      .aim_kind(u_link_b.aim_kind),
      .aim_index(u_link_b.aim_index),
      .aim_resend_only(u_link_b.aim_resend_only),
      .aim_hit(u_link_b.aim_hit),
      .aimed_frames(u_link_b.aimed_frames),
      .aimed_words(u_link_b.aimed_words),
      .sent_words(u_link_b.sent_words),
      .far_frames_ended(u_link_a.frames_ended),
      .far_lane_down(u_link_a.lane_down),
      .far_credit_words(u_link_a.credit_words),
      .near_bc_valid(s_bc_req_b.valid),
      .near_bc_ready(s_bc_rsp_b.ready),
      .far_bc_valid(m_bc_req_a.valid),
      .far_bc_ready(m_bc_rsp_a.ready),
      .far_rx_clk(rx_clk_a),
      .far_rx_data(rx_data_a),
      .far_rx_los(rx_los_a),
      .far_rx_en(rx_en_a),
      .slot(u_arbiter_b.slot),
      .slot_table(u_arbiter_b.slot_table)
  );

  // REPORT
  task automatic finish_test();
    u_score_ab.finish();
    u_score_ba.finish();
    $display("wire a: %s", u_link_a.summary());
    $display("wire b: %s", u_link_b.summary());
    $display("wire a NACK spacing: %s", u_link_a.nack_summary());
    $display("wire b NACK spacing: %s", u_link_b.nack_summary());
    for (int v = 0; v < NV; v++) begin
      $display("vc%0d payload words against far credit: a %0d of %0d, b %0d of %0d", v,
               u_link_a.sent_words[v], u_link_b.credit_words[v], u_link_b.sent_words[v],
               u_link_a.credit_words[v]);
    end
    $display("%s", u_arbiter_a.summary());
    $display("%s", u_arbiter_b.summary());
    $display("reset port checks %0d, cycles %0d", reset_checks, cycle_count);
    if (error_count == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, error_count);
    $finish;
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TIMEOUT=%d", timeout_cycles));
    set_cables(40);
    set_traffic(0, 64, 20, 80);
    for (int e = 0; e < ENDS; e++) begin
      bc_enable[e] = 0;
      bc_gap[e] = 50;
      bc_ready[e] = 80;
    end
    $display("test %s seed %0d lanes %0d vcs %0d", test_name, seed, NL, NV);
    run_test();
    finish_test();
  end

endmodule
