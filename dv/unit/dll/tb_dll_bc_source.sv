// Broadcast source of one end, each broadcast numbered in its data.
module tb_dll_bc_source
  import sdl_pkg::*;
  import tb_dll_pkg::*;
#(
    parameter int unsigned END_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input end_knobs_t knobs,
    output sdl_bc_req_t bc_req,
    input logic bc_take,
    output logic [31:0] bc_taken
);

  logic [63:0] rng;

  function automatic int unsigned draw(input int unsigned range);
    rng = mix64(rng);
    return (range == 0) ? 0 : int'(rng[31:0] % range);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    logic [31:0] count;
    logic free;
    if (!rst_n) begin
      bc_req   <= '0;
      bc_taken <= '0;
      rng = mix64({32'hbc5, knobs.seed, 8'(END_ID)});
    end else begin
      count = bc_taken;
      free  = !bc_req.valid;
      if (bc_take) begin
        if (!bc_req.valid) begin
          tb_error("bc_take without bc_req.valid");
        end else begin
          count++;
          free = 1'b1;
        end
      end
      if (free) begin
        if (count < 32'(knobs.bc_count) && draw(100) < knobs.bc_pct)
          bc_req <= bc_item(END_ID, count);
        else bc_req <= '0;
      end
      bc_taken <= count;
    end
  end

endmodule
