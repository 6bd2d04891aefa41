// Receive broadcast FIFO of one end; bc_exit follows each broadcast that leaves it.
module tb_dll_bc_sink
  import sdl_pkg::*;
  import tb_dll_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dll_reset,
    input end_knobs_t knobs,
    input sdl_bc_req_t bc_rx,
    output logic bc_exit,
    output logic [31:0] held_max
);

  int unsigned held;
  logic [63:0] rng;

  function automatic int unsigned draw(input int unsigned range);
    rng = mix64(rng);
    return (range == 0) ? 0 : int'(rng[31:0] % range);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held = 0;
      held_max <= '0;
      bc_exit  <= 1'b0;
      rng = mix64({32'h51c, knobs.seed});
    end else begin
      bc_exit <= 1'b0;
      if (dll_reset) begin
        // broadcasts held across a peer reset are never acknowledged
        held = 0;
      end else begin
        if (bc_rx.valid) held++;
        if (held > B_WINDOW) tb_error($sformatf("%0d broadcasts held, beyond the B window", held));
        if (32'(held) > held_max) held_max <= 32'(held);
        if (held > 0 && !knobs.bc_sink_stall && draw(100) < knobs.bc_sink_pct) begin
          held--;
          bc_exit <= 1'b1;
        end
      end
    end
  end

endmodule
