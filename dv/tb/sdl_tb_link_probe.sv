// Times words from one codec's sdl_rtx output to the far codec's sdl_rrx input.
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
  localparam time MAX_ONE_WAY = 2000 * 3200;  // far longer than any cable model

  typedef struct {
    logic [15:0] crc;
    time at;
  } sent_t;

  sent_t ends_sent[$];  // END words, for lookups by CRC field
  time start_sent[logic [15:0]];  // last SDF or SFCT sent with each parameter field
  time one_way = 0;  // last start word matched
  time one_way_min = 0;
  time one_way_max = 0;
  int unsigned matched = 0;

  function automatic bit is_kind(input sdl_word_t word, input sdl_cw_e kind);
    return word.k[0] && word.data[7:0] == K28_7 && is_cw(word) && cw_of(word.data) == kind;
  endfunction

  // Sent time of the last END with this CRC field at or before a time, 0 if none. The
  // bound keeps out a later frame whose END happens to carry the same CRC field, such as
  // an FCT frame resent in the same episode.
  function automatic time end_time(input logic [15:0] crc, input time sent_by);
    for (int i = ends_sent.size() - 1; i >= 0; i--) begin
      if (ends_sent[i].crc == crc && ends_sent[i].at <= sent_by) return ends_sent[i].at;
    end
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
        if (tx_valid[i] === 1'b1) begin
          if (is_kind(tx_words[i], CW_END)) begin
            ends_sent.push_back('{crc: cw_param(tx_words[i].data), at: $time});
            if (ends_sent.size() > HISTORY) ends_sent.delete(0);
          end
          if (is_kind(tx_words[i], CW_SDF) || is_kind(tx_words[i], CW_SFCT)) begin
            start_sent[cw_param(tx_words[i].data)] = $time;
          end
        end
      end
    end
  end

  // RECEIVING SIDE
  // A start word's parameters (VC, polarity and sequence number) repeat only after the
  // sequence space wraps, far later than any one-way time, so the last send of the same
  // parameters is the one that arrives. Idle frames repeat their parameters and are not
  // used.
  always @(posedge rx_clk) begin
    logic [15:0] param;
    for (int i = 0; i < DP; i++) begin
      if (rx_valid[i] === 1'b1 && (is_kind(rx_words[i], CW_SDF) || is_kind(rx_words[i], CW_SFCT))) begin
        param = cw_param(rx_words[i].data);
        if (start_sent.exists(param) && $time > start_sent[param] &&
            $time - start_sent[param] < MAX_ONE_WAY) begin
          one_way = $time - start_sent[param];
          if (matched == 0 || one_way < one_way_min) one_way_min = one_way;
          if (matched == 0 || one_way > one_way_max) one_way_max = one_way;
          matched++;
        end
      end
    end
  end

endmodule
