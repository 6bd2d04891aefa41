// Times END words from one codec's sdl_rtx output to the far codec's sdl_rrx input.
module sdl_tb_link_probe #(
    parameter int unsigned DP = 1
) (
    input logic tx_clk,
    input sdl_pkg::sdl_word_t [DP-1:0] tx_words,
    input logic [DP-1:0] tx_valid,
    input logic tx_ready,
    input logic rx_clk,
    input sdl_pkg::sdl_word_t [DP-1:0] rx_words,
    input logic [DP-1:0] rx_valid
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;

  localparam int unsigned HISTORY = 512;

  typedef struct {
    logic [15:0] crc;
    time at;
  } sent_t;

  sent_t sent[$];
  time one_way = 0;  // last END matched
  time one_way_min = 0;
  time one_way_max = 0;
  int unsigned matched = 0;

  function automatic bit is_end(input sdl_word_t word);
    return word.k[0] && word.data[7:0] == K28_7 && is_cw(word) && cw_of(word.data) == CW_END;
  endfunction

  // Sent time of an END with this CRC field, the most recent one first.
  function automatic time sent_time(input logic [15:0] crc);
    for (int i = sent.size() - 1; i >= 0; i--) if (sent[i].crc == crc) return sent[i].at;
    return 0;
  endfunction

  function automatic void restart_window();
    matched = 0;
    one_way_min = 0;
    one_way_max = 0;
  endfunction

  // SENDING SIDE
  always @(posedge tx_clk) begin
    if (tx_ready === 1'b1) begin
      for (int i = 0; i < DP; i++) begin
        if (tx_valid[i] === 1'b1 && is_end(tx_words[i])) begin
          sent.push_back('{crc: cw_param(tx_words[i].data), at: $time});
          if (sent.size() > HISTORY) sent.delete(0);
        end
      end
    end
  end

  // RECEIVING SIDE
  // A corrupted END finds no sent CRC and is skipped.
  always @(posedge rx_clk) begin
    time at;
    for (int i = 0; i < DP; i++) begin
      if (rx_valid[i] === 1'b1 && is_end(rx_words[i])) begin
        at = sent_time(cw_param(rx_words[i].data));
        if (at != 0 && $time > at) begin
          one_way = $time - at;
          if (matched == 0 || one_way < one_way_min) one_way_min = one_way;
          if (matched == 0 || one_way > one_way_max) one_way_max = one_way;
          matched++;
        end
      end
    end
  end

endmodule
