// Count of data and FCT frames whose END reaches the lanes a second time.
module sdl_rtx_resent
  import sdl_pkg::*;
#(
    parameter sdl_cfg_t CFG = SDL_CFG_LARGE,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned DP = CFG.dp_words,
    localparam int unsigned SEQ_W = CFG.seq_w,
    localparam int unsigned DUP_RANGE = 2 ** (CFG.seq_w - 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,         // D or FCT END loaded into the output stage
    input  logic [     SEQ_W-1:0] push_seq,
    input  logic [EV_COUNT_W-1:0] end_sent,     // marked ENDs placed on the lanes
    input  logic                  drop,         // marked ENDs not yet placed are lost
    input  logic                  restart,      // numbering starts again from 0
    output logic [EV_COUNT_W-1:0] resent_count  // of the ENDs placed in this cycle
);

  // PARAMETERS
  // ENDs in flight sit in the two output beats, the gearbox queue and the column, one in
  // two words at most.
  localparam int unsigned FLIGHT_WORDS = 4 * DP + 2 * NL;
  localparam int unsigned DEPTH = 2 ** $clog2(FLIGHT_WORDS / 2 + 2);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam int unsigned MAX_SENT = (NL + 1) / 2;

  // NUMBERS OF THE ENDS IN FLIGHT
  logic [SEQ_W-1:0] flight_seq[DEPTH];
  logic [ADDR_W-1:0] rd_ptr;
  logic [ADDR_W-1:0] wr_ptr;
  logic [COUNT_W-1:0] count;

  // CLASSIFICATION
  // An END whose number follows the last one seen on the lanes closes that frame for the
  // first time. One within the duplicate range behind it closes a frame again.
  logic [SEQ_W-1:0] wire_last;
  logic [SEQ_W-1:0] wire_last_next;

  always_comb begin
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] behind;
    seq = '0;
    behind = '0;
    wire_last_next = wire_last;
    resent_count = '0;
    for (int i = 0; i < MAX_SENT; i++) begin
      if (i < int'(end_sent)) begin
        seq = flight_seq[rd_ptr+ADDR_W'(i)];
        behind = wire_last_next - seq;
        if (seq == wire_last_next + SEQ_W'(1)) begin
          wire_last_next = seq;
        end else if (32'(behind) < DUP_RANGE) begin
          resent_count = resent_count + EV_COUNT_W'(1);
        end else begin
          wire_last_next = seq;
        end
      end
    end
  end

  // SEQUENTIAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count <= '0;
      wire_last <= '1;
    end else begin
      wire_last <= restart ? '1 : wire_last_next;
      if (drop || restart) begin
        rd_ptr <= '0;
        wr_ptr <= '0;
        count  <= '0;
      end else begin
        rd_ptr <= rd_ptr + ADDR_W'(end_sent);
        wr_ptr <= wr_ptr + ADDR_W'(push);
        count  <= count + COUNT_W'(push) - COUNT_W'(end_sent);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && !drop && !restart) begin
      flight_seq[wr_ptr] <= push_seq;
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !push || 32'(count) < DEPTH)
  else $error("sdl_rtx_resent: more ENDs in flight than entries");

  a_sent_known :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(end_sent) <= 32'(count))
  else $error("sdl_rtx_resent: END placed on the lanes that was never loaded");

  a_sent_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(end_sent) <= MAX_SENT)
  else $error("sdl_rtx_resent: more ENDs than a lane column can hold");

  a_nothing_sent_at_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> end_sent == '0)
  else $error("sdl_rtx_resent: END placed on the lanes in the cycle that drops the rest");
`endif
`endif

endmodule
