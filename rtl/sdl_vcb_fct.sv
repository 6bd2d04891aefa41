// Flow-control token generator: announces free receive buffer space per VC.
module sdl_vcb_fct
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned NV = CFG.num_vcs,
    localparam int unsigned PTR_W = $clog2(CFG.rx_vc_words) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NV-1:0][PTR_W-1:0] used_words,
    input logic [DP-1:0] rxd_valid,
    input logic [VC_W-1:0] rxd_vc,
    input logic link_up,
    input logic dll_reset,

    output sdl_fct_t fct_req,
    input  logic     fct_take
);

  localparam int unsigned CREDIT_LIMIT = CFG.rx_vc_words;
  localparam int unsigned UNIT_SHIFT = $clog2(FCT_UNIT_WORDS);
  localparam int unsigned ROOM_W = PTR_W + 2;
  localparam int unsigned IN_W = $clog2(DP + 1);

  if (FCT_UNIT_WORDS != 2 ** UNIT_SHIFT) begin : g_unit_check
    $error("sdl_vcb_fct: FCT_UNIT_WORDS must be a power of two");
  end

  // STATE
  logic [NV-1:0][PTR_W-1:0] outstanding_q;  // credit announced and not yet used
  logic [NV-1:0][MULT_W-1:0] offer_q;  // multiplier each VC could announce, 0 for none
  sdl_fct_t req_q;
  logic [VC_W-1:0] next_vc_q;
  logic recent_valid_q;
  logic [VC_W-1:0] recent_vc_q;
  logic settle_q;

  // ROOM PER VC
  logic [IN_W-1:0] arrived;
  logic [NV-1:0][MULT_W-1:0] offer_d;

  always_comb begin
    arrived = '0;
    for (int i = 0; i < DP; i++) begin
      arrived = arrived + IN_W'(rxd_valid[i]);
    end
  end

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      logic signed [ROOM_W-1:0] room;
      logic [ROOM_W-1:0] unit_count;
      room = ROOM_W'(CREDIT_LIMIT) - ROOM_W'(used_words[v]) - ROOM_W'(outstanding_q[v]);
      unit_count = ROOM_W'(room) >> UNIT_SHIFT;
      offer_d[v] = '0;
      if (room >= $signed(ROOM_W'(FCT_UNIT_WORDS))) begin
        offer_d[v] = MULT_W'(FCT_MAX_MULT);
        if (unit_count < ROOM_W'(FCT_MAX_MULT)) begin
          offer_d[v] = MULT_W'(unit_count);
        end
      end
    end
  end

  // ROUND-ROBIN PICK
  // An offer is one cycle old, so the VC of the request being taken and the VC taken in the
  // previous cycle are skipped until their offers include the new credit.
  logic [NV-1:0] eligible;
  logic found;
  logic [VC_W-1:0] pick;
  logic take_ok;

  assign take_ok = fct_take && req_q.valid;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      eligible[v] = offer_q[v] != '0 && link_up && !settle_q
          && !(req_q.valid && req_q.vc == VC_W'(v))
          && !(recent_valid_q && recent_vc_q == VC_W'(v));
    end
    found = 1'b0;
    pick  = '0;
    for (int i = 0; i < NV; i++) begin
      logic [VC_W:0] candidate;
      candidate = (VC_W + 1)'(next_vc_q) + (VC_W + 1)'(i);
      if (candidate >= (VC_W + 1)'(NV)) begin
        candidate = candidate - (VC_W + 1)'(NV);
      end
      for (int v = 0; v < NV; v++) begin
        if (!found && eligible[v] && candidate == (VC_W + 1)'(v)) begin
          found = 1'b1;
          pick  = VC_W'(v);
        end
      end
    end
  end

  // CREDIT BOOKKEEPING
  logic [NV-1:0][PTR_W-1:0] outstanding_d;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      outstanding_d[v] = outstanding_q[v];
      if (take_ok && req_q.vc == VC_W'(v)) begin
        outstanding_d[v] = outstanding_d[v] + (PTR_W'(req_q.mult) << UNIT_SHIFT);
      end
      // Words beyond the announced credit do not make the count negative.
      if (rxd_vc == VC_W'(v)) begin
        if (PTR_W'(arrived) > outstanding_d[v]) begin
          outstanding_d[v] = '0;
        end else begin
          outstanding_d[v] = outstanding_d[v] - PTR_W'(arrived);
        end
      end
      if (dll_reset) begin
        outstanding_d[v] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      offer_q <= '0;
      req_q <= '0;
      next_vc_q <= '0;
      recent_valid_q <= 1'b0;
      recent_vc_q <= '0;
      settle_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      offer_q <= offer_d;
      recent_valid_q <= take_ok;
      recent_vc_q <= req_q.vc;
      settle_q <= dll_reset;
      if (dll_reset || !link_up) begin
        req_q.valid <= 1'b0;
      end else if (!req_q.valid || fct_take) begin
        req_q.valid <= found;
        req_q.vc <= pick;
        req_q.mult <= offer_q[pick];
        if (found) begin
          next_vc_q <= (pick == VC_W'(NV - 1)) ? '0 : pick + VC_W'(1);
        end
      end
    end
  end

  assign fct_req = req_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_q.valid && !fct_take && !dll_reset && link_up |=> $stable(
      req_q
  ))
  else $error("sdl_vcb_fct: request changed before it was taken");

  a_mult_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) req_q.valid |-> req_q.mult != '0)
  else $error("sdl_vcb_fct: request without credit");

  a_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_q.valid |-> 32'(req_q.vc) < NV)
  else $error("sdl_vcb_fct: request for a VC that is not built");

  // The one word above the limit is an errored end held in sdl_vcb_rx.
  for (genvar v = 0; v < NV; v++) begin : g_credit_bound
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(outstanding_q[v]) + 32'(used_words[v]) <= CREDIT_LIMIT + 1)
    else $error("sdl_vcb_fct: credit announced beyond the buffer");
  end
`endif
`endif

endmodule
