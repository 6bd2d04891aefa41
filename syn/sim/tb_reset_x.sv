// Takes a build top netlist from X through reset and checks that its control outputs are known.
`timescale 1ps / 1ps

module tb_reset_x #(
    parameter int NL = 1,
    parameter int NV = 2,
    parameter int DP = 1
);

  // PORT LAYOUT
  // Bit positions of the packed port structs of sdl_pkg, first field at the top.
  localparam int AXIS_W = 3 + 36 * DP;  // tvalid, tdata, tkeep, tlast, tuser
  localparam int BC_W = 73;  // valid, delayed, channel, 8 data bytes
  localparam int APB_REQ_W = 54;  // psel, penable, pwrite, paddr, pwdata, pstrb, pprot
  localparam int APB_RSP_W = 34;  // pready, prdata, pslverr

  localparam int PERIOD = 3200;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2000;
  localparam int READ_AT = 200;
  localparam int MAX_REPORTS = 20;
  localparam logic [31:0] CONFIG_VALUE = NV * 256 + DP * 16 + NL;

  logic clk = 1'b0;
  logic rst_n;
  logic [NL-1:0] rx_clk = '0;
  logic [NL-1:0] rx_rst_n;
  logic [NL*20-1:0] tx_data;
  logic [NL-1:0] tx_en;
  logic [NL*20-1:0] rx_data;
  logic [NL-1:0] rx_en;
  logic [NL-1:0] rx_los;
  logic [NV*AXIS_W-1:0] s_axis_req;
  logic [NV-1:0] s_axis_rsp;
  logic [NV*AXIS_W-1:0] m_axis_req;
  logic [NV-1:0] m_axis_rsp;
  logic [BC_W-1:0] s_bc_req;
  logic s_bc_rsp;
  logic [BC_W-1:0] m_bc_req;
  logic m_bc_rsp;
  logic [APB_REQ_W-1:0] apb_req;
  logic [APB_RSP_W-1:0] apb_rsp;
  logic slot_tick;
  logic irq;

  `SDL_GLS_TOP u_codec (
      .clk(clk),
      .rst_n(rst_n),
      .tx_data(tx_data),
      .tx_en(tx_en),
      .rx_clk(rx_clk),
      .rx_rst_n(rx_rst_n),
      .rx_data(rx_data),
      .rx_en(rx_en),
      .rx_los(rx_los),
      .s_axis_req(s_axis_req),
      .s_axis_rsp(s_axis_rsp),
      .m_axis_req(m_axis_req),
      .m_axis_rsp(m_axis_rsp),
      .s_bc_req(s_bc_req),
      .s_bc_rsp(s_bc_rsp),
      .m_bc_req(m_bc_req),
      .m_bc_rsp(m_bc_rsp),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .slot_tick(slot_tick),
      .irq(irq)
  );

  // CLOCKS AND LOOPBACK
  // Each lane's transmit data comes back on its own receive clock, a fixed phase after clk,
  // so the receive path and the initialization state machines run after reset.
  always #(PERIOD / 2) clk = !clk;

  genvar l;
  for (l = 0; l < NL; l = l + 1) begin : g_lane
    always @(clk) rx_clk[l] <= #(300 + 300 * l) clk;
    always @(posedge rx_clk[l]) rx_data[l*20+:20] <= tx_data[l*20+:20];
  end

  // CHECKS
  // Sampled on falling edges, half a period away from every clock edge.
  int unsigned unknowns = 0;
  int unsigned checked = 0;
  int unsigned errors = 0;
  bit checking = 0;

  function automatic bit unknown(input logic [127:0] value);
    return ^value === 1'bx;
  endfunction

  task automatic finish_check();
    $display("%0d cycles checked, %0d unknown output values", checked, unknowns);
    if (unknowns == 0 && errors == 0) $display("PASS reset_x");
    else $display("FAIL reset_x (%0d unknown, %0d errors)", unknowns, errors);
    $finish;
  endtask

  // The run ends at the last report, because a netlist that is still X gives one every cycle.
  task automatic report(input string name, input int index, input logic [127:0] value);
    unknowns++;
    $display("%0t: %s[%0d] is %0h after reset", $time, name, index, value);
    if (unknowns == MAX_REPORTS) finish_check();
  endtask

  always @(negedge clk) begin
    if (checking) begin
      checked++;
      for (int v = 0; v < NV; v++) begin
        if (unknown(s_axis_rsp[v])) report("s_axis tready", v, s_axis_rsp[v]);
        if (unknown(m_axis_req[v*AXIS_W+AXIS_W-1])) begin
          report("m_axis tvalid", v, m_axis_req[v*AXIS_W+AXIS_W-1]);
        end
      end
      if (unknown(s_bc_rsp)) report("s_bc ready", 0, s_bc_rsp);
      if (unknown(m_bc_req[BC_W-1])) report("m_bc valid", 0, m_bc_req[BC_W-1]);
      if (unknown(apb_rsp[APB_RSP_W-1])) report("pready", 0, apb_rsp[APB_RSP_W-1]);
      if (unknown(apb_rsp[0])) report("pslverr", 0, apb_rsp[0]);
      if (unknown(irq)) report("irq", 0, irq);
      for (int n = 0; n < NL; n++) begin
        if (unknown(tx_en[n])) report("tx_en", n, tx_en[n]);
        if (unknown(rx_en[n])) report("rx_en", n, rx_en[n]);
        if (tx_en[n] === 1'b1 && unknown(tx_data[n*20+:20])) report("tx_data", n, tx_data[n*20+:20]);
      end
    end
  end

  // APB READ
  task automatic read_config();
    logic [31:0] value;
    int unsigned waited = 0;
    @(negedge clk);
    apb_req = '0;
    apb_req[APB_REQ_W-1] = 1'b1;  // psel
    @(negedge clk);
    apb_req[APB_REQ_W-2] = 1'b1;  // penable
    @(posedge clk);
    while (apb_rsp[APB_RSP_W-1] !== 1'b1 && waited < 16) begin
      waited++;
      @(posedge clk);
    end
    value = apb_rsp[32:1];
    if (apb_rsp[APB_RSP_W-1] !== 1'b1) begin
      $display("CONFIG read got no pready");
      errors++;
    end else if (value !== CONFIG_VALUE || apb_rsp[0] !== 1'b0) begin
      $display("CONFIG reads %h with pslverr %b, expected %h", value, apb_rsp[0], CONFIG_VALUE);
      errors++;
    end
    @(negedge clk);
    apb_req = '0;
  endtask

  // SEQUENCE
  // Inputs are known from the start and every state element starts at X. Without
  // +NO_RESET, both resets fall at the first falling edge and rise together after
  // RESET_CYCLES clock edges. +NO_RESET holds them high throughout, which must fail.
  initial begin
    bit no_reset;
    no_reset = $test$plusargs("NO_RESET");
    rst_n = 1'b1;
    rx_rst_n = '1;
    rx_los = '0;
    s_axis_req = '0;
    m_axis_rsp = '1;
    s_bc_req = '0;
    m_bc_rsp = 1'b1;
    apb_req = '0;
    slot_tick = 1'b0;
    $display("checking s_axis tready and m_axis tvalid of %0d VCs, s_bc ready, m_bc valid,", NV);
    $display("pready, pslverr, irq, and tx_en, rx_en and tx_data (while tx_en) of %0d lanes", NL);

    @(negedge clk);
    if (!no_reset) begin
      rst_n = 1'b0;
      rx_rst_n = '0;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    rx_rst_n = '1;
    checking = 1;

    repeat (READ_AT) @(posedge clk);
    read_config();
    repeat (CHECK_CYCLES - READ_AT) @(posedge clk);
    checking = 0;

    if (checked < CHECK_CYCLES) begin
      $display("only %0d cycles checked", checked);
      errors++;
    end
    finish_check();
  end

endmodule
