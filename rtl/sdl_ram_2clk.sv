// Two-clock RAM wrapper for clock-crossing FIFOs: write on wclk, unregistered read.
module sdl_ram_2clk #(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned WIDTH  = 36,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              wclk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // BEHAVIORAL MODEL
  // Flip-flops with a read multiplexer. The caller reads an entry only after its write
  // has passed a synchronizer, so the read side never samples a changing entry.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  assign rdata = mem[raddr];

`ifdef SYNTHESIS
  // No platform macro has two clocks and an unregistered read, so this storage stays
  // flip-flops and must stay small.
  if (DEPTH * WIDTH > 4096) begin : g_size_check
    $error("sdl_ram_2clk: %0d bits is too large for flip-flops", DEPTH * WIDTH);
  end
`endif

endmodule
