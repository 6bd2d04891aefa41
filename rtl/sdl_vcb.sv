// Virtual channel buffers with their AXI4-Stream, broadcast and flow-control ports.
module sdl_vcb
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    parameter type axis_req_t = sdl_axis64_req_t,
    parameter type axis_rsp_t = sdl_axis_rsp_t,
    localparam int unsigned NV = CFG.num_vcs,
    localparam int unsigned DP = CFG.dp_words
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n, // ready registers, released one cycle before rst_n

    // packet ports
    input  axis_req_t [NV-1:0] s_axis_req,
    output axis_rsp_t [NV-1:0] s_axis_rsp,
    output axis_req_t [NV-1:0] m_axis_req,
    input  axis_rsp_t [NV-1:0] m_axis_rsp,

    // broadcast ports
    input  sdl_bc_req_t s_bc_req,
    output sdl_bc_rsp_t s_bc_rsp,
    output sdl_bc_req_t m_bc_req,
    input  sdl_bc_rsp_t m_bc_rsp,

    // frame builder
    input  logic          [VC_W-1:0]               txb_vc,
    input  logic          [     1:0]               txb_take,
    output sdl_word_t     [  DP-1:0]               txb_words,
    output logic          [  DP-1:0]               txb_avail,
    input  sdl_vc_words_t                          txb_commit,
    input  logic                                   txb_rollback_valid,
    input  logic          [VC_W-1:0]               txb_rollback_vc,
    output logic          [  NV-1:0][CREDIT_W-1:0] txb_words_ready,
    output sdl_fct_t                               fct_req,
    input  logic                                   fct_take,
    output sdl_bc_req_t                            bc_req,
    input  logic                                   bc_take,
    input  logic                                   bc_room,
    output logic                                   bc_waiting,

    // frame receiver
    input  sdl_word_t   [  DP-1:0] rxd_words,
    input  logic        [  DP-1:0] rxd_valid,
    input  logic        [VC_W-1:0] rxd_vc,
    input  sdl_bc_req_t            bc_rx,
    output logic                   bc_exit,

    // link
    input  logic        link_up,
    input  logic        dll_reset,
    output sdl_vcb_ev_t ev
);

  localparam int unsigned RX_PTR_W = $clog2(CFG.rx_vc_words) + 1;

  if (NV < 1 || NV > MAX_VCS || DP < 1 || DP > MAX_DP) begin : g_cfg_check
    $error("sdl_vcb: 1 to 8 VCs and 1 or 2 datapath words are supported");
  end

  // TRANSMIT BUFFERS
  sdl_word_t [NV-1:0][DP-1:0] head_words;
  logic [NV-1:0][DP-1:0] head_avail;

  for (genvar v = 0; v < NV; v++) begin : g_tx
    logic selected;
    assign selected = txb_vc == VC_W'(v);

    sdl_vcb_tx #(
        .CFG(CFG),
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t)
    ) u_tx (
        .clk(clk),
        .rst_n(rst_n),
        .port_rst_n(port_rst_n),
        .s_axis_req(s_axis_req[v]),
        .s_axis_rsp(s_axis_rsp[v]),
        .head_words(head_words[v]),
        .head_avail(head_avail[v]),
        .take(selected ? txb_take : 2'd0),
        .commit_valid(txb_commit.valid && txb_commit.vc == VC_W'(v)),
        .commit_words(txb_commit.words),
        .rollback(txb_rollback_valid && txb_rollback_vc == VC_W'(v)),
        .dll_reset(dll_reset),
        .words_ready(txb_words_ready[v])
    );
  end

  // head words of the VC that the frame builder has selected
  always_comb begin
    txb_words = '0;
    txb_avail = '0;
    for (int v = 0; v < NV; v++) begin
      if (txb_vc == VC_W'(v)) begin
        txb_words = head_words[v];
        txb_avail = head_avail[v];
      end
    end
  end

  // RECEIVE BUFFERS
  logic [NV-1:0][RX_PTR_W-1:0] used_words;
  logic [NV-1:0] overflow;

  for (genvar v = 0; v < NV; v++) begin : g_rx
    sdl_vcb_rx #(
        .CFG(CFG),
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t)
    ) u_rx (
        .clk(clk),
        .rst_n(rst_n),
        .in_words(rxd_words),
        .in_valid((rxd_vc == VC_W'(v)) ? rxd_valid : '0),
        .dll_reset(dll_reset),
        .m_axis_req(m_axis_req[v]),
        .m_axis_rsp(m_axis_rsp[v]),
        .used_words(used_words[v]),
        .overflow(overflow[v])
    );
  end

  // FLOW CONTROL TOKENS
  sdl_vcb_fct #(
      .CFG(CFG)
  ) u_fct (
      .clk(clk),
      .rst_n(rst_n),
      .used_words(used_words),
      .rxd_valid(rxd_valid),
      .rxd_vc(rxd_vc),
      .link_up(link_up),
      .dll_reset(dll_reset),
      .fct_req(fct_req),
      .fct_take(fct_take)
  );

  // BROADCASTS
  logic bc_lost_valid;
  logic [2:0] bc_lost;

  sdl_vcb_bc #(
      .CFG(CFG)
  ) u_bc (
      .clk(clk),
      .rst_n(rst_n),
      .port_rst_n(port_rst_n),
      .s_bc_req(s_bc_req),
      .s_bc_rsp(s_bc_rsp),
      .bc_req(bc_req),
      .bc_take(bc_take),
      .bc_room(bc_room),
      .bc_waiting(bc_waiting),
      .bc_rx(bc_rx),
      .bc_exit(bc_exit),
      .m_bc_req(m_bc_req),
      .m_bc_rsp(m_bc_rsp),
      .dll_reset(dll_reset),
      .lost_valid(bc_lost_valid),
      .lost_count(bc_lost)
  );

  // EVENTS
  always_comb begin
    ev = '0;
    ev.ev_rx_overflow[NV-1:0] = overflow;
    ev.ev_bc_lost_valid = bc_lost_valid;
    ev.bc_lost = bc_lost;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  logic [DP:0] avail_pad;
  logic [DP:0] take_mask;
  assign avail_pad = {1'b0, txb_avail};
  assign take_mask = ((DP + 1)'(1) << txb_take) - 1'b1;

  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(txb_take) <= DP && (take_mask & ~avail_pad) == '0)
  else $error("sdl_vcb: take beyond the words offered");

  a_avail_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) ((avail_pad + 1'b1) & avail_pad) == '0)
  else $error("sdl_vcb: offered words not contiguous");

  a_txb_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) txb_take != '0 |-> 32'(txb_vc) < NV)
  else $error("sdl_vcb: take from a VC that is not built");

  a_commit_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) txb_commit.valid |-> 32'(txb_commit.vc) < NV)
  else $error("sdl_vcb: commit for a VC that is not built");

  a_rollback_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_rollback_valid |-> 32'(txb_rollback_vc) < NV)
  else $error("sdl_vcb: rollback for a VC that is not built");

  a_no_take_on_rollback :
  assert property (@(posedge clk) disable iff (!rst_n)
      txb_rollback_valid && txb_take != '0 |-> txb_rollback_vc != txb_vc)
  else $error("sdl_vcb: take from a VC in the cycle of its rollback");

  a_rxd_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_valid != '0 |-> 32'(rxd_vc) < NV)
  else $error("sdl_vcb: receive words for a VC that is not built");

  a_rxd_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      (({1'b0, rxd_valid} + 1'b1) & {1'b0, rxd_valid}) == '0)
  else $error("sdl_vcb: receive words not contiguous");
`endif
`endif

endmodule
