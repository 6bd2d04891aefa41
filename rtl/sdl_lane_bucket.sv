// Leaky-bucket receive error counter of one lane.
module sdl_lane_bucket
  import sdl_pkg::*;
  import sdl_lane_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,      // counts while set, cleared while low
    input  logic        word_valid,
    input  logic        word_err,
    input  logic [ 3:0] inc,
    input  logic [11:0] leak,
    input  logic [ 7:0] limit,
    output logic [ 7:0] level,
    output logic        overflow     // level above limit, one cycle after the level
);

  localparam int unsigned STEP_W = $clog2(ERROR_RUN_STEP);
  localparam int unsigned LEVEL_W = 8;
  localparam logic [LEVEL_W-1:0] LEVEL_MAX = '1;

  logic prev_err_q;
  logic [STEP_W-1:0] err_run_q;  // length of the current error run, modulo ERROR_RUN_STEP
  logic [11:0] good_count_q;
  logic [STEP_W-1:0] err_run_next;
  logic add;
  logic leak_now;
  logic [LEVEL_W:0] level_sum;

  // An error after a good word adds once, and an unbroken run adds again on every
  // ERROR_RUN_STEP-th word, so a dead but clocked receiver still overflows.
  assign err_run_next = prev_err_q ? err_run_q + 1'b1 : STEP_W'(1);
  assign add = word_valid && word_err && (!prev_err_q || err_run_next == '0);
  assign leak_now = word_valid && !word_err && (13'(good_count_q) + 13'd1 >= 13'(leak));
  assign level_sum = {1'b0, level} + (LEVEL_W + 1)'(inc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_err_q   <= 1'b0;
      err_run_q    <= '0;
      good_count_q <= '0;
      level        <= '0;
      overflow     <= 1'b0;
    end else if (!enable) begin
      prev_err_q   <= 1'b0;
      err_run_q    <= '0;
      good_count_q <= '0;
      level        <= '0;
      overflow     <= 1'b0;
    end else begin
      overflow <= level > limit;
      if (word_valid && word_err) begin
        prev_err_q <= 1'b1;
        err_run_q  <= err_run_next;
        if (add) begin
          level <= level_sum[LEVEL_W] ? LEVEL_MAX : level_sum[LEVEL_W-1:0];
        end
      end else if (word_valid) begin
        prev_err_q <= 1'b0;
        if (leak_now) begin
          good_count_q <= '0;
          if (level != '0) begin
            level <= level - 1'b1;
          end
        end else begin
          good_count_q <= good_count_q + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  // ASSERTIONS
  a_cleared_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> level == '0)
  else $error("sdl_lane_bucket: level kept while disabled");

  a_add_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && add && !level_sum[LEVEL_W] |=> level == $past(
      level_sum[LEVEL_W-1:0]
  ))
  else $error("sdl_lane_bucket: add lost");

  a_leak_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && leak_now && level != '0 |=> level == $past(
      level
  ) - 1'b1)
  else $error("sdl_lane_bucket: leak lost");
`endif
`endif

endmodule
