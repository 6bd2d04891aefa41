// AXI4-Stream sink for one VC, with random backpressure and protocol checks.
module sdl_tb_axis_sink #(
    parameter type axis_req_t = sdl_pkg::sdl_axis32_req_t,
    parameter type axis_rsp_t = sdl_pkg::sdl_axis_rsp_t,
    parameter int unsigned SALT = 0,
    parameter string NAME = "sink"
) (
    input logic clk,
    input logic rst_n,  // reset of the codec that drives the port
    input axis_req_t req,
    output axis_rsp_t rsp,
    input int unsigned seed,
    input int unsigned ready_percent
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  localparam int unsigned BEAT_BYTES = $bits(req.tkeep);

  sdl_tb_rand rng;
  axis_req_t held = '0;
  bit stalled = 0;

  initial rsp = '0;

  function automatic bit keep_ok(input logic [BEAT_BYTES-1:0] keep, input logic last);
    bit gap = 0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (!keep[i]) gap = 1;
      else if (gap) return 0;
    end
    return last || keep == '1;
  endfunction

  always @(posedge clk) begin
    if (rng == null) rng = new(seed, 32'h51C0_0000 + SALT);

    // protocol
    if (rst_n === 1'b1) begin
      if (stalled && (req.tvalid !== 1'b1 || req != held)) begin
        tb_error($sformatf("%s: beat changed or withdrawn while stalled", NAME));
      end
      if (req.tvalid === 1'b1 && !keep_ok(req.tkeep, req.tlast)) begin
        tb_error($sformatf("%s: tkeep %b not allowed (tlast %b)", NAME, req.tkeep, req.tlast));
      end
      if ($isunknown(req.tvalid) || (req.tvalid && $isunknown(req))) begin
        tb_error($sformatf("%s: unknown bits on a valid beat", NAME));
      end
      stalled = req.tvalid === 1'b1 && rsp.tready !== 1'b1;
      held = req;
    end else begin
      stalled = 0;
    end

    rsp.tready <= rng.percent(ready_percent);
  end

endmodule
