// FCT source of one end: announces the free space of its own receive side to the far end.
module tb_dll_fct
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned NV = CFG.num_vcs
) (
    input logic clk,
    input logic rst_n,
    input logic dll_reset,
    input logic link_up,
    input end_knobs_t knobs,
    input logic [DP-1:0] rxd_valid,
    input logic [VC_W-1:0] rxd_vc,
    output sdl_fct_t fct_req,
    input logic fct_take
);

  int unsigned announced[MAX_VCS];  // credit given to the far end and not yet used
  int unsigned next_vc;
  logic [63:0] rng;

  function automatic int unsigned draw(input int unsigned range);
    rng = mix64(rng);
    return (range == 0) ? 0 : int'(rng[31:0] % range);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int unsigned room;
    int unsigned v;
    logic free;
    sdl_fct_t next;

    if (!rst_n) begin
      fct_req <= '0;
      for (int i = 0; i < MAX_VCS; i++) announced[i] = 0;
      next_vc = 0;
      rng = mix64({32'hf07, knobs.seed});
    end else if (dll_reset) begin
      for (int i = 0; i < MAX_VCS; i++) announced[i] = 0;
      fct_req <= '0;
    end else begin
      // WORDS RECEIVED
      for (int j = 0; j < DP; j++) begin
        if (rxd_valid[j]) begin
          if (announced[rxd_vc] == 0)
            tb_error($sformatf("word on VC %0d beyond the credit announced", rxd_vc));
          else announced[rxd_vc]--;
        end
      end

      // TAKE
      free = !fct_req.valid;
      if (fct_take) begin
        if (!fct_req.valid) begin
          tb_error("fct_take without fct_req.valid");
        end else begin
          announced[fct_req.vc] += int'(fct_req.mult) * FCT_UNIT_WORDS;
          free = 1'b1;
        end
      end

      // NEXT REQUEST
      next = fct_req;
      if (free) next = '0;
      if (!link_up) begin
        next = '0;
      end else if (free && draw(100) < knobs.fct_pct) begin
        for (int k = 1; k <= int'(NV); k++) begin
          v = (next_vc + k) % NV;
          room = CFG.rx_vc_words - 1 - announced[v];
          if (!next.valid && room >= FCT_UNIT_WORDS) begin
            next.valid = 1'b1;
            next.vc = VC_W'(v);
            next.mult = MULT_W'((room / FCT_UNIT_WORDS > FCT_MAX_MULT) ? FCT_MAX_MULT : room / FCT_UNIT_WORDS);
          end
        end
        if (next.valid) next_vc = int'(next.vc);
      end
      fct_req <= next;
    end
  end

endmodule
