// Broadcast sink with random backpressure and a hold check.
module sdl_tb_bc_sink #(
    parameter type bc_req_t = sdl_pkg::sdl_bc_req_t,
    parameter type bc_rsp_t = sdl_pkg::sdl_bc_rsp_t,
    parameter int unsigned SALT = 0,
    parameter string NAME = "broadcast sink"
) (
    input logic clk,
    input logic rst_n,
    input bc_req_t req,
    output bc_rsp_t rsp,
    input int unsigned seed,
    input int unsigned ready_percent
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  sdl_tb_rand rng;
  bc_req_t held = '0;
  bit stalled = 0;

  initial rsp = '0;

  always @(posedge clk) begin
    if (rng == null) rng = new(seed, 32'hBC51_0000 + SALT);
    if (rst_n === 1'b1) begin
      if (stalled &&
          (req.valid !== 1'b1 || req.channel != held.channel || req.data != held.data)) begin
        tb_error($sformatf("%s: broadcast changed or withdrawn while stalled", NAME));
      end
      stalled = req.valid === 1'b1 && rsp.ready !== 1'b1;
      held = req;
    end else begin
      stalled = 0;
    end
    rsp.ready <= rng.percent(ready_percent);
  end

endmodule
