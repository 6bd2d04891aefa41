// Saturating 32-bit event counter, cleared by a register write.
module sdl_mgmt_counter #(
    parameter int unsigned STEP_W = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic [STEP_W-1:0] step,
    output logic [      31:0] count
);

  localparam int unsigned COUNT_W = $bits(count);

  logic [  COUNT_W:0] sum;
  logic [COUNT_W-1:0] count_q;

  assign sum = {1'b0, count_q} + (COUNT_W + 1)'(step);

  // An event in the cycle of the clearing write is counted after the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= COUNT_W'(step);
    end else if (sum[COUNT_W]) begin
      count_q <= '1;
    end else begin
      count_q <= sum[COUNT_W-1:0];
    end
  end

  assign count = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef SDL_FORMAL
  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(clear) |-> count >= $past(count))
  else $error("sdl_mgmt_counter: counter went down without a clear");
`endif
`endif

endmodule
