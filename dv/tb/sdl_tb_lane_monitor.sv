// Passive 8b/10b decoder of one lane's transmit symbols, delivering words.
module sdl_tb_lane_monitor #(
    parameter string NAME = "lane"
) (
    input logic clk,
    input logic [19:0] tx_data,
    input logic tx_en,
    input bit check_enable,  // report coding faults as errors
    output logic word_valid,  // one cycle per word, words in lockstep across lanes
    output sdl_pkg::sdl_word_t word,
    output logic word_err,
    output bit lane_active,  // carrying link words, not lane layer words
    output int unsigned code_errors,
    output int unsigned init_words,
    output int unsigned lane_words  // INIT, LOS and STANDBY words
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_pkg::*;
  import sdl_tb_pkg::*;

  sdl_tb_line_code line_code;
  bit aligned = 0;
  bit second_half = 0;
  sdl_tb_char_t chars[4];
  bit char_err[4];

  bit trace = 0;

  initial begin
    trace = $test$plusargs("WIRE_TRACE");
    line_code = new();
    word_valid = 0;
    word = '0;
    word_err = 0;
    lane_active = 0;
    code_errors = 0;
    init_words = 0;
    lane_words = 0;
  end

  function automatic bit is_comma(input sdl_tb_char_t c);
    return c.valid && c.k && c.value == K28_7;
  endfunction

  always @(posedge clk) begin
    sdl_tb_char_t first;
    sdl_tb_char_t second;
    bit first_bad;
    bit second_bad;
    sdl_word_t assembled;
    bit any_err;
    word_valid <= 1'b0;

    if (tx_en !== 1'b1) begin
      line_code.lose_disparity();
      aligned = 0;
      second_half = 0;
      lane_active <= 0;
    end else begin
      first  = line_code.decode(tx_data[9:0], first_bad);
      second = line_code.decode(tx_data[19:10], second_bad);
      first_bad |= !first.valid;
      second_bad |= !second.valid;
      if (trace) begin
        $display("[%0d ns] %s: %03x %03x  %s%02x%s %s%02x%s  rd %s", $time / 1000, NAME,
                 tx_data[9:0], tx_data[19:10], first.k ? "K" : "D", first.value,
                 first_bad ? "!" : " ", second.k ? "K" : "D", second.value, second_bad ? "!" : " ",
                 line_code.disparity_positive ? "+" : "-");
      end
      if ((first_bad || second_bad) && aligned) begin
        code_errors <= code_errors + 1;
        if (check_enable)
          tb_error($sformatf("%s: invalid symbol or disparity on transmit (%05x)", NAME, tx_data));
      end
      if (is_comma(second)) begin
        if (check_enable) tb_error($sformatf("%s: comma in the second symbol of a cycle", NAME));
      end
      if (is_comma(first)) begin
        if (aligned && second_half && check_enable) begin
          tb_error($sformatf("%s: comma in the middle of a word", NAME));
        end
        aligned = 1;
        second_half = 0;
      end

      if (aligned) begin
        if (!second_half) begin
          chars[0] = first;
          chars[1] = second;
          char_err[0] = first_bad;
          char_err[1] = second_bad;
          second_half = 1;
        end else begin
          chars[2] = first;
          chars[3] = second;
          char_err[2] = first_bad;
          char_err[3] = second_bad;
          second_half = 0;
          any_err = 0;
          for (int i = 0; i < 4; i++) begin
            assembled.data[8*i+:8] = chars[i].value;
            assembled.k[i] = chars[i].k;
            any_err |= char_err[i];
          end
          word <= assembled;
          word_err <= any_err;
          word_valid <= 1'b1;
          if (is_cw(assembled)) begin
            case (cw_of(
                assembled.data
            ))
              CW_INIT1, CW_INIT2, CW_INIT3: begin
                init_words  <= init_words + 1;
                lane_words  <= lane_words + 1;
                lane_active <= 0;
              end
              CW_LOS, CW_STANDBY: begin
                lane_words  <= lane_words + 1;
                lane_active <= 0;
              end
              CW_IDLE: ;
              default: lane_active <= 1;
            endcase
          end else begin
            lane_active <= 1;
          end
        end
      end
    end
  end

endmodule
