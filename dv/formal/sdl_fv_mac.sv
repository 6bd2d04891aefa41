// Proof harness for the MAC: no VC is granted beyond the credit that the far end announced.
module sdl_fv_mac
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    parameter int unsigned MODEL_W = 13,  // announced credit is kept below 2 ** MODEL_W
    parameter bit BUFFER_RULE = 1'b0,  // FCTs keep to the far receive buffer
    localparam int unsigned NV = CFG.num_vcs,
    localparam int unsigned VC_INDEX_W = (NV > 1) ? $clog2(NV) : 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input sdl_fct_t                                fct_rx,
    input logic          [   NV-1:0][CREDIT_W-1:0] txb_words_ready,
    input logic          [      1:0]               txb_take,
    input logic          [ VC_W-1:0]               txb_vc,
    input logic          [LEN_W+4:0]               retry_free_words,
    input logic                                    take_request,
    input sdl_vc_words_t                           refund,
    input sdl_vc_words_t                           frame_done,
    input logic                                    dll_reset,
    input logic                                    link_up,
    input logic                                    slot_tick,
    input sdl_mac_ctrl_t                           ctrl,
    input sdl_slot_wr_t                            slot_wr
);

  localparam logic [MODEL_W-1:0] MODEL_MAX = '1;
  localparam int unsigned FCT_SHIFT = $clog2(FCT_UNIT_WORDS);

  sdl_grant_t                                grant;
  logic                                      grant_take;
  logic                                      slot_cut;
  logic          [MAX_VCS-1:0]               slot_mask;
  logic          [     NV-1:0][CREDIT_W-1:0] credit;
  sdl_mac_stat_t                             stat;
  // verilator lint_off UNUSEDSIGNAL
  logic          [MAX_VCS-1:0]               slot_read_mask;  // table read port, not used here
  // verilator lint_on UNUSEDSIGNAL

  // A frame is taken only while a grant is offered.
  assign grant_take = take_request && grant.valid;

  sdl_mac #(
      .CFG(CFG)
  ) u_mac (
      .clk             (clk),
      .rst_n           (rst_n),
      .fct_rx          (fct_rx),
      .txb_words_ready (txb_words_ready),
      .txb_take        (txb_take),
      .txb_vc          (txb_vc),
      .retry_free_words(retry_free_words),
      .grant           (grant),
      .grant_take      (grant_take),
      .refund          (refund),
      .frame_done      (frame_done),
      .dll_reset       (dll_reset),
      .link_up         (link_up),
      .slot_tick       (slot_tick),
      .slot_cut        (slot_cut),
      .slot_mask       (slot_mask),
      .ctrl            (ctrl),
      .slot_wr         (slot_wr),
      .slot_read       (1'b0),
      .slot_read_index ('0),
      .slot_read_mask  (slot_read_mask),
      .credit          (credit),
      .stat            (stat)
  );

  // CREDIT MODEL
  // The far end's announced room, less the words taken, plus the words refunded. It does
  // not saturate, and it adds a refund in full in the cycle after its pulse.
  logic                                take;
  sdl_vc_words_t                       refund_q;
  logic          [NV-1:0][MODEL_W-1:0] model_q;
  logic          [NV-1:0][MODEL_W-1:0] model_next;
  logic          [NV-1:0][ CREDIT_W:0] open_q;  // taken and not yet reported
  logic          [NV-1:0][ CREDIT_W:0] open_next;
  logic          [NV-1:0][MODEL_W+1:0] gained;

  assign take = grant_take && !dll_reset;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      logic [ MODEL_W+1:0] total;
      logic [CREDIT_W+1:0] open_total;
      total = (MODEL_W + 2)'(model_q[v]);
      if (fct_rx.valid && 32'(fct_rx.vc) == v) begin
        total = total + ((MODEL_W + 2)'(fct_rx.mult) << FCT_SHIFT);
      end
      if (refund_q.valid && 32'(refund_q.vc) == v) begin
        total = total + (MODEL_W + 2)'(refund_q.words);
      end
      gained[v] = total;
      if (take && 32'(grant.vc) == v) begin
        total = total - (MODEL_W + 2)'(grant.len);
      end
      model_next[v] = MODEL_W'(total);

      open_total = (CREDIT_W + 2)'(open_q[v]);
      if (take && 32'(grant.vc) == v) begin
        open_total = open_total + (CREDIT_W + 2)'(grant.len);
      end
      if (frame_done.valid && 32'(frame_done.vc) == v) begin
        open_total = (open_total > (CREDIT_W + 2)'(frame_done.words))
            ? open_total - (CREDIT_W + 2)'(frame_done.words) : '0;
      end
      if (refund.valid && 32'(refund.vc) == v) begin
        open_total = (open_total > (CREDIT_W + 2)'(refund.words))
            ? open_total - (CREDIT_W + 2)'(refund.words) : '0;
      end
      open_next[v] = (CREDIT_W + 1)'(open_total);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q  <= '0;
      open_q   <= '0;
      refund_q <= '0;
    end else if (dll_reset) begin
      model_q  <= '0;
      open_q   <= '0;
      refund_q <= '0;
    end else begin
      model_q  <= model_next;
      open_q   <= open_next;
      refund_q <= refund;
    end
  end

  // NEIGHBOUR RULES
  // These are the rules that the frame builder and the far end keep. Everything else is
  // free: FCTs, frame_done, txb_words_ready, takes of words, retry room, link state, slot
  // inputs and ctrl.
  logic env_vc_ok;
  logic env_refund_ok;
  logic env_model_ok;

  always_comb begin
    env_vc_ok = (!fct_rx.valid || 32'(fct_rx.vc) < NV) && (!refund.valid || 32'(refund.vc) < NV)
        && (!frame_done.valid || (32'(frame_done.vc) < NV && frame_done.words != '0
        && 32'(frame_done.words) <= MAX_FRAME_WORDS));
    env_refund_ok = !refund.valid || (refund.words != '0
        && (CREDIT_W + 1)'(refund.words) <= open_q[refund.vc[VC_INDEX_W-1:0]]);
    env_model_ok = 1'b1;
    for (int v = 0; v < NV; v++) begin
      if (gained[v] > (MODEL_W + 2)'(BUFFER_RULE ? CFG.rx_vc_words : 32'(MODEL_MAX))) begin
        env_model_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // PROPERTIES FOR THE PROOF
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (env_vc_ok);
      assume (env_refund_ok);
      assume (env_model_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_take_within_model :
      assert (!take || (MODEL_W)'(grant.len) <= model_q[grant.vc[VC_INDEX_W-1:0]]);
      p_grant_within_credit :
      assert (!grant.valid || CREDIT_W'(grant.len) <= credit[grant.vc[VC_INDEX_W-1:0]]);
      p_grant_vc : assert (!grant.valid || 32'(grant.vc) < NV);
    end
  end

  for (genvar v = 0; v < NV; v++) begin : g_model
    always_ff @(posedge clk) begin
      if (rst_n) begin
        p_credit_within_model : assert (MODEL_W'(credit[v]) <= model_q[v]);
      end
    end
  end

  always_ff @(posedge clk) begin
    c_take_all_credit :
    cover (rst_n && take && grant.len != '0
        && MODEL_W'(grant.len) == model_q[grant.vc[VC_INDEX_W-1:0]]);
  end
`else
  // SIMULATION TWINS
  a_env :
  assert property (@(posedge clk) disable iff (!rst_n) env_vc_ok && env_refund_ok && env_model_ok)
  else $error("sdl_fv_mac: stimulus breaks a neighbour rule");

  a_take_within_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> MODEL_W'(grant.len) <= model_q[grant.vc[VC_INDEX_W-1:0]]);

  a_credit_within_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      MODEL_W'(credit[0]) <= model_q[0] && MODEL_W'(credit[NV-1]) <= model_q[NV-1]);
`endif

endmodule
