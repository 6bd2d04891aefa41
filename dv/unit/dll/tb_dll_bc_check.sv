// Delayed flag of every broadcast copy that leaves one end's transmit stream.
module tb_dll_bc_check
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    parameter int unsigned END_ID = 0,
    localparam int unsigned DP = CFG.dp_words
) (
    input logic clk,
    input logic rst_n,
    input logic dll_reset,
    input logic bc_take,
    input int unsigned episodes,  // retry episodes started at this end's transmitter
    input sdl_word_t [DP-1:0] tx_words,
    input logic [DP-1:0] tx_valid,
    input logic tx_ready,
    output int unsigned first_copies,
    output int unsigned resent_copies
);

  // Copies sent of each B number since the number was last taken. A broadcast takes the next
  // B number when bc_take pulses, from 0 after a reset of the layer.
  int unsigned copies[1 << SEQ_W];
  logic [SEQ_W-1:0] next_seq;

  always @(posedge clk or negedge rst_n) begin
    sdl_sbf_param_t sbf;
    if (!rst_n) begin
      for (int s = 0; s < (1 << SEQ_W); s++) copies[s] = 0;
      next_seq = '0;
      first_copies <= 0;
      resent_copies <= 0;
    end else begin
      // the SBF word leaves when the beat is taken
      for (int j = 0; j < DP; j++) begin
        if (tx_ready && tx_valid[j] && is_cw(tx_words[j]) && cw_of(tx_words[j].data) == CW_SBF) begin
          sbf = sdl_sbf_param_t'(cw_param(tx_words[j].data));
          if (copies[sbf.seq] == 0) begin
            first_copies <= first_copies + 1;
            if (sbf.delayed && episodes == 0)
              tb_error($sformatf(
                       "end %0d: broadcast %0d marked delayed on its first copy with no retry episode",
                       END_ID,
                       sbf.seq
                       ));
          end else begin
            resent_copies <= resent_copies + 1;
            if (!sbf.delayed)
              tb_error($sformatf(
                       "end %0d: broadcast %0d sent again without the delayed flag", END_ID, sbf.seq
                       ));
          end
          copies[sbf.seq]++;
        end
      end

      if (bc_take) begin
        copies[next_seq] = 0;
        next_seq++;
      end
      if (dll_reset) begin
        for (int s = 0; s < (1 << SEQ_W); s++) copies[s] = 0;
        next_seq = '0;
      end
    end
  end

endmodule
