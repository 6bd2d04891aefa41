// Random broadcast source.
module sdl_tb_bc_source #(
    parameter type bc_req_t = sdl_pkg::sdl_bc_req_t,
    parameter type bc_rsp_t = sdl_pkg::sdl_bc_rsp_t,
    parameter int unsigned SALT = 0
) (
    input logic clk,
    output bc_req_t req,
    input bc_rsp_t rsp,
    input int unsigned seed,
    input bit enable,
    input int unsigned gap_percent,
    output int unsigned sent
);
  timeunit 1ps; timeprecision 1fs;

  import sdl_tb_pkg::*;

  sdl_tb_rand rng;
  bit offering = 0;

  initial begin
    req  = '0;
    sent = 0;
  end

  always @(posedge clk) begin
    bc_req_t item;
    if (rng == null) rng = new(seed, 32'hBC50_0000 + SALT);

    if (offering && req.valid && rsp.ready) begin
      offering = 0;
      sent <= sent + 1;
    end

    if (!offering) begin
      if (enable && !rng.percent(gap_percent)) begin
        item = '0;
        item.valid = 1'b1;
        item.channel = 7'(rng.next());
        item.data = 64'(rng.next());
        req <= item;
        offering = 1;
      end else begin
        req.valid <= 1'b0;
      end
    end
  end

endmodule
