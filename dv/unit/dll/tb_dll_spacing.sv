// Spacing of NACK, ACK and FULL words as the far end receives them from the channel.
module tb_dll_spacing
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_SMALL,
    localparam int unsigned DP = CFG.dp_words
) (
    input logic clk,
    input logic rst_n,
    input logic dll_reset,
    input sdl_word_t [DP-1:0] words,
    input logic [DP-1:0] valid,

    output int unsigned nack_pairs,  // NACK words that follow another
    output int unsigned nack_pairs_abort,  // of those, with an abort ALIGN between the two
    output int unsigned nack_close,  // of those, closer than the rule
    output int unsigned nack_least,  // fewest words seen between two NACK words
    output int unsigned ack_pairs,
    output int unsigned ack_close,
    output int unsigned full_pairs,
    output int unsigned full_close
);

  // Words between repeats, from the specification's Retry section.
  localparam int unsigned NACK_WORDS = 16;
  localparam int unsigned ACK_WORDS = 16;
  localparam int unsigned FULL_WORDS = 64;

  typedef enum int unsigned {
    S_NACK,
    S_ACK,
    S_FULL
  } single_e;

  int unsigned since[3];  // words since the last word of the kind
  bit seen[3];
  bit abort_since_nack;

  function automatic int unsigned rule(input single_e s);
    return (s == S_NACK) ? NACK_WORDS : (s == S_ACK) ? ACK_WORDS : FULL_WORDS;
  endfunction

  // A word lost to an injected drop fault shortens the count, so a case that checks these
  // numbers injects no drops.
  always @(posedge clk or negedge rst_n) begin
    sdl_cw_e cw;
    int s;
    if (!rst_n) begin
      nack_pairs = 0;
      nack_pairs_abort = 0;
      nack_close = 0;
      nack_least = 32'hFFFF_FFFF;
      ack_pairs = 0;
      ack_close = 0;
      full_pairs = 0;
      full_close = 0;
      for (int i = 0; i < 3; i++) begin
        since[i] = 0;
        seen[i]  = 1'b0;
      end
      abort_since_nack = 1'b0;
    end else if (dll_reset) begin
      // the far receiver restarts with the link
      for (int i = 0; i < 3; i++) seen[i] = 1'b0;
      abort_since_nack = 1'b0;
    end else begin
      for (int j = 0; j < DP; j++) begin
        if (valid[j]) begin
          s = -1;
          if (is_cw(words[j])) begin
            cw = cw_of(words[j].data);
            if (cw == CW_NACK) s = S_NACK;
            if (cw == CW_ACK) s = S_ACK;
            if (cw == CW_FULL) s = S_FULL;
            if (cw == CW_ALIGN && words[j].data[20]) abort_since_nack = 1'b1;
          end
          if (s >= 0 && seen[s]) begin
            if (s == S_NACK) begin
              nack_pairs++;
              if (abort_since_nack) nack_pairs_abort++;
              if (since[s] < nack_least) nack_least = since[s];
            end
            if (since[s] < rule(single_e'(s))) begin
              if (s == S_NACK) nack_close++;
              if (s == S_ACK) ack_close++;
              if (s == S_FULL) full_close++;
            end
            if (s == S_ACK) ack_pairs++;
            if (s == S_FULL) full_pairs++;
          end
          for (int i = 0; i < 3; i++) since[i]++;
          if (s >= 0) begin
            since[s] = 0;
            seen[s]  = 1'b1;
            if (s == S_NACK) abort_since_nack = 1'b0;
          end
        end
      end
    end
  end

endmodule
