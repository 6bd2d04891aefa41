// Lane-local constants, types and the 8b/10b sub-block tables.
package sdl_lane_pkg;

  import sdl_pkg::*;

  // LANE CONSTANTS
  localparam int unsigned INIT_RUN = 3;  // identical INIT words that advance the FSM
  localparam int unsigned STOP_RUN = 8;  // LOS or STANDBY words that clear the line
  localparam int unsigned BURST_WORDS = 32;  // LOS or STANDBY words sent on the way out
  localparam int unsigned CLEAR_LINE_CYCLES = 1024;
  localparam int unsigned NO_SIGNAL_CYCLES = 64;  // core cycles without a received word
  localparam int unsigned REALIGN_COMMAS = 3;  // commas in a row at a new position
  localparam int unsigned ERROR_RUN_STEP = 8;  // bucket adds again every 8th error word
  localparam int unsigned EB_HIGH_MARK = 2;  // write side drops CC above this fill
  localparam int unsigned EB_LOW_MARK = 1;  // read side reads at or above this fill

  localparam int unsigned EB_PTR_W = $clog2(EB_WORDS) + 1;
  localparam int unsigned RUN_W = $clog2(STOP_RUN + 1);
  localparam int unsigned BURST_W = $clog2(BURST_WORDS);
  localparam int unsigned CLEAR_W = $clog2(CLEAR_LINE_CYCLES);
  localparam int unsigned QUIET_W = $clog2(NO_SIGNAL_CYCLES + 1);

  // 8B/10B SUB-BLOCKS
  // Forms at negative running disparity as printed in code tables, with bit a (or f) in the
  // most significant position. A symbol on the PHY carries bit a in bit 0.
  localparam logic [5:0] SIX_K28 = 6'b001111;
  localparam logic [3:0] FOUR_A7 = 4'b0111;
  localparam logic [3:0] FOUR_KX7 = 4'b1000;  // K23.7, K27.7, K29.7 and K30.7

  function automatic logic [5:0] six_minus(input logic [4:0] x);
    case (x)
      5'd0: return 6'b100111;
      5'd1: return 6'b011101;
      5'd2: return 6'b101101;
      5'd3: return 6'b110001;
      5'd4: return 6'b110101;
      5'd5: return 6'b101001;
      5'd6: return 6'b011001;
      5'd7: return 6'b111000;
      5'd8: return 6'b111001;
      5'd9: return 6'b100101;
      5'd10: return 6'b010101;
      5'd11: return 6'b110100;
      5'd12: return 6'b001101;
      5'd13: return 6'b101100;
      5'd14: return 6'b011100;
      5'd15: return 6'b010111;
      5'd16: return 6'b011011;
      5'd17: return 6'b100011;
      5'd18: return 6'b010011;
      5'd19: return 6'b110010;
      5'd20: return 6'b001011;
      5'd21: return 6'b101010;
      5'd22: return 6'b011010;
      5'd23: return 6'b111010;
      5'd24: return 6'b110011;
      5'd25: return 6'b100110;
      5'd26: return 6'b010110;
      5'd27: return 6'b110110;
      5'd28: return 6'b001110;
      5'd29: return 6'b101110;
      5'd30: return 6'b011110;
      default: return 6'b101011;
    endcase
  endfunction

  // D.x.7 is the primary form here; the alternate form is FOUR_A7.
  function automatic logic [3:0] four_minus(input logic [2:0] y);
    case (y)
      3'd0: return 4'b1011;
      3'd1: return 4'b1001;
      3'd2: return 4'b0101;
      3'd3: return 4'b1100;
      3'd4: return 4'b1101;
      3'd5: return 4'b1010;
      3'd6: return 4'b0110;
      default: return 4'b1110;
    endcase
  endfunction

  function automatic logic [3:0] k28_four_minus(input logic [2:0] y);
    case (y)
      3'd0: return 4'b0100;
      3'd1: return 4'b1001;
      3'd2: return 4'b0101;
      3'd3: return 4'b0011;
      3'd4: return 4'b0010;
      3'd5: return 4'b1010;
      3'd6: return 4'b0110;
      default: return 4'b1000;
    endcase
  endfunction

  // The complement of the negative form is also a code for these x and y.
  function automatic logic six_flips(input logic [4:0] x);
    return ($countones(six_minus(x)) != 3) || (x == 5'd7);
  endfunction

  function automatic logic four_flips(input logic [2:0] y);
    return ($countones(four_minus(y)) != 2) || (y == 3'd3);
  endfunction

  // K28.7 at negative running disparity, bit a in bit 0; the positive form is its complement.
  localparam logic [SYMBOL_W-1:0] K28_7_SYMBOL = 10'b0001111100;

  // RECEIVED WORDS
  typedef struct packed {
    logic cc;  // exact CC word without errors, never delivered
    logic inv_init;  // INIT1 or INIT2 with every bit complemented
    logic disp_err;
    logic code_err;
    sdl_word_t word;
  } sdl_lane_rx_entry_t;

  typedef enum logic [2:0] {
    RC_OTHER,
    RC_INIT1,
    RC_INIT2,
    RC_INIT3,
    RC_INVERTED,
    RC_STANDBY,
    RC_LOS
  } sdl_lane_rx_class_e;

endpackage
