// Transmit output stage and spacing of NACK, ACK and FULL words.
module sdl_rtx_out
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned BEAT_W = 2  // 0 to DP words
) (
    input logic clk,
    input logic rst_n,

    // multi-lane layer
    output sdl_word_t [DP-1:0] tx_words,
    output logic      [DP-1:0] tx_valid,
    output logic      [DP-1:0] tx_frame_end,
    input  logic               tx_ready,
    input  logic               mask_change,
    input  logic               link_up,
    input  logic               dll_reset,

    // beat from the scheduler
    input  logic                   load,
    input  sdl_word_t [    DP-1:0] beat_words,
    input  logic      [    DP-1:0] beat_valid,
    input  logic      [    DP-1:0] beat_frame_end,
    input  logic      [BEAT_W-1:0] beat_total,
    output logic                   room,

    // single words in the beat
    input logic              nack_sel,
    input logic [BEAT_W-1:0] nack_pos,
    input logic              ack_sel,
    input logic              ack_b_sel,
    input logic [BEAT_W-1:0] ack_pos,
    input logic              full_sel,
    input logic [BEAT_W-1:0] full_pos,

    // spacing
    output logic nack_due,
    output logic ack_due,
    output logic full_due,
    output logic ack_last_b  // last ACK word was for space B
);

  localparam int unsigned GAP_W = 7;  // counts up to FULL_REPEAT
  localparam logic [GAP_W-1:0] GAP_MAX = GAP_W'(FULL_REPEAT);

  // OUTPUT STAGE
  // Two beats deep, so every choice in the scheduler depends on registered state and not on
  // tx_ready.
  sdl_word_t [DP-1:0] out_words[2];
  logic [DP-1:0] out_valid[2];
  logic [DP-1:0] out_frame_end[2];
  logic out_rd;
  logic [1:0] out_count;
  logic out_pop;
  logic out_wr_index;

  assign tx_words = out_words[out_rd];
  assign tx_valid = out_count != 2'd0 ? out_valid[out_rd] : '0;
  assign tx_frame_end = out_count != 2'd0 ? out_frame_end[out_rd] : '0;
  assign out_pop = tx_ready && out_count != 2'd0;
  assign out_wr_index = out_rd ^ (out_count != 2'd0);
  assign room = out_count != 2'd2;

  // SPACING
  logic [GAP_W-1:0] ack_gap;
  logic [GAP_W-1:0] nack_gap;
  logic [GAP_W-1:0] full_gap;

  assign nack_due = nack_gap >= GAP_W'(NACK_SPACING);
  assign ack_due  = ack_gap >= GAP_W'(ACK_SPACING);
  assign full_due = full_gap >= GAP_MAX;

  // words after the chosen one in this beat, or the old count plus the beat, saturated
  function automatic logic [GAP_W-1:0] gap_after(input logic [GAP_W-1:0] gap, input logic sel,
                                                 input logic [BEAT_W-1:0] pos,
                                                 input logic [BEAT_W-1:0] total);
    logic [GAP_W:0] sum;
    if (sel) begin
      return GAP_W'(total) - GAP_W'(pos) - GAP_W'(1);
    end
    sum = (GAP_W + 1)'(gap) + (GAP_W + 1)'(total);
    return sum >= (GAP_W + 1)'(GAP_MAX) ? GAP_MAX : sum[GAP_W-1:0];
  endfunction

  // SEQUENTIAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rd <= 1'b0;
      out_count <= '0;
      out_valid[0] <= '0;
      out_valid[1] <= '0;
      out_frame_end[0] <= '0;
      out_frame_end[1] <= '0;
      ack_gap <= GAP_MAX;
      nack_gap <= GAP_MAX;
      full_gap <= GAP_MAX;
      ack_last_b <= 1'b0;
    end else if (dll_reset || mask_change) begin
      out_rd <= 1'b0;
      out_count <= '0;
      // Words dropped by the lane switch shorten the gaps seen at the far end, so restart
      // them.
      ack_gap <= '0;
      nack_gap <= '0;
      full_gap <= '0;
      if (dll_reset) begin
        ack_gap  <= GAP_MAX;
        nack_gap <= GAP_MAX;
        full_gap <= GAP_MAX;
      end
    end else begin
      out_count <= out_count + 2'(load) - 2'(out_pop);
      if (out_pop) begin
        out_rd <= !out_rd;
      end
      // Words in flight are lost while the link is down, as at a mask change.
      if (!link_up) begin
        ack_gap  <= '0;
        nack_gap <= '0;
        full_gap <= '0;
      end
      if (load) begin
        out_valid[out_wr_index] <= beat_valid;
        out_frame_end[out_wr_index] <= beat_frame_end;
        ack_gap <= gap_after(ack_gap, ack_sel, ack_pos, beat_total);
        nack_gap <= gap_after(nack_gap, nack_sel, nack_pos, beat_total);
        full_gap <= gap_after(full_gap, full_sel, full_pos, beat_total);
        if (ack_sel) begin
          ack_last_b <= ack_b_sel;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_words[out_wr_index] <= beat_words;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> room)
  else $error("sdl_rtx_out: beat loaded into a full output stage");

  a_tx_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((tx_valid + {{(DP - 1) {1'b0}}, 1'b1}) & tx_valid) == '0)
  else $error("sdl_rtx_out: tx_valid not contiguous from word 0");

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid != '0 && !tx_ready && !mask_change && !dll_reset |=> $stable(
      tx_words
  ) && $stable(
      tx_valid
  ))
  else $error("sdl_rtx_out: offered beat changed before it was taken");

  a_frame_end_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_frame_end & ~tx_valid) == '0)
  else $error("sdl_rtx_out: END mark on an empty word slot");

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'd2)
  else $error("sdl_rtx_out: output stage overflow");

  a_single_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> (!nack_sel || nack_pos < beat_total) && (!ack_sel || ack_pos < beat_total)
      && (!full_sel || full_pos < beat_total))
  else $error("sdl_rtx_out: single word outside the beat");
`endif
`endif

endmodule
